#!/usr/bin/env bash
# 4-state X check: the lb_field netlist from Yosys on the CUT model in Icarus
set -euo pipefail

cd "$(dirname "$0")/../.."
build=${LB_XCHECK_BUILD:-build/xcheck}
mkdir -p "$build"
mapfile -t cut_files < dv/cut/lb_tb_cut.f
mapfile -t rtl_files < <(grep -v '^//' rtl/lb_field.f)

# Netlist of the field build with the CUT's configuration. write_verilog has no form for
# $bwmux cells, so bwmuxmap turns them into gates.
yosys -q -l "$build/yosys.log" -p "read_slang -D SYNTHESIS -I dv/xcheck --top lb_xcheck_field \
  ${rtl_files[*]} dv/cut/lb_tb_cut_plan_pkg.sv dv/cut/lb_tb_cut_pkg.sv dv/xcheck/lb_xcheck_field.sv; \
  hierarchy -check -top lb_xcheck_field; proc; flatten; opt; bwmuxmap; \
  write_verilog -noattr $build/lb_xcheck_field.v" > /dev/null \
  || { tail -20 "$build/yosys.log"; echo FAIL; exit 1; }

# Icarus takes lb_pkg without the default program constants, like the CUT self-test, and
# lb_const_pkg with its polynomials only, because it has no packed array parameters
awk '/^  localparam lb_(prog|cfg)_t LB_/ {skip = 1}
     skip && /^  };/ {skip = 0; next}
     !skip' rtl/lb_pkg.sv > "$build/lb_pkg_icarus.sv"
grep -E '^(package|endpackage)|_POLY = ' rtl/lb_const_pkg.sv > "$build/lb_const_pkg_icarus.sv"
iverilog -g2012 -I dv/xcheck -o "$build/xcheck.vvp" -s lb_xcheck_tb "$build/lb_pkg_icarus.sv" \
  "$build/lb_const_pkg_icarus.sv" \
  "${cut_files[@]}" "$build/lb_xcheck_field.v" dv/tb/lb_tb_clock.sv dv/xcheck/lb_xcheck_tb.sv \
  > "$build/iverilog.log" 2>&1 || { tail -20 "$build/iverilog.log"; echo FAIL; exit 1; }

# vvp reports the $finish after the result line
set +e
vvp -n "$build/xcheck.vvp" | tee "$build/xcheck.log"
set -e
if [[ "$(grep -E '^(PASS|FAIL)$' "$build/xcheck.log" | tail -n 1)" == "PASS" ]]; then
  echo PASS
  exit 0
fi
echo FAIL
exit 1
