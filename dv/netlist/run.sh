#!/usr/bin/env bash
# Netlist checks: run.sh default|mixed [plusargs] for the signature check, run.sh xreach
set -euo pipefail

check=${1:?usage: run.sh default|mixed|xreach [plusargs]}
shift
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
python=${PYTHON:-$root/build/venv/bin/python}
out=${LB_BUILD_DIR:-$root/build/netlist}
mkdir -p build/netlist "$out"

# Tests that start together build the netlist once
(
  flock 9
  make -s netlist PYTHON="$python"
) 9> build/netlist/netlist.lock

case "$check" in
  xreach)
    "$python" dv/netlist/xreach.py
    ;;
  default|mixed)
    log=$out/$check.patterns
    rm -f "$log"
    dv/tb/run.sh netlist_run +netlist="$check" +pattern_log="$log" "$@"
    options=()
    [[ $check == mixed ]] && options=(--mixed)
    "$python" dv/netlist/check_signatures.py "$log" "${options[@]}"
    ;;
  *)
    echo "unknown check $check"
    echo FAIL
    exit 1
    ;;
esac
