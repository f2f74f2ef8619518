#!/usr/bin/env bash
# Build the manufacturing testbench (once per variant) and run one test: run.sh TEST [plusargs]
set -euo pipefail

test=${1:?usage: run.sh TEST [plusargs]}
shift
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
python=$root/build/venv/bin/python

# Only jtag_start, jtag_stopped_tck and gls_jtag are built with POST at reset release
case "$test" in
  jtag_start | jtag_stopped_tck | gls_jtag) variant=post; defines=(+define+LB_MFG_POST) ;;
  *) variant=nopost; defines=() ;;
esac
build=$root/build/mfg/$variant
mkdir -p "$build"

coverage=(--coverage-line --coverage-expr --coverage-user dv/coverage.vlt)
[[ -z "${LB_NO_COVERAGE:-}" ]] || coverage=()

# As in dv/tb/run.sh, the test program coroutine builds at -O0 without the precompiled
# header and the rest at -O1 with it
big="\$(shell find \$< -size +4M)"
opt="'VK_PCH_I_FAST=-include \$(VK_PCH_H)\$(if ${big},,.fast)' 'OPT_FAST=\$(if ${big},-O0,-O1)' OPT_SLOW=-O0 OPT_GLOBAL=-O1"
(
  flock 9
  TIMEFORMAT="build $variant: %0R s, CPU %0U s user and %0S s system"
  time verilator --binary --timing --assert -j "${LB_JOBS:-2}" --no-sched-zero-delay \
    --output-split 20000 --output-split-cfuncs 20000 --output-groups 0 -MAKEFLAGS "${opt}" \
    "${coverage[@]}" "$root/dv/lb_coverage_exit.cpp" \
    -Wno-fatal -Wno-lint -Wno-style \
    --timescale 1ns/10ps --top-module lb_mfg_tb_top \
    -Mdir "$build" -o lb_mfg_tb \
    +incdir+dv/mfg "${defines[@]}" \
    -f rtl/lb_mfg.f -f dv/cut/lb_tb_cut.f -f dv/mfg/lb_mfg_tb.f \
    rtl/lb_lint.vlt > "$build/build.log" 2>&1 || { tail -40 "$build/build.log"; echo FAIL; exit 1; }
) 9> "$build.lock"

# The runner gives every listed test a folder of its own (LB_BUILD_DIR), so a test listed
# twice with different plusargs keeps its own files
out=${LB_BUILD_DIR:-$build}
mkdir -p "$out"

# A compressed test first writes what it needs from the encoder, which writes the channel
# data and care bits that the test then reads
log=$out/$test.log
request=$out/$test.request
patterns=$out/$test.patterns
rm -f "$request" "$patterns"
if ! "$build/lb_mfg_tb" +TEST="$test" +cube_request="$request" "$@" > "$out/$test.request.log" 2>&1; then
  cat "$out/$test.request.log"
  echo FAIL
  exit 1
fi
pattern_args=()
if grep -q '^run ' "$request"; then
  if [[ ! -x "$python" ]]; then
    echo "no Python with galois at $python (make venv)"
    echo FAIL
    exit 1
  fi
  if ! "$python" dv/mfg/lb_mfg_encode.py "$request" "$patterns"; then
    echo FAIL
    exit 1
  fi
  pattern_args=(+patterns="$patterns")
fi

# The wall-clock time goes before a repeat of the result, so the last line is PASS or FAIL
start=$(date +%s.%N)
set +e
"$build/lb_mfg_tb" +TEST="$test" "${pattern_args[@]}" "$@" 2>&1 | tee "$log"
status=${PIPESTATUS[0]}
set -e
end=$(date +%s.%N)
echo "wall-clock $(echo "$end - $start" | bc) s"
if [[ $status -eq 0 && "$(tail -n 1 "$log")" == "PASS" ]]; then
  echo "PASS"
  exit 0
fi
echo "FAIL"
exit 1
