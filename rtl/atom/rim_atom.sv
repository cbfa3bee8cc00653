// Atomic unit

module rim_atom
  import rim_pkg::*;
  import rim_atom_pkg::*;
#(
    parameter bit UseMacros = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Operand capture at allocation
    input logic          trk_alloc_valid,
    input alloc_t        trk_alloc,
    input atom_operand_t axi_atom_operand,

    // Execution control
    input  trk_ref_t trk_atom_start,
    input  trk_ref_t trk_atom_cancel,
    output trk_ref_t atom_trk_written,

    // Row access
    output lbuf_read_t  atom_lbuf_read,
    input  logic        lbuf_atom_read_ready,
    input  logic        lbuf_atom_data_valid,
    input  trk_idx_t    lbuf_atom_data_idx,
    input  line_word_t  lbuf_atom_data,
    output lbuf_write_t atom_lbuf_write,
    input  logic        lbuf_atom_write_ready,

    // Original value for R
    output logic       atom_rd_valid,
    output trk_idx_t   atom_rd_idx,
    output line_word_t atom_rd_data
);

  // Bank of a tracker in the operand buffer
  function automatic operand_bank_t bank_of(trk_idx_t idx);
    return operand_bank_t'({1'b0, idx} >> OperandAddressWidth);
  endfunction

  // Match the cancel against a stage
  function automatic logic cancelled(trk_idx_t idx);
    return trk_atom_cancel.valid && (trk_atom_cancel.idx == idx);
  endfunction

  // Operand buffer
  logic                                operand_write;
  logic                                pick_fire;
  trk_idx_t                            pick_idx;
  logic                                read_valid_q;
  logic                                read_kill_q;
  trk_idx_t                            read_idx_q;
  atom_operand_t [NumOperandBanks-1:0] bank_read_data;
  atom_operand_t                       operand_read;

  // Capture the operands of an atomic piece
  // Only the index and kind of the allocation matter here.
  logic                                unused_alloc;

  assign unused_alloc = ^{
          trk_alloc.line_addr,
          trk_alloc.order_class,
          trk_alloc.stream,
          trk_alloc.id,
          trk_alloc.wr_burst,
          trk_alloc.rd_burst,
          trk_alloc.piece,
          trk_alloc.returns_data,
          trk_alloc.chained,
          trk_alloc.released
      };
  assign operand_write = trk_alloc_valid && (trk_alloc.kind == KIND_ATOMIC);

  for (genvar bank = 0; bank < NumOperandBanks; bank++) begin : gen_operand_bank
    logic                         bank_write;
    logic                         bank_read;
    logic [OperandEntryWidth-1:0] bank_data;

    assign bank_write = operand_write && (bank_of(trk_alloc.idx) == operand_bank_t'(bank));
    assign bank_read  = pick_fire && (bank_of(pick_idx) == operand_bank_t'(bank));

    rim_ram_1r1w #(
        .Width    (OperandEntryWidth),
        .Depth    (OperandBankDepth),
        .UseMacros(UseMacros)
    ) u_operand_ram (
        .clk          (clk),
        .wr_enable_in (bank_write),
        .wr_address_in(trk_alloc.idx[OperandAddressWidth-1:0]),
        .wr_data_in   (axi_atom_operand),
        .wr_mask_in   ('1),
        .rd_enable_in (bank_read),
        .rd_address_in(pick_idx[OperandAddressWidth-1:0]),
        .rd_data_out  (bank_data)
    );

    assign bank_read_data[bank] = atom_operand_t'(bank_data);
  end

  // The RAM holds its read data until the next pick, so it still belongs to
  // the waiting row read when that read is taken.
  assign operand_read = bank_read_data[bank_of(read_idx_q)];

  // Started operations
  trk_vec_t start_vec;
  trk_vec_t cancel_vec;
  trk_vec_t pending_q;
  trk_vec_t pick_request;
  trk_vec_t pick_grant;
  logic     pick_valid;
  logic     read_accept;
  credit_t  credit_q;

  always_comb begin
    start_vec  = '0;
    cancel_vec = '0;
    if (trk_atom_start.valid) begin
      start_vec[trk_atom_start.idx] = 1'b1;
    end
    if (trk_atom_cancel.valid) begin
      cancel_vec[trk_atom_cancel.idx] = 1'b1;
    end
  end

  // Choose the next row read
  // A started atomic waits here while the read port or the result queue is
  // busy. Every operation holds a credit from its pick until it leaves the
  // result queue, so the queue never overflows. The pick reads registers
  // only, because its index addresses the operand macros. A cancel in the
  // cycle of the pick kills the read instead of withdrawing it, since the
  // cancel arrives late from rim_trk in the Large build.
  assign pick_request = pending_q;

  rim_arb_rr #(
      .Width(NumTrackers)
  ) u_pick_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_in     (pick_request),
      .advance_in     (pick_fire),
      .grant_out      (pick_grant),
      .grant_valid_out(pick_valid),
      .grant_index_out(pick_idx)
  );

  assign read_accept = read_valid_q && lbuf_atom_read_ready;
  assign pick_fire = pick_valid && (!read_valid_q || read_accept) &&
      (credit_q < credit_t'(ResultDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q | start_vec) & ~cancel_vec & ~(pick_grant &{NumTrackers{pick_fire}});
    end
  end

  // Row read
  // Hold the read until the line buffer takes it
  // A cancelled read still goes out, because the request may not be
  // withdrawn, and its data is dropped further down.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_kill_q  <= 1'b0;
      read_idx_q   <= '0;
    end else if (pick_fire) begin
      read_valid_q <= 1'b1;
      read_kill_q  <= cancelled(pick_idx);
      read_idx_q   <= pick_idx;
    end else if (read_accept) begin
      read_valid_q <= 1'b0;
    end else if (cancelled(read_idx_q)) begin
      read_kill_q <= 1'b1;
    end
  end

  assign atom_lbuf_read.valid = read_valid_q;
  assign atom_lbuf_read.idx   = read_idx_q;

  // Keep the operands while the row is read
  logic          operand_valid_q;
  logic          operand_kill_q;
  trk_idx_t      operand_idx_q;
  atom_operand_t operand_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
      operand_kill_q  <= 1'b0;
    end else begin
      operand_valid_q <= read_accept;
      operand_kill_q  <= read_kill_q || cancelled(read_idx_q);
    end
  end

  always_ff @(posedge clk) begin
    if (read_accept) begin
      operand_idx_q <= read_idx_q;
      operand_q     <= operand_read;
    end
  end

  // Place the operands for the ALU
  // This stage lines the prepared operands up with the row, which the line
  // buffer returns two cycles after it takes the read.
  logic       prep_valid_q;
  logic       prep_kill_q;
  trk_idx_t   prep_idx_q;
  atom_prep_t prep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_valid_q <= 1'b0;
      prep_kill_q  <= 1'b0;
    end else begin
      prep_valid_q <= operand_valid_q;
      prep_kill_q  <= operand_kill_q || cancelled(operand_idx_q);
    end
  end

  always_ff @(posedge clk) begin
    if (operand_valid_q) begin
      prep_idx_q <= operand_idx_q;
      prep_q     <= atom_prepare(operand_q);
    end
  end

  // ALU
  logic         result_valid;
  logic         result_kill;
  atom_result_t result;

  rim_atom_alu u_alu (
      .clk             (clk),
      .rst_n           (rst_n),
      .op_valid_in     (prep_valid_q),
      .op_kill_in      (prep_kill_q),
      .op_idx_in       (prep_idx_q),
      .op_prep_in      (prep_q),
      .line_in         (lbuf_atom_data),
      .cancel_in       (trk_atom_cancel),
      .result_valid_out(result_valid),
      .result_kill_out (result_kill),
      .result_out      (result)
  );

  // Result queue and row write
  atom_result_t                    result_q      [ResultDepth];
  logic          [ResultDepth-1:0] entry_valid_q;
  logic          [ResultDepth-1:0] entry_kill_q;
  result_index_t                   head_q;
  result_index_t                   tail_q;

  logic                            push;
  logic                            push_drop;
  logic                            head_valid;
  logic                            head_kill;
  atom_result_t                    head;
  logic                            write_fire;
  logic                            pop;

  // Drop a cancelled result before it queues
  assign push = result_valid && !result_kill;
  assign push_drop = result_valid && result_kill;

  assign head_valid = entry_valid_q[head_q];
  assign head_kill = entry_kill_q[head_q];
  assign head = result_q[head_q];

  // Write the head, or drop it when cancelled before its request
  // A row write once requested is never withdrawn. When a cancel reaches it
  // while it waits, it still completes but reports no commit and returns no
  // value. The row it leaves behind is overwritten by the fill of the line's
  // re-acquisition.
  logic head_requested_q;
  logic write_valid;

  assign write_valid = head_valid && (!head_kill || head_requested_q);
  assign write_fire = write_valid && lbuf_atom_write_ready;
  assign pop = head_valid && (write_fire || !write_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_requested_q <= 1'b0;
    end else if (pop) begin
      head_requested_q <= 1'b0;
    end else if (write_valid) begin
      head_requested_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_kill_q  <= '0;
      head_q        <= '0;
      tail_q        <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ResultDepth; entry++) begin
        if (push && (tail_q == result_index_t'(entry))) begin
          entry_valid_q[entry] <= 1'b1;
          entry_kill_q[entry]  <= 1'b0;
        end else begin
          if (pop && (head_q == result_index_t'(entry))) begin
            entry_valid_q[entry] <= 1'b0;
          end
          if (entry_valid_q[entry] && cancelled(result_q[entry].idx)) begin
            entry_kill_q[entry] <= 1'b1;
          end
        end
      end
      if (push) begin
        tail_q <= tail_q + result_index_t'(1);
      end
      if (pop) begin
        head_q <= head_q + result_index_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      result_q[tail_q] <= result;
    end
  end

  // Count credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (pick_fire || push_drop || pop) begin
      credit_q <= credit_q + credit_t'(pick_fire) - credit_t'(push_drop) - credit_t'(pop);
    end
  end

  // Build the written line
  always_comb begin
    atom_lbuf_write.valid = write_valid;
    atom_lbuf_write.idx = head.idx;
    atom_lbuf_write.poison = head.new_poison;
    for (int unsigned chunk = 0; chunk < ChunksPerLine; chunk++) begin
      atom_lbuf_write.data[ChunkWidth*chunk+:ChunkWidth] =
          (head.chunk == chunk_index_t'(chunk)) ? head.new_chunk :
          head.original.data[ChunkWidth*chunk+:ChunkWidth];
    end
  end

  // Report the commit and return the original line
  logic write_committed;

  assign write_committed = write_fire && !head_kill;
  assign atom_trk_written.valid = write_committed;
  assign atom_trk_written.idx = head.idx;
  assign atom_rd_valid = write_committed && head.returns_data;
  assign atom_rd_idx = head.idx;
  assign atom_rd_data = head.original;

  // The row comes back in the cycle the prepared stage expects it, which the
  // checker confirms, so the returned index is not needed here.
  trk_idx_t lbuf_atom_data_idx_unused;
  logic     lbuf_atom_data_valid_unused;

  assign lbuf_atom_data_idx_unused   = lbuf_atom_data_idx;
  assign lbuf_atom_data_valid_unused = lbuf_atom_data_valid;

endmodule
