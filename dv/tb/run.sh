#!/usr/bin/env bash
# Build the field testbench (once per variant) and run one test: run.sh TEST [plusargs]
set -euo pipefail

test=${1:?usage: run.sh TEST [plusargs]}
shift
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

# POST runs at reset release only in the post build (post_default, post_retry and tests
# named *_post). Tests named *_short run on a build that declares every chain one cell
# long, so that L = 1 passes the check, and tests named *_refused on a build whose POST
# program fails its check.
case "$test" in
  post_default | post_retry | *_post) variant=post; defines=() ;;
  *_refused) variant=refused; defines=(+define+LB_TB_POST_REFUSED) ;;
  *_short) variant=short; defines=(+define+LB_TB_NO_POST +define+LB_TB_SHORT_CHAINS) ;;
  *) variant=field; defines=(+define+LB_TB_NO_POST) ;;
esac
build=${LB_TB_BUILD:-$root/build/tb}/$variant
mkdir -p "$build"

coverage=(--coverage-line --coverage-expr --coverage-user dv/coverage.vlt)
[[ -z "${LB_NO_COVERAGE:-}" ]] || coverage=()

# The test program is one coroutine of over 10 MB of C++, which output splitting cannot
# divide. We compile every file over 4 MB at -O0 and the rest at -O1, so that file no
# longer takes most of the build. The precompiled header is made at -O1, so only the
# files at -O1 take it and a file at -O0 reads the plain header.
big="\$(shell find \$< -size +4M)"
opt="'VK_PCH_I_FAST=-include \$(VK_PCH_H)\$(if ${big},,.fast)' 'OPT_FAST=\$(if ${big},-O0,-O1)' OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Verilator skips the build when no input has changed
(
  flock 9
  TIMEFORMAT="build $variant: %0R s, CPU %0U s user and %0S s system"
  time verilator --binary --timing --assert -j "${LB_JOBS:-2}" --no-sched-zero-delay \
    --output-split 20000 --output-split-cfuncs 20000 --output-groups 0 -MAKEFLAGS "${opt}" \
    "${coverage[@]}" "$root/dv/lb_coverage_exit.cpp" \
    -Wno-fatal -Wno-lint -Wno-style \
    --timescale 1ns/10ps --top-module lb_tb_top \
    -Mdir "$build" -o lb_tb \
    +incdir+dv/tests +incdir+dv/tests/cases "${defines[@]}" \
    -y rtl -f rtl/lb_field.f -f dv/cut/lb_tb_cut.f -f dv/tb/lb_tb.f \
    rtl/lb_lint.vlt > "$build/build.log" 2>&1 || { tail -40 "$build/build.log"; echo FAIL; exit 1; }
) 9> "$build.lock"

# The wall-clock time goes before a repeat of the result, so the last line is still PASS or
# FAIL, also when one of the design's own assertions stopped the simulation
# The runner gives every listed test a folder of its own (LB_BUILD_DIR), so a test listed
# twice with different plusargs keeps its own log
log=${LB_BUILD_DIR:-$build}/$test.log
mkdir -p "$(dirname "$log")"
start=$(date +%s.%N)
set +e
"$build/lb_tb" +TEST="$test" "$@" 2>&1 | tee "$log"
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
