#!/bin/bash
# Tracker and snoop unit tests
# Usage: dv/unit/trk_snp/run.sh [large|small|both] [test[:seed] ...]
set -u
cd "$(dirname "$0")/../../.."

builds=${1:-both}
shift || true
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  tests=(test_full_writes test_partial_writes test_reads test_atomics test_snoops
         test_snoop_writeback test_escalation test_retry test_errors test_grant_errors test_late
         test_park test_drain_reset test_drain_timeout test_drain_timeout:5 test_random
         test_chain_data test_fill_race test_evict_retry)
fi
read -r -a seeds <<< "${SEEDS:-1}"
[ "$builds" = both ] && builds="large small"

sources="rtl/common/rim_pkg.sv rtl/common/rim_arb_rr.sv rtl/common/rim_arb_prio.sv
  rtl/common/rim_ram_1r1w.sv rtl/trk/rim_trk_pkg.sv rtl/trk/rim_trk_fsm_pkg.sv
  rtl/trk/rim_trk_array.sv rtl/trk/rim_trk_alloc.sv rtl/trk/rim_trk_rsp.sv
  rtl/trk/rim_trk_select.sv rtl/trk/rim_trk.sv rtl/trk/rim_trk_checker.sv rtl/snp/rim_snp.sv
  rtl/snp/rim_snp_checker.sv"

failed=0
for build in $builds; do
  out=build/unit_trk_snp_$build
  mkdir -p "$out"
  echo "== building $build"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --build-jobs 2 --unroll-count 4 -CFLAGS -O1 -Mdir "$out" -o tb \
      rtl/cfg/$build/rim_cfg_pkg.sv $sources \
      dv/unit/common/rim_tb_watchdog.sv dv/unit/trk_snp/tb_trk_snp.sv --top-module tb_trk_snp \
      > "$out/build.log" 2>&1; then
    echo "FAIL build $build (see $out/build.log)"
    failed=1
    continue
  fi
  for entry in "${tests[@]}"; do
    # A test named with a seed runs that seed only
    test=${entry%%:*}
    test_seeds=("${seeds[@]}")
    [ "$entry" != "$test" ] && test_seeds=("${entry#*:}")
    for seed in "${test_seeds[@]}"; do
      start=$(date +%s)
      if timeout 120 "$out/tb" +TEST=$test +SEED=$seed > "$out/$test.$seed.log" 2>&1 &&
         grep -q "^PASS" "$out/$test.$seed.log"; then
        echo "PASS $build $test seed $seed ($(( $(date +%s) - start )) s)"
      elif grep -q -E "^$build[[:space:]]+$test[[:space:]]+$seed[[:space:]]" dv/cases/known_failures.txt; then
        # A failure that the known-issues list names is reported, not counted
        grep -m 5 "ERROR\|rim_trk:\|rim_snp:" "$out/$test.$seed.log"
        echo "KNOWN FAIL $build $test seed $seed (see $out/$test.$seed.log)"
      else
        echo "FAIL $build $test seed $seed (see $out/$test.$seed.log)"
        grep -m 5 "ERROR\|rim_trk:\|rim_snp:" "$out/$test.$seed.log"
        failed=1
      fi
    done
  done
done
exit $failed
