#!/usr/bin/env bash
# Fault grading of the CUT netlist on logged RTL patterns: run.sh ci|weighted|uniform|hold|full
# [plusargs], where the plusargs (such as the test runner's coverage file) go to every RTL run
set -euo pipefail

mode=${1:?usage: run.sh ci|weighted|uniform|hold|full [plusargs]}
shift
plusargs=("$@")
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
python=${PYTHON:-$root/build/venv/bin/python}
out=${LB_BUILD_DIR:-$root/build/fault}
sample=${SAMPLE:-2000}
jobs=${JOBS:-1}
mkdir -p build/netlist "$out"

(
  flock 9
  make -s netlist PYTHON="$python"
) 9> build/netlist/netlist.lock

grade() {
  "$python" -u dv/fault/fault_grade.py "$@" | tee -a "$out/$mode.grade"
  [[ "$(tail -n 1 "$out/$mode.grade")" == PASS ]]
}

# One netlist_run of the RTL with its pattern log: log NAME [plusargs]. KEEP_LOGS=1 keeps a
# completed log from an earlier run.
log() {
  local name=$1
  shift
  if [[ ${KEEP_LOGS:-0} == 1 ]] && grep -q '^end' "$out/$name.patterns" 2>/dev/null; then
    return
  fi
  rm -f "$out/$name.patterns"
  dv/tb/run.sh netlist_run +netlist=default +pattern_log="$out/$name.patterns" "$@" \
    ${plusargs[@]+"${plusargs[@]}"} \
    > "$out/$name.out" 2>&1 || { tail -20 "$out/$name.out"; echo FAIL; exit 1; }
}

# The POST program is logged once and shared by the modes that compare against it
weighted_log() {
  KEEP_LOGS=1 log weighted
}

rm -f "$out/$mode.grade"
case "$mode" in
  ci)
    log ci +patterns=64 +intervals=1
    grade "$out/ci.patterns" --model stuck transition --sample 300 --check 10 --prove
    ;;
  weighted)
    log weighted
    grade "$out/weighted.patterns" --model stuck transition --sample "$sample" --check 50 --prove \
      --jobs "$jobs"
    ;;
  uniform)
    weighted_log
    log uniform +weights=uniform +hold=off
    grade "$out/weighted.patterns" --against "$out/uniform.patterns" --model stuck \
      --sample "$sample" --prove --jobs "$jobs"
    ;;
  hold)
    weighted_log
    log hold_off +hold=off
    grade "$out/hold_off.patterns" --against "$out/weighted.patterns" --model stuck \
      --sample "$sample" --prove --jobs "$jobs"
    ;;
  # The proofs of the POST log hold for the other two logs, which observe the same chains
  full)
    weighted_log
    grade "$out/weighted.patterns" --model stuck transition --sample 0 --prove --jobs "$jobs" \
      --write-proofs "$out/full.proofs"
    KEEP_LOGS=1 log uniform +weights=uniform +hold=off
    KEEP_LOGS=1 log hold_off +hold=off
    grade "$out/uniform.patterns" --model stuck --sample 0 --proofs "$out/full.proofs" \
      --jobs "$jobs"
    grade "$out/hold_off.patterns" --model stuck --sample 0 --proofs "$out/full.proofs" \
      --jobs "$jobs"
    ;;
  *)
    echo "unknown mode $mode"
    echo FAIL
    exit 1
    ;;
esac
echo PASS
