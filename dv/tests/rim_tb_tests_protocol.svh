// Protocol corner tests

// Messages seen on the coherent port
typedef enum int {
  WIRE_REQ,
  WIRE_RSP_OUT,
  WIRE_DAT_OUT,
  WIRE_RSP_IN,
  WIRE_SNP_IN,
  WIRE_DAT_IN
} rim_tb_wire_e;

class rim_tb_wire_event;
  cycle_t cycle;
  rim_tb_wire_e kind;
  int unsigned opcode;
  int unsigned txn_id;
  int unsigned home;
  line_addr_t line_addr;
  bit credited;
  int unsigned beat;
endclass

// Port log of every message, taken at the sample point of the models
class rim_tb_wire_watch;
  virtual rim_tb_mesh_if vif;
  rim_tb_wire_event events[$];

  function new(virtual rim_tb_mesh_if vif);
    this.vif = vif;
  endfunction

  local function void add(rim_tb_wire_e kind, int unsigned opcode, int unsigned txn_id,
                          int unsigned home, line_addr_t line_addr, bit credited,
                          int unsigned beat);
    rim_tb_wire_event e;
    e = new();
    e.cycle = rim_tb_log::now;
    e.kind = kind;
    e.opcode = opcode;
    e.txn_id = txn_id;
    e.home = home;
    e.line_addr = line_addr;
    e.credited = credited;
    e.beat = beat;
    events.push_back(e);
  endfunction

  function void sample ();
    req_flit_t req;
    rsp_flit_t rsp;
    snp_flit_t snp;
    dat_flit_t dat;
    req_msg_t  rm;
    rsp_msg_t  sm;

    // Bridge to mesh
    if (vif.req_valid === 1'b1) begin
      req = vif.req_flit;
      for (int s = 0; s < 2; s++) begin
        rm = req.payload.slot[s];
        if (rm.valid === 1'b1) begin
          add(WIRE_REQ, rm.opcode, rm.txn_id, rm.home, rm.line_addr, rm.credited, 0);
        end
      end
    end
    if (vif.rsp_out_valid === 1'b1) begin
      rsp = vif.rsp_out_flit;
      for (int s = 0; s < 2; s++) begin
        sm = rsp.payload.slot[s];
        if (sm.valid === 1'b1) begin
          add(WIRE_RSP_OUT, sm.opcode, sm.txn_id, sm.home, '0, 1'b0, 0);
        end
      end
    end
    if (vif.dat_out_valid === 1'b1) begin
      dat = vif.dat_out_flit;
      add(WIRE_DAT_OUT, dat.payload.header.opcode, dat.payload.header.txn_id,
          dat.payload.header.home, '0, 1'b0, dat.payload.header.beat);
    end

    // Mesh to bridge
    if (vif.rsp_in_valid === 1'b1) begin
      rsp = vif.rsp_in_flit;
      for (int s = 0; s < 2; s++) begin
        sm = rsp.payload.slot[s];
        if (sm.valid === 1'b1) begin
          add(WIRE_RSP_IN, sm.opcode, sm.txn_id, sm.home, '0, 1'b0, 0);
        end
      end
    end
    if (vif.snp_valid === 1'b1) begin
      snp = vif.snp_flit;
      add(WIRE_SNP_IN, snp.payload.msg.opcode, snp.payload.msg.txn_id, snp.payload.msg.home,
          snp.payload.msg.line_addr, 1'b0, 0);
    end
    if (vif.dat_in_valid === 1'b1) begin
      dat = vif.dat_in_flit;
      add(WIRE_DAT_IN, dat.payload.header.opcode, dat.payload.header.txn_id,
          dat.payload.header.home, '0, 1'b0, dat.payload.header.beat);
    end
  endfunction

  // First message of a kind and opcode for a tag, at or after a cycle
  function rim_tb_wire_event find_tag(rim_tb_wire_e kind, int unsigned opcode, int unsigned txn_id,
                                      cycle_t since);
    foreach (events[i]) begin
      if (events[i].cycle >= since && events[i].kind == kind && events[i].opcode == opcode &&
          events[i].txn_id == txn_id) begin
        return events[i];
      end
    end
    return null;
  endfunction

  // First request or snoop for a line, at or after a cycle
  function rim_tb_wire_event find_line(rim_tb_wire_e kind, int unsigned opcode,
                                       line_addr_t line_addr, cycle_t since);
    foreach (events[i]) begin
      if (events[i].cycle >= since && events[i].kind == kind && events[i].opcode == opcode &&
          events[i].line_addr == line_addr) begin
        return events[i];
      end
    end
    return null;
  endfunction

  // Every request for a line with one opcode, at or after a cycle
  function void all_line(rim_tb_wire_e kind, int unsigned opcode, line_addr_t line_addr,
                         cycle_t since, ref rim_tb_wire_event found[$]);
    found.delete();
    foreach (events[i]) begin
      if (events[i].cycle >= since && events[i].kind == kind && events[i].opcode == opcode &&
          events[i].line_addr == line_addr) begin
        found.push_back(events[i]);
      end
    end
  endfunction

  // Messages of one kind and opcode in a window of cycles
  function int unsigned count(rim_tb_wire_e kind, int unsigned opcode, cycle_t first, cycle_t last);
    int unsigned n;
    n = 0;
    foreach (events[i]) begin
      if (events[i].cycle >= first && events[i].cycle <= last && events[i].kind == kind &&
          events[i].opcode == opcode) begin
        n++;
      end
    end
    return n;
  endfunction

  // Last message of a kind and opcode
  function rim_tb_wire_event last(rim_tb_wire_e kind, int unsigned opcode);
    for (int i = events.size() - 1; i >= 0; i--) begin
      if (events[i].kind == kind && events[i].opcode == opcode) begin
        return events[i];
      end
    end
    return null;
  endfunction
endclass

// What a snoop met, as seen at the port
typedef enum int {
  CROSS_NONE,
  CROSS_SUPPLIED,
  CROSS_SUPPLIED_WB_CANCELLED,
  CROSS_RELEASED_WB_VALID,
  CROSS_RELEASED,
  CROSS_WRONG
} rim_tb_cross_e;

class rim_tb_crossing;
  rim_tb_cross_e outcome;
  string detail;
  int unsigned tag;
  cycle_t snoop_arrival;
  cycle_t answer_cycle;
  cycle_t wbf_cycle;
  cycle_t dbid_cycle;
  cycle_t first_data_cycle;
  bit before_read;
  bit after_data;
endclass

// Shared machinery of the protocol tests
class rim_tb_proto_test extends rim_tb_test;
  rim_tb_wire_watch watch;
  int unsigned state;
  int unsigned trial;
  cycle_t trial_start;
  cycle_t mark;
  bit quiet;
  bit trials_done;
  rim_tb_apb_op status;
  logic [31:0] allowed_irq;

  function new(rim_tb_env env);
    super.new(env);
    allowed_irq = '0;
  endfunction

  virtual function void built();
    watch = new(env.mesh_vif);
  endfunction

  // One step of the test's trials, returning one when every trial is done
  virtual function bit run_trials();
    return 1'b1;
  endfunction

  virtual function void advance();
    watch.sample();
    quiet = env.drain_done();
    if (!trials_done) begin
      trials_done = run_trials();
      if (trials_done) begin
        next_phase("every trial done, reading RegIrqStatus");
      end
      return;
    end

    // Read the interrupt status once everything has drained
    if (status == null) begin
      if (quiet) begin
        status = env.apb.read(RegIrqStatus, "RegIrqStatus");
      end
      return;
    end
    if (status.done && quiet) begin
      expect_true((status.rdata & ~allowed_irq) == '0, $sformatf(
                  "RegIrqStatus 0x%08h shows an error event the test does not cause (allowed 0x%08h)",
                  status.rdata,
                  allowed_irq
                  ));
      expect_true(env.home.link_resets == 0, "the link was reset during the test");
      check_end();
      env.finish();
    end
  endfunction

  // Credits of a channel that the bridge holds or is about to receive
  function int bridge_credits(int unsigned ch);
    return int'(env.link.given[ch]) - int'(env.link.taken[ch]) + int'(env.link.credit_allow[ch]);
  endfunction

  // Let the bridge hold exactly one REQ credit
  function void top_up_req_credit();
    if (bridge_credits(ChReq) < 1) begin
      env.link.credit_allow[ChReq] += 1 - bridge_credits(ChReq);
    end
  endfunction

  // A CPU load that snoops the line once the bridge holds it
  function void queue_load(line_addr_t line_addr);
    env.home.cpu_request(0, line_addr, 1'b0, 1'b0, env.now);
  endfunction

  // A line of a stream's page that CPUs may store into
  function line_addr_t cpu_line(int unsigned stream, int unsigned page, int unsigned skip);
    addr_t base;
    base = env.axi.page_addr(stream, page);
    return base[AddrWidth-1:LineOffsetWidth] + line_addr_t'(3 + 4 * skip);
  endfunction

  // The ownership request of the tracker that held a line when it was snooped
  function rim_tb_wire_event owner_request(line_addr_t line_addr, cycle_t since, cycle_t limit);
    rim_tb_wire_event found;
    found = null;
    foreach (watch.events[i]) begin
      if (watch.events[i].cycle >= since && watch.events[i].cycle <= limit &&
          watch.events[i].kind == WIRE_REQ && watch.events[i].line_addr == line_addr &&
          watch.events[i].opcode inside {REQ_MAKE_UNIQUE, REQ_READ_UNIQUE}) begin
        found = watch.events[i];
      end
    end
    return found;
  endfunction

  // Classify the first snoop of a line after a cycle against the write-back
  function rim_tb_crossing classify(line_addr_t line_addr, cycle_t since);
    rim_tb_crossing r;
    rim_tb_wire_event snoop;
    rim_tb_wire_event req;
    rim_tb_wire_event answer_rsp;
    rim_tb_wire_event answer_dat;
    rim_tb_wire_event wbf;
    rim_tb_wire_event dbid;
    int unsigned valid_flits;
    int unsigned cancel_flits;
    cycle_t horizon;
    string answer_name;
    string wbf_name;
    r = new();
    r.outcome = CROSS_NONE;
    snoop = watch.find_line(WIRE_SNP_IN, SNP_SHARED, line_addr, since);
    for (int op = 1; op < 4; op++) begin
      rim_tb_wire_event other;
      other = watch.find_line(WIRE_SNP_IN, op, line_addr, since);
      if (other != null && (snoop == null || other.cycle < snoop.cycle)) begin
        snoop = other;
      end
    end
    if (snoop == null) begin
      r.detail = "no snoop reached the bridge";
      return r;
    end
    r.snoop_arrival = snoop.cycle;
    req = owner_request(line_addr, 0, snoop.cycle);
    if (req == null) begin
      r.outcome = CROSS_WRONG;
      r.detail  = "snoop of a line the bridge never requested";
      return r;
    end
    r.tag   = req.txn_id;

    // Events of a later ownership of the same tag do not count
    horizon = ~cycle_t'(0);
    foreach (watch.events[i]) begin
      if (watch.events[i].cycle > snoop.cycle && watch.events[i].kind == WIRE_REQ &&
          watch.events[i].line_addr == line_addr &&
          watch.events[i].opcode inside {REQ_MAKE_UNIQUE, REQ_READ_UNIQUE, REQ_WRITE_PTL}) begin
        horizon = watch.events[i].cycle;
        break;
      end
    end

    // The answer carries the snoop's own identifier
    answer_rsp = null;
    answer_dat = null;
    foreach (watch.events[i]) begin
      if (watch.events[i].cycle < snoop.cycle || watch.events[i].txn_id != snoop.txn_id ||
          watch.events[i].home != snoop.home) begin
        continue;
      end
      if (answer_rsp == null && watch.events[i].kind == WIRE_RSP_OUT &&
          watch.events[i].opcode == RSP_SNP_RESP) begin
        answer_rsp = watch.events[i];
      end
      if (answer_dat == null && watch.events[i].kind == WIRE_DAT_OUT &&
          watch.events[i].opcode == DAT_SNP_RESP_DATA) begin
        answer_dat = watch.events[i];
      end
    end

    // Write-back of the holding tag
    wbf = watch.find_tag(WIRE_REQ, REQ_WRITE_BACK_FULL, r.tag, req.cycle);
    if (wbf != null && wbf.cycle >= horizon) begin
      wbf = null;
    end
    dbid = (wbf == null) ? null : watch.find_tag(WIRE_RSP_IN, RSP_COMP_DBID, r.tag, wbf.cycle);
    r.wbf_cycle = (wbf == null) ? 0 : wbf.cycle;
    r.dbid_cycle = (dbid == null) ? 0 : dbid.cycle;
    valid_flits = 0;
    cancel_flits = 0;
    r.first_data_cycle = 0;
    foreach (watch.events[i]) begin
      if (watch.events[i].cycle < req.cycle || watch.events[i].cycle >= horizon ||
          watch.events[i].kind != WIRE_DAT_OUT || watch.events[i].txn_id != r.tag) begin
        continue;
      end
      if (watch.events[i].opcode == DAT_WRITE_BACK) begin
        valid_flits++;
      end else if (watch.events[i].opcode == DAT_WRITE_BACK_CANCEL) begin
        cancel_flits++;
      end else begin
        continue;
      end
      if (r.first_data_cycle == 0) begin
        r.first_data_cycle = watch.events[i].cycle;
      end
    end

    if (answer_rsp != null && answer_dat != null) begin
      r.outcome = CROSS_WRONG;
      r.detail  = "the snoop got both SnpResp and SnpRespData";
      return r;
    end
    if (answer_rsp == null && answer_dat == null) begin
      r.outcome = CROSS_WRONG;
      r.detail  = "the snoop was never answered";
      return r;
    end
    r.answer_cycle = (answer_rsp != null) ? answer_rsp.cycle : answer_dat.cycle;
    r.before_read  = dbid == null || r.answer_cycle < dbid.cycle;
    r.after_data   = r.first_data_cycle != 0 && snoop.cycle >= r.first_data_cycle;

    if (answer_dat != null && wbf == null && valid_flits + cancel_flits == 0) begin
      r.outcome = CROSS_SUPPLIED;
    end else if (answer_dat != null && wbf != null && dbid != null && valid_flits == 0 &&
                 cancel_flits == BeatsPerLine) begin
      r.outcome = CROSS_SUPPLIED_WB_CANCELLED;
    end else if (answer_rsp != null && wbf != null && dbid != null &&
                 valid_flits == BeatsPerLine && cancel_flits == 0) begin
      r.outcome = CROSS_RELEASED_WB_VALID;
    end else if (answer_rsp != null && wbf == null && valid_flits + cancel_flits == 0) begin
      r.outcome = CROSS_RELEASED;
    end else begin
      r.outcome = CROSS_WRONG;
    end
    answer_name = "SnpResp";
    if (answer_dat != null) begin
      answer_name = "SnpRespData";
    end
    wbf_name = "not sent";
    if (wbf != null) begin
      wbf_name = "sent";
    end
    r.detail = $sformatf(
        "%s, WriteBackFull %s, %0d valid and %0d cancelled data flits",
        answer_name,
        wbf_name,
        valid_flits,
        cancel_flits
    );
    return r;
  endfunction

  // Check a snoop of a committed line against the crossing rule
  // A snoop decided before the WriteBack data is read answers with data and the
  // write-back is cancelled. One decided after it gets SnpResp and the data is
  // valid. An answer sent before the CompDBIDResp arrived was decided before
  // the read, and a snoop arriving after the first data flit was decided after.
  function void check_committed(rim_tb_crossing r, string what);
    rim_tb_log::info($sformatf(
                     "%s: %s (%s), snoop at %0d, answer at %0d, WriteBackFull at %0d, CompDBIDResp at %0d, first data flit at %0d",
                     what,
                     r.outcome.name(),
                     r.detail,
                     r.snoop_arrival,
                     r.answer_cycle,
                     r.wbf_cycle,
                     r.dbid_cycle,
                     r.first_data_cycle
                     ));
    expect_true(
        r.outcome inside {CROSS_SUPPLIED, CROSS_SUPPLIED_WB_CANCELLED, CROSS_RELEASED_WB_VALID},
        $sformatf(
        "%s: a snoop of a committed line ended as %s (%s)", what, r.outcome.name(), r.detail));
    if (r.outcome == CROSS_RELEASED_WB_VALID) begin
      expect_true(!r.before_read, $sformatf(
                  "%s: SnpResp sent before the CompDBIDResp reached the bridge", what));
    end
    if (r.after_data) begin
      expect_true(r.outcome == CROSS_RELEASED_WB_VALID, $sformatf(
                  "%s: the snoop arrived after the first WriteBack data flit but got %s",
                  what,
                  r.outcome.name()
                  ));
    end
  endfunction

  // Outcomes in sweep order must move one way only
  function void check_monotone(rim_tb_cross_e outcomes[$], rim_tb_cross_e early,
                               rim_tb_cross_e late, string what);
    int last_early;
    int first_late;
    last_early = -1;
    first_late = outcomes.size();
    foreach (outcomes[i]) begin
      if (outcomes[i] == early) begin
        last_early = i;
      end
      if (outcomes[i] == late && first_late == outcomes.size()) begin
        first_late = i;
      end
    end
    expect_true(last_early >= 0, $sformatf("%s: the sweep never produced %s", what, early.name()));
    expect_true(first_late < outcomes.size(), $sformatf(
                "%s: the sweep never produced %s", what, late.name()));
    expect_true(last_early < first_late, $sformatf(
                "%s: %s at sweep step %0d after %s at step %0d",
                what,
                early.name(),
                last_early,
                late.name(),
                first_late
                ));
  endfunction
endclass

// A snoop meeting a committed line around the issue of its WriteBackFull
// The WriteBackFull waits for a REQ credit, which the mesh gives a chosen
// number of cycles before or after it lets the snoop through.
class test_snoop_at_writeback_issue extends rim_tb_proto_test;
  localparam int FirstDelay = -8;
  localparam int LastDelay = 12;
  int delay;
  line_addr_t line;
  rim_tb_axi_txn write;
  int unsigned tag;
  rim_tb_cross_e outcomes[$];

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void built();
    super.built();
    env.link.credit_hold[ChReq] = 1'b1;
    env.link.snp_hold = 1'b1;
  endfunction

  virtual function void start();
    delay = FirstDelay;
    next_phase("one committed write per trial, REQ credit and snoop released apart");
  endfunction

  virtual function bit run_trials();
    rim_tb_wire_event e;
    rim_tb_crossing r;
    longint rel;
    case (state)
      0: begin
        if (delay > LastDelay) begin
          check_monotone(outcomes, CROSS_SUPPLIED_WB_CANCELLED, CROSS_SUPPLIED,
                         "snoop at WriteBackFull issue");
          return 1'b1;
        end
        line = line_on_home(1, trial / NumHomes, trial % NumHomes, 0);
        top_up_req_credit();
        write = line_write(1, 1, line, 0, '1);
        env.axi.push_write(write);
        trial_start = env.now;
        state = 1;
      end
      1: begin
        e = watch.find_line(WIRE_REQ, REQ_MAKE_UNIQUE, line, trial_start);
        if (e != null) begin
          tag = e.txn_id;
          if (watch.find_tag(WIRE_RSP_IN, RSP_COMP, tag, e.cycle) != null) begin
            queue_load(line);
            state = 2;
          end
        end
      end
      2: begin
        e = watch.find_tag(WIRE_RSP_OUT, RSP_COMP_ACK, tag, trial_start);
        if (e != null && env.link.snp_q.size() == 1 && env.now >= e.cycle + 20) begin
          expect_true(bridge_credits(ChReq) == 0, "the bridge still holds a REQ credit");
          expect_true(watch.find_tag(WIRE_REQ, REQ_WRITE_BACK_FULL, tag, trial_start) == null,
                      "WriteBackFull sent without a REQ credit");
          mark  = env.now + 1;
          state = 3;
        end
      end
      3: begin
        rel = longint'(env.now) - longint'(mark);
        if (rel == (delay < 0 ? -delay : 0)) begin
          env.link.snp_hold = 1'b0;
        end
        if (rel == (delay > 0 ? delay : 0)) begin
          env.link.credit_allow[ChReq]++;
        end
        if (rel >= (delay < 0 ? -delay : delay)) begin
          state = 4;
        end
      end
      default: begin
        if (env.link.snp_q.size() == 0) begin
          env.link.snp_hold = 1'b1;
        end
        if (quiet) begin
          r = classify(line, trial_start);
          check_committed(r, $sformatf("trial %0d, credit %0d cycles after the snoop", trial, delay
                          ));
          expect_true(write.resp_seen == AXI_RESP_OKAY && write.pieces[0].requests == 1, $sformatf(
                      "trial %0d: B %s after %0d requests",
                      trial,
                      write.resp_seen.name(),
                      write.pieces[0].requests
                      ));
          outcomes.push_back(r.outcome);
          trial++;
          delay++;
          state = 0;
        end
      end
    endcase
    return 1'b0;
  endfunction
endclass

// A snoop between the CompDBIDResp and the WriteBack data
// Trial 0 holds the bridge at its reserve of DAT credits, so the WriteBack
// data cannot leave while the snoop is answered. Later trials sweep the snoop
// across the CompDBIDResp and the data flits one cycle at a time.
class test_snoop_after_compdbidresp extends rim_tb_proto_test;
  int first_offset;
  int last_offset;
  int offset;
  bit stalled_trial;
  bit background;
  line_addr_t line;
  line_addr_t other;
  rim_tb_axi_txn write;
  rim_tb_axi_txn other_write;
  int unsigned tag;
  cycle_t release_at;
  cycle_t answered_at;
  rim_tb_cross_e outcomes[$];
  int unsigned before_flit;
  int unsigned after_flit;

  function new(rim_tb_env env);
    super.new(env);
    stalled_trial = 1'b1;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.wb_latency = 30;
    cfg.max_cycles = 20000;
    first_offset = cfg.wb_latency - 6;
    last_offset = cfg.wb_latency + 14;
  endfunction

  virtual function void built();
    super.built();
    env.link.snp_hold = 1'b1;
    if (stalled_trial) begin
      env.link.credit_hold[ChDat]  = 1'b1;
      env.link.credit_allow[ChDat] = SnoopReserveCredits * BeatsPerLine;
    end
  endfunction

  virtual function void start();
    offset = first_offset;
    next_phase(
        stalled_trial ? "trial 0 with DAT credits held at the snoop reserve" :
                   "snoops swept across the first WriteBack data flit");
  endfunction

  virtual function bit run_trials();
    rim_tb_wire_event e;
    rim_tb_crossing r;
    rim_tb_hline ln;
    case (state)
      0: begin
        if (offset > last_offset) begin
          check_monotone(outcomes, CROSS_SUPPLIED_WB_CANCELLED, CROSS_RELEASED_WB_VALID,
                         "snoop after CompDBIDResp");
          expect_true(before_flit > 0 && after_flit > 0, $sformatf(
                      "%0d snoops arrived before the first data flit and %0d after, need both",
                      before_flit,
                      after_flit
                      ));
          return 1'b1;
        end
        line = line_on_home(2, trial / NumHomes, trial % NumHomes, 0);
        if (background) begin
          other = line_on_home(3, trial / NumHomes, (trial + 3) % NumHomes, 0);
          ln = env.home.get_line(other);
          ln.wb_latency_override = 300;
          other_write = line_write(3, 3, other, 0, '1);
          env.axi.push_write(other_write);
        end
        write = line_write(2, 2, line, 0, '1);
        env.axi.push_write(write);
        trial_start = env.now;
        state = 1;
      end
      1: begin
        // Queue the loads once the grants are in, so the snoops wait in the mesh
        e = watch.find_line(WIRE_REQ, REQ_MAKE_UNIQUE, line, trial_start);
        if (e != null && watch.find_tag(
                WIRE_RSP_IN, RSP_COMP, e.txn_id, e.cycle
            ) != null && (!background || env.home.get_line(
                other
            ).bridge_owned)) begin
          tag = e.txn_id;
          queue_load(line);
          if (background) begin
            queue_load(other);
          end
          state = 2;
        end
      end
      2: begin
        e = watch.find_tag(WIRE_REQ, REQ_WRITE_BACK_FULL, tag, trial_start);
        if (stalled_trial && trial == 0) begin
          e = watch.find_tag(WIRE_RSP_IN, RSP_COMP_DBID, tag, trial_start);
          if (e != null) begin
            release_at = e.cycle + 4;
            state = 3;
          end
        end else if (e != null && env.link.snp_q.size() == (background ? 2 : 1)) begin
          release_at = e.cycle + offset;
          state = 3;
        end
      end
      3: begin
        if (env.now >= release_at) begin
          env.link.snp_hold = 1'b0;
          answered_at = 0;
          state = 4;
        end
      end
      4: begin
        if (env.link.snp_q.size() == 0) begin
          env.link.snp_hold = 1'b1;
        end

        // Give the held DAT credits back ten cycles after the snoop is answered
        if (env.link.credit_hold[ChDat]) begin
          if (answered_at == 0 && (watch.last(
                  WIRE_RSP_OUT, RSP_SNP_RESP
              ) != null && watch.last(
                  WIRE_RSP_OUT, RSP_SNP_RESP
              ).cycle >= release_at || watch.last(
                  WIRE_DAT_OUT, DAT_SNP_RESP_DATA
              ) != null && watch.last(
                  WIRE_DAT_OUT, DAT_SNP_RESP_DATA
              ).cycle >= release_at)) begin
            answered_at = env.now;
            expect_true(watch.find_tag(WIRE_DAT_OUT, DAT_WRITE_BACK, tag, trial_start
                        ) == null && watch.find_tag(
                        WIRE_DAT_OUT, DAT_WRITE_BACK_CANCEL, tag, trial_start) == null,
                        "WriteBack data left without credits for its flits and the snoop reserve");
          end
          if (answered_at != 0 && env.now >= answered_at + 10) begin
            env.link.credit_hold[ChDat] = 1'b0;
          end
        end
        if (quiet) begin
          r = classify(line, trial_start);
          if (stalled_trial && trial == 0) begin
            check_committed(r, "trial 0, WriteBack data held by DAT credits");
            expect_true(!r.after_data, "trial 0: the data left before the snoop arrived");
          end else begin
            check_committed(
                r, $sformatf(
                "trial %0d, snoop released %0d cycles after WriteBackFull", trial, offset));
            outcomes.push_back(r.outcome);
            if (r.after_data) begin
              after_flit++;
            end else begin
              before_flit++;
            end
            offset++;
          end
          if (background) begin
            r = classify(other, trial_start);
            check_committed(r, $sformatf("trial %0d, background snoop", trial));
            expect_true(r.outcome == CROSS_SUPPLIED_WB_CANCELLED, $sformatf(
                        "trial %0d: the background snoop before its CompDBIDResp got %s",
                        trial,
                        r.outcome.name()
                        ));
          end
          expect_true(write.resp_seen == AXI_RESP_OKAY, $sformatf(
                      "trial %0d: B %s", trial, write.resp_seen.name()));
          trial++;
          state = 0;
        end
      end
      default: ;
    endcase
    return 1'b0;
  endfunction
endclass

// Small build: a snoop in the cycle in which the first WriteBack data flit
// leaves, while a data snoop of another line competes for DAT
class test_small_snoop_at_first_writeback_flit extends test_snoop_after_compdbidresp;
  function new(rim_tb_env env);
    super.new(env);
    stalled_trial = 1'b0;
    background = 1'b1;
  endfunction

  virtual function void configure();
    super.configure();
    first_offset = cfg.wb_latency - 6;
    last_offset  = cfg.wb_latency + 8;
    if (BeatsPerLine < 2) begin
      rim_tb_log::error("test", "this test needs the two DAT flits per line of the Small build");
    end
  endfunction
endclass

// A partial write snooped right after its CompAck
// With commit permission at its grant the write commits before its CompAck,
// so the snoop gets the merged line. Without it the line is released.
class test_partial_snoop_after_compack extends rim_tb_proto_test;
  localparam int unsigned PermittedTrials = 12;
  localparam int unsigned WaitingTrials = 4;
  line_mask_t mask;
  line_addr_t line;
  line_addr_t slow_line;
  rim_tb_axi_txn write;
  int unsigned tag;
  bit permitted;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_cycles = 30000;
    for (int b = 0; b < LineBytes; b++) begin
      mask[b] = (b % 8) < 5;
    end
  endfunction

  virtual function void built();
    super.built();
    env.link.snp_hold = 1'b1;
  endfunction

  virtual function void start();
    next_phase("partial writes with commit permission at their grant");
  endfunction

  virtual function bit run_trials();
    rim_tb_wire_event e;
    rim_tb_crossing r;
    int unsigned j;
    rim_tb_hline ln;
    case (state)
      0: begin
        if (trial == PermittedTrials + WaitingTrials) begin
          return 1'b1;
        end
        permitted = trial < PermittedTrials;
        if (trial == PermittedTrials) begin
          next_phase("partial writes behind a slow head of their stream");
        end
        line = line_on_home(permitted ? 4 : 5, trial / NumHomes, trial % NumHomes, 0);
        if (!permitted) begin
          slow_line = line_on_home(5, 3, (trial + 1) % NumHomes, 1);
          ln = env.home.get_line(slow_line);
          ln.latency_override = 400;
          env.axi.push_write(line_write(5, 5, slow_line, 0, '1));
        end
        write = line_write(permitted ? 4 : 5, permitted ? 4 : 5, line, 0, mask);
        env.axi.push_write(write);
        trial_start = env.now;
        state = 1;
      end
      1: begin
        e = watch.find_line(WIRE_REQ, REQ_READ_UNIQUE, line, trial_start);
        if (e != null && watch.find_tag(
                WIRE_DAT_IN, DAT_COMP_DATA, e.txn_id, e.cycle
            ) != null) begin
          tag = e.txn_id;
          queue_load(line);
          state = 2;
        end
      end
      2: begin
        e = watch.find_tag(WIRE_RSP_OUT, RSP_COMP_ACK, tag, trial_start);
        if (e != null) begin
          j = permitted ? trial : trial - PermittedTrials;
          mark = e.cycle + j;
          state = 3;
        end
      end
      3: begin
        if (env.now >= mark && env.link.snp_q.size() != 0) begin
          env.link.snp_hold = 1'b0;
          state = 4;
        end
      end
      default: begin
        if (env.link.snp_q.size() == 0) begin
          env.link.snp_hold = 1'b1;
        end
        if (quiet) begin
          r = classify(line, trial_start);
          if (permitted) begin
            check_committed(r, $sformatf(
                            "trial %0d, snoop released %0d cycles after CompAck", trial, trial));
            expect_true(write.pieces[0].losses == 0 && write.pieces[0].requests == 1, $sformatf(
                        "trial %0d: a write committed before its CompAck lost its line", trial));
          end else begin
            rim_tb_log::info(
                $sformatf(
                "trial %0d, without permission: %s (%s)", trial, r.outcome.name(), r.detail));
            expect_true(r.outcome == CROSS_RELEASED, $sformatf(
                        "trial %0d: an uncommitted write's line was snooped into %s (%s)",
                        trial,
                        r.outcome.name(),
                        r.detail
                        ));
            expect_true(write.pieces[0].losses == 1 && write.pieces[0].requests == 2, $sformatf(
                        "trial %0d: %0d losses and %0d requests, expected 1 and 2",
                        trial,
                        write.pieces[0].losses,
                        write.pieces[0].requests
                        ));
          end
          expect_true(write.resp_seen == AXI_RESP_OKAY && write.pieces[0].data_seen, $sformatf(
                      "trial %0d: the write did not reach its home", trial));
          trial++;
          state = 0;
        end
      end
    endcase
    return 1'b0;
  endfunction
endclass

// An escalated atomic on a line that a CPU keeps storing to
class test_atomic_escalated_contended extends rim_tb_proto_test;
  localparam int unsigned Rounds = 2;
  line_addr_t slow_line;
  line_addr_t line;
  rim_tb_axi_txn head;
  rim_tb_axi_txn atomic;
  int unsigned stores;
  cycle_t next_store;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.cpu_lines  = 1'b1;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    next_phase("atomics behind a slow head, snooped by CPU stores at every grant");
  endfunction

  function void queue_round();
    rim_tb_hline ln;
    bit [255:0] operand;
    bit [255:0] compare;
    line_data_t current;
    rim_tb_line model_line;
    int unsigned stream;
    stream = 7 + trial;
    slow_line = line_on_home(stream, 0, 1, 0);
    line = cpu_line(stream, 1, 0);
    ln = env.home.get_line(slow_line);
    ln.latency_override = 1200;
    ln = env.home.get_line(line);
    ln.snoop_on_ack = 3 * LossEscalateCount;
    ln.snoop_on_ack_delay = 2;
    ln.snoop_on_ack_store = 1'b1;
    for (int w = 0; w < 4; w++) begin
      operand[64*w+:64] = env.rng.next64();
    end
    head = line_write(stream, 1, slow_line, 0, '1);
    env.axi.push_write(head);
    if (trial == 0) begin
      atomic = env.axi.make_atomic(stream, 40, {line, 6'd8}, {AtopLoad, 1'b0, 3'(ATOM_ADD)}, 3, 0,
                                   '0, operand);
    end else begin
      // Compare against the line as it is, so the swap is performed
      model_line = env.refm.get_line(line);
      current = model_line.ver_data[$];
      compare = '0;
      compare[63:0] = current[8*16+:64];
      atomic = env.axi.make_atomic(stream, 41, {line, 6'd16}, AtopCompare, 4, 0, compare, operand);
    end
    env.axi.push_write(atomic);
    stores = 0;
    next_store = env.now + 30;
  endfunction

  virtual function bit run_trials();
    rim_tb_wire_event reqs[$];
    rim_tb_wire_event head_req;
    rim_tb_wire_event head_comp;
    rim_tb_crossing r;
    rim_tb_hline ln;
    case (state)
      0: begin
        if (trial == Rounds) begin
          return 1'b1;
        end
        queue_round();
        trial_start = env.now;
        state = 1;
      end
      default: begin
        // Keep a CPU storing to the line until the atomic is answered
        if (!atomic.answered && env.now >= next_store) begin
          env.home.cpu_request(1 + trial, line, 1'b1, 1'b0, env.now);
          stores++;
          next_store = env.now + 37;
        end
        if (!(atomic.answered && quiet)) begin
          return 1'b0;
        end
        ln = env.home.lines[line];
        watch.all_line(WIRE_REQ, REQ_READ_UNIQUE, line, trial_start, reqs);
        head_req = watch.find_line(WIRE_REQ, REQ_MAKE_UNIQUE, slow_line, trial_start);
        head_comp = (head_req == null) ? null :
            watch.find_tag(WIRE_RSP_IN, RSP_COMP, head_req.txn_id, head_req.cycle);
        rim_tb_log::info($sformatf(
                         "round %0d: %0d ReadUnique, %0d losses, %0d snoops, %0d CPU stores, head granted at %0d",
                         trial,
                         reqs.size(),
                         ln.releases,
                         ln.snoops,
                         stores,
                         head_comp == null ? 0 : head_comp.cycle
                         ));
        expect_true(ln.releases == LossEscalateCount, $sformatf(
                    "round %0d: %0d losses, expected %0d", trial, ln.releases, LossEscalateCount));
        expect_true(
            reqs.size() == LossEscalateCount + 1, $sformatf(
            "round %0d: %0d ReadUnique, expected %0d", trial, reqs.size(), LossEscalateCount + 1));
        if (reqs.size() == LossEscalateCount + 1 && head_comp != null) begin
          expect_true(reqs[LossEscalateCount].cycle > head_comp.cycle, $sformatf(
                      "round %0d: the escalated ReadUnique at %0d came before the head's grant at %0d",
                      trial,
                      reqs[LossEscalateCount].cycle,
                      head_comp.cycle
                      ));
          r = classify(line, reqs[LossEscalateCount].cycle);
          check_committed(r, $sformatf("round %0d, snoop after the escalated CompAck", trial));
        end
        expect_true(stores > 0 && ln.snoops > LossEscalateCount, $sformatf(
                    "round %0d: the CPU did not keep storing (%0d stores, %0d snoops)",
                    trial,
                    stores,
                    ln.snoops
                    ));
        expect_true(
            atomic.resp_seen == AXI_RESP_OKAY && atomic.r_done, $sformatf(
            "round %0d: atomic answered %s, R %0b", trial, atomic.resp_seen.name(), atomic.r_done));
        expect_true(head.resp_seen == AXI_RESP_OKAY, $sformatf(
                    "round %0d: head B %s", trial, head.resp_seen.name()));
        trial++;
        state = 0;
      end
    endcase
    return 1'b0;
  endfunction
endclass

// A flag write behind an escalated data write of its stream
// The data write escalates to WritePtl, whose Comp the home delays. The flag
// write is snooped while it holds its line in that window and must not be
// committed until the Comp has reached the bridge.
class test_escalated_write_order extends rim_tb_proto_test;
  localparam int unsigned Stream = 4;
  localparam int unsigned WindowSnoops = 2;
  line_addr_t slow_line;
  line_addr_t data_line;
  line_addr_t flag_line;
  rim_tb_axi_txn data_write;
  rim_tb_axi_txn flag_write;
  cycle_t ptl_data_cycle;
  cycle_t comp_cycle;
  int unsigned ptl_tag;
  cycle_t window_snoops[$];
  cycle_t next_try;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread   = 0;
    cfg.pct_bready   = 100;
    cfg.comp_latency = 300;
    cfg.max_cycles   = 20000;
  endfunction

  virtual function void start();
    rim_tb_hline ln;
    slow_line = line_on_home(Stream, 0, 1, 0);
    data_line = line_on_home(Stream, 0, 4, 0);
    flag_line = line_on_home(Stream, 0, 6, 0);
    ln = env.home.get_line(slow_line);
    ln.latency_override = 1500;
    ln = env.home.get_line(data_line);
    ln.snoop_on_ack = LossEscalateCount;
    ln.snoop_on_ack_delay = 3;
    ln = env.home.get_line(flag_line);
    ln.snoop_on_ack = 1;
    ln.snoop_on_ack_delay = 3;
    data_write = line_write(Stream, 1, data_line, 0, '1);
    flag_write = line_write(Stream, 1, flag_line, 0, '1);
    env.axi.push_write(line_write(Stream, 1, slow_line, 0, '1));
    env.axi.push_write(data_write);
    env.axi.push_write(flag_write);
    trial_start = env.now;
    next_phase("slow head, data write snooped until it escalates, flag write behind it");
  endfunction

  virtual function bit run_trials();
    rim_tb_wire_event e;
    rim_tb_hline flag;
    case (state)
      0: begin
        e = watch.find_line(WIRE_REQ, REQ_WRITE_PTL, data_line, trial_start);
        if (e != null) begin
          ptl_tag = e.txn_id;
          e = watch.find_tag(WIRE_DAT_OUT, DAT_WRITE_PTL, ptl_tag, e.cycle);
          if (e != null) begin
            ptl_data_cycle = e.cycle;
            next_try = env.now + 20;
            next_phase("WritePtl data sent, its Comp delayed, snooping the flag line");
            state = 1;
          end
        end
      end
      1: begin
        e = watch.find_tag(WIRE_RSP_IN, RSP_COMP, ptl_tag, ptl_data_cycle);
        if (e != null) begin
          comp_cycle = e.cycle;
          next_phase($sformatf("WritePtl Comp reached the bridge at %0d", comp_cycle));
          state = 2;
          return 1'b0;
        end

        // Snoop the flag line while the flag write holds it
        flag = env.home.get_line(flag_line);
        if (window_snoops.size() < WindowSnoops && env.now >= next_try &&
            env.now + 40 < ptl_data_cycle + cfg.comp_latency && flag.bridge_owned &&
            flag.owner_acked && flag.ops.size() == 0) begin
          queue_load(flag_line);
          window_snoops.push_back(env.now);
          next_try = env.now + 120;
        end
      end
      default: begin
        if (quiet) begin
          return 1'b1;
        end
      end
    endcase
    return 1'b0;
  endfunction

  virtual function void check_end();
    rim_tb_crossing r;
    rim_tb_wire_event flag_wbf;
    rim_tb_wire_event flag_req;
    rim_tb_hline data;
    data = env.home.lines[data_line];
    expect_true(
        data.releases == LossEscalateCount, $sformatf(
        "the data write lost its line %0d times, expected %0d", data.releases, LossEscalateCount));
    expect_true(env.home.write_ptls == 1, $sformatf("%0d WritePtl, expected 1", env.home.write_ptls
                ));
    expect_true(window_snoops.size() > 0,
                "the flag line was never held by the bridge while the WritePtl Comp was delayed");
    foreach (window_snoops[k]) begin
      r = classify(flag_line, window_snoops[k]);
      rim_tb_log::info($sformatf(
                       "window snoop %0d at %0d: %s (%s), answered at %0d",
                       k,
                       window_snoops[k],
                       r.outcome.name(),
                       r.detail,
                       r.answer_cycle
                       ));
      expect_true(
          r.outcome == CROSS_RELEASED && r.answer_cycle < comp_cycle, $sformatf(
          "window snoop %0d: the flag line was %s before the WritePtl Comp", k, r.outcome.name()));
    end

    // The flag write commits and writes back only after the Comp
    flag_req = owner_request(flag_line, trial_start, env.now);
    flag_wbf = (flag_req == null) ? null :
        watch.find_tag(WIRE_REQ, REQ_WRITE_BACK_FULL, flag_req.txn_id, flag_req.cycle);
    expect_true(flag_wbf != null && flag_wbf.cycle > comp_cycle, $sformatf(
                "flag WriteBackFull at %0d, WritePtl Comp at %0d",
                flag_wbf == null ? 0 : flag_wbf.cycle,
                comp_cycle
                ));
    expect_true(data_write.answer_cycle > comp_cycle && flag_write.answer_cycle > comp_cycle,
                "a B was sent before the WritePtl Comp reached the bridge");
    expect_true(data_write.resp_seen == AXI_RESP_OKAY && flag_write.resp_seen == AXI_RESP_OKAY,
                "the data or flag write was not answered with OKAY");
  endfunction
endclass

// A CreditGrant kept by the bridge when a tracker is refused
// A refused read times out, so its grant finds no waiting tracker and is
// kept. The home delivers that grant just before the RetryAck of a new write
// to the same home, and the write must take the kept grant at once.
class test_grant_before_retry extends rim_tb_proto_test;
  localparam int unsigned Home = 6;
  rim_tb_axi_txn first;
  rim_tb_axi_txn refused;
  rim_tb_axi_txn later;
  cycle_t retry_cycle;
  cycle_t grant_cycle;
  cycle_t resend_cycle;
  cycle_t second_grant_at;
  cycle_t later_request_cycle;
  bit later_credited;
  bit spend_first;

  function new(rim_tb_env env);
    super.new(env);
    allowed_irq = 32'(1) << ERR_READ_TIMEOUT;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    void'(env.apb.write(RegTimeoutBase, 32'd100, "RegTimeoutBase"));
    env.home.ports[Home].force_retries = 1;
    env.home.ports[Home].hold_grants = 1'b1;
    env.home.ports[Home].grant_delay_override = 50;
    first = line_read(9, 9, line_on_home(9, 0, Home, 0));
    first.must_fail = 1'b1;
    refused = line_write(10, 10, line_on_home(10, 0, Home, 0), 0, '1);
    later = line_write(11, 11, line_on_home(11, 0, Home, 1), 0, '1);
    next_phase("a refused read times out while its grant is held");
  endfunction

  // Request of a write's piece on REQ, credited or not
  function rim_tb_wire_event request_of(rim_tb_axi_txn t, bit credited, cycle_t since);
    rim_tb_wire_event found[$];
    watch.all_line(WIRE_REQ, REQ_MAKE_UNIQUE, t.pieces[0].line_addr, since, found);
    foreach (found[k]) begin
      if (found[k].credited == credited) begin
        return found[k];
      end
    end
    return null;
  endfunction

  virtual function bit run_trials();
    rim_tb_wire_event e;
    case (state)
      0: begin
        if (env.apb.idle()) begin
          env.axi.push_read(first);
          state = 1;
        end
      end
      1: begin
        if (first.answered) begin
          void'(env.apb.write(RegTimeoutBase, 32'h400, "RegTimeoutBase"));
          next_phase("refused read failed, a new write to the same home is refused");
          mark  = env.now + 20;
          state = 2;
        end
      end
      2: begin
        if (env.now >= mark && env.apb.idle()) begin
          env.home.ports[Home].force_retries = 1;
          env.axi.push_write(refused);
          trial_start = env.now;
          state = 3;
        end
      end
      3: begin
        // Let the held grant go just ahead of the RetryAck for the new write
        e = request_of(refused, 1'b0, trial_start);
        if (e != null) begin
          expect_true(
              env.home.ports[Home].held_grants == 1, $sformatf(
              "%0d grants held, expected the refused read's one", env.home.ports[Home].held_grants
              ));
          env.home.release_grants(Home, 1);
          state = 4;
        end
      end
      4: begin
        e = watch.find_tag(WIRE_RSP_IN, RSP_RETRY_ACK,
                           request_of(refused, 1'b0, trial_start).txn_id, trial_start);
        if (e != null) begin
          retry_cycle = e.cycle;
          e = watch.last(WIRE_RSP_IN, RSP_CREDIT_GRANT);
          grant_cycle = (e == null) ? 0 : e.cycle;
          expect_true(e != null && grant_cycle < retry_cycle, $sformatf(
                      "set-up: CreditGrant at %0d, RetryAck at %0d", grant_cycle, retry_cycle));
          second_grant_at = retry_cycle + 600;
          state = 5;
        end
      end
      5: begin
        if (env.now >= second_grant_at && env.home.ports[Home].held_grants != 0) begin
          env.home.release_grants(Home, 1);
          mark  = env.now + 50;
          state = 6;
        end
      end
      6: begin
        if (env.now >= mark) begin
          env.axi.push_write(later);
          state = 7;
        end
      end
      default: begin
        if (quiet) begin
          return 1'b1;
        end
      end
    endcase
    return 1'b0;
  endfunction

  virtual function void check_end();
    rim_tb_wire_event resend;
    rim_tb_wire_event later_req;
    resend = request_of(refused, 1'b1, trial_start);
    later_req = watch.find_line(WIRE_REQ, REQ_MAKE_UNIQUE, later.pieces[0].line_addr, trial_start);
    expect_true(first.resp_seen == AXI_RESP_SLVERR, "the refused read was not failed by timeout");
    expect_true(resend != null && resend.cycle > retry_cycle && resend.cycle < second_grant_at,
                $sformatf(
                "the refused write resent at %0d, RetryAck at %0d, next CreditGrant at %0d",
                resend == null ? 0 : resend.cycle,
                retry_cycle,
                second_grant_at
                ));
    if (resend != null) begin
      rim_tb_log::info($sformatf(
                       "kept grant at %0d, RetryAck at %0d, credited resend at %0d",
                       grant_cycle,
                       retry_cycle,
                       resend.cycle
                       ));
    end
    expect_true(later_req != null && later_req.credited,
                "the next request did not spend the kept grant");
    expect_true(env.home.ports[Home].credited == 2, $sformatf(
                "%0d credited requests to home %0d, expected 2", env.home.ports[Home].credited, Home
                ));
    expect_true(refused.resp_seen == AXI_RESP_OKAY && later.resp_seen == AXI_RESP_OKAY,
                "a write to the retrying home was not answered with OKAY");
  endfunction
endclass

// A kept CreditGrant spent by a new request before a RetryAck arrives
// The kept grant goes to a write issued after it, because no refused tracker
// waits yet. The refused write then waits for the home's next grant.
class test_grant_before_retry_spent extends test_grant_before_retry;
  cycle_t kept_cycle;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.retry_latency = 80;
  endfunction

  virtual function bit run_trials();
    rim_tb_wire_event e;
    rim_tb_wire_event req;
    if (state < 3) begin
      return super.run_trials();
    end
    case (state)
      3: begin
        e = request_of(refused, 1'b0, trial_start);
        if (e != null) begin
          env.home.release_grants(Home, 1);
          state = 4;
        end
      end
      4: begin
        // Issue the new write once the grant is kept
        e = watch.last(WIRE_RSP_IN, RSP_CREDIT_GRANT);
        if (e != null && e.cycle >= trial_start) begin
          kept_cycle = e.cycle;
          mark = env.now + 5;
          state = 5;
        end
      end
      5: begin
        if (env.now >= mark) begin
          env.axi.push_write(later);
          state = 6;
        end
      end
      6: begin
        req = request_of(refused, 1'b0, trial_start);
        e   = watch.find_tag(WIRE_RSP_IN, RSP_RETRY_ACK, req.txn_id, trial_start);
        if (e != null) begin
          retry_cycle = e.cycle;
          second_grant_at = retry_cycle + 100;
          state = 7;
        end
      end
      7: begin
        if (env.now >= second_grant_at && env.home.ports[Home].held_grants != 0) begin
          env.home.release_grants(Home, 1);
          state = 8;
        end
      end
      default: begin
        if (quiet) begin
          return 1'b1;
        end
      end
    endcase
    return 1'b0;
  endfunction

  virtual function void check_end();
    rim_tb_wire_event resend;
    rim_tb_wire_event later_req;
    rim_tb_wire_event grants[$];
    resend = request_of(refused, 1'b1, trial_start);
    later_req = watch.find_line(WIRE_REQ, REQ_MAKE_UNIQUE, later.pieces[0].line_addr, trial_start);
    expect_true(first.resp_seen == AXI_RESP_SLVERR, "the refused read was not failed by timeout");
    expect_true(later_req != null && later_req.cycle > kept_cycle && later_req.cycle < retry_cycle,
                $sformatf(
                "set-up: new request at %0d, kept grant at %0d, RetryAck at %0d",
                later_req == null ? 0 : later_req.cycle,
                kept_cycle,
                retry_cycle
                ));
    expect_true(later_req != null && later_req.credited,
                "the new request did not spend the grant kept while no tracker waited");
    foreach (watch.events[i]) begin
      if (watch.events[i].kind == WIRE_RSP_IN && watch.events[i].opcode == RSP_CREDIT_GRANT &&
          watch.events[i].cycle > retry_cycle) begin
        grants.push_back(watch.events[i]);
      end
    end
    expect_true(grants.size() == 1 && resend != null && resend.cycle > grants[0].cycle, $sformatf(
                "the refused write resent at %0d with %0d later CreditGrants",
                resend == null ? 0 : resend.cycle,
                grants.size()
                ));
    if (resend != null && grants.size() != 0) begin
      rim_tb_log::info($sformatf(
                       "kept grant at %0d spent at %0d, RetryAck at %0d, next grant at %0d, resend at %0d",
                       kept_cycle,
                       later_req == null ? 0 : later_req.cycle,
                       retry_cycle,
                       grants[0].cycle,
                       resend.cycle
                       ));
    end
    expect_true(env.home.ports[Home].credited == 2, $sformatf(
                "%0d credited requests to home %0d, expected 2", env.home.ports[Home].credited, Home
                ));
    expect_true(refused.resp_seen == AXI_RESP_OKAY && later.resp_seen == AXI_RESP_OKAY,
                "a write to the retrying home was not answered with OKAY");
  endfunction
endclass

// Writes keep getting trackers under a flood of 4 KB reads
class test_read_flood_write_progress extends rim_tb_proto_test;
  localparam int unsigned BaselineWrites = 8;
  localparam int unsigned FloodWrites = 16;
  localparam int unsigned FloodReads = 40;
  localparam int unsigned ReadStreams = 8;
  rim_tb_axi_txn baseline[$];
  rim_tb_axi_txn flooded[$];
  rim_tb_axi_txn reads[$];
  cycle_t flood_start;
  int unsigned baseline_worst;
  int unsigned issued;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.read_latency = 16;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.aw_gap_max = 0;
    cfg.ar_gap_max = 0;
    cfg.w_lag_max = 0;
    cfg.pct_w_bubble = 0;
    cfg.max_outstanding_reads = 64;
    cfg.max_cycles = 30000;
  endfunction

  virtual function void start();
    if (!IsLarge) begin
      rim_tb_log::error("test", "the read flood saturates allocation only in the Large build");
    end
    next_phase("unloaded writes, one at a time");
  endfunction

  function rim_tb_axi_txn next_write();
    rim_tb_axi_txn t;
    t = line_write(0, 0, line_on_home(0, issued / NumHomes, issued % NumHomes, 0), 0, '1);
    issued++;
    return t;
  endfunction

  function int unsigned latency(rim_tb_axi_txn t);
    return int'(t.pieces[0].request_cycle - t.accept_cycle);
  endfunction

  virtual function bit run_trials();
    case (state)
      0: begin
        // Baseline writes, each after the previous one's request
        if (baseline.size() == 0 || (baseline[$].pieces[0].requested && quiet)) begin
          if (baseline.size() == BaselineWrites) begin
            foreach (baseline[k]) begin
              if (latency(baseline[k]) > baseline_worst) begin
                baseline_worst = latency(baseline[k]);
              end
            end
            rim_tb_log::info(
                $sformatf(
                "unloaded write: AW accepted to MakeUnique in at most %0d cycles", baseline_worst));
            for (int unsigned k = 0; k < FloodReads; k++) begin
              reads.push_back(env.axi.make_read(
                              1 + k % ReadStreams,
                              16 + k % ReadStreams,
                              env.axi.page_addr(
                                  1 + k % ReadStreams, k / ReadStreams
                              ),
                              PagePieces * BeatsPerLine - 1,
                              $clog2(
                                  DataWidth / 8
                              ),
                              AXI_BURST_INCR
                              ));
              env.axi.push_read(reads[$]);
            end
            flood_start = env.now;
            next_phase($sformatf("%0d reads of 4 KB from %0d streams", FloodReads, ReadStreams));
            state = 1;
          end else begin
            baseline.push_back(next_write());
            env.axi.push_write(baseline[$]);
          end
        end
      end
      1: begin
        // Writes during the flood, each after the previous one's request
        if (env.now < flood_start + 300) begin
          return 1'b0;
        end
        if (flooded.size() == FloodWrites) begin
          if (flooded[$].pieces[0].requested) begin
            next_phase("every write issued, waiting for the flood to end");
            state = 2;
          end
        end else if (flooded.size() == 0 || (flooded[$].pieces[0].requested &&
                                              env.now >= flooded[$].pieces[0].request_cycle + 20)) begin
          flooded.push_back(next_write());
          env.axi.push_write(flooded[$]);
        end
      end
      default: begin
        if (quiet) begin
          return 1'b1;
        end
      end
    endcase
    return 1'b0;
  endfunction

  virtual function void check_end();
    int unsigned worst;
    int unsigned bound;
    cycle_t first;
    cycle_t last;
    cycle_t flood_end;
    int unsigned read_onces;
    rim_tb_wire_event e;
    real rate;
    worst = 0;
    foreach (flooded[k]) begin
      if (latency(flooded[k]) > worst) begin
        worst = latency(flooded[k]);
      end
    end
    first = flooded[0].accept_cycle;
    last = flooded[$].pieces[0].request_cycle;
    read_onces = watch.count(WIRE_REQ, REQ_READ_ONCE, first, last);
    rate = real'(read_onces) / real'(last - first + 1);
    e = watch.last(WIRE_REQ, REQ_READ_ONCE);
    flood_end = (e == null) ? 0 : e.cycle;

    // Only the allocation cycles lost to reads add to the unloaded time,
    // because REQ places a new write among the ReadOnce by tracker index
    bound = baseline_worst + WriteStarveLimit;
    rim_tb_log::info($sformatf(
                     "flooded write: AW accepted to MakeUnique in at most %0d cycles (unloaded %0d, bound %0d), %0.3f ReadOnce per cycle meanwhile, last B at %0d, flood ended at %0d",
                     worst,
                     baseline_worst,
                     bound,
                     rate,
                     flooded[$].answer_cycle,
                     flood_end
                     ));
    expect_true(rate >= 0.9, $sformatf(
                "the reads did not flood allocation (%0.3f ReadOnce per cycle)", rate));
    expect_true(
        worst <= bound, $sformatf(
        "a write waited %0d cycles for its MakeUnique under the read flood, bound %0d", worst, bound
        ));
    foreach (flooded[k]) begin
      expect_true(flooded[k].answered && flooded[k].answer_cycle < flood_end, $sformatf(
                  "write %0d was answered at %0d, after the flood ended at %0d",
                  k,
                  flooded[k].answer_cycle,
                  flood_end
                  ));
    end
  endfunction
endclass

// Selection of the protocol tests by name
class rim_tb_protocol_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_snoop_at_writeback_issue": begin
        test_snoop_at_writeback_issue t = new(env);
        return t;
      end
      "test_snoop_after_compdbidresp": begin
        test_snoop_after_compdbidresp t = new(env);
        return t;
      end
      "test_small_snoop_at_first_writeback_flit": begin
        test_small_snoop_at_first_writeback_flit t = new(env);
        return t;
      end
      "test_partial_snoop_after_compack": begin
        test_partial_snoop_after_compack t = new(env);
        return t;
      end
      "test_atomic_escalated_contended": begin
        test_atomic_escalated_contended t = new(env);
        return t;
      end
      "test_escalated_write_order": begin
        test_escalated_write_order t = new(env);
        return t;
      end
      "test_grant_before_retry": begin
        test_grant_before_retry t = new(env);
        return t;
      end
      "test_grant_before_retry_spent": begin
        test_grant_before_retry_spent t = new(env);
        return t;
      end
      "test_read_flood_write_progress": begin
        test_read_flood_write_progress t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
