#!/usr/bin/env bash
# Fault grading of the CUT netlist on logged RTL patterns: run.sh ci|weighted|uniform|hold
set -euo pipefail

mode=${1:?usage: run.sh ci|weighted|uniform|hold}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
python=${PYTHON:-$root/build/venv/bin/python}
out=${LB_BUILD_DIR:-$root/build/fault}
sample=${SAMPLE:-2000}
mkdir -p build/netlist "$out"

(
  flock 9
  make -s netlist PYTHON="$python"
) 9> build/netlist/netlist.lock

grade() {
  "$python" dv/fault/fault_grade.py "$@" | tee -a "$out/$mode.grade"
  [[ "$(tail -n 1 "$out/$mode.grade")" == PASS ]]
}

# The toggles test logs ten runs (uniform weights, then the POST weights, each at hold
# densities off, 4, 8, 12 and 15). We stop it once the runs we grade have ended.
toggles_log() {
  local patterns=$1 last=$2 log=$3
  rm -f "$log"
  dv/tb/run.sh toggles +patterns="$patterns" +pattern_log="$log" > "$log.out" 2>&1 &
  local job=$!
  until grep -q "^run $((last + 1))" "$log" 2>/dev/null; do
    if ! kill -0 "$job" 2>/dev/null; then
      break
    fi
    sleep 5
  done
  pkill -P "$job" 2>/dev/null || true
  wait "$job" 2>/dev/null || true
  sed -i "/^run $((last + 1))\$/,\$d" "$log"
}

rm -f "$out/$mode.grade"
case "$mode" in
  ci)
    log=$out/ci.patterns
    rm -f "$log"
    dv/tb/run.sh netlist_run +netlist=default +patterns=64 +intervals=1 +pattern_log="$log" \
      > "$out/ci.out" 2>&1 || { tail -20 "$out/ci.out"; echo FAIL; exit 1; }
    grade "$log" --model stuck --sample 300 --check 30
    grade "$log" --model transition --sample 300
    ;;
  weighted)
    log=$out/weighted.patterns
    rm -f "$log"
    dv/tb/run.sh netlist_run +netlist=default +pattern_log="$log" > "$out/weighted.out" 2>&1 \
      || { tail -20 "$out/weighted.out"; echo FAIL; exit 1; }
    grade "$log" --model stuck --sample "$sample" --check 50
    grade "$log" --model transition --sample "$sample"
    ;;
  uniform)
    log=$out/uniform.patterns
    toggles_log 4096 0 "$log"
    grade "$log" --run 0 --model stuck --sample "$sample"
    ;;
  hold)
    log=$out/hold.patterns
    toggles_log 1024 8 "$log"
    for run in 0 5 8; do
      grade "$log" --run "$run" --model stuck --sample "$sample"
    done
    ;;
  *)
    echo "unknown mode $mode"
    echo FAIL
    exit 1
    ;;
esac
echo PASS
