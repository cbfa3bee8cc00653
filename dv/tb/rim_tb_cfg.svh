// Test knobs

class rim_tb_cfg;
  string test_name = "test_smoke_write";
  int unsigned seed = 1;
  bit is_large = rim_pkg::IsLarge;

  // Run control
  cycle_t max_cycles = 100000;
  cycle_t stall_cycles = 8000;
  cycle_t answer_stall_cycles = 0;
  bit watch_answers = 1'b1;
  cycle_t link_up_limit = 2000;
  cycle_t quiet_cycles = 50;

  // Traffic shape
  int unsigned stream_count = 4;
  int unsigned id_count = 4;
  int unsigned page_count = 4;
  int unsigned max_burst_bytes = 1024;
  int unsigned pct_relaxed = 10;
  int unsigned pct_id_ordered = 10;
  int unsigned pct_fixed = 5;
  int unsigned pct_wrap = 10;
  int unsigned pct_narrow = 20;
  int unsigned pct_revisit_read = 0;
  int unsigned pct_partial_strobe = 20;
  int unsigned pct_poison = 0;
  int unsigned pct_protocol_error = 0;

  // AXI timing
  int unsigned aw_gap_max = 3;
  int unsigned ar_gap_max = 3;
  int unsigned w_lag_max = 4;
  int unsigned pct_w_bubble = 10;
  int unsigned pct_bready = 80;
  int unsigned pct_rready = 80;
  int unsigned max_outstanding_writes = 64;
  int unsigned max_outstanding_reads = 32;

  // Homes
  int unsigned own_latency = rim_pkg::IsLarge ? 90 : 60;
  int unsigned own_spread = 20;
  int unsigned read_latency = rim_pkg::IsLarge ? 90 : 60;
  int unsigned wb_latency = 30;
  int unsigned comp_latency = 10;
  int unsigned retry_latency = 4;
  int unsigned pct_retry = 0;
  int unsigned grant_delay_min = 20;
  int unsigned grant_delay_max = 200;

  // Share of refusals whose CreditGrant follows the RetryAck within two cycles
  int unsigned pct_grant_with_retry = 0;

  // Mesh link
  int unsigned mesh_req_depth = 16;
  int unsigned mesh_rsp_depth = 16;
  int unsigned mesh_dat_depth = 16;
  int unsigned mesh_credit_delay = 0;
  int unsigned link_ack_delay = 3;

  // Cycles of a low link request that the mesh sees before it drops the acknowledge
  int unsigned link_ack_drop_delay = 2;
  int unsigned pct_single_slot = 0;
  int unsigned pct_empty_flit = 0;
  int unsigned parity_error_flit = 0;

  // Flip payload bit dat_flip_bit of DAT flit dat_flip_flit to the bridge, counted from 1
  // The bit is flipped after the parity is computed, so that the parity bit
  // over it is wrong. Zero leaves every DAT flit intact.
  int unsigned dat_flip_flit = 0;
  int unsigned dat_flip_bit = 0;

  // Break the parity of a corrupted flit with a random payload bit instead of parity bit 0
  bit parity_flip_payload = 1'b0;

  // CPU agents
  int unsigned cpu_snoop_pct = 0;
  int unsigned cpu_snoop_delay_max = 40;
  int unsigned cpu_snoop_at_wbf_pct = 0;
  int unsigned cpu_load_pct = 0;
  int unsigned cpu_store_pct = 0;
  bit cpu_lines = 1'b0;

  // Checks
  bit check_snoop_bound = 1'b1;
  bit allow_failures = 1'b0;
  bit check_tag_reuse = 1'b0;
  bit kept_grant_any_request = 1'b0;
  bit check_snoops_at_link_reset = 1'b1;
  cycle_t drain_timeout_cycles = 0;
  int unsigned kept_grant_slack = 16;

  // Flag a new credited request unless some delivered grant is owed to no refusal
  bit check_owed_grants = 1'b0;

  // Cycles after a CreditGrant in which new requests to its home are counted
  int unsigned grant_window = 4;

  // Read the seed, the test name and knob overrides from plusargs
  function void read_plusargs();
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    if ($test$plusargs("VERBOSE")) begin
      rim_tb_log::verbose = 1'b1;
    end
  endfunction

  // Apply overrides after the test has chosen its knobs
  function void read_overrides();
    void'($value$plusargs("OWN_LATENCY=%d", own_latency));
    void'($value$plusargs("OWN_SPREAD=%d", own_spread));
    void'($value$plusargs("PCT_RETRY=%d", pct_retry));
    void'($value$plusargs("PCT_GRANT_WITH_RETRY=%d", pct_grant_with_retry));
    void'($value$plusargs("PCT_REVISIT_READ=%d", pct_revisit_read));
    void'($value$plusargs("CPU_SNOOP_PCT=%d", cpu_snoop_pct));
    void'($value$plusargs("PCT_BREADY=%d", pct_bready));
    void'($value$plusargs("PCT_RREADY=%d", pct_rready));
    void'($value$plusargs("MESH_CREDIT_DELAY=%d", mesh_credit_delay));
    void'($value$plusargs("PARITY_ERROR_FLIT=%d", parity_error_flit));
    void'($value$plusargs("DAT_FLIP_FLIT=%d", dat_flip_flit));
    void'($value$plusargs("DAT_FLIP_BIT=%d", dat_flip_bit));
    void'($value$plusargs("PARITY_FLIP_PAYLOAD=%d", parity_flip_payload));
    void'($value$plusargs("CHECK_SNOOPS_AT_LINK_RESET=%d", check_snoops_at_link_reset));
  endfunction

  function string describe();
    return $sformatf(
        {
          "%s seed %0d, %s build, own latency %0d+%0d, wb %0d, retry %0d%%, ",
          "snooped %0d%%, bready %0d%%, rready %0d%%, grant with retry %0d%%, ",
          "revisit reads %0d%%"
        },
        test_name,
        seed,
        is_large ? "Large" : "Small",
        own_latency,
        own_spread,
        wb_latency,
        pct_retry,
        cpu_snoop_pct,
        pct_bready,
        pct_rready,
        pct_grant_with_retry,
        pct_revisit_read
    );
  endfunction
endclass
