// AXI intake unit testbench

`timescale 1ns / 1ps

module tb_rim_axi_in;

  localparam longint unsigned WatchdogCycles = 64'd150_000;

  import rim_pkg::*;
  import rim_common_tb_pkg::*;

  localparam int unsigned BusBytes = StrbWidth;
  localparam int unsigned BusSizeLog = $clog2(StrbWidth);
  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned DoneTimeout = 20000;
  localparam int unsigned PageBytes = 4096;

  // Expected write piece
  typedef struct packed {
    line_addr_t   line_addr;
    piece_kind_e  kind;
    line_mask_t   mask;
    line_poison_t poison;
    line_data_t   data;
  } expected_piece_t;

  // Expected error event
  typedef struct packed {
    stream_t    stream;
    line_addr_t line_addr;
  } expected_event_t;

  // Write burst as the manager sends it
  class write_txn;
    int unsigned           serial;
    axi_id_t               id;
    addr_t                 addr;
    axi_len_t              len;
    axi_size_t             size;
    logic            [1:0] burst;
    axi_atop_t             atop;
    axi_user_t             user;
    beat_data_t            data              [$];
    beat_strb_t            strb              [$];
    logic                  last              [$];
    beat_poison_t          poison            [$];

    // Acceptance
    longint                accept_cycle;
    bit                    rejected;
    int                    record_id;

    // Expectations
    bit                    violation;
    bit                    drop;
    int                    record_pieces;
    int                    wlast_beat;
    expected_piece_t       pieces            [$];
    int                    cut;
    bit                    cut_seen;
    int                    received;
    bit                    atomic_data;
    bit                    rd_record_seen;
    int                    rd_record_id;
    longint                first_piece_cycle;
    longint                last_piece_cycle;

    // Link reset
    bit                    w_done;
    bit                    answered;
    bit                    rd_cut_expected;
    bit                    rd_cut_seen;
  endclass

  // Read burst as the manager sends it
  class read_txn;
    int unsigned       serial;
    axi_id_t           id;
    addr_t             addr;
    axi_len_t          len;
    axi_size_t         size;
    logic        [1:0] burst;
    axi_user_t         user;
    longint            accept_cycle;
    bit                rejected;
    bit                violation;
    int                record_id;
    line_addr_t        lines             [$];
    int                received;
    longint            first_piece_cycle;
    bit                answered;
    bit                cut_expected;
    bit                cut_seen;
    int                cut_piece;
  endclass

  // Clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Device under test
  logic                s_axi_awvalid;
  logic                s_axi_awready;
  axi_id_t             s_axi_awid;
  addr_t               s_axi_awaddr;
  axi_len_t            s_axi_awlen;
  axi_size_t           s_axi_awsize;
  logic          [1:0] s_axi_awburst;
  axi_atop_t           s_axi_awatop;
  axi_user_t           s_axi_awuser;
  logic                s_axi_wvalid;
  logic                s_axi_wready;
  beat_data_t          s_axi_wdata;
  beat_strb_t          s_axi_wstrb;
  logic                s_axi_wlast;
  beat_poison_t        s_axi_wuser;
  logic                s_axi_arvalid;
  logic                s_axi_arready;
  axi_id_t             s_axi_arid;
  addr_t               s_axi_araddr;
  axi_len_t            s_axi_arlen;
  axi_size_t           s_axi_arsize;
  logic          [1:0] s_axi_arburst;
  axi_user_t           s_axi_aruser;
  logic                axi_trk_wr_valid;
  logic                trk_axi_wr_ready;
  wr_piece_t           axi_trk_wr_piece;
  piece_data_t         axi_lbuf_piece_data;
  atom_operand_t       axi_atom_operand;
  logic                axi_trk_rd_valid;
  logic                trk_axi_rd_ready;
  rd_piece_t           axi_trk_rd_piece;
  logic                axi_order_burst_valid;
  logic                order_axi_burst_ready;
  wr_burst_id_t        order_axi_burst_id;
  wr_burst_t           axi_order_burst;
  logic                axi_rd_burst_valid;
  logic                rd_axi_burst_ready;
  rd_burst_id_t        rd_axi_burst_id;
  rd_burst_t           axi_rd_burst;
  logic                link_axi_accept;
  logic                link_axi_reject;
  logic                link_reset;
  logic                axi_order_burst_wlast_valid;
  wr_burst_id_t        axi_order_burst_wlast_id;
  logic                axi_rd_cut_valid;
  rd_burst_id_t        axi_rd_cut_rec;
  piece_index_t        axi_rd_cut_piece;
  logic                axi_order_burst_cut_valid;
  wr_burst_id_t        axi_order_burst_cut_id;
  piece_count_t        axi_order_burst_cut_pieces;
  err_event_t          axi_ras_error;

  rim_axi_in u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .s_axi_awvalid              (s_axi_awvalid),
      .s_axi_awready              (s_axi_awready),
      .s_axi_awid                 (s_axi_awid),
      .s_axi_awaddr               (s_axi_awaddr),
      .s_axi_awlen                (s_axi_awlen),
      .s_axi_awsize               (s_axi_awsize),
      .s_axi_awburst              (s_axi_awburst),
      .s_axi_awatop               (s_axi_awatop),
      .s_axi_awuser               (s_axi_awuser),
      .s_axi_wvalid               (s_axi_wvalid),
      .s_axi_wready               (s_axi_wready),
      .s_axi_wdata                (s_axi_wdata),
      .s_axi_wstrb                (s_axi_wstrb),
      .s_axi_wlast                (s_axi_wlast),
      .s_axi_wuser                (s_axi_wuser),
      .s_axi_arvalid              (s_axi_arvalid),
      .s_axi_arready              (s_axi_arready),
      .s_axi_arid                 (s_axi_arid),
      .s_axi_araddr               (s_axi_araddr),
      .s_axi_arlen                (s_axi_arlen),
      .s_axi_arsize               (s_axi_arsize),
      .s_axi_arburst              (s_axi_arburst),
      .s_axi_aruser               (s_axi_aruser),
      .axi_trk_wr_valid           (axi_trk_wr_valid),
      .trk_axi_wr_ready           (trk_axi_wr_ready),
      .axi_trk_wr_piece           (axi_trk_wr_piece),
      .axi_lbuf_piece_data        (axi_lbuf_piece_data),
      .axi_atom_operand           (axi_atom_operand),
      .axi_trk_rd_valid           (axi_trk_rd_valid),
      .trk_axi_rd_ready           (trk_axi_rd_ready),
      .axi_trk_rd_piece           (axi_trk_rd_piece),
      .axi_order_burst_valid      (axi_order_burst_valid),
      .order_axi_burst_ready      (order_axi_burst_ready),
      .order_axi_burst_id         (order_axi_burst_id),
      .axi_order_burst            (axi_order_burst),
      .axi_rd_burst_valid         (axi_rd_burst_valid),
      .rd_axi_burst_ready         (rd_axi_burst_ready),
      .rd_axi_burst_id            (rd_axi_burst_id),
      .axi_rd_burst               (axi_rd_burst),
      .link_axi_accept            (link_axi_accept),
      .link_axi_reject            (link_axi_reject),
      .link_reset                 (link_reset),
      .axi_order_burst_cut_valid  (axi_order_burst_cut_valid),
      .axi_order_burst_cut_id     (axi_order_burst_cut_id),
      .axi_order_burst_cut_pieces (axi_order_burst_cut_pieces),
      .axi_order_burst_wlast_valid(axi_order_burst_wlast_valid),
      .axi_order_burst_wlast_id   (axi_order_burst_wlast_id),
      .axi_rd_cut_valid           (axi_rd_cut_valid),
      .axi_rd_cut_rec             (axi_rd_cut_rec),
      .axi_rd_cut_piece           (axi_rd_cut_piece),
      .axi_ras_error              (axi_ras_error)
  );

  // Stimulus knobs
  rim_random       rng;
  int unsigned     aw_rate;
  int unsigned     w_rate;
  int unsigned     ar_rate;
  int unsigned     trk_wr_rate;
  int unsigned     trk_rd_rate;
  int unsigned     order_rate;
  int unsigned     rd_rate;
  int unsigned     reject_rate;
  int unsigned     closed_rate;
  int unsigned     stray_rate;
  bit              w_paused;
  bit              in_reset;
  bit              link_reset_request;

  // Manager queues
  write_txn        aw_queue                 [             $];
  write_txn        w_queue                  [             $];
  int              w_beat;
  read_txn         ar_queue                 [             $];
  bit              aw_presenting;
  bit              w_presenting;
  bit              ar_presenting;

  // Accepted transactions
  write_txn        writes                   [             $];
  read_txn         reads                    [             $];
  write_txn        write_by_record          [int];
  read_txn         read_by_record           [int];
  write_txn        atomic_rd_pending        [             $];
  read_txn         read_order_by_id         [int]            [$];
  expected_event_t events_expected          [             $];
  read_txn         last_read;

  // Record pools
  bit              wr_record_busy           [NumWriteBursts];
  bit              rd_record_busy           [ NumReadBursts];
  longint          wr_record_free_at        [NumWriteBursts];
  longint          rd_record_free_at        [ NumReadBursts];

  // Link state of the current cycle
  longint          reset_cycle;
  bit              link_accept_now;
  bit              link_reject_now;

  // Measurements and case counts
  int unsigned     seen_full;
  int unsigned     seen_partial;
  int unsigned     seen_atomic;
  int unsigned     seen_cut;
  int unsigned     seen_revisit;
  int unsigned     seen_read_revisit;
  int unsigned     seen_fixed_merge;
  int unsigned     seen_poison;
  int unsigned     seen_events;
  int unsigned     seen_rejected;
  int unsigned     seen_atomic_record_error;
  int unsigned     seen_held_read;
  int unsigned     seen_read_cut;
  int unsigned     seen_atomic_cut;
  longint          wr_piece_cycles          [             $];
  longint          rd_first_latency         [             $];
  int unsigned     serial_count;

  // Beat address from the AXI burst equations
  function automatic addr_t beat_address(addr_t start, int beat, int bytes, int beats,
                                         logic [1:0] burst);
    addr_t aligned;
    addr_t span;
    addr_t boundary;
    addr_t address;
    aligned = (start / addr_t'(bytes)) * addr_t'(bytes);
    if (beat == 0 || burst == AXI_BURST_FIXED) begin
      return start;
    end
    address = aligned + addr_t'(beat * bytes);
    if (burst == AXI_BURST_WRAP) begin
      span = addr_t'(bytes * beats);
      boundary = (start / span) * span;
      if (address >= boundary + span) begin
        address = address - span;
      end
    end
    return address;
  endfunction

  // Check an ordinary burst against the protocol rules
  function automatic bit burst_violation(addr_t addr, axi_len_t len, axi_size_t size,
                                         logic [1:0] burst, axi_user_t user);
    int    bytes;
    int    beats;
    addr_t aligned;
    bit    bad;
    bytes = 1 << size;
    beats = int'(len) + 1;
    aligned = (addr / addr_t'(bytes)) * addr_t'(bytes);
    bad = 0;
    if (int'(size) > BusSizeLog) bad = 1;
    if (burst == 2'b11) bad = 1;
    if (burst == AXI_BURST_WRAP && !(beats == 2 || beats == 4 || beats == 8 || beats == 16))
      bad = 1;
    if (burst == AXI_BURST_WRAP && (addr % addr_t'(bytes)) != 0) bad = 1;
    if (burst == AXI_BURST_INCR
        && (addr / PageBytes) != ((aligned + addr_t'(bytes * beats) - 1) / PageBytes)) begin
      bad = 1;
    end
    if (int'(user.stream) >= NumStreams) bad = 1;
    return bad;
  endfunction

  // Check an atomic against the AXI5 rules of the specification
  function automatic bit atomic_violation(write_txn t);
    int bytes;
    bit bad;
    bytes = 1 << t.size;
    bad   = 0;
    if (t.len != 0) bad = 1;
    if (int'(t.size) > BusSizeLog) bad = 1;
    if (int'(t.user.stream) >= NumStreams) bad = 1;
    if (t.atop == 6'b110001) begin
      if (bytes < 2 || bytes > 32) bad = 1;
      if ((t.addr % addr_t'(bytes / 2 > 0 ? bytes / 2 : 1)) != 0) bad = 1;
      if ((t.addr % addr_t'(bytes)) == 0 && t.burst != AXI_BURST_INCR) bad = 1;
      if ((t.addr % addr_t'(bytes)) != 0 && t.burst != AXI_BURST_WRAP) bad = 1;
    end else if (t.atop[5:4] == 2'b01 || t.atop[5:4] == 2'b10 || t.atop == 6'b110000) begin
      if (bytes > 8) bad = 1;
      if ((t.addr % addr_t'(bytes)) != 0) bad = 1;
      if (t.burst != AXI_BURST_INCR) bad = 1;
    end else begin
      bad = 1;
    end
    return bad;
  endfunction

  // Work out what an accepted AW must produce
  function automatic void expect_write(write_txn t);
    int           bytes;
    int           beats;
    addr_t        aligned;
    line_addr_t   lines    [          $];
    int           last_beat[line_addr_t];
    line_mask_t   masks    [line_addr_t];
    line_data_t   datas    [line_addr_t];
    line_poison_t poisons  [line_addr_t];
    int           order    [          $];
    int           emitted;

    bytes = 1 << t.size;
    beats = int'(t.len) + 1;
    aligned = (t.addr / addr_t'(bytes)) * addr_t'(bytes);
    t.violation = (t.atop != 0) ? atomic_violation(t) :
        burst_violation(t.addr, t.len, t.size, t.burst, t.user);
    t.drop = t.violation || t.rejected;
    t.atomic_data = (t.atop != 0) && t.atop[5];
    t.pieces.delete();
    t.cut = 0;
    t.received = 0;
    t.cut_seen = 0;
    t.rd_record_seen = 0;

    // First beat whose WLAST disagrees with the count
    t.wlast_beat = beats;
    for (int beat = 0; beat < beats; beat++) begin
      if (t.last[beat] != (beat == beats - 1)) begin
        t.wlast_beat = beat;
        break;
      end
    end

    if (t.violation) begin
      events_expected.push_back('{stream: stream_t'(t.user.stream),
                                line_addr: t.addr[AddrWidth-1:LineOffsetWidth]});
    end else if (t.wlast_beat < beats) begin
      events_expected.push_back('{stream: stream_t'(t.user.stream),
                                line_addr:
                                line_addr_t
                                '(
                                beat_address
                                (
                                    t.addr, t.wlast_beat, bytes, beats, t.burst
                                ) >>
                                LineOffsetWidth
                                )
                                });
    end

    // A dropped burst holds one placeholder piece, cut at its last W beat
    if (t.drop) begin
      t.record_pieces = 1;
      t.cut = 1;
      return;
    end

    // An atomic is one piece that carries its operands
    if (t.atop != 0) begin
      t.record_pieces = 1;
      if (t.wlast_beat == 0) begin
        t.cut = 1;
      end else begin
        t.pieces.push_back('{line_addr: t.addr[AddrWidth-1:LineOffsetWidth], kind: KIND_ATOMIC,
                           mask: '0, poison: '0, data: '0});
      end
      return;
    end

    // Merge every beat into its line
    for (int beat = 0; beat < beats; beat++) begin
      addr_t      address;
      addr_t      bus_base;
      int         lower;
      int         upper;
      line_addr_t line;
      int         word_bytes [WordsPerLine];
      bit         word_poison[WordsPerLine];

      address = beat_address(t.addr, beat, bytes, beats, t.burst);
      bus_base = (address / addr_t'(BusBytes)) * addr_t'(BusBytes);
      lower = int'(address - bus_base);
      if (beat == 0 || t.burst == AXI_BURST_FIXED) begin
        upper = int'(aligned + addr_t'(bytes) - 1 - bus_base);
      end else begin
        upper = lower + bytes - 1;
      end
      line = line_addr_t'(address >> LineOffsetWidth);
      if (!last_beat.exists(line)) begin
        lines.push_back(line);
        masks[line]   = '0;
        datas[line]   = '0;
        poisons[line] = '0;
      end
      last_beat[line] = beat;
      if (beat >= t.wlast_beat) continue;

      for (int word = 0; word < WordsPerLine; word++) begin
        word_bytes[word]  = 0;
        word_poison[word] = 0;
      end
      for (int lane = lower; lane <= upper; lane++) begin
        int line_byte;
        line_byte = int'((bus_base + addr_t'(lane)) % LineBytes);
        if (t.strb[beat][lane]) begin
          masks[line][line_byte] = 1'b1;
          datas[line][line_byte*8+:8] = t.data[beat][lane*8+:8];
          word_bytes[line_byte/8]++;
          word_poison[line_byte/8] = t.poison[beat][lane/8];
        end
      end
      for (int word = 0; word < WordsPerLine; word++) begin
        if (word_bytes[word] == 8) begin
          poisons[line][word] = word_poison[word];
        end else if (word_bytes[word] > 0) begin
          poisons[line][word] = poisons[line][word] | word_poison[word];
        end
      end
    end

    // A line leaves when its last beat has arrived
    t.record_pieces = lines.size();
    if (t.burst == AXI_BURST_WRAP && lines.size() > 1 && t.addr[LineOffsetWidth-1:0] != 0) begin
      seen_revisit++;
    end
    if (t.burst == AXI_BURST_FIXED && beats > 1) begin
      seen_fixed_merge++;
    end
    for (int beat = 0; beat < beats; beat++) begin
      foreach (lines[index]) begin
        if (last_beat[lines[index]] == beat) begin
          order.push_back(index);
        end
      end
    end
    emitted = 0;
    foreach (order[position]) begin
      line_addr_t line;
      line = lines[order[position]];
      if (last_beat[line] < t.wlast_beat) begin
        t.pieces.push_back('{line_addr: line,
                           kind: (&masks[line]) ? KIND_WRITE_FULL : KIND_WRITE_PARTIAL,
                           mask: masks[line], poison: poisons[line], data: datas[line]});
        emitted++;
      end
    end
    if (t.wlast_beat < beats) begin
      t.cut = t.record_pieces - emitted;
    end
  endfunction

  // Work out what an accepted AR must produce
  // Its pieces are its line visits in beat order, so a WRAP burst that starts
  // inside a line ends with a second piece of its start line.
  function automatic void expect_read(read_txn t);
    int bytes;
    int beats;
    bytes = 1 << t.size;
    beats = int'(t.len) + 1;
    t.violation = burst_violation(t.addr, t.len, t.size, t.burst, t.user);
    t.lines.delete();
    t.received = 0;
    if (t.violation) begin
      events_expected.push_back('{stream: stream_t'(t.user.stream),
                                line_addr: t.addr[AddrWidth-1:LineOffsetWidth]});
    end
    if (t.violation || t.rejected) begin
      return;
    end
    for (int beat = 0; beat < beats; beat++) begin
      line_addr_t line;
      line = line_addr_t'(beat_address(t.addr, beat, bytes, beats, t.burst) >> LineOffsetWidth);
      if (t.lines.size() == 0 || t.lines[$] != line) begin
        t.lines.push_back(line);
      end
    end
    if (t.lines.size() > 1 && t.lines[0] == t.lines[$]) begin
      seen_read_revisit++;
    end
  endfunction

  // Size of the value an atomic returns
  function automatic axi_size_t returned_size(write_txn t);
    if (t.atop == 6'b110001 && t.size != 0) return t.size - 1;
    return t.size;
  endfunction

  // Order class from AWUSER
  function automatic order_class_e expected_order_class(axi_user_t user);
    if (user.id_ordered) return ORDER_ID_ORDERED;
    if (user.relaxed) return ORDER_RELAXED;
    return ORDER_ORDERED;
  endfunction

  // Random stream, mostly from a few so that reads meet writes
  function automatic logic [5:0] pick_stream(bit allow_invalid);
    if (allow_invalid && NumStreams < 64 && rng.chance(30)) begin
      return 6'(NumStreams + rng.below(64 - NumStreams));
    end
    if (rng.chance(80)) begin
      return 6'(rng.below(3));
    end
    return 6'(rng.below(NumStreams));
  endfunction

  function automatic addr_t pick_page();
    addr_t page;
    page = '0;
    page[AddrWidth-1:12] = (AddrWidth - 12)'(rng.next64());
    return page;
  endfunction

  // Strobes of a beat
  // A few beats also carry stray strobes outside their active lanes, which
  // the bridge must ignore.
  function automatic beat_strb_t pick_strobes(int lower, int upper, int pattern);
    beat_strb_t strobes;
    strobes = '0;
    if (rng.chance(stray_rate)) begin
      strobes = beat_strb_t'({rng.next64(), rng.next64()});
    end
    for (int lane = lower; lane <= upper; lane++) begin
      case (pattern)
        0: strobes[lane] = 1'b1;
        1: strobes[lane] = rng.chance(50);
        default: strobes[lane] = rng.chance(90);
      endcase
    end
    return strobes;
  endfunction

  // Fill the beats of a write
  function automatic void fill_beats(write_txn t, int wlast_mode);
    int    bytes;
    int    beats;
    addr_t aligned;
    int    pattern;
    bytes   = 1 << t.size;
    beats   = int'(t.len) + 1;
    aligned = (t.addr / addr_t'(bytes)) * addr_t'(bytes);
    pattern = rng.chance(60) ? 0 : int'(rng.below(3));
    for (int beat = 0; beat < beats; beat++) begin
      beat_data_t   data;
      addr_t        address;
      addr_t        bus_base;
      int           lower;
      int           upper;
      beat_poison_t poison;
      for (int chunk = 0; chunk < DataWidth / 64; chunk++) begin
        data[chunk*64+:64] = rng.next64();
      end
      poison = '0;
      if (rng.chance(10)) begin
        poison = BeatWords'(rng.next64());
      end
      address = beat_address(t.addr, beat, bytes, beats, t.burst);
      bus_base = (address / addr_t'(BusBytes)) * addr_t'(BusBytes);
      lower = int'(address - bus_base);
      if (beat == 0 || t.burst == AXI_BURST_FIXED) begin
        upper = int'(aligned + addr_t'(bytes) - 1 - bus_base);
      end else begin
        upper = lower + bytes - 1;
      end
      if (upper >= BusBytes) upper = BusBytes - 1;
      t.data.push_back(data);
      t.strb.push_back((t.atop != 0) ? beat_strb_t'(rng.next64()) : pick_strobes(
                       lower, upper, pattern));
      t.poison.push_back(poison);
      t.last.push_back(beat == beats - 1);
    end

    // Break WLAST on request
    if (wlast_mode == 1 && beats > 1) begin
      t.last[rng.below(beats-1)] = 1'b1;
    end else if (wlast_mode == 2) begin
      t.last[beats-1] = 1'b0;
    end
  endfunction

  // Build a write of one shape
  function automatic write_txn make_write(int shape, int wlast_mode);
    write_txn t;
    int       lines;
    int       bytes;
    t = new();
    t.serial = serial_count++;
    t.id = axi_id_t'(rng.below(6));
    t.user = '0;
    t.user.stream = pick_stream(shape == 6);
    t.user.relaxed = rng.chance(20);
    t.user.id_ordered = rng.chance(20);
    t.user.no_snoop = rng.chance(10);
    t.atop = '0;
    case (shape)
      // Full lines, aligned
      0: begin
        t.size  = axi_size_t'(BusSizeLog);
        t.burst = AXI_BURST_INCR;
        lines   = 1 + int'(rng.below(rng.chance(20) ? 64 : 4));
        t.addr  = pick_page() + addr_t'(rng.below(64 - lines + 1) * 64);
        t.len   = axi_len_t'(lines * BeatsPerLine - 1);
      end
      // Narrow or unaligned INCR
      1: begin
        t.size  = axi_size_t'(rng.below(BusSizeLog + 1));
        t.burst = AXI_BURST_INCR;
        t.len   = axi_len_t'(rng.below(rng.chance(30) ? 256 : 12));
        bytes   = (int'(t.len) + 1) << t.size;
        if (bytes < 4096 && rng.chance(90)) begin
          t.addr = pick_page() + addr_t'(rng.below(4096 - bytes + 1));
        end else begin
          t.addr = pick_page() + addr_t'(rng.below(4096));
        end
      end
      // WRAP
      2: begin
        t.size  = axi_size_t'(rng.below(BusSizeLog + 1));
        t.burst = AXI_BURST_WRAP;
        t.len   = axi_len_t'((2 << rng.below(4)) - 1);
        t.addr  = pick_page() + addr_t'(rng.below(4096));
        if (rng.chance(90)) begin
          t.addr = (t.addr >> t.size) << t.size;
        end
      end
      // FIXED
      3: begin
        t.size  = axi_size_t'(rng.below(BusSizeLog + 1));
        t.burst = AXI_BURST_FIXED;
        t.len   = axi_len_t'(rng.below(16));
        t.addr  = pick_page() + addr_t'(rng.below(4096));
      end
      // Atomics
      4, 5: begin
        int kind;
        kind = int'(rng.below(5));
        case (kind)
          0: t.atop = {2'b01, 1'(rng.below(2)), 3'(rng.below(8))};
          1: t.atop = {2'b10, 1'(rng.below(2)), 3'(rng.below(8))};
          2: t.atop = 6'b110000;
          3: t.atop = 6'b110001;
          default: t.atop = rng.chance(50) ? 6'(6'b110010 + rng.below(14)) : 6'(1 + rng.below(15));
        endcase
        if (t.atop == 6'b110001) begin
          t.size = axi_size_t'(1 + rng.below(5));
        end else begin
          t.size = axi_size_t'(rng.below(4));
        end
        if (rng.chance(8)) t.size = axi_size_t'(rng.below(8));
        t.addr  = pick_page() + addr_t'(rng.below(4096));
        t.addr  = (t.addr >> t.size) << t.size;
        t.burst = AXI_BURST_INCR;
        if (t.atop == 6'b110001 && rng.chance(50) && t.size > 0) begin
          t.addr  = t.addr + addr_t'((1 << t.size) / 2);
          t.burst = AXI_BURST_WRAP;
        end
        if (rng.chance(8)) t.addr = t.addr + addr_t'(1 + rng.below(3));
        if (rng.chance(8)) t.burst = 2'(rng.below(4));
        t.len = rng.chance(6) ? axi_len_t'(1 + rng.below(3)) : '0;
      end
      // Address-channel violations
      default: begin
        t.size  = axi_size_t'(rng.below(8));
        t.burst = 2'(rng.below(4));
        t.len   = axi_len_t'(rng.below(64));
        t.addr  = pick_page() + addr_t'(rng.below(4096));
      end
    endcase
    fill_beats(t, wlast_mode);
    return t;
  endfunction

  // Build a read of one shape
  function automatic read_txn make_read(int shape);
    read_txn t;
    int      bytes;
    t = new();
    t.serial = serial_count++;
    t.id = axi_id_t'(rng.below(6));
    t.user = '0;
    t.user.stream = pick_stream(shape == 4);
    t.user.relaxed = rng.chance(20);
    case (shape)
      0: begin
        t.size  = axi_size_t'(BusSizeLog);
        t.burst = AXI_BURST_INCR;
        t.len   = axi_len_t'((1 + rng.below(4)) * BeatsPerLine - 1);
        t.addr  = pick_page() + addr_t'(rng.below(60) * 64);
      end
      1: begin
        t.size  = axi_size_t'(rng.below(BusSizeLog + 1));
        t.burst = AXI_BURST_INCR;
        t.len   = axi_len_t'(rng.below(rng.chance(20) ? 256 : 10));
        bytes   = (int'(t.len) + 1) << t.size;
        t.addr  = pick_page() + addr_t'((bytes < 4096) ? rng.below(4096 - bytes + 1) : 0);
      end
      2: begin
        t.size  = axi_size_t'(rng.below(BusSizeLog + 1));
        t.burst = AXI_BURST_WRAP;
        t.len   = axi_len_t'((2 << rng.below(4)) - 1);
        t.addr  = pick_page() + addr_t'(rng.below(4096));
        t.addr  = (t.addr >> t.size) << t.size;
      end
      3: begin
        t.size  = axi_size_t'(rng.below(BusSizeLog + 1));
        t.burst = AXI_BURST_FIXED;
        t.len   = axi_len_t'(rng.below(16));
        t.addr  = pick_page() + addr_t'(rng.below(4096));
      end
      default: begin
        t.size  = axi_size_t'(rng.below(8));
        t.burst = 2'(rng.below(4));
        t.len   = axi_len_t'(rng.below(64));
        t.addr  = pick_page() + addr_t'(rng.below(4096));
      end
    endcase
    return t;
  endfunction

  // Queue a write and its beats
  function automatic void send_write(write_txn t);
    aw_queue.push_back(t);
    w_queue.push_back(t);
  endfunction

  function automatic void send_read(read_txn t);
    ar_queue.push_back(t);
  endfunction

  // Pick free records
  function automatic int free_write_record();
    int start;
    start = int'(rng.below(NumWriteBursts));
    for (int offset = 0; offset < NumWriteBursts; offset++) begin
      if (!wr_record_busy[(start+offset)%NumWriteBursts]) begin
        return (start + offset) % NumWriteBursts;
      end
    end
    return -1;
  endfunction

  function automatic int free_read_record();
    int start;
    start = int'(rng.below(NumReadBursts));
    for (int offset = 0; offset < NumReadBursts; offset++) begin
      if (!rd_record_busy[(start+offset)%NumReadBursts]) begin
        return (start + offset) % NumReadBursts;
      end
    end
    return -1;
  endfunction

  // Release records whose pieces have all left
  // A record is freed only after the burst's last W beat, as rim_order frees
  // it only after B.
  function automatic void release_write_record(write_txn t);
    if (t.received == t.pieces.size() && (t.cut == 0 || t.cut_seen)
        && (!t.atomic_data || t.rd_record_seen) && t.w_done
        && (!t.rd_cut_expected || t.rd_cut_seen)) begin
      wr_record_free_at[t.record_id] = cycle + longint'(rng.below(20));
    end
  endfunction

  // Drive the manager and the neighbours for the next edge
  task automatic drive();
    int record;

    // Link state
    if (rng.chance(closed_rate)) begin
      link_accept_now = 0;
      link_reject_now = 0;
    end else if (rng.chance(reject_rate)) begin
      link_accept_now = 0;
      link_reject_now = 1;
    end else begin
      link_accept_now = 1;
      link_reject_now = 0;
    end
    link_axi_accept <= link_accept_now;
    link_axi_reject <= link_reject_now;

    // Link reset pulse
    // The tracker takes no piece in the reset cycle.
    link_reset <= link_reset_request;

    // AW
    if (!aw_presenting && aw_queue.size() > 0 && rng.chance(aw_rate)) begin
      write_txn t;
      t = aw_queue[0];
      aw_presenting = 1;
      s_axi_awid <= t.id;
      s_axi_awaddr <= t.addr;
      s_axi_awlen <= t.len;
      s_axi_awsize <= t.size;
      s_axi_awburst <= t.burst;
      s_axi_awatop <= t.atop;
      s_axi_awuser <= t.user;
    end
    s_axi_awvalid <= aw_presenting;

    // W
    if (!w_presenting && w_queue.size() > 0 && !w_paused && rng.chance(w_rate)) begin
      write_txn t;
      t = w_queue[0];
      w_presenting = 1;
      s_axi_wdata <= t.data[w_beat];
      s_axi_wstrb <= t.strb[w_beat];
      s_axi_wlast <= t.last[w_beat];
      s_axi_wuser <= t.poison[w_beat];
    end
    s_axi_wvalid <= w_presenting;

    // AR
    if (!ar_presenting && ar_queue.size() > 0 && rng.chance(ar_rate)) begin
      read_txn t;
      t = ar_queue[0];
      ar_presenting = 1;
      s_axi_arid <= t.id;
      s_axi_araddr <= t.addr;
      s_axi_arlen <= t.len;
      s_axi_arsize <= t.size;
      s_axi_arburst <= t.burst;
      s_axi_aruser <= t.user;
    end
    s_axi_arvalid <= ar_presenting;

    // Tracker
    trk_axi_wr_ready <= rng.chance(trk_wr_rate) && !link_reset_request;
    trk_axi_rd_ready <= rng.chance(trk_rd_rate) && !link_reset_request;
    link_reset_request = 0;

    // Records
    for (int index = 0; index < NumWriteBursts; index++) begin
      if (wr_record_busy[index] && wr_record_free_at[index] >= 0
          && cycle >= wr_record_free_at[index]) begin
        wr_record_busy[index] = 0;
      end
    end
    for (int index = 0; index < NumReadBursts; index++) begin
      if (rd_record_busy[index] && rd_record_free_at[index] >= 0
          && cycle >= rd_record_free_at[index]) begin
        rd_record_busy[index] = 0;
      end
    end
    record = free_write_record();
    order_axi_burst_ready <= (record >= 0) && rng.chance(order_rate);
    order_axi_burst_id <= wr_burst_id_t'((record >= 0) ? record : 0);
    record = free_read_record();
    rd_axi_burst_ready <= (record >= 0) && rng.chance(rd_rate);
    rd_axi_burst_id <= rd_burst_id_t'((record >= 0) ? record : 0);
  endtask

  // Check a write record
  function automatic void check_write_record(write_txn t);
    rim_check::check(axi_order_burst_valid, $sformatf(
                     "AW %0d accepted without a write record", t.serial));
    rim_check::check(
        axi_order_burst.id == t.id && axi_order_burst.stream == stream_t'(t.user.stream)
                     && int'(axi_order_burst.pieces) == t.record_pieces
                     && axi_order_burst.error == t.drop,
        $sformatf(
        "AW %0d write record id %0h stream %0d pieces %0d error %0d, expected pieces %0d error %0d",
        t.serial,
        axi_order_burst.id,
        axi_order_burst.stream,
        axi_order_burst.pieces,
        axi_order_burst.error,
        t.record_pieces,
        t.drop
        ));
  endfunction

  // Watch every handshake before the coming edge
  task automatic sample ();
    longint edge_cycle;
    edge_cycle = cycle + 1;

    // AW and its write record
    if (s_axi_awvalid && s_axi_awready) begin
      write_txn t;
      t = aw_queue.pop_front();
      aw_presenting = 0;
      t.accept_cycle = edge_cycle;
      t.rejected = !link_accept_now;
      t.record_id = int'(order_axi_burst_id);
      expect_write(t);
      if (t.rejected) seen_rejected++;
      check_write_record(t);
      wr_record_busy[t.record_id] = 1;
      wr_record_free_at[t.record_id] = -1;
      write_by_record[t.record_id] = t;
      writes.push_back(t);
      if (t.atomic_data) begin
        atomic_rd_pending.push_back(t);
      end
      release_write_record(t);
    end else begin
      rim_check::check(!axi_order_burst_valid, "write record without an AW handshake");
    end

    // W beats
    // The last beat of every burst is reported to its write record
    if (s_axi_wvalid && s_axi_wready) begin
      w_presenting = 0;
      w_beat++;
      if (w_beat == int'(w_queue[0].len) + 1) begin
        write_txn t;
        t = w_queue.pop_front();
        w_beat = 0;
        rim_check::check(
            axi_order_burst_wlast_valid && int'(axi_order_burst_wlast_id) == t.record_id, $sformatf(
            "AW %0d: last W beat not reported to record %0d", t.serial, t.record_id));
        t.w_done = 1;
        release_write_record(t);
      end else begin
        rim_check::check(!axi_order_burst_wlast_valid, "last-beat report on another beat");
      end
    end else begin
      rim_check::check(!axi_order_burst_wlast_valid, "last-beat report without a W beat");
    end

    // AR and read records
    if (s_axi_arvalid && s_axi_arready) begin
      read_txn t;
      t = ar_queue.pop_front();
      ar_presenting = 0;
      t.accept_cycle = edge_cycle;
      t.rejected = !link_accept_now;
      t.record_id = int'(rd_axi_burst_id);
      expect_read(t);
      rim_check::check(axi_rd_burst_valid && !axi_rd_burst.atomic, $sformatf(
                       "AR %0d accepted without its read record", t.serial));
      rim_check::check(
          axi_rd_burst.id == t.id && axi_rd_burst.addr == t.addr
                       && axi_rd_burst.len == t.len && axi_rd_burst.size == t.size
                       && axi_rd_burst.burst == axi_burst_e'(t.burst)
                       && int'(axi_rd_burst.pieces) == t.lines.size()
                       && axi_rd_burst.error == (t.violation || t.rejected),
          $sformatf(
          "AR %0d read record pieces %0d error %0d, expected %0d %0d",
          t.serial,
          axi_rd_burst.pieces,
          axi_rd_burst.error,
          t.lines.size(),
          t.violation || t.rejected
          ));
      rd_record_busy[t.record_id] = 1;
      rd_record_free_at[t.record_id] = (t.lines.size() == 0) ? cycle + longint'(rng.below(10)) : -1;
      read_by_record[t.record_id] = t;
      reads.push_back(t);
      if (t.lines.size() > 0) begin
        read_order_by_id[int'(t.id)].push_back(t);
      end
    end else if (axi_rd_burst_valid) begin
      write_txn t;
      rim_check::check(axi_rd_burst.atomic, "read record of an AR without an AR handshake");
      if (atomic_rd_pending.size() == 0) begin
        rim_check::check(0, "atomic read record without a pending atomic");
      end else begin
        bit error;
        t = atomic_rd_pending.pop_front();
        error = t.drop || (t.wlast_beat == 0) || t.answered;
        rim_check::check(
            axi_rd_burst.id == t.id && axi_rd_burst.addr == t.addr
                         && axi_rd_burst.len == 0
                         && axi_rd_burst.size == returned_size(
            t
            ) && axi_rd_burst.burst == AXI_BURST_INCR &&
                int'(axi_rd_burst.pieces) == (error ? 0 : 1) && axi_rd_burst.error == error,
            $sformatf("atomic AW %0d read record mismatch", t.serial));
        t.rd_record_seen = 1;
        t.rd_record_id   = int'(rd_axi_burst_id);
        if (error) seen_atomic_record_error++;
        rd_record_busy[t.rd_record_id] = 1;
        rd_record_free_at[t.rd_record_id] = error ? cycle + 3 : -1;
        release_write_record(t);
      end
    end

    // Read pieces
    if (axi_trk_rd_valid && trk_axi_rd_ready) begin
      read_txn t;
      if (!read_by_record.exists(int'(axi_trk_rd_piece.burst))) begin
        rim_check::check(0, $sformatf("read piece of unknown record %0d", axi_trk_rd_piece.burst));
      end else begin
        t = read_by_record[int'(axi_trk_rd_piece.burst)];
        if (t.received >= t.lines.size()) begin
          rim_check::check(0, $sformatf(
                           "AR %0d: piece beyond its %0d lines", t.serial, t.lines.size()));
        end else begin
          rim_check::check(
              axi_trk_rd_piece.line_addr == t.lines[t.received]
                           && int'(axi_trk_rd_piece.piece) == t.received
                           && axi_trk_rd_piece.id == t.id
                           && axi_trk_rd_piece.stream == stream_t'(t.user.stream),
              $sformatf(
              "AR %0d piece %0d line %0h index %0d, expected line %0h",
              t.serial,
              t.received,
              axi_trk_rd_piece.line_addr,
              axi_trk_rd_piece.piece,
              t.lines[t.received]
              ));
          if (t.received == 0) begin
            read_first_piece(t, edge_cycle);
          end else begin
            rim_check::check(last_read == t, $sformatf("AR %0d: pieces not contiguous", t.serial));
          end
          t.received++;
          last_read = t;
          if (t.received == t.lines.size()) begin
            rd_record_free_at[t.record_id] = cycle + longint'(rng.below(20));
          end
        end
      end
    end

    // Write pieces
    if (axi_trk_wr_valid && trk_axi_wr_ready) begin
      write_piece(edge_cycle);
    end

    // Cuts
    if (axi_order_burst_cut_valid) begin
      if (!write_by_record.exists(int'(axi_order_burst_cut_id))) begin
        rim_check::check(0, "cut of an unknown record");
      end else begin
        write_txn t;
        t = write_by_record[int'(axi_order_burst_cut_id)];
        rim_check::check(!t.answered, $sformatf(
                         "AW %0d cut after the link reset answered it", t.serial));
        rim_check::check(
            !t.cut_seen && t.cut == int'(axi_order_burst_cut_pieces), $sformatf(
            "AW %0d cut %0d pieces, expected %0d", t.serial, axi_order_burst_cut_pieces, t.cut));
        t.cut_seen = 1;
        seen_cut++;
        release_write_record(t);
      end
    end

    // Link reset
    if (link_reset) begin
      answer_at_link_reset();
    end

    // Read record cuts
    if (axi_rd_cut_valid) begin
      read_record_cut();
    end else begin
      foreach (reads[index]) begin
        rim_check::check(
            !reads[index].cut_expected || reads[index].cut_seen || cycle < reset_cycle + 64,
            $sformatf("AR %0d: no record cut after the link reset", reads[index].serial));
      end
    end

    // Error events
    if (axi_ras_error.valid) begin
      bit found;
      found = 0;
      foreach (events_expected[index]) begin
        if (events_expected[index].stream == axi_ras_error.stream
            && events_expected[index].line_addr == axi_ras_error.line_addr) begin
          events_expected.delete(index);
          found = 1;
          break;
        end
      end
      seen_events++;
      rim_check::check(found && axi_ras_error.code == ERR_AXI_PROTOCOL && axi_ras_error.idx == '0,
                       $sformatf(
                       "unexpected error event stream %0d line %0h",
                       axi_ras_error.stream,
                       axi_ras_error.line_addr
                       ));
    end
  endtask

  // Apply the link reset to the expectations
  // Every burst that is not finished is answered by the reset. Its pieces
  // that have not left stay out, its reads come back as one record cut from
  // the first piece not taken, and an atomic that returns data and lost its
  // piece gets a cut of its read record.
  function automatic void answer_at_link_reset();
    reset_cycle = cycle;
    foreach (writes[index]) begin
      write_txn t;
      t = writes[index];
      if (t.answered) continue;
      if (t.w_done && t.received == t.pieces.size() && (t.cut == 0 || t.cut_seen)) continue;
      t.answered = 1;
      while (t.pieces.size() > t.received) begin
        void'(t.pieces.pop_back());
      end
      if (!t.cut_seen) begin
        t.cut = 0;
      end
      if (t.atomic_data && t.rd_record_seen && t.received == 0
          && !(t.drop || (t.wlast_beat == 0))) begin
        t.rd_cut_expected = 1;
      end
    end
    foreach (reads[index]) begin
      read_txn t;
      int key;
      t = reads[index];
      if (t.received == t.lines.size()) continue;
      t.answered = 1;
      t.cut_expected = 1;
      t.cut_piece = t.received;
      while (t.lines.size() > t.received) begin
        void'(t.lines.pop_back());
      end
      key = int'(t.id);
      for (int position = 0; position < read_order_by_id[key].size(); position++) begin
        if (read_order_by_id[key][position] == t) begin
          read_order_by_id[key].delete(position);
          break;
        end
      end
    end
  endfunction

  // Match a read record cut with its expectation
  function automatic void read_record_cut();
    int record;
    record = int'(axi_rd_cut_rec);
    foreach (reads[index]) begin
      read_txn t;
      t = reads[index];
      if (t.record_id == record && t.cut_expected && !t.cut_seen) begin
        rim_check::check(
            int'(axi_rd_cut_piece) == t.cut_piece, $sformatf(
            "AR %0d cut at piece %0d, expected %0d", t.serial, axi_rd_cut_piece, t.cut_piece));
        t.cut_seen = 1;
        seen_read_cut++;
        rd_record_free_at[t.record_id] = cycle + longint'(rng.below(20));
        return;
      end
    end
    foreach (writes[index]) begin
      write_txn t;
      t = writes[index];
      if (t.rd_record_id == record && t.rd_cut_expected && !t.rd_cut_seen) begin
        rim_check::check(axi_rd_cut_piece == '0, $sformatf(
                         "atomic AW %0d cut at piece %0d", t.serial, axi_rd_cut_piece));
        t.rd_cut_seen = 1;
        seen_atomic_cut++;
        rd_record_free_at[t.rd_record_id] = cycle + longint'(rng.below(20));
        release_write_record(t);
        return;
      end
    end
    rim_check::check(0, $sformatf("unexpected cut of read record %0d", record));
  endfunction

  // Check the order rules at the first piece of a read
  function automatic void read_first_piece(read_txn t, longint edge_cycle);
    int key;
    t.first_piece_cycle = edge_cycle;
    rd_first_latency.push_back(edge_cycle - t.accept_cycle);
    foreach (writes[index]) begin
      if (writes[index].user.stream == t.user.stream && writes[index].accept_cycle <= t.accept_cycle
          && writes[index].last_piece_cycle > t.accept_cycle) begin
        seen_held_read++;
        break;
      end
    end

    // Every earlier AW of the stream has handed over its pieces
    foreach (writes[index]) begin
      write_txn w;
      w = writes[index];
      if (w.user.stream == t.user.stream && w.accept_cycle <= t.accept_cycle) begin
        rim_check::check(w.received == w.pieces.size(), $sformatf(
                         "AR %0d split while AW %0d of stream %0d has %0d of %0d pieces out",
                         t.serial,
                         w.serial,
                         t.user.stream,
                         w.received,
                         w.pieces.size()
                         ));
      end
    end

    // Reads of one ARID start in acceptance order
    key = int'(t.id);
    if (read_order_by_id[key].size() > 0) begin
      rim_check::check(read_order_by_id[key][0] == t, $sformatf(
                       "AR %0d split ahead of an earlier AR with ID %0h", t.serial, t.id));
    end
    for (int index = 0; index < read_order_by_id[key].size(); index++) begin
      if (read_order_by_id[key][index] == t) begin
        read_order_by_id[key].delete(index);
        break;
      end
    end
  endfunction

  // Check a write piece against its burst
  function automatic void write_piece(longint edge_cycle);
    write_txn        t;
    expected_piece_t expected;
    write_txn        oldest;

    wr_piece_cycles.push_back(edge_cycle);
    if (!write_by_record.exists(int'(axi_trk_wr_piece.burst))) begin
      rim_check::check(0, $sformatf("write piece of unknown record %0d", axi_trk_wr_piece.burst));
      return;
    end
    t = write_by_record[int'(axi_trk_wr_piece.burst)];

    // Pieces leave in AW order
    oldest = null;
    foreach (writes[index]) begin
      if (writes[index].received < writes[index].pieces.size()) begin
        oldest = writes[index];
        break;
      end
    end
    rim_check::check(oldest == t, $sformatf("AW %0d piece ahead of an earlier burst", t.serial));

    // Every earlier AR of the stream has handed over its pieces
    // An AR accepted in the same cycle as the AW is the later of the two.
    if (t.received == 0) begin
      foreach (reads[index]) begin
        read_txn r;
        r = reads[index];
        if (r.user.stream == t.user.stream && r.accept_cycle < t.accept_cycle) begin
          rim_check::check(r.received == r.lines.size(), $sformatf(
                           "AW %0d piece ahead of AR %0d of stream %0d, which has %0d of %0d out",
                           t.serial,
                           r.serial,
                           t.user.stream,
                           r.received,
                           r.lines.size()
                           ));
        end
      end
    end

    if (t.received >= t.pieces.size()) begin
      rim_check::check(0, $sformatf(
                       "AW %0d: more pieces than the %0d expected", t.serial, t.pieces.size()));
      return;
    end
    expected = t.pieces[t.received];
    case (expected.kind)
      KIND_WRITE_FULL: seen_full++;
      KIND_WRITE_PARTIAL: seen_partial++;
      default: seen_atomic++;
    endcase
    if (expected.poison != 0) seen_poison++;
    rim_check::check(
        axi_trk_wr_piece.line_addr == expected.line_addr
                     && axi_trk_wr_piece.kind == expected.kind
                     && axi_lbuf_piece_data.byte_mask == expected.mask
                     && axi_lbuf_piece_data.poison == expected.poison
                     && axi_lbuf_piece_data.data == expected.data,
        $sformatf(
        {
          "AW %0d piece %0d: line %0h kind %0d mask %0h poison %0h, ",
          "expected line %0h kind %0d mask %0h poison %0h%s"
        },
        t.serial,
        t.received,
        axi_trk_wr_piece.line_addr,
        axi_trk_wr_piece.kind,
        axi_lbuf_piece_data.byte_mask,
        axi_lbuf_piece_data.poison,
        expected.line_addr,
        expected.kind,
        expected.mask,
        expected.poison,
        (axi_lbuf_piece_data.data == expected.data) ? "" : " (data differs)"
        ));
    rim_check::check(axi_trk_wr_piece.order_class == expected_order_class(t.user
                     ) && axi_trk_wr_piece.stream == stream_t'(t.user.stream) &&
                         axi_trk_wr_piece.id == t.id &&
                         int'(axi_trk_wr_piece.rd_burst) == (t.atomic_data ? t.rd_record_id : 0),
                     $sformatf(
                     "AW %0d piece %0d: class, stream, ID or read record wrong",
                     t.serial,
                     t.received
                     ));

    // Atomic operands
    if (t.atop != 0) begin
      int window;
      operand_data_t operand;
      window  = int'(((t.addr / 32) * 32) % BusBytes);
      operand = t.data[0][window*8+:OperandWidth];
      rim_check::check(
          axi_atom_operand.atop == t.atop && axi_atom_operand.size == t.size
                       && axi_atom_operand.offset == t.addr[LineOffsetWidth-1:0]
                       && axi_atom_operand.data == operand
                       && axi_atom_operand.poison == t.poison[0][window/8+:OperandBytes/8],
          $sformatf("AW %0d: atomic operands wrong", t.serial));
    end
    if (t.received == 0) begin
      t.first_piece_cycle = edge_cycle;
    end
    t.received++;
    t.last_piece_cycle = edge_cycle;
    if (t.atomic_data) begin
      rd_record_free_at[t.rd_record_id] = cycle + longint'(rng.below(20));
    end
    release_write_record(t);
  endfunction

  // One cycle of the environment
  // The environment runs in one process, so its tasks are expanded once.
  // Tests wait for it with step_cycle.
  initial begin
    forever begin
      @(negedge clk);
      if (!in_reset) begin
        drive();
        #1;
        sample ();
      end
    end
  end

  task automatic step_cycle();
    @(negedge clk);
    #2;
  endtask

  // Everything sent has been answered
  function automatic bit all_done();
    if (aw_queue.size() > 0 || w_queue.size() > 0 || ar_queue.size() > 0) return 0;
    foreach (writes[index]) begin
      write_txn t;
      t = writes[index];
      if (t.received < t.pieces.size()) return 0;
      if (t.cut != 0 && !t.cut_seen) return 0;
      if (t.atomic_data && !t.rd_record_seen) return 0;
      if (t.rd_cut_expected && !t.rd_cut_seen) return 0;
    end
    foreach (reads[index]) begin
      if (reads[index].received < reads[index].lines.size()) return 0;
      if (reads[index].cut_expected && !reads[index].cut_seen) return 0;
    end
    return 1;
  endfunction

  // Run until every transaction is answered
  task automatic drain(string name);
    longint start;
    start = cycle;
    while (!all_done() && cycle - start < DoneTimeout) begin
      step_cycle();
    end
    repeat (8) step_cycle();
    rim_check::check(all_done(), $sformatf("%s: transactions left unanswered", name));
    rim_check::check(events_expected.size() == 0, $sformatf(
                     "%s: %0d expected error events missing", name, events_expected.size()));
    $display("%s: %0d writes, %0d reads done at cycle %0d", name, writes.size(), reads.size(),
             cycle);
    writes.delete();
    reads.delete();
    events_expected.delete();
  endtask

  // Set the default rates
  task automatic set_rates(int unsigned manager, int unsigned neighbour);
    aw_rate = manager;
    w_rate = manager;
    ar_rate = manager;
    trk_wr_rate = neighbour;
    trk_rd_rate = neighbour;
    order_rate = neighbour;
    rd_rate = neighbour;
    reject_rate = 0;
    closed_rate = 0;
    stray_rate = 5;
    w_paused = 0;
  endtask

  // Clear the environment for a reset
  task automatic clear_environment();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    writes.delete();
    reads.delete();
    write_by_record.delete();
    read_by_record.delete();
    atomic_rd_pending.delete();
    read_order_by_id.delete();
    events_expected.delete();
    aw_presenting = 0;
    w_presenting = 0;
    ar_presenting = 0;
    w_beat = 0;
    last_read = null;
    for (int index = 0; index < NumWriteBursts; index++) begin
      wr_record_busy[index] = 0;
      wr_record_free_at[index] = -1;
    end
    for (int index = 0; index < NumReadBursts; index++) begin
      rd_record_busy[index] = 0;
      rd_record_free_at[index] = -1;
    end
  endtask

  // Hold the design in reset and check that every port is quiet
  // The reset is taken between the environment's samples, so no handshake
  // is left half recorded.
  task automatic assert_reset(int unsigned length);
    @(posedge clk);
    #1;
    in_reset = 1;
    rst_n <= 1'b0;
    s_axi_awvalid <= 1'b0;
    s_axi_wvalid <= 1'b0;
    s_axi_arvalid <= 1'b0;
    trk_axi_wr_ready <= 1'b0;
    trk_axi_rd_ready <= 1'b0;
    order_axi_burst_ready <= 1'b0;
    rd_axi_burst_ready <= 1'b0;
    link_axi_accept <= 1'b1;
    link_axi_reject <= 1'b0;
    link_reset <= 1'b0;
    link_reset_request = 0;
    clear_environment();
    repeat (length) begin
      @(negedge clk);
      #1;
      rim_check::check(
          !s_axi_awready && !s_axi_wready && !s_axi_arready
                       && !axi_trk_wr_valid && !axi_trk_rd_valid && !axi_order_burst_valid
                       && !axi_rd_burst_valid && !axi_ras_error.valid,
          "a port is active during reset");
    end
  endtask

  // Release the reset with whatever waits driven for the first cycle after it
  task automatic release_reset();
    @(posedge clk);
    #1;
    rst_n <= 1'b1;
    in_reset = 0;
    step_cycle();
  endtask

  // Random traffic of every kind
  task automatic random_traffic(string name, int unsigned count, int unsigned violation_percent);
    $display("%s: %0d transactions", name, count);
    for (int index = 0; index < count; index++) begin
      if (rng.chance(35)) begin
        int shape;
        shape = rng.chance(violation_percent) ? 4 : int'(rng.below(4));
        send_read(make_read(shape));
      end else begin
        int shape;
        int wlast_mode;
        shape = rng.chance(violation_percent) ? 6 : int'(rng.below(6));
        wlast_mode = rng.chance(violation_percent / 2) ? 1 + int'(rng.below(2)) : 0;
        send_write(make_write(shape, wlast_mode));
      end
    end
    drain(name);
  endtask

  // Unloaded read reaches the tracker one cycle after its handshake
  task automatic test_read_latency();
    read_txn t;
    set_rates(100, 100);
    for (int index = 0; index < 8; index++) begin
      t = make_read((index % 2 == 0) ? 0 : 2);
      t.user.stream = 6'(10 + index % 4);
      send_read(t);
      drain("test_read_latency");
      rim_check::check(rd_first_latency.size() > 0 && rd_first_latency[$] == 1, $sformatf(
                       "test_read_latency: first piece %0d cycles after AR",
                       rd_first_latency.size() > 0 ? rd_first_latency[$] : -1
                       ));
    end
    $display("test_read_latency: unloaded AR to read piece in %0d cycle", rd_first_latency[$]);
  endtask

  // Full rate on a 4 KB burst and on single-line bursts
  task automatic test_full_rate();
    write_txn t;
    longint   first;
    longint   gap;
    longint   worst;
    set_rates(100, 100);

    // One 4 KB burst
    t = make_write(0, 0);
    t.addr = pick_page();
    t.len = axi_len_t'(64 * BeatsPerLine - 1);
    t.data.delete();
    t.strb.delete();
    t.last.delete();
    t.poison.delete();
    fill_beats(t, 0);
    wr_piece_cycles.delete();
    send_write(t);
    drain("test_full_rate 4 KB");
    worst = 0;
    for (int index = 1; index < wr_piece_cycles.size(); index++) begin
      gap = wr_piece_cycles[index] - wr_piece_cycles[index-1];
      if (gap > worst) worst = gap;
    end
    rim_check::check(wr_piece_cycles.size() == 64 && worst == BeatsPerLine, $sformatf(
                     "test_full_rate: 4 KB burst gave %0d pieces, worst gap %0d cycles",
                     wr_piece_cycles.size(),
                     worst
                     ));
    $display("test_full_rate: 4 KB burst, 64 pieces in %0d cycles",
             wr_piece_cycles[$] - wr_piece_cycles[0] + 1);

    // Back-to-back single-line bursts
    wr_piece_cycles.delete();
    for (int index = 0; index < 32; index++) begin
      t = make_write(0, 0);
      t.addr = pick_page();
      t.len = axi_len_t'(BeatsPerLine - 1);
      t.data.delete();
      t.strb.delete();
      t.last.delete();
      t.poison.delete();
      fill_beats(t, 0);
      send_write(t);
    end
    drain("test_full_rate single lines");
    first = wr_piece_cycles[0];
    rim_check::check(
        wr_piece_cycles[$] - first == longint'(31 * BeatsPerLine), $sformatf(
        "test_full_rate: 32 single-line bursts took %0d cycles", wr_piece_cycles[$] - first + 1));
    $display("test_full_rate: 32 single-line bursts in %0d cycles", wr_piece_cycles[$] - first + 1);
  endtask

  // Reads held behind writes of their stream, and behind reads of their ID
  task automatic test_held_read_same_arid();
    write_txn w;
    read_txn  held;
    read_txn  same_id;
    read_txn  other;
    int       wait_cycles;
    set_rates(100, 100);
    w_paused = 1;

    w = make_write(0, 0);
    w.user.stream = 6'd1;
    send_write(w);
    repeat (4) step_cycle();

    held = make_read(0);
    held.user.stream = 6'd1;
    held.id = 8'h21;
    send_read(held);
    same_id = make_read(0);
    same_id.user.stream = 6'd2;
    same_id.id = 8'h21;
    send_read(same_id);
    other = make_read(0);
    other.user.stream = 6'd2;
    other.id = 8'h22;
    send_read(other);

    // Reads of other IDs go on while W is held back
    wait_cycles = 0;
    while (other.received < other.lines.size() || other.lines.size() == 0) begin
      step_cycle();
      wait_cycles++;
      if (wait_cycles > 200) break;
    end
    rim_check::check(other.lines.size() > 0 && other.received == other.lines.size(),
                     "test_held_read_same_arid: read of another stream and ID was blocked");
    rim_check::check(held.received == 0 && same_id.received == 0,
                     "test_held_read_same_arid: a held read was split before its write");
    w_paused = 0;
    drain("test_held_read_same_arid");
    rim_check::check(held.first_piece_cycle < same_id.first_piece_cycle,
                     "test_held_read_same_arid: reads of one ARID split out of order");
  endtask

  // A held read keeps its place ahead of a later write of its stream
  task automatic test_held_read_later_write();
    write_txn first;
    write_txn later;
    write_txn other_write;
    read_txn  held;
    read_txn  other;
    int       wait_cycles;
    set_rates(100, 100);
    w_paused = 1;

    // Hold the read behind a write whose beats wait
    first = make_write(0, 0);
    first.user.stream = 6'd3;
    send_write(first);
    repeat (4) step_cycle();
    held = make_read(0);
    held.user.stream = 6'd3;
    held.addr = first.addr;
    held.len = axi_len_t'(BeatsPerLine - 1);
    send_read(held);
    repeat (4) step_cycle();

    // Send a later write to the read's line, then traffic of another stream
    later = make_write(0, 0);
    later.user.stream = 6'd3;
    later.addr = held.addr;
    later.len = axi_len_t'(BeatsPerLine - 1);
    later.data.delete();
    later.strb.delete();
    later.poison.delete();
    later.last.delete();
    fill_beats(later, 0);
    send_write(later);
    other_write = make_write(0, 0);
    other_write.user.stream = 6'd4;
    send_write(other_write);
    other = make_read(0);
    other.user.stream = 6'd4;
    other.id = held.id + 8'd1;
    send_read(other);

    // Reads of another stream go on while W waits
    wait_cycles = 0;
    while (other.received < other.lines.size() || other.lines.size() == 0) begin
      step_cycle();
      wait_cycles++;
      if (wait_cycles > 200) break;
    end
    rim_check::check(other.lines.size() > 0 && other.received == other.lines.size(),
                     "test_held_read_later_write: read of another stream was blocked");
    rim_check::check(held.received == 0,
                     "test_held_read_later_write: the read was split before its earlier write");

    // Let the beats go and hold the tracker's read side back a while
    w_paused = 0;
    trk_rd_rate = 20;
    drain("test_held_read_later_write");
    rim_check::check(first.last_piece_cycle < held.first_piece_cycle,
                     "test_held_read_later_write: read split before the earlier write");
    rim_check::check(held.first_piece_cycle < later.first_piece_cycle,
                     "test_held_read_later_write: later write split before the held read");
  endtask

  // WRAP bursts that start inside a line and come back to it
  task automatic test_wrap_revisit();
    set_rates(90, 90);
    for (int index = 0; index < 16; index++) begin
      write_txn w;
      read_txn  r;
      int       size;
      int       beats;
      int       span;
      size  = int'(rng.below(BusSizeLog < 6 ? BusSizeLog + 1 : 6));
      beats = 2 << rng.below(4);
      while ((beats << size) <= LineBytes) begin
        size++;
        if (size == LineOffsetWidth) begin
          size  = 0;
          beats = 16;
        end
      end
      span = beats << size;
      w = make_write(2, (index % 4 == 3) ? 1 : 0);
      w.size = axi_size_t'(size);
      w.len = axi_len_t'(beats - 1);
      w.addr = pick_page() + addr_t'(rng.below(4096 / span) * span);
      w.addr = w.addr + addr_t'((1 + rng.below(LineBytes / (1 << size) - 1)) << size);
      w.data.delete();
      w.strb.delete();
      w.last.delete();
      w.poison.delete();
      fill_beats(w, (index % 4 == 3) ? 1 : 0);
      send_write(w);
      r = make_read(2);
      r.size = w.size;
      r.len = w.len;
      r.addr = w.addr;
      send_read(r);
    end
    drain("test_wrap_revisit");

    // Four 32-byte beats from the second word of a 128-byte aligned line
    // The read visits L0, L1 and L0 again, and the return is a third piece.
    begin
      read_txn    r;
      line_addr_t start;
      r = make_read(2);
      r.size = axi_size_t'(5);
      r.len = axi_len_t'(3);
      r.addr = pick_page() + addr_t'(rng.below(4096 / 128) * 128 + 32);
      start = line_addr_t'(r.addr >> LineOffsetWidth);
      send_read(r);
      drain("test_wrap_revisit: return to the start line");
      rim_check::check(
          r.lines.size() == 3 && r.received == 3 && r.lines[0] == start
          && r.lines[1] == start + 1 && r.lines[2] == start,
          $sformatf("test_wrap_revisit: WRAP read from L0 + 32 gave %0d pieces", r.received));
    end
  endtask

  // Bursts that end exactly at a page boundary, or one beat beyond it
  task automatic test_page_boundary();
    set_rates(100, 100);
    for (int size = 0; size <= BusSizeLog; size++) begin
      for (int variant = 0; variant < 6; variant++) begin
        write_txn w;
        read_txn  r;
        int       beats;
        int       bytes;
        addr_t    start;
        bytes = 1 << size;
        beats = 1 + int'(rng.below((4096 / bytes) < 256 ? 4096 / bytes : 256));
        start = pick_page() + addr_t'(4096 - beats * bytes);
        if (variant >= 2) start = start + addr_t'(bytes);
        if (variant >= 4) start = start + addr_t'(rng.below(bytes)) - addr_t'(bytes);
        w = make_write(1, 0);
        w.size = axi_size_t'(size);
        w.len = axi_len_t'(beats - 1);
        w.addr = start;
        w.data.delete();
        w.strb.delete();
        w.last.delete();
        w.poison.delete();
        fill_beats(w, 0);
        send_write(w);
        r = make_read(1);
        r.size = axi_size_t'(size);
        r.len = axi_len_t'(beats - 1);
        r.addr = start;
        send_read(r);
      end
    end
    drain("test_page_boundary");
  endtask

  // Violations on every channel and WLAST errors
  task automatic test_violations();
    set_rates(80, 80);
    for (int index = 0; index < 60; index++) begin
      if (rng.chance(30)) begin
        send_read(make_read(4));
      end else if (rng.chance(50)) begin
        send_write(make_write(6, 0));
      end else begin
        send_write(make_write(int'(rng.below(6)), 1 + int'(rng.below(2))));
      end
    end
    drain("test_violations");
  endtask

  // Link held down, and link closed
  task automatic test_link_states();
    set_rates(80, 80);
    reject_rate = 50;
    closed_rate = 20;
    for (int index = 0; index < 80; index++) begin
      if (rng.chance(35)) begin
        send_read(make_read(int'(rng.below(5))));
      end else begin
        send_write(make_write(int'(rng.below(7)), rng.chance(5) ? 2 : 0));
      end
    end
    drain("test_link_states");
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_mid_traffic();
    set_rates(70, 60);
    for (int index = 0; index < 60; index++) begin
      if (rng.chance(35)) begin
        send_read(make_read(int'(rng.below(4))));
      end else begin
        send_write(make_write(int'(rng.below(6)), 0));
      end
    end
    repeat (40 + rng.below(40)) step_cycle();
    $display("test_reset_mid_traffic: reset at cycle %0d", cycle);
    assert_reset(3);

    // AW, W and AR wait at the port as the reset ends
    send_write(make_write(0, 0));
    send_read(make_read(0));
    aw_rate = 100;
    w_rate  = 100;
    ar_rate = 100;
    release_reset();
    rim_check::check(!aw_presenting || aw_queue.size() == 1,
                     "test_reset_mid_traffic: AW accepted in the first cycle after reset");
    drain("test_reset_mid_traffic");
  endtask

  // Full-line write of one stream over several lines
  function automatic write_txn make_line_write(int stream, int lines);
    write_txn t;
    t = new();
    t.serial = serial_count++;
    t.id = axi_id_t'(stream % 4);
    t.user = '0;
    t.user.stream = 6'(stream);
    t.atop = '0;
    t.size = axi_size_t'(BusSizeLog);
    t.burst = AXI_BURST_INCR;
    t.addr = pick_page();
    t.len = axi_len_t'(lines * BeatsPerLine - 1);
    fill_beats(t, 0);
    return t;
  endfunction

  // Full-line read of one stream over several lines
  function automatic read_txn make_line_read(int stream, int lines);
    read_txn t;
    t = new();
    t.serial = serial_count++;
    t.id = axi_id_t'(4 + stream % 2);
    t.user = '0;
    t.user.stream = 6'(stream);
    t.size = axi_size_t'(BusSizeLog);
    t.burst = AXI_BURST_INCR;
    t.addr = pick_page();
    t.len = axi_len_t'(lines * BeatsPerLine - 1);
    return t;
  endfunction

  // AtomicLoad of eight bytes
  function automatic write_txn make_atomic_load(int stream);
    write_txn t;
    t = make_write(4, 0);
    t.atop = 6'b100000;
    t.size = axi_size_t'(3);
    t.addr = (t.addr >> 3) << 3;
    t.burst = AXI_BURST_INCR;
    t.len = '0;
    t.user.stream = 6'(stream);
    t.data.delete();
    t.strb.delete();
    t.last.delete();
    t.poison.delete();
    fill_beats(t, 0);
    return t;
  endfunction

  // Write and read bursts split across a link reset
  // The write stops part way with pieces waiting for the tracker, the read
  // stops part way for lack of trackers, a second read waits behind the
  // write, and an AtomicLoad waits for its W beat. After the reset the link
  // is up again while the write's W beats are still held back.
  task automatic test_link_reset_split();
    write_txn write_burst;
    write_txn atomic_load;
    read_txn  read_burst;
    read_txn  held_read;
    read_txn  later_read;
    longint   start;

    set_rates(100, 100);
    write_burst = make_line_write(4, 16);
    atomic_load = make_atomic_load(5);
    read_burst  = make_line_read(6, 16);
    held_read   = make_line_read(4, 2);

    // Start the write and stop it half way
    send_write(write_burst);
    send_write(atomic_load);
    start = cycle;
    while (w_beat < 6 * BeatsPerLine && cycle - start < 200) step_cycle();
    trk_wr_rate = 0;
    w_paused = 1;
    repeat (6) step_cycle();
    $display("test_link_reset_split: write has %0d of %0d pieces out, beat %0d",
             write_burst.received, write_burst.pieces.size(), w_beat);

    // Start the read and stop it for lack of trackers
    trk_rd_rate = 100;
    send_read(read_burst);
    start = cycle;
    while (read_burst.received < 3 && cycle - start < 200) step_cycle();
    trk_rd_rate = 0;
    send_read(held_read);
    repeat (6) step_cycle();
    $display("test_link_reset_split: read has %0d of %0d pieces out", read_burst.received,
             read_burst.lines.size());

    // Drain, reset and bring the link up again
    closed_rate = 100;
    repeat (4) step_cycle();
    link_reset_request = 1;
    step_cycle();
    $display("test_link_reset_split: link reset at cycle %0d", cycle);
    repeat (4) step_cycle();
    closed_rate = 0;
    trk_wr_rate = 100;
    trk_rd_rate = 100;

    // A read of the write's stream is not held for the answered write
    later_read  = make_line_read(4, 1);
    send_read(later_read);
    start = cycle;
    while (later_read.received == 0 && cycle - start < 100) step_cycle();
    rim_check::check(later_read.received == 1 && !write_burst.w_done,
                     "test_link_reset_split: read after the reset waited for the answered write");
    rim_check::check(
        write_burst.answered && read_burst.cut_seen && held_read.cut_seen
                     && held_read.cut_piece == 0 && read_burst.cut_piece == read_burst.received,
        "test_link_reset_split: bursts not answered at the reset");

    // Let the rest of the W beats go, and new traffic after them
    w_paused = 0;
    send_write(make_line_write(4, 2));
    send_read(make_line_read(6, 2));
    drain("test_link_reset_split");
    rim_check::check(atomic_load.rd_record_seen, "test_link_reset_split: atomic read record lost");

    // An AtomicLoad whose piece waits for its tracker at the reset
    trk_wr_rate = 0;
    atomic_load = make_atomic_load(7);
    send_write(atomic_load);
    start = cycle;
    while (!atomic_load.w_done && cycle - start < 100) step_cycle();
    repeat (4) step_cycle();
    closed_rate = 100;
    link_reset_request = 1;
    step_cycle();
    repeat (4) step_cycle();
    closed_rate = 0;
    trk_wr_rate = 100;
    rim_check::check(atomic_load.rd_cut_expected && atomic_load.rd_cut_seen,
                     "test_link_reset_split: stalled atomic's read record not cut");
    drain("test_link_reset_split atomic");
  endtask

  // Name what is still unanswered
  function automatic void dump_unanswered(string name);
    if (all_done()) return;
    $display("%s: queues aw %0d w %0d ar %0d, W beat %0d", name, aw_queue.size(), w_queue.size(),
             ar_queue.size(), w_beat);
    foreach (writes[index]) begin
      write_txn t;
      t = writes[index];
      if (t.received < t.pieces.size() || (t.cut != 0 && !t.cut_seen)
          || (t.atomic_data && !t.rd_record_seen) || (t.rd_cut_expected && !t.rd_cut_seen)) begin
        $display(
            "%s: AW %0d pieces %0d of %0d, cut %0d seen %0d, atomic %0d record %0d cut %0d %0d",
            name, t.serial, t.received, t.pieces.size(), t.cut, t.cut_seen, t.atomic_data,
            t.rd_record_seen, t.rd_cut_expected, t.rd_cut_seen);
      end
    end
    foreach (reads[index]) begin
      read_txn t;
      t = reads[index];
      if (t.received < t.lines.size() || (t.cut_expected && !t.cut_seen)) begin
        $display("%s: AR %0d stream %0d id %0d pieces %0d of %0d, cut %0d seen %0d", name, t.serial,
                 t.user.stream, t.id, t.received, t.lines.size(), t.cut_expected, t.cut_seen);
      end
    end
  endfunction

  // Random traffic with link resets at random points
  // The link takes no AW or AR for a few cycles around each reset, as it does
  // during a drain.
  task automatic test_random_link_resets(int unsigned count);
    longint start;
    int unsigned resets;
    $display("test_random_link_resets: %0d transactions", count);
    set_rates(70, 50);
    for (int index = 0; index < count; index++) begin
      if (rng.chance(35)) begin
        send_read(make_read(int'(rng.below(4))));
      end else begin
        send_write(make_write(int'(rng.below(6)), 0));
      end
    end
    resets = 0;
    start  = cycle;
    while (!all_done() && cycle - start < DoneTimeout) begin
      if (rng.chance(2)) begin
        closed_rate = 100;
        repeat (1 + rng.below(4)) step_cycle();
        link_reset_request = 1;
        step_cycle();
        resets++;
        repeat (1 + rng.below(4)) step_cycle();
        closed_rate = 0;
      end
      step_cycle();
    end
    $display("test_random_link_resets: %0d link resets, %0d read and %0d atomic record cuts",
             resets, seen_read_cut, seen_atomic_cut);
    rim_check::check(resets > 10, "test_random_link_resets: too few link resets");
    dump_unanswered("test_random_link_resets");
    drain("test_random_link_resets");
  endtask

  // Test sequence
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng = new(64'(seed));
    $display("tb_rim_axi_in: %s build, seed %0d", IsLarge ? "Large" : "Small", seed);

    rst_n = 1'b0;
    in_reset = 1;
    serial_count = 0;
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_arvalid = 1'b0;
    trk_axi_wr_ready = 1'b0;
    trk_axi_rd_ready = 1'b0;
    order_axi_burst_ready = 1'b0;
    rd_axi_burst_ready = 1'b0;
    order_axi_burst_id = '0;
    rd_axi_burst_id = '0;
    link_axi_accept = 1'b1;
    link_axi_reject = 1'b0;
    link_reset = 1'b0;
    link_reset_request = 0;
    reset_cycle = -1000;
    clear_environment();
    seen_read_cut = 0;
    seen_atomic_cut = 0;
    seen_full = 0;
    seen_partial = 0;
    seen_atomic = 0;
    seen_cut = 0;
    seen_revisit = 0;
    seen_read_revisit = 0;
    seen_fixed_merge = 0;
    seen_poison = 0;
    seen_events = 0;
    seen_rejected = 0;
    seen_atomic_record_error = 0;
    seen_held_read = 0;
    set_rates(100, 100);
    assert_reset(4);
    release_reset();

    test_read_latency();
    test_full_rate();
    test_held_read_same_arid();
    test_held_read_later_write();
    test_page_boundary();
    test_wrap_revisit();
    test_violations();
    test_link_states();
    test_reset_mid_traffic();
    test_link_reset_split();
    test_random_link_resets(300);
    set_rates(70, 70);
    random_traffic("test_random_busy", 400, 6);
    set_rates(40, 40);
    random_traffic("test_random_slow", 300, 6);
    set_rates(100, 30);
    random_traffic("test_random_backpressure", 300, 6);

    // Every case of interest must have happened
    $display("tb_rim_axi_in: pieces full %0d partial %0d atomic %0d poisoned %0d", seen_full,
             seen_partial, seen_atomic, seen_poison);
    $display("tb_rim_axi_in: cuts %0d, WRAP revisits %0d, FIXED merges %0d, events %0d", seen_cut,
             seen_revisit, seen_fixed_merge, seen_events);
    $display("tb_rim_axi_in: WRAP reads returning to their start line %0d", seen_read_revisit);
    $display("tb_rim_axi_in: rejected AWs %0d, failed atomic read records %0d, held reads %0d",
             seen_rejected, seen_atomic_record_error, seen_held_read);
    $display("tb_rim_axi_in: records cut at a link reset, reads %0d, atomics %0d", seen_read_cut,
             seen_atomic_cut);
    rim_check::check(seen_read_cut >= 2 && seen_atomic_cut >= 1, "too few record cuts");
    rim_check::check(seen_full > 100 && seen_partial > 100 && seen_atomic > 10 && seen_poison > 10,
                     "too few pieces of some kind");
    rim_check::check(seen_cut > 5 && seen_revisit > 5 && seen_fixed_merge > 5 && seen_events > 20,
                     "too few cuts, WRAP revisits, FIXED merges or events");
    rim_check::check(seen_read_revisit > 5, "too few WRAP reads returning to their start line");
    rim_check::check(seen_rejected > 5 && seen_atomic_record_error > 2 && seen_held_read > 5,
                     "too few rejected AWs, failed atomic records or held reads");
    rim_check::finish("tb_rim_axi_in");
  end

  // Cycle watchdog
  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

endmodule
