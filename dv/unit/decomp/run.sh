#!/usr/bin/env bash
# Unit test of the decompressor and compactor. Prints PASS or FAIL last and exits non-zero on failure.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${LB_BUILD_DIR:-$root/build/decomp}
mkdir -p "$build"

fail() {
  echo "$1"
  echo "FAIL"
  exit 1
}

command -v verilator >/dev/null || fail "verilator not found"

coverage=(--coverage-line --coverage-expr --coverage-user dv/coverage.vlt)
[[ -z "${LB_NO_COVERAGE:-}" ]] || coverage=()

# The project waivers cover the shared packages and the assertion resets
# Verilator reads the sources by their paths from the repository root, so that the C++
# it generates is the same in every copy of the tree and ccache can reuse it.
(cd "$root" && verilator --binary --timing --assert -Wall --timescale 1ns/1ps \
  -j 2 --build-jobs 2 -Mdir "$build/obj" --top-module lb_decomp_tb -o sim \
  "${coverage[@]}" \
  rtl/lb_lint.vlt \
  rtl/lb_pkg.sv \
  rtl/lb_const_pkg.sv \
  rtl/lb_occ.sv \
  rtl/lb_decomp.sv \
  rtl/lb_hold.sv \
  rtl/lb_cmp.sv \
  rtl/lb_compact.sv \
  dv/unit/decomp/lb_decomp_model_pkg.sv \
  dv/unit/decomp/lb_decomp_env.sv \
  dv/unit/decomp/lb_decomp_tb.sv >"$build/build.log" 2>&1) || {
  tail -40 "$build/build.log"
  fail "build failed"
}

timeout 50 "$build/obj/sim" >"$build/sim.log" 2>&1
status=$?
grep -v -E '^(PASS|FAIL)$' "$build/sim.log"
[ $status -eq 0 ] || fail "simulator exit status $status"
verdict=$(grep -E '^(PASS|FAIL)$' "$build/sim.log" | tail -n 1)
[ "$verdict" = "PASS" ] || fail "no PASS from the simulation"
echo "PASS"
