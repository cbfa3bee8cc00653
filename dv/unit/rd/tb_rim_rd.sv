// Read return unit testbench

`timescale 1ns / 1ps

module tb_rim_rd;

  localparam longint unsigned WatchdogCycles = 64'd200_000;

  import rim_pkg::*;
  import rim_common_tb_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BusBytes = StrbWidth;
  localparam int unsigned BusSizeLog = $clog2(StrbWidth);
  localparam int unsigned ReadIds = 4;
  localparam int unsigned AtomicIdBase = 8'h80;
  localparam int unsigned AtomicIds = 128;
  localparam int unsigned DrainTimeout = 200000;
  localparam int unsigned MinDataDelay = 3;
  localparam int unsigned BypassLatency = 2;
  localparam int unsigned RandomBursts = 1200;

  //--------------------------------------------------------------------------
  // Transactions
  //--------------------------------------------------------------------------

  typedef enum int unsigned {
    PIECE_WAITING,
    PIECE_ALLOCATED,
    PIECE_ARRIVED,
    PIECE_DONE
  } piece_state_e;

  // Read burst, error burst or atomic as the test sees it
  class rd_txn;
    int unsigned  serial;
    axi_id_t      id;
    addr_t        addr;
    axi_len_t     len;
    axi_size_t    size;
    axi_burst_e   burst;
    bit           error;
    bit           atomic;
    bit           atomic_failed;
    int           record;
    longint       open_cycle;

    // First beat that a record cut answers with SLVERR
    bit           cut;
    int unsigned  cut_beat;

    // Beats in order, as byte addresses within the page
    int unsigned  beat_addr        [$];
    int unsigned  beat_piece       [$];
    int unsigned  beats_seen;

    // Pieces in beat order
    int unsigned  piece_line       [$];
    piece_state_e piece_state      [$];
    int           piece_trk        [$];
    line_data_t   piece_data       [$];
    line_poison_t piece_poison     [$];
    rd_status_e   piece_status     [$];
    int unsigned  piece_beats      [$];
    int unsigned  piece_beats_seen [$];
    int unsigned  pieces_allocated;

    // Atomic original line
    int           atomic_trk;
    bit           atomic_arrived;
    line_data_t   atomic_data;
    line_poison_t atomic_poison;
  endclass

  //--------------------------------------------------------------------------
  // Design under test
  //--------------------------------------------------------------------------

  logic               clk;
  logic               rst_n;
  logic               axi_rd_burst_valid;
  logic               rd_axi_burst_ready;
  rd_burst_id_t       rd_axi_burst_id;
  rd_burst_t          axi_rd_burst;
  logic               axi_rd_cut_valid;
  rd_burst_id_t       axi_rd_cut_rec;
  piece_index_t       axi_rd_cut_piece;
  logic               trk_alloc_valid;
  alloc_t             trk_alloc;
  logic               link_rx_dat_valid;
  dat_line_t          link_rx_dat_line;
  rd_data_cmd_t       trk_rd_data;
  lbuf_read_t         rd_lbuf_read;
  logic               lbuf_rd_read_ready;
  logic               lbuf_rd_data_valid;
  trk_idx_t           lbuf_rd_data_idx;
  line_word_t         lbuf_rd_data;
  logic               atom_rd_valid;
  trk_idx_t           atom_rd_idx;
  line_word_t         atom_rd_data;
  trk_ref_t           rd_trk_done;
  logic               s_axi_rvalid;
  logic               s_axi_rready;
  axi_id_t            s_axi_rid;
  beat_data_t         s_axi_rdata;
  logic         [1:0] s_axi_rresp;
  logic               s_axi_rlast;
  beat_poison_t       s_axi_ruser;

  rim_rd u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .axi_rd_burst_valid(axi_rd_burst_valid),
      .rd_axi_burst_ready(rd_axi_burst_ready),
      .rd_axi_burst_id   (rd_axi_burst_id),
      .axi_rd_burst      (axi_rd_burst),
      .axi_rd_cut_valid  (axi_rd_cut_valid),
      .axi_rd_cut_rec    (axi_rd_cut_rec),
      .axi_rd_cut_piece  (axi_rd_cut_piece),
      .trk_alloc_valid   (trk_alloc_valid),
      .trk_alloc         (trk_alloc),
      .link_rx_dat_valid (link_rx_dat_valid),
      .link_rx_dat_line  (link_rx_dat_line),
      .trk_rd_data       (trk_rd_data),
      .rd_lbuf_read      (rd_lbuf_read),
      .lbuf_rd_read_ready(lbuf_rd_read_ready),
      .lbuf_rd_data_valid(lbuf_rd_data_valid),
      .lbuf_rd_data_idx  (lbuf_rd_data_idx),
      .lbuf_rd_data      (lbuf_rd_data),
      .atom_rd_valid     (atom_rd_valid),
      .atom_rd_idx       (atom_rd_idx),
      .atom_rd_data      (atom_rd_data),
      .rd_trk_done       (rd_trk_done),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast),
      .s_axi_ruser       (s_axi_ruser)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  //--------------------------------------------------------------------------
  // AXI burst model
  //--------------------------------------------------------------------------

  // Lay out the beats and pieces of a burst
  // The beat addresses follow the AXI rules for FIXED, INCR and WRAP. Pieces
  // are the line visits in beat order, which is how the intake numbers them,
  // so a WRAP burst that returns to its start line ends with a second piece
  // of that line.
  function automatic void lay_out(rd_txn txn);
    int unsigned offset;
    int unsigned bytes;
    int unsigned beats;
    int unsigned aligned;
    int unsigned total;
    int unsigned lower;
    int unsigned address;

    offset  = txn.addr[11:0];
    bytes   = 1 << txn.size;
    beats   = int'(txn.len) + 1;
    aligned = offset & ~(bytes - 1);
    total   = beats * bytes;
    lower   = (offset / total) * total;
    txn.beat_addr.delete();
    txn.beat_piece.delete();
    txn.piece_line.delete();

    address = offset;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      if (txn.burst == AXI_BURST_FIXED || beat == 0) begin
        address = offset;
      end else if (txn.burst == AXI_BURST_INCR) begin
        address = aligned + beat * bytes;
      end else begin
        address = (address & ~(bytes - 1)) + bytes;
        if (address >= lower + total) address = lower;
      end
      txn.beat_addr.push_back(address);
      if (txn.piece_line.size() == 0 || txn.piece_line[$] != address / LineBytes) begin
        txn.piece_line.push_back(address / LineBytes);
      end
      txn.beat_piece.push_back(txn.piece_line.size() - 1);
    end

    foreach (txn.piece_line[index]) begin
      txn.piece_state.push_back(PIECE_WAITING);
      txn.piece_trk.push_back(-1);
      txn.piece_data.push_back('0);
      txn.piece_poison.push_back('0);
      txn.piece_status.push_back(RD_STATUS_OK);
      txn.piece_beats.push_back(0);
      txn.piece_beats_seen.push_back(0);
    end
    foreach (txn.beat_piece[beat]) begin
      txn.piece_beats[txn.beat_piece[beat]]++;
    end
  endfunction

  // Whether a burst returns to its start line with a piece of its own
  function automatic bit returns_to_start(rd_txn txn);
    return txn.piece_line.size() > 1 && txn.piece_line[0] == txn.piece_line[$];
  endfunction

  // Expected R beat
  function automatic void expect_beat(rd_txn txn, int unsigned beat, output beat_data_t data,
                                      output beat_poison_t user, output logic [1:0] resp,
                                      output logic last);
    int unsigned  address;
    int unsigned  bytes;
    int unsigned  upper;
    int unsigned  window;
    int unsigned  byte_address;
    bit           slverr;
    line_data_t   line;
    line_poison_t poison;
    bit           active;

    address = txn.beat_addr[beat];
    bytes   = 1 << txn.size;
    upper   = (address & ~(bytes - 1)) + bytes;
    window  = address & ~(BusBytes - 1);
    if (txn.error || (txn.cut && (beat >= txn.cut_beat))) begin
      slverr = 1'b1;
    end else if (txn.atomic) begin
      slverr = txn.atomic_failed;
      line   = txn.atomic_data;
      poison = txn.atomic_poison;
    end else begin
      slverr = (txn.piece_status[txn.beat_piece[beat]] == RD_STATUS_SLVERR);
      line   = txn.piece_data[txn.beat_piece[beat]];
      poison = txn.piece_poison[txn.beat_piece[beat]];
      if (txn.piece_status[txn.beat_piece[beat]] == RD_STATUS_POISON) poison = '1;
    end
    data = '0;
    user = '0;
    for (int unsigned lane = 0; lane < BusBytes; lane++) begin
      byte_address = window + lane;
      active = !slverr && byte_address >= address && byte_address < upper;
      if (active) begin
        data[8*lane+:8] = line[8*(byte_address%LineBytes)+:8];
        if (poison[(byte_address%LineBytes)/8]) user[lane/8] = 1'b1;
      end
    end
    resp = slverr ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    last = (beat == txn.beat_addr.size() - 1);
  endfunction

  //--------------------------------------------------------------------------
  // Test state
  //--------------------------------------------------------------------------

  rim_random    rng;
  longint       cycle;
  int unsigned  serial;
  int unsigned  atomic_serial;

  rd_txn        to_open              [          $];
  rd_txn        opened               [          $];
  rd_txn        by_id                [   axi_id_t] [$];
  rd_txn        atomics              [          $];

  // Trackers
  bit           trk_busy             [NumTrackers];
  rd_txn        trk_txn              [NumTrackers];
  int           trk_piece            [NumTrackers];
  bit           trk_is_read          [NumTrackers];
  longint       trk_data_at          [NumTrackers];
  longint       trk_free_at          [NumTrackers];
  longint       store_fail_at        [NumTrackers];
  int unsigned  store_failures;
  line_word_t   row                  [NumTrackers];

  // Line buffer read pipeline
  bit           pipe_valid           [          2];
  trk_idx_t     pipe_idx             [          2];

  // Fabric data in flight from the previous cycle
  bit           cmd_pending;
  rd_data_cmd_t cmd_next;
  longint       last_dat_cycle;

  // Knobs
  int unsigned  rready_percent;
  int unsigned  lbuf_ready_percent;
  int unsigned  open_percent;
  int unsigned  alloc_percent;
  int unsigned  slverr_percent;
  int unsigned  poison_percent;
  int unsigned  noise_percent;
  int unsigned  cut_percent;
  int unsigned  max_data_delay;
  int unsigned  later_data_delay;
  bit           forced_poison;

  // Counts
  int unsigned  beats_checked;
  int unsigned  bursts_done;
  int unsigned  done_pulses;
  int unsigned  bypass_count;
  int unsigned  bypass_before;
  int unsigned  cross_links;
  int unsigned  late_starts;
  int unsigned  expected_bypasses;
  int unsigned  revisit_bursts;
  int unsigned  start_releases;
  int unsigned  early_start_releases;
  int unsigned  error_bursts;
  int unsigned  atomic_returns;
  int unsigned  cut_whole;
  int unsigned  cut_tail;
  int unsigned  cut_revisit;
  int unsigned  cut_atomic;
  int unsigned  slverr_pieces;
  int unsigned  rready_stalls;
  int unsigned  open_count;
  longint       first_beat_latency;
  longint       latency_start;
  int unsigned  stream_beats;
  longint       stream_start;
  longint       first_beat_cycle;
  longint       last_beat_cycle;

  //--------------------------------------------------------------------------
  // Stimulus helpers
  //--------------------------------------------------------------------------

  function automatic line_data_t random_line();
    line_data_t line;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      line[64*word+:64] = rng.next64();
    end
    return line;
  endfunction

  function automatic line_poison_t random_poison();
    line_poison_t poison;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      poison[word] = rng.chance(poison_percent);
    end
    return poison;
  endfunction

  // Build a legal read burst
  function automatic rd_txn make_read(axi_id_t id, axi_burst_e burst, axi_size_t size,
                                      axi_len_t len, int unsigned offset);
    rd_txn txn;
    txn = new();
    txn.serial = serial++;
    txn.id = id;
    txn.burst = burst;
    txn.size = size;
    txn.len = len;
    txn.addr = {36'(rng.next64()), 12'(offset)};
    txn.error = 1'b0;
    txn.atomic = 1'b0;
    lay_out(txn);
    return txn;
  endfunction

  function automatic rd_txn random_read(axi_id_t id);
    axi_burst_e  burst;
    axi_size_t   size;
    axi_len_t    len;
    int unsigned offset;
    int unsigned bytes;
    int unsigned choice;

    choice = rng.below(10);
    size   = axi_size_t'(rng.below(BusSizeLog + 1));
    bytes  = 1 << size;
    if (choice < 2) begin
      burst = AXI_BURST_WRAP;
      len = axi_len_t'((2 << rng.below(4)) - 1);
      offset = bytes * rng.below(PageBytes / bytes);
    end else if (choice < 3) begin
      burst = AXI_BURST_FIXED;
      len = axi_len_t'(rng.below(8));
      offset = rng.below(PageBytes);
      offset = offset - (offset % bytes) + rng.below(bytes);
    end else begin
      burst = AXI_BURST_INCR;
      len = axi_len_t'(rng.chance(50) ? rng.below(4) : rng.below(64));
      offset = rng.below(PageBytes);
      // Keep the burst inside its 4 KB page
      while ((offset & ~(bytes - 1)) + (int'(len) + 1) * bytes > PageBytes) begin
        len = len / 2;
        offset = offset / 2;
      end
    end
    return make_read(id, burst, size, len, offset);
  endfunction

  function automatic rd_txn make_error(axi_id_t id);
    rd_txn txn;
    txn = new();
    txn.serial = serial++;
    txn.id = id;
    txn.burst = AXI_BURST_INCR;
    txn.size = axi_size_t'(rng.below(BusSizeLog + 1));
    txn.len = axi_len_t'(rng.below(16));
    txn.addr = addr_t'(rng.next64());
    txn.error = 1'b1;
    txn.atomic = 1'b0;
    for (int unsigned beat = 0; beat <= txn.len; beat++) begin
      txn.beat_addr.push_back(0);
      txn.beat_piece.push_back(0);
    end
    return txn;
  endfunction

  // Atomic read record of one beat of the returned size
  function automatic rd_txn make_atomic(axi_id_t id);
    rd_txn       txn;
    int unsigned bytes;
    txn = new();
    txn.serial = serial++;
    txn.id = id;
    txn.burst = AXI_BURST_INCR;
    txn.size = axi_size_t'(rng.below(5));
    txn.len = '0;
    bytes = 1 << txn.size;
    txn.addr = {36'(rng.next64()), 12'(bytes * rng.below(PageBytes / bytes))};
    txn.error = rng.chance(5);
    txn.atomic = 1'b1;
    txn.atomic_failed = rng.chance(15);
    txn.atomic_trk = -1;
    txn.beat_addr.push_back(txn.addr[11:0]);
    txn.beat_piece.push_back(0);
    return txn;
  endfunction

  function automatic int find_free_trk();
    int unsigned first;
    first = rng.below(NumTrackers);
    for (int unsigned step_index = 0; step_index < NumTrackers; step_index++) begin
      int unsigned idx;
      idx = (first + step_index) % NumTrackers;
      if (!trk_busy[idx] && cycle >= trk_free_at[idx]) return int'(idx);
    end
    return -1;
  endfunction

  // Cut a record at its next piece, as a link reset does
  // Every beat from the first beat of that piece on is answered with SLVERR,
  // and an atomic that loses its piece answers its one beat with SLVERR.
  function automatic void cut_record(rd_txn txn);
    axi_rd_cut_valid = 1'b1;
    axi_rd_cut_rec   = rd_burst_id_t'(txn.record);
    axi_rd_cut_piece = txn.atomic ? '0 : piece_index_t'(txn.pieces_allocated);
    if (txn.atomic) begin
      txn.atomic_failed = 1'b1;
      cut_atomic++;
      return;
    end
    txn.cut = 1'b1;
    foreach (txn.beat_piece[beat]) begin
      if (txn.beat_piece[beat] >= txn.pieces_allocated) begin
        txn.cut_beat = beat;
        break;
      end
    end
    if (txn.pieces_allocated == 0) begin
      cut_whole++;
    end else begin
      cut_tail++;
      if (returns_to_start(txn)) begin
        cut_revisit++;
      end
    end
  endfunction

  // Queue a burst for its record
  task automatic queue_txn(rd_txn txn);
    to_open.push_back(txn);
  endtask

  //--------------------------------------------------------------------------
  // One cycle
  //--------------------------------------------------------------------------

  task automatic cycle_step();
    beat_data_t         data;
    beat_poison_t       user;
    logic         [1:0] resp;
    logic               last;
    rd_txn              txn;
    int                 idx;
    int                 choice;
    bit                 dat_busy;
    int                 due      [$];

    cycle++;

    axi_rd_burst_valid = 1'b0;
    axi_rd_cut_valid = 1'b0;
    trk_alloc_valid = 1'b0;
    // Fill the idle allocation bus with noise, which must be ignored
    trk_alloc = alloc_t'(random_line());
    link_rx_dat_valid = 1'b0;
    atom_rd_valid = 1'b0;
    trk_rd_data = '0;

    // R channel
    s_axi_rready = rng.chance(rready_percent);
    if (s_axi_rvalid && !s_axi_rready) rready_stalls++;
    if (s_axi_rvalid && s_axi_rready) begin
      if (latency_start >= 0) begin
        first_beat_latency = cycle - latency_start;
        latency_start = -1;
      end
      if (by_id.exists(s_axi_rid) && by_id[s_axi_rid].size() > 0) begin
        txn = by_id[s_axi_rid][0];
        if (txn.atomic) begin
          rim_check::check(txn.atomic_arrived || txn.atomic_failed || txn.error, $sformatf(
                           "atomic R beat of ID %0h before its value", s_axi_rid));
        end else if (!txn.error && !(txn.cut && (txn.beats_seen >= txn.cut_beat))) begin
          rim_check::check(
              txn.piece_state[txn.beat_piece[txn.beats_seen]] inside {PIECE_ARRIVED, PIECE_DONE},
              $sformatf(
              "ID %0h burst %0d beat %0d sent before its data",
              s_axi_rid,
              txn.serial,
              txn.beats_seen
              ));
        end
        expect_beat(txn, txn.beats_seen, data, user, resp, last);
        rim_check::check(s_axi_rdata == data, $sformatf(
                         "ID %0h burst %0d (%s size %0d len %0d at %0h) beat %0d: %h, not %h",
                         s_axi_rid,
                         txn.serial,
                         txn.burst.name(),
                         txn.size,
                         txn.len,
                         txn.addr[11:0],
                         txn.beats_seen,
                         s_axi_rdata,
                         data
                         ));
        rim_check::check(s_axi_ruser == user, $sformatf(
                         "ID %0h burst %0d beat %0d: RUSER %b, expected %b",
                         s_axi_rid,
                         txn.serial,
                         txn.beats_seen,
                         s_axi_ruser,
                         user
                         ));
        rim_check::check(s_axi_rresp == resp, $sformatf(
                         "ID %0h burst %0d beat %0d: RRESP %0d, expected %0d",
                         s_axi_rid,
                         txn.serial,
                         txn.beats_seen,
                         s_axi_rresp,
                         resp
                         ));
        rim_check::check(s_axi_rlast == last, $sformatf(
                         "ID %0h burst %0d beat %0d: RLAST %0d, expected %0d",
                         s_axi_rid,
                         txn.serial,
                         txn.beats_seen,
                         s_axi_rlast,
                         last
                         ));
        if (!txn.error && !txn.atomic) begin
          txn.piece_beats_seen[txn.beat_piece[txn.beats_seen]]++;
        end
        txn.beats_seen++;
        beats_checked++;
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        if (txn.beats_seen == txn.beat_addr.size()) begin
          void'(by_id[s_axi_rid].pop_front());
          bursts_done++;
        end
      end else begin
        rim_check::check(1'b0, $sformatf(
                         "R beat with ID %0h that has nothing outstanding", s_axi_rid));
      end
    end

    // Tracker release after its last beat
    if (rd_trk_done.valid) begin
      done_pulses++;
      idx = int'(rd_trk_done.idx);
      rim_check::check(trk_busy[idx] && trk_is_read[idx], $sformatf(
                       "done for tracker %0d that holds no read", idx));
      if (trk_busy[idx] && trk_is_read[idx]) begin
        txn = trk_txn[idx];
        rim_check::check(
            txn.piece_beats_seen[trk_piece[idx]] +
                         ((s_axi_rvalid && !s_axi_rready) ? 1 : 0) >=
                         txn.piece_beats[trk_piece[idx]],
            $sformatf("done for tracker %0d before its beats were handed to R", idx));
        // The start line's first tracker ends after its own beats, whatever
        // the later lines of its burst are doing
        if (trk_piece[idx] == 0 && returns_to_start(txn)) begin
          start_releases++;
          if (txn.piece_state[1] inside {PIECE_WAITING, PIECE_ALLOCATED}) early_start_releases++;
        end
        txn.piece_state[trk_piece[idx]] = PIECE_DONE;
        trk_busy[idx] = 1'b0;
        trk_free_at[idx] = cycle + 1 + rng.below(3);
      end
    end

    // Line buffer reads return two cycles after they are taken
    lbuf_rd_data_valid = pipe_valid[1];
    lbuf_rd_data_idx = pipe_idx[1];
    lbuf_rd_data = pipe_valid[1] ? row[pipe_idx[1]] : line_word_t'(random_line());
    pipe_valid[1] = pipe_valid[0];
    pipe_idx[1] = pipe_idx[0];
    lbuf_rd_read_ready = rng.chance(lbuf_ready_percent);
    pipe_valid[0] = rd_lbuf_read.valid && lbuf_rd_read_ready;
    pipe_idx[0] = rd_lbuf_read.idx;
    if (rd_lbuf_read.valid) begin
      idx = int'(rd_lbuf_read.idx);
      rim_check::check(
          trk_busy[idx] && trk_is_read[idx] &&
                       trk_txn[idx].piece_state[trk_piece[idx]] == PIECE_ARRIVED &&
                       trk_txn[idx].piece_status[trk_piece[idx]] != RD_STATUS_SLVERR,
          $sformatf("row read of tracker %0d that holds no data", idx));
    end

    // Fabric data command for the line sent last cycle
    if (cmd_pending) begin
      trk_rd_data = cmd_next;
      cmd_pending = 1'b0;
      idx = int'(cmd_next.idx);
      txn = trk_txn[idx];
      txn.piece_state[trk_piece[idx]] = PIECE_ARRIVED;
    end

    // Answer a failed AtomicStore
    for (idx = 0; idx < NumTrackers; idx++) begin
      if (store_fail_at[idx] >= 0 && cycle >= store_fail_at[idx] && !trk_rd_data.valid) begin
        trk_rd_data.valid = 1'b1;
        trk_rd_data.idx = trk_idx_t'(idx);
        trk_rd_data.status = RD_STATUS_SLVERR;
        trk_rd_data.bypass = 1'b0;
        store_fail_at[idx] = -1;
        trk_busy[idx] = 1'b0;
        trk_free_at[idx] = cycle + 2;
        store_failures++;
      end
    end

    // Send one line, a failed read or an atomic outcome
    dat_busy = (BeatsPerLine > 1) && (cycle - last_dat_cycle < BeatsPerLine);
    // The longest waiting line goes first, so only the random delays reorder data
    due.delete();
    choice = rng.below(NumTrackers);
    for (int unsigned step_index = 0; step_index < NumTrackers; step_index++) begin
      idx = int'((choice + step_index) % NumTrackers);
      if (trk_busy[idx] && trk_data_at[idx] >= 0 && cycle >= trk_data_at[idx]) begin
        due.push_back(idx);
      end
    end
    due.sort(entry) with (trk_data_at[entry]);
    foreach (due[due_index]) begin
      idx = due[due_index];
      begin
        txn = trk_txn[idx];
        if (txn.atomic) begin
          if (txn.atomic_failed && !trk_rd_data.valid) begin
            trk_rd_data.valid = 1'b1;
            trk_rd_data.idx = trk_idx_t'(idx);
            trk_rd_data.status = RD_STATUS_SLVERR;
            trk_rd_data.bypass = 1'b0;
            trk_data_at[idx] = -1;
            trk_busy[idx] = 1'b0;
            trk_free_at[idx] = cycle + 1 + rng.below(3);
          end else if (!txn.atomic_failed && !atom_rd_valid) begin
            atom_rd_valid = 1'b1;
            atom_rd_idx = trk_idx_t'(idx);
            atom_rd_data = '{poison: txn.atomic_poison, data: txn.atomic_data};
            txn.atomic_arrived = 1'b1;
            trk_data_at[idx] = -1;
            trk_busy[idx] = 1'b0;
            trk_free_at[idx] = cycle + 1 + rng.below(3);
            atomic_returns++;
          end
        end else if (txn.piece_status[trk_piece[idx]] == RD_STATUS_SLVERR) begin
          if (!trk_rd_data.valid) begin
            trk_rd_data.valid = 1'b1;
            trk_rd_data.idx = trk_idx_t'(idx);
            trk_rd_data.status = RD_STATUS_SLVERR;
            trk_rd_data.bypass = 1'b0;
            trk_data_at[idx] = -1;
            txn.piece_state[trk_piece[idx]] = PIECE_ARRIVED;
            slverr_pieces++;
          end
        end else if (!link_rx_dat_valid && !dat_busy && !cmd_pending) begin
          link_rx_dat_valid = 1'b1;
          link_rx_dat_line.header = '0;
          link_rx_dat_line.header.opcode = DAT_COMP_DATA;
          link_rx_dat_line.header.txn_id = txn_id_t'(idx);
          link_rx_dat_line.byte_mask = '0;
          link_rx_dat_line.data = txn.piece_data[trk_piece[idx]];
          link_rx_dat_line.poison = txn.piece_poison[trk_piece[idx]];
          row[idx].data = txn.piece_data[trk_piece[idx]];
          row[idx].poison = txn.piece_poison[trk_piece[idx]] |
              {WordsPerLine{txn.piece_status[trk_piece[idx]] == RD_STATUS_POISON}};
          cmd_pending = 1'b1;
          cmd_next.valid = 1'b1;
          cmd_next.idx = trk_idx_t'(idx);
          cmd_next.status = txn.piece_status[trk_piece[idx]];
          cmd_next.bypass = 1'b1;
          trk_data_at[idx] = -1;
          last_dat_cycle = cycle;
          if (latency_start == -2) latency_start = cycle;
        end
      end
    end

    // Fabric data for writes
    if (!link_rx_dat_valid && !dat_busy && !cmd_pending && rng.chance(noise_percent)) begin
      link_rx_dat_valid = 1'b1;
      link_rx_dat_line = '0;
      link_rx_dat_line.data = random_line();
      link_rx_dat_line.poison = random_poison();
      last_dat_cycle = cycle;
    end

    // Open the next record
    if (rd_axi_burst_ready && to_open.size() > 0 && rng.chance(open_percent)) begin
      txn = to_open.pop_front();
      axi_rd_burst_valid = 1'b1;
      axi_rd_burst.id = txn.id;
      axi_rd_burst.addr = txn.addr;
      axi_rd_burst.len = txn.len;
      axi_rd_burst.size = txn.size;
      axi_rd_burst.burst = txn.burst;
      axi_rd_burst.pieces = txn.error ? '0 : piece_count_t'(txn.atomic ? 1 : txn.piece_line.size());
      axi_rd_burst.atomic = txn.atomic;
      axi_rd_burst.error = txn.error;
      txn.record = int'(rd_axi_burst_id);
      txn.open_cycle = cycle;
      by_id[txn.id].push_back(txn);
      if (!txn.error) opened.push_back(txn);
      open_count++;
    end

    // Allocate a piece of an open record
    // Like the intake, split the bursts of one ID in order and one at a time,
    // so that later bursts of an ID never hold the trackers an earlier one needs.
    if (opened.size() > 0 && rng.chance(alloc_percent)) begin
      int unsigned pick;
      int unsigned eligible[       $];
      bit          seen_id [axi_id_t];
      foreach (opened[index]) begin
        if (!seen_id.exists(opened[index].id)) begin
          seen_id[opened[index].id] = 1'b1;
          eligible.push_back(index);
        end
      end
      pick = eligible[rng.below(eligible.size())];
      txn  = opened[pick];
      idx  = find_free_trk();
      if (cycle > txn.open_cycle && rng.chance(cut_percent)) begin
        cut_record(txn);
        opened.delete(pick);
      end else if (idx >= 0 && cycle > txn.open_cycle) begin
        trk_alloc_valid = 1'b1;
        trk_alloc.idx = trk_idx_t'(idx);
        trk_alloc.rd_burst = rd_burst_id_t'(txn.record);
        trk_alloc.id = txn.id;
        trk_alloc.line_addr = line_addr_t'(rng.next64());
        trk_alloc.stream = stream_t'(rng.below(NumStreams));
        trk_busy[idx] = 1'b1;
        trk_txn[idx] = txn;
        trk_data_at[idx] = cycle + MinDataDelay + rng.below(max_data_delay);
        if (!txn.atomic && txn.pieces_allocated > 0) begin
          trk_data_at[idx] += later_data_delay;
        end
        if (txn.atomic) begin
          trk_alloc.kind = KIND_ATOMIC;
          trk_alloc.returns_data = 1'b1;
          trk_is_read[idx] = 1'b0;
          txn.atomic_trk = idx;
          txn.atomic_data = random_line();
          txn.atomic_poison = random_poison();
          opened.delete(pick);
        end else begin
          trk_alloc.kind = KIND_READ;
          trk_alloc.piece = piece_index_t'(txn.pieces_allocated);
          trk_is_read[idx] = 1'b1;
          trk_piece[idx] = txn.pieces_allocated;
          txn.piece_trk[txn.pieces_allocated] = idx;
          txn.piece_state[txn.pieces_allocated] = PIECE_ALLOCATED;
          txn.piece_data[txn.pieces_allocated] = random_line();
          txn.piece_poison[txn.pieces_allocated] = random_poison();
          if (forced_poison) begin
            txn.piece_status[txn.pieces_allocated] = RD_STATUS_POISON;
          end else if (rng.chance(slverr_percent)) begin
            txn.piece_status[txn.pieces_allocated] = RD_STATUS_SLVERR;
          end else if (rng.chance(poison_percent / 2)) begin
            txn.piece_status[txn.pieces_allocated] = RD_STATUS_POISON;
          end
          txn.pieces_allocated++;
          if (txn.pieces_allocated == txn.piece_line.size()) opened.delete(pick);
        end
      end
    end else if (rng.chance(noise_percent)) begin
      // Writes and AtomicStores take trackers that return no data
      idx = find_free_trk();
      if (idx >= 0) begin
        trk_alloc_valid = 1'b1;
        trk_alloc.idx = trk_idx_t'(idx);
        trk_alloc.kind = rng.chance(50) ? KIND_ATOMIC : KIND_WRITE_PARTIAL;
        trk_alloc.rd_burst = rd_burst_id_t'(rng.below(NumReadBursts));
        trk_alloc.returns_data = 1'b0;
        trk_free_at[idx] = cycle + 2;

        // A failed AtomicStore gets a failure answer that must send no R beat
        if (trk_alloc.kind == KIND_ATOMIC && rng.chance(30)) begin
          store_fail_at[idx] = cycle + 3 + rng.below(4);
          trk_busy[idx] = 1'b1;
          trk_is_read[idx] = 1'b0;
          trk_data_at[idx] = -1;
        end
      end
    end

    // Count bypassed lines and the two ways a burst follows the one ahead
    #1;
    if (u_dut.bypass_fire) bypass_count++;
    if (u_dut.u_trackers.link_behind && u_dut.u_trackers.link_first_q) cross_links++;
    if (u_dut.u_records.activate_trk_out.valid) late_starts++;
  endtask

  // Drive and check every cycle from one process
  // The phases below only set the knobs and wait, so the large cycle task is
  // elaborated once.
  bit stimulus_on = 1'b0;

  initial begin
    forever begin
      @(negedge clk);
      #1;
      if (stimulus_on) begin
        cycle_step();
      end
    end
  end

  // Reset the unit while bursts are in flight
  // Everything outstanding is forgotten, as it is at a chip reset. No port may
  // take a transfer while the reset is held, and the test drives new traffic
  // from the first cycle after it.
  task automatic reset_in_traffic();
    int unsigned lost;
    @(negedge clk);
    #3;
    stimulus_on = 1'b0;
    lost = to_open.size();
    foreach (by_id[id]) lost += by_id[id].size();
    $display("tb_rim_rd: reset at cycle %0d with %0d bursts outstanding", cycle, lost);
    axi_rd_burst_valid = 1'b0;
    axi_rd_cut_valid = 1'b0;
    trk_alloc_valid = 1'b0;
    link_rx_dat_valid = 1'b0;
    trk_rd_data = '0;
    atom_rd_valid = 1'b0;
    lbuf_rd_data_valid = 1'b0;
    lbuf_rd_read_ready = 1'b1;
    s_axi_rready = 1'b1;
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      #3;
      rim_check::check(
          !rd_axi_burst_ready && !s_axi_rvalid && !rd_lbuf_read.valid && !rd_trk_done.valid,
          "port active during reset");
    end
    to_open.delete();
    opened.delete();
    by_id.delete();
    for (int unsigned idx = 0; idx < NumTrackers; idx++) begin
      trk_busy[idx] = 1'b0;
      trk_data_at[idx] = -1;
      trk_free_at[idx] = 0;
      store_fail_at[idx] = -1;
    end
    pipe_valid[0] = 1'b0;
    pipe_valid[1] = 1'b0;
    cmd_pending   = 1'b0;
    latency_start = -1;
    @(negedge clk);
    rst_n = 1'b1;
    stimulus_on = 1'b1;
  endtask

  // Show the oldest burst of every ID after a hang
  task automatic dump_heads();
    rd_txn txn;
    foreach (by_id[id]) begin
      if (by_id[id].size() > 0) begin
        txn = by_id[id][0];
        $display(
            "tb_rim_rd: ID %0h waits on burst %0d in record %0d (open %0d active %0d) beat %0d/%0d",
            id, txn.serial, txn.record, u_dut.u_records.open_q[txn.record],
            u_dut.u_records.active_q[txn.record], txn.beats_seen, txn.beat_addr.size());
        foreach (txn.piece_trk[piece]) begin
          if (txn.piece_trk[piece] >= 0) begin
            $display("tb_rim_rd:   piece %0d tracker %0d state %s live %0d cur %0d ready %0d",
                     piece, txn.piece_trk[piece], txn.piece_state[piece].name(),
                     u_dut.u_trackers.live_q[txn.piece_trk[piece]],
                     u_dut.u_trackers.cur_q[txn.piece_trk[piece]],
                     u_dut.u_trackers.ready_q[txn.piece_trk[piece]]);
          end
        end
      end
    end
  endtask

  // Run until every queued burst is answered
  task automatic drain(string phase);
    longint limit;
    int unsigned outstanding;
    limit = cycle + DrainTimeout;
    do begin
      @(negedge clk);
      #3;
      outstanding = to_open.size();
      foreach (by_id[id]) outstanding += by_id[id].size();
      if (cycle % 10000 == 0) begin
        $display("tb_rim_rd: cycle %0d, %0d bursts and %0d beats checked, %0d outstanding", cycle,
                 bursts_done, beats_checked, outstanding);
      end
    end while (outstanding > 0 && cycle < limit);
    rim_check::check(outstanding == 0, $sformatf(
                     "%s: %0d bursts never completed", phase, outstanding));
    if (outstanding != 0) dump_heads();
    repeat (10) @(negedge clk);
    #3;
    foreach (trk_busy[idx]) begin
      rim_check::check(!trk_busy[idx] || !trk_is_read[idx], $sformatf(
                       "%s: tracker %0d never released", phase, idx));
    end
    $display("tb_rim_rd: %s done at cycle %0d, %0d bursts and %0d beats checked", phase, cycle,
             bursts_done, beats_checked);
  endtask

  //--------------------------------------------------------------------------
  // Test sequence
  //--------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    rd_txn txn;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng = new(64'(seed));
    $display("tb_rim_rd: %s build, seed %0d", IsLarge ? "Large" : "Small", seed);

    cycle = 0;
    serial = 0;
    atomic_serial = 0;
    latency_start = -1;
    first_beat_latency = -1;
    last_dat_cycle = -10;
    cmd_pending = 1'b0;
    forced_poison = 1'b0;
    later_data_delay = 0;
    bypass_count = 0;
    cross_links = 0;
    late_starts = 0;
    store_failures = 0;
    for (int unsigned idx = 0; idx < NumTrackers; idx++) begin
      trk_busy[idx] = 1'b0;
      trk_free_at[idx] = 0;
      trk_data_at[idx] = -1;
      store_fail_at[idx] = -1;
      row[idx] = '0;
    end
    for (int unsigned slot = 0; slot < 2; slot++) begin
      pipe_valid[slot] = 1'b0;
      pipe_idx[slot]   = '0;
    end
    axi_rd_burst_valid = 1'b0;
    axi_rd_burst = '0;
    axi_rd_cut_valid = 1'b0;
    axi_rd_cut_rec = '0;
    trk_alloc_valid = 1'b0;
    trk_alloc = '0;
    link_rx_dat_valid = 1'b0;
    link_rx_dat_line = '0;
    trk_rd_data = '0;
    lbuf_rd_read_ready = 1'b0;
    lbuf_rd_data_valid = 1'b0;
    lbuf_rd_data_idx = '0;
    lbuf_rd_data = '0;
    atom_rd_valid = 1'b0;
    atom_rd_idx = '0;
    atom_rd_data = '0;
    s_axi_rready = 1'b0;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    stimulus_on = 1'b1;

    // Unloaded read: the first beat leaves two cycles after the line arrives
    rready_percent = 100;
    lbuf_ready_percent = 100;
    open_percent = 100;
    alloc_percent = 100;
    slverr_percent = 0;
    poison_percent = 0;
    noise_percent = 0;
    max_data_delay = 1;
    for (int unsigned size = 0; size <= BusSizeLog; size++) begin
      queue_txn(make_read(
                8'h11, AXI_BURST_INCR, axi_size_t'(size), '0, 64 * 7 + 3 * (1 << size) % 64));
      latency_start = -2;
      drain($sformatf("unloaded read of size %0d", size));
      rim_check::check(
          first_beat_latency == BypassLatency, $sformatf(
          "first beat %0d cycles after the line, expected %0d", first_beat_latency, BypassLatency));
    end
    $display("tb_rim_rd: unloaded first beat %0d cycles after the fabric line", first_beat_latency);

    // The bypass also poisons every word of a line that came with DERR
    forced_poison = 1'b1;
    bypass_before = bypass_count;
    expected_bypasses = 0;
    for (int unsigned size = 0; size <= BusSizeLog; size++) begin
      queue_txn(make_read(
                8'h12,
                AXI_BURST_INCR,
                axi_size_t'(size),
                axi_len_t'(BeatsPerLine - 1),
                64 * 9 + (5 << size) % 64
                ));
      expected_bypasses += to_open[$].piece_line.size();
      drain($sformatf("unloaded poisoned read of size %0d", size));
    end
    forced_poison = 1'b0;
    rim_check::check(bypass_count - bypass_before == expected_bypasses, $sformatf(
                     "%0d of %0d unloaded poisoned lines took the bypass",
                     bypass_count - bypass_before,
                     expected_bypasses
                     ));

    // Every burst type, size and alignment class, one ID, data in any order
    rready_percent = 70;
    lbuf_ready_percent = 70;
    alloc_percent = 70;
    poison_percent = 15;
    max_data_delay = 30;
    for (int unsigned size = 0; size <= BusSizeLog; size++) begin
      for (int unsigned len_log = 0; len_log < 4; len_log++) begin
        for (int unsigned start = 0; start < 3; start++) begin
          int unsigned bytes;
          int unsigned offset;
          bytes  = 1 << size;
          offset = 128 + start * (bytes + (start == 2 ? 1 : 0)) % 256;
          queue_txn(make_read(
                    8'h21, AXI_BURST_INCR, axi_size_t'(size), axi_len_t'((2 << len_log) - 1), offset
                    ));
          queue_txn(make_read(
                    8'h21,
                    AXI_BURST_WRAP,
                    axi_size_t'(size),
                    axi_len_t'((2 << len_log) - 1),
                    256 + start * bytes
                    ));
          queue_txn(make_read(
                    8'h21, AXI_BURST_FIXED, axi_size_t'(size), axi_len_t'(len_log * 3), offset));
        end
      end
    end
    foreach (to_open[index]) begin
      if (returns_to_start(to_open[index])) begin
        revisit_bursts++;
      end
    end
    $display(
        "tb_rim_rd: directed sweep of %0d bursts, %0d of them WRAP returning to their start line",
        to_open.size(), revisit_bursts);
    drain("directed sweep");

    // WRAP bursts that return to their start line while their later lines are slow
    // The later lines' data comes hundreds of cycles after the start line's,
    // as it does when their pieces wait behind a write on the mesh. The start
    // line's first tracker must end after its own beats, before any later line
    // has its data, and the return takes a tracker of its own. Each burst has
    // an ID of its own, so that none waits for the R beats of another.
    rready_percent = 100;
    lbuf_ready_percent = 100;
    open_percent = 100;
    alloc_percent = 100;
    slverr_percent = 0;
    poison_percent = 0;
    noise_percent = 0;
    max_data_delay = 4;
    later_data_delay = 300;
    start_releases = 0;
    early_start_releases = 0;
    begin
      int unsigned slow_bursts;
      slow_bursts = 0;
      for (int unsigned round = 0; round < 2; round++) begin
        for (int unsigned size = 0; size < LineOffsetWidth && size <= BusSizeLog; size++) begin
          for (int unsigned len_log = 0; len_log < 4; len_log++) begin
            int unsigned bytes;
            int unsigned total;
            int unsigned offset;
            bytes = 1 << size;
            total = bytes * (2 << len_log);
            if (total <= LineBytes) continue;
            offset = total * rng.below(PageBytes / total) +
                bytes * (1 + rng.below(LineBytes / bytes - 1));
            queue_txn(make_read(
                      axi_id_t'(8'h60 + slow_bursts),
                      AXI_BURST_WRAP,
                      axi_size_t'(size),
                      axi_len_t'((2 << len_log) - 1),
                      offset
                      ));
            rim_check::check(returns_to_start(to_open[$]), "slow-line burst does not return");
            slow_bursts++;
          end
        end
      end
      $display("tb_rim_rd: %0d WRAP bursts return to their start line behind slow lines",
               slow_bursts);
      drain("WRAP returns behind slow lines");
      $display("tb_rim_rd: %0d of %0d start-line trackers ended before the next line had data",
               early_start_releases, start_releases);
      rim_check::check(
          slow_bursts > 0 && start_releases == slow_bursts && early_start_releases == slow_bursts,
          "a start-line tracker waited for a later line of its burst");
    end
    later_data_delay = 0;

    // Random bursts, errors and atomics with backpressure and failures
    rready_percent = 60;
    lbuf_ready_percent = 60;
    open_percent = 60;
    alloc_percent = 80;
    slverr_percent = 5;
    noise_percent = 20;
    max_data_delay = 60;
    for (int unsigned count = 0; count < RandomBursts; count++) begin
      int unsigned kind;
      kind = rng.below(20);
      if (kind == 0) begin
        queue_txn(make_error(axi_id_t'(rng.below(ReadIds))));
        error_bursts++;
      end else if (kind == 1) begin
        queue_txn(make_atomic(axi_id_t'(AtomicIdBase + atomic_serial % AtomicIds)));
        atomic_serial++;
      end else begin
        queue_txn(random_read(axi_id_t'(rng.below(ReadIds))));
      end
    end
    $display("tb_rim_rd: random run of %0d bursts over %0d IDs", to_open.size(), ReadIds);
    drain("random run");

    // Streams of short bursts on one ID with RREADY held high
    rready_percent = 100;
    lbuf_ready_percent = 100;
    open_percent = 100;
    alloc_percent = 100;
    slverr_percent = 0;
    noise_percent = 0;
    max_data_delay = 8;
    for (int unsigned count = 0; count < 200; count++) begin
      queue_txn(make_read(
                8'h33,
                AXI_BURST_INCR,
                axi_size_t'(BusSizeLog),
                axi_len_t'(BeatsPerLine * (1 + rng.below(
                    2
                )) - 1),
                64 * rng.below(
                    60)
                ));
    end
    stream_beats = beats_checked;
    stream_start = cycle;
    drain("single-ID stream");
    $display("tb_rim_rd: single-ID stream returned %0d beats in %0d cycles",
             beats_checked - stream_beats, cycle - stream_start);

    // Reset in mid-traffic, then traffic from the first cycle after it
    rready_percent = 60;
    lbuf_ready_percent = 60;
    open_percent = 80;
    alloc_percent = 80;
    slverr_percent = 5;
    noise_percent = 10;
    max_data_delay = 20;
    for (int unsigned count = 0; count < 100; count++) begin
      queue_txn(random_read(axi_id_t'(rng.below(ReadIds))));
    end
    repeat (150) @(negedge clk);
    reset_in_traffic();
    for (int unsigned count = 0; count < 100; count++) begin
      queue_txn(random_read(axi_id_t'(rng.below(ReadIds))));
    end
    drain("traffic after a reset");

    // Records cut at their next piece, as a link reset cuts them
    rready_percent = 60;
    lbuf_ready_percent = 60;
    open_percent = 80;
    alloc_percent = 60;
    slverr_percent = 5;
    noise_percent = 10;
    cut_percent = 15;
    max_data_delay = 30;
    for (int unsigned count = 0; count < 300; count++) begin
      if (rng.chance(10)) begin
        queue_txn(make_atomic(axi_id_t'(AtomicIdBase + atomic_serial % AtomicIds)));
        atomic_serial++;
      end else begin
        queue_txn(random_read(axi_id_t'(rng.below(ReadIds))));
      end
    end
    drain("record cuts");
    cut_percent = 0;
    $display(
        "tb_rim_rd: records cut whole %0d, after a piece %0d, before a WRAP return %0d, atomic %0d",
        cut_whole, cut_tail, cut_revisit, cut_atomic);
    rim_check::check(cut_whole > 0 && cut_tail > 0 && cut_revisit > 0 && cut_atomic > 0,
                     "record cuts did not reach every case");

    // Full-size 4 KB bursts on one ID, to measure the sustained rate
    rready_percent = 100;
    lbuf_ready_percent = 100;
    open_percent = 100;
    alloc_percent = 100;
    slverr_percent = 0;
    noise_percent = 0;
    max_data_delay = 1;
    for (int unsigned count = 0; count < 8; count++) begin
      queue_txn(
          make_read(
          8'h44, AXI_BURST_INCR, axi_size_t'(BusSizeLog), axi_len_t'(PageBytes / BusBytes - 1), 0));
    end
    stream_beats = beats_checked;
    first_beat_cycle = -1;
    drain("4 KB bursts");
    $display("tb_rim_rd: 4 KB bursts returned %0d beats in %0d cycles from the first beat",
             beats_checked - stream_beats, last_beat_cycle - first_beat_cycle + 1);
    rim_check::check(
        (beats_checked - stream_beats) * 10 >= 9 * (last_beat_cycle - first_beat_cycle + 1),
        "4 KB bursts ran below 0.9 beats per cycle");

    $display("tb_rim_rd: %0d records opened, %0d bursts and %0d beats checked", open_count,
             bursts_done, beats_checked);
    $display(
        "tb_rim_rd: %0d error bursts, %0d atomic values, %0d failed pieces, %0d bypassed lines",
        error_bursts, atomic_returns, slverr_pieces, bypass_count);
    $display("tb_rim_rd: %0d tracker releases, %0d cycles with RREADY low on a beat", done_pulses,
             rready_stalls);
    $display("tb_rim_rd: %0d bursts linked behind the burst ahead, %0d started when it finished",
             cross_links, late_starts);
    rim_check::check(bypass_count > 0, "no line took the bypass");
    rim_check::check(cross_links > 0 && late_starts > 0,
                     "bursts of one ID did not use both ways of following each other");
    rim_check::check(rready_stalls > 0, "RREADY never held a beat");
    rim_check::check(revisit_bursts > 0, "no WRAP burst returned to its start line");
    rim_check::check(atomic_returns > 0 && error_bursts > 0, "no atomic values or error bursts");
    $display("tb_rim_rd: %0d failed AtomicStores answered without an R beat", store_failures);
    rim_check::check(store_failures > 0, "no AtomicStore failed");
    rim_check::finish("tb_rim_rd");
  end

  // Cycle watchdog
  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

endmodule
