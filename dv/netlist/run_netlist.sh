#!/bin/bash
# Unit netlist test runner

set -u -o pipefail

unit=${1:?usage: run_netlist.sh <unit> <flow results folder> [test:seed ...]}
results=${2:?usage: run_netlist.sh <unit> <flow results folder> [test:seed ...]}
shift 2
top=tb_rim_${unit}
build_root=${NETLIST_BUILD_DIR:-build/netlist}/${unit}
jobs=${NETLIST_JOBS:-2}
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell

# Tests, their fixed seeds, run arguments and pass line, as in the unit runner
tests=("$@")
run_args='+TEST=@TEST@ +SEED=@SEED@'
pass_line='^@TEST@: PASS'
case "${unit}" in
  ras)
    default_tests=(test_ras_reset_values:1 test_ras_registers:2 test_ras_errors:3 test_ras_enable_bits:4
      test_ras_random:5 test_ras_random:6 test_ras_undefined_codes:7)
    ;;
  link)
    default_tests=(test_link_traffic:1 test_link_credits:2 test_link_errors:3 test_link_control:4
      test_link_random:5 test_link_random:6 test_link_bad_slot:7 test_link_snoop_drop:8
      test_link_error_pair:9 test_link_drain_snoops:10 test_link_grant_order:11 test_link_dat_header:12)
    ;;
  req | snp)
    default_tests=(main:1)
    run_args=''
    pass_line="^${top}: PASS"
    ;;
  axi_in | atom)
    default_tests=(main:1)
    run_args='+seed=@SEED@'
    pass_line="^${top}: PASS"
    ;;
  *)
    echo "FAIL test-netlist: no test list for rim_${unit}"
    exit 1
    ;;
esac
if [ ${#tests[@]} -eq 0 ]; then
  tests=("${default_tests[@]}")
fi

# Cell and macro models
# Take the stock models of every cell but the flip-flops. Verilator updates
# the outputs of the stock UDP flops at once rather than as nonblocking
# assignments, so a testbench that samples at the rising edge races them. The
# flop models in dv/netlist update like the RTL's flops instead.
models=()
for file in "${cells}"/asap7sc7p5t_*_RVT_TT_*.v; do
  case "${file}" in
    *_SEQ_*) ;;
    *) models+=("${file}") ;;
  esac
done
models+=(dv/netlist/asap7_flops.v "${cells}/empty.v" rtl/common/models/*.sv)

failed=0
for stage in 1_2_yosys 6_final; do
  netlist=${results}/${stage}.v
  build_dir=${build_root}/${stage}
  if [ ! -f "${netlist}" ]; then
    echo "FAIL test-netlist-${unit} (no netlist ${netlist})"
    exit 1
  fi
  mkdir -p "${build_dir}"

  # Build the unit testbench around the netlist instead of the RTL
  # The cell models carry specify blocks and timescales that Verilator ignores or
  # warns about, so only those two warnings are waived.
  echo "test-netlist-${unit}: building ${top} on ${netlist}"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
      --timescale 1ns/1ps -j "${jobs}" --x-initial unique \
      --top-module "${top}" -Mdir "${build_dir}" \
      rtl/cfg/small/rim_cfg_pkg.sv \
      rtl/common/rim_pkg.sv \
      "${netlist}" \
      "${models[@]}" \
      dv/unit/common/rim_common_tb_pkg.sv \
      dv/unit/common/rim_tb_watchdog.sv \
      "dv/unit/${unit}/${top}.sv" >"${build_dir}/build.log" 2>&1; then
    grep -m 20 "%Error" "${build_dir}/build.log"
    echo "FAIL test-netlist-${unit} (build failed, log ${build_dir}/build.log)"
    exit 1
  fi

  # Run
  # A test passes with a clean exit, its own PASS line and no assertion error.
  for entry in "${tests[@]}"; do
    test=${entry%%:*}
    seed=${entry##*:}
    log=${build_dir}/${test}_${seed}.log
    args=${run_args//@TEST@/${test}}
    args=${args//@SEED@/${seed}}
    pattern=${pass_line//@TEST@/${test}}
    echo "test-netlist-${unit}: ${stage} ${test} seed ${seed}"
    # shellcheck disable=SC2086
    timeout 600 "${build_dir}/V${top}" ${args} \
      "+verilator+rand+reset+2" "+verilator+seed+${seed}" >"${log}" 2>&1
    status=$?
    if [ "${status}" -eq 0 ] && grep -q -E "${pattern}" "${log}" && ! grep -q "%Error" "${log}"; then
      echo "PASS ${stage} ${test} seed ${seed}"
    else
      grep -m 20 -E "ERROR|%Error|FAIL" "${log}"
      echo "FAIL ${stage} ${test} seed ${seed} (exit status ${status}, log ${log})"
      failed=1
    fi
  done
done

if [ "${failed}" -ne 0 ]; then
  echo "FAIL test-netlist-${unit}"
  exit 1
fi
echo "PASS test-netlist-${unit}"
