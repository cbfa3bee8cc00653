#!/bin/bash
# Top-level test runner

set -u -o pipefail

usage() {
  echo "usage: dv/run_top.sh <large|small|reduced> [test[:seed] ...]" >&2
  exit 2
}

[ $# -ge 1 ] || usage
build=$1
shift
case "${build}" in
  large | small | reduced) ;;
  *) usage ;;
esac

cd "$(dirname "$0")/.."
build_dir=build/tb_${build}
file_list=${RIM_TOP_FILELIST:-rtl/rim_${build}.f}
jobs=${RIM_TOP_JOBS:-2}
time_limit=${RIM_TOP_TIME_LIMIT:-600}
data_dir=build/coverage/data/test-top-${build}
mkdir -p "${build_dir}/logs"
rm -rf "${data_dir}"
mkdir -p "${data_dir}"

# Pick the tests and their seeds
declare -a names seeds
if [ $# -eq 0 ]; then
  while read -r name seed builds; do
    case "${name}" in '' | '#'*) continue ;; esac
    if [[ " ${builds} " == *" ${build} "* ]]; then
      names+=("${name}")
      seeds+=("${seed}")
    fi
  done <dv/cases/top_tests.txt
else
  for arg in "$@"; do
    names+=("${arg%%:*}")
    if [[ "${arg}" == *:* ]]; then
      seeds+=("${arg#*:}")
    else
      seeds+=(1)
    fi
  done
fi

# Build once per build
echo "top-${build}: building the testbench with ${file_list}"
if [ ! -f "${file_list}" ]; then
  echo "FAIL top-${build} (file list ${file_list} is missing)"
  exit 1
fi

# Add the RAM macro models and the bound checkers to the shipped list
declare -a lists=(-f "${file_list}")
if [ -z "${RIM_TOP_FILELIST:-}" ]; then
  if ! grep -q rim_common_sim.f "${file_list}"; then
    lists+=(-f rtl/common/rim_common_sim.f)
  fi
  if [ -f rtl/rim_checkers.f ]; then
    lists+=(-f rtl/rim_checkers.f)
  fi
fi

# Build with line, branch and cover-point coverage
# make test and make coverage share this model. The cover modules bind to
# units of the design, so a netlist build leaves them out.
declare -a coverage=()
if [ "${RIM_COVERAGE:-1}" != 0 ]; then
  coverage=(--coverage-line --coverage-user dv/cover/rim_cover.vlt)
  if [ -z "${RIM_TOP_FILELIST:-}" ]; then
    coverage+=(-f dv/cover/rim_cover.f)
  fi
fi
start=$(date +%s)
if [ -n "${RIM_TOP_SKIP_BUILD:-}" ] && [ -x "${build_dir}/obj/Vrim_tb_top" ]; then
  echo "top-${build}: reusing the existing build"
# Keep loops rolled and compile at -O1, since the build takes far longer
# than the tests it runs.
elif ! verilator --binary --timing --assert -j "${jobs}" -Wno-fatal --timescale 1ns/100ps \
    --x-assign unique --x-initial unique --unroll-count 4 -CFLAGS -O1 \
    --top-module rim_tb_top -Mdir "${build_dir}/obj" \
    "${lists[@]}" "${coverage[@]}" \
    +incdir+dv/tb +incdir+dv/tests \
    dv/tb/rim_tb_axi_if.sv dv/tb/rim_tb_mesh_if.sv dv/tb/rim_tb_apb_if.sv \
    dv/tb/rim_tb_pkg.sv dv/tests/rim_tb_test_pkg.sv dv/tb/rim_tb_top.sv \
    >"${build_dir}/build.log" 2>&1; then
  tail -40 "${build_dir}/build.log"
  echo "FAIL top-${build} (build failed, see ${build_dir}/build.log)"
  exit 1
