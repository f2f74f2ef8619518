#!/usr/bin/env bash
# Build and run the lb_occ unit testbench, extra arguments go to the simulation (+seed=N)
set -uo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${LB_BUILD_DIR:-${root}/build/occ}"
mkdir -p "${build}"

# Reuse compiled runtime objects between runs
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR="${CCACHE_DIR:-${build}/ccache}"
fi

coverage=(--coverage-line --coverage-expr --coverage-user dv/coverage.vlt)
[[ -z "${LB_NO_COVERAGE:-}" ]] || coverage=()

# Verilator reads the sources by their paths from the repository root, so that the C++
# it generates is the same in every copy of the tree and ccache can reuse it.
if ! (cd "${root}" && verilator --binary --timing --assert -Wall -Wno-fatal -O2 -j 2 \
  --top-module lb_tb_occ --Mdir "${build}/obj" -o lb_tb_occ \
  "${coverage[@]}" \
  rtl/lb_pkg.sv \
  rtl/lb_occ.sv \
  dv/unit/occ/lb_tb_occ_model_pkg.sv \
  dv/unit/occ/lb_tb_occ.sv >"${build}/build.log" 2>&1); then
  tail -n 40 "${build}/build.log"
  echo "FAIL"
  exit 1
fi

# Verilator's own report lines start with "- " and would follow the verdict
timeout 60 "${build}/obj/lb_tb_occ" +verilator+quiet "$@" | grep -v '^- ' | tee "${build}/sim.log"
status=${PIPESTATUS[0]}
if [[ ${status} -ne 0 ]] || [[ "$(tail -n 1 "${build}/sim.log")" != "PASS" ]]; then
  [[ "$(tail -n 1 "${build}/sim.log")" == "FAIL" ]] || echo "FAIL"
  exit 1
fi
