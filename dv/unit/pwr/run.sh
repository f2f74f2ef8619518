#!/usr/bin/env bash
# Unit test of lb_pwr: builds with Verilator (assertions on) and runs fixed seeds
set -u -o pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${BUILD_DIR:-$root/build/pwr}"
out="${LB_BUILD_DIR:-$build}"
seeds="${SEEDS:-1 2 3}"
mkdir -p "$build" "$out"

result=PASS

coverage=(--coverage-line --coverage-expr --coverage-user dv/coverage.vlt)
[[ -z "${LB_NO_COVERAGE:-}" ]] || coverage=()

# Verilator reads the sources by their paths from the repository root, so that the C++
# it generates is the same in every copy of the tree and ccache can reuse it.
if ! (cd "$root" && verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --top-module lb_pwr_tb -Mdir "$build/obj" -o lb_pwr_tb \
  -CFLAGS -O1 "${coverage[@]}" \
  rtl/lb_pkg.sv \
  rtl/lb_sync.sv \
  rtl/lb_pwr.sv \
  dv/unit/pwr/lb_pwr_tb.sv >"$build/build.log" 2>&1); then
  tail -n 30 "$build/build.log"
  echo FAIL
  exit 1
fi

# Each seed writes a coverage file of its own into the test's folder, because a shared
# file would keep only the last seed. make coverage merges every coverage*.dat there.
for seed in $seeds; do
  log="$out/seed_$seed.log"
  if timeout 50 "$build/obj/lb_pwr_tb" +seed="$seed" \
    "+verilator+coverage+file+$out/coverage_seed$seed.dat" >"$log" 2>&1 \
    && grep -q '^TB PASS$' "$log"; then
    echo "seed $seed: pass ($(grep '^checks' "$log"))"
  else
    tail -n 25 "$log"
    echo "seed $seed: fail"
    result=FAIL
  fi
done

echo "$result"
[ "$result" = PASS ]
