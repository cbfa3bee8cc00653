// Tracker response decode

module rim_trk_rsp
  import rim_pkg::*;
  import rim_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Link reset
    input logic link_reset,

    // Responses from the mesh
    input rsp_msg_t    [1:0] link_trk_rsp,
    input logic              link_rx_dat_valid,
    input dat_opcode_e       link_rx_dat_opcode,
    input resp_err_e         link_rx_dat_err,
    input txn_id_t           link_rx_dat_txn_id,
    input home_t             link_rx_dat_home,

    // Decoded for the trackers
    output trk_vec_t    [1:0] rsp_hit_out,
    output rsp_opcode_e [1:0] rsp_opcode_out,
    output resp_err_e   [1:0] rsp_err_out,
    output gen_t        [1:0] rsp_gen_out,
    output home_t       [1:0] rsp_home_out,
    output trk_vec_t          dat_hit_out,
    output gen_t              dat_gen_out,
    output resp_err_e         dat_err_out,
    output home_t             dat_home_out,

    // Answers of the trackers
    input rsp_answer_t [1:0] rsp_answer_in[NumTrackers],
    input dat_answer_t       dat_answer_in[NumTrackers],
    input dat_check_t        dat_check_in [NumTrackers],

    // Fabric data commands
    output fill_cmd_t    trk_lbuf_fill,
    output rd_data_cmd_t dat_rd_out,

    // Refused requests
    output trk_ref_t [1:0] trk_req_retry,

    // Late and unexpected responses
    output logic     [1:0] late_events_out,
    output trk_idx_t       late_idx_out,
    output logic           trk_link_protocol_error
);

  localparam int unsigned TxnPadWidth = TxnIdWidth - TagWidth;

  // Check the shape of each message
  // The upper identifier bits must be zero, so a tag outside the tracker
  // range reaches no tracker and is reported as unexpected.
  logic [1:0] rsp_valid;
  logic [1:0] rsp_bad;
  tag_t [1:0] rsp_tag;
  logic       dat_valid;
  logic       dat_bad;
  tag_t       dat_tag;

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      logic shape_ok;
      rsp_tag[slot] = tag_of(link_trk_rsp[slot].txn_id);
      shape_ok = ((link_trk_rsp[slot].opcode == RSP_COMP) ||
                  (link_trk_rsp[slot].opcode == RSP_COMP_DBID) ||
                  (link_trk_rsp[slot].opcode == RSP_RETRY_ACK));
      if (TxnPadWidth > 0) begin
        shape_ok = shape_ok && ((link_trk_rsp[slot].txn_id >> TagWidth) == '0);
      end
      rsp_valid[slot] = link_trk_rsp[slot].valid && shape_ok;
      rsp_bad[slot]   = link_trk_rsp[slot].valid && !shape_ok;
    end
  end

  always_comb begin
    logic shape_ok;
    dat_tag  = tag_of(link_rx_dat_txn_id);
    shape_ok = (link_rx_dat_opcode == DAT_COMP_DATA);
    if (TxnPadWidth > 0) begin
      shape_ok = shape_ok && ((link_rx_dat_txn_id >> TagWidth) == '0);
    end
    dat_valid = link_rx_dat_valid && shape_ok;
    dat_bad   = link_rx_dat_valid && !shape_ok;
  end

  // Decode for the trackers
  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      rsp_hit_out[slot] = '0;
      rsp_hit_out[slot][rsp_tag[slot].idx] = rsp_valid[slot];
      rsp_opcode_out[slot] = link_trk_rsp[slot].opcode;
      rsp_err_out[slot] = link_trk_rsp[slot].err;
      rsp_gen_out[slot] = rsp_tag[slot].gen;
      rsp_home_out[slot] = link_trk_rsp[slot].home;
    end
    dat_hit_out = '0;
    dat_hit_out[dat_tag.idx] = dat_valid;
    dat_gen_out = dat_tag.gen;
    dat_err_out = link_rx_dat_err;
    dat_home_out = link_rx_dat_home;
  end

  // Collect the answers
  // At most one tracker is addressed by each slot, so an OR picks its answer.
  rsp_answer_t [1:0] rsp_answer;
  dat_answer_t       dat_answer;
  dat_check_t        dat_check;

  always_comb begin
    rsp_answer = '0;
    dat_answer = '0;
    dat_check  = '0;
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      rsp_answer = rsp_answer | rsp_answer_in[index];
      dat_answer = dat_answer | dat_answer_in[index];
      dat_check  = dat_check | dat_check_in[index];
    end
  end

  // Fill and read data commands, one cycle after the data
  // Every received line gets a fill command, a dropped one included, because
  // rim_lbuf has registered the line and waits for the command.
  fill_cmd_t    fill_d;
  rd_data_cmd_t dat_rd_d;

  always_comb begin
    fill_d.valid = link_rx_dat_valid;
    fill_d.idx = dat_tag.idx;
    fill_d.mode = dat_valid ? dat_answer.mode : FILL_DROP;
    fill_d.data_error = dat_valid && dat_answer.data_error;
    dat_rd_d.valid = dat_valid && dat_answer.read;
    dat_rd_d.idx = dat_tag.idx;
    dat_rd_d.status = dat_answer.status;
    dat_rd_d.bypass = (dat_answer.status != RD_STATUS_SLVERR);
  end

  // Load the answer bits in every cycle and the indexes only with a message
  // The collected answers end the unit's worst paths, so their bits get no
  // hold multiplexer. The same holds for the late count and the protocol
  // error below.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_lbuf_fill <= '0;
      dat_rd_out <= '0;
    end else begin
      trk_lbuf_fill.valid <= fill_d.valid;
      trk_lbuf_fill.mode <= fill_d.mode;
      trk_lbuf_fill.data_error <= fill_d.data_error;
      dat_rd_out.valid <= dat_rd_d.valid;
      dat_rd_out.status <= dat_rd_d.status;
      dat_rd_out.bypass <= dat_rd_d.bypass;
      if (link_rx_dat_valid) begin
        trk_lbuf_fill.idx <= fill_d.idx;
        dat_rd_out.idx <= dat_rd_d.idx;
      end
    end
  end

  // RetryAck reports
  // A link reset flushes the trackers that a RetryAck of its cycle would
  // leave waiting, so the report is dropped here instead. The reset leaves a
  // flop in rim_link and is the last gate in front of this one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_req_retry <= '0;
    end else begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        trk_req_retry[slot].valid <= !link_reset && (rsp_valid[slot] && rsp_answer[slot].retry);
        if (rsp_valid[slot]) begin
          trk_req_retry[slot].idx <= rsp_tag[slot].idx;
        end
      end
    end
  end

  // Count late responses
  logic [2:0] late_hits;

  assign late_hits[0] = rsp_valid[0] && rsp_answer[0].late;
  assign late_hits[1] = rsp_valid[1] && rsp_answer[1].late;
  assign late_hits[2] = dat_valid && dat_check.late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_events_out <= '0;
      late_idx_out <= '0;
    end else begin
      late_events_out <= 2'(late_hits[0]) + 2'(late_hits[1]) + 2'(late_hits[2]);
      if (late_hits[2]) begin
        late_idx_out <= dat_tag.idx;
      end else if (late_hits[1]) begin
        late_idx_out <= rsp_tag[1].idx;
      end else if (late_hits[0]) begin
        late_idx_out <= rsp_tag[0].idx;
      end
    end
  end

  // Unexpected messages start the link drain
  logic protocol_error_d;

  always_comb begin
    protocol_error_d = dat_bad || (dat_valid && dat_check.unexpected);
    for (int unsigned slot = 0; slot < 2; slot++) begin
      protocol_error_d = protocol_error_d || rsp_bad[slot] ||
          (rsp_valid[slot] && rsp_answer[slot].unexpected);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_link_protocol_error <= 1'b0;
    end else begin
      trk_link_protocol_error <= protocol_error_d;
    end
  end

endmodule
