// AXI manager agent

typedef class rim_tb_home;

class rim_tb_axi;
  virtual rim_tb_axi_if vif;
  rim_tb_cfg cfg;
  rim_tb_rng rng;
  rim_tb_ref refm;
  rim_tb_home home;

  // Stimulus queues
  rim_tb_axi_txn aw_q[$];
  rim_tb_axi_txn ar_q[$];
  rim_tb_axi_txn aw_cur;
  rim_tb_axi_txn ar_cur;
  rim_tb_axi_txn w_q[$];
  int unsigned w_beat;
  bit w_presenting;
  int unsigned aw_gap;
  int unsigned ar_gap;
  int unsigned region;

  // Outstanding transactions by ID
  rim_tb_axi_txn b_wait[int][$];
  rim_tb_axi_txn r_wait[int][$];
  int unsigned writes_out;
  int unsigned reads_out;

  // Driven handshake bits
  bit awvalid_d;
  bit wvalid_d;
  bit bready_d;
  bit arvalid_d;
  bit rready_d;

  // Statistics
  int unsigned writes_accepted;
  int unsigned reads_accepted;
  int unsigned writes_answered;
  int unsigned reads_answered;
  int unsigned errors_answered;
  int unsigned predicted_failures;
  int unsigned free_answers;
  int unsigned free_errors;
  int unsigned w_beats;
  int unsigned compared_beats;
  int unsigned compared_bytes;
  int unsigned revisit_reads;
  cycle_t last_answer;
  cycle_t first_aw_cycle;
  cycle_t last_w_cycle;
  rim_tb_axi_txn answered_q[$];

  function new(virtual rim_tb_axi_if vif, rim_tb_cfg cfg, rim_tb_rng rng, rim_tb_ref refm);
    this.vif  = vif;
    this.cfg  = cfg;
    this.rng  = rng;
    this.refm = refm;
  endfunction

  // Byte address of a stream's page
  function rim_pkg::addr_t page_addr(int unsigned stream, int unsigned page);
    return rim_pkg::addr_t'(48'h0000_4000_0000) + (rim_pkg::addr_t'(region) << 32) +
        (rim_pkg::addr_t'(stream) << 24) + (rim_pkg::addr_t'(page) << 12);
  endfunction

  // Set the derived fields of a header
  function void finish_header(rim_tb_axi_txn t, bit is_write, int unsigned class_code);
    t.is_write = is_write;
    t.addr = page_addr(t.stream, t.page) + t.offset;
    t.burst_bits = 2'(t.burst_code);
    t.burst = rim_pkg::axi_burst_e'(t.burst_bits);
    t.user = '0;
    t.user.stream = 6'(t.stream);
    t.atop = '0;
    case (class_code)
      1: begin
        t.user.relaxed = 1'b1;
        t.order_class  = rim_pkg::ORDER_RELAXED;
      end
      2: begin
        t.user.id_ordered = 1'b1;
        t.order_class = rim_pkg::ORDER_ID_ORDERED;
      end
      3: begin
        t.user.id_ordered = 1'b1;
        t.user.relaxed = 1'b1;
        t.order_class = rim_pkg::ORDER_ID_ORDERED;
      end
      default: t.order_class = rim_pkg::ORDER_ORDERED;
    endcase
    if (!is_write) begin
      t.order_class = rim_pkg::ORDER_ORDERED;
    end
  endfunction

  // Directed write burst
  function rim_tb_axi_txn make_write(int unsigned stream, int unsigned id, rim_pkg::addr_t addr,
                                     int unsigned len, int unsigned size,
                                     rim_pkg::axi_burst_e burst, int unsigned class_code);
    rim_tb_axi_txn t;
    t = new();
    t.stream = stream;
    t.id = 8'(id);
    t.page = 0;
    t.offset = 0;
    t.len = len;
    t.size = size;
    t.burst_code = int'(burst);
    finish_header(t, 1'b1, class_code);
    t.addr = addr;
    t.fill_payload(rng, 0, 0, cfg.cpu_lines);
    t.build_pieces();
    return t;
  endfunction

  // Directed read burst
  function rim_tb_axi_txn make_read(int unsigned stream, int unsigned id, rim_pkg::addr_t addr,
                                    int unsigned len, int unsigned size,
                                    rim_pkg::axi_burst_e burst);
    rim_tb_axi_txn t;
    t = new();
    t.stream = stream;
    t.id = 8'(id);
    t.len = len;
    t.size = size;
    t.burst_code = int'(burst);
    finish_header(t, 1'b0, 0);
    t.addr = addr;
    t.build_pieces();
    return t;
  endfunction

  // Atomic with its operand in the one W beat
  // The operand bytes sit on the lanes of the addressed window, and for an
  // AtomicCompare the compare half at AWADDR and the swap half beside it.
  function rim_tb_axi_txn make_atomic(
      int unsigned stream, int unsigned id, rim_pkg::addr_t addr, rim_pkg::axi_atop_t atop,
      int unsigned size, int unsigned class_code, bit [255:0] compare, bit [255:0] operand);
    rim_tb_axi_txn t;
    int unsigned n;
    int unsigned lane;
    int unsigned window;
    int unsigned half;
    bit aligned;
    t = new();
    t.stream = stream;
    t.id = 8'(id);
    t.len = 0;
    t.size = size;
    n = 1 << size;
    aligned = (addr % n) == 0;
    t.burst_code = (atop == rim_pkg::AtopCompare && !aligned) ? 2 : 1;
    finish_header(t, 1'b1, class_code);
    t.addr = addr;
    t.atop = atop;
    t.wdata.push_back('0);
    t.wstrb.push_back('0);
    t.wuser.push_back('0);
    if (atop == rim_pkg::AtopCompare) begin
      half   = n / 2;
      window = int'(addr % t.data_bytes()) & ~(n - 1);
      lane   = int'(addr % t.data_bytes());
      for (int unsigned k = 0; k < half; k++) begin
        t.wdata[0][8*(lane+k)+:8] = compare[8*k+:8];
        t.wdata[0][8*((lane==window?window+half : window)+k)+:8] = operand[8*k+:8];
      end
      for (int unsigned k = 0; k < n; k++) begin
        t.wstrb[0][window+k] = 1'b1;
      end
    end else begin
      lane = int'(addr % t.data_bytes());
      for (int unsigned k = 0; k < n; k++) begin
        t.wdata[0][8*(lane+k)+:8] = operand[8*k+:8];
        t.wstrb[0][lane+k] = 1'b1;
      end
    end
    t.build_pieces();
    return t;
  endfunction

  // Constrained-random header
  function rim_tb_axi_txn random_header(bit is_write);
    rim_tb_axi_txn t;
    int unsigned   class_code;
    t = new();
    t.max_size = $clog2(rim_pkg::DataWidth / 8);
    t.id_count = cfg.id_count;
    t.stream_count = cfg.stream_count;
    t.page_count = cfg.page_count;
    t.pct_fixed = cfg.pct_fixed;
    t.pct_wrap = cfg.pct_wrap;
    t.pct_narrow = cfg.pct_narrow;
    t.max_bytes = cfg.max_burst_bytes;
    t.srandom(rng.next64());
    if (t.randomize() == 0) begin
      rim_tb_log::error("axi", "randomize of an AXI header failed");
    end
    if (t.class_pick < cfg.pct_relaxed) begin
      class_code = 1;
    end else if (t.class_pick < cfg.pct_relaxed + cfg.pct_id_ordered) begin
      class_code = (t.class_pick % 4 == 0) ? 3 : 2;
    end else begin
      class_code = 0;
    end
    finish_header(t, is_write, class_code);
    return t;
  endfunction

  // Break a legal header in one of the ways the specification lists
  function void make_violation(rim_tb_axi_txn t);
    int unsigned max_size;
    max_size = $clog2(rim_pkg::DataWidth / 8);
    t.expect_error = 1'b1;
    case (rng.below(
        4
    ))
      0: begin
        t.burst_bits = 2'b01;
        t.size = max_size;
        t.len = 3;
        t.addr = page_addr(t.stream, t.page) + 4096 - 64;
        t.error_kind = "4 KB crossing";
      end
      1: begin
        t.burst_bits = 2'b11;
        t.error_kind = "reserved burst";
      end
      2: begin
        t.burst_bits = 2'b10;
        t.len = 2;
        t.addr = t.addr & ~rim_pkg::addr_t'((1 << t.size) - 1);
        t.error_kind = "WRAP of three beats";
      end
      default: begin
        t.size = max_size + 1;
        t.len = 0;
        t.burst_bits = 2'b01;
        t.error_kind = "size above the bus";
      end
    endcase
    t.burst = rim_pkg::axi_burst_e'(t.burst_bits);
  endfunction

  function rim_tb_axi_txn random_write();
    rim_tb_axi_txn t;
    t = random_header(1'b1);
    if (rng.chance(cfg.pct_protocol_error)) begin
      make_violation(t);
      t.wdata.delete();
      t.wstrb.delete();
      t.wuser.delete();
      for (int unsigned i = 0; i < t.beats(); i++) begin
        t.wdata.push_back('0);
        t.wstrb.push_back('1);
        t.wuser.push_back('0);
      end
      return t;
    end
    t.fill_payload(rng, cfg.pct_partial_strobe, cfg.pct_poison, cfg.cpu_lines);
    t.build_pieces();
    return t;
  endfunction

  // Reshape a read into a WRAP that comes back to its start line
  // Its beats are narrower than a line, it covers two to eight lines and it
  // starts inside a line, so it visits that line first and last.
  function void make_revisit(rim_tb_axi_txn t);
    int unsigned wrap_lens[3] = '{3, 7, 15};
    int unsigned lens[$];
    int unsigned beat_bytes;
    int unsigned total;
    int unsigned starts[$];
    t.size = ($clog2(rim_pkg::DataWidth / 8) >= 5 && rng.chance(50)) ? 5 : 4;
    beat_bytes = 1 << t.size;
    foreach (wrap_lens[k]) begin
      total = (wrap_lens[k] + 1) * beat_bytes;
      if (total > rim_pkg::LineBytes && total <= cfg.max_burst_bytes && total <= 4096) begin
        lens.push_back(wrap_lens[k]);
      end
    end
    if (lens.size() == 0) begin
      return;
    end
    t.len = lens[rng.below(lens.size())];
    total = (t.len + 1) * beat_bytes;

    // Start on a beat inside a line of a random wrap block of the page
    for (int unsigned k = 1; k <= t.len; k++) begin
      if ((k * beat_bytes) % rim_pkg::LineBytes != 0) begin
        starts.push_back(k * beat_bytes);
      end
    end
    t.offset = rng.below(4096 / total) * total + starts[rng.below(starts.size())];
    t.burst_code = 2;
    t.burst_bits = 2'b10;
    t.burst = rim_pkg::AXI_BURST_WRAP;
    t.addr = page_addr(t.stream, t.page) + t.offset;
    revisit_reads++;
  endfunction

  function rim_tb_axi_txn random_read();
    rim_tb_axi_txn t;
    t = random_header(1'b0);
    if (rng.chance(cfg.pct_protocol_error)) begin
      make_violation(t);
      return t;
    end

    // Draw the reshape only when a test asks for it, so other seeds keep their traffic
    if (cfg.pct_revisit_read != 0 && rng.chance(cfg.pct_revisit_read)) begin
      make_revisit(t);
    end
    t.build_pieces();
    return t;
  endfunction

  function void push_write(rim_tb_axi_txn t);
    aw_q.push_back(t);
  endfunction

  function void push_read(rim_tb_axi_txn t);
    ar_q.push_back(t);
  endfunction

  function bit idle();
    return aw_q.size() == 0 && ar_q.size() == 0 && aw_cur == null && ar_cur == null &&
        w_q.size() == 0 && writes_out == 0 && reads_out == 0;
  endfunction

  function int unsigned outstanding();
    return writes_out + reads_out;
  endfunction

  // Drop everything after a hardware reset
  function void reset();
    aw_q.delete();
    ar_q.delete();
    aw_cur = null;
    ar_cur = null;
    w_q.delete();
    w_beat = 0;
    w_presenting = 1'b0;
    b_wait.delete();
    r_wait.delete();
    writes_out = 0;
    reads_out  = 0;
    awvalid_d  = 1'b0;
    wvalid_d   = 1'b0;
    arvalid_d  = 1'b0;
    bready_d   = 1'b0;
    rready_d   = 1'b0;
  endfunction

  // Outputs while the block is in reset
  function void check_reset_outputs();
    rim_tb_log::check(vif.awready !== 1'b1 && vif.wready !== 1'b1 && vif.arready !== 1'b1, "reset",
                      "an AXI ready is high while the block is in reset");
    rim_tb_log::check(vif.bvalid !== 1'b1 && vif.rvalid !== 1'b1, "reset",
                      "B or R valid is high while the block is in reset");
  endfunction

  function void drive_idle();
    vif.awvalid = 1'b0;
    vif.awid = '0;
    vif.awaddr = '0;
    vif.awlen = '0;
    vif.awsize = '0;
    vif.awburst = '0;
    vif.awatop = '0;
    vif.awuser = '0;
    vif.wvalid = 1'b0;
    vif.wdata = '0;
    vif.wstrb = '0;
    vif.wlast = 1'b0;
    vif.wuser = '0;
    vif.bready = 1'b0;
    vif.arvalid = 1'b0;
    vif.arid = '0;
    vif.araddr = '0;
    vif.arlen = '0;
    vif.arsize = '0;
    vif.arburst = '0;
    vif.aruser = '0;
    vif.rready = 1'b0;
  endfunction

  // Handshakes at this edge
  function void sample ();
    if (awvalid_d && vif.awready === 1'b1) begin
      aw_accepted();
    end
    if (arvalid_d && vif.arready === 1'b1) begin
      ar_accepted();
    end
    if (wvalid_d && vif.wready === 1'b1) begin
      w_accepted();
    end
    if (vif.bvalid === 1'b1 && bready_d) begin
      b_received();
    end
    if (vif.rvalid === 1'b1 && rready_d) begin
      r_received();
    end
  endfunction

  local function void aw_accepted();
    rim_tb_axi_txn t;
    t = aw_cur;
    aw_cur = null;
    t.accepted = 1'b1;
    t.accept_cycle = rim_tb_log::now;
    t.w_start_cycle = rim_tb_log::now + (t.w_delay != 0 ? t.w_delay : rng.below(cfg.w_lag_max + 1));
    if (writes_accepted == 0) begin
      first_aw_cycle = rim_tb_log::now;
    end
    writes_accepted++;
    writes_out++;
    rim_tb_log::note($sformatf("axi: AW of %s accepted", t.name()));
    refm.accept_write(t);
    w_q.push_back(t);
    b_wait[t.id].push_back(t);
    if (t.atomic_returns_data()) begin
      r_wait[t.id].push_back(t);
      reads_out++;
    end
    aw_gap = rng.below(cfg.aw_gap_max + 1);
  endfunction

  local function void ar_accepted();
    rim_tb_axi_txn t;
    t = ar_cur;
    ar_cur = null;
    t.accepted = 1'b1;
    t.accept_cycle = rim_tb_log::now;
    reads_accepted++;
    reads_out++;
    rim_tb_log::note($sformatf("axi: AR of %s accepted", t.name()));
    refm.accept_read(t);
    r_wait[t.id].push_back(t);
    ar_gap = rng.below(cfg.ar_gap_max + 1);
  endfunction

  local function void w_accepted();
    rim_tb_axi_txn t;
    t = w_q[0];
    w_presenting = 1'b0;
    w_beats++;
    last_w_cycle = rim_tb_log::now;
    t.beats_done++;
    t.w_next_beat = rim_tb_log::now + t.w_beat_gap;
    w_beat++;
    if (w_beat == t.beats()) begin
      rim_tb_log::note($sformatf("axi: last W beat of %s", t.name()));
      void'(w_q.pop_front());
      w_beat = 0;
    end
  endfunction

  local function void b_received();
    rim_tb_axi_txn t;
    int id;
    rim_pkg::axi_resp_e resp;
    id = int'(vif.bid);
    resp = rim_pkg::axi_resp_e'(vif.bresp);
    last_answer = rim_tb_log::now;
    if (!b_wait.exists(id) || b_wait[id].size() == 0) begin
      rim_tb_log::error("axi", $sformatf("B with ID %0d and no write of that ID outstanding", id));
      return;
    end
    t = b_wait[id].pop_front();
    t.answered = 1'b1;
    t.answer_cycle = rim_tb_log::now;
    t.resp_seen = resp;
    writes_out--;
    writes_answered++;
    answered_q.push_back(t);
    rim_tb_log::check(t.beats_done == t.beats(), "axi", $sformatf(
                      "B of %s after %0d of its %0d W beats", t.name(), t.beats_done, t.beats()));
    answer_check(t, resp, "B");
    if (resp == rim_pkg::AXI_RESP_OKAY && !t.expect_error) begin
      refm.check_b(t);
    end
  endfunction

  // Response code against the expected outcome
  local function void answer_check(rim_tb_axi_txn t, rim_pkg::axi_resp_e resp, string channel);
    bit error_expected;
    bit error_allowed;
    error_expected = t.expect_error || t.must_fail;
    error_allowed  = error_expected || t.may_fail || cfg.allow_failures;

    // Count the answers that a prediction decided and those left free
    if (t.must_fail && !t.expect_error) begin
      predicted_failures++;
    end else if (error_allowed && !error_expected) begin
      free_answers++;
      free_errors += resp == rim_pkg::AXI_RESP_SLVERR;
    end
    if (resp == rim_pkg::AXI_RESP_OKAY) begin
      rim_tb_log::check(!error_expected, "axi", $sformatf(
                        "%s OKAY for %s, expected SLVERR (%s)",
                        channel,
                        t.name(),
                        t.error_kind == "" ? "failed piece" : t.error_kind
                        ));
    end else if (resp == rim_pkg::AXI_RESP_SLVERR) begin
      if (!error_allowed) begin
        rim_tb_log::error("axi", $sformatf("%s SLVERR for %s", channel, t.name()));
      end else if (!t.expect_error && (t.is_write || t.is_atomic())) begin
        refm.fail_txn(t);
        foreach (t.pieces[k]) begin
          home.piece_failed(t.pieces[k]);
        end
      end
      errors_answered++;
    end else begin
      rim_tb_log::error("axi", $sformatf("%s response %s for %s", channel, resp.name(), t.name()));
    end
  endfunction

  local function void r_received();
    rim_tb_axi_txn t;
    int id;
    int unsigned i;
    int unsigned low;
    int unsigned high;
    rim_pkg::axi_resp_e resp;
    rim_pkg::addr_t byte_addr;
    rim_pkg::line_addr_t line_addr;
    rim_tb_piece p;
    int unsigned ob;
    int unsigned bad_bytes;
    bit [rim_pkg::BeatWords-1:0] poison_expected;
    bit [rim_pkg::BeatWords-1:0] poison_lanes;

    id = int'(vif.rid);
    resp = rim_pkg::axi_resp_e'(vif.rresp);
    last_answer = rim_tb_log::now;
    if (!r_wait.exists(id) || r_wait[id].size() == 0) begin
      rim_tb_log::error("axi", $sformatf("R beat with ID %0d and no read of that ID outstanding", id
                        ));
      return;
    end
    t = r_wait[id][0];
    i = t.beats_done;
    if (i == 0) begin
      t.first_r_cycle = rim_tb_log::now;
    end
    if (!t.is_atomic()) begin
      rim_tb_log::check(vif.rlast === (i == t.len), "axi", $sformatf(
                        "RLAST %0b on beat %0d of %s", vif.rlast, i, t.name()));
    end
    if (i == 0) begin
      answer_check(t, resp, "R");
    end else if (resp != rim_pkg::AXI_RESP_OKAY && !t.expect_error && !t.must_fail &&
                 !t.may_fail && !cfg.allow_failures) begin
      rim_tb_log::error("axi", $sformatf("R beat %0d of %s has %s", i, t.name(), resp.name()));
    end
    if (!t.is_atomic() && !t.expect_error) begin
      beat_check(t, i, resp);
    end

    // Mark the read piece whose beat failed
    // A failed piece frees its tracker once its beats are sent, so the next
    // piece on its line may request the line before the burst's last beat.
    if (resp == rim_pkg::AXI_RESP_SLVERR && !t.is_atomic() && !t.expect_error) begin
      p = beat_piece(t, i);
      if (p != null) begin
        p.error_beat = 1'b1;
      end
    end

    // Compare the data on the beat's lanes
    if (t.is_atomic()) begin
      atomic_r_check(t, resp);
    end else if (resp == rim_pkg::AXI_RESP_OKAY && !t.expect_error) begin
      t.beat_lanes(i, low, high);
      take_served_line(t, i);
      bad_bytes = 0;
      poison_expected = '0;
      poison_lanes = '0;
      p = beat_piece(t, i);
      for (int unsigned j = low; j <= high; j++) begin
        byte_addr = t.beat_base(i) + j;
        line_addr = byte_addr[rim_pkg::AddrWidth-1:rim_pkg::LineOffsetWidth];
        if (p == null || p.line_addr != line_addr || !p.read_data_valid) begin
          rim_tb_log::error("axi", $sformatf(
                            "R beat %0d of %s carries %s before its home sent the line",
                            i,
                            t.name(),
                            rim_tb_line_name(
                                line_addr
                            )
                            ));
          break;
        end
        p.read_claimed = 1'b1;
        ob = int'(byte_addr[rim_pkg::LineOffsetWidth-1:0]);
        if (vif.rdata[8*j+:8] !== p.read_data[8*ob+:8] && !p.ecc_unknown[ob/8]) begin
          bad_bytes++;
        end
        compared_bytes++;
        poison_lanes[j/8] = 1'b1;
        poison_expected[j/8] = p.read_poison[ob/8] | p.ecc_poison[ob/8];
      end
      rim_tb_log::check(
          bad_bytes == 0, "axi", $sformatf(
          "R beat %0d of %s: %0d bytes differ from the line its home sent", i, t.name(), bad_bytes
          ));
      compared_beats++;
      rim_tb_log::check((vif.ruser & poison_lanes) == poison_expected, "axi", $sformatf(
                        "R beat %0d of %s: RUSER 0x%0h, expected 0x%0h on lanes 0x%0h",
                        i,
                        t.name(),
                        vif.ruser,
                        poison_expected,
                        poison_lanes
                        ));
    end else if (t.expect_error) begin
      rim_tb_log::check(vif.rdata == '0, "axi", $sformatf(
                        "R beat %0d of %s (%s) carries nonzero data", i, t.name(), t.error_kind));
    end

    if (t.is_atomic()) begin
      void'(r_wait[id].pop_front());
      t.r_done = 1'b1;
      reads_out--;
      return;
    end
    if (resp == rim_pkg::AXI_RESP_SLVERR) begin
      t.error_beat_seen = 1'b1;
    end
    t.beats_done++;

    // Pieces of a read burst fail only once its last beat is in, because
    // later pieces may still be waiting for their ReadOnce when the first
    // beats return SLVERR.
    if (t.beats_done == t.beats() && t.error_beat_seen && !t.expect_error) begin
      refm.fail_txn(t);
      foreach (t.pieces[k]) begin
        home.piece_failed(t.pieces[k]);
      end
    end
    if (t.beats_done == t.beats()) begin
      void'(r_wait[id].pop_front());
      t.answered = 1'b1;
      t.answer_cycle = rim_tb_log::now;
      t.resp_seen = resp;
      reads_out--;
      reads_answered++;
      answered_q.push_back(t);
    end
  endfunction

  // Read piece that an R beat of a burst carries
  // Each visit of a line has its own piece, so a WRAP read that comes back
  // to its start line takes the last beats from its second piece there.
  local function rim_tb_piece beat_piece(rim_tb_axi_txn t, int unsigned i);
    if (i >= t.beat_pieces.size()) begin
      return null;
    end
    return t.beat_pieces[i];
  endfunction

  // Whether an R beat carries a line on its lanes
  local function bit beat_matches(rim_tb_axi_txn t, int unsigned i, rim_tb_piece p,
                                  rim_pkg::line_data_t data);
    int unsigned low;
    int unsigned high;
    int unsigned ob;
    rim_pkg::addr_t byte_addr;
    t.beat_lanes(i, low, high);
    for (int unsigned j = low; j <= high; j++) begin
      byte_addr = t.beat_base(i) + j;
      ob = int'(byte_addr[rim_pkg::LineOffsetWidth-1:0]);
      if (vif.rdata[8*j+:8] !== data[8*ob+:8] && !p.ecc_unknown[ob/8]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Take the line that the home served for another read of the beat's line
  // The first beat of a piece shows which served line the piece got. When it
  // has no line yet, or the beat does not carry its own, a line served for a
  // read that the piece could have stood in for is taken instead, one whose
  // data the beat carries first.
  local function void take_served_line(rim_tb_axi_txn t, int unsigned i);
    rim_tb_piece p;
    rim_tb_piece found [$];
    rim_tb_piece other;
    p = beat_piece(t, i);
    if (p == null || p.read_claimed || (p.read_data_valid && beat_matches(
            t, i, p, p.read_data
        ))) begin
      return;
    end
    refm.swap_candidates(p, found);
    other = null;
    foreach (found[k]) begin
      if (beat_matches(t, i, p, found[k].read_data)) begin
        other = found[k];
        break;
      end
    end
    if (other == null && !p.read_data_valid && found.size() != 0) begin
      other = found[0];
    end
    if (other != null) begin
      refm.swap_reads(p, other);
      home.swap_pieces(p, other);
    end
  endfunction

  // Response of one R beat against the prediction for its piece
  // A fenced read piece must return SLVERR. Where the reference predicts the
  // pieces of a burst one by one, a beat of a piece predicted to pass must
  // return OKAY unless a link error leaves every answer free.
  local function void beat_check(rim_tb_axi_txn t, int unsigned i, rim_pkg::axi_resp_e resp);
    rim_tb_piece p;
    bit predicted;
    p = beat_piece(t, i);
    predicted = 1'b0;
    foreach (t.pieces[k]) begin
      predicted |= t.pieces[k].must_fail | t.pieces[k].may_fail;
    end
    if (p == null || !predicted) begin
      return;
    end
    if (p.must_fail) begin
      rim_tb_log::check(
          resp == rim_pkg::AXI_RESP_SLVERR, "axi", $sformatf(
          "R beat %0d of %s has %s, expected SLVERR for %s", i, t.name(), resp.name(), p.name()));
    end else if (!p.may_fail && !cfg.allow_failures) begin
      rim_tb_log::check(
          resp == rim_pkg::AXI_RESP_OKAY, "axi", $sformatf(
          "R beat %0d of %s has %s, expected OKAY for %s", i, t.name(), resp.name(), p.name()));
    end
  endfunction

  // The R beat of an atomic carries the original value and zeros elsewhere
  local function void atomic_r_check(rim_tb_axi_txn t, rim_pkg::axi_resp_e resp);
    rim_tb_piece p;
    rim_pkg::beat_data_t expected;
    bit [rim_pkg::BeatWords-1:0] poison_expected;
    bit [rim_pkg::BeatWords-1:0] poison_lanes;
    int unsigned o;
    int unsigned n;
    int unsigned lane;
    p = t.pieces[0];
    t.r_data = vif.rdata;
    t.r_user = vif.ruser;
    rim_tb_log::check(vif.rlast === 1'b1, "axi", $sformatf("atomic R of %s without RLAST", t.name()
                      ));
    if (resp != rim_pkg::AXI_RESP_OKAY) begin
      rim_tb_log::check(vif.rdata == '0, "axi", $sformatf(
                        "failed atomic R of %s with nonzero data", t.name()));
      return;
    end
    if (!p.read_data_valid) begin
      rim_tb_log::error("axi", $sformatf("atomic R of %s before its line was granted", t.name()));
      return;
    end
    t.atomic_value(o, n);
    expected = '0;
    poison_expected = '0;
    poison_lanes = '0;
    for (int unsigned k = 0; k < n; k++) begin
      lane = (int'(t.addr % t.data_bytes()) + k);
      expected[8*lane+:8] = p.read_data[8*(o+k)+:8];

      // Take the returned byte of a word whose stored bits were lost
      if (p.ecc_unknown[(o+k)/8]) begin
        expected[8*lane+:8] = vif.rdata[8*lane+:8];
      end
      poison_lanes[lane/8] = 1'b1;
      poison_expected[lane/8] = p.read_poison[(o+k)/8] | p.ecc_poison[(o+k)/8];
    end
    rim_tb_log::check(
        vif.rdata === expected, "axi", $sformatf(
        "atomic R of %s: 0x%0h, expected original value 0x%0h", t.name(), vif.rdata, expected));
    rim_tb_log::check(
        (vif.ruser & poison_lanes) == poison_expected, "axi", $sformatf(
        "atomic R of %s: RUSER 0x%0h, expected 0x%0h", t.name(), vif.ruser, poison_expected));
  endfunction

  // Values for the next cycle
  function void drive();
    rim_tb_axi_txn t;
    rim_tb_axi_txn wt;

    // Write address
    if (aw_cur == null) begin
      if (aw_gap > 0) begin
        aw_gap--;
      end else if (aw_q.size() != 0 && writes_out < cfg.max_outstanding_writes) begin
        aw_cur = aw_q.pop_front();
        aw_cur.issue_cycle = rim_tb_log::now;
      end
    end
    awvalid_d   = aw_cur != null;
    vif.awvalid = awvalid_d;
    if (aw_cur != null) begin
      t = aw_cur;
      vif.awid = t.id;
      vif.awaddr = t.addr;
      vif.awlen = 8'(t.len);
      vif.awsize = 3'(t.size);
      vif.awburst = t.burst_bits;
      vif.awatop = t.atop;
      vif.awuser = t.user;
    end

    // Write data, never retracted once shown
    if (!w_presenting) begin
      if (w_q.size() != 0 && rim_tb_log::now >= w_q[0].w_start_cycle &&
          rim_tb_log::now >= w_q[0].w_next_beat && !rng.chance(
              cfg.pct_w_bubble
          )) begin
        w_presenting = 1'b1;
      end
    end
    wvalid_d   = w_presenting;
    vif.wvalid = wvalid_d;
    if (w_presenting) begin
      wt = w_q[0];
      vif.wdata = wt.wdata[w_beat];
      vif.wstrb = wt.wstrb[w_beat];
      vif.wuser = wt.wuser[w_beat];
      vif.wlast = (w_beat == wt.beats() - 1) ^ wt.wlast_flip;
    end

    // Read address
    if (ar_cur == null) begin
      if (ar_gap > 0) begin
        ar_gap--;
      end else if (ar_q.size() != 0 && reads_out < cfg.max_outstanding_reads) begin
        ar_cur = ar_q.pop_front();
        ar_cur.issue_cycle = rim_tb_log::now;
      end
    end
    arvalid_d   = ar_cur != null;
    vif.arvalid = arvalid_d;
    if (ar_cur != null) begin
      t = ar_cur;
      vif.arid = t.id;
      vif.araddr = t.addr;
      vif.arlen = 8'(t.len);
      vif.arsize = 3'(t.size);
      vif.arburst = t.burst_bits;
      vif.aruser = t.user;
    end

    // Response backpressure
    bready_d   = rng.chance(cfg.pct_bready);
    rready_d   = rng.chance(cfg.pct_rready);
    vif.bready = bready_d;
    vif.rready = rready_d;
  endfunction

  // Report what is still unanswered
  function void report_outstanding();
    foreach (b_wait[id]) begin
      foreach (b_wait[id][k]) begin
        rim_tb_log::error("end", $sformatf(
                          "no B for %s (%0d of %0d W beats sent)",
                          b_wait[id][k].name(),
                          b_wait[id][k].beats_done,
                          b_wait[id][k].beats()
                          ));
      end
    end
    foreach (r_wait[id]) begin
      foreach (r_wait[id][k]) begin
        rim_tb_log::error("end", $sformatf(
                          "read %s answered with %0d of %0d R beats",
                          r_wait[id][k].name(),
                          r_wait[id][k].beats_done,
                          r_wait[id][k].beats()
                          ));
      end
    end
    if (aw_cur != null) begin
      rim_tb_log::error("end", $sformatf("AW of %s never accepted", aw_cur.name()));
    end
    if (ar_cur != null) begin
      rim_tb_log::error("end", $sformatf("AR of %s never accepted", ar_cur.name()));
    end
  endfunction
endclass
