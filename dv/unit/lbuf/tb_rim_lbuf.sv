// Line buffer unit test

module tb_rim_lbuf;

  localparam longint unsigned WatchdogCycles = 64'd150_000;

  import rim_pkg::*;
  import rim_lbuf_pkg::*;
  import rim_common_tb_pkg::*;

  parameter bit UseMacros = 1'b0;

  localparam string TestName = "tb_rim_lbuf";
  localparam int unsigned NumRows = NumTrackers;
  localparam int unsigned MaskField = WordsPerLine;
  localparam int unsigned PoisonField = WordsPerLine + 1;
  localparam int unsigned NumFields = WordsPerLine + 2;
  localparam int unsigned PoisonStoredBits = 2 * WordsPerLine + CheckWidth;
  localparam int unsigned MaskFieldBase = WordsPerLine * CodeWidth;
  localparam int unsigned PoisonFieldBase = MaskFieldBase + CodeWidth;
  localparam int unsigned DrainLimit = 2000;

  typedef logic [CodeWidth-1:0] flips_t;
  typedef logic [RowCodeWidth-1:0] row_flips_t;

  // Predicted result of one row read
  typedef struct {
    line_data_t   data;
    line_mask_t   byte_mask;
    line_poison_t poison;
    line_poison_t word_bad;
    line_poison_t used;
    bit           mask_bad;
    bit           meta_bad;
    bit           uncorrectable;
    bit           corrected;
  } prediction_t;

  // Expected line on a DAT output
  typedef struct {
    trk_idx_t     idx;
    dat_header_t  header;
    line_mask_t   byte_mask;
    line_poison_t poison;
    line_data_t   data;
    line_poison_t skip_words;
    int unsigned  seq;
    bit           reads_row;
  } expected_line_t;

  // Expected atomic or R data
  typedef struct {
    trk_idx_t     idx;
    line_poison_t poison;
    line_data_t   data;
    line_poison_t skip_words;
    longint       due;
    int unsigned  seq;
  } expected_word_t;

  // Traffic mix of one phase
  typedef struct {
    string       name;
    int unsigned cycles;
    int unsigned piece_percent;
    int unsigned fill_percent;
    int unsigned merge_percent;
    int unsigned atom_write_percent;
    int unsigned snoop_percent;
    int unsigned wb_percent;
    int unsigned atom_read_percent;
    int unsigned data_read_percent;
    int unsigned inject_percent;
    int unsigned snoop_ready_percent;
    int unsigned wb_ready_percent;
    int unsigned row_span;
    bit          one_bank;
  } phase_t;

  logic                          clk;
  logic                          rst_n;

  // Design ports
  logic                          lbuf_trk_wpiece_ready;
  trk_ref_t                      trk_lbuf_wpiece;
  piece_data_t                   axi_lbuf_piece_data;
  logic                          link_rx_dat_valid;
  dat_line_t                     link_rx_dat_line;
  fill_cmd_t                     trk_lbuf_fill;
  logic           [  NumBanks:0] lbuf_link_dat_free;
  trk_ref_t       [NumBanks-1:0] lbuf_trk_fill_done;
  logic                          link_reset;
  logic                          lbuf_link_dat_pending;
  lbuf_read_t                    atom_lbuf_read;
  logic                          lbuf_atom_read_ready;
  logic                          lbuf_atom_data_valid;
  trk_idx_t                      lbuf_atom_data_idx;
  line_word_t                    lbuf_atom_data;
  lbuf_write_t                   atom_lbuf_write;
  logic                          lbuf_atom_write_ready;
  lbuf_dat_read_t                snp_lbuf_read;
  logic                          lbuf_link_snp_valid;
  dat_line_t                     lbuf_link_snp_dat;
  logic                          link_lbuf_snp_ready;
  lbuf_dat_read_t                trk_lbuf_wb;
  logic                          lbuf_trk_wb_ready;
  logic                          lbuf_link_wb_valid;
  dat_line_t                     lbuf_link_wb_dat;
  logic                          link_lbuf_wb_ready;
  lbuf_read_t                    rd_lbuf_read;
  logic                          lbuf_rd_read_ready;
  logic                          lbuf_rd_data_valid;
  trk_idx_t                      lbuf_rd_data_idx;
  line_word_t                    lbuf_rd_data;
  ecc_counts_t                   lbuf_ras_ecc_counts;
  err_event_t                    lbuf_ras_error;

  rim_lbuf #(
      .UseMacros(UseMacros)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lbuf_trk_wpiece_ready(lbuf_trk_wpiece_ready),
      .trk_lbuf_wpiece      (trk_lbuf_wpiece),
      .axi_lbuf_piece_data  (axi_lbuf_piece_data),
      .link_rx_dat_valid    (link_rx_dat_valid),
      .link_rx_dat_line     (link_rx_dat_line),
      .trk_lbuf_fill        (trk_lbuf_fill),
      .lbuf_link_dat_free   (lbuf_link_dat_free),
      .lbuf_trk_fill_done   (lbuf_trk_fill_done),
      .lbuf_link_dat_pending(lbuf_link_dat_pending),
      .atom_lbuf_read       (atom_lbuf_read),
      .lbuf_atom_read_ready (lbuf_atom_read_ready),
      .lbuf_atom_data_valid (lbuf_atom_data_valid),
      .lbuf_atom_data_idx   (lbuf_atom_data_idx),
      .lbuf_atom_data       (lbuf_atom_data),
      .atom_lbuf_write      (atom_lbuf_write),
      .lbuf_atom_write_ready(lbuf_atom_write_ready),
      .snp_lbuf_read        (snp_lbuf_read),
      .lbuf_link_snp_valid  (lbuf_link_snp_valid),
      .lbuf_link_snp_dat    (lbuf_link_snp_dat),
      .link_lbuf_snp_ready  (link_lbuf_snp_ready),
      .trk_lbuf_wb          (trk_lbuf_wb),
      .lbuf_trk_wb_ready    (lbuf_trk_wb_ready),
      .lbuf_link_wb_valid   (lbuf_link_wb_valid),
      .lbuf_link_wb_dat     (lbuf_link_wb_dat),
      .link_lbuf_wb_ready   (link_lbuf_wb_ready),
      .rd_lbuf_read         (rd_lbuf_read),
      .lbuf_rd_read_ready   (lbuf_rd_read_ready),
      .lbuf_rd_data_valid   (lbuf_rd_data_valid),
      .lbuf_rd_data_idx     (lbuf_rd_data_idx),
      .lbuf_rd_data         (lbuf_rd_data),
      .link_reset           (link_reset),
      .lbuf_ras_ecc_counts  (lbuf_ras_ecc_counts),
      .lbuf_ras_error       (lbuf_ras_error)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  //--------------------------------------------------------------------------
  // Row model
  //--------------------------------------------------------------------------

  // Row contents as the specification defines them
  line_data_t     model_data          [NumRows];
  line_mask_t     model_mask          [NumRows];
  line_poison_t   model_w_poison      [NumRows];
  line_poison_t   model_line_poison   [NumRows];
  bit             model_written       [NumRows];

  // Bits flipped in the stored row since its last write
  flips_t         model_flips         [NumRows] [NumFields];

  // Row bookkeeping for legal stimulus
  bit             settled             [NumRows];
  int unsigned    write_seq           [NumRows];
  int unsigned    outstanding         [NumRows];
  bit             fill_error_open     [NumRows];
  bit             fill_open           [NumRows];
  int unsigned    fills_unreported    [NumRows];

  // Expected outputs and events
  // A row read is counted once for each kind of error it finds. Rows with
  // an uncorrectable read keep the number of log events still expected, and
  // the log events that the design drops are matched in total only, because
  // which of two banks is logged first is free.
  expected_line_t snoop_expect        [      $];
  expected_line_t wb_expect           [      $];
  expected_word_t atom_expect         [      $];
  expected_word_t data_expect         [      $];
  int unsigned    ue_expect           [NumRows];
  int unsigned    ue_expect_total;
  int unsigned    ce_expect;
  int unsigned    dat_credits;
  int unsigned    stat_credit_lines;
  int unsigned    ce_counted;
  int unsigned    ue_counted;
  int unsigned    ue_dropped;
  int unsigned    ue_seen;

  // Counts due in a given cycle, for reads of fixed latency
  bit             ecc_exact;
  int unsigned    ce_due              [longint];
  int unsigned    ue_due              [longint];

  // Statistics
  int unsigned    stat_pieces;
  int unsigned    stat_full_fills;
  int unsigned    stat_merge_fills;
  int unsigned    stat_drops;
  int unsigned    stat_atom_writes;
  int unsigned    stat_atom_overtaken;
  int unsigned    stat_snoops;
  int unsigned    stat_wbs;
  int unsigned    stat_atom_reads;
  int unsigned    stat_data_reads;
  int unsigned    stat_injections;
  int unsigned    stat_stalls;
  int unsigned    stat_dead_fills;
  int unsigned    stat_fill_reports;
  int unsigned    stat_urgent_pieces;
  int unsigned    stat_fill_first;
  int unsigned    stat_wb_held;

  longint         cycle;
  bit             in_reset;
  bit             verbose;
  rim_random      rnd;

  // Count flipped bits
  function automatic int unsigned flip_count(flips_t flips);
    return $countones(flips);
  endfunction

  // Predict a row read
  // A fill uses only the words its byte mask touches. A double flip is
  // uncorrectable and leaves the stored bits as they are, and a bad byte mask
  // reads as a full mask.
  function automatic prediction_t predict_read(trk_idx_t idx, bit fill_view);
    prediction_t p;
    int unsigned mask_flips;
    int unsigned poison_flips;
    bit mask_corrected;
    bit poison_corrected;
    bit poison_bad;
    line_poison_t word_corrected;

    mask_flips = flip_count(model_flips[idx][MaskField]);
    poison_flips = flip_count(model_flips[idx][PoisonField]);
    p.mask_bad = (mask_flips >= 2);
    mask_corrected = (mask_flips == 1);
    poison_bad = (poison_flips >= 2);
    poison_corrected = (poison_flips == 1);
    p.meta_bad = p.mask_bad || poison_bad;
    p.byte_mask = p.mask_bad ? '1 : model_mask[idx];

    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      int unsigned count;
      count = flip_count(model_flips[idx][word]);
      p.word_bad[word] = (count >= 2);
      word_corrected[word] = (count == 1);
      p.used[word] = fill_view ? (|p.byte_mask[8*word+:8]) : 1'b1;
      p.data[WordWidth*word+:WordWidth] = model_data[idx][WordWidth*word+:WordWidth];
      if (p.word_bad[word]) begin
        p.data[WordWidth*word+:WordWidth] ^= model_flips[idx][word][WordWidth-1:0];
      end
    end

    p.poison = p.meta_bad ? '1 : (model_line_poison[idx] | p.word_bad);
    p.uncorrectable = p.meta_bad || |(p.word_bad & p.used);
    p.corrected = mask_corrected || poison_corrected || |(word_corrected & p.used);
    return p;
  endfunction

  // Expect the ECC counts and log event of a read
  function automatic void expect_ecc(trk_idx_t idx, prediction_t p);
    if (p.uncorrectable) begin
      ue_expect[idx]++;
      ue_expect_total++;
    end
    if (p.corrected) begin
      ce_expect++;
    end
  endfunction

  // Record a write of a whole row
  function automatic void write_row(trk_idx_t idx, line_data_t data, line_mask_t byte_mask,
                                    line_poison_t w_poison, line_poison_t line_poison);
    model_data[idx] = data;
    model_mask[idx] = byte_mask;
    model_w_poison[idx] = w_poison;
    model_line_poison[idx] = line_poison;
    model_written[idx] = 1'b1;
    for (int unsigned field = 0; field < NumFields; field++) begin
      model_flips[idx][field] = '0;
    end
    settled[idx] = 1'b0;
    write_seq[idx]++;
  endfunction

  // Widen a byte mask
  function automatic line_data_t bit_mask(line_mask_t byte_mask);
    line_data_t bits;
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      bits[8*byte_index+:8] = {8{byte_mask[byte_index]}};
    end
    return bits;
  endfunction

  // Apply a W piece
  function automatic void model_piece(trk_idx_t idx, piece_data_t piece);
    write_row(idx, piece.data & bit_mask(piece.byte_mask), piece.byte_mask, piece.poison,
              piece.poison);
  endfunction

  // Apply a full fill
  function automatic void model_full_fill(trk_idx_t idx, line_data_t data, line_poison_t poison);
    write_row(idx, data, '0, '0, poison);
  endfunction

  // Apply a merging fill
  // Line poison per word follows the specification's table: the W poison
  // under a full mask, the fill's poison under no mask, their OR otherwise.
  function automatic void model_merge_fill(trk_idx_t idx, line_data_t data, line_poison_t poison);
    prediction_t p;
    line_data_t keep;
    line_poison_t w_poison;
    line_poison_t line_poison;
    bit had_flips;

    p = predict_read(idx, 1'b1);
    expect_ecc(idx, p);
    had_flips = 1'b0;
    for (int unsigned field = 0; field < NumFields; field++) begin
      had_flips = had_flips || (model_flips[idx][field] != '0);
    end

    keep = bit_mask(p.byte_mask);
    w_poison = p.meta_bad ? '1 : (model_w_poison[idx] | (p.word_bad & p.used));
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      logic [7:0] covered;
      covered = p.byte_mask[8*word+:8];
      if (p.meta_bad) begin
        line_poison[word] = 1'b1;
      end else if (&covered) begin
        line_poison[word] = w_poison[word];
      end else if (covered == '0) begin
        line_poison[word] = poison[word];
      end else begin
        line_poison[word] = w_poison[word] | poison[word];
      end
    end
    write_row(idx, (p.data & keep) | (data & ~keep), p.byte_mask, w_poison, line_poison);
    if (had_flips) begin
      fill_error_open[idx] = 1'b1;
    end
  endfunction

  // Expected line for snoop or write-back data
  function automatic expected_line_t expect_line(trk_idx_t idx, dat_header_t header);
    expected_line_t e;
    prediction_t p;
    e.idx = idx;
    e.header = header;
    e.seq = write_seq[idx];
    e.reads_row = (header.opcode != DAT_WRITE_BACK_CANCEL);
    e.byte_mask = '0;
    e.poison = '0;
    e.data = '0;
    e.skip_words = '0;
    if (e.reads_row) begin
      p = predict_read(idx, 1'b0);
      expect_ecc(idx, p);
      e.poison = p.poison;
      e.data = p.data;
      e.skip_words = p.word_bad;
      // WritePtl data carries the W poison, and a bad word only where the
      // mask sends some of its bytes
      if (header.opcode == DAT_WRITE_PTL) begin
        e.byte_mask = p.byte_mask;
        e.poison = p.meta_bad ? '1 : model_w_poison[idx];
        for (int unsigned word = 0; word < WordsPerLine; word++) begin
          if (p.word_bad[word] && (|p.byte_mask[8*word+:8])) begin
            e.poison[word] = 1'b1;
          end
        end
      end
    end
    return e;
  endfunction

  // Expected atomic or R data
  function automatic expected_word_t expect_word(trk_idx_t idx);
    expected_word_t e;
    prediction_t p;
    p = predict_read(idx, 1'b0);
    expect_ecc(idx, p);
    e.idx = idx;
    e.poison = p.poison;
    e.data = p.data;
    e.skip_words = p.word_bad;
    e.due = cycle + 2;
    e.seq = write_seq[idx];

    // The counts leave with the data
    if (ecc_exact) begin
      ce_due[e.due] = (ce_due.exists(e.due) ? ce_due[e.due] : 0) + 32'(p.corrected);
      ue_due[e.due] = (ue_due.exists(e.due) ? ue_due[e.due] : 0) + 32'(p.uncorrectable);
    end
    return e;
  endfunction

  // Compare data word by word
  function automatic bit data_matches(line_data_t got, line_data_t want, line_poison_t skip);
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      if (!skip[word] && (got[WordWidth*word+:WordWidth] != want[WordWidth*word+:WordWidth])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Close a read of a row
  // A row whose read returned with no write since is known to hold every
  // earlier write, so snoops and injections may use it.
  function automatic void read_returned(trk_idx_t idx, int unsigned seq, bit reads_row);
    if (outstanding[idx] > 0) begin
      outstanding[idx]--;
    end
    if (reads_row && (write_seq[idx] == seq)) begin
      settled[idx] = 1'b1;
      fill_error_open[idx] = 1'b0;
      fill_open[idx] = 1'b0;
    end
  endfunction

  // Check a line leaving on a DAT output
  function automatic void check_line(string port, dat_line_t got, ref expected_line_t queue[$]);
    expected_line_t e;
    if (queue.size() == 0) begin
      rim_check::check(1'b0, $sformatf("%s: line with no request outstanding", port));
      return;
    end
    e = queue.pop_front();
    rim_check::check(got.header == e.header, $sformatf(
                     "%s row %0d: header %h, expected %h", port, e.idx, got.header, e.header));
    rim_check::check(
        got.byte_mask == e.byte_mask, $sformatf(
        "%s row %0d: byte mask %h, expected %h", port, e.idx, got.byte_mask, e.byte_mask));
    rim_check::check(got.poison == e.poison, $sformatf(
                     "%s row %0d: poison %b, expected %b", port, e.idx, got.poison, e.poison));
    rim_check::check(data_matches(got.data, e.data, e.skip_words), $sformatf(
                     "%s row %0d: data differs from the row model", port, e.idx));
    read_returned(e.idx, e.seq, e.reads_row);
  endfunction

  // Check atomic or R data
  function automatic void check_word(string port, trk_idx_t idx, line_word_t got,
                                     ref expected_word_t queue[$]);
    expected_word_t e;
    if (queue.size() == 0) begin
      rim_check::check(1'b0, $sformatf("%s: data with no read outstanding", port));
      return;
    end
    e = queue.pop_front();
    rim_check::check(e.due == cycle, $sformatf(
                     "%s row %0d: data at cycle %0d, expected %0d", port, e.idx, cycle, e.due));
    rim_check::check(idx == e.idx, $sformatf("%s: row %0d, expected %0d", port, idx, e.idx));
    rim_check::check(got.poison == e.poison, $sformatf(
                     "%s row %0d: poison %b, expected %b", port, e.idx, got.poison, e.poison));
    rim_check::check(data_matches(got.data, e.data, e.skip_words), $sformatf(
                     "%s row %0d: data differs from the row model", port, e.idx));
    read_returned(e.idx, e.seq, 1'b1);
  endfunction

  //--------------------------------------------------------------------------
  // Error injection
  //--------------------------------------------------------------------------

  // Flip stored bits of one row through the RAM model
  int unsigned inject_count;
  int unsigned inject_bank;
  row_addr_t   inject_row;
  row_flips_t  inject_flips;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_inject
    if (!UseMacros) begin : gen_array
      always @(inject_count) begin
        if (inject_bank == bank) begin
          dut.gen_bank[bank].u_bank.u_ram.gen_array.memory_q[inject_row] =
              dut.gen_bank[bank].u_bank.u_ram.gen_array.memory_q[inject_row] ^ inject_flips;
        end
      end
    end else begin : gen_macros
      localparam int unsigned MacroWidth = (BankRows == 32) ? 46 : 64;
      localparam int unsigned Columns = (RowCodeWidth + MacroWidth - 1) / MacroWidth;
      localparam int unsigned PaddedWidth = Columns * MacroWidth;
      for (genvar column = 0; column < Columns; column++) begin : gen_column
        if (BankRows == 128) begin : gen_128
          always @(inject_count) begin
            logic [PaddedWidth-1:0] padded;
            padded = PaddedWidth'(inject_flips);
            if (inject_bank == bank) begin
              dut.gen_bank[bank].u_bank.u_ram.gen_macros.gen_column[column].gen_128.u_macro.memory_q[inject_row] =
                  dut.gen_bank[bank].u_bank.u_ram.gen_macros.gen_column[column].gen_128.u_macro.memory_q[inject_row] ^
                  padded[MacroWidth*column+:MacroWidth];
            end
          end
        end else if (BankRows == 64) begin : gen_64
          always @(inject_count) begin
            logic [PaddedWidth-1:0] padded;
            padded = PaddedWidth'(inject_flips);
            if (inject_bank == bank) begin
              dut.gen_bank[bank].u_bank.u_ram.gen_macros.gen_column[column].gen_64.u_macro.memory_q[inject_row] =
                  dut.gen_bank[bank].u_bank.u_ram.gen_macros.gen_column[column].gen_64.u_macro.memory_q[inject_row] ^
                  padded[MacroWidth*column+:MacroWidth];
            end
          end
        end else begin : gen_32
          always @(inject_count) begin
            logic [PaddedWidth-1:0] padded;
            padded = PaddedWidth'(inject_flips);
            if (inject_bank == bank) begin
              dut.gen_bank[bank].u_bank.u_ram.gen_macros.gen_column[column].gen_32.u_macro.memory_q[inject_row] =
                  dut.gen_bank[bank].u_bank.u_ram.gen_macros.gen_column[column].gen_32.u_macro.memory_q[inject_row] ^
                  padded[MacroWidth*column+:MacroWidth];
            end
          end
        end
      end
    end
  end

  // Place flips of one field in the stored row
  function automatic row_flips_t field_flips(int unsigned field, flips_t flips);
    row_flips_t row;
    row = '0;
    if (field < WordsPerLine) begin
      row[CodeWidth*field+:CodeWidth] = flips;
    end else if (field == MaskField) begin
      row[MaskFieldBase+:CodeWidth] = flips;
    end else begin
      row[PoisonFieldBase+:PoisonStoredBits] = flips[PoisonStoredBits-1:0];
    end
    return row;
  endfunction

  // Inject one or two flips into a clean field
  task automatic inject(trk_idx_t idx, int unsigned field, int unsigned flips);
    flips_t pattern;
    int unsigned width;
    int unsigned first;
    int unsigned second;
    width = (field == PoisonField) ? PoisonStoredBits : CodeWidth;
    first = rnd.below(width);
    second = (first + 1 + rnd.below(width - 1)) % width;
    pattern = '0;
    pattern[first] = 1'b1;
    if (flips > 1) begin
      pattern[second] = 1'b1;
    end
    model_flips[idx][field] = pattern;
    inject_bank = int'(bank_of(idx));
    inject_row = row_of(idx);
    inject_flips = field_flips(field, pattern);
    inject_count++;
    stat_injections++;

    // Let the flip land before the next one or the next clock edge
    #1;
  endtask

  //--------------------------------------------------------------------------
  // Monitor
  //--------------------------------------------------------------------------

  dat_line_t rx_line_q;
  bit wb_taken;
  bit atom_read_taken;
  bit data_read_taken;
  bit atom_write_taken;
  bit atom_write_overtaken;
  int unsigned snoops_in_flight;

  always @(posedge clk) begin
    wb_taken = 1'b0;
    atom_read_taken = 1'b0;
    data_read_taken = 1'b0;
    atom_write_taken = 1'b0;

    if (in_reset) begin
      // Ports stay closed in reset
      rim_check::check(
          !lbuf_trk_wpiece_ready && !lbuf_trk_wb_ready && !lbuf_atom_read_ready &&
                       !lbuf_rd_read_ready && !lbuf_atom_write_ready,
          "a ready is high in reset");
      rim_check::check(
          !lbuf_link_snp_valid && !lbuf_link_wb_valid && !lbuf_atom_data_valid &&
                       !lbuf_rd_data_valid && !lbuf_ras_error.valid && lbuf_ras_ecc_counts == '0,
          "an output valid or ECC count is high in reset");
    end else begin
      cycle++;

      // Reads see the row before any write of the same cycle
      if (snp_lbuf_read.valid) begin
        snoop_expect.push_back(expect_line(snp_lbuf_read.idx, snp_lbuf_read.header));
        outstanding[snp_lbuf_read.idx]++;
        snoops_in_flight++;
        stat_snoops++;
      end
      if (trk_lbuf_wb.valid && lbuf_trk_wb_ready) begin
        wb_expect.push_back(expect_line(trk_lbuf_wb.idx, trk_lbuf_wb.header));
        outstanding[trk_lbuf_wb.idx]++;
        wb_taken = 1'b1;
        stat_wbs++;
      end
      if (atom_lbuf_read.valid && lbuf_atom_read_ready) begin
        atom_expect.push_back(expect_word(atom_lbuf_read.idx));
        outstanding[atom_lbuf_read.idx]++;
        atom_read_taken = 1'b1;
        stat_atom_reads++;
      end else if (atom_lbuf_read.valid) begin
        stat_stalls++;
      end
      if (rd_lbuf_read.valid && lbuf_rd_read_ready) begin
        data_expect.push_back(expect_word(rd_lbuf_read.idx));
        outstanding[rd_lbuf_read.idx]++;
        data_read_taken = 1'b1;
        stat_data_reads++;
      end else if (rd_lbuf_read.valid) begin
        stat_stalls++;
      end

      // Writes in the order the design performs them in one cycle
      // An atomic write still waiting when a fill of its row is commanded
      // is dropped, and the row keeps the fill.
      if (atom_lbuf_write.valid && lbuf_atom_write_ready) begin
        if (atom_write_overtaken) begin
          stat_atom_overtaken++;
        end else begin
          write_row(atom_lbuf_write.idx, atom_lbuf_write.data, '0, '0, atom_lbuf_write.poison);
        end
        atom_write_taken = 1'b1;
        atom_write_overtaken = 1'b0;
        stat_atom_writes++;
      end
      if (trk_lbuf_wpiece.valid) begin
        rim_check::check(lbuf_trk_wpiece_ready, "W piece sent without ready");
        model_piece(trk_lbuf_wpiece.idx, axi_lbuf_piece_data);
        stat_pieces++;
      end
      if (trk_lbuf_fill.valid && (trk_lbuf_fill.mode != FILL_DROP)) begin
        fill_open[trk_lbuf_fill.idx] = 1'b1;
        fills_unreported[trk_lbuf_fill.idx]++;
        if (atom_lbuf_write.valid && !atom_write_taken &&
            (atom_lbuf_write.idx == trk_lbuf_fill.idx)) begin
          atom_write_overtaken = 1'b1;
        end
      end
      if (trk_lbuf_fill.valid) begin
        unique case (trk_lbuf_fill.mode)
          FILL_FULL: begin
            model_full_fill(trk_lbuf_fill.idx, rx_line_q.data,
                            rx_line_q.poison | {WordsPerLine{trk_lbuf_fill.data_error}});
            stat_full_fills++;
          end
          FILL_MERGE: begin
            model_merge_fill(trk_lbuf_fill.idx, rx_line_q.data,
                             rx_line_q.poison | {WordsPerLine{trk_lbuf_fill.data_error}});
            stat_merge_fills++;
          end
          default: stat_drops++;
        endcase
      end

      // Row writes of fills
      // A fill that a newer W piece overwrote while queued reports nothing.
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (lbuf_trk_fill_done[bank].valid) begin
          trk_idx_t row;
          row = lbuf_trk_fill_done[bank].idx;
          rim_check::check(bank_of(row) == bank_t'(bank), $sformatf(
                           "fill of row %0d reported by bank %0d", row, bank));
          rim_check::check(fills_unreported[row] > 0, $sformatf(
                           "row write reported for row %0d without a fill", row));
          if (fills_unreported[row] > 0) begin
            fills_unreported[row]--;
          end
          stat_fill_reports++;
        end
      end

      // Outputs
      if (lbuf_link_snp_valid && link_lbuf_snp_ready) begin
        check_line("snoop data", lbuf_link_snp_dat, snoop_expect);
        snoops_in_flight--;
      end
      if (lbuf_link_wb_valid && link_lbuf_wb_ready) begin
        check_line("write-back data", lbuf_link_wb_dat, wb_expect);
      end
      if (lbuf_atom_data_valid) begin
        check_word("atomic data", lbuf_atom_data_idx, lbuf_atom_data, atom_expect);
      end
      if (lbuf_rd_data_valid) begin
        check_word("R data", lbuf_rd_data_idx, lbuf_rd_data, data_expect);
      end
      if ((atom_expect.size() > 0) && (atom_expect[0].due < cycle)) begin
        rim_check::check(1'b0, $sformatf("atomic data for row %0d missing", atom_expect[0].idx));
        void'(atom_expect.pop_front());
      end
      if ((data_expect.size() > 0) && (data_expect[0].due < cycle)) begin
        rim_check::check(1'b0, $sformatf("R data for row %0d missing", data_expect[0].idx));
        void'(data_expect.pop_front());
      end

      // DAT credits
      // A link reset grants the whole receive buffer again.
      if (link_reset) begin
        dat_credits = DatRxDepth;
      end else begin
        for (int unsigned line = 0; line <= NumBanks; line++) begin
          if (lbuf_link_dat_free[line]) begin
            dat_credits += BeatsPerLine;
            stat_credit_lines++;
          end
        end
        rim_check::check(
            dat_credits <= DatRxDepth, $sformatf(
            "%0d DAT credits returned, more than the %0d of the buffer", dat_credits, DatRxDepth));
      end

      // ECC counts
      rim_check::check(
          32'(lbuf_ras_ecc_counts.corrected) <= NumBanks &&
          32'(lbuf_ras_ecc_counts.uncorrected) <= NumBanks &&
          lbuf_ras_ecc_counts.dropped <= lbuf_ras_ecc_counts.uncorrected,
          $sformatf("ECC counts out of range: %p", lbuf_ras_ecc_counts));
      ce_counted += 32'(lbuf_ras_ecc_counts.corrected);
      ue_counted += 32'(lbuf_ras_ecc_counts.uncorrected);
      ue_dropped += 32'(lbuf_ras_ecc_counts.dropped);
      if (ecc_exact) begin
        int unsigned ce_now;
        int unsigned ue_now;
        ce_now = ce_due.exists(cycle) ? ce_due[cycle] : 0;
        ue_now = ue_due.exists(cycle) ? ue_due[cycle] : 0;
        rim_check::check(
            32'(lbuf_ras_ecc_counts.corrected) == ce_now &&
            32'(lbuf_ras_ecc_counts.uncorrected) == ue_now,
            $sformatf(
            "cycle %0d: ECC counts %0d corrected and %0d uncorrected, expected %0d and %0d",
            cycle,
            lbuf_ras_ecc_counts.corrected,
            lbuf_ras_ecc_counts.uncorrected,
            ce_now,
            ue_now
            ));
        ce_due.delete(cycle);
        ue_due.delete(cycle);
      end

      // Uncorrectable log events
      if (lbuf_ras_error.valid) begin
        rim_check::check(lbuf_ras_error.code == ERR_ECC_UNCORRECTED, $sformatf(
                         "log event with code %0d", lbuf_ras_error.code));
        rim_check::check(ue_expect[lbuf_ras_error.idx] > 0, $sformatf(
                         "unexpected uncorrectable log event for row %0d", lbuf_ras_error.idx));
        if (ue_expect[lbuf_ras_error.idx] > 0) begin
          ue_expect[lbuf_ras_error.idx]--;
        end
        ue_seen++;
        rim_check::check(lbuf_ras_error.stream == '0 && lbuf_ras_error.line_addr == '0,
                         "log event carries a stream or line");
      end
    end
  end

  // Count internal corner cases of bank 0
  // These only show that the run reached them. Every result is still checked
  // against the row model at the ports.
  always @(posedge clk) begin
    if (!in_reset) begin
      stat_dead_fills += 32'(dut.gen_bank[0].u_bank.fill_head_dead);
      stat_urgent_pieces += 32'(dut.gen_bank[0].u_bank.piece_urgent);
      stat_fill_first += 32'(dut.gen_bank[0].u_bank.fill_merge_first);
      stat_wb_held += 32'(dut.wb_hold_valid_q);
    end
  end

  // Register the line for the fill command
  always @(posedge clk) begin
    if (link_rx_dat_valid) begin
      rx_line_q <= link_rx_dat_line;
    end
  end

  //--------------------------------------------------------------------------
  // Stimulus
  //--------------------------------------------------------------------------

  phase_t      phase;
  bit          fill_due;
  bit          locked             [NumRows];
  bit          wb_pending;
  bit          atom_read_pending;
  bit          data_read_pending;
  bit          atom_write_pending;
  int unsigned rx_gap;

  // Random wide values
  function automatic line_data_t random_line();
    line_data_t value;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      value[WordWidth*word+:WordWidth] = rnd.next64();
    end
    return value;
  endfunction

  // Byte masks with whole, partial and empty words
  function automatic line_mask_t random_mask();
    line_mask_t byte_mask;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      unique case (rnd.below(
          4
      ))
        0: byte_mask[8*word+:8] = '0;
        1: byte_mask[8*word+:8] = '1;
        default: byte_mask[8*word+:8] = 8'(rnd.next64());
      endcase
    end
    if (rnd.chance(10)) begin
      byte_mask = '1;
    end
    return byte_mask;
  endfunction

  function automatic line_poison_t random_poison(int unsigned percent);
    line_poison_t poison;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      poison[word] = rnd.chance(percent);
    end
    return poison;
  endfunction

  // Pick a row of the phase's range
  function automatic trk_idx_t random_row();
    int unsigned span;
    int unsigned pick;
    span = phase.one_bank ? (NumRows / NumBanks) : NumRows;
    if ((phase.row_span != 0) && (phase.row_span < span)) begin
      span = phase.row_span;
    end
    pick = rnd.below(span);
    return trk_idx_t'(phase.one_bank ? pick * NumBanks : pick);
  endfunction

  // Rows a write may take
  // A row with an accepted read still open is left alone, since a request
  // waits only for writes that were accepted before it.
  function automatic bit write_allowed(trk_idx_t idx);
    return !locked[idx] && (outstanding[idx] == 0) && !(wb_pending && trk_lbuf_wb.idx == idx);
  endfunction

  function automatic bit row_idle(trk_idx_t idx);
    return model_written[idx] && settled[idx] && !locked[idx] && (outstanding[idx] == 0) &&
        !(wb_pending && trk_lbuf_wb.idx == idx) &&
        !(atom_write_pending && atom_lbuf_write.idx == idx) &&
        !(atom_read_pending && atom_lbuf_read.idx == idx) &&
        !(data_read_pending && rd_lbuf_read.idx == idx);
  endfunction

  // Try a few random rows against a rule
  typedef enum {
    RULE_WRITE,
    RULE_PIECE,
    RULE_ATOM_WRITE,
    RULE_MERGE,
    RULE_READ,
    RULE_SNOOP,
    RULE_IDLE
  } rule_e;

  function automatic bit row_fits(trk_idx_t idx, rule_e rule);
    unique case (rule)
      RULE_WRITE: return write_allowed(idx);
      RULE_PIECE:
      return write_allowed(
          idx
      ) && !fill_error_open[idx] && !(atom_write_pending && atom_lbuf_write.idx == idx);
      RULE_ATOM_WRITE: return write_allowed(idx) && !fill_open[idx];
      RULE_MERGE: return write_allowed(idx) && model_written[idx];
      RULE_READ: return model_written[idx];
      RULE_SNOOP:
      return model_written[idx] && settled[idx] && !locked[idx] &&
          !(atom_write_pending && atom_lbuf_write.idx == idx);
      default: return row_idle(idx);
    endcase
  endfunction

  function automatic bit find_row(rule_e rule, output trk_idx_t idx);
    for (int unsigned attempt = 0; attempt < 24; attempt++) begin
      idx = random_row();
      if (row_fits(idx, rule)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Random header of a DAT read
  function automatic dat_header_t random_header(dat_opcode_e opcode);
    dat_header_t header;
    header.opcode = opcode;
    header.err = RESP_OK;
    header.home = home_t'(rnd.next64());
    header.txn_id = txn_id_t'(rnd.next64());
    header.beat = 1'b0;
    header.poison = 8'(rnd.next64());
    return header;
  endfunction

  // Drive every input idle
  task automatic drive_idle();
    trk_lbuf_wpiece = '0;
    axi_lbuf_piece_data = '0;
    link_rx_dat_valid = 1'b0;
    link_rx_dat_line = '0;
    link_reset = 1'b0;
    trk_lbuf_fill = '0;
    atom_lbuf_read = '0;
    atom_lbuf_write = '0;
    snp_lbuf_read = '0;
    trk_lbuf_wb = '0;
    rd_lbuf_read = '0;
    link_lbuf_snp_ready = 1'b0;
    link_lbuf_wb_ready = 1'b0;
    fill_due = 1'b0;
    rx_gap = 0;
    wb_pending = 1'b0;
    atom_read_pending = 1'b0;
    data_read_pending = 1'b0;
    atom_write_pending = 1'b0;
  endtask

  // One cycle of random traffic
  task automatic random_cycle(bit issue);
    trk_idx_t idx;

    for (int unsigned row = 0; row < NumRows; row++) begin
      locked[row] = 1'b0;
    end

    // Retire taken requests
    if (wb_taken) begin
      wb_pending  = 1'b0;
      trk_lbuf_wb = '0;
    end
    if (atom_read_taken) begin
      atom_read_pending = 1'b0;
      atom_lbuf_read = '0;
    end
    if (data_read_taken) begin
      data_read_pending = 1'b0;
      rd_lbuf_read = '0;
    end
    if (atom_write_taken) begin
      atom_write_pending = 1'b0;
      atom_lbuf_write = '0;
    end
    trk_lbuf_wpiece = '0;
    snp_lbuf_read   = '0;

    // Fill command for the line of the last cycle
    trk_lbuf_fill   = '0;
    if (fill_due) begin
      fill_due = 1'b0;
      trk_lbuf_fill.valid = 1'b1;
      trk_lbuf_fill.data_error = rnd.chance(10);
      trk_lbuf_fill.mode = FILL_DROP;
      trk_lbuf_fill.idx = random_row();
      if (!rnd.chance(15)) begin
        if (rnd.chance(phase.merge_percent) && find_row(RULE_MERGE, idx)) begin
          trk_lbuf_fill.mode = FILL_MERGE;
          trk_lbuf_fill.idx = idx;
          locked[idx] = 1'b1;
        end else if (find_row(RULE_WRITE, idx)) begin
          trk_lbuf_fill.mode = FILL_FULL;
          trk_lbuf_fill.idx = idx;
          locked[idx] = 1'b1;
        end
      end
    end

    if (issue) begin
      // W piece
      if (lbuf_trk_wpiece_ready && rnd.chance(
              phase.piece_percent
          ) && find_row(
              RULE_PIECE, idx
          )) begin
        trk_lbuf_wpiece = '{valid: 1'b1, idx: idx};
        axi_lbuf_piece_data.byte_mask = random_mask();
        axi_lbuf_piece_data.poison = random_poison(10);
        axi_lbuf_piece_data.data = random_line();
        locked[idx] = 1'b1;
      end

      // Atomic write
      // The ALU reads a row only once every earlier write has landed, so an
      // atomic write never finds a fill of its row still open. A W piece never
      // comes for a row whose atomic write waits.
      if (!atom_write_pending && rnd.chance(
              phase.atom_write_percent
          ) && find_row(
              RULE_ATOM_WRITE, idx
          )) begin
        atom_lbuf_write = '{
            valid: 1'b1,
            idx: idx,
            poison: random_poison(10),
            data: random_line()
        };
        atom_write_pending = 1'b1;
        locked[idx] = 1'b1;
      end

      // Write-back, WritePtl or cancel
      // A write-back is never accepted for a row that a write is waiting for,
      // because the tracker sends it only for a committed row.
      if (!wb_pending && rnd.chance(
              phase.wb_percent
          ) && find_row(
              RULE_READ, idx
          ) && !locked[idx] && !(atom_write_pending && atom_lbuf_write.idx == idx)) begin
        unique case (rnd.below(
            5
        ))
          0: trk_lbuf_wb.header = random_header(DAT_WRITE_BACK_CANCEL);
          1, 2: trk_lbuf_wb.header = random_header(DAT_WRITE_PTL);
          default: trk_lbuf_wb.header = random_header(DAT_WRITE_BACK);
        endcase
        trk_lbuf_wb.valid = 1'b1;
        trk_lbuf_wb.idx = idx;
        wb_pending = 1'b1;
      end

      // Atomic and R data reads
      if (!atom_read_pending && rnd.chance(
              phase.atom_read_percent
          ) && find_row(
              RULE_READ, idx
          )) begin
        atom_lbuf_read = '{valid: 1'b1, idx: idx};
        atom_read_pending = 1'b1;
      end
      if (!data_read_pending && rnd.chance(
              phase.data_read_percent
          ) && find_row(
              RULE_READ, idx
          )) begin
        rd_lbuf_read = '{valid: 1'b1, idx: idx};
        data_read_pending = 1'b1;
      end

      // Snoop data on a settled row
      if ((snoops_in_flight < SnoopQueueDepth) && rnd.chance(
              phase.snoop_percent
          ) && find_row(
              RULE_SNOOP, idx
          )) begin
        snp_lbuf_read = '{valid: 1'b1, idx: idx, header: random_header(DAT_SNP_RESP_DATA)};
        locked[idx]   = 1'b1;
      end

      // Flip stored bits of an idle row
      if (rnd.chance(phase.inject_percent) && find_row(RULE_IDLE, idx)) begin
        int unsigned field;
        field = rnd.below(NumFields);
        if (model_flips[idx][field] == '0) begin
          inject(idx, field, rnd.chance(40) ? 2 : 1);
        end
      end

      // Fabric data for a fill next cycle
      // The Small build receives a line in two flits, so at most every other
      // cycle, and the mesh sends a line only with a DAT credit per flit.
      link_rx_dat_valid = 1'b0;
      if (rx_gap > 0) begin
        rx_gap--;
      end else if ((dat_credits >= BeatsPerLine) && rnd.chance(phase.fill_percent)) begin
        rx_gap = BeatsPerLine - 1;
        dat_credits -= BeatsPerLine;
        link_rx_dat_valid = 1'b1;
        link_rx_dat_line.header = random_header(DAT_COMP_DATA);
        link_rx_dat_line.byte_mask = 64'(rnd.next64());
        link_rx_dat_line.poison = random_poison(10);
        link_rx_dat_line.data = random_line();
        fill_due = 1'b1;
      end
    end else begin
      link_rx_dat_valid = 1'b0;
    end

    // Link backpressure
    link_lbuf_snp_ready = rnd.chance(phase.snoop_ready_percent);
    link_lbuf_wb_ready  = rnd.chance(phase.wb_ready_percent);
  endtask

  // Run a phase of random traffic
  task automatic run_phase(phase_t knobs);
    phase = knobs;
    $display("%s: phase %s, %0d cycles", TestName, knobs.name, knobs.cycles);
    for (int unsigned step = 0; step < knobs.cycles; step++) begin
      @(negedge clk);
      random_cycle(1'b1);
      if (((step % 5000) == 4999) || (verbose && ((step % 50) == 49))) begin
        $display("%s:   %0d cycles, %0d checks, %0d errors", TestName, step + 1,
                 rim_check::check_count, rim_check::error_count);
      end
    end
  endtask

  // Let every request finish
  task automatic drain();
    phase.snoop_ready_percent = 100;
    phase.wb_ready_percent = 100;
    for (int unsigned step = 0; step < DrainLimit; step++) begin
      @(negedge clk);
      random_cycle(1'b0);
      if (!fill_due && !wb_pending && !atom_read_pending && !data_read_pending &&
          !atom_write_pending && (snoop_expect.size() == 0) && (wb_expect.size() == 0) &&
          (atom_expect.size() == 0) && (data_expect.size() == 0) &&
          (dat_credits == DatRxDepth) && (step > 16)) begin
        break;
      end
    end
    rim_check::check(dat_credits == DatRxDepth, $sformatf(
                     "%0d of %0d DAT credits back after drain", dat_credits, DatRxDepth));
    rim_check::check(!lbuf_link_dat_pending, "outgoing data still pending after drain");
    rim_check::check(!wb_pending && !atom_read_pending && !data_read_pending && !atom_write_pending,
                     "a request was never accepted");
    rim_check::check(snoop_expect.size() == 0, "snoop data missing after drain");
    rim_check::check(wb_expect.size() == 0, "write-back data missing after drain");
    rim_check::check(atom_expect.size() == 0 && data_expect.size() == 0,
                     "read data missing after drain");
  endtask

  // Compare the ECC counts and log events
  // Every uncorrectable read is either logged or reported as dropped, so the
  // rows still waiting for a log event are exactly the dropped ones.
  task automatic check_events(string when);
    int unsigned missing;
    missing = 0;
    for (int unsigned row = 0; row < NumRows; row++) begin
      missing += ue_expect[row];
    end
    rim_check::check(ce_counted == ce_expect, $sformatf(
                     "%s: %0d corrected reads counted, expected %0d", when, ce_counted, ce_expect));
    rim_check::check(
        ue_counted == ue_expect_total, $sformatf(
        "%s: %0d uncorrectable reads counted, expected %0d", when, ue_counted, ue_expect_total));
    rim_check::check(
        missing == ue_dropped, $sformatf(
        "%s: %0d uncorrectable log events missing, %0d reported dropped", when, missing, ue_dropped
        ));
    rim_check::check(ue_seen + ue_dropped == ue_expect_total, $sformatf(
                     "%s: %0d logged and %0d dropped of %0d uncorrectable reads",
                     when,
                     ue_seen,
                     ue_dropped,
                     ue_expect_total
                     ));
    $display("%s: %s: %0d corrected and %0d uncorrectable reads counted, %0d logged, %0d dropped",
             TestName, when, ce_counted, ue_counted, ue_seen, ue_dropped);
  endtask

  //--------------------------------------------------------------------------
  // Directed sequences
  //--------------------------------------------------------------------------

  // Write a W piece when the buffer has room
  task automatic do_piece(trk_idx_t idx, line_mask_t byte_mask, line_poison_t poison,
                          line_data_t data);
    @(negedge clk);
    while (!lbuf_trk_wpiece_ready) begin
      @(negedge clk);
    end
    trk_lbuf_wpiece = '{valid: 1'b1, idx: idx};
    axi_lbuf_piece_data = '{byte_mask: byte_mask, poison: poison, data: data};
    @(negedge clk);
    trk_lbuf_wpiece = '0;
  endtask

  // Send fabric data and its fill command
  task automatic do_fill(trk_idx_t idx, fill_mode_e mode, line_poison_t poison, bit data_error,
                         line_data_t data);
    @(negedge clk);
    while (dat_credits < BeatsPerLine) begin
      @(negedge clk);
    end
    dat_credits -= BeatsPerLine;
    link_rx_dat_valid = 1'b1;
    link_rx_dat_line = '{
        header: random_header(DAT_COMP_DATA),
        byte_mask: '0,
        poison: poison,
        data: data
    };
    @(negedge clk);
    link_rx_dat_valid = 1'b0;
    trk_lbuf_fill = '{valid: 1'b1, idx: idx, mode: mode, data_error: data_error};
    @(negedge clk);
    trk_lbuf_fill = '0;
  endtask

  // Read a row for R data and return what came back
  task automatic do_data_read(trk_idx_t idx, output line_word_t word);
    @(negedge clk);
    rd_lbuf_read = '{valid: 1'b1, idx: idx};
    @(negedge clk);
    while (!data_read_taken) begin
      @(negedge clk);
    end
    rd_lbuf_read = '0;
    while (!lbuf_rd_data_valid) begin
      @(negedge clk);
    end
    word = lbuf_rd_data;
  endtask

  // Poison of a merged word, spelled out from the specification's table
  task automatic directed_poison();
    line_word_t word;
    trk_idx_t   row;
    line_data_t piece_data;
    line_data_t fabric_data;

    $display("%s: directed poison merge", TestName);
    row = trk_idx_t'(5);
    piece_data = random_line();
    fabric_data = random_line();

    // Word 0 fully masked, word 1 partly, words 2 to 7 not at all
    do_piece(row, 64'h0000_0000_0000_0FFF, 8'b0000_0111, piece_data);
    do_fill(row, FILL_MERGE, 8'b0000_1110, 1'b0, fabric_data);
    do_data_read(row, word);
    rim_check::check(word.poison == 8'b0000_1111, $sformatf(
                     "poisoned merge: line poison %b, expected 00001111", word.poison));
    rim_check::check(word.data[63:0] == piece_data[63:0], "poisoned merge: word 0 not from W");
    rim_check::check(
        word.data[95:64] == piece_data[95:64] && word.data[127:96] == fabric_data[127:96],
        "poisoned merge: word 1 not split at the mask");
    rim_check::check(word.data[511:128] == fabric_data[511:128],
                     "poisoned merge: unmasked words not from the fabric");

    // Clean re-fill after a loss keeps only the W poison
    do_fill(row, FILL_MERGE, 8'b0000_0000, 1'b0, fabric_data);
    do_data_read(row, word);
    rim_check::check(word.poison == 8'b0000_0011, $sformatf(
                     "clean re-fill: line poison %b, expected 00000011", word.poison));

    // A data error poisons every unmasked word
    do_fill(row, FILL_MERGE, 8'b0000_0000, 1'b1, fabric_data);
    do_data_read(row, word);
    rim_check::check(word.poison == 8'b1111_1111, $sformatf(
                     "data error fill: line poison %b, expected 11111111", word.poison));

    // A full-line write keeps its W poison as line poison
    do_piece(row, '1, 8'b1000_0001, piece_data);
    do_data_read(row, word);
    rim_check::check(word.poison == 8'b1000_0001 && word.data == piece_data,
                     "full-line write: poison or data differs");
  endtask

  // An uncorrectable word found by a fill stays poisoned through re-fills
  task automatic directed_fill_error();
    line_word_t word;
    trk_idx_t row;
    int unsigned ue_before;

    $display("%s: directed uncorrectable error under a fill", TestName);
    row = trk_idx_t'(NumRows - 3);

    // Word 1 partly masked and clean, word 2 unmasked
    do_piece(row, 64'h0000_0000_0000_0F00, 8'b0000_0000, random_line());
    do_data_read(row, word);
    rim_check::check(word.poison == '0, "fill error: row poisoned before the injection");

    @(negedge clk);
    inject(row, 1, 2);
    inject(row, 2, 2);
    ue_before = ue_seen;
    do_fill(row, FILL_MERGE, 8'b0000_0000, 1'b0, random_line());
    repeat (8) @(posedge clk);
    rim_check::check(ue_seen == ue_before + 1,
                     "fill error: one uncorrectable event expected for the used word only");
    do_data_read(row, word);
    rim_check::check(word.poison == 8'b0000_0010, $sformatf(
                     "fill error: line poison %b, expected 00000010", word.poison));

    // Re-fill clean, the W poison set by the error remains
    do_fill(row, FILL_MERGE, 8'b0000_0000, 1'b0, random_line());
    do_data_read(row, word);
    rim_check::check(word.poison == 8'b0000_0010, $sformatf(
                     "fill error re-fill: line poison %b, expected 00000010", word.poison));

    // A bad byte mask poisons the whole row
    @(negedge clk);
    inject(row, MaskField, 2);
    do_data_read(row, word);
    rim_check::check(word.poison == '1, "bad byte mask: row not fully poisoned");
    do_fill(row, FILL_MERGE, 8'b0000_0000, 1'b0, random_line());
    do_data_read(row, word);
    rim_check::check(word.poison == '1, "bad byte mask under a fill: row not fully poisoned");

    // A single flip is corrected and the row reads clean
    do_fill(row, FILL_FULL, 8'b0000_0000, 1'b0, random_line());
    do_data_read(row, word);
    @(negedge clk);
    inject(row, 3, 1);
    do_data_read(row, word);
    rim_check::check(word.poison == '0, "single flip: word poisoned");
  endtask

  // WritePtl data of a poisoned partial write
  // The escalated write sends its W poison. Of two uncorrectable words, only
  // the one whose bytes the mask sends is poisoned, while the fill's poison
  // stays out of the WritePtl data.
  task automatic directed_write_ptl_poison();
    line_word_t word;
    dat_line_t  sent;
    trk_idx_t   row;
    line_data_t piece_data;

    $display("%s: directed WritePtl poison", TestName);
    row = trk_idx_t'(NumRows - 5);
    piece_data = random_line();
    link_lbuf_snp_ready = 1'b1;
    link_lbuf_wb_ready = 1'b1;

    // Word 0 fully masked, word 1 partly with W poison, fabric poison on words 2 and 3
    do_piece(row, 64'h0000_0000_0000_0FFF, 8'b0000_0010, piece_data);
    do_fill(row, FILL_MERGE, 8'b0000_1100, 1'b0, random_line());
    do_data_read(row, word);
    rim_check::check(word.poison == 8'b0000_1110, $sformatf(
                     "WritePtl row: line poison %b, expected 00001110", word.poison));

    // Break a sent word and an unsent word
    @(negedge clk);
    inject(row, 0, 2);
    inject(row, 5, 2);

    // Send the row as WritePtl data
    @(negedge clk);
    trk_lbuf_wb = '{valid: 1'b1, idx: row, header: random_header(DAT_WRITE_PTL)};
    @(negedge clk);
    while (!wb_taken) begin
      @(negedge clk);
    end
    trk_lbuf_wb = '0;
    while (!(lbuf_link_wb_valid && link_lbuf_wb_ready)) begin
      @(negedge clk);
    end
    sent = lbuf_link_wb_dat;
    rim_check::check(sent.poison == 8'b0000_0011, $sformatf(
                     "WritePtl data: poison %b, expected 00000011", sent.poison));
    rim_check::check(sent.byte_mask == 64'h0000_0000_0000_0FFF, $sformatf(
                     "WritePtl data: byte mask %h, expected 0fff", sent.byte_mask));
    rim_check::check(sent.data[95:64] == piece_data[95:64],
                     "WritePtl data: the masked bytes of word 1 differ from the piece");

    // R data of the same row still carries the line poison
    do_data_read(row, word);
    rim_check::check(word.poison == 8'b0010_1111, $sformatf(
                     "R data after WritePtl: poison %b, expected 00101111", word.poison));
    $display("%s: WritePtl poison %b, R data poison %b", TestName, sent.poison, word.poison);

    // Break the byte mask, which must go out full with every word poisoned
    @(negedge clk);
    inject(row, MaskField, 2);
    @(negedge clk);
    trk_lbuf_wb = '{valid: 1'b1, idx: row, header: random_header(DAT_WRITE_PTL)};
    @(negedge clk);
    while (!wb_taken) begin
      @(negedge clk);
    end
    trk_lbuf_wb = '0;
    while (!(lbuf_link_wb_valid && link_lbuf_wb_ready)) begin
      @(negedge clk);
    end
    sent = lbuf_link_wb_dat;
    rim_check::check(
        sent.byte_mask == '1, $sformatf(
        "WritePtl data with a bad mask: byte mask %h, expected all ones", sent.byte_mask));
    rim_check::check(sent.poison == '1, $sformatf(
                     "WritePtl data with a bad mask: poison %b, expected 11111111", sent.poison));
    $display("%s: WritePtl with a bad byte mask, byte mask %h, poison %b", TestName,
             sent.byte_mask, sent.poison);
  endtask

  // A fill reported in the cycle of its row write
  // Snoop reads of another row hold the bank's read port, so the merging fill
  // waits in the queue. A snoop read of the filled row in the cycle after the
  // report, the earliest a tracker can act on it, must see the fabric line.
  task automatic directed_fill_report();
    line_word_t  word;
    trk_idx_t    row;
    trk_idx_t    other_row;
    int unsigned waited;
    bit          reported;

    $display("%s: directed fill report", TestName);
    row = trk_idx_t'(10 * NumBanks);
    other_row = trk_idx_t'(12 * NumBanks);
    link_lbuf_snp_ready = 1'b1;
    link_lbuf_wb_ready = 1'b1;
    do_piece(other_row, '1, '0, random_line());
    do_piece(row, 64'h0000_0000_00FF_00FF, '0, random_line());
    do_data_read(other_row, word);
    do_data_read(row, word);

    // Hold the read port while the fill is commanded
    @(negedge clk);
    snp_lbuf_read = '{valid: 1'b1, idx: other_row, header: random_header(DAT_SNP_RESP_DATA)};
    link_rx_dat_valid = 1'b1;
    link_rx_dat_line = '{
        header: random_header(DAT_COMP_DATA),
        byte_mask: '0,
        poison: 8'b0001_0000,
        data: random_line()
    };
    dat_credits -= BeatsPerLine;
    @(negedge clk);
    link_rx_dat_valid = 1'b0;
    trk_lbuf_fill = '{valid: 1'b1, idx: row, mode: FILL_MERGE, data_error: 1'b0};
    @(negedge clk);
    trk_lbuf_fill = '0;
    reported = 1'b0;
    waited = 0;
    repeat (4) begin
      reported = reported ||
          (lbuf_trk_fill_done[bank_of(row)].valid && (lbuf_trk_fill_done[bank_of(row)].idx == row));
      waited++;
      @(negedge clk);
    end
    snp_lbuf_read = '0;
    rim_check::check(!reported, "fill reported while the read port was held");

    // Snoop the row in the cycle after its report
    while (!(lbuf_trk_fill_done[bank_of(
        row
    )].valid && (lbuf_trk_fill_done[bank_of(
        row
    )].idx == row)) && (waited < 20)) begin
      waited++;
      @(negedge clk);
    end
    rim_check::check(waited < 20, "fill never reported");
    @(negedge clk);
    snp_lbuf_read = '{valid: 1'b1, idx: row, header: random_header(DAT_SNP_RESP_DATA)};
    @(negedge clk);
    snp_lbuf_read = '0;
    drain();
    $display("%s: fill reported %0d cycles after its command", TestName, waited + 1);
  endtask

  // A cancelled atomic write overtaken by the fill of the re-acquired line
  // A fill of another row of the bank holds the write port, so an atomic write
  // presented then waits while the fill of its own row is commanded. The row
  // must read back as that fill, whichever cycle the write is taken in. The
  // offsets sweep the fill command across the other fill's write cycle.
  task automatic directed_atomic_overtaken();
    line_word_t  word;
    line_data_t  fill_data;
    trk_idx_t    row;
    trk_idx_t    other_row;
    int unsigned waited;
    int unsigned overtaken_before;

    $display("%s: directed atomic write overtaken by a fill", TestName);
    row = trk_idx_t'(2 * NumBanks);
    other_row = trk_idx_t'(4 * NumBanks);
    waited = 0;
    overtaken_before = stat_atom_overtaken;
    for (int unsigned offset = BeatsPerLine; offset < BeatsPerLine + 4; offset++) begin
      fill_data = random_line();

      // Fill of another row in the same bank
      @(negedge clk);
      while (dat_credits < 2 * BeatsPerLine) begin
        @(negedge clk);
      end
      dat_credits -= 2 * BeatsPerLine;
      link_rx_dat_valid = 1'b1;
      link_rx_dat_line = '{
          header: random_header(DAT_COMP_DATA),
          byte_mask: '0,
          poison: '0,
          data: random_line()
      };
      @(negedge clk);
      link_rx_dat_valid = 1'b0;
      trk_lbuf_fill = '{valid: 1'b1, idx: other_row, mode: FILL_FULL, data_error: 1'b0};

      // Line of the re-acquired row, a cycle ahead of its fill command
      for (int unsigned gap = 1; gap < offset; gap++) begin
        @(negedge clk);
        trk_lbuf_fill = '0;
      end
      link_rx_dat_valid = 1'b1;
      link_rx_dat_line = '{
          header: random_header(DAT_COMP_DATA),
          byte_mask: '0,
          poison: '0,
          data: fill_data
      };
      @(negedge clk);
      trk_lbuf_fill = '0;
      link_rx_dat_valid = 1'b0;

      // Discarded atomic result and the fill of its row in one cycle
      atom_lbuf_write = '{valid: 1'b1, idx: row, poison: '0, data: random_line()};
      trk_lbuf_fill = '{valid: 1'b1, idx: row, mode: FILL_FULL, data_error: 1'b0};
      @(negedge clk);
      trk_lbuf_fill = '0;
      if (!atom_write_taken) begin
        waited++;
      end
      while (!atom_write_taken) begin
        @(negedge clk);
      end
      atom_lbuf_write = '0;
      repeat (4) @(negedge clk);

      do_data_read(row, word);
      rim_check::check(
          word.data == fill_data && word.poison == '0, $sformatf(
          "offset %0d: row %0d does not hold the fill of the re-acquired line", offset, row));
    end
    rim_check::check(waited != 0, "no atomic write was still waiting at the fill command");
    $display("%s: %0d of 4 atomic writes waited at the fill command, %0d overtaken", TestName,
             waited, stat_atom_overtaken - overtaken_before);
  endtask

  // Link reset with snoop and write-back lines queued and fills in flight
  // The queued lines belong to the link session that the reset ends, so none
  // may leave afterwards. The fills still write their rows, and DAT credits
  // start again from the whole buffer, so the fills queued across the reset
  // must free none.
  task automatic directed_link_reset();
    trk_idx_t    snoop_rows [             2];
    trk_idx_t    wb_rows    [             2];
    trk_idx_t    fill_rows  [FillQueueDepth];
    line_data_t  fill_data  [FillQueueDepth];
    int unsigned fill_count;
    line_word_t  word;
    int unsigned lines_seen;
    bit          stale_seen;

    $display("%s: directed link reset", TestName);
    drain();

    // Pick distinct written rows
    for (int unsigned i = 0; i < 2; i++) begin
      snoop_rows[i] = trk_idx_t'(2 * i);
      wb_rows[i] = trk_idx_t'(2 * i + 1);
    end
    fill_count = DatRxDepth / BeatsPerLine;
    for (int unsigned i = 0; i < fill_count; i++) begin
      fill_rows[i] = trk_idx_t'(NumRows - 2 - 2 * i);
      fill_data[i] = random_line();
    end

    // Queue snoop and write-back lines behind a stalled link
    @(negedge clk);
    link_lbuf_snp_ready = 1'b0;
    link_lbuf_wb_ready  = 1'b0;
    for (int unsigned i = 0; i < 2; i++) begin
      snp_lbuf_read = '{
          valid: 1'b1,
          idx: snoop_rows[i],
          header: random_header(DAT_SNP_RESP_DATA)
      };
      @(negedge clk);
    end
    snp_lbuf_read = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      trk_lbuf_wb = '{valid: 1'b1, idx: wb_rows[i], header: random_header(DAT_WRITE_BACK)};
      @(negedge clk);
      while (!wb_taken) begin
        @(negedge clk);
      end
    end
    trk_lbuf_wb = '0;

    // Spend every DAT credit on fills of one bank at the line rate
    // The link resets in the cycle of the last fill command, so that fill
    // and any still queued ahead of it cross the reset.
    for (int unsigned i = 0; i < fill_count; i++) begin
      rim_check::check(dat_credits >= BeatsPerLine, "no DAT credit for a directed fill");
      dat_credits -= BeatsPerLine;
      link_rx_dat_valid = 1'b1;
      link_rx_dat_line = '{
          header: random_header(DAT_COMP_DATA),
          byte_mask: '0,
          poison: '0,
          data: fill_data[i]
      };
      trk_lbuf_fill = '0;
      if ((i > 0) && (BeatsPerLine == 1)) begin
        trk_lbuf_fill = '{valid: 1'b1, idx: fill_rows[i-1], mode: FILL_FULL, data_error: 1'b0};
      end
      @(negedge clk);
      link_rx_dat_valid = 1'b0;
      if ((BeatsPerLine > 1) && (i + 1 < fill_count)) begin
        trk_lbuf_fill = '{valid: 1'b1, idx: fill_rows[i], mode: FILL_FULL, data_error: 1'b0};
        @(negedge clk);
      end
    end
    trk_lbuf_fill = '{
        valid: 1'b1,
        idx: fill_rows[fill_count-1],
        mode: FILL_FULL,
        data_error: 1'b0
    };
    rim_check::check(lbuf_link_snp_valid && lbuf_link_wb_valid && lbuf_link_dat_pending,
                     "snoop or write-back line not queued before the link reset");

    // Reset the link and forget the queued lines
    link_reset = 1'b1;
    @(negedge clk);
    link_reset = 1'b0;
    trk_lbuf_fill = '0;
    stale_seen = (dut.fill_stale_q != '0);
    foreach (snoop_expect[i]) begin
      read_returned(snoop_expect[i].idx, snoop_expect[i].seq, 1'b0);
    end
    foreach (wb_expect[i]) begin
      read_returned(wb_expect[i].idx, wb_expect[i].seq, 1'b0);
    end
    snoop_expect.delete();
    wb_expect.delete();
    snoops_in_flight = 0;
    rim_check::check(stale_seen, "no fill was queued across the link reset");
    rim_check::check(!lbuf_link_dat_pending, "outgoing data still pending after the link reset");

    // Nothing leaves after the reset
    link_lbuf_snp_ready = 1'b1;
    link_lbuf_wb_ready = 1'b1;
    lines_seen = 0;
    repeat (4 * FillQueueDepth) begin
      lines_seen += 32'(lbuf_link_snp_valid) + 32'(lbuf_link_wb_valid);
      @(negedge clk);
    end
    rim_check::check(lines_seen == 0, $sformatf(
                     "%0d snoop or write-back lines left after the link reset", lines_seen));
    rim_check::check(dat_credits == DatRxDepth, $sformatf(
                     "%0d DAT credits after the link reset, expected %0d", dat_credits, DatRxDepth
                     ));

    // The fills queued across the reset reached their rows
    for (int unsigned i = 0; i < fill_count; i++) begin
      do_data_read(fill_rows[i], word);
      rim_check::check(word.data == fill_data[i] && word.poison == '0, $sformatf(
                       "fill of row %0d queued across the link reset lost", fill_rows[i]));
    end
    drain();
  endtask

  // Read one row of every bank in each cycle of a burst
  // The atomic read port takes bank 0 and the R read port the last bank, so
  // both banks of the Large build read in every cycle. The counts of every
  // read are checked in their own cycle.
  task automatic read_burst(trk_idx_t rows[NumBanks], int unsigned cycles);
    int unsigned stalls;
    stalls = 0;
    @(negedge clk);
    ecc_exact = 1'b1;
    for (int unsigned step = 0; step < cycles; step++) begin
      rd_lbuf_read = '{valid: 1'b1, idx: rows[NumBanks-1]};
      if (NumBanks > 1) begin
        atom_lbuf_read = '{valid: 1'b1, idx: rows[0]};
      end
      @(negedge clk);
      if (!data_read_taken || ((NumBanks > 1) && !atom_read_taken)) begin
        stalls++;
      end
    end
    rd_lbuf_read   = '0;
    atom_lbuf_read = '0;
    repeat (4 * UncorrectableQueueDepth) @(negedge clk);
    ecc_exact = 1'b0;
    rim_check::check(stalls == 0, $sformatf("%0d cycles of a read burst stalled", stalls));
  endtask

  // Write clean rows, one per bank, and inject errors into them
  task automatic prepare_burst_rows(trk_idx_t rows[NumBanks], int unsigned double_word,
                                    int unsigned single_word);
    line_word_t word;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      do_piece(rows[bank], '1, '0, random_line());
      do_data_read(rows[bank], word);
    end
    drain();
    @(negedge clk);
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (double_word < WordsPerLine) begin
        inject(rows[bank], double_word, 2);
      end
      if (single_word < WordsPerLine) begin
        inject(rows[bank], single_word, 1);
      end
    end
  endtask

  // Bursts of ECC errors from every bank
  task automatic directed_ecc_counts();
    trk_idx_t    rows           [NumBanks];
    int unsigned ce_before;
    int unsigned ue_before;
    int unsigned dropped_before;
    int unsigned seen_before;
    int unsigned logged;
    int unsigned dropped;

    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      rows[bank] = trk_idx_t'(8 * NumBanks + bank);
    end

    $display("%s: directed uncorrectable errors from every bank for 64 cycles", TestName);
    drain();
    prepare_burst_rows(rows, 0, WordsPerLine);
    ce_before = ce_counted;
    ue_before = ue_counted;
    dropped_before = ue_dropped;
    seen_before = ue_seen;
    read_burst(rows, 64);
    drain();
    logged  = ue_seen - seen_before;
    dropped = ue_dropped - dropped_before;
    rim_check::check(ue_counted - ue_before == 64 * NumBanks, $sformatf(
                     "uncorrectable burst: %0d reads counted, expected %0d",
                     ue_counted - ue_before,
                     64 * NumBanks
                     ));
    rim_check::check(ce_counted == ce_before, "uncorrectable burst: a corrected read counted");
    rim_check::check(
        logged + dropped == 64 * NumBanks, $sformatf(
        "uncorrectable burst: %0d logged and %0d dropped of %0d", logged, dropped, 64 * NumBanks));
    rim_check::check((NumBanks > 1) ? (dropped > 0) : (dropped == 0), $sformatf(
                     "uncorrectable burst: %0d log events dropped with %0d banks", dropped, NumBanks
                     ));
    $display("%s: uncorrectable burst: %0d reads counted, %0d logged, %0d dropped", TestName,
             ue_counted - ue_before, logged, dropped);
    check_events("after the uncorrectable burst");

    $display("%s: directed corrected errors from every bank for 100 cycles", TestName);
    prepare_burst_rows(rows, WordsPerLine, 3);
    ce_before   = ce_counted;
    ue_before   = ue_counted;
    seen_before = ue_seen;
    read_burst(rows, 100);
    drain();
    rim_check::check(
        ce_counted - ce_before == 100 * NumBanks, $sformatf(
        "corrected burst: %0d reads counted, expected %0d", ce_counted - ce_before, 100 * NumBanks
        ));
    rim_check::check(ue_counted == ue_before && ue_seen == seen_before,
                     "corrected burst: an uncorrectable read counted or logged");
    $display("%s: corrected burst: %0d reads counted", TestName, ce_counted - ce_before);

    $display("%s: directed read with both kinds of error", TestName);
    prepare_burst_rows(rows, 0, 1);
    ce_before   = ce_counted;
    ue_before   = ue_counted;
    seen_before = ue_seen;
    read_burst(rows, 1);
    drain();
    rim_check::check(ce_counted - ce_before == NumBanks && ue_counted - ue_before == NumBanks,
                     $sformatf(
                     "both kinds: %0d corrected and %0d uncorrectable reads counted",
                     ce_counted - ce_before,
                     ue_counted - ue_before
                     ));
    rim_check::check(ue_seen - seen_before == NumBanks, $sformatf(
                     "both kinds: %0d log events, expected %0d", ue_seen - seen_before, NumBanks));
    check_events("after the directed ECC reads");
  endtask

  //--------------------------------------------------------------------------
  // Reset
  //--------------------------------------------------------------------------

  // Forget what the reset abandons
  // Queued writes may or may not have reached their rows, so every row counts
  // as unwritten until the test writes it again.
  function automatic void model_reset();
    snoop_expect.delete();
    wb_expect.delete();
    atom_expect.delete();
    data_expect.delete();
    for (int unsigned row = 0; row < NumRows; row++) begin
      model_written[row] = 1'b0;
      settled[row] = 1'b0;
      outstanding[row] = 0;
      fill_error_open[row] = 1'b0;
      fill_open[row] = 1'b0;
      fills_unreported[row] = 0;
      ue_expect[row] = 0;
      for (int unsigned field = 0; field < NumFields; field++) begin
        model_flips[row][field] = '0;
      end
    end
    ce_expect = 0;
    ue_expect_total = 0;
    ce_counted = 0;
    ue_counted = 0;
    ue_dropped = 0;
    ue_seen = 0;
    ecc_exact = 1'b0;
    ce_due.delete();
    ue_due.delete();
    snoops_in_flight = 0;
    atom_write_overtaken = 1'b0;
    dat_credits = DatRxDepth;
  endfunction

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    drive_idle();
    rst_n = 1'b0;
    in_reset = 1'b1;
    model_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  // Access in the first cycles after a reset
  // Called in the first cycle out of reset. The ready flops come up at the
  // first edge, and a fill, which has no ready, is taken at once.
  task automatic first_access();
    line_word_t word;
    line_data_t data;
    trk_idx_t   row;

    rim_check::check(!lbuf_trk_wpiece_ready && !lbuf_trk_wb_ready,
                     "a ready flop is up in the first cycle after reset");
    row  = trk_idx_t'(NumRows - 1);
    data = random_line();
    dat_credits -= BeatsPerLine;
    link_rx_dat_valid = 1'b1;
    link_rx_dat_line = '{
        header: random_header(DAT_COMP_DATA),
        byte_mask: '0,
        poison: 8'b0100_0000,
        data: data
    };
    @(negedge clk);
    link_rx_dat_valid = 1'b0;
    trk_lbuf_fill = '{valid: 1'b1, idx: row, mode: FILL_FULL, data_error: 1'b0};
    rim_check::check(lbuf_trk_wpiece_ready, "W piece ready not up in the second cycle after reset");
    @(negedge clk);
    trk_lbuf_fill = '0;
    do_data_read(row, word);
    rim_check::check(word.data == data && word.poison == 8'b0100_0000,
                     "fill in the first cycle after reset lost");
  endtask

  //--------------------------------------------------------------------------
  // Test sequence
  //--------------------------------------------------------------------------

  initial begin
    longint unsigned seed;
    phase_t knobs;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rnd = new(seed);
    verbose = $test$plusargs("verbose");
    $display("%s: %s build, UseMacros %0d, seed %0d", TestName, IsLarge ? "Large" : "Small",
             UseMacros, seed);

    cycle = 0;
    inject_count = 0;
    for (int unsigned row = 0; row < NumRows; row++) begin
      write_seq[row] = 0;
    end
    drive_idle();

    // Start the reset with a falling edge
    // A flop that starts at a random value with the reset already low would
    // keep that value until the first clock edge.
    in_reset = 1'b1;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    model_reset();
    repeat (4) @(negedge clk);

    // First access after reset
    rst_n = 1'b1;
    in_reset = 1'b0;
    first_access();

    // Write every row
    knobs = '{
        name: "write every row",
        cycles: 3 * NumRows,
        piece_percent: 70,
        fill_percent: 70,
        merge_percent: 0,
        atom_write_percent: 20,
        snoop_percent: 0,
        wb_percent: 0,
        atom_read_percent: 0,
        data_read_percent: 0,
        inject_percent: 0,
        snoop_ready_percent: 100,
        wb_ready_percent: 100,
        row_span: 0,
        one_bank: 1'b0
    };
    run_phase(knobs);
    drain();
    for (int unsigned row = 0; row < NumRows; row++) begin
      if (!model_written[row]) begin
        do_piece(trk_idx_t'(row), random_mask(), random_poison(10), random_line());
      end
    end

    // Mixed traffic
    knobs = '{
        name: "mixed",
        cycles: 6000,
        piece_percent: 30,
        fill_percent: 40,
        merge_percent: 50,
        atom_write_percent: 15,
        snoop_percent: 20,
        wb_percent: 40,
        atom_read_percent: 30,
        data_read_percent: 40,
        inject_percent: 5,
        snoop_ready_percent: 70,
        wb_ready_percent: 70,
        row_span: 0,
        one_bank: 1'b0
    };
    run_phase(knobs);

    // Every access in one bank
    knobs.name = "one bank";
    knobs.cycles = 4000;
    knobs.one_bank = 1'b1;
    run_phase(knobs);

    // A few rows, so accesses to one row follow closely
    knobs.name = "hot rows";
    knobs.cycles = 4000;
    knobs.one_bank = 1'b0;
    knobs.row_span = 6;
    knobs.snoop_percent = 40;
    run_phase(knobs);

    // Many stored errors and heavy link backpressure
    knobs.name = "errors and backpressure";
    knobs.cycles = 4000;
    knobs.row_span = 0;
    knobs.inject_percent = 30;
    knobs.snoop_ready_percent = 15;
    knobs.wb_ready_percent = 15;
    run_phase(knobs);

    // Fabric data at the full line rate, spread over the banks
    knobs = '{
        name: "fill burst",
        cycles: 3000,
        piece_percent: 40,
        fill_percent: 100,
        merge_percent: 70,
        atom_write_percent: 10,
        snoop_percent: 10,
        wb_percent: 50,
        atom_read_percent: 20,
        data_read_percent: 20,
        inject_percent: 5,
        snoop_ready_percent: 90,
        wb_ready_percent: 90,
        row_span: 0,
        one_bank: 1'b0
    };
    run_phase(knobs);

    // Half the line rate into one bank
    knobs.name = "fill burst in one bank";
    knobs.fill_percent = 50;
    knobs.one_bank = 1'b1;
    run_phase(knobs);
    drain();
    check_events("before reset");

    directed_poison();
    directed_fill_error();
    directed_write_ptl_poison();
    directed_fill_report();
    directed_atomic_overtaken();
    directed_ecc_counts();
    drain();
    directed_link_reset();
    check_events("after directed sequences");

    // Reset in mid-traffic
    knobs.name = "traffic before reset";
    knobs.cycles = 500;
    knobs.one_bank = 1'b0;
    run_phase(knobs);
    $display("%s: reset in mid-traffic", TestName);
    apply_reset(3);
    first_access();
    knobs = '{
        name: "rewrite after reset",
        cycles: 3 * NumRows,
        piece_percent: 70,
        fill_percent: 70,
        merge_percent: 0,
        atom_write_percent: 20,
        snoop_percent: 0,
        wb_percent: 0,
        atom_read_percent: 0,
        data_read_percent: 0,
        inject_percent: 0,
        snoop_ready_percent: 100,
        wb_ready_percent: 100,
        row_span: 0,
        one_bank: 1'b0
    };
    run_phase(knobs);
    drain();
    for (int unsigned row = 0; row < NumRows; row++) begin
      if (!model_written[row]) begin
        do_piece(trk_idx_t'(row), random_mask(), random_poison(10), random_line());
      end
    end
    knobs = '{
        name: "mixed after reset",
        cycles: 3000,
        piece_percent: 30,
        fill_percent: 40,
        merge_percent: 50,
        atom_write_percent: 15,
        snoop_percent: 20,
        wb_percent: 40,
        atom_read_percent: 30,
        data_read_percent: 40,
        inject_percent: 5,
        snoop_ready_percent: 70,
        wb_ready_percent: 70,
        row_span: 0,
        one_bank: 1'b0
    };
    run_phase(knobs);
    drain();
    check_events("after reset");

    $display(
        "%s: %0d pieces, %0d full fills, %0d merging fills, %0d dropped, %0d atomic writes, %0d overtaken by a fill",
        TestName, stat_pieces, stat_full_fills, stat_merge_fills, stat_drops, stat_atom_writes,
        stat_atom_overtaken);
    $display(
        "%s: %0d snoop, %0d write-back, %0d atomic and %0d R reads, %0d stalled cycles, %0d injections",
        TestName, stat_snoops, stat_wbs, stat_atom_reads, stat_data_reads, stat_stalls,
        stat_injections);
    $display(
        "%s: bank 0 saw %0d dead fills, %0d cycles of W pieces raised, %0d of fills first, %0d of write-backs held",
        TestName, stat_dead_fills, stat_urgent_pieces, stat_fill_first, stat_wb_held);
    $display("%s: %0d lines freed their DAT credits, %0d fills reported their row write", TestName,
             stat_credit_lines, stat_fill_reports);
    rim_check::check(stat_merge_fills > 100 && stat_snoops > 100 && stat_injections > 50,
                     "too little traffic of some kind to trust the run");
    rim_check::check(
        stat_dead_fills > 0 && stat_urgent_pieces > 0 && stat_fill_first > 0 && stat_wb_held > 0,
        "a corner case of the design was never reached");
    rim_check::finish(TestName);
  end

  // Cycle watchdog
  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

endmodule
