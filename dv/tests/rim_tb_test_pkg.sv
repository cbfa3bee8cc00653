// Top-level tests

package rim_tb_test_pkg;
  import rim_pkg::*;
  import rim_tb_pkg::*;

  // Test arithmetic mixes 64-bit cycle counts with 32-bit knobs.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  typedef class rim_tb_errors_factory;
  typedef class rim_tb_protocol_factory;
  typedef class rim_tb_ecc_factory;
  typedef class rim_tb_ecc_rows_factory;
  typedef class rim_tb_ecc_fields_factory;
  typedef class rim_tb_ecc_banks_factory;
  typedef class rim_tb_ecc_stuck_factory;
  typedef class rim_tb_ecc_pairs_factory;
  typedef class rim_tb_ecc_atomics_factory;
  typedef class rim_tb_ecc_atomics_more_factory;
  typedef class rim_tb_writeback_factory;
  typedef class rim_tb_stress_factory;
  typedef class rim_tb_gaps_factory;
  typedef class rim_tb_holes_factory;
  typedef class rim_tb_reads_factory;
  typedef class rim_tb_held_read_factory;
  typedef class rim_tb_stranded_factory;
  typedef class rim_tb_wrap_factory;
  typedef class rim_tb_meetings_factory;
  typedef class rim_tb_shared_factory;
  typedef class rim_tb_link_faults_factory;
  typedef class rim_tb_link_deadlock_factory;
  typedef class rim_tb_link_drain_factory;

  `include "rim_tb_tests.svh"
  `include "rim_tb_tests_errors.svh"
  `include "rim_tb_tests_protocol.svh"
  `include "rim_tb_tests_ecc.svh"
  `include "rim_tb_tests_ecc_rows.svh"
  `include "rim_tb_tests_ecc_fields.svh"
  `include "rim_tb_tests_ecc_banks.svh"
  `include "rim_tb_tests_ecc_stuck.svh"
  `include "rim_tb_tests_ecc_pairs.svh"
  `include "rim_tb_tests_ecc_atomics.svh"
  `include "rim_tb_tests_ecc_atomics_more.svh"
  `include "rim_tb_tests_stress.svh"
  `include "rim_tb_tests_gaps.svh"
  `include "rim_tb_tests_holes.svh"
  `include "rim_tb_tests_writeback.svh"
  `include "rim_tb_tests_reads.svh"
  `include "rim_tb_tests_held_read.svh"
  `include "rim_tb_tests_stranded.svh"
  `include "rim_tb_tests_wrap.svh"
  `include "rim_tb_tests_meetings.svh"
  `include "rim_tb_tests_shared.svh"
  `include "rim_tb_tests_link_faults.svh"
  `include "rim_tb_tests_link_deadlock.svh"
  `include "rim_tb_tests_link_drain.svh"

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endpackage
