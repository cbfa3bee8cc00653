// Coherent link transmit

module rim_link_tx
  import rim_pkg::*;
  import rim_link_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Link state
    input logic link_open,
    input logic link_closed,
    input logic link_reset,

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

    // Requests
    input  logic                        req_link_valid,
    output logic                        link_req_ready,
    input  req_msg_t [SlotsPerFlit-1:0] req_link_msg,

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

    // Line still going out, flit handed over this cycle
    output logic dat_busy_q,
    output logic tx_send
);

  // REQ transmit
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

  // RSP transmit
  credit_t      rsp_credits_q;
  logic         rsp_send;
  logic         rsp_snoop_go;
  logic         rsp_ack_go;
  rsp_payload_t rsp_payload;

  // Keep the last credits for snoop responses
  // A CompAck may still ride in the second slot of a snoop response flit.
  assign rsp_snoop_go = snp_link_resp.valid && link_open && (rsp_credits_q != '0);
  assign rsp_ack_go   = trk_link_comp_ack.valid && link_open &&
                        (rsp_snoop_go || (rsp_credits_q > credit_t'(SnoopReserveCredits)));
  assign rsp_send = rsp_snoop_go || rsp_ack_go;

  // Take and drop a CompAck left over from before a link reset
  // Nothing offered while the link is closed belongs to a live transaction.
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

  // DAT transmit
  credit_t      dat_credits_q;
  beat_t        dat_beat_q;
  dat_line_t    dat_line_q;
  logic         dat_last_beat;
  logic         dat_free;
  logic         dat_take_snoop;
  logic         dat_take_wb;
  logic         dat_take;
  logic         dat_send;
  credit_t      dat_line_credits;
  dat_payload_t dat_payload;
  dat_line_t    dat_source_line;
  beat_t        dat_send_beat;

  assign dat_line_credits = credit_t'(BeatsPerLine);
  assign dat_last_beat = (dat_beat_q == beat_t'(BeatsPerLine - 1));
  assign dat_free = !dat_busy_q;

  // Take a whole line only when every flit of it has a credit
  assign dat_take_snoop = lbuf_link_snp_valid && link_open && dat_free &&
                          (dat_credits_q >= dat_line_credits + credit_t'(dat_busy_q));
  assign dat_take_wb    = lbuf_link_wb_valid && !lbuf_link_snp_valid && link_open && dat_free &&
                          (dat_credits_q >= dat_line_credits + credit_t'(dat_busy_q) +
                                            credit_t'(SnoopReserveCredits * BeatsPerLine));
  assign dat_take = dat_take_snoop || dat_take_wb;

  // Drop write-back lines only
  // Snoop lines are never dropped here, because rim_snp returns a snoop
  // credit for each line taken, and rim_lbuf empties its queues at the reset.
  assign link_lbuf_snp_ready = dat_take_snoop;
  assign link_lbuf_wb_ready = dat_take_wb || (lbuf_link_wb_valid && link_closed);

  assign dat_source_line = dat_take_snoop ? lbuf_link_snp_dat : lbuf_link_wb_dat;

  // Stop a line's flits once the link request falls
  assign dat_send = link_open && (dat_busy_q || dat_take);

  assign tx_send = req_send || rsp_send || dat_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_busy_q <= 1'b0;
      dat_beat_q <= '0;
    end else if (link_reset) begin
      dat_busy_q <= 1'b0;
      dat_beat_q <= '0;
    end else if (dat_take) begin
      dat_busy_q <= (BeatsPerLine > 1);
      dat_beat_q <= beat_t'(BeatsPerLine > 1);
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

endmodule
