// Link fault tests

// CreditGrants that come with their RetryAck while new requests keep coming
// One home refuses about half of the requests and sends each CreditGrant in
// the RetryAck's flit or up to two cycles after it, so a grant never finds
// its home without a refusal that it is owed. A new request must never spend
// such a grant, and every refused request is resent credited.
class test_grant_with_retry_flit extends rim_tb_error_test;
  localparam int unsigned Home = 7;
  localparam int unsigned Streams = 8;
  localparam int unsigned LinesPerPage = PagePieces / NumHomes;
  int unsigned   count;
  rim_tb_axi_txn txns  [$];

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    count = IsLarge ? 160 : 120;
    cfg.pct_retry = 0;
    cfg.aw_gap_max = 0;
    cfg.ar_gap_max = 0;
    cfg.w_lag_max = 1;
    cfg.pct_w_bubble = 0;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.max_outstanding_writes = 64;
    cfg.max_outstanding_reads = 64;
    cfg.check_owed_grants = 1'b1;
    cfg.max_cycles = 40000;
  endfunction

  virtual function void start();
    line_addr_t  a;
    int unsigned stream;
    int unsigned slot;
    env.home.ports[Home].refuse_pct = 50;
    env.home.ports[Home].grant_with_retry = 1'b1;

    // Give every request its own line on the home
    // Even slots write the whole line (MakeUnique), odd slots read it (ReadOnce).
    for (int unsigned i = 0; i < count; i++) begin
      stream = i % Streams;
      slot = i / Streams;
      a = line_on_home(stream, slot / LinesPerPage, Home, slot % LinesPerPage);
      if (slot % 2 == 0) begin
        txns.push_back(line_write(stream, stream, a, 0, '1));
        env.axi.push_write(txns[$]);
      end else begin
        txns.push_back(line_read(stream, 8 + stream, a));
        env.axi.push_read(txns[$]);
      end
    end
    next_phase($sformatf(
               "%0d writes and reads to home %0d, half refused, grants at once", count, Home));
  endfunction

  virtual function void advance();
    case (phase)
      1:
      if (settled()) begin
        ras.check(env.apb, "after the traffic");
        next_phase("traffic done, reading the error registers");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_port port;
    port = env.home.ports[Home];
    rim_tb_log::info($sformatf(
                     "home %0d: %0d RetryAcks, %0d credited resends, grants %0d in the RetryAck's flit, %0d and %0d cycles after it, %0d later",
                     Home,
                     port.retries,
                     port.credited,
                     port.grant_gaps[0],
                     port.grant_gaps[1],
                     port.grant_gaps[2],
                     port.grant_gaps[3]
                     ));
    rim_tb_log::info($sformatf(
                     "home %0d: %0d new requests sent within %0d cycles of a grant while a refusal waited",
                     Home,
                     port.requests_in_window,
                     cfg.grant_window
                     ));
    foreach (txns[k]) begin
      expect_resp(txns[k], AXI_RESP_OKAY, "grant with its RetryAck");
    end
    expect_true(port.retries >= count / 4, $sformatf(
                "only %0d of %0d requests were refused", port.retries, count));
    expect_true(port.grant_gaps[0] != 0, "no CreditGrant shared the flit of its RetryAck");
    expect_true(port.requests_in_window != 0,
                "no new request was sent while a refusal waited and its grant had just come");
    expect_true(port.credited == port.retries, $sformatf(
                "%0d credited requests for %0d refusals", port.credited, port.retries));
    expect_true(port.retried.size() == 0, $sformatf(
                "%0d refused requests were never resent", port.retried.size()));
    expect_true(env.home.grants_settled(Home), $sformatf(
                "home %0d: %0d grants delivered, %0d spent, %0d owed",
                Home,
                port.grants_delivered,
                port.credited_seen,
                port.grants_owed
                ));
    expect_true(env.home.retry_timeouts == 0, $sformatf(
                "%0d refused requests timed out", env.home.retry_timeouts));
  endfunction
endclass

// Responses whose `home` field names the home after the request's own
// Each case sends one message with the right txn_id and good parity from the
// wrong home. It is neither expected nor late, so the bridge must drop it,
// log ERR_LINK_PROTOCOL and drain and reset the link. The cases run one after
// another, each with its own streams, and +WRONG_HOME_CASE=n runs case n only.
typedef enum int {
  WRONG_HOME_CASE_READ_DATA,
  WRONG_HOME_CASE_MAKE_UNIQUE_COMP,
  WRONG_HOME_CASE_WRITE_BACK_DBID,
  WRONG_HOME_CASE_RETRY_ACK,
  WRONG_HOME_CASE_COUNT
} rim_tb_wrong_home_case_e;

class test_response_wrong_home extends rim_tb_error_test;
  // Cycles allowed from the wrong message to the link reset
  // The drain timeout is 512 cycles, since the dropped response never comes.
  localparam int unsigned ResetLimit = 1500;
  localparam int unsigned BystanderLatency = 300;

  rim_tb_wrong_home_case_e cases[$];
  int unsigned current;
  rim_tb_axi_txn target[WRONG_HOME_CASE_COUNT];
  rim_tb_axi_txn bystander[WRONG_HOME_CASE_COUNT];
  bit reset_seen[WRONG_HOME_CASE_COUNT];
  int unsigned resets_before;
  int unsigned sent_before;
  cycle_t sent_at;
  bit forced;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int selected;
    cfg.own_spread = 0;
    cfg.pct_retry  = 0;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.max_cycles = 40000;
    if ($value$plusargs("WRONG_HOME_CASE=%d", selected)) begin
      cases.push_back(rim_tb_wrong_home_case_e'(selected));
    end else begin
      for (int c = 0; c < WRONG_HOME_CASE_COUNT; c++) begin
        cases.push_back(rim_tb_wrong_home_case_e'(c));
      end
    end
  endfunction

  virtual function void start();
    void'(env.apb.write(RegLinkControl, 32'd2, "RegLinkControl"));
    current = 0;
    next_phase("drain timeout of 512 cycles written");
  endfunction

  function int unsigned case_stream(rim_tb_wrong_home_case_e c);
    return 1 + int'(c);
  endfunction

  // Queue one case: the faulty answer and a write of another stream in flight
  function void begin_case(rim_tb_wrong_home_case_e c);
    int unsigned stream;
    int unsigned home;
    line_addr_t  a;
    line_addr_t  other;
    rim_tb_hline ln;
    stream = case_stream(c);
    home = 2 + int'(c);
    a = line_on_home(stream, 0, home, 0);
    other = line_on_home(stream + 8, 0, (home + 4) % NumHomes, 0);
    ln = env.home.get_line(a);
    set_latency(other, BystanderLatency);

    // The bystander waits for its grant when the drain begins, so it fails
    // It goes first, so that its AW is taken before the drain stops AW.
    bystander[c] = failing(line_write(stream + 8, 3, other, 0, '1));
    push(bystander[c]);
    case (c)
      WRONG_HOME_CASE_READ_DATA: begin
        ln.wrong_home = WRONG_HOME_READ_DATA;
        target[c] = failing(line_read(stream, 1, a));
        env.axi.push_read(target[c]);
        ras.fence(stream + 8);
      end
      WRONG_HOME_CASE_MAKE_UNIQUE_COMP: begin
        ln.wrong_home = WRONG_HOME_GRANT;
        target[c] = failing(line_write(stream, 1, a, 0, '1));
        push(target[c]);
        ras.fence(stream);
        ras.fence(stream + 8);
      end
      WRONG_HOME_CASE_WRITE_BACK_DBID: begin
        // The write commits and gets B before its write-back is answered
        ln.wrong_home = WRONG_HOME_WRITE_BACK_DBID;
        target[c] = line_write(stream, 1, a, 0, '1);
        push(target[c]);
        ras.fence(stream);
        ras.fence(stream + 8);
      end
      default: begin
        ln.wrong_home = WRONG_HOME_RETRY_ACK;
        env.home.ports[home].force_retries = 1;
        target[c] = failing(line_read(stream, 1, a));
        env.axi.push_read(target[c]);
        ras.fence(stream + 8);
      end
    endcase

    // A Small-build CompData has two flits, and whether the bridge counts the
    // second flit of a dropped message as a second violation is left open.
    if (c == WRONG_HOME_CASE_READ_DATA && BeatsPerLine > 1) begin
      ras.overflow_unknown = 1'b1;
    end
    ras.event_seen(ERR_LINK_PROTOCOL, -1, -1, '0, 1'b0);
    if (c == WRONG_HOME_CASE_WRITE_BACK_DBID) begin
      ras.event_seen(ERR_LOST_LINE, int'(stream), -1, a, 1'b0);
    end
    resets_before = env.home.link_resets;
    sent_before   = env.home.wrong_home_sent;
    forced        = 1'b0;
  endfunction

  virtual function void advance();
    rim_tb_wrong_home_case_e c;
    note_clear();
    if (current < cases.size()) begin
      c = cases[current];
    end
    case (phase)
      1:
      if (env.apb.idle()) begin
        begin_case(c);
        next_phase($sformatf("case %s: request queued", c.name()));
      end
      2:
      if (env.home.wrong_home_sent != sent_before) begin
        sent_at = env.now;
        next_phase($sformatf("case %s: wrong-home message sent", c.name()));
      end
      3:
      if (env.home.link_resets != resets_before) begin
        reset_seen[c] = !forced;
        next_phase($sformatf(
                   "case %s: link reset %0d cycles after the message", c.name(), env.now - sent_at
                   ));
      end else if (!forced && env.now > sent_at + ResetLimit && env.apb.idle()) begin
        // Request a drain, so that the homes forget the message and the next case starts clean
        rim_tb_log::error("test", $sformatf(
                          "case %s: no link reset within %0d cycles of the wrong-home message",
                          c.name(),
                          ResetLimit
                          ));
        void'(env.apb.write(RegControl, 32'h2, "RegControl drain request"));
        forced = 1'b1;
      end
      4:
      if (settled()) begin
        ras.check(env.apb, $sformatf("after case %s", c.name()));
        next_phase($sformatf("case %s: registers read", c.name()));
      end
      5:
      if (env.apb.idle()) begin
        void'(env.apb.write(RegIrqStatus, 32'hFFFF_FFFF, "RegIrqStatus clear"));
        void'(env.apb.write(RegFirstError, 32'h8000_0000, "RegFirstError clear"));
        void'(env.apb.write(RegErrorOverflow, 32'h1, "RegErrorOverflow clear"));
        ras.clear_log();
        current++;
        if (current < cases.size()) begin
          phase = 0;
          next_phase("error log cleared, next case");
        end else begin
          next_phase("error log cleared, every case done");
        end
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    foreach (cases[k]) begin
      rim_tb_wrong_home_case_e c;
      c = cases[k];
      expect_true(reset_seen[c], $sformatf("case %s: the link was not reset", c.name()));
      expect_resp(target[c], c == WRONG_HOME_CASE_WRITE_BACK_DBID ? AXI_RESP_OKAY : AXI_RESP_SLVERR,
                  c.name());
      expect_resp(bystander[c], AXI_RESP_SLVERR, c.name());
      if (c == WRONG_HOME_CASE_MAKE_UNIQUE_COMP) begin
        expect_untouched(target[c], c.name());
      end
    end
    expect_true(env.home.wrong_home_sent == cases.size(), $sformatf(
                "%0d wrong-home messages sent for %0d cases", env.home.wrong_home_sent, cases.size()
                ));
  endfunction
