// Atomic unit definitions

package rim_atom_pkg;

  import rim_pkg::*;

  // Chunk of the line that holds the operand
  // Every atomic value is aligned to its size and at most 16 bytes long, so it
  // always sits inside one 16-byte chunk of the line.
  localparam int unsigned ChunkBytes = 16;
  localparam int unsigned ChunkWidth = ChunkBytes * 8;
  localparam int unsigned ChunksPerLine = LineBytes / ChunkBytes;
  localparam int unsigned ChunkIndexWidth = $clog2(ChunksPerLine);
  localparam int unsigned ChunkOffsetWidth = $clog2(ChunkBytes);
  localparam int unsigned WordBytes = WordWidth / 8;
  localparam int unsigned WordOffsetWidth = $clog2(WordBytes);
  localparam int unsigned HalfWidth = WordWidth / 2;
  localparam int unsigned SliceWidth = 32;
  localparam int unsigned SlicesPerChunk = ChunkWidth / SliceWidth;
  localparam int unsigned ValueBytesWidth = $clog2(ChunkBytes) + 1;

  // Results waiting for the row write
  localparam int unsigned ResultDepth = 4;
  localparam int unsigned ResultIndexWidth = $clog2(ResultDepth);
  localparam int unsigned CreditWidth = $clog2(ResultDepth + 1);

  // Operand buffer banks
  // The register-file macros hold 128 rows, so the Large build splits the
  // buffer into two banks on the high tracker index bit.
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned OperandBankDepth = (NumTrackers > MacroDepth) ? MacroDepth : NumTrackers;
  localparam int unsigned NumOperandBanks = NumTrackers / OperandBankDepth;
  localparam int unsigned OperandAddressWidth = $clog2(OperandBankDepth);
  localparam int unsigned OperandBankWidth = (NumOperandBanks > 1) ? $clog2(NumOperandBanks) : 1;
  localparam int unsigned OperandEntryWidth = $bits(atom_operand_t);

  typedef logic [ChunkWidth-1:0] chunk_t;
  typedef logic [ChunkBytes-1:0] chunk_mask_t;
  typedef logic [ChunkIndexWidth-1:0] chunk_index_t;
  typedef logic [WordBytes-1:0] word_mask_t;
  typedef logic [ValueBytesWidth-1:0] value_bytes_t;
  typedef logic [ResultIndexWidth-1:0] result_index_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [OperandBankWidth-1:0] operand_bank_t;

  typedef enum logic [1:0] {
    ATOM_KIND_ARITH   = 2'd0,
    ATOM_KIND_SWAP    = 2'd1,
    ATOM_KIND_COMPARE = 2'd2
  } atom_kind_e;

  // Operation with its operands placed for the ALU
  // The arithmetic view is little endian. A big-endian field is byte-reversed
  // within its 64-bit word on the way in and on the way out, which keeps it
  // aligned and contiguous, so one adder and one comparator serve both orders.
  typedef struct packed {
    atom_kind_e   kind;
    atom_op_e     op;
    logic         big_endian;
    logic         returns_data;
    chunk_index_t chunk;
    logic         word;
    word_mask_t   word_mask;
    word_mask_t   sign_bytes;
    word_t        operand_word;
    chunk_mask_t  field_mask;
    chunk_t       write_chunk;
    chunk_t       compare_chunk;
    line_poison_t field_words;
    logic         whole_word;
    logic         operand_poisoned;
  } atom_prep_t;

  // Result waiting for its row write
  typedef struct packed {
    trk_idx_t     idx;
    logic         returns_data;
    chunk_index_t chunk;
    chunk_t       new_chunk;
    line_poison_t new_poison;
    line_word_t   original;
  } atom_result_t;

  // Reverse the bytes of a word
  function automatic word_t byte_swap(word_t value);
    word_t swapped;
    for (int unsigned byte_index = 0; byte_index < WordBytes; byte_index++) begin
      swapped[8*byte_index+:8] = value[8*(WordBytes-1-byte_index)+:8];
    end
    return swapped;
  endfunction

  // Reverse a byte mask of a word
  function automatic word_mask_t mask_swap(word_mask_t mask);
    word_mask_t swapped;
    for (int unsigned byte_index = 0; byte_index < WordBytes; byte_index++) begin
      swapped[byte_index] = mask[WordBytes-1-byte_index];
    end
    return swapped;
  endfunction

  // Widen byte masks to bit masks
  function automatic word_t expand_word_mask(word_mask_t mask);
    word_t bits;
    for (int unsigned byte_index = 0; byte_index < WordBytes; byte_index++) begin
      bits[8*byte_index+:8] = {8{mask[byte_index]}};
    end
    return bits;
  endfunction

  function automatic chunk_t expand_chunk_mask(chunk_mask_t mask);
    chunk_t bits;
    for (int unsigned byte_index = 0; byte_index < ChunkBytes; byte_index++) begin
      bits[8*byte_index+:8] = {8{mask[byte_index]}};
    end
    return bits;
  endfunction

  // Place the sign bit of each marked byte
  function automatic word_t expand_sign_bytes(word_mask_t sign_bytes);
    word_t bits;
    bits = '0;
    for (int unsigned byte_index = 0; byte_index < WordBytes; byte_index++) begin
      bits[8*byte_index+7] = sign_bytes[byte_index];
    end
    return bits;
  endfunction

  // Prepare the operands of an atomic
  // AtomicCompare carries the compare value in the half of its window that
  // AWADDR points at and the swap value in the other half. The swap value is
  // moved onto the compared bytes here, so the ALU only merges.
  function automatic atom_prep_t atom_prepare(atom_operand_t operand);
    atom_prep_t                              prep;
    axi_atop_fields_t                        atop_fields;
    logic                                    is_compare;
    logic                                    is_swap;
    logic                                    signed_op;
    value_bytes_t                            value_bytes;
    logic             [ChunkOffsetWidth-1:0] chunk_offset;
    logic             [ WordOffsetWidth-1:0] word_offset;
    logic             [   LineOffsetWidth:0] window_start;
    logic             [   LineOffsetWidth:0] window_end;
    operand_poison_t                         operand_words;
    logic                                    swap_half;
    logic             [   LineOffsetWidth:0] field_end;
    chunk_t                                  window_chunk;
    chunk_t                                  swap_source;
    word_t                                   raw_word;
    word_mask_t                              raw_mask;
    word_mask_t                              view_mask;

    atop_fields = axi_atop_fields_t'(operand.atop);
    is_compare = (operand.atop == AtopCompare);
    is_swap = (operand.atop == AtopSwap);
    signed_op = (atop_fields.op == ATOM_SMAX) || (atop_fields.op == ATOM_SMIN);

    // Size of the value at AWADDR
    if (is_compare) begin
      value_bytes = value_bytes_t'(1) << (operand.size - axi_size_t'(1));
    end else begin
      value_bytes = value_bytes_t'(1) << operand.size;
    end

    chunk_offset = operand.offset[ChunkOffsetWidth-1:0];
    word_offset  = operand.offset[WordOffsetWidth-1:0];
    window_chunk = operand.data[ChunkWidth*operand.offset[ChunkOffsetWidth]+:ChunkWidth];

    // Kind and order
    if (is_compare) begin
      prep.kind = ATOM_KIND_COMPARE;
    end else if (is_swap) begin
      prep.kind = ATOM_KIND_SWAP;
    end else begin
      prep.kind = ATOM_KIND_ARITH;
    end
    prep.op = atop_fields.op;
    prep.big_endian = (prep.kind == ATOM_KIND_ARITH) && atop_fields.big_endian;
    prep.returns_data = atop_returns_data(atop_fields);
    prep.chunk = operand.offset[LineOffsetWidth-1:ChunkOffsetWidth];
    prep.word = operand.offset[WordOffsetWidth];

    // Mark the field in its chunk
    for (int unsigned byte_index = 0; byte_index < ChunkBytes; byte_index++) begin
      prep.field_mask[byte_index] = (byte_index >= 32'(chunk_offset)) &&
          (byte_index < 32'(chunk_offset) + 32'(value_bytes));
    end

    // Mark the line words the field touches
    field_end = {1'b0, operand.offset} + (LineOffsetWidth + 1)'(value_bytes);
    for (int unsigned word_index = 0; word_index < WordsPerLine; word_index++) begin
      prep.field_words[word_index] = (WordBytes * word_index < 32'(field_end)) &&
          (WordBytes * (word_index + 1) > 32'(operand.offset));
    end
    prep.whole_word = is_swap && (value_bytes == value_bytes_t'(WordBytes));

    // Find the operand words of the W beat
    // The outbound data fills the AWSIZE-aligned window around AWADDR, which
    // for an AtomicCompare holds both the compare and the swap value.
    window_start = {1'b0, operand.offset & ~LineOffsetWidth'(((1 << operand.size) - 1))};
    window_end = window_start + ((LineOffsetWidth + 1)'(1) << operand.size);
    for (int unsigned word_index = 0; word_index < OperandBytes / WordBytes; word_index++) begin
      operand_words[word_index] = (32'(window_start[$clog2(OperandBytes)-1:0]) <
                                   WordBytes * (word_index + 1)) &&
          (32'(window_start[$clog2(OperandBytes)-1:0]) + 32'(window_end - window_start) >
           WordBytes * word_index);
    end
    prep.operand_poisoned = |(operand.poison & operand_words);

    // Move the swap value onto the compared bytes
    swap_half = operand.offset[ChunkOffsetWidth] ^ value_bytes[ChunkOffsetWidth];
    swap_source = operand.data[ChunkWidth*swap_half+:ChunkWidth];
    prep.compare_chunk = window_chunk;
    if (is_compare) begin
      for (int unsigned byte_index = 0; byte_index < ChunkBytes; byte_index++) begin
        prep.write_chunk[8*byte_index+:8] =
            swap_source[8*(byte_index^32'(value_bytes[ChunkOffsetWidth-1:0]))+:8];
      end
    end else begin
      prep.write_chunk = window_chunk;
    end

    // Give the ALU a little-endian field
    raw_word = window_chunk[WordWidth*prep.word+:WordWidth];
    for (int unsigned byte_index = 0; byte_index < WordBytes; byte_index++) begin
      raw_mask[byte_index] = (byte_index >= 32'(word_offset)) &&
          (byte_index < 32'(word_offset) + 32'(value_bytes));
    end
    view_mask = prep.big_endian ? mask_swap(raw_mask) : raw_mask;
    prep.word_mask = view_mask;
    prep.operand_word = (prep.big_endian ? byte_swap(raw_word) : raw_word) &
        expand_word_mask(view_mask);

    // Find the byte that holds the sign
    // The field is contiguous, so its top byte is the one whose upper
    // neighbour is outside it.
    prep.sign_bytes = (signed_op && (prep.kind == ATOM_KIND_ARITH)) ?
        (view_mask & ~(view_mask >> 1)) : '0;

    return prep;
  endfunction

endpackage
