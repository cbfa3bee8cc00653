#!/bin/bash
# Random stress regression over many seeds

set -u -o pipefail

cd "$(dirname "$0")/.."
test=${TEST:-test_random_stress}
seeds=${SEEDS:-10}
first=${FIRST_SEED:-1}
jobs=${JOBS:-2}
builds=${BUILDS:-large small}
export RIM_TOP_PLUSARGS=${PLUSARGS:-}
mkdir -p build/regress

passes=0
failures=0
for build in ${builds}; do
  # Run every seed on one build of the testbench
  args=()
  for ((seed = first; seed < first + seeds; seed++)); do
    args+=("${test}:${seed}")
    rm -f "build/tb_${build}/logs/${test}_${seed}.log"
  done
  echo "regress: ${test} ${RIM_TOP_PLUSARGS}, ${seeds} seeds from ${first} on the ${build} build, ${jobs} at a time"

  # Create the log before the runner starts, or tail can find none and return at once
  : >"build/regress/${build}.log"
  RIM_TOP_JOBS=${jobs} dv/run_top.sh "${build}" "${args[@]}" >>"build/regress/${build}.log" 2>&1 &
  runner=$!
  tail --pid="${runner}" -n +1 -f "build/regress/${build}.log" | grep --line-buffered -E "^top-${build}: (built|running ${test})"
  wait "${runner}"

  # One line per seed with its first error
  for ((seed = first; seed < first + seeds; seed++)); do
    log=build/tb_${build}/logs/${test}_${seed}.log
    if [ -f "${log}" ] && grep -q "^RESULT PASS ${test}\$" "${log}"; then
      passes=$((passes + 1))
      echo "PASS ${build} seed ${seed} ($(sed -n 's/^\[\([0-9]*\)\] summary: homes.*/\1/p' "${log}") cycles)"
    else
      failures=$((failures + 1))
      error=$(grep -m 1 "ERROR" "${log}" 2>/dev/null || echo "no verdict, see ${log}")
      echo "FAIL ${build} seed ${seed}: ${error}"
    fi
  done
done
echo "regress: ${passes} passed, ${failures} failed"
[ "${failures}" -eq 0 ]
