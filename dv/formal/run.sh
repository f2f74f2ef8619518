#!/usr/bin/env bash
# Run every SymbiYosys proof of dv/formal, one line each, and fail on any proof that does not pass
set -u -o pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../.." && pwd)"
build="${LB_BUILD_DIR:-${root}/build/formal}"
limit="${FORMAL_TIMEOUT:-300}"
mkdir -p "${build}"

command -v sby >/dev/null || { echo "sby not found"; echo "0 passed, 1 failed"; exit 1; }

# Proofs listed as known issues run but are not counted
declare -A known
if [[ -f "${root}/dv/known_issues.list" ]]; then
  while read -r kind name reason; do
    [[ "${kind}" == formal ]] && known["${name}"]="${reason}"
  done < <(sed 's/#.*//' "${root}/dv/known_issues.list")
fi

passed=0
failed=0
listed=()
names=("$@")
if [[ ${#names[@]} -eq 0 ]]; then
  for file in "${here}"/*.sby; do
    names+=("$(basename "${file}" .sby)")
  done
fi

# One proof: its status, reach and wall-clock time go to NAME.result
prove() {
  local name="$1"
  local log="${build}/${name}.log"
  local start=${SECONDS}
  local rc
  if [[ -f "${here}/${name}.sby" ]]; then
    (cd "${here}" && timeout "${limit}" sby -f -d "${build}/${name}" "${name}.sby") >"${log}" 2>&1
    rc=$?
  else
    echo "no proof ${name}" >"${log}"
    rc=1
  fi
  local seconds=$((SECONDS - start))

  # Depth: a PDR proof is unbounded, a BMC states its depth, k-induction its step count
  local mode depth reach status
  mode="$(sed -n 's/^mode[[:space:]]*//p' "${here}/${name}.sby" 2>/dev/null | head -n 1)"
  depth="$(sed -n 's/^depth[[:space:]]*//p' "${here}/${name}.sby" 2>/dev/null | head -n 1)"
  if [[ -z "${mode}" ]]; then
    reach="-"
  elif grep -q '^abc pdr' "${here}/${name}.sby" && [[ "${mode}" == prove ]]; then
    reach="full (pdr)"
  elif [[ "${mode}" == prove ]]; then
    reach="full (k-induction, k=${depth})"
  else
    reach="bounded, depth ${depth}"
  fi

  if [[ ${rc} -eq 0 ]] && grep -q 'DONE (PASS' "${log}"; then
    status=PASS
  elif [[ ${rc} -eq 124 ]]; then
    status="FAIL (time-out after ${limit} s)"
  elif grep -q 'DONE (' "${log}"; then
    status="FAIL ($(grep -o 'DONE ([A-Z]*' "${log}" | tail -n 1 | cut -c7-))"
  else
    status="FAIL (no result)"
  fi
  printf '%s\t%s\t%d\n' "${status}" "${reach}" "${seconds}" >"${build}/${name}.result"
}

# One proof per core. Each proof is a single solver process, so the time limit means
# the same as in a run of one proof at a time.
jobs_max="${LB_JOBS:-$(nproc)}"
for name in "${names[@]}"; do
  rm -f "${build}/${name}.result"
  while [[ $(jobs -rp | wc -l) -ge ${jobs_max} ]]; do
    wait -n
  done
  prove "${name}" &
done
wait

for name in "${names[@]}"; do
  IFS=$'\t' read -r status reach seconds <"${build}/${name}.result" \
    || { status="FAIL (no result)"; reach="-"; seconds=0; }
  printf '%-40s %-18s %-30s %5d s\n' "${status}" "${name}" "${reach}" "${seconds}"
  if [[ "${status}" == PASS ]]; then
    passed=$((passed + 1))
  elif [[ -n "${known[${name}]:-}" ]]; then
    listed+=("${name}")
  else
    grep -E 'failed assertion|ERROR' "${build}/${name}.log" | tail -n 5 | sed 's/^/    | /'
    failed=$((failed + 1))
  fi
done

for name in "${listed[@]}"; do
  echo "known issue, not counted: ${name} (${known[${name}]})"
done
echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 && ${passed} -gt 0 ]]
