#!/usr/bin/env bash
# Unit test of lb_seq. Prints PASS or FAIL last and exits non-zero on failure.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/seq}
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
  -j 2 --build-jobs 2 -Mdir "$build/obj" --top-module tb_lb_seq -o sim \
  "${coverage[@]}" \
  -Irtl \
  rtl/lb_lint.vlt \
  rtl/lb_pkg.sv \
  rtl/lb_seq_timer.sv \
  rtl/lb_seq_check.sv \
  rtl/lb_seq_sched.sv \
  rtl/lb_seq.sv \
  dv/unit/seq/lb_seq_model_pkg.sv \
  dv/unit/seq/lb_seq_env.sv \
  dv/unit/seq/tb_lb_seq.sv >"$build/build.log" 2>&1) || {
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
