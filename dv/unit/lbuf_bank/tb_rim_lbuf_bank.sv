// Line buffer bank unit testbench

`timescale 1ns / 1ps

module tb_rim_lbuf_bank;

  import rim_pkg::*;
  import rim_lbuf_pkg::*;
  import rim_common_tb_pkg::*;

  localparam string TestName = "tb_rim_lbuf_bank";
  localparam longint unsigned WatchdogCycles = 64'd200_000;
  localparam realtime HalfPeriod = 1.39ns;
  localparam realtime SettleTime = 0.3ns;
  localparam int unsigned ResetCycles = 5;
  localparam int unsigned GrantTimeout = 64;
  localparam int unsigned FillTimeout = 64;

  // Macro columns of one row
  localparam int unsigned MacroWidth = (BankRows == 32) ? 46 : 64;
  localparam int unsigned Columns = (RowCodeWidth + MacroWidth - 1) / MacroWidth;
  localparam int unsigned MaxColumns = 16;
  localparam int unsigned TapWidth = 64;

  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [CheckWidth-1:0] check_t;
  typedef logic [MaxColumns*TapWidth-1:0] tap_bits_t;

  //--------------------------------------------------------------------------
  // Design under test
  //--------------------------------------------------------------------------

  logic                                          clk;
  logic                                          rst_n;
  logic                                          piece_push_valid;
  piece_entry_t                                  piece_push_entry;
  logic                                          piece_room_next;
  logic                                          fill_push_valid;
  fill_entry_t                                   fill_push_entry;
  logic                                          fill_crowded;
  logic                                          fill_pop_out;
  logic         [$clog2(FillQueueDepth + 1)-1:0] fill_count_out;
  trk_ref_t                                      fill_done_out;
  logic                                          snoop_read_valid;
  trk_idx_t                                      snoop_read_idx;
  logic                                          snoop_read_hazard;
  logic                                          wb_read_valid;
  trk_idx_t                                      wb_read_idx;
  logic                                          wb_read_grant;
  logic                                          atom_read_valid;
  trk_idx_t                                      atom_read_idx;
  logic                                          atom_read_ready;
  logic                                          data_read_valid;
  trk_idx_t                                      data_read_idx;
  logic                                          data_read_ready;
  logic                                          atom_write_valid;
  trk_idx_t                                      atom_write_idx;
  line_poison_t                                  atom_write_poison;
  line_data_t                                    atom_write_data;
  logic                                          atom_write_ready;
  read_result_t                                  read_result;
  ecc_result_t                                   ecc_result;

  rim_lbuf_bank u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .piece_push_valid (piece_push_valid),
      .piece_push_entry (piece_push_entry),
      .piece_room_next  (piece_room_next),
      .fill_push_valid  (fill_push_valid),
      .fill_push_entry  (fill_push_entry),
      .fill_crowded     (fill_crowded),
      .fill_pop_out     (fill_pop_out),
      .fill_count_out   (fill_count_out),
      .fill_done_out    (fill_done_out),
      .snoop_read_valid (snoop_read_valid),
      .snoop_read_idx   (snoop_read_idx),
      .snoop_read_hazard(snoop_read_hazard),
      .wb_read_valid    (wb_read_valid),
      .wb_read_idx      (wb_read_idx),
      .wb_read_grant    (wb_read_grant),
      .atom_read_valid  (atom_read_valid),
      .atom_read_idx    (atom_read_idx),
      .atom_read_ready  (atom_read_ready),
      .data_read_valid  (data_read_valid),
      .data_read_idx    (data_read_idx),
      .data_read_ready  (data_read_ready),
      .atom_write_valid (atom_write_valid),
      .atom_write_idx   (atom_write_idx),
      .atom_write_poison(atom_write_poison),
      .atom_write_data  (atom_write_data),
      .atom_write_ready (atom_write_ready),
      .read_result      (read_result),
      .ecc_result       (ecc_result)
  );

`ifndef RIM_NETLIST
  // Select the register-file macros, which the netlist has from synthesis
  defparam u_dut.UseMacros = 1'b1;
