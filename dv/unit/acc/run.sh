#!/usr/bin/env bash
# lb_acc unit test in Verilator, with a compile check of the software register header
set -u -o pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${LB_BUILD_DIR:-$root/build/cmpacc/acc}
mkdir -p "$build"

fail() {
  echo "$1"
  echo "FAIL"
  exit 1
}

printf '#include "lb_regs.h"\nuint32_t lb_probe(uint32_t v) { return LB_FIELD_GET(v, LB_STATUS_ERR) + LB_WPLANE(3, 2); }\n' \
  >"$build/lb_regs_check.c"
cc -std=c99 -Wall -Wextra -pedantic -Werror -I"$root/sw" -c "$build/lb_regs_check.c" \
  -o "$build/lb_regs_check.o" || fail "sw/lb_regs.h does not compile"

# The testbench needs no C++ optimization, and a cold build dominates the run time.
if command -v ccache >/dev/null; then
  export OBJCACHE=${OBJCACHE:-ccache}
  export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
fi

coverage=(--coverage-line --coverage-expr --coverage-user dv/coverage.vlt)
[[ -z "${LB_NO_COVERAGE:-}" ]] || coverage=()

# Verilator reads the sources by their paths from the repository root, so that the C++
# it generates is the same in every copy of the tree and ccache can reuse it.
(cd "$root" && timeout 600 verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
  -CFLAGS -O0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  "${coverage[@]}" \
  -Mdir "$build/obj" --top-module lb_acc_tb \
  rtl/lb_pkg.sv rtl/lb_const_pkg.sv rtl/lb_acc.sv \
  dv/unit/lb_reg_model_pkg.sv dv/unit/acc/lb_acc_bench.sv dv/unit/acc/lb_acc_tb.sv \
  >"$build/verilator_build.log" 2>&1) \
  || fail "Verilator build failed, see $build/verilator_build.log"
timeout 60 "$build/obj/Vlb_acc_tb" +verilator+quiet | tee "$build/sim.log"
status=$?
grep -q "^RESULT: ok" "$build/sim.log" || status=1

if [ "$status" -eq 0 ]; then
  echo "PASS"
  exit 0
fi
echo "FAIL"
exit 1
