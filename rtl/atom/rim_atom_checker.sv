// Atomic unit checker

module rim_atom_checker
  import rim_pkg::*;
  import rim_atom_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input trk_ref_t    trk_atom_start,
    input trk_ref_t    trk_atom_cancel,
    input trk_ref_t    atom_trk_written,
    input lbuf_read_t  atom_lbuf_read,
    input logic        lbuf_atom_read_ready,
    input logic        lbuf_atom_data_valid,
    input trk_idx_t    lbuf_atom_data_idx,
    input lbuf_write_t atom_lbuf_write,
    input logic        lbuf_atom_write_ready,
    input logic        atom_rd_valid,
    input trk_idx_t    atom_rd_idx,

    // Internal state
    input trk_vec_t                       pending_q,
    input logic                           pick_fire,
    input trk_vec_t                       pick_request,
    input trk_idx_t                       pick_idx,
    input logic                           read_valid_q,
    input logic                           read_kill_q,
    input trk_idx_t                       read_idx_q,
    input logic                           operand_valid_q,
    input logic                           operand_kill_q,
    input trk_idx_t                       operand_idx_q,
    input logic                           prep_valid_q,
    input logic                           prep_kill_q,
    input trk_idx_t                       prep_idx_q,
    input logic                           select_valid_q,
    input logic                           select_kill_q,
    input trk_idx_t                       select_idx_q,
    input logic                           low_valid_q,
    input logic                           low_kill_q,
    input trk_idx_t                       low_idx_q,
    input logic         [ResultDepth-1:0] entry_valid_q,
    input logic         [ResultDepth-1:0] entry_kill_q,
    input atom_result_t                   result_q       [ResultDepth],
    input logic                           push,
    input logic                           pop,
    input credit_t                        credit_q
);

  /* verilator lint_off SYNCASYNCNET */

  // Live operations of each tracker
  // An operation is live from its start until its row write or its cancel.
  trk_vec_t live_vec;
  int unsigned flight_count;

  always_comb begin
    live_vec = pending_q;
    flight_count = 0;
    if (read_valid_q) begin
      flight_count++;
      if (!read_kill_q) live_vec[read_idx_q] = 1'b1;
    end
    if (operand_valid_q) begin
      flight_count++;
      if (!operand_kill_q) live_vec[operand_idx_q] = 1'b1;
    end
    if (prep_valid_q) begin
      flight_count++;
      if (!prep_kill_q) live_vec[prep_idx_q] = 1'b1;
    end
    if (select_valid_q) begin
      flight_count++;
      if (!select_kill_q) live_vec[select_idx_q] = 1'b1;
    end
    if (low_valid_q) begin
      flight_count++;
      if (!low_kill_q) live_vec[low_idx_q] = 1'b1;
    end
    for (int unsigned entry = 0; entry < ResultDepth; entry++) begin
      if (entry_valid_q[entry]) begin
        flight_count++;
        if (!entry_kill_q[entry]) live_vec[result_q[entry].idx] = 1'b1;
      end
    end
  end

  // Tracker protocol
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_atom_start.valid |-> !live_vec[trk_atom_start.idx])
  else $error("rim_atom: start of a tracker whose operation is still live");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_atom_cancel.valid |-> live_vec[trk_atom_cancel.idx])
  else $error("rim_atom: cancel of a tracker with no live operation");

  assert property (@(posedge clk) disable iff (!rst_n)
      atom_trk_written.valid |-> live_vec[atom_trk_written.idx] &&
      !(trk_atom_cancel.valid && (trk_atom_cancel.idx == atom_trk_written.idx)))
  else $error("rim_atom: row write reported for an operation that is not live");

  assert property (@(posedge clk) disable iff (!rst_n)
      atom_rd_valid |-> atom_trk_written.valid && (atom_rd_idx == atom_trk_written.idx))
  else $error("rim_atom: original value returned without its row write");

  // Row read handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      atom_lbuf_read.valid && !lbuf_atom_read_ready |=> atom_lbuf_read.valid &&
      $stable(
      atom_lbuf_read.idx
  ))
  else $error("rim_atom: row read dropped or changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      atom_lbuf_read.valid && lbuf_atom_read_ready |-> ##2 lbuf_atom_data_valid &&
      (lbuf_atom_data_idx == $past(
      atom_lbuf_read.idx, 2
  )))
  else $error("rim_atom: row data missing two cycles after the read");

  assert property (@(posedge clk) disable iff (!rst_n) lbuf_atom_data_valid == prep_valid_q)
  else $error("rim_atom: row data out of step with the prepared operands");

  assert property (@(posedge clk) disable iff (!rst_n)
      prep_valid_q |-> lbuf_atom_data_idx == prep_idx_q)
  else $error("rim_atom: row data for another tracker");

  // Row write handshake
  // A requested write is never withdrawn, also when its operation is cancelled.
  assert property (@(posedge clk) disable iff (!rst_n)
      atom_lbuf_write.valid && !lbuf_atom_write_ready |=> atom_lbuf_write.valid && $stable(
      atom_lbuf_write
  ))
  else $error("rim_atom: row write dropped or changed while waiting");

  // Pick, credits and queue
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> pick_request[pick_idx])
  else $error("rim_atom: pick of a tracker that did not request");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(credit_q) <= ResultDepth)
  else $error("rim_atom: credit count above the queue depth");

  assert property (@(posedge clk) disable iff (!rst_n) flight_count == 32'(credit_q))
  else $error("rim_atom: credits do not match the operations in flight");

  assert property (@(posedge clk) disable iff (!rst_n) push |-> !(&entry_valid_q) || pop)
  else $error("rim_atom: push into a full result queue");

  // Interesting cases
  cover property (@(posedge clk) disable iff (!rst_n)
      atom_lbuf_write.valid && !lbuf_atom_write_ready && trk_atom_cancel.valid &&
      (trk_atom_cancel.idx == atom_lbuf_write.idx));
  cover property (@(posedge clk) disable iff (!rst_n) credit_q == credit_t'(ResultDepth));
  cover property (@(posedge clk) disable iff (!rst_n)
      atom_lbuf_read.valid && !lbuf_atom_read_ready);
  cover property (@(posedge clk) disable iff (!rst_n) trk_atom_cancel.valid && read_valid_q &&
                  (trk_atom_cancel.idx == read_idx_q));
  cover property (@(posedge clk) disable iff (!rst_n) trk_atom_cancel.valid && pick_fire &&
                  (trk_atom_cancel.idx == pick_idx));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rim_atom rim_atom_checker u_rim_atom_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .trk_atom_start       (trk_atom_start),
    .trk_atom_cancel      (trk_atom_cancel),
    .atom_trk_written     (atom_trk_written),
    .atom_lbuf_read       (atom_lbuf_read),
    .lbuf_atom_read_ready (lbuf_atom_read_ready),
    .lbuf_atom_data_valid (lbuf_atom_data_valid),
    .lbuf_atom_data_idx   (lbuf_atom_data_idx),
    .atom_lbuf_write      (atom_lbuf_write),
    .lbuf_atom_write_ready(lbuf_atom_write_ready),
    .atom_rd_valid        (atom_rd_valid),
    .atom_rd_idx          (atom_rd_idx),
    .pending_q            (pending_q),
    .pick_fire            (pick_fire),
    .pick_request         (pick_request),
    .pick_idx             (pick_idx),
    .read_valid_q         (read_valid_q),
    .read_kill_q          (read_kill_q),
    .read_idx_q           (read_idx_q),
    .operand_valid_q      (operand_valid_q),
    .operand_kill_q       (operand_kill_q),
    .operand_idx_q        (operand_idx_q),
    .prep_valid_q         (prep_valid_q),
    .prep_kill_q          (prep_kill_q),
    .prep_idx_q           (prep_idx_q),
    .select_valid_q       (u_alu.select_valid_q),
    .select_kill_q        (u_alu.select_kill_q),
    .select_idx_q         (u_alu.select_idx_q),
    .low_valid_q          (u_alu.low_valid_q),
    .low_kill_q           (u_alu.low_kill_q),
    .low_idx_q            (u_alu.low_idx_q),
    .entry_valid_q        (entry_valid_q),
    .entry_kill_q         (entry_kill_q),
    .result_q             (result_q),
    .push                 (push),
    .pop                  (pop),
    .credit_q             (credit_q)
);
