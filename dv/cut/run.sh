#!/usr/bin/env bash
# Self-test of the testbench CUT: lint, 2-state and 4-state simulation, synthesis
set -u -o pipefail

cd "$(dirname "$0")/../.."
build=build/cut
mkdir -p "$build"
mapfile -t cut_files < dv/cut/lb_tb_cut.f
failures=0

# Verilator's default -Os makes the C++ build of 8,000 inlined flops take
# minutes, while -O1 builds in under one and runs faster
verilator_opt=(-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0")

note() {
  printf '%s\n' "$*"
}

fail() {
  note "FAIL: $*"
  failures=$((failures + 1))
}

elapsed() {
  python3 -c "import sys; print(f'{float(sys.argv[2]) - float(sys.argv[1]):.1f}')" "$1" "$2"
}

# The CUT alone leaves some lb_pkg constants unused
cat > "$build/lint.vlt" <<'EOF'
`verilator_config
lint_off -rule UNUSEDPARAM -file "*lb_pkg.sv"
EOF

# Lint
if verilator --lint-only -Wall --top-module lb_tb_cut "$build/lint.vlt" rtl/lb_pkg.sv \
    "${cut_files[@]}" > "$build/lint_verilator.log" 2>&1; then
  note "verilator lint: clean"
else
  fail "verilator lint (see $build/lint_verilator.log)"
fi
if slang -Werror --quiet --top lb_tb_cut rtl/lb_pkg.sv "${cut_files[@]}" \
    > "$build/lint_slang.log" 2>&1; then
  note "slang: clean"
else
  fail "slang (see $build/lint_slang.log)"
fi

# 2-state self-test and shift throughput
start=$(date +%s.%N)
if verilator --binary --timing --assert -Wall -j 2 --timescale 1ns/10ps "${verilator_opt[@]}" \
    --top-module lb_tb_cut_selftest -Mdir "$build/verilator" -o lb_tb_cut_selftest \
    "$build/lint.vlt" rtl/lb_pkg.sv "${cut_files[@]}" dv/cut/lb_tb_cut_selftest.sv \
    > "$build/verilator_build.log" 2>&1; then
  note "verilator build: $(elapsed "$start" "$(date +%s.%N)") s"
  "$build/verilator/lb_tb_cut_selftest" > "$build/selftest.log" 2>&1
  grep -E '^(cells|  chains|ERROR|[0-9]+ checks)' "$build/selftest.log"
  if [ "$(grep -E '^(PASS|FAIL)$' "$build/selftest.log" | tail -n 1)" = "PASS" ]; then
    note "verilator self-test: pass"
  else
    fail "verilator self-test (see $build/selftest.log)"
  fi
  start=$(date +%s.%N)
  "$build/verilator/lb_tb_cut_selftest" +speed=1000000 > "$build/speed.log" 2>&1
  if grep -qx PASS "$build/speed.log"; then
    note "verilator 1,000,000 shift cycles (divide 4): $(elapsed "$start" "$(date +%s.%N)") s"
  else
    fail "speed run (see $build/speed.log)"
  fi
else
  fail "verilator build (see $build/verilator_build.log)"
fi

# 4-state X containment. Icarus 13 cannot parse the named struct patterns of
# the default program in lb_pkg, and the CUT needs only the types, so we
# compile a copy without the two default constants.
awk '/^  localparam lb_(prog|cfg)_t LB_/ {skip = 1}
     skip && /^  };/ {skip = 0; next}
     !skip' rtl/lb_pkg.sv > "$build/lb_pkg_icarus.sv"
if iverilog -g2012 -o "$build/selftest.vvp" -s lb_tb_cut_selftest "$build/lb_pkg_icarus.sv" \
    "${cut_files[@]}" dv/cut/lb_tb_cut_selftest.sv > "$build/icarus_build.log" 2>&1; then
  start=$(date +%s.%N)
  vvp -n "$build/selftest.vvp" +xcheck=1 > "$build/xcheck.log" 2>&1
  grep -E '^(chain .* X|ERROR|[0-9]+ checks)' "$build/xcheck.log"
  if [ "$(grep -E '^(PASS|FAIL)$' "$build/xcheck.log" | tail -n 1)" = "PASS" ]; then
    note "icarus X containment: pass ($(elapsed "$start" "$(date +%s.%N)") s)"
  else
    fail "icarus X containment (see $build/xcheck.log)"
  fi
else
  fail "icarus build (see $build/icarus_build.log)"
fi

# Gate netlist with the RAM as a blackbox
{
  echo "read_slang rtl/lb_pkg.sv ${cut_files[*]} --top lb_tb_cut"
  echo "synth -flatten -top lb_tb_cut"
  echo "tee -o $build/synth_stat.txt stat"
  echo "check -assert"
} > "$build/synth.ys"
if yosys -q -l "$build/synth.log" "$build/synth.ys" > /dev/null 2>&1; then
  flops=$(awk '/\$_DFF/ {sum += $1} END {print sum + 0}' "$build/synth_stat.txt")
  rams=$(awk '$2 == "lb_tb_ram" {print $1}' "$build/synth_stat.txt")
  cells=$(awk '/^cells / {print $2}' "$build/selftest.log" 2>/dev/null)
  note "yosys: $flops flops, ${rams:-0} blackbox RAM"
  if [ -z "$cells" ] || [ "$flops" != "$cells" ] || [ "${rams:-0}" != "1" ]; then
    fail "netlist has $flops flops and ${rams:-0} RAM, expected ${cells:-?} and 1"
  fi
else
  fail "yosys synthesis (see $build/synth.log)"
fi

if [ "$failures" -eq 0 ]; then
  echo PASS
else
  echo FAIL
  exit 1
fi
