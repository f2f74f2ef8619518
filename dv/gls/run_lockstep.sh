#!/usr/bin/env bash
# Gate-level tests of the synthesized lb_lockstep_top: run_lockstep.sh NETLIST
set -euo pipefail

netlist=${1:?usage: run_lockstep.sh NETLIST}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
build=$root/build/gls-lockstep
mkdir -p "$build"

if [[ ! -f "$netlist" ]]; then
  echo "no netlist at $netlist (make synth-lb_lockstep_top)"
  echo FAIL
  exit 1
fi
models=("$cells"/*RVT*.v "$cells"/empty.v)
for model in "${models[@]}"; do
  [[ -f "$model" ]] || { echo "no cell models in $cells"; echo FAIL; exit 1; }
done
netlist=$(realpath "$netlist")
status=0

# Self-test, traffic and a mismatch: Verilator, the flops starting at random values, with
# the sequential cells of lb_gls_cells.sv as in run.sh
vmodels=("$cells"/empty.v)
for model in "$cells"/*RVT*.v; do
  [[ "$model" == *_SEQ_* ]] || vmodels+=("$model")
done
if verilator --binary --timing --assert -j 2 --build-jobs 2 --no-sched-zero-delay \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" --x-initial unique --x-assign unique \
    -Wno-fatal -Wno-lint -Wno-style \
    --timescale 1ns/10ps --top-module lb_gls_lockstep -Mdir "$build/mismatch" -o lb_gls_lockstep \
    rtl/lb_lockstep_pkg.sv dv/lockstep/lb_ls_tb_pkg.sv dv/lockstep/lb_ls_tb_core.sv \
    dv/gls/lb_gls_lockstep.sv "$netlist" "${vmodels[@]}" dv/gls/lb_gls_cells.sv \
    > "$build/mismatch.build.log" 2>&1; then
  start=$(date +%s)
  "$build/mismatch/lb_gls_lockstep" +verilator+rand+reset+2 2>&1 | tee "$build/mismatch.log" || true
  echo "wall-clock $(( $(date +%s) - start )) s"
  [[ "$(grep -E '^(PASS|FAIL)$' "$build/mismatch.log" | tail -n 1)" == "PASS" ]] || status=1
else
  tail -40 "$build/mismatch.build.log"
  echo "gls_lockstep_mismatch: build failed"
  status=1
fi

# Reset from X: Icarus with the library's cell models, every control output known from the
# reset on
if iverilog -g2012 -o "$build/xreset.vvp" -s lb_gls_lockstep_xreset \
    dv/gls/lb_gls_lockstep_xreset.sv dv/gls/lb_gls_lockstep_core.sv "$netlist" "${models[@]}" \
    > "$build/xreset.build.log" 2>&1; then
  start=$(date +%s)
  vvp -n "$build/xreset.vvp" 2>&1 | tee "$build/xreset.log"
  echo "wall-clock $(( $(date +%s) - start )) s"
  [[ "$(grep -E '^(PASS|FAIL)$' "$build/xreset.log" | tail -n 1)" == "PASS" ]] || status=1
else
  tail -20 "$build/xreset.build.log"
  echo "gls_lockstep_xreset: build failed"
  status=1
fi

if [[ $status -eq 0 ]]; then
  echo PASS
else
  echo FAIL
fi
exit $status
