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

// One row read that the read corruption reached
class rim_tb_lbuf_read;
  cycle_t cycle;
  int unsigned bank;
  int unsigned address;
  int unsigned tracker;
  int unsigned word;

  // The armed row of a pair read, not the other bank's row
  bit target;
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

  // Read corruption
  // While the window is open, rim_tb_top flips the chosen code bits of one
  // data word of every row that a bank reads at the next edge, records the
  // read, and undoes the flip after that edge on every bit that the edge did
  // not write. Only the reads of the window see the flipped bits.
  static bit corrupt_open;
  static int unsigned corrupt_bits[$];
  static int unsigned corrupt_word;
  static cycle_t corrupt_cycles;
  static rim_tb_lbuf_read corrupted[$];

  // Banks that read at the next edge, set by rim_tb_top before each edge
  static bit [rim_pkg::NumBanks-1:0] bank_reading;
  static int unsigned bank_read_address[rim_pkg::NumBanks];

  // Pair read corruption
  // A test arms one tracker row. rim_tb_top then looks for the first read of
  // that row. If the other bank reads at the same edge, it flips the chosen
  // code bits of one word in each of the two rows, records both reads and
  // undoes both flips after the edge. A first read without a read of the
  // other bank flips nothing and is counted as a miss. Either way the row is
  // disarmed at the edge.
  static bit pair_armed;
  static bit pair_fired;
  static int unsigned pair_bank;
  static int unsigned pair_address;
  static int unsigned pair_target_word;
  static int unsigned pair_target_bits[$];
  static int unsigned pair_other_word;
  static int unsigned pair_other_bits[$];
  static rim_tb_lbuf_read pair_reads[$];
  static int unsigned pair_misses;

  // Arm a tracker row with the bits for it and for the other bank's row
  static function void arm_pair(int unsigned tracker, int unsigned target_word,
                                int unsigned target_bits[$], int unsigned other_word,
                                int unsigned other_bits[$]);
    pair_bank = tracker % rim_pkg::NumBanks;
    pair_address = tracker / rim_pkg::NumBanks;
    pair_target_word = target_word;
    pair_target_bits = target_bits;
    pair_other_word = other_word;
    pair_other_bits = other_bits;
    pair_armed = 1'b1;
    rim_tb_log::info($sformatf(
                     {
                       "line buffer: row of tracker %0d armed, %0d bits of word %0d in it and ",
                       "%0d bits of word %0d in the other bank's row if both banks read together"
                     },
                     tracker,
                     target_bits.size(),
                     target_word,
                     other_bits.size(),
                     other_word
                     ));
  endfunction

  // Stored bits to flip in one row of a pair read
  static function lbuf_row_bits_t pair_flip(bit target, output int unsigned word);
    lbuf_row_bits_t flip;
    flip = '0;
    word = target ? pair_target_word : pair_other_word;
    if (target) begin
      foreach (pair_target_bits[i]) begin
        flip[word*rim_pkg::CodeWidth+pair_target_bits[i]] = 1'b1;
      end
    end else begin
      foreach (pair_other_bits[i]) begin
        flip[word*rim_pkg::CodeWidth+pair_other_bits[i]] = 1'b1;
      end
    end
    return flip;
  endfunction

  // Record one row of a pair read
  static function void pair_seen(int unsigned bank, int unsigned address, int unsigned word,
                                 bit target);
    rim_tb_lbuf_read read;
    read = new();
    read.cycle = rim_tb_log::now;
    read.bank = bank;
    read.address = address;
    read.tracker = address * rim_pkg::NumBanks + bank;
    read.word = word;
    read.target = target;
    pair_reads.push_back(read);
    rim_tb_log::info($sformatf(
                     "line buffer: %s row of tracker %0d (bank %0d) read with word %0d flipped",
                     target ? "armed" : "other",
                     read.tracker,
                     bank,
                     word
                     ));
  endfunction

  // Record a first read of the armed row that no read of the other bank met
  static function void pair_alone(int unsigned bank, int unsigned address);
    pair_misses++;
    rim_tb_log::info($sformatf(
                     "line buffer: armed row of tracker %0d read while bank %0d was idle, nothing flipped",
                     address * rim_pkg::NumBanks + bank,
                     rim_pkg::NumBanks - 1 - bank
                     ));
  endfunction

  // Open the window with the code bits to flip in each read's word
  static function void corrupt_reads(int unsigned word, int unsigned bits[$]);
    corrupt_word = word;
    corrupt_bits = bits;
    corrupt_open = 1'b1;
    rim_tb_log::info($sformatf(
                     "line buffer: flipping %0d bits of word %0d of every row read from the next edge",
                     bits.size(),
                     word
                     ));
  endfunction

  static function void corrupt_stop();
    corrupt_open = 1'b0;
    rim_tb_log::info($sformatf(
                     "line buffer: read corruption stopped after %0d cycles and %0d reads",
                     corrupt_cycles,
                     corrupted.size()
                     ));
  endfunction

  // Word and stored bits to flip for a read of a row
  // A read in the Small build may serve one half line. The row's reads since
  // its last write are taken as its beats in order, so the flipped word is
  // one that the read decodes.
  static function lbuf_row_bits_t corrupt_flip(int unsigned reads_since_write,
                                               output int unsigned word);
    lbuf_row_bits_t flip;
    word = (reads_since_write % rim_pkg::BeatsPerLine) * rim_pkg::BeatWords +
        corrupt_word % rim_pkg::BeatWords;
    flip = '0;
    foreach (corrupt_bits[i]) begin
      flip[word*rim_pkg::CodeWidth+corrupt_bits[i]] = 1'b1;
    end
    return flip;
  endfunction

  // Record a read that the corruption reached
  static function void corrupt_seen(int unsigned bank, int unsigned address, int unsigned word);
    rim_tb_lbuf_read read;
    read = new();
    read.cycle = rim_tb_log::now;
    read.bank = bank;
    read.address = address;
    read.tracker = address * rim_pkg::NumBanks + bank;
    read.word = word;
    corrupted.push_back(read);
    rim_tb_log::note($sformatf(
                     "line buffer: read of tracker row %0d (bank %0d) flipped in word %0d",
                     read.tracker,
                     bank,
                     word
                     ));
  endfunction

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
