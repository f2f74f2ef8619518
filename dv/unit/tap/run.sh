#!/usr/bin/env bash
# Build and run the JTAG access unit testbench (TAP, bridge and lb_acc), extra
# arguments go to the simulation
set -u -o pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${root}/build/tap"
out="${LB_BUILD_DIR:-${build}}"
mkdir -p "${build}" "${out}"

if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR="${CCACHE_DIR:-${build}/ccache}"
fi

coverage=(--coverage-line --coverage-expr --coverage-user dv/coverage.vlt)
[[ -z "${LB_NO_COVERAGE:-}" ]] || coverage=()

# tap and tap_meta share one build, which Verilator skips when no input has changed. It
# reads the sources by their paths from the repository root, so that the C++ it generates
# is the same in every copy of the tree and ccache can reuse it.
if ! (cd "${root}" && flock "${build}.lock" timeout 900 verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
  -CFLAGS -O1 --timescale 1ns/1ps --top-module lb_tap_tb --Mdir "${build}/obj" -o lb_tap_tb \
  "${coverage[@]}" \
  rtl/lb_pkg.sv \
  rtl/lb_sync.sv \
  rtl/lb_rst_sync.sv \
  rtl/lb_tap.sv \
  rtl/lb_jtag_bridge.sv \
  rtl/lb_acc.sv \
  dv/unit/lb_reg_model_pkg.sv \
  dv/unit/tap/lb_tap_model_pkg.sv \
  dv/unit/tap/lb_tap_jtag_bfm.sv \
  dv/unit/tap/lb_tap_tb.sv >"${build}/build.log" 2>&1); then
  tail -n 40 "${build}/build.log"
  echo "FAIL"
  exit 1
fi

# Verilator's own report lines start with "- " and would follow the verdict
timeout 60 "${build}/obj/lb_tap_tb" +verilator+quiet "$@" 2>&1 | grep -v '^- ' | tee "${out}/sim.log"
status=${PIPESTATUS[0]}
if [[ ${status} -ne 0 ]] || [[ "$(tail -n 1 "${out}/sim.log")" != "PASS" ]]; then
  [[ "$(tail -n 1 "${out}/sim.log")" == "FAIL" ]] || echo "FAIL"
  exit 1
fi
