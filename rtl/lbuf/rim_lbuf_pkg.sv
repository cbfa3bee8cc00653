// Line buffer definitions

package rim_lbuf_pkg;

  import rim_pkg::*;

  // Banks and rows
  localparam int unsigned BankShift = $clog2(NumBanks);
  localparam int unsigned BankSelectWidth = (NumBanks > 1) ? BankShift : 1;
  localparam int unsigned BankRows = NumTrackers / NumBanks;
  localparam int unsigned RowAddrWidth = $clog2(BankRows);

  // Queue depths
  localparam int unsigned PieceQueueDepth = 2;
  localparam int unsigned FillQueueDepth = 8;
  localparam int unsigned FillCrowdedCount = 2;
  localparam int unsigned WriteBackQueueDepth = 4;
  localparam int unsigned UncorrectableQueueDepth = 4;

  typedef logic [BankSelectWidth-1:0] bank_t;
  typedef logic [RowAddrWidth-1:0] row_addr_t;

  // Bank bits of a bank count
  // NumBanks is a power of two, so a count wraps onto the banks in its low
  // BankShift bits, and the one-bank build keeps none.
  localparam bank_t BankSelectMask = bank_t'(NumBanks - 1);

  // Row in plain form
  typedef struct packed {
    line_poison_t w_poison;
    line_poison_t line_poison;
    line_mask_t   byte_mask;
    line_data_t   data;
  } row_t;

  // Row as stored
  // The poison word is coded as a 64-bit word whose bits 63:16 are zero. Those
  // bits add nothing to the check bits, so only bits 15:0 and the check byte are
  // kept.
  typedef struct packed {
    logic [CheckWidth-1:0]         poison_check;
    line_poison_t                  w_poison;
    line_poison_t                  line_poison;
    code_word_t                    mask_code;
    code_word_t [WordsPerLine-1:0] data_code;
  } row_code_t;

  localparam int unsigned RowCodeWidth = $bits(row_code_t);

  // Read port users
  typedef enum logic [2:0] {
    READ_NONE       = 3'd0,
    READ_SNOOP      = 3'd1,
    READ_WRITE_BACK = 3'd2,
    READ_FILL       = 3'd3,
    READ_ATOMIC     = 3'd4,
    READ_DATA       = 3'd5
  } read_kind_e;

  // W piece waiting for its row write
  typedef struct packed {
    trk_idx_t     idx;
    line_poison_t poison;
    line_mask_t   byte_mask;
    line_data_t   data;
  } piece_entry_t;

  // Fill waiting for its row access
  typedef struct packed {
    trk_idx_t     idx;
    logic         merge;
    line_poison_t poison;
    line_data_t   data;
  } fill_entry_t;

  // Decoded row read for the output ports
  typedef struct packed {
    logic         valid;
    read_kind_e   kind;
    trk_idx_t     idx;
    line_mask_t   byte_mask;
    line_poison_t poison;
    line_poison_t w_poison;
    line_data_t   data;
  } read_result_t;

  // ECC result of one row read
  typedef struct packed {
    logic     corrected;
    logic     uncorrectable;
    trk_idx_t idx;
  } ecc_result_t;

  // Bank of a tracker row
  // Only bit 0 selects the bank, and the Small build has one bank.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(trk_idx_t idx);
    return (NumBanks > 1) ? bank_t'(idx[0]) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Row address inside its bank
  function automatic row_addr_t row_of(trk_idx_t idx);
    return row_addr_t'(idx >> BankShift);
  endfunction

  // Widen a byte mask to a bit mask
  function automatic line_data_t expand_mask(line_mask_t byte_mask);
    line_data_t bit_mask;
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      bit_mask[8*byte_index+:8] = {8{byte_mask[byte_index]}};
    end
    return bit_mask;
  endfunction

endpackage
