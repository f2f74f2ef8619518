#!/usr/bin/env bash
# Build and run the lb_prpg and lb_hold unit testbench, extra arguments go to the simulation
set -uo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${LB_BUILD_DIR:-${root}/build/stim}"
mkdir -p "${build}"

if ! verilator --binary --timing --assert -j 2 \
  --top-module lb_tb_stim --Mdir "${build}/obj" -o lb_tb_stim \
  --coverage-line --coverage-expr --coverage-user "${root}/dv/coverage.vlt" \
  "${root}/rtl/lb_pkg.sv" \
  "${root}/rtl/lb_const_pkg.sv" \
  "${root}/rtl/lb_prpg.sv" \
  "${root}/rtl/lb_hold.sv" \
  "${here}/lb_tb_stim_model_pkg.sv" \
  "${here}/lb_tb_stim.sv" >"${build}/build.log" 2>&1; then
  tail -n 40 "${build}/build.log"
  echo "FAIL"
  exit 1
fi

timeout 60 "${build}/obj/lb_tb_stim" +verilator+quiet "$@" | tee "${build}/run.log"
status=${PIPESTATUS[0]}
if [[ ${status} -ne 0 ]] || [[ "$(tail -n 1 "${build}/run.log")" != "PASS" ]]; then
  [[ "$(tail -n 1 "${build}/run.log")" == "FAIL" ]] || echo "FAIL"
  exit 1
fi
