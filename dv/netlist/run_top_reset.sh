#!/bin/bash
# Top-level netlist reset from X runner

set -u -o pipefail

usage() {
  echo "usage: dv/netlist/run_top_reset.sh <netlist>" >&2
  exit 2
}

[ $# -eq 1 ] || usage
netlist=$(realpath -m "$1")

cd "$(dirname "$0")/../.."
build_dir=${NETLIST_BUILD_DIR:-build/netlist}/top_reset
time_limit=${NETLIST_TIME_LIMIT:-1800}
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
log=${build_dir}/test_reset_from_x.log

if [ ! -f "${netlist}" ]; then
  echo "FAIL test-netlist-top-reset (no netlist ${netlist})"
  exit 1
fi
mkdir -p "${build_dir}"

# Flip-flop models without timing checks
# The stock flops read their pins through the delayed nets of their timing
# checks, which Icarus drives only with the specify blocks compiled in. Those
# blocks more than double the compiler's memory, past what the machine has for
# the whole bridge, so the runner copies the stock flop models with the pins
# wired straight to their UDPs and compiles every cell without timing.
models=()
for file in "${cells}"/asap7sc7p5t_*_RVT_*.v; do
  case "${file}" in
    *_SEQ_*) ;;
    *) models+=("${file}") ;;
  esac
done
sed -e '/^[[:space:]]*specify/,/^[[:space:]]*endspecify/d' -e '/wire delayed_/d' -e 's/delayed_//g' \
  "${cells}"/asap7sc7p5t_SEQ_RVT_*.v >"${build_dir}/asap7_seq_untimed.v"
models+=("${build_dir}/asap7_seq_untimed.v" "${cells}/empty.v" rtl/common/models/*.sv)

# Build the reset testbench around the netlist
echo "test-netlist-top-reset: building tb_rim_top_reset on ${netlist}"
start=$(date +%s)
if ! iverilog -g2012 -o "${build_dir}/tb_rim_top_reset.vvp" -s tb_rim_top_reset \
    rtl/cfg/small/rim_cfg_pkg.sv rtl/common/rim_pkg.sv "${netlist}" "${models[@]}" \
    dv/netlist/tb_rim_top_reset.sv >"${build_dir}/build.log" 2>&1; then
  grep -m 20 -i "error" "${build_dir}/build.log"
  echo "FAIL test-netlist-top-reset (build failed, log ${build_dir}/build.log)"
  exit 1
fi
echo "test-netlist-top-reset: built in $(($(date +%s) - start)) s"

# Run
echo "test-netlist-top-reset: running test_reset_from_x"
start=$(date +%s)
timeout "${time_limit}" vvp -n "${build_dir}/tb_rim_top_reset.vvp" >"${log}" 2>&1
status=$?
grep -E "^reset: |ERROR" "${log}" | head -20
if [ "${status}" -eq 0 ] && grep -q "^test_reset_from_x: PASS" "${log}" && ! grep -q "ERROR" "${log}"; then
  echo "PASS small netlist test_reset_from_x ($(($(date +%s) - start)) s)"
  echo "test-netlist-top-reset: 1 passed, 0 failed"
  exit 0
fi
echo "FAIL small netlist test_reset_from_x (exit ${status}, log ${log})"
echo "test-netlist-top-reset: 0 passed, 1 failed"
exit 1