endclass

// One case of test_small_second_flit_parity and what it saw
class rim_tb_flip_case;
  string field;
  int unsigned payload_bit;
  line_poison_t own_poison;
  rim_tb_axi_txn read;
  line_addr_t line_addr;
  line_data_t line;

  // DAT flits of the CompData as the bridge received them
  int unsigned flits;
  cycle_t flit_cycle[2];
  dat_header_t flit_header[2];
  logic [DatParityWidth-1:0] parity_error[2];

  // R beats
  int unsigned beats;
  cycle_t beat_cycle[2];
  axi_resp_e beat_resp[2];
  beat_poison_t beat_user[2];
  beat_data_t beat_data[2];

  // Link reset and registers after it
  cycle_t reset_cycle;
  rim_tb_apb_op irq_status;
  rim_tb_apb_op fence_low;
  rim_tb_apb_op fence_high;

  function new(string field, int unsigned payload_bit, line_poison_t own_poison);
    this.field = field;
    this.payload_bit = payload_bit;
    this.own_poison = own_poison;
  endfunction

  function string name();
    if (own_poison != '0) begin
      return $sformatf("%s bit %0d, first half poison 0x%0h", field, payload_bit, own_poison);
    end
    return $sformatf("%s bit %0d", field, payload_bit);
  endfunction
endclass

// Small build: one payload bit of the second CompData flit flipped after its parity
// Each case sends a lone full-line read, and its home answers with a good
// first flit and a second flit in which one payload bit, of a header field,
// a reserved or mask bit or the data, was flipped after the parity was
// computed. The line must be taken with the header of the first flit. Both
// R beats are OKAY, the first half keeps its own poison, every word of the
// second half is poisoned, ERR_LINK_PARITY is logged alone, no stream is
// fenced, and the drain and link reset follow. +FLIP_CASE=n runs case n only.
class test_small_second_flit_parity extends rim_tb_error_test;
  // Cycles from the first CompData flit to the first R beat (the unloaded read target)
  localparam int unsigned DataToRLimit = 4;

  // Cycles allowed from the second flit to the fall of the link request
  // Once the line has arrived no tracker waits for the mesh, so the drain
  // ends within a few cycles. A drain held by a dropped line waits for the
  // read timeout instead and fails the bound.
  localparam int unsigned ResetLimit = 256;
  localparam int unsigned HangLimit = 8000;

  rim_tb_flip_case cases[$];
  int unsigned current;
  int unsigned step;
  int unsigned resets_before;
  int unsigned activations_before;
  cycle_t case_start;
  bit forced;
  int unsigned passed_cases;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int selected;
    rim_tb_flip_case all[$];
    cfg.own_spread = 0;
    cfg.pct_retry  = 0;
    cfg.pct_rready = 100;
    cfg.pct_bready = 100;
    cfg.ar_gap_max = 0;
    cfg.max_cycles = 120000;
    if (BeatsPerLine < 2) begin
      rim_tb_log::error("test", "this test needs the two DAT flits per line of the Small build");
    end

    // Header fields, then bits that were already handled right
    add_case(all, "err[0]", 22, '0);
    add_case(all, "err[1]", 23, '0);
    add_case(all, "beat", 8, '0);
    add_case(all, "txn_id[1]", 10, '0);
    add_case(all, "home[1]", 20, '0);
    add_case(all, "opcode[1]", 25, '0);
    add_case(all, "poison[2]", 2, '0);
    add_case(all, "reserved", 40, '0);
    add_case(all, "byte_mask[36]", 100, '0);
    add_case(all, "data[70]", DatHeaderWidth + DatMaskWidth + 70, '0);
    add_case(all, "err[0]", 22, line_poison_t'(8'h05));
    add_case(all, "beat", 8, line_poison_t'(8'h09));
    if ($value$plusargs("FLIP_CASE=%d", selected) && selected >= 0 && selected < all.size()) begin
      cases.push_back(all[selected]);
    end else begin
      cases = all;
    end
  endfunction

  function void add_case(ref rim_tb_flip_case all[$], input string field,
                         input int unsigned payload_bit, input line_poison_t own_poison);
    rim_tb_flip_case c;
    c = new(field, payload_bit, own_poison);
    all.push_back(c);
  endfunction

  virtual function void start();
    current = 0;
    step = 0;
    next_phase($sformatf("%0d cases of a flipped bit in the second CompData flit", cases.size()));
  endfunction

  // Queue the lone read of a case and arm the flip of its second flit
  function void begin_case(rim_tb_flip_case c);
    int unsigned stream;
    int unsigned id;
    rim_tb_hline ln;
    stream = 1 + current % (NumStreams - 1);
    id = current % 16;
    c.line_addr = line_on_home(stream, 0, current % NumHomes, 0);
    ln = env.home.get_line(c.line_addr);
    if (c.own_poison != '0) begin
      ln.poison = c.own_poison;
      set_reference_poison(c.line_addr, c.own_poison);
    end
    c.line = ln.mem;
    if (c.payload_bit >= DatHeaderWidth + DatMaskWidth) begin
      c.line[DataWidth+c.payload_bit-DatHeaderWidth-DatMaskWidth] =
          ~c.line[DataWidth+c.payload_bit-DatHeaderWidth-DatMaskWidth];
    end
    cfg.dat_flip_flit = env.link.dat_flits_to_bridge + BeatsPerLine;
    cfg.dat_flip_bit = c.payload_bit;
    c.read = line_read(stream, id, c.line_addr);
    env.axi.push_read(c.read);
    ras.event_seen(ERR_LINK_PARITY, -1, -1, '0, 1'b0);
    resets_before = env.home.link_resets;
    activations_before = env.link.activations;
    case_start = env.now;
    forced = 1'b0;
  endfunction

  // Take the CompData flits and the R beats of the case off the ports
  // No other traffic runs, so every DAT flit to the bridge belongs to the case.
  function void sample_case(rim_tb_flip_case c);
    dat_flit_t flit;
    if (env.mesh_vif.dat_in_valid === 1'b1) begin
      flit = env.mesh_vif.dat_in_flit;
      if (c.flits < 2) begin
        c.flit_cycle[c.flits]   = env.now;
        c.flit_header[c.flits]  = flit.payload.header;
        c.parity_error[c.flits] = flit.parity ^ rim_tb_dat_parity(flit.payload);
      end
      c.flits++;
    end
    if (c.read != null && env.axi_vif.rvalid === 1'b1 && env.axi_vif.rready === 1'b1 &&
        env.axi_vif.rid === c.read.id) begin
      if (c.beats < 2) begin
        c.beat_cycle[c.beats] = env.now;
        c.beat_resp[c.beats]  = axi_resp_e'(env.axi_vif.rresp);
        c.beat_user[c.beats]  = env.axi_vif.ruser;
        c.beat_data[c.beats]  = env.axi_vif.rdata;
      end
      c.beats++;
    end
  endfunction

  // Describe what a case saw, for the log and for a failure
  function string seen(rim_tb_flip_case c);
    string  text;
    cycle_t flit;
    text = $sformatf("%0d flits, %0d R beats", c.flits, c.beats);
    for (int b = 0; b < 2 && b < c.beats; b++) begin
      flit = c.flit_cycle[0];
      if (b < c.flits) begin
        flit = c.flit_cycle[b];
      end
      text = {
        text,
        $sformatf(
            ", beat %0d %s RUSER 0x%0h %0d cycles after its flit",
            b,
            c.beat_resp[b].name(),
            c.beat_user[b],
            c.beat_cycle[b] - flit
        )
      };
    end
    if (c.irq_status != null && c.irq_status.done) begin
      text = {text, $sformatf(", RegIrqStatus 0x%0h", c.irq_status.rdata)};
    end
    if (c.fence_low != null && c.fence_low.done && c.fence_high.done) begin
      text = {text, $sformatf(", fences 0x%0h_%08h", c.fence_high.rdata, c.fence_low.rdata)};
    end
    if (c.reset_cycle != 0 && c.flits >= 2) begin
      text = {
        text,
        $sformatf(
            ", link request fell %0d cycles after the second flit", c.reset_cycle - c.flit_cycle[1]
        )
      };
    end
    return text;
  endfunction

  // Check one case against the rule for the second flit
  function void check_case(rim_tb_flip_case c);
    int unsigned errors_before;
    logic [DatParityWidth-1:0] wrong_bit;
    string what;
    errors_before = rim_tb_log::errors;
    what = c.name();
    wrong_bit = '0;
    wrong_bit[c.payload_bit/64] = 1'b1;

    // Check the stimulus on the wire
    expect_true(c.flits == 2, $sformatf("%s: %0d DAT flits to the bridge, expected 2", what, c.flits
                ));
    if (c.flits >= 2) begin
      expect_true(c.flit_header[0].beat == 1'b0 && c.parity_error[0] == '0, $sformatf(
                  "%s: first flit beat %0d, parity error 0x%0h",
                  what,
                  c.flit_header[0].beat,
                  c.parity_error[0]
                  ));
      expect_true(
          c.parity_error[1] == wrong_bit, $sformatf(
          "%s: second flit parity error 0x%0h, expected 0x%0h", what, c.parity_error[1], wrong_bit
          ));
      expect_true(
          c.flit_cycle[1] == c.flit_cycle[0] + 1, $sformatf(
          "%s: second flit %0d cycles after the first", what, c.flit_cycle[1] - c.flit_cycle[0]));
    end

    // Check the R beats
    expect_true(c.beats == 2, $sformatf("%s: %0d R beats, expected 2", what, c.beats));
    for (int b = 0; b < 2 && b < c.beats; b++) begin
      expect_true(c.beat_resp[b] == AXI_RESP_OKAY, $sformatf(
                  "%s: R beat %0d %s, expected OKAY", what, b, c.beat_resp[b].name()));

      // Compare the data as the home sent it, the flipped bit included
      if (c.beat_resp[b] == AXI_RESP_OKAY) begin
        expect_true(c.beat_data[b] == c.line[DataWidth*b+:DataWidth], $sformatf(
                    "%s: R beat %0d data differs from the line as the home sent it", what, b));
      end
    end
    if (c.beats >= 2) begin
      expect_true(c.beat_user[0] == c.own_poison[BeatWords-1:0], $sformatf(
                  "%s: R beat 0 RUSER 0x%0h, expected the first half's own 0x%0h",
                  what,
                  c.beat_user[0],
                  c.own_poison[BeatWords-1:0]
                  ));
      expect_true(c.beat_user[1] == '1, $sformatf(
                  "%s: R beat 1 RUSER 0x%0h, expected every word poisoned", what, c.beat_user[1]));
    end

    // Check the R beats follow the flits of their halves
    if (c.beats >= 2 && c.flits >= 2) begin
      expect_true(c.beat_cycle[0] <= c.flit_cycle[0] + DataToRLimit, $sformatf(
                  "%s: R beat 0 %0d cycles after the first flit, at most %0d",
                  what,
                  c.beat_cycle[0] - c.flit_cycle[0],
                  DataToRLimit
                  ));
      expect_true(c.beat_cycle[1] <= c.flit_cycle[1] + DataToRLimit, $sformatf(
                  "%s: R beat 1 %0d cycles after the second flit, at most %0d",
                  what,
                  c.beat_cycle[1] - c.flit_cycle[1],
                  DataToRLimit
                  ));
    end

    // Check the drain and link reset
    expect_true(c.reset_cycle != 0 && c.flits >= 2 && c.reset_cycle <= c.flit_cycle[1] + ResetLimit,
                $sformatf("%s: no link reset within %0d cycles of the second flit", what, ResetLimit
                ));

    // Check the registers read after the link came back
    expect_true(c.irq_status.done && c.irq_status.rdata == 32'(1) << ERR_LINK_PARITY, $sformatf(
                "%s: RegIrqStatus 0x%0h, expected 0x%0h (ERR_LINK_PARITY alone)",
                what,
                c.irq_status.rdata,
                32'(1) << ERR_LINK_PARITY
                ));
    expect_true(
        c.fence_low.done && c.fence_high.done && c.fence_low.rdata == '0 &&
                c.fence_high.rdata == '0,
        $sformatf(
        "%s: fences 0x%0h_%08h, expected none", what, c.fence_high.rdata, c.fence_low.rdata));
    if (rim_tb_log::errors == errors_before) begin
      passed_cases++;
      rim_tb_log::info($sformatf("case %s passed: %s", what, seen(c)));
    end else begin
      rim_tb_log::info($sformatf("case %s FAILED: %s", what, seen(c)));
    end
  endfunction

  virtual function void advance();
    rim_tb_flip_case c;
    if (current < cases.size()) begin
      c = cases[current];
      sample_case(c);
    end
    case (step)
      0: begin
        if (current == cases.size()) begin
          step = 5;
          next_phase($sformatf("every case done, %0d of %0d passed", passed_cases, cases.size()));
        end else if (settled()) begin
          begin_case(c);
          step = 1;
          next_phase($sformatf("case %s: read queued", c.name()));
        end
      end
      1: begin
        if (env.home.link_resets != resets_before) begin
          c.reset_cycle = env.link.req_fall_cycle;
          step = 2;
          next_phase($sformatf("case %s: link reset", c.name()));
        end else if (!forced && env.now > case_start + HangLimit && env.apb.idle()) begin
          // Request a drain, so that the homes forget the case and the next one starts clean
          rim_tb_log::error(
              "test", $sformatf(
              "case %s: no link reset within %0d cycles of the read", c.name(), HangLimit));
          void'(env.apb.write(RegControl, 32'h2, "RegControl drain request"));
          forced = 1'b1;
        end
      end
      2: begin
        if (env.link.activations != activations_before && settled()) begin
          ras.check(env.apb, $sformatf("after case %s", c.name()));
          c.irq_status = env.apb.read(RegIrqStatus, "RegIrqStatus");
          c.fence_low = env.apb.read(RegFenceLow, "RegFenceLow");
          c.fence_high = env.apb.read(RegFenceHigh, "RegFenceHigh");
          step = 3;
          next_phase($sformatf("case %s: link up again, reading the registers", c.name()));
        end
      end
      3: begin
        if (env.apb.idle() && c.fence_high.done) begin
          check_case(c);

          // Clear the log and any fence, so that the next case starts clean
          void'(env.apb.write(RegIrqStatus, 32'hFFFF_FFFF, "RegIrqStatus clear"));
          void'(env.apb.write(RegFirstError, 32'h8000_0000, "RegFirstError clear"));
          void'(env.apb.write(RegErrorOverflow, 32'h1, "RegErrorOverflow clear"));
          void'(env.apb.write(RegFenceClearLow, c.fence_low.rdata, "RegFenceClearLow"));
          void'(env.apb.write(RegFenceClearHigh, c.fence_high.rdata, "RegFenceClearHigh"));
          ras.clear_log();
          step = 4;
        end
      end
      4: begin
        if (env.apb.idle()) begin
          cfg.dat_flip_flit = 0;
          current++;
          step = 0;
          next_phase("error log cleared, next case");
        end
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_true(current == cases.size(), $sformatf("%0d of %0d cases ran", current, cases.size()));
    expect_true(env.link.payload_flips == cases.size(), $sformatf(
                "%0d payload bits flipped for %0d cases", env.link.payload_flips, cases.size()));
    expect_true(passed_cases == cases.size(), $sformatf(
                "%0d of %0d cases passed", passed_cases, cases.size()));
  endfunction
endclass

// Selection of the link fault tests by name
class rim_tb_link_faults_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_grant_with_retry_flit": begin
        test_grant_with_retry_flit t = new(env);
        return t;
      end
      "test_response_wrong_home": begin
        test_response_wrong_home t = new(env);
        return t;
      end
      "test_small_second_flit_parity": begin
        test_small_second_flit_parity t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
