// Coherent link

module rim_link
  import rim_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REQ to mesh
    output logic      rim_mesh_req_valid,
    output req_flit_t rim_mesh_req_flit,
    input  logic      mesh_rim_req_credit,

    // RSP to mesh
    output logic      rim_mesh_rsp_valid,
    output rsp_flit_t rim_mesh_rsp_flit,
    input  logic      mesh_rim_rsp_credit,

    // DAT to mesh
    output logic      rim_mesh_dat_valid,
    output dat_flit_t rim_mesh_dat_flit,
    input  logic      mesh_rim_dat_credit,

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

    // Link activation
    output logic rim_mesh_link_req,
    input  logic mesh_rim_link_ack,

    // Requests
    input  logic           req_link_valid,
    output logic           link_req_ready,
    input  req_msg_t [1:0] req_link_msg,

    // Response sources
    input  rsp_msg_t snp_link_resp,
    output logic     link_snp_resp_ready,
    input  rsp_msg_t trk_link_comp_ack,
    output logic     link_trk_comp_ack_ready,

    // Data sources
    input  logic      lbuf_link_snp_valid,
    input  dat_line_t lbuf_link_snp_dat,
    output logic      link_lbuf_snp_ready,
    input  logic      lbuf_link_wb_valid,
    input  dat_line_t lbuf_link_wb_dat,
    output logic      link_lbuf_wb_ready,

    // Outgoing data still in the line buffer
    input logic lbuf_link_dat_pending,

    // Fabric data lines freed in the line buffer
    input logic [NumBanks:0] lbuf_link_dat_free,

    // Received messages
    output rsp_msg_t  [1:0] link_trk_rsp,
    output rsp_msg_t  [1:0] link_req_grant,
    output logic            link_rx_dat_valid,
    output dat_line_t       link_rx_dat_line,
    output snp_msg_t        link_snp_snoop,
    input  logic            snp_link_snoop_credit,
    input  logic            snp_link_idle,
    input  logic            trk_link_protocol_error,

    // Link state
    output logic link_axi_accept,
    output logic link_axi_reject,
    output logic link_drain,
    output logic link_reset,
    input  logic trk_link_idle,
    input  logic trk_link_lost_pending,

    // Registers and errors
    input  link_control_t ras_link_control,
    output link_state_e   link_ras_state,
    output err_event_t    link_ras_parity_error,
    output err_event_t    link_ras_protocol_error
);

  localparam int unsigned CreditWidth = 5;
  localparam int unsigned BeatWidth = (BeatsPerLine > 1) ? $clog2(BeatsPerLine) : 1;
  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned DrainPrescaleWidth = 8;
  localparam int unsigned DatReturnWidth = $clog2((NumBanks + 2) * BeatsPerLine + 1);

  typedef logic [CreditWidth-1:0] credit_t;

  // Even parity per 64-bit group
  function automatic logic [ReqParityWidth-1:0] req_parity(req_payload_t payload);
    logic [ReqFlitWidth-1:0] bits;
    bits = payload;
    for (int i = 0; i < ReqParityWidth; i++) begin
      req_parity[i] = ^bits[64*i+:64];
    end
  endfunction

  function automatic logic [RspParityWidth-1:0] rsp_parity(rsp_payload_t payload);
    logic [RspFlitWidth-1:0] bits;
    bits = payload;
    for (int i = 0; i < RspParityWidth; i++) begin
      rsp_parity[i] = ^bits[64*i+:64];
    end
  endfunction

  function automatic logic [SnpParityWidth-1:0] snp_parity(snp_payload_t payload);
    logic [SnpFlitWidth-1:0] bits;
    bits = payload;
    for (int i = 0; i < SnpParityWidth; i++) begin
      snp_parity[i] = ^bits[64*i+:64];
    end
  endfunction

  function automatic logic [DatParityWidth-1:0] dat_parity(dat_payload_t payload);
    logic [DatFlitWidth-1:0] bits;
    bits = payload;
    for (int i = 0; i < DatParityWidth; i++) begin
      dat_parity[i] = ^bits[64*i+:64];
    end
  endfunction

  //--------------------------------------------------------------------------
  // Link state
  //--------------------------------------------------------------------------

  link_state_e                          link_state_q;
  link_state_e                          link_state_d;
  logic                                 link_error_s2;
  logic                                 drain_timeout_hit;
  logic        [                  15:0] drain_count_q;
  logic        [DrainPrescaleWidth-1:0] drain_prescale_q;
  logic                                 link_up;
  logic                                 link_open;
  logic                                 link_closed;
  logic                                 dat_busy_q;
  logic                                 snp_valid_s1;
  logic                                 snoops_answered;

  // Count a snoop from the cycle its flit arrives until its answer is taken
  assign snoops_answered = snp_link_idle && !snp_valid_s1 && !mesh_rim_snp_valid;

  assign link_up = (link_state_q == LINK_UP);
  assign link_open = (link_state_q == LINK_UP) || (link_state_q == LINK_DRAIN);

  // Link reset, down or not yet acknowledged
  // Nothing offered in these states belongs to a live transaction, so a
  // CompAck or write-back line left over from before the reset is taken and
  // dropped rather than sent into the next activation.
  assign link_closed = (link_state_q == LINK_RESET) || (link_state_q == LINK_DOWN) ||
      (link_state_q == LINK_ACTIVATING);

  always_comb begin
    link_state_d = link_state_q;
    unique case (link_state_q)
      LINK_DOWN: begin
        // Wait for the trackers' lost-line reports, which fence their streams,
        // and for stale lines in the line buffer to be dropped
        if (!ras_link_control.hold_down && !trk_link_lost_pending && !lbuf_link_dat_pending) begin
          link_state_d = LINK_ACTIVATING;
        end
      end
      LINK_ACTIVATING: begin
        if (mesh_rim_link_ack) begin
          link_state_d = LINK_UP;
        end
      end
      LINK_UP: begin
        if (link_error_s2 || ras_link_control.drain_request || ras_link_control.hold_down) begin
          link_state_d = LINK_DRAIN;
        end
      end
      LINK_DRAIN: begin
        // End with every accepted line on the wire and every snoop answered, or at the timeout
        if ((trk_link_idle && !lbuf_link_dat_pending && !dat_busy_q && snoops_answered) ||
            drain_timeout_hit) begin
          link_state_d = LINK_DEACTIVATE;
        end
      end
      LINK_DEACTIVATE: begin
        if (!mesh_rim_link_ack) begin
          link_state_d = LINK_RESET;
        end
      end
      LINK_RESET: begin
        link_state_d = LINK_DOWN;
      end
      default: begin
        link_state_d = LINK_DOWN;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_state_q <= LINK_DOWN;
    end else begin
      link_state_q <= link_state_d;
    end
  end

  // Register the link reset
  // link_reset fans out to every unit and starts the longest path of
  // rim_top, so it leaves a flop of its own rather than a state decode.
  logic link_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_reset_q <= 1'b0;
    end else begin
      link_reset_q <= (link_state_d == LINK_RESET);
    end
  end

  // Count the drain timeout in steps of 256 cycles; zero waits for idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_prescale_q <= '0;
      drain_count_q    <= '0;
    end else if (link_state_q != LINK_DRAIN) begin
      drain_prescale_q <= '0;
      drain_count_q    <= '0;
    end else begin
      drain_prescale_q <= drain_prescale_q + 1'b1;
      if (&drain_prescale_q && !(&drain_count_q)) begin
        drain_count_q <= drain_count_q + 1'b1;
      end
    end
  end

  assign drain_timeout_hit = (ras_link_control.drain_timeout != '0) &&
                             (drain_count_q >= ras_link_control.drain_timeout);

  assign rim_mesh_link_req = (link_state_q == LINK_ACTIVATING) || link_open;
  assign link_axi_accept = link_up && !ras_link_control.hold_down;
  assign link_axi_reject = (link_state_q == LINK_DOWN) && ras_link_control.hold_down;
  assign link_drain = (link_state_q == LINK_DRAIN);
  assign link_reset = link_reset_q;
  assign link_ras_state = link_state_q;

  //--------------------------------------------------------------------------
  // Credit grants to the mesh
  //--------------------------------------------------------------------------

  logic                      rsp_rx_consumed;
  logic [DatReturnWidth-1:0] dat_rx_returned;
  logic                      snp_rx_dropped;
  logic [               1:0] snp_rx_returned;

  // Grant the receive buffers once the link comes up
  logic                      link_came_up;

  assign link_came_up = (link_state_q == LINK_ACTIVATING) && mesh_rim_link_ack;

  rim_link_credit_out #(
      .InitialCredits(RspRxDepth)
  ) u_rsp_credit_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .grant_in       (link_came_up),
      .clear_in       (link_reset),
      .return_count_in(rsp_rx_consumed),
      .credit_out     (rim_mesh_rsp_credit)
  );

  // Count a freed snoop entry and a dropped snoop flit of one cycle as two
  assign snp_rx_returned = 2'(snp_link_snoop_credit) + 2'(snp_rx_dropped);

  rim_link_credit_out #(
      .InitialCredits(SnoopQueueDepth),
      .ReturnWidth   (2)
  ) u_snp_credit_out (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .grant_in       (link_came_up),
      .clear_in       (link_reset),
      .return_count_in(dat_rx_returned),
      .credit_out     (rim_mesh_dat_credit)
  );

  //--------------------------------------------------------------------------
  // REQ transmit
  //--------------------------------------------------------------------------

  credit_t      req_credits_q;
  logic         req_send;
  req_payload_t req_payload;

  assign link_req_ready = link_open && (req_credits_q != '0);
  assign req_send       = req_link_valid && link_req_ready;

  always_comb begin
    req_payload      = '0;
    req_payload.slot = req_link_msg;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_credits_q <= '0;
    end else if (link_reset) begin
      req_credits_q <= '0;
    end else if (mesh_rim_req_credit != req_send) begin
      req_credits_q <= mesh_rim_req_credit ? req_credits_q + 1'b1 : req_credits_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rim_mesh_req_valid <= 1'b0;
    end else begin
      rim_mesh_req_valid <= req_send;
    end
  end

  always_ff @(posedge clk) begin
    if (req_send) begin
      rim_mesh_req_flit.payload <= req_payload;
      rim_mesh_req_flit.parity  <= req_parity(req_payload);
    end
  end

  //--------------------------------------------------------------------------
  // RSP transmit
  //--------------------------------------------------------------------------

  credit_t      rsp_credits_q;
  logic         rsp_send;
  logic         rsp_snoop_go;
  logic         rsp_ack_go;
  rsp_payload_t rsp_payload;

  // Keep the last credits for snoop responses; a CompAck may ride with one
  assign rsp_snoop_go = snp_link_resp.valid && link_open && (rsp_credits_q != '0);
  assign rsp_ack_go   = trk_link_comp_ack.valid && link_open &&
                        (rsp_snoop_go || (rsp_credits_q > credit_t'(SnoopReserveCredits)));
  assign rsp_send = rsp_snoop_go || rsp_ack_go;

  assign link_snp_resp_ready = rsp_snoop_go;
  assign link_trk_comp_ack_ready = rsp_ack_go || (trk_link_comp_ack.valid && link_closed);

  // Fill slot 0 first, with the snoop response when there is one
  always_comb begin
    rsp_payload = '0;
    if (rsp_snoop_go) begin
      rsp_payload.slot[0] = snp_link_resp;
      rsp_payload.slot[1] = rsp_ack_go ? trk_link_comp_ack : '0;
    end else begin
      rsp_payload.slot[0] = rsp_ack_go ? trk_link_comp_ack : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_credits_q <= '0;
    end else if (link_reset) begin
      rsp_credits_q <= '0;
    end else if (mesh_rim_rsp_credit != rsp_send) begin
      rsp_credits_q <= mesh_rim_rsp_credit ? rsp_credits_q + 1'b1 : rsp_credits_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rim_mesh_rsp_valid <= 1'b0;
    end else begin
      rim_mesh_rsp_valid <= rsp_send;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_send) begin
      rim_mesh_rsp_flit.payload <= rsp_payload;
      rim_mesh_rsp_flit.parity  <= rsp_parity(rsp_payload);
    end
  end

  //--------------------------------------------------------------------------
  // DAT transmit
  //--------------------------------------------------------------------------

  credit_t                      dat_credits_q;
  logic         [BeatWidth-1:0] dat_beat_q;
  dat_line_t                    dat_line_q;
  logic                         dat_last_beat;
  logic                         dat_free;
  logic                         dat_take_snoop;
  logic                         dat_take_wb;
  logic                         dat_take;
  logic                         dat_send;
  credit_t                      dat_line_credits;
  dat_payload_t                 dat_payload;
  dat_line_t                    dat_source_line;
  logic         [BeatWidth-1:0] dat_send_beat;

  assign dat_line_credits = credit_t'(BeatsPerLine);
  assign dat_last_beat = (dat_beat_q == BeatWidth'(BeatsPerLine - 1));
  assign dat_free = !dat_busy_q;

  // Take a whole line only when every flit of it has a credit
  assign dat_take_snoop = lbuf_link_snp_valid && link_open && dat_free &&
                          (dat_credits_q >= dat_line_credits + credit_t'(dat_busy_q));
  assign dat_take_wb    = lbuf_link_wb_valid && !lbuf_link_snp_valid && link_open && dat_free &&
                          (dat_credits_q >= dat_line_credits + credit_t'(dat_busy_q) +
                                            credit_t'(SnoopReserveCredits * BeatsPerLine));
  assign dat_take = dat_take_snoop || dat_take_wb;

  // Snoop lines are never dropped here, because rim_snp returns a snoop
  // credit for each line taken, and rim_lbuf empties its queues at the reset.
  assign link_lbuf_snp_ready = dat_take_snoop;
  assign link_lbuf_wb_ready = dat_take_wb || (lbuf_link_wb_valid && link_closed);

  assign dat_source_line = dat_take_snoop ? lbuf_link_snp_dat : lbuf_link_wb_dat;
  // Stop a line's flits once the link request falls
  assign dat_send = link_open && (dat_busy_q || dat_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_busy_q <= 1'b0;
      dat_beat_q <= '0;
    end else if (link_reset) begin
      dat_busy_q <= 1'b0;
      dat_beat_q <= '0;
    end else if (dat_take) begin
      dat_busy_q <= (BeatsPerLine > 1);
      dat_beat_q <= BeatWidth'(BeatsPerLine > 1);
    end else if (dat_busy_q && link_open) begin
      dat_busy_q <= !dat_last_beat;
      dat_beat_q <= dat_last_beat ? '0 : dat_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dat_take) begin
      dat_line_q <= dat_source_line;
    end
  end

  // Select the beat of the line that goes out this cycle
  always_comb begin
    dat_line_t line;
    dat_send_beat                            = dat_take ? '0 : dat_beat_q;
    line                                     = dat_take ? dat_source_line : dat_line_q;
    dat_payload                              = '0;
    dat_payload.header                       = line.header;
    dat_payload.header.beat                  = (BeatsPerLine > 1) ? dat_send_beat[0] : 1'b0;
    dat_payload.header.poison                = '0;
    dat_payload.header.poison[BeatWords-1:0] = line.poison[BeatWords*dat_send_beat+:BeatWords];
    // Mark the row's bytes of a WritePtl and every byte of any other line
    if (line.header.opcode == DAT_WRITE_PTL) begin
      dat_payload.byte_mask[BeatBytes-1:0] = line.byte_mask[BeatBytes*dat_send_beat+:BeatBytes];
    end else begin
      dat_payload.byte_mask[BeatBytes-1:0] = '1;
    end
    dat_payload.data = line.data[DataWidth*dat_send_beat+:DataWidth];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_credits_q <= '0;
    end else if (link_reset) begin
      dat_credits_q <= '0;
    end else if (mesh_rim_dat_credit != dat_send) begin
      dat_credits_q <= mesh_rim_dat_credit ? dat_credits_q + 1'b1 : dat_credits_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rim_mesh_dat_valid <= 1'b0;
    end else begin
      rim_mesh_dat_valid <= dat_send;
    end
  end

  always_ff @(posedge clk) begin
    if (dat_send) begin
      rim_mesh_dat_flit.payload <= dat_payload;
      rim_mesh_dat_flit.parity  <= dat_parity(dat_payload);
    end
  end

  //--------------------------------------------------------------------------
  // Receive registers
  //--------------------------------------------------------------------------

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

  //--------------------------------------------------------------------------
  // Receive checks and decode
  //--------------------------------------------------------------------------

  logic rsp_parity_ok;
  logic snp_parity_ok;
  logic dat_parity_ok;

  assign rsp_parity_ok = (rsp_parity(rsp_flit_s1.payload) == rsp_flit_s1.parity);
  assign snp_parity_ok = (snp_parity(snp_flit_s1.payload) == snp_flit_s1.parity);
  assign dat_parity_ok = (dat_parity(dat_flit_s1.payload) == dat_flit_s1.parity);

  localparam txn_id_t TxnIdHighMask = ~txn_id_t'((1 << TagWidth) - 1);

  // Check one received response slot without tracker state
  function automatic logic rsp_slot_bad(logic valid, rsp_opcode_e opcode, resp_err_e err,
                                        txn_id_t txn_id);
    logic bad;
    bad = 1'b0;
    if (valid) begin
      unique case (opcode)
        RSP_COMP, RSP_RETRY_ACK: bad = (err == resp_err_e'(2'd3)) || (|(txn_id & TxnIdHighMask));
        RSP_COMP_DBID:           bad = (err != RESP_OK) || (|(txn_id & TxnIdHighMask));
        RSP_CREDIT_GRANT:        bad = (err != RESP_OK);
        default:                 bad = 1'b1;
      endcase
    end
    return bad;
  endfunction

  logic       rsp_flit_ok_s1;
  logic [1:0] rsp_slot_bad_s1;
  logic [1:0] rsp_slot_good_s1;
  logic       rsp_bad_message_s1;
  logic       rsp_parity_error_s1;
  logic [1:0] rsp_grant_early_s1;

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
    for (int i = 0; i < 2; i++) begin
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
    for (int i = 0; i < 2; i++) begin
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
  assign rsp_rx_consumed = rsp_valid_s1;

  // Route each slot to the trackers or, for a CreditGrant, to the requests
  rsp_msg_t [1:0] rsp_trk_s1;
  rsp_msg_t [1:0] rsp_grant_s1;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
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

  assign snp_parity_error_s1 = snp_valid_s1 && !snp_parity_ok;
  assign snp_good_s1         = snp_valid_s1 && snp_parity_ok && snp_flit_s1.payload.msg.valid;
  assign snp_rx_dropped      = snp_valid_s1 && !snp_good_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_snp_snoop <= '0;
    end else begin
      link_snp_snoop       <= snp_flit_s1.payload.msg;
      link_snp_snoop.valid <= snp_good_s1;
    end
  end

  // Fabric data, gathered into whole lines
  logic                        dat_parity_error_s1;
  logic                        dat_header_ok_s1;
  logic                        dat_bad_message_s1;
  logic                        dat_good_s1;
  logic                        dat_last_flit_s1;
  logic                        dat_line_done_s1;
  logic                        dat_line_out_s1;
  logic                        dat_dropped_s1;
  logic        [BeatWidth-1:0] dat_rx_beat_q;
  dat_line_t                   dat_rx_line_q;
  dat_header_t                 dat_header_s1;

  assign dat_header_s1 = dat_flit_s1.payload.header;
  assign dat_parity_error_s1 = dat_valid_s1 && !dat_parity_ok;

  // Check the header, and that a later flit names the same transaction and home as the first
  assign dat_header_ok_s1 = (dat_header_s1.opcode == DAT_COMP_DATA) &&
                            (dat_header_s1.err != resp_err_e'(2'd3)) &&
                            ((BeatsPerLine == 1) ||
                             (BeatWidth'(dat_header_s1.beat) == dat_rx_beat_q)) &&
                            !(|(dat_header_s1.txn_id & TxnIdHighMask)) &&
                            ((dat_rx_beat_q == '0) ||
                             ((dat_header_s1.txn_id == dat_rx_line_q.header.txn_id) &&
                              (dat_header_s1.home == dat_rx_line_q.header.home)));
  assign dat_bad_message_s1 = dat_valid_s1 && dat_parity_ok && !dat_header_ok_s1;
  assign dat_good_s1 = dat_valid_s1 && dat_parity_ok && dat_header_ok_s1;
  assign dat_last_flit_s1 = (dat_rx_beat_q == BeatWidth'(BeatsPerLine - 1));
  assign dat_line_done_s1 = dat_good_s1 && dat_last_flit_s1;

  // Hand the line on from its last flit
  // In the Small build the last flit goes on straight from its receive
  // register, without a register after its check, so that the first half
  // reaches R within the read latency. Its parity then only marks poison: a
  // parity error poisons the words of that half, and the drain still starts.
  assign dat_line_out_s1 = (BeatsPerLine > 1) ? (dat_valid_s1 && dat_header_ok_s1 &&
                                                 dat_last_flit_s1) : dat_line_done_s1;
  assign dat_dropped_s1 = dat_valid_s1 && !dat_good_s1 && !dat_line_out_s1;

  // Return DAT credits when a line's buffer space is free
  // A whole line frees its flits when rim_lbuf takes its fill off a bank's
  // queue or finds it has no fill. A dropped flit frees itself and the good
  // flits of its unfinished line at once.
  logic [DatReturnWidth-1:0] dat_bad_returned;
  logic [DatReturnWidth-1:0] dat_lines_returned;

  assign dat_bad_returned = dat_dropped_s1 ? DatReturnWidth'(dat_rx_beat_q) + 1'b1 : '0;

  always_comb begin
    dat_lines_returned = '0;
    for (int i = 0; i <= NumBanks; i++) begin
      if (lbuf_link_dat_free[i]) begin
        dat_lines_returned = dat_lines_returned + DatReturnWidth'(BeatsPerLine);
      end
    end
  end

  assign dat_rx_returned = dat_bad_returned + dat_lines_returned;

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
    // An error on the last flit applies to the whole line.
    always_comb begin
      link_rx_dat_valid = dat_line_out_s1;
      link_rx_dat_line  = dat_rx_line_q;
      if (dat_header_s1.err != RESP_OK) begin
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

  //--------------------------------------------------------------------------
  // Link errors
  //--------------------------------------------------------------------------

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
