#!/usr/bin/env bash
# Gate-level tests of the synthesized lb_mbist_top: run_mbist.sh NETLIST
set -euo pipefail

netlist=${1:?usage: run_mbist.sh NETLIST}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
build=$root/build/gls-mbist
mkdir -p "$build"

if [[ ! -f "$netlist" ]]; then
  echo "no netlist at $netlist (make synth-lb_mbist_top)"
  echo FAIL
  exit 1
fi
models=("$cells"/*RVT*.v "$cells"/empty.v)
for model in "${models[@]}"; do
  [[ -f "$model" ]] || { echo "no cell models in $cells"; echo FAIL; exit 1; }
done
netlist=$(realpath "$netlist")
status=0

# POST with repair and functional traffic: Verilator, the flops starting at random values,
# with the sequential cells of lb_gls_cells.sv as in run.sh. Icarus takes over an hour for
# the 26,562-cycle POST on this netlist.
vmodels=("$cells"/empty.v)
for model in "$cells"/*RVT*.v; do
  [[ "$model" == *_SEQ_* ]] || vmodels+=("$model")
done
if verilator --binary --timing --assert -j 2 --build-jobs 2 --no-sched-zero-delay \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" --x-initial unique --x-assign unique \
    -Wno-fatal -Wno-lint -Wno-style \
    --timescale 1ns/10ps --top-module lb_gls_mbist -Mdir "$build/repair" -o lb_gls_mbist \
    dv/gls/lb_gls_mbist.sv dv/gls/lb_gls_fakeram.sv "$netlist" "${vmodels[@]}" \
    dv/gls/lb_gls_cells.sv > "$build/repair.build.log" 2>&1; then
  start=$(date +%s)
  "$build/repair/lb_gls_mbist" +verilator+rand+reset+2 2>&1 | tee "$build/repair.log" || true
  echo "wall-clock $(( $(date +%s) - start )) s"
  [[ "$(grep -E '^(PASS|FAIL)$' "$build/repair.log" | tail -n 1)" == "PASS" ]] || status=1
else
  tail -40 "$build/repair.build.log"
  echo "gls_mbist_repair: build failed"
  status=1
fi

# Reset from X: Icarus, every control output known through the reset and the POST start
if iverilog -g2012 -o "$build/xreset.vvp" -s lb_gls_mbist \
    dv/gls/lb_gls_mbist.sv dv/gls/lb_gls_fakeram.sv "$netlist" "${models[@]}" \
    > "$build/xreset.build.log" 2>&1; then
  vvp -n "$build/xreset.vvp" +xreset=1000 2>&1 | tee "$build/xreset.log"
  [[ "$(grep -E '^(PASS|FAIL)$' "$build/xreset.log" | tail -n 1)" == "PASS" ]] || status=1
else
  tail -20 "$build/xreset.build.log"
  echo "gls_mbist_xreset: build failed"
  status=1
fi

if [[ $status -eq 0 ]]; then
  echo PASS
else
  echo FAIL
fi
exit $status
