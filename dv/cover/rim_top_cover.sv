// Bridge cover points

// The cover module reads only some fields of the structs it is handed.
/* verilator lint_off UNUSEDSIGNAL */
module rim_top_cover
  import rim_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation and atomic operands
    input logic          trk_alloc_valid,
    input alloc_t        trk_alloc,
    input atom_operand_t axi_atom_operand,

    // Failures
    input order_grant_t [1:0] order_trk_grant,
    input trk_event_t         trk_order_fail,
    input logic               link_drain,

    // Snoop decisions
    input snoop_decision_t trk_snp_decision,

    // Error events
    input err_event_t  axi_ras_error,
    input err_event_t  trk_ras_error,
    input err_event_t  lbuf_ras_error,
    input ecc_counts_t lbuf_ras_ecc_counts,
    input err_event_t  link_ras_parity_error,
    input err_event_t  link_ras_protocol_error
);

  localparam int unsigned NumErrCodes = 16;
  localparam int unsigned NumClasses = 3;

  typedef enum logic [1:0] {
    FAIL_NDERR   = 2'd0,
    FAIL_TIMEOUT = 2'd1,
    FAIL_FENCE   = 2'd2,
    FAIL_DRAIN   = 2'd3
  } fail_kind_e;

  order_class_e                        class_q      [NumTrackers];
  piece_kind_e                         kind_q       [NumTrackers];
  logic         [ NumClasses-1:0][3:0] class_failed;
  logic         [NumErrCodes-1:0]      code_logged;
  logic         [            2:0]      atomic_kind;
  logic         [            5:0]      atomic_bytes;

  // Class and kind of every allocated piece
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumTrackers; i++) begin
        class_q[i] <= ORDER_ORDERED;
        kind_q[i]  <= KIND_READ;
      end
    end else if (trk_alloc_valid) begin
      class_q[trk_alloc.idx] <= trk_alloc.order_class;
      kind_q[trk_alloc.idx]  <= trk_alloc.kind;
    end
  end

  // Failed writes and atomics by class and cause
  // A fence failure is a fail grant from rim_order, a drain failure is a fail
  // report while the link drains, and the other two come with their error code.
  always_comb begin
    class_failed = '0;
    if (trk_ras_error.valid && (kind_q[trk_ras_error.idx] != KIND_READ)) begin
      if (trk_ras_error.code == ERR_NDERR) begin
        class_failed[class_q[trk_ras_error.idx]][FAIL_NDERR] = 1'b1;
      end
      if (trk_ras_error.code == ERR_WRITE_TIMEOUT) begin
        class_failed[class_q[trk_ras_error.idx]][FAIL_TIMEOUT] = 1'b1;
      end
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (order_trk_grant[slot].valid && (order_trk_grant[slot].kind == GRANT_FAIL) &&
          (kind_q[order_trk_grant[slot].idx] != KIND_READ)) begin
        class_failed[class_q[order_trk_grant[slot].idx]][FAIL_FENCE] = 1'b1;
      end
    end
    if (trk_order_fail.valid && link_drain && (kind_q[trk_order_fail.idx] != KIND_READ)) begin
      class_failed[class_q[trk_order_fail.idx]][FAIL_DRAIN] = 1'b1;
    end
  end

  // Error codes that reach rim_ras
  always_comb begin
    code_logged = '0;
    code_logged[axi_ras_error.code] |= axi_ras_error.valid;
    code_logged[trk_ras_error.code] |= trk_ras_error.valid;
    code_logged[lbuf_ras_error.code] |= lbuf_ras_error.valid;
    code_logged[link_ras_parity_error.code] |= link_ras_parity_error.valid;
    code_logged[link_ras_protocol_error.code] |= link_ras_protocol_error.valid;
  end

  // Atomic operation and data size at allocation
  // The kind is 1 for AtomicStore, 2 for AtomicLoad, 3 for AtomicSwap and 4
  // for AtomicCompare, and 0 for anything else.
  always_comb begin
    atomic_kind = 3'd0;
    if (trk_alloc_valid && (trk_alloc.kind == KIND_ATOMIC)) begin
      if (axi_atom_operand.atop[5:4] == AtopStore) begin
        atomic_kind = 3'd1;
      end else if (axi_atom_operand.atop[5:4] == AtopLoad) begin
        atomic_kind = 3'd2;
      end else if (axi_atom_operand.atop == AtopSwap) begin
        atomic_kind = 3'd3;
      end else if (axi_atom_operand.atop == AtopCompare) begin
        atomic_kind = 3'd4;
      end
    end
    atomic_bytes = 6'(1 << axi_atom_operand.size);
  end

  // Ordering class with each failure cause
  // A relaxed write is never failed by a fence, so that pair has no point.
  fail_ordered_nderr :
  cover property (@(posedge clk) disable iff (!rst_n) class_failed[ORDER_ORDERED][FAIL_NDERR]);
  fail_ordered_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) class_failed[ORDER_ORDERED][FAIL_TIMEOUT]);
  fail_ordered_fence :
  cover property (@(posedge clk) disable iff (!rst_n) class_failed[ORDER_ORDERED][FAIL_FENCE]);
  fail_ordered_drain :
  cover property (@(posedge clk) disable iff (!rst_n) class_failed[ORDER_ORDERED][FAIL_DRAIN]);
  fail_relaxed_nderr :
  cover property (@(posedge clk) disable iff (!rst_n) class_failed[ORDER_RELAXED][FAIL_NDERR]);
  fail_relaxed_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) class_failed[ORDER_RELAXED][FAIL_TIMEOUT]);
  fail_relaxed_drain :
  cover property (@(posedge clk) disable iff (!rst_n) class_failed[ORDER_RELAXED][FAIL_DRAIN]);
  fail_id_ordered_nderr :
  cover property (@(posedge clk) disable iff (!rst_n) class_failed[ORDER_ID_ORDERED][FAIL_NDERR]);
  fail_id_ordered_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) class_failed[ORDER_ID_ORDERED][FAIL_TIMEOUT]);
  fail_id_ordered_fence :
  cover property (@(posedge clk) disable iff (!rst_n) class_failed[ORDER_ID_ORDERED][FAIL_FENCE]);
  fail_id_ordered_drain :
  cover property (@(posedge clk) disable iff (!rst_n) class_failed[ORDER_ID_ORDERED][FAIL_DRAIN]);


  // Each atomic operation at each size
  atomic_store_1 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd1) && (atomic_bytes == 6'd1));
  atomic_store_2 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd1) && (atomic_bytes == 6'd2));
  atomic_store_4 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd1) && (atomic_bytes == 6'd4));
  atomic_store_8 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd1) && (atomic_bytes == 6'd8));
  atomic_load_1 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd2) && (atomic_bytes == 6'd1));
  atomic_load_2 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd2) && (atomic_bytes == 6'd2));
  atomic_load_4 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd2) && (atomic_bytes == 6'd4));
  atomic_load_8 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd2) && (atomic_bytes == 6'd8));
  atomic_swap_1 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd3) && (atomic_bytes == 6'd1));
  atomic_swap_2 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd3) && (atomic_bytes == 6'd2));
  atomic_swap_4 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd3) && (atomic_bytes == 6'd4));
  atomic_swap_8 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd3) && (atomic_bytes == 6'd8));
  atomic_compare_2 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd4) && (atomic_bytes == 6'd2));
  atomic_compare_4 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd4) && (atomic_bytes == 6'd4));
  atomic_compare_8 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd4) && (atomic_bytes == 6'd8));
  atomic_compare_16 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd4) && (atomic_bytes == 6'd16));
  atomic_compare_32 :
  cover property (@(posedge clk) disable iff (!rst_n) (atomic_kind == 3'd4) && (atomic_bytes == 6'd32));

  // Each snoop answer
  snoop_answer_not_held :
  cover property (@(posedge clk) disable iff (!rst_n) trk_snp_decision.valid && (trk_snp_decision.result == SNOOP_NOT_HELD));
  snoop_answer_release :
  cover property (@(posedge clk) disable iff (!rst_n) trk_snp_decision.valid && (trk_snp_decision.result == SNOOP_RELEASE));
  snoop_answer_supply :
  cover property (@(posedge clk) disable iff (!rst_n) trk_snp_decision.valid && (trk_snp_decision.result == SNOOP_SUPPLY));
  snoop_answer_supply_wb_sent :
  cover property (@(posedge clk) disable iff (!rst_n) trk_snp_decision.valid && (trk_snp_decision.result == SNOOP_SUPPLY_WB_SENT));

  // Each error code reaching the log
  logged_axi_protocol :
  cover property (@(posedge clk) disable iff (!rst_n) code_logged[ERR_AXI_PROTOCOL]);
  logged_nderr :
  cover property (@(posedge clk) disable iff (!rst_n) code_logged[ERR_NDERR]);
  logged_derr :
  cover property (@(posedge clk) disable iff (!rst_n) code_logged[ERR_DERR]);
  logged_write_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) code_logged[ERR_WRITE_TIMEOUT]);
  logged_read_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) code_logged[ERR_READ_TIMEOUT]);
  logged_wb_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) code_logged[ERR_WB_TIMEOUT]);
  counted_ecc_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) lbuf_ras_ecc_counts.corrected != '0);
  counted_ecc_uncorrected :
  cover property (@(posedge clk) disable iff (!rst_n) lbuf_ras_ecc_counts.uncorrected != '0);
  logged_ecc_uncorrected :
  cover property (@(posedge clk) disable iff (!rst_n) code_logged[ERR_ECC_UNCORRECTED]);
  logged_link_parity :
  cover property (@(posedge clk) disable iff (!rst_n) code_logged[ERR_LINK_PARITY]);
  logged_link_protocol :
  cover property (@(posedge clk) disable iff (!rst_n) code_logged[ERR_LINK_PROTOCOL]);
  logged_late_response :
  cover property (@(posedge clk) disable iff (!rst_n) code_logged[ERR_LATE_RESPONSE]);
  logged_lost_line :
  cover property (@(posedge clk) disable iff (!rst_n) code_logged[ERR_LOST_LINE]);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind rim_top rim_top_cover u_rim_top_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .trk_alloc_valid        (trk_alloc_valid),
    .trk_alloc              (trk_alloc),
    .axi_atom_operand       (axi_atom_operand),
    .order_trk_grant        (order_trk_grant),
    .trk_order_fail         (trk_order_fail),
    .link_drain             (link_drain),
    .trk_snp_decision       (trk_snp_decision),
    .axi_ras_error          (axi_ras_error),
    .trk_ras_error          (trk_ras_error),
    .lbuf_ras_error         (lbuf_ras_error),
    .lbuf_ras_ecc_counts    (lbuf_ras_ecc_counts),
    .link_ras_parity_error  (link_ras_parity_error),
    .link_ras_protocol_error(link_ras_protocol_error)
);