else
  echo "top-${build}: built in $(($(date +%s) - start)) s"

  # Drop the precompiled headers and objects, which take most of the disk
  # The compiler cache holds the objects for the next build.
  rm -f "${build_dir}"/obj/*.gch "${build_dir}"/obj/*.o
fi
echo "top-${build}: running ${#names[@]} tests"

# Run one test and print its verdict
run_one() {
  local name=$1 seed=$2 log data
  log=${build_dir}/logs/${name}_${seed}.log
  data=${data_dir}/${name}_${seed}.dat
  local t0 status timed_out
  t0=$(date +%s)

  # Verilator takes a seed of 0 from the system, which would not repeat
  if ! [[ "${seed}" =~ ^[1-9][0-9]*$ ]]; then
    echo "FAIL ${build} ${name} seed ${seed} (a seed must be a positive integer)"
    return 1
  fi

  # Draw the random initial values and explicit Xs from the test's own seed
  # RIM_TOP_PLUSARGS passes knobs to every test of the run
  timeout "${time_limit}" "${build_dir}/obj/Vrim_tb_top" +TEST="${name}" +SEED="${seed}" \
    +verilator+seed+"${seed}" +verilator+rand+reset+2 +verilator+coverage+file+"${data}" \
    ${RIM_TOP_PLUSARGS:-} \
    >"${log}" 2>&1
  status=$?
  timed_out=0
  [ "${status}" -eq 124 ] && timed_out=1
  if [ "${#coverage[@]}" -gt 0 ] && [ ! -s "${data}" ]; then
    echo "    no coverage data in ${data}"
    status=1
  fi
  grep -h -E "\] (throughput|read latency)" "${log}" | sed 's/^\[[0-9]*\] /    /'
  if [ "${status}" -eq 0 ] && grep -q "^RESULT PASS ${name}\$" "${log}"; then
    echo "PASS ${build} ${name} seed ${seed} ($(($(date +%s) - t0)) s)"
    return 0
  fi
  grep -m 3 "ERROR" "${log}" | sed 's/^/    /'
  grep -h -E "ERROR watchdog|errors by area" "${log}" | sed 's/^\[[0-9]*\] /    /'

  # Name a run that the wall-clock guard stopped, and the cycle it had reached
  # The guard also ends a run that is only slow on a loaded machine, so the
  # line gives the last cycle that the log reached.
  if [ "${timed_out}" -eq 1 ]; then
    echo "    wall-clock limit of ${time_limit} s reached at cycle" \
      "$(sed -n 's/^\[\([0-9]*\)\].*/\1/p' "${log}" | tail -1), no verdict"
  fi
  echo "FAIL ${build} ${name} seed ${seed} (exit ${status}, $(($(date +%s) - t0)) s, log ${log})"
  return 1
}

# Run the tests, a few at a time
failures=0
for i in "${!names[@]}"; do
  echo "top-${build}: running ${names[$i]} seed ${seeds[$i]}"
  run_one "${names[$i]}" "${seeds[$i]}" >"${build_dir}/logs/verdict_${i}" &
  while [ "$(jobs -rp | wc -l)" -ge "${jobs}" ]; do
    wait -n
  done
done

# Judge each test by its verdict line once all have ended
# The shell forgets the exit status of a job that wait -n has collected once
# its process ID is used again, which a long list on a busy machine reaches,
# so the exit status of a test is not asked for after the loop.
wait
# A failing test that the known-issues list names is reported, not counted
is_known() {
  grep -q -E "^$1[[:space:]]+$2[[:space:]]+$3[[:space:]]" dv/cases/known_failures.txt 2>/dev/null
}

# Expect coverage data from every test but a known failure that left none
known=0
for i in "${!names[@]}"; do
  data=${data_dir}/${names[$i]}_${seeds[$i]}.dat
  if ! grep -q "^PASS ${build} ${names[$i]} seed ${seeds[$i]} " "${build_dir}/logs/verdict_${i}" 2>/dev/null; then
    if is_known "${build}" "${names[$i]}" "${seeds[$i]}"; then
      known=$((known + 1))
      [ -s "${data}" ] && echo "${data}" >>"${data_dir}/expected.txt"
      sed 's/^FAIL /KNOWN FAIL /' "${build_dir}/logs/verdict_${i}"
      continue
    fi
    failures=$((failures + 1))
  elif is_known "${build}" "${names[$i]}" "${seeds[$i]}"; then
    echo "NOTE ${build} ${names[$i]} seed ${seeds[$i]} passes but is listed as a known failure"
  fi
  echo "${data}" >>"${data_dir}/expected.txt"
  cat "${build_dir}/logs/verdict_${i}"
done

passed=$((${#names[@]} - failures - known))
echo "top-${build}: ${passed} of ${#names[@]} tests passed, ${known} known failures," \
  "${failures} new failures in $(($(date +%s) - start)) s"
[ "${failures}" -eq 0 ]
