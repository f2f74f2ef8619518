#!/usr/bin/env bash
# Gate-level tests of the synthesized lb_mfg: run_mfg.sh NETLIST
set -euo pipefail

netlist=${1:?usage: run_mfg.sh NETLIST}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
build=$root/build/gls-mfg
mkdir -p "$build"

if [[ ! -f "$netlist" ]]; then
  echo "no netlist at $netlist (make synth-lb_mfg)"
  echo FAIL
  exit 1
fi
models=("$cells"/*RVT*.v "$cells"/empty.v)
for model in "${models[@]}"; do
  [[ -f "$model" ]] || { echo "no cell models in $cells"; echo FAIL; exit 1; }
done
status=0

# The testbench instantiates lb_mfg, which dv/gls/lb_gls_mfg.sv wraps around the netlist
sed 's/^module lb_mfg(/module lb_mfg_netlist(/' "$netlist" > "$build/lb_mfg_netlist.v"

# JTAG register access in the manufacturing testbench: Verilator, the flops starting at
# random values, with the sequential cells of lb_gls_cells.sv as in run.sh
vmodels=("$cells"/empty.v)
for model in "$cells"/*RVT*.v; do
  [[ "$model" == *_SEQ_* ]] || vmodels+=("$model")
done
if verilator --binary --timing --assert -j 2 --build-jobs 2 --no-sched-zero-delay \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" --x-initial unique --x-assign unique \
    -Wno-fatal -Wno-lint -Wno-style \
    --timescale 1ns/10ps --top-module lb_mfg_tb_top -Mdir "$build/jtag" -o lb_gls_mfg \
    +incdir+dv/mfg rtl/lb_pkg.sv rtl/lb_const_pkg.sv -f dv/cut/lb_tb_cut.f \
    -f dv/gls/lb_gls_mfg.f "$build/lb_mfg_netlist.v" "${vmodels[@]}" dv/gls/lb_gls_cells.sv \
    > "$build/jtag.build.log" 2>&1; then
  start=$(date +%s)
  "$build/jtag/lb_gls_mfg" +verilator+rand+reset+2 +TEST=gls_jtag 2>&1 \
    | tee "$build/jtag.log" || true
  echo "wall-clock $(( $(date +%s) - start )) s"
  [[ "$(grep -E '^(PASS|FAIL)$' "$build/jtag.log" | tail -n 1)" == "PASS" ]] || status=1
else
  tail -40 "$build/jtag.build.log"
  echo "gls_mfg_jtag: build failed"
  status=1
fi

# Reset from X: Icarus with the library's cell models, every control output known from the
# reset on
if iverilog -g2012 -o "$build/xreset.vvp" -s lb_gls_mfg_xreset \
    dv/gls/lb_gls_mfg_xreset.sv "$netlist" "${models[@]}" > "$build/xreset.build.log" 2>&1; then
  start=$(date +%s)
  vvp -n "$build/xreset.vvp" 2>&1 | tee "$build/xreset.log"
  echo "wall-clock $(( $(date +%s) - start )) s"
  [[ "$(grep -E '^(PASS|FAIL)$' "$build/xreset.log" | tail -n 1)" == "PASS" ]] || status=1
else
  tail -20 "$build/xreset.build.log"
  echo "gls_mfg_xreset: build failed"
  status=1
fi

if [[ $status -eq 0 ]]; then
  echo PASS
else
  echo FAIL
fi
exit $status
