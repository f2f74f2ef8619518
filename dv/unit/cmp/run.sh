#!/usr/bin/env bash
# lb_cmp unit test: RTL in Verilator, then the Yosys netlist in Icarus with X injection
set -u -o pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
unit=$root/dv/unit/cmp
build=${LB_BUILD_DIR:-$root/build/cmpacc/cmp}
mkdir -p "$build"

fail() {
  echo "$1"
  echo "FAIL"
  exit 1
}

poly=$(sed -n "s/.*MISR_POLY = 64'h\([0-9A-Fa-f]*\);.*/\1/p" "$root/rtl/lb_const_pkg.sv")
[ -n "$poly" ] || fail "MISR_POLY not found in lb_const_pkg.sv"
define="LB_MISR_POLY=64'h$poly"

rtl=("$root/rtl/lb_pkg.sv" "$root/rtl/lb_const_pkg.sv" "$root/rtl/lb_cmp.sv")

# Two-state run of the RTL with assertions
# The testbench needs no C++ optimization, and a cold build dominates the run time.
if command -v ccache >/dev/null; then
  export OBJCACHE=${OBJCACHE:-ccache}
  export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
fi

coverage=(--coverage-line --coverage-expr --coverage-user "$root/dv/coverage.vlt")
[[ -z "${LB_NO_COVERAGE:-}" ]] || coverage=()

timeout 120 verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
  -CFLAGS -O0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  "${coverage[@]}" \
  -Mdir "$build/obj" -I"$unit" "-D$define" --top-module lb_cmp_tb \
  "${rtl[@]}" "$unit/lb_cmp_flat.sv" "$unit/lb_cmp_tb.sv" >"$build/verilator_build.log" 2>&1 \
  || fail "Verilator build failed, see $build/verilator_build.log"
timeout 60 "$build/obj/Vlb_cmp_tb" +verilator+quiet +runs=60 | tee "$build/rtl.log"
rtl_status=$?
grep -q "^RESULT: ok" "$build/rtl.log" || rtl_status=1

# Four-state run of the synthesized netlist, with X on every masked sample
timeout 60 yosys -q -l "$build/yosys.log" -p "read_slang -DSYNTHESIS -I $unit ${rtl[*]} \
  $unit/lb_cmp_flat.sv --top lb_cmp_flat; synth -flatten -top lb_cmp_flat; opt_clean -purge; \
  write_verilog -noattr $build/lb_cmp_flat_netlist.v" >/dev/null 2>&1 \
  || fail "Yosys failed, see $build/yosys.log"
timeout 60 iverilog -g2012 -I"$unit" "-D$define" -DLB_X_MODE -o "$build/x.vvp" \
  "$build/lb_cmp_flat_netlist.v" "$unit/lb_cmp_tb.sv" >"$build/iverilog.log" 2>&1 \
  || fail "Icarus build failed, see $build/iverilog.log"
timeout 60 vvp -n "$build/x.vvp" +runs=8 | tee "$build/x.log"
x_status=$?
grep -q "^RESULT: ok" "$build/x.log" || x_status=1

if [ "$rtl_status" -eq 0 ] && [ "$x_status" -eq 0 ]; then
  echo "PASS"
  exit 0
fi
echo "FAIL"
exit 1
