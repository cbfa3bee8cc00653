// Coherent link receive

module rim_link_rx
  import rim_pkg::*;
  import rim_link_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Link state
    input logic link_open,
    input logic link_came_up,
    input logic link_reset,

    // RSP from mesh
    input  logic      mesh_rim_rsp_valid,
    input  rsp_flit_t mesh_rim_rsp_flit,
    output logic      rim_mesh_rsp_credit,

    // SNP from mesh
    input  logic      mesh_rim_snp_valid,
    input  snp_flit_t mesh_rim_snp_flit,
    output logic      rim_mesh_snp_credit,

    // DAT from mesh
    input  logic      mesh_rim_dat_valid,
    input  dat_flit_t mesh_rim_dat_flit,
    output logic      rim_mesh_dat_credit,

    // Fabric data lines freed in the line buffer
    input logic [NumBanks:0] lbuf_link_dat_free,

    // Received messages
    output rsp_msg_t  [SlotsPerFlit-1:0] link_trk_rsp,
    output rsp_msg_t  [SlotsPerFlit-1:0] link_req_grant,
    output logic                         link_rx_dat_valid,
    output dat_line_t                    link_rx_dat_line,
    output snp_msg_t                     link_snp_snoop,
    input  logic                         snp_link_snoop_credit,
    input  logic                         trk_link_protocol_error,

    // Snoop flit in the receive register
    output logic snp_valid_s1,

    // Errors
    output logic       link_error_s2,
    output err_event_t link_ras_parity_error,
    output err_event_t link_ras_protocol_error
);

  // Receive registers
  logic      rsp_valid_s1;
  rsp_flit_t rsp_flit_s1;
  snp_flit_t snp_flit_s1;
  logic      dat_valid_s1;
  dat_flit_t dat_flit_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s1 <= 1'b0;
      snp_valid_s1 <= 1'b0;
      dat_valid_s1 <= 1'b0;
    end else begin
      rsp_valid_s1 <= mesh_rim_rsp_valid && link_open;
      snp_valid_s1 <= mesh_rim_snp_valid && link_open;
      dat_valid_s1 <= mesh_rim_dat_valid && link_open;
    end
  end

  always_ff @(posedge clk) begin
    if (mesh_rim_rsp_valid) begin
      rsp_flit_s1 <= mesh_rim_rsp_flit;
    end
    if (mesh_rim_snp_valid) begin
      snp_flit_s1 <= mesh_rim_snp_flit;
    end
    if (mesh_rim_dat_valid) begin
      dat_flit_s1 <= mesh_rim_dat_flit;
    end
  end

  // Parity checks
  logic rsp_parity_ok;
  logic snp_parity_ok;
  logic dat_parity_ok;

  assign rsp_parity_ok = (rsp_parity(rsp_flit_s1.payload) == rsp_flit_s1.parity);
  assign snp_parity_ok = (snp_parity(snp_flit_s1.payload) == snp_flit_s1.parity);
  assign dat_parity_ok = (dat_parity(dat_flit_s1.payload) == dat_flit_s1.parity);

  // Check one received response slot without tracker state
  function automatic logic rsp_slot_bad(logic valid, rsp_opcode_e opcode, resp_err_e err,
                                        txn_id_t txn_id);
    logic bad;
    bad = 1'b0;
    if (valid) begin
      unique case (opcode)
        RSP_COMP, RSP_RETRY_ACK: bad = (err == RespErrReserved) || (|(txn_id & TxnIdHighMask));
        RSP_COMP_DBID:           bad = (err != RESP_OK) || (|(txn_id & TxnIdHighMask));
        RSP_CREDIT_GRANT:        bad = (err != RESP_OK);
        default:                 bad = 1'b1;
      endcase
    end
    return bad;
  endfunction

  // Response checks
  logic                    rsp_flit_ok_s1;
  logic [SlotsPerFlit-1:0] rsp_slot_bad_s1;
  logic [SlotsPerFlit-1:0] rsp_slot_good_s1;
  logic                    rsp_bad_message_s1;
  logic                    rsp_parity_error_s1;
  logic [SlotsPerFlit-1:0] rsp_grant_early_s1;

  assign rsp_parity_error_s1 = rsp_valid_s1 && !rsp_parity_ok;
  assign rsp_flit_ok_s1 = rsp_valid_s1 && rsp_parity_ok;

  // Refusals per home still waiting for their grant
  // The mesh delivers one home's RSP messages in order, so a CreditGrant
  // finds the count of its home above zero. One that finds zero overtook its
  // RetryAck and is a violation. A parity error can drop a RetryAck, so the
  // check stops at the first link error and starts again with the next
  // activation, whose counts begin at zero.
  localparam int unsigned RefusalWidth = TrkIdxWidth + 1;
  localparam logic [RefusalWidth-1:0] RefusalMax = '1;

  typedef logic [RefusalWidth-1:0] refusal_count_t;

  refusal_count_t [NumHomes-1:0] refusal_count_q;
  refusal_count_t [NumHomes-1:0] refusal_count_d;
  logic           [NumHomes-1:0] refusal_full_q;
  logic           [NumHomes-1:0] refusal_full_d;
  logic                          grant_check_q;
  logic                          parity_error_s1;
  logic                          protocol_error_s1;

  // Count both slots in slot order
  // A home whose count reached its top is not checked again until the link reset.
  always_comb begin
    home_t slot_home;
    logic  slot_ok;

    refusal_count_d    = refusal_count_q;
    refusal_full_d     = refusal_full_q;
    rsp_grant_early_s1 = '0;
    for (int i = 0; i < SlotsPerFlit; i++) begin
      slot_home = rsp_flit_s1.payload.slot[i].home;
      slot_ok   = rsp_flit_ok_s1 && rsp_flit_s1.payload.slot[i].valid && !rsp_slot_bad_s1[i];
      if (slot_ok && (rsp_flit_s1.payload.slot[i].opcode == RSP_RETRY_ACK)) begin
        if (refusal_count_d[slot_home] == RefusalMax) begin
          refusal_full_d[slot_home] = 1'b1;
        end else begin
          refusal_count_d[slot_home] = refusal_count_d[slot_home] + 1'b1;
        end
      end
      if (slot_ok && (rsp_flit_s1.payload.slot[i].opcode == RSP_CREDIT_GRANT)) begin
        if (refusal_count_d[slot_home] != '0) begin
          refusal_count_d[slot_home] = refusal_count_d[slot_home] - 1'b1;
        end else begin
          rsp_grant_early_s1[i] = grant_check_q && !refusal_full_d[slot_home];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refusal_count_q <= '0;
      refusal_full_q  <= '0;
    end else if (link_reset) begin
      refusal_count_q <= '0;
      refusal_full_q  <= '0;
    end else begin
      refusal_count_q <= refusal_count_d;
      refusal_full_q  <= refusal_full_d;
    end
  end

  // Check from each activation until the first link error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_check_q <= 1'b0;
    end else if (link_came_up) begin
      grant_check_q <= 1'b1;
    end else if (link_reset || parity_error_s1 || protocol_error_s1) begin
      grant_check_q <= 1'b0;
    end
  end

  // Check each slot alone
  // A bad message is dropped by itself and the other slot goes on. Only a
  // parity error, which covers the whole flit, drops both.
  always_comb begin
    for (int i = 0; i < SlotsPerFlit; i++) begin
      rsp_slot_bad_s1[i] = rsp_slot_bad(
        rsp_flit_s1.payload.slot[i].valid,
        rsp_flit_s1.payload.slot[i].opcode,
        rsp_flit_s1.payload.slot[i].err,
        rsp_flit_s1.payload.slot[i].txn_id
      );
      rsp_slot_good_s1[i] = rsp_flit_ok_s1 && rsp_flit_s1.payload.slot[i].valid &&
                            !rsp_slot_bad_s1[i] && !rsp_grant_early_s1[i];
    end
  end

  assign rsp_bad_message_s1 = rsp_flit_ok_s1 && ((|rsp_slot_bad_s1) || (|rsp_grant_early_s1));

  // Route each slot to the trackers or, for a CreditGrant, to the requests
  rsp_msg_t [SlotsPerFlit-1:0] rsp_trk_s1;
  rsp_msg_t [SlotsPerFlit-1:0] rsp_grant_s1;

  always_comb begin
    for (int i = 0; i < SlotsPerFlit; i++) begin
      rsp_trk_s1[i] = rsp_flit_s1.payload.slot[i];
      rsp_grant_s1[i] = rsp_flit_s1.payload.slot[i];
      rsp_trk_s1[i].valid = rsp_slot_good_s1[i] &&
                            (rsp_flit_s1.payload.slot[i].opcode != RSP_CREDIT_GRANT);
      rsp_grant_s1[i].valid = rsp_slot_good_s1[i] &&
                              (rsp_flit_s1.payload.slot[i].opcode == RSP_CREDIT_GRANT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_trk_rsp   <= '0;
      link_req_grant <= '0;
    end else begin
      link_trk_rsp   <= rsp_trk_s1;
      link_req_grant <= rsp_grant_s1;
    end
  end

  // Snoops
  logic snp_parity_error_s1;
  logic snp_good_s1;
  logic snp_dropped_s1;

  assign snp_parity_error_s1 = snp_valid_s1 && !snp_parity_ok;
  assign snp_good_s1         = snp_valid_s1 && snp_parity_ok && snp_flit_s1.payload.msg.valid;
  assign snp_dropped_s1      = snp_valid_s1 && !snp_good_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_snp_snoop <= '0;
    end else begin
      link_snp_snoop       <= snp_flit_s1.payload.msg;
      link_snp_snoop.valid <= snp_good_s1;
    end
  end

  // Fabric data, gathered into whole lines
  logic        dat_parity_error_s1;
  logic        dat_header_ok_s1;
  logic        dat_bad_message_s1;
  logic        dat_good_s1;
  logic        dat_last_flit_s1;
  logic        dat_line_done_s1;
  logic        dat_line_out_s1;
  logic        dat_dropped_s1;
  beat_t       dat_rx_beat_q;
  dat_line_t   dat_rx_line_q;
  dat_header_t dat_header_s1;

  assign dat_header_s1 = dat_flit_s1.payload.header;
  assign dat_parity_error_s1 = dat_valid_s1 && !dat_parity_ok;

  // Check the header, and that a later flit names the same transaction and home as the first
  assign dat_header_ok_s1 = (dat_header_s1.opcode == DAT_COMP_DATA) &&
                            (dat_header_s1.err != RespErrReserved) &&
                            ((BeatsPerLine == 1) ||
                             (beat_t'(dat_header_s1.beat) == dat_rx_beat_q)) &&
                            !(|(dat_header_s1.txn_id & TxnIdHighMask)) &&
                            ((dat_rx_beat_q == '0) ||
                             ((dat_header_s1.txn_id == dat_rx_line_q.header.txn_id) &&
                              (dat_header_s1.home == dat_rx_line_q.header.home)));
  assign dat_bad_message_s1 = dat_valid_s1 && dat_parity_ok && !dat_header_ok_s1;
  assign dat_good_s1 = dat_valid_s1 && dat_parity_ok && dat_header_ok_s1;
  assign dat_last_flit_s1 = (dat_rx_beat_q == beat_t'(BeatsPerLine - 1));
  assign dat_line_done_s1 = dat_good_s1 && dat_last_flit_s1;

  // Hand the line on from its last flit
  // In the Small build the last flit goes on straight from its receive
  // register, without a register after its check, so that the first half
  // reaches R within the read latency. Its parity then only marks poison: a
  // parity error poisons the words of that half, and the drain still starts.
  // Its header is checked only with good parity, because a flit with bad
  // parity may carry any header, and the line keeps the header of its first.
  assign dat_line_out_s1 = (BeatsPerLine > 1) ?
      (dat_valid_s1 && dat_last_flit_s1 && (dat_header_ok_s1 || !dat_parity_ok)) :
      dat_line_done_s1;
  assign dat_dropped_s1 = dat_valid_s1 && !dat_good_s1 && !dat_line_out_s1;

  // Start a new line after a whole line or a dropped flit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_rx_beat_q <= '0;
    end else if (link_reset) begin
      dat_rx_beat_q <= '0;
    end else if (dat_line_out_s1 || dat_dropped_s1) begin
      dat_rx_beat_q <= '0;
    end else if (dat_good_s1) begin
      dat_rx_beat_q <= dat_rx_beat_q + 1'b1;
    end
  end

  // Place each beat into its part of the line
  always_ff @(posedge clk) begin
    if (dat_good_s1) begin
      if (dat_rx_beat_q == '0) begin
        dat_rx_line_q.header <= dat_header_s1;
      end else if (dat_header_s1.err != RESP_OK) begin
        dat_rx_line_q.header.err <= dat_header_s1.err;
      end
      dat_rx_line_q.byte_mask <= '0;
      dat_rx_line_q.poison[BeatWords*dat_rx_beat_q+:BeatWords] <=
          dat_header_s1.poison[BeatWords-1:0];
      dat_rx_line_q.data[DataWidth*dat_rx_beat_q+:DataWidth] <= dat_flit_s1.payload.data;
    end
  end

  if (BeatsPerLine > 1) begin : gen_dat_rx_flits
    // Join the earlier halves with the last flit
    // An error on the last flit applies to the whole line, but only when the
    // flit's parity is good.
    always_comb begin
      link_rx_dat_valid = dat_line_out_s1;
      link_rx_dat_line  = dat_rx_line_q;
      if (dat_parity_ok && (dat_header_s1.err != RESP_OK)) begin
        link_rx_dat_line.header.err = dat_header_s1.err;
      end
      link_rx_dat_line.byte_mask = '0;
      link_rx_dat_line.poison[BeatWords*(BeatsPerLine-1)+:BeatWords] =
          dat_header_s1.poison[BeatWords-1:0] | {BeatWords{!dat_parity_ok}};
      link_rx_dat_line.data[DataWidth*(BeatsPerLine-1)+:DataWidth] = dat_flit_s1.payload.data;
    end
  end else begin : gen_dat_rx_line
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_rx_dat_valid <= 1'b0;
      end else begin
        link_rx_dat_valid <= dat_line_done_s1;
      end
    end

    assign link_rx_dat_line = dat_rx_line_q;
  end

  // Credit grants to the mesh
  // Each receive buffer is granted whole once the link comes up, and then
  // one credit at a time as its entries free.
  logic        rsp_rx_consumed;
  snp_return_t snp_rx_returned;
  dat_return_t dat_rx_returned;
  dat_return_t dat_bad_returned;
  dat_return_t dat_lines_returned;

  assign rsp_rx_consumed  = rsp_valid_s1;

  // Count a freed snoop entry and a dropped snoop flit of one cycle as two
  assign snp_rx_returned  = snp_return_t'(snp_link_snoop_credit) + snp_return_t'(snp_dropped_s1);

  // Return DAT credits when a line's buffer space is free
  // A whole line frees its flits when rim_lbuf takes its fill off a bank's
  // queue or finds it has no fill. A dropped flit frees itself and the good
  // flits of its unfinished line at once.
  assign dat_bad_returned = dat_dropped_s1 ? dat_return_t'(dat_rx_beat_q) + 1'b1 : '0;

  always_comb begin
    dat_lines_returned = '0;
    for (int i = 0; i <= NumBanks; i++) begin
      if (lbuf_link_dat_free[i]) begin
        dat_lines_returned = dat_lines_returned + dat_return_t'(BeatsPerLine);
      end
    end
  end

  assign dat_rx_returned = dat_bad_returned + dat_lines_returned;

  rim_link_credit_out #(
      .InitialCredits(RspRxDepth)
  ) u_rsp_credit_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .open_in        (link_open),
      .grant_in       (link_came_up),
      .clear_in       (link_reset),
      .return_count_in(rsp_rx_consumed),
      .credit_out     (rim_mesh_rsp_credit)
  );

  rim_link_credit_out #(
      .InitialCredits(SnoopQueueDepth),
      .ReturnWidth   (SnpReturnWidth)
  ) u_snp_credit_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .open_in        (link_open),
      .grant_in       (link_came_up),
      .clear_in       (link_reset),
      .return_count_in(snp_rx_returned),
      .credit_out     (rim_mesh_snp_credit)
  );

  rim_link_credit_out #(
      .InitialCredits(DatRxDepth),
      .ReturnWidth   (DatReturnWidth)
  ) u_dat_credit_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .open_in        (link_open),
      .grant_in       (link_came_up),
      .clear_in       (link_reset),
      .return_count_in(dat_rx_returned),
      .credit_out     (rim_mesh_dat_credit)
  );

  // Link errors
  assign parity_error_s1   = rsp_parity_error_s1 || snp_parity_error_s1 || dat_parity_error_s1;
  assign protocol_error_s1 = rsp_bad_message_s1 || dat_bad_message_s1 || trk_link_protocol_error;

  // Report each code on its own port, so that neither hides the other
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_error_s2           <= 1'b0;
      link_ras_parity_error   <= '0;
      link_ras_protocol_error <= '0;
    end else begin
      link_error_s2                 <= parity_error_s1 || protocol_error_s1;
      link_ras_parity_error         <= '0;
      link_ras_parity_error.valid   <= parity_error_s1;
      link_ras_parity_error.code    <= ERR_LINK_PARITY;
      link_ras_protocol_error       <= '0;
      link_ras_protocol_error.valid <= protocol_error_s1;
      link_ras_protocol_error.code  <= ERR_LINK_PROTOCOL;
    end
  end

endmodule
