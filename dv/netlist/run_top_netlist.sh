#!/bin/bash
# Top-level netlist test runner

set -u -o pipefail

usage() {
  echo "usage: dv/netlist/run_top_netlist.sh <netlist> test:seed ..." >&2
  exit 2
}

[ $# -ge 2 ] || usage
netlist=$(realpath -m "$1")
shift
tests=("$@")

cd "$(dirname "$0")/../.."
build_dir=${NETLIST_BUILD_DIR:-build/netlist}/top
jobs=${NETLIST_JOBS:-2}
time_limit=${NETLIST_TIME_LIMIT:-1800}
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
cells=${platform}/verilog/stdcell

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

# Netlist with the cell logic from the Liberty functions
# Verilator inlines a cell instance in a time that grows with the size of the
# module that holds it, so the units of the netlist, with tens of thousands of
# cells each, do not finish. The runner writes a copy of the netlist in which
# every standard cell is replaced by its Liberty function, an assignment for a
# gate and an always block for a flip-flop, on the same nets. The macros stay
# instances of their models.
liberty=("${platform}"/lib/NLDM/asap7sc7p5t_{AO,OA,SIMPLE,INVBUF}_RVT_TT_*.lib.gz
  "${platform}"/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_*.lib)
echo "test-netlist-top: writing the cell logic of ${netlist} from ${#liberty[@]} Liberty files"
if ! python3 dv/netlist/top_cell_models.py "${liberty[@]}" --netlist "${netlist}" \
    --netlist-out "${build_dir}/rim_top_cells.v" --check "${build_dir}/cells_check.v"; then
  echo "FAIL test-netlist-top (netlist not rewritten)"
  exit 1
fi

# Check the cell logic against the stock models
# Every cell that the netlist uses goes side by side with its stock model in
# Icarus, with every input combination of a gate and a random sequence into a
# flip-flop. The stock flip-flops are compiled without their timing checks, as
# in the reset test.
stock=()
for file in "${cells}"/asap7sc7p5t_*_RVT_TT_*.v; do
  case "${file}" in
    *_SEQ_*) ;;
    *) stock+=("${file}") ;;
  esac
done
sed -e '/^[[:space:]]*specify/,/^[[:space:]]*endspecify/d' -e '/wire delayed_/d' -e 's/delayed_//g' \
  "${cells}"/asap7sc7p5t_SEQ_RVT_TT_*.v >"${build_dir}/asap7_seq_untimed.v"
echo "test-netlist-top: checking the cell logic against the stock models"
if ! iverilog -g2012 -o "${build_dir}/cells_check.vvp" -s tb_top_cell_models \
    "${build_dir}/cells_check.v" "${stock[@]}" "${build_dir}/asap7_seq_untimed.v" \
    >"${build_dir}/cells_check.log" 2>&1 ||
  ! vvp -n "${build_dir}/cells_check.vvp" >>"${build_dir}/cells_check.log" 2>&1 ||
  ! grep -q "^cell check: PASS" "${build_dir}/cells_check.log"; then
  grep -m 10 -E "ERROR|error|cell check" "${build_dir}/cells_check.log"
  echo "FAIL test-netlist-top (cell logic differs from the stock models, log ${build_dir}/cells_check.log)"
  exit 1
fi
grep "^cell check: [0-9]" "${build_dir}/cells_check.log" | sed 's/^/    /'

# Keep the netlist modules apart
# The units are kept as modules of their own, which saves Verilator inlining
# them into one rim_top of about half a million statements.
modules_vlt=${build_dir}/netlist_modules.vlt
{
  echo '`verilator_config'
  sed -n -E 's/^module \\?([^ (]+).*/\1/p' "${netlist}" | grep -v '^rim_top$' |
    sed -E 's/(.*)/no_inline -module "\1"/'
} >"${modules_vlt}"
echo "test-netlist-top: $(($(wc -l <"${modules_vlt}") - 1)) netlist modules kept apart"

# Macro models
models=(rtl/common/models/*.sv)

# Verilate the top-level testbench around the netlist
# RIM_NETLIST leaves out the line buffer flips, which reach into the RTL. The
# bound checkers and the cover modules are not listed, since the signals they
# watch are gone from the netlist.
echo "test-netlist-top: verilating rim_tb_top on ${netlist}"
start=$(date +%s)
if ! /usr/bin/time -f "%M" -o "${build_dir}/verilate_memory.txt" \
  verilator --cc --exe --main --timing --assert -Wno-fatal \
    --timescale 1ns/100ps --x-assign unique --x-initial unique --unroll-count 4 \
    +define+RIM_NETLIST --top-module rim_tb_top -Mdir "${build_dir}/obj" \
    "${modules_vlt}" "${packages[@]}" "${build_dir}/rim_top_cells.v" "${models[@]}" \
    +incdir+dv/tb +incdir+dv/tests \
    dv/tb/rim_tb_axi_if.sv dv/tb/rim_tb_mesh_if.sv dv/tb/rim_tb_apb_if.sv \
    dv/tb/rim_tb_pkg.sv dv/tests/rim_tb_test_pkg.sv dv/tb/rim_tb_top.sv \
    >"${build_dir}/build.log" 2>&1; then
  grep -m 20 "%Error" "${build_dir}/build.log"
  echo "FAIL test-netlist-top (verilation failed, log ${build_dir}/build.log)"
  exit 1
fi
verilated=$(date +%s)
echo "test-netlist-top: verilated in $((verilated - start)) s, peak $(($(cat "${build_dir}/verilate_memory.txt") / 1024)) MB"

# Compile the model
# The C++ of the netlist is about 170 MB. At -O1 its two largest parts were
# still compiling after 15 minutes, so the model is compiled without
# optimization unless NETLIST_OPT says otherwise. Verilator has exited by
# then, so its memory is free for the compile.
echo "test-netlist-top: compiling the model with ${jobs} jobs"
if ! /usr/bin/time -f "%M" -o "${build_dir}/compile_memory.txt" \
  make -C "${build_dir}/obj" -f Vrim_tb_top.mk -j "${jobs}" \
    OPT_FAST="${NETLIST_OPT:--O0}" OPT_GLOBAL="${NETLIST_OPT:--O0}" OPT_SLOW=-O0 \
    >>"${build_dir}/build.log" 2>&1; then
  grep -m 20 -E "error|Error" "${build_dir}/build.log"
  echo "FAIL test-netlist-top (compile failed, log ${build_dir}/build.log)"
  exit 1
fi
echo "test-netlist-top: compiled in $(($(date +%s) - verilated)) s, peak $(($(cat "${build_dir}/compile_memory.txt") / 1024)) MB per job"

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