`endif

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

  //--------------------------------------------------------------------------
  // Macro taps
  //--------------------------------------------------------------------------

  // A tap bound into every macro reads and flips the stored bits of its
  // column, so the same test runs on the RTL and on a netlist.
  int unsigned                tap_seen        [MaxColumns];
  int unsigned                inject_sequence;
  int unsigned                inject_address;
  tap_bits_t                  inject_flips;
  int unsigned                probe_address;
  logic        [TapWidth-1:0] probe_column    [MaxColumns];

  // Take the macro column from a tap's instance name
  function automatic int register_tap(string name);
    int column;
    int digit;
    column = -1;
    for (int position = 0; position + 11 <= name.len(); position++) begin
      if (name.substr(position, position + 10) == "gen_column[") begin
        column = 0;
        digit  = position + 11;
        while (digit < name.len() && name[digit] >= "0" && name[digit] <= "9") begin
          column = column * 10 + (int'(name[digit]) - int'("0"));
          digit++;
        end
      end
    end
    if (column < 0 || column >= MaxColumns) begin
      $display("ERROR tap: no macro column in the instance name %s", name);
      return -1;
    end
    tap_seen[column]++;
    return column;
  endfunction

  //--------------------------------------------------------------------------
  // Row model
  //--------------------------------------------------------------------------

  // Row as the testbench expects it, with the bits whose value is left open
  typedef struct {
    line_poison_t w_poison;
    line_poison_t line_poison;
    line_mask_t   byte_mask;
    line_data_t   data;
    line_data_t   data_known;
  } model_row_t;

  // Row as read back
  typedef struct {
    model_row_t   row;
    line_poison_t word_corrected;
    line_poison_t word_uncorrectable;
    bit           meta_corrected;
    bit           meta_uncorrectable;
    bit           mask_uncorrectable;
  } decoded_row_t;

  // Reference SECDED code and row format
  // Kept in a class so that the simulator calls the code once instead of
  // expanding it at every call site, which multiplies the build time.
  class reference;

    // Build the Hsiao columns from the code definition
    // Data bits 0 to 55 take the 56 weight-3 columns in ascending order of
    // their bit positions, and bits 56 to 63 the eight left rotations of
    // 8'h1F. Check bit k has the column 1 << k.
    static check_t data_column[WordWidth];

    static function check_t rotate_left(check_t value, int unsigned amount);
      return check_t'((value << amount) | (value >> (CheckWidth - amount)));
    endfunction

    static function void build();
      int unsigned position;
      position = 0;
      for (int unsigned first = 0; first < CheckWidth; first++) begin
        for (int unsigned second = first + 1; second < CheckWidth; second++) begin
          for (int unsigned third = second + 1; third < CheckWidth; third++) begin
            data_column[position] = check_t'((1 << first) | (1 << second) | (1 << third));
            position++;
          end
        end
      end
      for (int unsigned amount = 0; amount < CheckWidth; amount++) begin
        data_column[position] = rotate_left(8'h1F, amount);
        position++;
      end
    endfunction

    static function check_t check_bits(word_t data);
      check_t bits;
      bits = '0;
      for (int unsigned position = 0; position < WordWidth; position++) begin
        if (data[position]) begin
          bits = bits ^ data_column[position];
        end
      end
      return bits;
    endfunction

    static function code_t encode(word_t data);
      return {check_bits(data), data};
    endfunction

    // Decode one code word
    // A zero syndrome is clean, a syndrome equal to one column is corrected at
    // that bit, and any other syndrome is uncorrectable.
    static function void decode(input code_t code, output word_t data, output bit corrected,
                                output bit uncorrectable);
      check_t syndrome;
      bit     hit;
      data = code[WordWidth-1:0];
      syndrome = check_bits(data) ^ code[CodeWidth-1:WordWidth];
      hit = 1'b0;
      for (int unsigned position = 0; position < WordWidth; position++) begin
        if (syndrome == data_column[position]) begin
          data[position] = ~data[position];
          hit = 1'b1;
        end
      end
      for (int unsigned position = 0; position < CheckWidth; position++) begin
        hit = hit || (syndrome == check_t'(1 << position));
      end
      corrected = (syndrome != '0) && hit;
      uncorrectable = (syndrome != '0) && !hit;
    endfunction

    // Encode a row in the stored format
    static function row_code_t encode_row(model_row_t row);
      row_code_t code;
      code_t     poison_code;
      for (int unsigned word = 0; word < WordsPerLine; word++) begin
        code.data_code[word] = encode(row.data[WordWidth*word+:WordWidth]);
      end
      code.mask_code = encode(row.byte_mask);
      poison_code = encode(word_t'({row.w_poison, row.line_poison}));
      code.poison_check = poison_code[CodeWidth-1:WordWidth];
      code.w_poison = row.w_poison;
      code.line_poison = row.line_poison;
      return code;
    endfunction

    // Decode a stored row
    static function decoded_row_t decode_row(row_code_t code, line_data_t data_known);
      decoded_row_t decoded;
      word_t        word_data;
      word_t        poison_word;
      bit           corrected;
      bit           uncorrectable;
      bit           poison_corrected;
      bit           poison_uncorrectable;
      for (int unsigned word = 0; word < WordsPerLine; word++) begin
        decode(code.data_code[word], word_data, corrected, uncorrectable);
        decoded.row.data[WordWidth*word+:WordWidth] = word_data;
        decoded.word_corrected[word] = corrected;
        decoded.word_uncorrectable[word] = uncorrectable;
      end
      decode(code.mask_code, decoded.row.byte_mask, corrected, decoded.mask_uncorrectable);
      decode({code.poison_check, word_t'({code.w_poison, code.line_poison})}, poison_word,
             poison_corrected, poison_uncorrectable);
      {decoded.row.w_poison, decoded.row.line_poison} = poison_word[2*WordsPerLine-1:0];
      decoded.row.data_known = data_known;
      decoded.meta_corrected = corrected || poison_corrected;
      decoded.meta_uncorrectable = decoded.mask_uncorrectable || poison_uncorrectable;
      return decoded;
    endfunction

    static function line_data_t expand_bytes(line_mask_t byte_mask);
      line_data_t bits;
      for (int unsigned index = 0; index < LineBytes; index++) begin
        bits[8*index+:8] = {8{byte_mask[index]}};
      end
      return bits;
    endfunction

    static function line_data_t expand_words(line_poison_t words);
      line_data_t bits;
      for (int unsigned word = 0; word < WordsPerLine; word++) begin
        bits[WordWidth*word+:WordWidth] = {WordWidth{words[word]}};
      end
      return bits;
    endfunction

  endclass

  model_row_t model_rows [BankRows];
  row_code_t  model_codes[BankRows];

  // Take a bad byte mask as a full mask
  function automatic line_mask_t read_mask(decoded_row_t decoded);
    return decoded.mask_uncorrectable ? '1 : decoded.row.byte_mask;
  endfunction

  // Find the words with no byte under the mask
  function automatic line_poison_t cover_none(line_mask_t byte_mask);
    line_poison_t none;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      none[word] = (byte_mask[8*word+:8] == '0);
    end
    return none;
  endfunction

  function automatic line_poison_t cover_all(line_mask_t byte_mask);
    line_poison_t all;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      all[word] = (byte_mask[8*word+:8] == '1);
    end
    return all;
  endfunction

  // Store a new row
  function automatic void model_write(int unsigned row, model_row_t value);
    model_rows[row]  = value;
    model_codes[row] = reference::encode_row(value);
  endfunction

  //--------------------------------------------------------------------------
  // Output monitor
  //--------------------------------------------------------------------------

  typedef struct {
    longint unsigned cycle;
    read_result_t    result;
  } seen_read_t;

  typedef struct {
    longint unsigned cycle;
    ecc_result_t     result;
  } seen_ecc_t;

  longint unsigned cycle;
  seen_read_t      seen_reads[$];
  seen_ecc_t       seen_eccs [$];
  trk_idx_t        seen_fills[$];

  // Record every result at the falling edge, where it is stable
  always @(negedge clk) begin
    if (rst_n) begin
      if (read_result.valid) begin
        seen_reads.push_back('{cycle: cycle, result: read_result});
      end
      if (ecc_result.corrected || ecc_result.uncorrectable) begin
        seen_eccs.push_back('{cycle: cycle, result: ecc_result});
      end
      if (fill_done_out.valid) begin
        seen_fills.push_back(fill_done_out.idx);
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  //--------------------------------------------------------------------------
  // Stimulus
  //--------------------------------------------------------------------------

  rim_random random;

  // Move to the drive point of the next cycle
  task automatic next_cycle();
    @(negedge clk);
    #(SettleTime);
  endtask

  function automatic trk_idx_t idx_of(int unsigned row);
    return trk_idx_t'(row << BankShift);
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      line[WordWidth*word+:WordWidth] = random.next64();
    end
    return line;
  endfunction

  // Mix full, empty and random byte masks
  function automatic line_mask_t random_mask();
    case (random.below(
        4
    ))
      0: return '1;
      1: return random.next64() & random.next64();
      default: return random.next64();
    endcase
  endfunction

  function automatic line_poison_t random_poison();
    return random.chance(50) ? line_poison_t'(random.next64()) : '0;
  endfunction

  // Check that nothing came out unasked
  task automatic expect_quiet(string step);
    rim_check::check(seen_reads.size() == 0, $sformatf(
                     "%s: %0d read results nobody asked for", step, seen_reads.size()));
    rim_check::check(seen_eccs.size() == 0, $sformatf(
                     "%s: %0d ECC results nobody caused", step, seen_eccs.size()));
    rim_check::check(seen_fills.size() == 0, $sformatf(
                     "%s: %0d fill reports nobody caused", step, seen_fills.size()));
    seen_reads.delete();
    seen_eccs.delete();
    seen_fills.delete();
  endtask

  // Write a W piece
  task automatic write_piece(int unsigned row, line_data_t data, line_mask_t byte_mask,
                             line_poison_t poison);
    model_row_t value;
    rim_check::check(piece_room_next, $sformatf(
                     "row %0d: no room for a W piece in an idle bank", row));
    piece_push_valid = 1'b1;
    piece_push_entry = '{idx: idx_of(row), poison: poison, byte_mask: byte_mask, data: data};
    next_cycle();
    piece_push_valid = 1'b0;
    value = '{
        w_poison: poison,
        line_poison: poison,
        byte_mask: byte_mask,
        data: data,
        data_known: '1
    };
    model_write(row, value);
  endtask

  // Write an atomic result
  task automatic write_atomic(int unsigned row, line_data_t data, line_poison_t poison);
    model_row_t  value;
    int unsigned waited;
    atom_write_valid = 1'b1;
    atom_write_idx = idx_of(row);
    atom_write_data = data;
    atom_write_poison = poison;
    waited = 0;
    #(SettleTime);
    while (!atom_write_ready && waited < GrantTimeout) begin
      next_cycle();
      #(SettleTime);
      waited++;
    end
    rim_check::check(atom_write_ready, $sformatf("row %0d: atomic write never taken", row));
    next_cycle();
    atom_write_valid = 1'b0;
    value = '{w_poison: '0, line_poison: poison, byte_mask: '0, data: data, data_known: '1};
    model_write(row, value);
  endtask

  // Push a fill and wait for its report
  task automatic write_fill(int unsigned row, bit merge, line_data_t data, line_poison_t poison);
    decoded_row_t decoded;
    model_row_t   value;
    line_mask_t   byte_mask;
    line_poison_t used;
    line_poison_t w_poison;
    line_data_t   keep;
    int unsigned  waited;
    bit           expect_corrected;
    bit           expect_uncorrectable;

    // Work out the row the fill leaves
    decoded = reference::decode_row(model_codes[row], model_rows[row].data_known);
    byte_mask = read_mask(decoded);
    used = ~cover_none(byte_mask);
    expect_corrected = merge && (decoded.meta_corrected || |(decoded.word_corrected & used));
    expect_uncorrectable = merge &&
        (decoded.meta_uncorrectable || |(decoded.word_uncorrectable & used));
    if (merge) begin
      keep = reference::expand_bytes(byte_mask);
      w_poison = decoded.meta_uncorrectable ? '1 :
          (decoded.row.w_poison | (decoded.word_uncorrectable & used));
      value.data = (decoded.row.data & keep) | (data & ~keep);
      value.data_known = ~keep |
          (decoded.row.data_known & ~reference::expand_words(decoded.word_uncorrectable));
      value.byte_mask = byte_mask;
      value.w_poison = w_poison;
      for (int unsigned word = 0; word < WordsPerLine; word++) begin
        if (decoded.meta_uncorrectable) begin
          value.line_poison[word] = 1'b1;
        end else if (cover_all(byte_mask) [word]) begin
          value.line_poison[word] = w_poison[word];
        end else if (cover_none(byte_mask) [word]) begin
          value.line_poison[word] = poison[word];
        end else begin
          value.line_poison[word] = w_poison[word] | poison[word];
        end
      end
    end else begin
      value = '{w_poison: '0, line_poison: poison, byte_mask: '0, data: data, data_known: '1};
    end

    fill_push_valid = 1'b1;
    fill_push_entry = '{idx: idx_of(row), merge: merge, poison: poison, data: data};
    next_cycle();
    fill_push_valid = 1'b0;
    waited = 0;
    while (seen_fills.size() == 0 && waited < FillTimeout) begin
      next_cycle();
      waited++;
    end
    rim_check::check(seen_fills.size() == 1 && seen_fills[0] == idx_of(row), $sformatf(
                     "row %0d: %0d fill reports, expected one of tracker %0d",
                     row,
                     seen_fills.size(),
                     idx_of(
                         row
                     )
                     ));
    seen_fills.delete();

    // A merging fill reports what its read found
    rim_check::check(seen_eccs.size() == int'(expect_corrected || expect_uncorrectable), $sformatf(
                     "row %0d: fill gave %0d ECC results, expected %0d",
                     row,
                     seen_eccs.size(),
                     int'(expect_corrected || expect_uncorrectable)
                     ));
    if (seen_eccs.size() == 1) begin
      rim_check::check(
          seen_eccs[0].result.corrected == expect_corrected &&
                           seen_eccs[0].result.uncorrectable == expect_uncorrectable &&
                           seen_eccs[0].result.idx == idx_of(
          row), $sformatf(
          "row %0d: fill ECC result corrected %0b uncorrectable %0b tracker %0d",
          row,
          seen_eccs[0].result.corrected,
          seen_eccs[0].result.uncorrectable,
          seen_eccs[0].result.idx
          ));
    end
    seen_eccs.delete();
    expect_quiet($sformatf("fill of row %0d", row));
    model_write(row, value);
  endtask

  // Read a row through one requester and check the result
  task automatic read_row(int unsigned row, read_kind_e kind);
    decoded_row_t    decoded;
    line_poison_t    expect_poison;
    line_poison_t    expect_w_poison;
    line_data_t      compare;
    read_result_t    got;
    int unsigned     waited;
    bit              granted;
    bit              expect_event;
    longint unsigned read_cycle;

    decoded = reference::decode_row(model_codes[row], model_rows[row].data_known);

    // Request until granted
    case (kind)
      READ_SNOOP: begin
        snoop_read_valid = 1'b1;
        snoop_read_idx   = idx_of(row);
      end
      READ_WRITE_BACK: begin
        wb_read_valid = 1'b1;
        wb_read_idx   = idx_of(row);
      end
      READ_ATOMIC: begin
        atom_read_valid = 1'b1;
        atom_read_idx   = idx_of(row);
      end
      default: begin
        data_read_valid = 1'b1;
        data_read_idx   = idx_of(row);
      end
    endcase
    waited = 0;
    do begin
      #(SettleTime);
      case (kind)
        READ_SNOOP: begin
          granted = 1'b1;
          rim_check::check(!snoop_read_hazard, $sformatf(
                           "row %0d: snoop hazard on a row with no write pending", row));
        end
        READ_WRITE_BACK: granted = wb_read_grant;
        READ_ATOMIC: granted = atom_read_ready;
        default: granted = data_read_ready;
      endcase
      read_cycle = cycle;
      next_cycle();
      waited++;
    end while (!granted && waited < GrantTimeout);
    rim_check::check(granted, $sformatf("row %0d: %s read never granted", row, kind.name()));
    snoop_read_valid = 1'b0;
    wb_read_valid = 1'b0;
    atom_read_valid = 1'b0;
    data_read_valid = 1'b0;

    // Expect the result the cycle after the read
    if (!rim_check_result(
            row,
            kind,
            seen_reads.size() == 1 && seen_reads[0].cycle == read_cycle + 1,
            $sformatf(
                "%0d results", seen_reads.size())
        )) begin
      seen_reads.delete();
      seen_eccs.delete();
      return;
    end
    got = seen_reads.pop_front().result;
    expect_poison = decoded.meta_uncorrectable ? '1 :
        (decoded.row.line_poison | decoded.word_uncorrectable);
    expect_w_poison = decoded.meta_uncorrectable ? '1 :
        (decoded.row.w_poison | (decoded.word_uncorrectable & ~cover_none(read_mask(decoded))));
    compare = decoded.row.data_known & ~reference::expand_words(decoded.word_uncorrectable);
    void'(rim_check_result(
        row,
        kind,
        got.kind == kind && got.idx == idx_of(
            row
        ),
        $sformatf(
            "kind %s tracker %0d", got.kind.name(), got.idx)
    ));
    void'(rim_check_result(
        row,
        kind,
        got.byte_mask == read_mask(
            decoded
        ),
        $sformatf(
            "byte mask %h, expected %h", got.byte_mask, read_mask(decoded))
    ));
    void'(rim_check_result(
        row,
        kind,
        got.poison == expect_poison,
        $sformatf(
            "poison %b, expected %b", got.poison, expect_poison)
    ));
    void'(rim_check_result(
        row,
        kind,
        got.w_poison == expect_w_poison,
        $sformatf(
            "W poison %b, expected %b", got.w_poison, expect_w_poison)
    ));
    void'(rim_check_result(
        row,
        kind,
        (got.data & compare) == (decoded.row.data & compare),
        $sformatf(
            "data differs in bits %h", (got.data ^ decoded.row.data) & compare)
    ));

    // Expect one ECC result for a read that found an error
    expect_event = decoded.meta_corrected || decoded.meta_uncorrectable ||
        (decoded.word_corrected != '0) || (decoded.word_uncorrectable != '0);
    if (rim_check_result(
            row,
            kind,
            seen_eccs.size() == int'(expect_event),
            $sformatf(
                "%0d ECC results, expected %0d", seen_eccs.size(), int'(expect_event))
        ) && expect_event) begin
      void'(rim_check_result(
          row,
          kind,
          seen_eccs[0].cycle == read_cycle + 1 && seen_eccs[0].result.idx == idx_of(
              row
          ) && seen_eccs[0].result.corrected == (decoded.meta_corrected || decoded.word_corrected !=
                                                 '0) && seen_eccs[0].result.uncorrectable ==
              (decoded.meta_uncorrectable || decoded.word_uncorrectable != '0),
          $sformatf(
              "ECC result corrected %0b uncorrectable %0b tracker %0d",
              seen_eccs[0].result.corrected,
              seen_eccs[0].result.uncorrectable,
              seen_eccs[0].result.idx)
      ));
    end
    seen_eccs.delete();
    expect_quiet($sformatf("%s read of row %0d", kind.name(), row));
  endtask

  function automatic bit rim_check_result(int unsigned row, read_kind_e kind, bit condition,
                                          string message);
    rim_check::check(condition, $sformatf("row %0d, %s read: %s", row, kind.name(), message));
    return condition;
  endfunction

  // Compare the stored row with the reference encoding
  task automatic check_stored(int unsigned row, string step);
    row_code_t stored;
    tap_bits_t columns;
    line_poison_t known_words;
    probe_address = row;
    next_cycle();
    next_cycle();
    for (int unsigned column = 0; column < MaxColumns; column++) begin
      columns[TapWidth*column+:TapWidth] = probe_column[column];
    end
    for (int unsigned column = 0; column < Columns; column++) begin
      stored[MacroWidth*column+:MacroWidth] = columns[TapWidth*column+:MacroWidth];
    end

    // Compare only words whose bits the specification fixes
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      known_words[word] = (model_rows[row].data_known[WordWidth*word+:WordWidth] == '1);
      if (known_words[word]) begin
        rim_check::check(stored.data_code[word] == model_codes[row].data_code[word], $sformatf(
                         "%s: row %0d word %0d stored %h, reference %h",
                         step,
                         row,
                         word,
                         stored.data_code[word],
                         model_codes[row].data_code[word]
                         ));
      end
    end
    rim_check::check(
        {stored.poison_check, stored.w_poison, stored.line_poison, stored.mask_code} ==
        {model_codes[row].poison_check, model_codes[row].w_poison, model_codes[row].line_poison,
         model_codes[row].mask_code},
        $sformatf(
        "%s: row %0d mask and poison stored %h, reference %h",
        step,
        row,
        {
          stored.poison_check, stored.w_poison, stored.line_poison, stored.mask_code
        },
        {
          model_codes[row].poison_check,
          model_codes[row].w_poison,
          model_codes[row].line_poison,
          model_codes[row].mask_code
        }
        ));
  endtask

  // Field positions in the stored row
  localparam int unsigned MaskBase = WordsPerLine * CodeWidth;
  localparam int unsigned PoisonBase = MaskBase + CodeWidth;
  localparam int unsigned PoisonStored = RowCodeWidth - PoisonBase;
  localparam int unsigned MaskField = WordsPerLine;
  localparam int unsigned PoisonField = WordsPerLine + 1;

  // Flip stored bits of one field, in the model and in the macros
  task automatic flip_bits(int unsigned row, int unsigned field, int unsigned first,
                           int unsigned second, bit twice);
    logic        [RowCodeWidth-1:0] flips;
    int unsigned                    base;
    base = (field == PoisonField) ? PoisonBase : CodeWidth * field;
    flips = '0;
    flips[base+first] = 1'b1;
    if (twice) begin
      flips[base+second] = 1'b1;
    end
    model_codes[row] = model_codes[row] ^ flips;
    inject_address = row;
    inject_flips = tap_bits_t'(0);
    for (int unsigned column = 0; column < Columns; column++) begin
      for (int unsigned position = 0; position < MacroWidth; position++) begin
        if (MacroWidth * column + position < RowCodeWidth) begin
          inject_flips[TapWidth*column+position] = flips[MacroWidth*column+position];
        end
      end
    end
    inject_sequence++;
    next_cycle();
    next_cycle();
  endtask

  // Pick one or two distinct bits of a field
  task automatic inject(int unsigned row, int unsigned field, int unsigned count);
    int unsigned width;
    int unsigned first;
    int unsigned second;
    string place;
    width  = (field == PoisonField) ? PoisonStored : CodeWidth;
    first  = random.below(width);
    second = (first + 1 + random.below(width - 1)) % width;
    if (field == MaskField) begin
      place = "the byte mask";
    end else if (field == PoisonField) begin
      place = "the poison word";
    end else begin
      place = $sformatf("data word %0d", field);
    end
    if (count > 1) begin
      $display("[ecc] row %0d: bits %0d and %0d of %s flipped", row, first, second, place);
    end else begin
      $display("[ecc] row %0d: bit %0d of %s flipped", row, first, place);
    end
    flip_bits(row, field, first, second, count > 1);
    check_stored(row, "after the flips");
  endtask

  //--------------------------------------------------------------------------
  // Test
  //--------------------------------------------------------------------------

  read_kind_e second_reads[3] = '{READ_SNOOP, READ_WRITE_BACK, READ_ATOMIC};

  initial begin
    int unsigned seed;
    int unsigned taps;
    int unsigned row;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    random = new(64'(seed));
    reference::build();
    $display("%s: %0d rows, %0d macro columns of %0d bits, seed %0d", TestName, BankRows, Columns,
             MacroWidth, seed);

    // Idle inputs
    cycle = 0;
    rst_n = 1'b0;
    piece_push_valid = 1'b0;
    piece_push_entry = '0;
    fill_push_valid = 1'b0;
    fill_push_entry = '0;
    snoop_read_valid = 1'b0;
    snoop_read_idx = '0;
    wb_read_valid = 1'b0;
    wb_read_idx = '0;
    atom_read_valid = 1'b0;
    atom_read_idx = '0;
    data_read_valid = 1'b0;
    data_read_idx = '0;
    atom_write_valid = 1'b0;
    atom_write_idx = '0;
    atom_write_poison = '0;
    atom_write_data = '0;
    inject_sequence = 0;
    inject_address = 0;
    inject_flips = '0;
    probe_address = 0;

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n = 1'b1;
    next_cycle();
    expect_quiet("reset");

    // Check that a tap sits on every macro column
    taps = 0;
    for (int unsigned column = 0; column < MaxColumns; column++) begin
      taps += tap_seen[column];
      if (column < Columns) begin
        rim_check::check(tap_seen[column] == 1, $sformatf(
                         "%0d taps on macro column %0d", tap_seen[column], column));
      end
    end
    rim_check::check(taps == Columns, $sformatf("%0d macro taps, expected %0d", taps, Columns));
    $display("[taps] %0d macro columns found", taps);

    // Write every row with a W piece and read it through two requesters
    for (row = 0; row < BankRows; row++) begin
      write_piece(row, random_line(), random_mask(), random_poison());
      read_row(row, READ_DATA);
      check_stored(row, "after the W piece");
      read_row(row, second_reads[row%3]);
    end
    $display("[rows] %0d rows written by W pieces and read back", BankRows);

    // Fill every row, merging into the piece or replacing it
    for (row = 0; row < BankRows; row++) begin
      write_fill(row, random.chance(75), random_line(), random_poison());
      read_row(row, (row % 2 == 0) ? READ_WRITE_BACK : READ_DATA);
      check_stored(row, "after the fill");
    end
    $display("[fills] %0d rows filled and read back", BankRows);

    // Overwrite every fourth row with an atomic result
    for (row = 1; row < BankRows; row += 4) begin
      write_atomic(row, random_line(), random_poison());
      read_row(row, READ_ATOMIC);
      check_stored(row, "after the atomic write");
    end
    $display("[atomics] %0d rows written by atomic results", (BankRows + 2) / 4);

    // Corrected and uncorrectable errors
    // Every read of a row with flips is predicted by the reference decoder.
    write_piece(3, random_line(), random_mask(), 8'h00);
    inject(3, 2, 1);
    read_row(3, READ_DATA);
    read_row(3, READ_SNOOP);
    inject(3, 5, 2);
    read_row(3, READ_WRITE_BACK);
    inject(3, 7, 1);
    read_row(3, READ_DATA);

    write_piece(5, random_line(), random_mask(), 8'h10);
    flip_bits(5, 0, WordWidth + 3, 0, 1'b0);
    check_stored(5, "after a check bit flip");
    read_row(5, READ_DATA);

    write_piece(6, random_line(), 64'h00FF_FF00_0F00_00FF, 8'h00);
    inject(6, MaskField, 1);
    inject(6, PoisonField, 1);
    read_row(6, READ_WRITE_BACK);

    write_piece(7, random_line(), random_mask(), 8'h21);
    inject(7, PoisonField, 2);
    read_row(7, READ_DATA);

    write_piece(8, random_line(), 64'h0000_0000_FFFF_F0F0, 8'h04);
    inject(8, MaskField, 2);
    read_row(8, READ_WRITE_BACK);
    read_row(8, READ_DATA);

    // A merging fill corrects one word and poisons a word it cannot decode
    write_piece(9, random_line(), 64'h0000_00FF_0F00_F00F, 8'h00);
    inject(9, 0, 1);
    inject(9, 1, 2);
    inject(9, 6, 2);
    write_fill(9, 1'b1, random_line(), 8'h80);
    check_stored(9, "after the fill over errors");
    read_row(9, READ_DATA);

    // A full fill replaces a row with an error without reading it
    inject(3, 0, 2);
    write_fill(3, 1'b0, random_line(), 8'h01);
    check_stored(3, "after the full fill");
    read_row(3, READ_SNOOP);
    $display("[ecc] corrected and uncorrectable words checked against the reference decoder");

    // Read every row once more
    for (row = 0; row < BankRows; row++) begin
      read_row(row, READ_DATA);
    end
    $display("[final] %0d rows read back", BankRows);

    expect_quiet("end of test");
    rim_check::finish(TestName);
  end

endmodule

// Stored-row access to the register-file macros
// One tap module per macro, because each reaches the array of the macro it is
// bound into by the macro's module name.
`define TB_RIM_LBUF_BANK_TAP(MACRO, WIDTH)                                      \
module tb_rim_lbuf_bank_tap_``MACRO (                                           \
    input logic clk                                                             \
);                                                                              \
  int column;                                                                   \
  int unsigned applied = 0;                                                     \
                                                                                \
  initial column = tb_rim_lbuf_bank.register_tap($sformatf("%m"));              \
                                                                                \
  always @(negedge clk) begin                                                   \
    if (column >= 0 && tb_rim_lbuf_bank.inject_sequence != applied) begin       \
      MACRO.memory_q[tb_rim_lbuf_bank.inject_address] ^=                        \
          tb_rim_lbuf_bank.inject_flips[64*column+:WIDTH];                      \
      applied = tb_rim_lbuf_bank.inject_sequence;                               \
    end                                                                         \
    if (column >= 0) begin                                                      \
      tb_rim_lbuf_bank.probe_column[column] =                                   \
          64'(MACRO.memory_q[tb_rim_lbuf_bank.probe_address]);                  \
    end                                                                         \
  end                                                                           \
endmodule                                                                       \
                                                                                \
bind MACRO tb_rim_lbuf_bank_tap_``MACRO u_tap (.clk(wclk));

`TB_RIM_LBUF_BANK_TAP(fakeregfile_32x46, 46)
`TB_RIM_LBUF_BANK_TAP(fakeregfile_64x64, 64)
`TB_RIM_LBUF_BANK_TAP(fakeregfile_128x64, 64)

`undef TB_RIM_LBUF_BANK_TAP
