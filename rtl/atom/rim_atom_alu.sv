// Atomic ALU pipeline

module rim_atom_alu
  import rim_pkg::*;
  import rim_atom_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Operation meeting its row
    input logic       op_valid_in,
    input logic       op_kill_in,
    input trk_idx_t   op_idx_in,
    input atom_prep_t op_prep_in,
    input line_word_t line_in,

    // Cancel by the tracker
    input trk_ref_t cancel_in,

    // Result
    output logic         result_valid_out,
    output logic         result_kill_out,
    output atom_result_t result_out
);

  // Field selection
  logic       select_valid_q;
  logic       select_kill_q;
  trk_idx_t   select_idx_q;
  atom_prep_t select_prep_q;
  line_word_t select_line_q;
  chunk_t     select_chunk_q;
  word_t      select_word_q;

  chunk_t     line_chunk;
  word_t      line_word;

  // Pick the chunk and word of the field
  assign line_chunk = line_in.data[ChunkWidth*op_prep_in.chunk+:ChunkWidth];
  assign line_word  = line_chunk[WordWidth*op_prep_in.word+:WordWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      select_kill_q  <= 1'b0;
    end else begin
      select_valid_q <= op_valid_in;
      select_kill_q  <= op_kill_in || (cancel_in.valid && (cancel_in.idx == op_idx_in));
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_in) begin
      select_idx_q   <= op_idx_in;
      select_prep_q  <= op_prep_in;
      select_line_q  <= line_in;
      select_chunk_q <= line_chunk;
      select_word_q  <= op_prep_in.big_endian ? byte_swap(line_word) : line_word;
    end
  end

  // Low halves of the add and the compares
  logic                            low_valid_q;
  logic                            low_kill_q;
  trk_idx_t                        low_idx_q;
  atom_prep_t                      low_prep_q;
  line_word_t                      low_line_q;
  chunk_t                          low_chunk_q;
  word_t                           low_original_q;
  logic       [     HalfWidth-1:0] low_sum_q;
  logic                            low_carry_q;
  logic                            low_high_less_q;
  logic                            low_high_equal_q;
  logic                            low_low_less_q;
  logic       [SlicesPerChunk-1:0] low_slice_equal_q;

  word_t                           field_bits;
  word_t                           sign_bits;
  word_t                           original_key;
  word_t                           operand_key;
  logic       [       HalfWidth:0] sum_low;
  chunk_t                          compare_difference;
  logic       [SlicesPerChunk-1:0] slice_equal;

  assign field_bits = expand_word_mask(select_prep_q.word_mask);
  assign sign_bits = expand_sign_bytes(select_prep_q.sign_bytes);

  // Add the low halves
  assign sum_low = {1'b0, select_word_q[HalfWidth-1:0]} +
      {1'b0, select_prep_q.operand_word[HalfWidth-1:0]};

  // Order the fields as unsigned keys
  // Bytes outside the field are zero in both keys, and flipping the field's
  // sign bit turns a signed order into an unsigned one.
  assign original_key = (select_word_q & field_bits) ^ sign_bits;
  assign operand_key = select_prep_q.operand_word ^ sign_bits;

  // Compare the AtomicCompare value by slices
  assign compare_difference = (select_chunk_q ^ select_prep_q.compare_chunk) & expand_chunk_mask(
      select_prep_q.field_mask
  );

  always_comb begin
    for (int unsigned slice = 0; slice < SlicesPerChunk; slice++) begin
      slice_equal[slice] = (compare_difference[SliceWidth*slice+:SliceWidth] == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_valid_q <= 1'b0;
      low_kill_q  <= 1'b0;
    end else begin
      low_valid_q <= select_valid_q;
      low_kill_q  <= select_kill_q || (cancel_in.valid && (cancel_in.idx == select_idx_q));
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid_q) begin
      low_idx_q <= select_idx_q;
      low_prep_q <= select_prep_q;
      low_line_q <= select_line_q;
      low_chunk_q <= select_chunk_q;
      low_original_q <= select_word_q;
      low_sum_q <= sum_low[HalfWidth-1:0];
      low_carry_q <= sum_low[HalfWidth];
      low_high_less_q <= original_key[WordWidth-1:HalfWidth] < operand_key[WordWidth-1:HalfWidth];
      low_high_equal_q <= original_key[WordWidth-1:HalfWidth] == operand_key[WordWidth-1:HalfWidth];
      low_low_less_q <= original_key[HalfWidth-1:0] < operand_key[HalfWidth-1:0];
      low_slice_equal_q <= slice_equal;
    end
  end

  // High half, result and poison
  word_t                        operand;
  word_t                        field;
  logic         [HalfWidth-1:0] sum_high;
  logic                         original_less;
  word_t                        alu_value;
  word_t                        merged_view;
  word_t                        merged_word;
  chunk_t                       arith_chunk;
  chunk_t                       write_bits;
  chunk_t                       merged_chunk;
  chunk_t                       new_chunk;
  line_poison_t                 new_poison;

  assign operand = low_prep_q.operand_word;
  assign field = expand_word_mask(low_prep_q.word_mask);

  // Finish the add and the order
  assign sum_high = low_original_q[WordWidth-1:HalfWidth] + operand[WordWidth-1:HalfWidth] +
      HalfWidth'(low_carry_q);
  assign original_less = low_high_less_q || (low_high_equal_q && low_low_less_q);

  // Apply the operation
  always_comb begin
    unique case (low_prep_q.op)
      ATOM_ADD: alu_value = {sum_high, low_sum_q};
      ATOM_CLR: alu_value = low_original_q & ~operand;
      ATOM_EOR: alu_value = low_original_q ^ operand;
      ATOM_SET: alu_value = low_original_q | operand;
      ATOM_SMAX, ATOM_UMAX: alu_value = original_less ? operand : low_original_q;
      ATOM_SMIN, ATOM_UMIN: alu_value = original_less ? low_original_q : operand;
    endcase
  end

  // Put the field back in memory order
  assign merged_view = (alu_value & field) | (low_original_q & ~field);
  assign merged_word = low_prep_q.big_endian ? byte_swap(merged_view) : merged_view;

  always_comb begin
    arith_chunk = low_chunk_q;
    arith_chunk[WordWidth*low_prep_q.word+:WordWidth] = merged_word;
  end

  // Merge a swap value
  assign write_bits   = expand_chunk_mask(low_prep_q.field_mask);
  assign merged_chunk = (low_prep_q.write_chunk & write_bits) | (low_chunk_q & ~write_bits);

  always_comb begin
    unique case (low_prep_q.kind)
      ATOM_KIND_SWAP: new_chunk = merged_chunk;
      ATOM_KIND_COMPARE: new_chunk = (&low_slice_equal_q) ? merged_chunk : low_chunk_q;
      default: new_chunk = arith_chunk;
    endcase
  end

  // Poison the words that depend on a bad word
  // A swap of a whole word keeps nothing of it but the operand. A compare makes
  // every written word depend on every word of the compared value and of the
  // operands. A poisoned operand poisons the words it is written into.
  line_poison_t operand_poison;

  assign operand_poison = low_prep_q.operand_poisoned ? low_prep_q.field_words : '0;

  always_comb begin
    new_poison = low_line_q.poison | operand_poison;
    if (low_prep_q.whole_word) begin
      new_poison = (low_line_q.poison & ~low_prep_q.field_words) | operand_poison;
    end else if ((low_prep_q.kind == ATOM_KIND_COMPARE) &&
                 ((|(low_line_q.poison & low_prep_q.field_words)) ||
                  low_prep_q.operand_poisoned)) begin
      new_poison = low_line_q.poison | low_prep_q.field_words;
    end
  end

  // The last stage no longer needs the compare inputs
  logic unused_low_prep;

  assign unused_low_prep  = ^{low_prep_q.sign_bytes, low_prep_q.compare_chunk};

  assign result_valid_out = low_valid_q;
  assign result_kill_out  = low_kill_q || (cancel_in.valid && (cancel_in.idx == low_idx_q));

  always_comb begin
    result_out.idx = low_idx_q;
    result_out.returns_data = low_prep_q.returns_data;
    result_out.chunk = low_prep_q.chunk;
    result_out.new_chunk = new_chunk;
    result_out.new_poison = new_poison;
    result_out.original = low_line_q;
  end

endmodule
