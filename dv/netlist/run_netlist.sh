#!/bin/bash
# Unit netlist test runner

set -u -o pipefail

usage="usage: run_netlist.sh <unit> <flow results folder> [test:seed ...]"
unit=${1:?${usage}}
results=${2:?${usage}}
shift 2
build_root=${NETLIST_BUILD_DIR:-build/netlist}/${unit}
jobs=${NETLIST_JOBS:-2}
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell

# Take the build from the flow's design name, rim_<build>_<unit>
design=$(basename "$(dirname "${results}")")
build=${design#rim_}
build=${build%_"${unit}"}
if [ "${design}" != "rim_${build}_${unit}" ] || [ ! -f "rtl/cfg/${build}/rim_cfg_pkg.sv" ]; then
  echo "FAIL test-netlist-${unit} (no build in the results folder ${results})"
  exit 1
fi

# Unit test target of the build
# The RAM wrapper of a unit with macros takes the macro models in the
# leaf whose name ends in -1, which is the one that matches the netlist.
leaf=${NETLIST_LEAF:-test-${unit}-${build}}
if ! make -s -n --no-print-directory "${leaf}" >/dev/null 2>&1; then
  leaf=${leaf}-1
fi

# Read the test list, run arguments and pass line from that target's recipe,
# so the netlist runs the same list as the unit tests
recipe=$(make -s -n --no-print-directory "${leaf}" 2>/dev/null)
recipe=${recipe//$'\\\n'/}
if ! [[ ${recipe} =~ dv/unit/run_unit.sh\ ${leaf}\ ${build}\ ([A-Za-z0-9_]+)\ -- ]]; then
  echo "FAIL test-netlist-${unit} (no unit test target ${leaf} of the ${build} build)"
  exit 1
fi
top=${BASH_REMATCH[1]}
setting() {
  if ! [[ ${recipe} =~ $1=\'([^\']*)\' ]]; then
    echo "FAIL test-netlist-${unit} (no $1 in the recipe of ${leaf})" >&2
    exit 1
  fi
  echo "${BASH_REMATCH[1]}"
}
unit_cases=$(setting UNIT_CASES) || exit 1
run_args=$(setting UNIT_RUN_ARGS) || exit 1
pass_line=$(setting UNIT_PASS) || exit 1

# Fill in the unit runner's defaults
read -r -a default_tests <<<"${unit_cases:-main:1}"
pass_line=${pass_line:-^${top}: PASS}
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  tests=("${default_tests[@]}")
fi
echo "test-netlist-${unit}: ${top}, test list of ${leaf} (runs: ${#tests[@]})"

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
  # warns about, so only those two warnings are waived. RIM_NETLIST tells a
  # testbench that the design has no parameters left to set.
  echo "test-netlist-${unit}: building ${top} on ${netlist}"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
      --timescale 1ns/1ps -j "${jobs}" --x-initial unique +define+RIM_NETLIST \
      --top-module "${top}" -Mdir "${build_dir}" \
      "rtl/cfg/${build}/rim_cfg_pkg.sv" \
      rtl/common/rim_pkg.sv \
      rtl/lbuf/rim_lbuf_pkg.sv \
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

    # Start every flop from a random value where the unit list does not already
    case " ${args} " in
      *" +verilator+rand+reset+"*) ;;
      *) args+=" +verilator+rand+reset+2 +verilator+seed+${seed}" ;;
    esac

    echo "test-netlist-${unit}: ${stage} ${test} seed ${seed}"
    # shellcheck disable=SC2086
    timeout 600 "${build_dir}/V${top}" ${args} >"${log}" 2>&1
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
