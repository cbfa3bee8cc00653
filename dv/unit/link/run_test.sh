#!/bin/bash
# Link unit test runner

set -u -o pipefail

config=${1:?usage: run_test.sh <large|small> [test:seed ...]}
shift
top=tb_rim_link
unit_dir=dv/unit/link
build_dir=${LINK_BUILD_DIR:-build/link}/${config}
jobs=${LINK_JOBS:-2}

# Tests and their fixed seeds
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  tests=(
    test_link_traffic:1
    test_link_credits:2
    test_link_errors:3
    test_link_control:4
    test_link_random:5
    test_link_random:6
    test_link_bad_slot:7
    test_link_snoop_drop:8
    test_link_error_pair:9
    test_link_drain_snoops:10
    test_link_grant_order:11
    test_link_dat_header:12
  )
fi

mkdir -p "${build_dir}"

# Build
# Flops start from random values, so nothing passes by relying on zeros.
echo "test-link-${config}: building ${top}"
if ! verilator --binary --timing --assert -Wno-fatal -j "${jobs}" --x-initial unique \
    --top-module "${top}" -Mdir "${build_dir}" \
    "rtl/cfg/${config}/rim_cfg_pkg.sv" \
    rtl/common/rim_pkg.sv \
    -f rtl/link/rim_link.f \
    -f rtl/link/rim_link_checkers.f \
    dv/unit/common/rim_common_tb_pkg.sv \
    dv/unit/common/rim_tb_watchdog.sv \
    "${unit_dir}/${top}.sv" >"${build_dir}/build.log" 2>&1; then
  cat "${build_dir}/build.log"
  echo "FAIL test-link-${config} (build failed)"
  exit 1
fi

# A failing test that the known-issues list names is reported, not counted
is_known() {
  grep -q -E "^${config}[[:space:]]+$1[[:space:]]+$2[[:space:]]" dv/cases/known_failures.txt 2>/dev/null
}

# Run
# A test passes with a clean exit, its own PASS line and no assertion error.
failed=0
for entry in "${tests[@]}"; do
  test=${entry%%:*}
  seed=${entry##*:}
  log=${build_dir}/${test}_${seed}.log
  echo "test-link-${config}: ${test} seed ${seed}"
  timeout 60 "${build_dir}/V${top}" "+TEST=${test}" "+SEED=${seed}" \
    "+verilator+rand+reset+2" "+verilator+seed+${seed}" >"${log}" 2>&1
  status=$?
  grep -E "^\[[0-9]+\] " "${log}"
  if [ "${status}" -eq 0 ] && grep -q "^${test}: PASS" "${log}" && ! grep -q "%Error" "${log}"; then
    echo "PASS ${test} seed ${seed}"
    if is_known "${test}" "${seed}"; then
      echo "NOTE ${test} seed ${seed} passes but is listed as a known failure"
    fi
  elif is_known "${test}" "${seed}"; then
    grep -m 5 -E "ERROR|%Error" "${log}"
    echo "KNOWN FAIL ${test} seed ${seed} (log ${log})"
  else
    grep -m 20 -E "ERROR|%Error|FAIL" "${log}"
    echo "FAIL ${test} seed ${seed} (exit status ${status}, log ${log})"
    failed=1
  fi
done

if [ "${failed}" -ne 0 ]; then
  echo "FAIL test-link-${config}"
  exit 1
fi
echo "PASS test-link-${config}"
