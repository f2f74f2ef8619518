#!/usr/bin/env bash
# Build and run the lb_lockstep_queue unit testbench
set -uo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../../.." && pwd)"
build="${LB_BUILD_DIR:-${root}/build/ls_queue}"
mkdir -p "${build}"

if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR="${CCACHE_DIR:-${build}/ccache}"
fi

coverage=(--coverage-line --coverage-expr --coverage-user dv/coverage.vlt)
[[ -z "${LB_NO_COVERAGE:-}" ]] || coverage=()

# The agents' coroutines come out as over 20 MB of C++, which takes two minutes at -Os
# and 30 s at -O0, while the run takes under a minute either way. Sources are named
# from the repository root, so that every copy of the tree generates the same C++ and
# ccache can reuse it.
if ! (cd "${root}" && verilator --binary --timing --assert -Wall -Wno-fatal -O2 -j 2 \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0" \
  --top-module lb_tb_queue --Mdir "${build}/obj" -o lb_tb_queue \
  "${coverage[@]}" \
  rtl/lb_lockstep_pkg.sv \
  rtl/lb_lockstep_queue.sv \
  dv/lockstep/unit/queue/lb_tb_queue_agent.sv \
  dv/lockstep/unit/queue/lb_tb_queue.sv >"${build}/build.log" 2>&1); then
  tail -n 40 "${build}/build.log"
  echo "FAIL"
  exit 1
fi

# Verilator's own report lines start with "- " and would follow the verdict
timeout 300 "${build}/obj/lb_tb_queue" +verilator+quiet "$@" | grep -v '^- ' | tee "${build}/run.log"
status=${PIPESTATUS[0]}
if [[ ${status} -ne 0 ]] || [[ "$(tail -n 1 "${build}/run.log")" != "PASS" ]]; then
  [[ "$(tail -n 1 "${build}/run.log")" == "FAIL" ]] || echo "FAIL"
  exit 1
fi
