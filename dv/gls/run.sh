#!/usr/bin/env bash
# Gate-level tests of the synthesized lb_field: run.sh NETLIST [plusargs of the POST test]
set -euo pipefail

netlist=${1:?usage: run.sh NETLIST [plusargs]}
shift
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
build=$root/build/gls
mkdir -p "$build"

if [[ ! -f "$netlist" ]]; then
  echo "no netlist at $netlist (make synth)"
  echo FAIL
  exit 1
fi
models=("$cells"/*RVT*.v "$cells"/empty.v)
for model in "${models[@]}"; do
  [[ -f "$model" ]] || { echo "no cell models in $cells"; echo FAIL; exit 1; }
done
netlist=$(realpath "$netlist")
status=0

# POST on the CUT model: Verilator, the flops starting at random values. Verilator evaluates
# the library's UDP flops in zero delay such that a flop can take the new value of the flop
# before it, so the sequential cells that synthesis uses come from lb_gls_cells.sv and the
# others from the library.
vmodels=("$cells"/empty.v)
for model in "$cells"/*RVT*.v; do
  [[ "$model" == *_SEQ_* ]] || vmodels+=("$model")
done
if verilator --binary --timing --assert -j 2 --build-jobs 2 --no-sched-zero-delay \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" --x-initial unique --x-assign unique \
    -Wno-fatal -Wno-lint -Wno-style \
    --timescale 1ns/10ps --top-module lb_gls_top \
    -Mdir "$build/post" -o lb_gls_post +incdir+dv/gls +incdir+dv/tb \
    rtl/lb_pkg.sv rtl/lb_const_pkg.sv -f dv/cut/lb_tb_cut.f \
    dv/tb/lb_tb_model_pkg.sv dv/tb/lb_tb_sb_pkg.sv dv/tb/lb_tb_clock.sv \
    dv/tb/lb_tb_apb_bfm.sv dv/tb/lb_tb_pmu.sv dv/tb/lb_tb_checks.sv \
    dv/tb/lb_tb_timing_checks.sv dv/gls/lb_gls_top.sv \
    "$netlist" "${vmodels[@]}" dv/gls/lb_gls_cells.sv > "$build/post.build.log" 2>&1; then
  start=$(date +%s)
  "$build/post/lb_gls_post" +verilator+rand+reset+2 "$@" 2>&1 | tee "$build/post.log" || true
  echo "wall-clock $(( $(date +%s) - start )) s"
  [[ "$(tail -n 1 "$build/post.log")" == "PASS" ]] || status=1
else
  tail -40 "$build/post.build.log"
  echo "gls_post: build failed"
  status=1
fi

# Reset from X: Icarus, every control output known after the release
if iverilog -g2012 -o "$build/xreset.vvp" -s lb_gls_xreset \
    dv/gls/lb_gls_xreset.sv "$netlist" "${models[@]}" > "$build/xreset.build.log" 2>&1; then
  vvp -n "$build/xreset.vvp" 2>&1 | tee "$build/xreset.log"
  [[ "$(tail -n 1 "$build/xreset.log")" == "PASS" ]] || status=1
else
  tail -20 "$build/xreset.build.log"
  echo "gls_xreset: build failed"
  status=1
fi

if [[ $status -eq 0 ]]; then
  echo PASS
else
  echo FAIL
fi
exit $status
