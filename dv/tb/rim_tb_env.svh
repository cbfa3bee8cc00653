// Testbench environment

class rim_tb_env;
  rim_tb_cfg cfg;
  rim_tb_rng rng;
  rim_tb_ref refm;
  rim_tb_axi axi;
  rim_tb_link link;
  rim_tb_home home;
  rim_tb_cpu cpu;
  rim_tb_apb apb;

  virtual rim_tb_axi_if axi_vif;
  virtual rim_tb_mesh_if mesh_vif;
  virtual rim_tb_apb_if apb_vif;

  cycle_t now;
  bit in_reset;
  int unsigned leave_reset_count;
  bit done;
  string stop_reason;

  // Hardware reset requests from the test
  bit reset_assert_req;
  int unsigned reset_hold_cycles;
  int unsigned reset_held;
  bit reset_release_req;
  int unsigned resets;
  cycle_t reset_release_cycle;

  // Watchdog
  cycle_t last_progress;
  int unsigned last_progress_sum;
  bit link_seen_up;
  cycle_t last_axi_progress;
  int unsigned last_axi_sum;
  cycle_t last_answer_progress;
  cycle_t last_answer_seen;
  int unsigned last_answer_w_beats;
  bit answer_watch_on;

  // End of test
  bit draining;
  cycle_t quiet_since;

  function new(virtual rim_tb_axi_if axi_vif, virtual rim_tb_mesh_if mesh_vif,
               virtual rim_tb_apb_if apb_vif);
    this.axi_vif = axi_vif;
    this.mesh_vif = mesh_vif;
    this.apb_vif = apb_vif;
    cfg = new();
    cfg.read_plusargs();
    in_reset = 1'b1;
    reset_hold_cycles = 5;
  endfunction

  // Build the models once the test has set its knobs
  function void start();
    cfg.read_overrides();
    rng = new(64'(cfg.seed));
    refm = new(cfg);
    axi = new(axi_vif, cfg, rng, refm);
    link = new(mesh_vif, cfg, rng);
    home = new(cfg, rng, refm, link);
    link.home = home;
    cpu = new(cfg, rng, refm, home);
    home.cpu = cpu;
    apb = new(apb_vif);
    axi.home = home;
    drive_idle();
    rim_tb_log::info($sformatf("start: %s", cfg.describe()));
  endfunction

  function void drive_idle();
    if (axi == null) begin
      return;
    end
    axi.drive_idle();
    link.drive_idle();
    apb.drive_idle();
  endfunction

  // Called one step after the rising edge
  function void drive();
    if (in_reset) begin
      drive_idle();
      return;
    end
    axi.drive();
    link.drive();
    apb.drive();
  endfunction

  // Reset control for the top module
  function bit reset_assert_pending();
    if (reset_assert_req) begin
      reset_assert_req = 1'b0;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit reset_release_pending();
    if (reset_release_req) begin
      reset_release_req = 1'b0;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Ask for a hardware reset of the given length
  function void hardware_reset(int unsigned cycles);
    reset_assert_req  = 1'b1;
    reset_hold_cycles = cycles;
    rim_tb_log::info($sformatf("asserting rst_n for %0d cycles", cycles));
  endfunction

  function bit link_up();
    return link.up();
  endfunction

  // Forget every transaction when the reset is asserted
  local function void enter_reset();
    in_reset   = 1'b1;
    reset_held = 0;
    if (resets != 0) begin
      axi.reset();
      home.reset();
      link.reset();
      cpu.reset();
      apb.reset();
      refm.abandon_all();
      refm.abandon_unwritten();
      refm.clear_fences();
    end
    resets++;
    drive_idle();
  endfunction

  // Called two steps before the rising edge
  function void sample (logic rst_n);
    now++;
    rim_tb_log::now = now;

    // Hardware reset
    if (rst_n !== 1'b1) begin
      if (!in_reset || resets == 0) begin
        enter_reset();
      end
      reset_held++;
      check_reset_outputs();
      if (reset_held == reset_hold_cycles) begin
        reset_release_req = 1'b1;
      end
      return;
    end
    if (in_reset) begin
      in_reset = 1'b0;
      leave_reset_count = 3;
      reset_release_cycle = now;
      last_progress = now;
      last_axi_progress = now;
      last_answer_progress = now;
    end

    // The block leaves reset on the third rising edge after rst_n rises
    if (leave_reset_count != 0) begin
      check_reset_outputs();
      leave_reset_count--;
      return;
    end

    axi.sample();
    link.sample();
    apb.sample();
    home.step();
    cpu.step();
    watchdog();
  endfunction

  local function void check_reset_outputs();
    axi.check_reset_outputs();
    link.check_reset_outputs();
    apb.check_reset_outputs();
  endfunction

  function void progress();
    last_progress = now;
  endfunction

  local function void watchdog();
    int unsigned sum;
    sum = axi.writes_answered + axi.reads_answered + axi.w_beats + link.flits_in[ChReq] +
        link.flits_in[ChRsp] + link.flits_in[ChDat] + home.cpu_loads + home.cpu_stores;
    if (sum != last_progress_sum) begin
      last_progress_sum = sum;
      last_progress = now;
    end
    if (link.up()) begin
      link_seen_up = 1'b1;
    end
    if (!link_seen_up && now > reset_release_cycle + cfg.link_up_limit) begin
      stop($sformatf("the link did not come up within %0d cycles of reset", cfg.link_up_limit));
    end
    if (now > cfg.max_cycles) begin
      stop($sformatf("test ran past %0d cycles", cfg.max_cycles));
    end
    if ((!axi.idle() || !home.idle()) && now > last_progress + cfg.stall_cycles) begin
      stop($sformatf(
           "no progress for %0d cycles with %0d AXI transactions outstanding",
           cfg.stall_cycles,
           axi.outstanding()
           ));
    end
    axi_watchdog();
    answer_watchdog();
  endfunction

  function bit cpu_traffic();
    return cfg.cpu_snoop_pct != 0 || cfg.cpu_load_pct != 0 || cfg.cpu_store_pct != 0 ||
        home.cpu_requests != 0 || home.cpu_loads != 0 || home.cpu_stores != 0;
  endfunction

  // Stop a directed test whose AXI answers stall while CPU traffic goes on
  // CPU loads, stores and snoops keep the stall watchdog quiet, so a test with
  // CPU traffic also needs AXI answers. A B or R beat counts, and so do a B or
  // R that waits for the testbench's ready and a W beat, which the testbench
  // may hold back. The limit is the longest wait that the timeout registers
  // allow: a completion timeout at its third tick, a drain timeout and the
  // link's restart. With either timeout off nothing bounds the wait, so the
  // watchdog waits until both are on. The random tests keep their own.
  local function void answer_watchdog();
    cycle_t limit;
    if (!cfg.watch_answers || cfg.answer_stall_cycles != 0 || !cpu_traffic() ||
        apb.timeout_base == 0 || apb.drain_timeout == 0) begin
      last_answer_progress = now;
      return;
    end
    limit = 3 * cycle_t'(apb.timeout_base) + 256 * cycle_t'(apb.drain_timeout) + cfg.link_up_limit;
    if (!answer_watch_on) begin
      answer_watch_on = 1'b1;
      rim_tb_log::info($sformatf("answer watchdog on, %0d cycles without an AXI answer", limit));
    end
    if (axi.outstanding() == 0 || axi.last_answer != last_answer_seen ||
        axi.w_beats != last_answer_w_beats || axi_vif.bvalid === 1'b1 ||
        axi_vif.rvalid === 1'b1) begin
      last_answer_seen = axi.last_answer;
      last_answer_w_beats = axi.w_beats;
      last_answer_progress = now;
    end
    if (now > last_answer_progress + limit) begin
      stop($sformatf(
           "no AXI answer for %0d cycles with %0d AXI transactions outstanding",
           limit,
           axi.outstanding()
           ));
    end
  endfunction

  // Stop a run whose AXI port stalls while other traffic goes on
  // Only AXI handshakes count here, so CPU loads, stores and snoops, which
  // keep the stall watchdog above quiet, cannot hide a hang.
  local function void axi_watchdog();
    int unsigned sum;
    sum = axi.writes_accepted + axi.reads_accepted + axi.w_beats + axi.writes_answered +
        axi.reads_answered;
    if (sum != last_axi_sum || axi.idle()) begin
      last_axi_sum = sum;
      last_axi_progress = now;
    end
    if (cfg.answer_stall_cycles != 0 && now > last_axi_progress + cfg.answer_stall_cycles) begin
      stop($sformatf(
           "no AXI handshake for %0d cycles with %0d AXI transactions outstanding",
           cfg.answer_stall_cycles,
           axi.outstanding()
           ));
    end
  endfunction

  // End the test with a failure
  function void stop(string reason);
    if (done) begin
      return;
    end
    rim_tb_log::error("watchdog", reason);
    stop_reason = reason;
    done = 1'b1;
  endfunction

  // Whether all traffic has finished
  function bit quiet();
    return axi.idle() && home.idle() && cpu.idle() && apb.idle() && link.up();
  endfunction

  // Finish once everything is quiet for a while
  function bit drain_done();
    if (!quiet()) begin
      quiet_since = now;
      return 1'b0;
    end
    return now >= quiet_since + cfg.quiet_cycles;
  endfunction

  function void finish();
    done = 1'b1;
  endfunction

  function bit finished();
    return done;
  endfunction

  // Final checks and the summary
  function int unsigned report();
    rim_tb_hline ln;
    if (stop_reason != "") begin
      axi.report_outstanding();
      home.report_open();
      link.report_open();
    end else begin
      foreach (home.lines[a]) begin
        ln = home.lines[a];
        refm.final_check(a, ln.mem, ln.poison);
      end
    end
    rim_tb_log::info($sformatf(
                     {
                       "summary: %0d writes and %0d reads accepted, %0d B and %0d R ",
                       "answered (%0d with SLVERR), %0d WRAP reads back to their start line"
                     },
                     axi.writes_accepted,
                     axi.reads_accepted,
                     axi.writes_answered,
                     axi.reads_answered,
                     axi.errors_answered,
                     axi.revisit_reads
                     ));
    rim_tb_log::info($sformatf(
                     {
                       "summary: homes gave %0d grants, %0d ReadOnce, %0d write-backs, ",
                       "%0d WritePtl, %0d Evict, %0d RetryAck, %0d CreditGrant, ",
                       "%0d of them with their RetryAck"
                     },
                     home.grants,
                     home.read_onces,
                     home.write_backs,
                     home.write_ptls,
                     home.evicts,
                     home.retries_sent,
                     home.credit_grants_sent,
                     home.grants_with_retry
                     ));
    rim_tb_log::info($sformatf(
                     {
                       "summary: %0d snoops (%0d with data, %0d released), longest ",
                       "answer %0d cycles, %0d CPU loads, %0d CPU stores, %0d dirty lines saved"
                     },
                     home.snoops_sent,
                     home.data_snoops,
                     home.release_snoops,
                     home.max_snoop_latency,
                     home.cpu_loads,
                     home.cpu_stores,
                     home.saved_dirty
                     ));
    rim_tb_log::info($sformatf(
                     {
                       "summary: %0d commits inferred, %0d producer-consumer loads, ",
                       "%0d ordering errors, %0d checks, %0d errors"
                     },
                     refm.inferred_commits,
                     refm.pc_loads,
                     refm.ordering_errors,
                     rim_tb_log::checks,
                     rim_tb_log::errors
                     ));
    if (rim_tb_log::errors != 0) begin
      string areas;
      areas = "";
      foreach (rim_tb_log::area_errors[a]) begin
        areas = {areas, $sformatf(" %s %0d", a, rim_tb_log::area_errors[a])};
      end
      rim_tb_log::info($sformatf("errors by area:%s", areas));
      rim_tb_log::info($sformatf("first error: %s", rim_tb_log::first_error));
    end
    return rim_tb_log::errors;
  endfunction
endclass
