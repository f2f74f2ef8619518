#!/usr/bin/env bash
# Run the memory BIST proof harnesses in Verilator on random stimulus, with their concurrent twins
set -uo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../../.." && pwd)"
build="${LB_BUILD_DIR:-${root}/build/mb_fv_twins}"
mkdir -p "${build}"

if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR="${CCACHE_DIR:-${build}/ccache}"
fi

coverage=(--coverage-line --coverage-expr --coverage-user "${root}/dv/coverage.vlt")
[[ -z "${LB_NO_COVERAGE:-}" ]] || coverage=()

# The harnesses bring their own RAM wrapper, in place of the one in rtl/
if ! verilator --binary --timing --assert -Wall -Wno-fatal -O2 -j 2 \
  --top-module lb_tb_fv_twins --Mdir "${build}/obj" -o lb_tb_fv_twins \
  "${coverage[@]}" \
  "${root}/rtl/lb_mbist_pkg.sv" \
  "${root}/rtl/lb_sync.sv" \
  "${root}/rtl/lb_mbist_bira_sub.sv" \
  "${root}/rtl/lb_mbist_bira.sv" \
  "${root}/rtl/lb_mbist_collar.sv" \
  "${root}/rtl/lb_mbist_agen.sv" \
  "${root}/rtl/lb_mbist_seq.sv" \
  "${root}/dv/formal/lb_fv_mbist_ram.sv" \
  "${root}/dv/formal/lb_fv_mbist_bira.sv" \
  "${root}/dv/formal/lb_fv_mbist_collar.sv" \
  "${root}/dv/formal/lb_fv_mbist_run.sv" \
  "${root}/dv/formal/lb_fv_mbist_bus.sv" \
  "${here}/lb_tb_fv_twins.sv" >"${build}/build.log" 2>&1; then
  tail -n 40 "${build}/build.log"
  echo "FAIL"
  exit 1
fi

# Verilator's own report lines start with "- " and would follow the verdict
timeout 60 "${build}/obj/lb_tb_fv_twins" +verilator+quiet "$@" | grep -v '^- ' | tee "${build}/run.log"
status=${PIPESTATUS[0]}
if [[ ${status} -ne 0 ]] || [[ "$(tail -n 1 "${build}/run.log")" != "PASS" ]]; then
  [[ "$(tail -n 1 "${build}/run.log")" == "FAIL" ]] || echo "FAIL"
  exit 1
fi
