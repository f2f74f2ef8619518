#!/usr/bin/env bash
# Build and run the lb_prpg and lb_hold unit testbench, extra arguments go to the simulation
set -uo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${LB_BUILD_DIR:-${root}/build/stim}"
mkdir -p "${build}"

coverage=(--coverage-line --coverage-expr --coverage-user dv/coverage.vlt)
[[ -z "${LB_NO_COVERAGE:-}" ]] || coverage=()

# Verilator reads the sources by their paths from the repository root, so that the C++
# it generates is the same in every copy of the tree and ccache can reuse it.
if ! (cd "${root}" && verilator --binary --timing --assert -j 2 \
  --top-module lb_tb_stim --Mdir "${build}/obj" -o lb_tb_stim \
  "${coverage[@]}" \
  rtl/lb_pkg.sv \
  rtl/lb_const_pkg.sv \
  rtl/lb_prpg.sv \
  rtl/lb_hold.sv \
  dv/unit/stim/lb_tb_stim_model_pkg.sv \
  dv/unit/stim/lb_tb_stim.sv >"${build}/build.log" 2>&1); then
  tail -n 40 "${build}/build.log"
  echo "FAIL"
  exit 1
fi

timeout 60 "${build}/obj/lb_tb_stim" +verilator+quiet "$@" | tee "${build}/sim.log"
status=${PIPESTATUS[0]}
if [[ ${status} -ne 0 ]] || [[ "$(tail -n 1 "${build}/sim.log")" != "PASS" ]]; then
  [[ "$(tail -n 1 "${build}/sim.log")" == "FAIL" ]] || echo "FAIL"
  exit 1
fi
