#!/bin/bash
# Top-level netlist test runner

set -u -o pipefail

usage() {
  echo "usage: dv/netlist/run_top_netlist.sh <netlist> [test:seed ...]" >&2
  exit 2
}

[ $# -ge 1 ] || usage
netlist=$(realpath -m "$1")
shift

cd "$(dirname "$0")/../.."
build_dir=${NETLIST_BUILD_DIR:-build/netlist}/top
jobs=${NETLIST_JOBS:-2}
time_limit=${NETLIST_TIME_LIMIT:-1800}
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell

# Tests and their seeds
# The seeds are those of the default top-level list. Tests that flip line
# buffer bits are left out, because the netlist build has no RTL line buffer.
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  tests=(test_smoke_write:1 test_read_latency:16 test_write_after_reset:2 test_atomics:20)
fi

if [ ! -f "${netlist}" ]; then
  echo "FAIL test-netlist-top (no netlist ${netlist})"
  exit 1
fi
mkdir -p "${build_dir}"

# Expand a file list and the lists it names
expand_list() {
  local line
  while read -r line; do
    case "${line}" in
      '' | '#'*) ;;
      -f\ *) expand_list "${line#-f }" ;;
      *) echo "${line}" ;;
    esac
  done <"$1"
}

# Packages of the Small build
# The netlist holds the modules, but the testbench and the port types still
# need the packages, in file list order.
mapfile -t packages < <(expand_list rtl/rim_small.f | grep '_pkg\.sv$')

# Cell and macro models
# The flip-flops take the models in dv/netlist, which update like the RTL's
# flops, and every other cell its stock model.
models=()
for file in "${cells}"/asap7sc7p5t_*_RVT_TT_*.v; do
  case "${file}" in
    *_SEQ_*) ;;
    *) models+=("${file}") ;;
  esac
done
models+=(dv/netlist/asap7_flops.v "${cells}/empty.v" rtl/common/models/*.sv)

# Build the top-level testbench around the netlist
# RIM_NETLIST leaves out the line buffer flips, which reach into the RTL. The
# bound checkers and the cover modules are not listed, since the signals they
# watch are gone from the netlist.
echo "test-netlist-top: building rim_tb_top on ${netlist}"
start=$(date +%s)
if ! verilator --binary --timing --assert -j "${jobs}" -Wno-fatal -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
    --timescale 1ns/100ps --x-assign unique --x-initial unique --unroll-count 4 \
    -CFLAGS "${NETLIST_CFLAGS:--O1}" \
    +define+RIM_NETLIST --top-module rim_tb_top -Mdir "${build_dir}/obj" \
    "${packages[@]}" "${netlist}" "${models[@]}" \
    +incdir+dv/tb +incdir+dv/tests \
    dv/tb/rim_tb_axi_if.sv dv/tb/rim_tb_mesh_if.sv dv/tb/rim_tb_apb_if.sv \
    dv/tb/rim_tb_pkg.sv dv/tests/rim_tb_test_pkg.sv dv/tb/rim_tb_top.sv \
    >"${build_dir}/build.log" 2>&1; then
  grep -m 20 "%Error" "${build_dir}/build.log"
  echo "FAIL test-netlist-top (build failed, log ${build_dir}/build.log)"
  exit 1
fi
echo "test-netlist-top: built in $(($(date +%s) - start)) s"

# Run
# A test passes with a clean exit and its RESULT PASS line.
failed=0
for entry in "${tests[@]}"; do
  test=${entry%%:*}
  seed=${entry##*:}
  log=${build_dir}/${test}_${seed}.log
  echo "test-netlist-top: running ${test} seed ${seed}"
  t0=$(date +%s)
  timeout "${time_limit}" "${build_dir}/obj/Vrim_tb_top" "+TEST=${test}" "+SEED=${seed}" \
    "+verilator+seed+${seed}" "+verilator+rand+reset+2" >"${log}" 2>&1
  status=$?
  grep -h -E "\] (throughput|read latency)" "${log}" | sed 's/^\[[0-9]*\] /    /'
  if [ "${status}" -eq 0 ] && grep -q "^RESULT PASS ${test}\$" "${log}"; then
    echo "PASS small netlist ${test} seed ${seed} ($(($(date +%s) - t0)) s)"
  else
    grep -m 5 -E "ERROR|%Error|%Fatal" "${log}" | sed 's/^/    /'
    echo "FAIL small netlist ${test} seed ${seed} (exit ${status}, $(($(date +%s) - t0)) s, log ${log})"
    failed=$((failed + 1))
  fi
done

echo "test-netlist-top: $((${#tests[@]} - failed)) passed, ${failed} failed"
[ "${failed}" -eq 0 ]
