#!/bin/bash
# Unit test runner

set -u -o pipefail

usage() {
  echo "usage: dv/unit/run_unit.sh <target> <build> <top> -- <verilator arguments>" >&2
  echo "  UNIT_CASES lists test:seed pairs, UNIT_RUN_ARGS and UNIT_PASS may hold @TEST@ and @SEED@" >&2
  exit 2
}

[ $# -ge 4 ] && [ "$4" = "--" ] || usage
target=$1
build=$2
top=$3
shift 4

tests=(${UNIT_CASES:-main:1})
run_args=${UNIT_RUN_ARGS:-}
pass_line=${UNIT_PASS:-^${top}: PASS}
time_limit=${UNIT_TIMEOUT:-600}
jobs=${UNIT_JOBS:-2}
build_dir=build/unit/${target#test-}
data_dir=build/coverage/data/${target}

mkdir -p "${build_dir}"
rm -rf "${data_dir}"
mkdir -p "${data_dir}"

# Build with line, branch and cover-point coverage
# The same model serves the test and the coverage report, so every test
# runs once. The mutant runs turn coverage off with RIM_COVERAGE=0.
coverage=(--coverage-line --coverage-user dv/cover/rim_cover.vlt)
[ "${RIM_COVERAGE:-1}" = 0 ] && coverage=()
echo "${target}: building ${top}"
start=$(date +%s)
# Give every variable and every explicit X a random value at run time
if ! verilator --binary --timing --assert -j "${jobs}" "${coverage[@]}" \
    --x-assign unique --x-initial unique \
    --top-module "${top}" -Mdir "${build_dir}" "$@" >"${build_dir}/build.log" 2>&1; then
  tail -n 40 "${build_dir}/build.log"
  echo "FAIL ${target} (build failed, see ${build_dir}/build.log)"
  exit 1
fi
echo "${target}: built in $(($(date +%s) - start)) s"

# Drop the precompiled headers and objects, which take most of the disk
# The compiler cache holds the objects for the next build.
rm -f "${build_dir}"/*.gch "${build_dir}"/*.o

# A failing test that the known-issues list names is reported, not counted
is_known() {
  grep -q -E "^${build}[[:space:]]+$1[[:space:]]+$2[[:space:]]" dv/cases/known_failures.txt 2>/dev/null
}

# Run
# A test passes with a clean exit, its own PASS line and no assertion error,
# and it must leave its coverage data.
failed=0
for entry in "${tests[@]}"; do
  test=${entry%%:*}
  seed=${entry##*:}
  log=${build_dir}/${test}_${seed}.log
  data=${data_dir}/${test}_${seed}.dat
  args=${run_args//@TEST@/${test}}
  args=${args//@SEED@/${seed}}

  # Draw the random initial values from the test's own seed
  # Verilator takes a seed of 0 from the system, which would not repeat.
  if ! [[ "${seed}" =~ ^[1-9][0-9]*$ ]]; then
    echo "FAIL ${target} ${test} seed ${seed} (a seed must be a positive integer)"
    failed=1
    continue
  fi
  args+=" +verilator+rand+reset+2 +verilator+seed+${seed}"
  pattern=${pass_line//@TEST@/${test}}
  echo "${target}: running ${test} seed ${seed}"
  t0=$(date +%s)
  # shellcheck disable=SC2086
  timeout "${time_limit}" "${build_dir}/V${top}" ${args} "+verilator+coverage+file+${data}" \
    >"${log}" 2>&1
  status=$?

  # Expect data from every test but a known failure that left none
  if [ -s "${data}" ] || ! is_known "${test}" "${seed}"; then
    echo "${data}" >>"${data_dir}/expected.txt"
  fi

  grep -h -E "^(\[[0-9]+\] |throughput:|catch_up:|random:)" "${log}" | head -n 20
  if [ "${status}" -eq 0 ] && grep -q -E "${pattern}" "${log}" && ! grep -q "%Error" "${log}" &&
      { [ -s "${data}" ] || [ "${#coverage[@]}" -eq 0 ]; }; then
    echo "PASS ${target} ${test} seed ${seed} ($(($(date +%s) - t0)) s)"
    if is_known "${test}" "${seed}"; then
      echo "NOTE ${target} ${test} seed ${seed} passes but is listed as a known failure"
    fi
  elif is_known "${test}" "${seed}"; then
    grep -m 5 -E "ERROR|%Error" "${log}"
    echo "KNOWN FAIL ${target} ${test} seed ${seed} (log ${log})"
  else
    grep -m 20 -E "ERROR|%Error|FAIL" "${log}"
    [ -s "${data}" ] || echo "    no coverage data in ${data}"
    echo "FAIL ${target} ${test} seed ${seed} (exit status ${status}, log ${log})"
    failed=1

    # Stop at the first failure when only the verdict counts, as in the mutant runs
    if [ "${RIM_STOP_ON_FAIL:-0}" = 1 ]; then
      break
    fi
  fi
done

if [ "${failed}" -ne 0 ]; then
  echo "FAIL ${target}"
  exit 1
fi
echo "PASS ${target}"
