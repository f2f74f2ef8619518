#!/usr/bin/env bash
# Build and run the JTAG access unit testbench (TAP, bridge and lb_acc), extra
# arguments go to the simulation
set -u -o pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${LB_BUILD_DIR:-${root}/build/tap}"
mkdir -p "${build}"

if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR="${CCACHE_DIR:-${build}/ccache}"
fi

if ! timeout 900 verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
  -CFLAGS -O1 --timescale 1ns/1ps --top-module lb_tap_tb --Mdir "${build}/obj" -o lb_tap_tb \
  --coverage-line --coverage-expr --coverage-user "${root}/dv/coverage.vlt" \
  "${root}/rtl/lb_pkg.sv" \
  "${root}/rtl/lb_sync.sv" \
  "${root}/rtl/lb_rst_sync.sv" \
  "${root}/rtl/lb_tap.sv" \
  "${root}/rtl/lb_jtag_bridge.sv" \
  "${root}/rtl/lb_acc.sv" \
  "${root}/dv/unit/lb_reg_model_pkg.sv" \
  "${here}/lb_tap_model_pkg.sv" \
  "${here}/lb_tap_jtag_bfm.sv" \
  "${here}/lb_tap_tb.sv" >"${build}/build.log" 2>&1; then
  tail -n 40 "${build}/build.log"
  echo "FAIL"
  exit 1
fi

# Verilator's own report lines start with "- " and would follow the verdict
timeout 60 "${build}/obj/lb_tap_tb" +verilator+quiet "$@" 2>&1 | grep -v '^- ' | tee "${build}/run.log"
status=${PIPESTATUS[0]}
if [[ ${status} -ne 0 ]] || [[ "$(tail -n 1 "${build}/run.log")" != "PASS" ]]; then
  [[ "$(tail -n 1 "${build}/run.log")" == "FAIL" ]] || echo "FAIL"
  exit 1
fi
