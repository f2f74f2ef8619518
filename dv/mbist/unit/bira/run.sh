#!/usr/bin/env bash
# Build and run the lb_mbist_bira unit testbench
set -uo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../../.." && pwd)"
build="${LB_BUILD_DIR:-${root}/build/mb_bira}"
mkdir -p "${build}"

if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR="${CCACHE_DIR:-${build}/ccache}"
fi

coverage=(--coverage-line --coverage-expr --coverage-user dv/coverage.vlt)
[[ -z "${LB_NO_COVERAGE:-}" ]] || coverage=()

# -O1 builds in about half the time of the default -Os and runs as fast (-O0 runs ten
# times slower). Sources are named from the repository root, so that every copy of the
# tree generates the same C++ and ccache can reuse it.
if ! (cd "${root}" && verilator --binary --timing --assert -Wall -Wno-fatal -O2 -j 2 \
  -MAKEFLAGS "OPT_FAST=-O1" \
  --top-module lb_tb_bira --Mdir "${build}/obj" -o lb_tb_bira \
  "${coverage[@]}" \
  rtl/lb_mbist_pkg.sv \
  rtl/lb_mbist_bira_sub.sv \
  rtl/lb_mbist_bira.sv \
  dv/mbist/unit/bira/lb_tb_bira_model_pkg.sv \
  dv/mbist/unit/bira/lb_tb_bira_agent.sv \
  dv/mbist/unit/bira/lb_tb_bira.sv >"${build}/build.log" 2>&1); then
  tail -n 40 "${build}/build.log"
  echo "FAIL"
  exit 1
fi

# Verilator's own report lines start with "- " and would follow the verdict
timeout 180 "${build}/obj/lb_tb_bira" +verilator+quiet "$@" | grep -v '^- ' | tee "${build}/run.log"
status=${PIPESTATUS[0]}
if [[ ${status} -ne 0 ]] || [[ "$(tail -n 1 "${build}/run.log")" != "PASS" ]]; then
  [[ "$(tail -n 1 "${build}/run.log")" == "FAIL" ]] || echo "FAIL"
  exit 1
fi
