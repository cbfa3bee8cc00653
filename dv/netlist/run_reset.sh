#!/bin/bash
# Netlist reset from X runner

set -u -o pipefail

unit=${1:?usage: run_reset.sh <unit> <flow results folder>}
results=${2:?usage: run_reset.sh <unit> <flow results folder>}
top=tb_rim_${unit}_reset
build_dir=${NETLIST_BUILD_DIR:-build/netlist}/${unit}_reset
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell

# Take the build from the flow's design name, rim_<build>_<unit>
design=$(basename "$(dirname "${results}")")
build=${design#rim_}
build=${build%_"${unit}"}
if [ "${design}" != "rim_${build}_${unit}" ] || [ ! -f "rtl/cfg/${build}/rim_cfg_pkg.sv" ]; then
  echo "FAIL test-netlist-reset-${unit} (no build in the results folder ${results})"
  exit 1
fi

if [ ! -f "dv/netlist/${top}.sv" ]; then
  echo "FAIL test-netlist-reset: no reset testbench for rim_${unit}"
  exit 1
fi
mkdir -p "${build_dir}"

failed=0
for stage in 1_2_yosys 6_final; do
  netlist=${results}/${stage}.v
  log=${build_dir}/${stage}.log
  if [ ! -f "${netlist}" ]; then
    echo "FAIL test-netlist-reset-${unit} (no netlist ${netlist})"
    exit 1
  fi

  # Build with the stock cell models
  # The flops of these models read their data and reset through the delayed
  # nets of their timing checks, so the specify blocks must be compiled in.
  echo "test-netlist-reset-${unit}: building ${top} on ${netlist}"
  if ! iverilog -g2012 -gspecify -I dv/netlist -o "${build_dir}/${stage}.vvp" -s "${top}" \
      "rtl/cfg/${build}/rim_cfg_pkg.sv" rtl/common/rim_pkg.sv rtl/lbuf/rim_lbuf_pkg.sv "${netlist}" \
      "${cells}"/asap7sc7p5t_*RVT*.v "${cells}/empty.v" rtl/common/models/*.sv \
      "dv/netlist/${top}.sv" >"${build_dir}/${stage}_build.log" 2>&1; then
    grep -m 20 -i "error" "${build_dir}/${stage}_build.log"
    echo "FAIL test-netlist-reset-${unit} (build failed, log ${build_dir}/${stage}_build.log)"
    exit 1
  fi

  # Run
  echo "test-netlist-reset-${unit}: ${stage} test_reset_from_x"
  timeout 600 vvp -n "${build_dir}/${stage}.vvp" >"${log}" 2>&1
  status=$?
  grep -E "^reset: |ERROR" "${log}" | head -20
  if [ "${status}" -eq 0 ] && grep -q "^test_reset_from_x: PASS" "${log}" && ! grep -q "ERROR" "${log}"; then
    echo "PASS ${stage} test_reset_from_x"
  else
    echo "FAIL ${stage} test_reset_from_x (exit status ${status}, log ${log})"
    failed=1
  fi
done

if [ "${failed}" -ne 0 ]; then
  echo "FAIL test-netlist-reset-${unit}"
  exit 1
fi
echo "PASS test-netlist-reset-${unit}"
