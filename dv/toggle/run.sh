#!/usr/bin/env bash
# CUT toggles per shift edge with holding off and on, on the field testbench: run.sh [plusargs]
set -euo pipefail
cd "$(dirname "$0")/../.."
exec bash dv/tb/run.sh toggles "$@"
