// Line buffer bit flips

// Stored row layout
// This follows the row format of the line buffer chapter. Data word n takes
// stored bits 72n to 72n + 71 as {check[7:0], data[63:0]}, and the byte mask
// code word, the line poison, the W poison and the poison check byte follow.
// Bank n holds the trackers whose index is n modulo the bank count, at row
// address index divided by the bank count.
localparam int unsigned LbufRowBits = rim_pkg::WordsPerLine * rim_pkg::CodeWidth +
    rim_pkg::CodeWidth + 2 * rim_pkg::WordsPerLine + rim_pkg::CheckWidth;

typedef logic [LbufRowBits-1:0] lbuf_row_bits_t;

// First stored bits of the byte mask code word and the poison word
localparam int unsigned LbufMaskBase = rim_pkg::WordsPerLine * rim_pkg::CodeWidth;
localparam int unsigned LbufLinePoisonBase = LbufMaskBase + rim_pkg::CodeWidth;
localparam int unsigned LbufWritePoisonBase = LbufLinePoisonBase + rim_pkg::WordsPerLine;
localparam int unsigned LbufPoisonCheckBase = LbufWritePoisonBase + rim_pkg::WordsPerLine;

// One flip of stored row bits
class rim_tb_lbuf_flip;
  int unsigned bank;
  int unsigned address;
  lbuf_row_bits_t bits;

  // A restore flips only if the stored bits under the mask still match
  bit conditional;
  lbuf_row_bits_t match_mask;
  lbuf_row_bits_t match_bits;
endclass

// Flips waiting for the testbench top
// Tests queue flips here, and rim_tb_top applies one per cycle to the RAM that
// holds the row. The flips are simulation only and bypass the ports.
class rim_tb_lbuf_inject;
  static rim_tb_lbuf_flip pending[$];
  static int unsigned applied;
  static int unsigned restored;
  static lbuf_row_bits_t last_row;

  // Row watch, copied from the RAM by rim_tb_top every cycle
  static int unsigned watch_bank;
  static int unsigned watch_address;
  static lbuf_row_bits_t watched_row;

  // ECC result of each bank's row read this cycle, copied by rim_tb_top
  // Tests use it only to show that a case was reached, never for an
  // expected value.
  static bit [rim_pkg::NumBanks-1:0] read_corrected;
  static bit [rim_pkg::NumBanks-1:0] read_uncorrectable;

  // Watch the row of one tracker from the next cycle on
  static function void watch_tracker(int unsigned tracker);
    watch_bank = tracker % rim_pkg::NumBanks;
    watch_address = tracker / rim_pkg::NumBanks;
  endfunction

  // Whether the watched row holds a piece's bytes and its byte mask
  // Only the data bits of each code word are compared, so the row matches
  // once the piece's row write has landed, whatever its check bits.
  static function bit row_holds(rim_pkg::line_data_t data, rim_pkg::line_mask_t mask);
    int unsigned base;
    for (int unsigned b = 0; b < rim_pkg::LineBytes; b++) begin
      base = (b / 8) * rim_pkg::CodeWidth + (b % 8) * 8;
      if (mask[b] && watched_row[base+:8] !== data[8*b+:8]) begin
        return 1'b0;
      end
    end
    return watched_row[rim_pkg::WordsPerLine*rim_pkg::CodeWidth+:rim_pkg::LineBytes] === mask;
  endfunction

  // Queue flips of chosen code bits of one data word of a tracker row
  // Bits 0 to 63 are data bits and 64 to 71 check bits.
  static function void flip_word(int unsigned tracker, int unsigned word, int unsigned bits[$]);
    rim_tb_lbuf_flip flip;
    flip = new();
    flip.bank = tracker % rim_pkg::NumBanks;
    flip.address = tracker / rim_pkg::NumBanks;
    flip.bits = '0;
    foreach (bits[i]) begin
      flip.bits[word*rim_pkg::CodeWidth+bits[i]] = 1'b1;
    end
    rim_tb_log::info($sformatf(
                     "line buffer: flipping %0d bits of word %0d of tracker row %0d (bank %0d, address %0d)",
                     bits.size(),
                     word,
                     tracker,
                     flip.bank,
                     flip.address
                     ));
    pending.push_back(flip);
  endfunction

  // Whether every data byte of the watched row equals a line
  // Check bits, byte mask and poison are left out, so this matches a row
  // written by a fill or by fabric data whatever its byte mask holds.
  static function bit row_data_is(rim_pkg::line_data_t data);
    int unsigned base;
    for (int unsigned b = 0; b < rim_pkg::LineBytes; b++) begin
      base = (b / 8) * rim_pkg::CodeWidth + (b % 8) * 8;
      if (watched_row[base+:8] !== data[8*b+:8]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Queue one flip of any stored bits of a tracker row
  // Positions count from bit 0 of the stored row, so they reach the byte mask
  // code word and the poison word as well as the data words.
  static function void flip_row_bits(int unsigned tracker, int unsigned positions[$], string what);
    rim_tb_lbuf_flip flip;
    flip = new();
    flip.bank = tracker % rim_pkg::NumBanks;
    flip.address = tracker / rim_pkg::NumBanks;
    flip.bits = '0;
    foreach (positions[i]) begin
      flip.bits[positions[i]] = 1'b1;
    end
    rim_tb_log::info(
        $sformatf(
        "line buffer: flipping %0d bits of tracker row %0d (%s)", positions.size(), tracker, what));
    pending.push_back(flip);
  endfunction

  // Queue a flip and return it, so that a later restore can undo it
  static function rim_tb_lbuf_flip flip_bits(int unsigned tracker, int unsigned word,
                                             int unsigned bits[$]);
    flip_word(tracker, word, bits);
    return pending[$];
  endfunction

  // Undo a flip if the word still holds the bits the flip left
  // A row written since the flip holds a fresh code word, which is left alone.
  static function void restore(rim_tb_lbuf_flip flip, int unsigned word, lbuf_row_bits_t row);
    rim_tb_lbuf_flip undo;
    undo = new();
    undo.bank = flip.bank;
    undo.address = flip.address;
    undo.bits = flip.bits;
    undo.conditional = 1'b1;
    undo.match_mask = '0;
    undo.match_mask[word*rim_pkg::CodeWidth+:rim_pkg::CodeWidth] = '1;
    undo.match_bits = row & undo.match_mask;
    pending.push_back(undo);
  endfunction
endclass
