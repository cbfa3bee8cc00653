// Coherent link

module rim_link
  import rim_pkg::*;
  import rim_link_pkg::*;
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

    // Outgoing data still in the line buffer
    input logic lbuf_link_dat_pending,

    // Fabric data lines freed in the line buffer
    input logic [NumBanks:0] lbuf_link_dat_free,

    // Received messages
    output rsp_msg_t  [SlotsPerFlit-1:0] link_trk_rsp,
    output rsp_msg_t  [SlotsPerFlit-1:0] link_req_grant,
    output logic                         link_rx_dat_valid,
    output dat_line_t                    link_rx_dat_line,
    output snp_msg_t                     link_snp_snoop,
    input  logic                         snp_link_snoop_credit,
    input  logic                         snp_link_idle,
    input  logic                         trk_link_protocol_error,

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

  // Link state
  link_state_e     link_state_q;
  link_state_e     link_state_d;
  logic            link_error_s2;
  logic            drain_timeout_hit;
  drain_timeout_t  drain_count_q;
  drain_prescale_t drain_prescale_q;
  logic            link_up;
  logic            link_open;
  logic            link_tx_open;
  logic            tx_send;
  logic            link_closed;
  logic            link_came_up;
  logic            dat_busy_q;
  logic            snp_valid_s1;
  logic            snoops_answered;

  // Count a snoop from the cycle its flit arrives until its answer is taken
  assign snoops_answered = snp_link_idle && !snp_valid_s1 && !mesh_rim_snp_valid;

  assign link_up = (link_state_q == LINK_UP);
  assign link_open = (link_state_q == LINK_UP) || (link_state_q == LINK_DRAIN);

  // Send only while the request stays high in the next cycle
  // A flit handed over in one cycle is on the wire in the next. The drain
  // therefore ends only in a cycle with nothing handed over, and at the
  // timeout nothing is handed over in the last drain cycle.
  assign link_tx_open = link_open && !drain_timeout_hit;

  // Link reset, down or not yet acknowledged
  // Nothing offered in these states belongs to a live transaction, so a
  // CompAck or write-back line left over from before the reset is taken and
  // dropped rather than sent into the next activation.
  assign link_closed = (link_state_q == LINK_RESET) || (link_state_q == LINK_DOWN) ||
      (link_state_q == LINK_ACTIVATING);

  // Grant the receive buffers once the link comes up
  assign link_came_up = (link_state_q == LINK_ACTIVATING) && mesh_rim_link_ack;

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
        if ((trk_link_idle && !lbuf_link_dat_pending && !dat_busy_q && snoops_answered &&
             !tx_send) || drain_timeout_hit) begin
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

  // Link state outputs
  assign rim_mesh_link_req = (link_state_q == LINK_ACTIVATING) || link_open;
  assign link_axi_accept = link_up && !ras_link_control.hold_down;
  assign link_axi_reject = (link_state_q == LINK_DOWN) && ras_link_control.hold_down;
  assign link_drain = (link_state_q == LINK_DRAIN);
  assign link_reset = link_reset_q;
  assign link_ras_state = link_state_q;

  // Transmit side
  rim_link_tx u_tx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .link_open              (link_tx_open),
      .link_closed            (link_closed),
      .link_reset             (link_reset),
      .rim_mesh_req_valid     (rim_mesh_req_valid),
      .rim_mesh_req_flit      (rim_mesh_req_flit),
      .mesh_rim_req_credit    (mesh_rim_req_credit),
      .rim_mesh_rsp_valid     (rim_mesh_rsp_valid),
      .rim_mesh_rsp_flit      (rim_mesh_rsp_flit),
      .mesh_rim_rsp_credit    (mesh_rim_rsp_credit),
      .rim_mesh_dat_valid     (rim_mesh_dat_valid),
      .rim_mesh_dat_flit      (rim_mesh_dat_flit),
      .mesh_rim_dat_credit    (mesh_rim_dat_credit),
      .req_link_valid         (req_link_valid),
      .link_req_ready         (link_req_ready),
      .req_link_msg           (req_link_msg),
      .snp_link_resp          (snp_link_resp),
      .link_snp_resp_ready    (link_snp_resp_ready),
      .trk_link_comp_ack      (trk_link_comp_ack),
      .link_trk_comp_ack_ready(link_trk_comp_ack_ready),
      .lbuf_link_snp_valid    (lbuf_link_snp_valid),
      .lbuf_link_snp_dat      (lbuf_link_snp_dat),
      .link_lbuf_snp_ready    (link_lbuf_snp_ready),
      .lbuf_link_wb_valid     (lbuf_link_wb_valid),
      .lbuf_link_wb_dat       (lbuf_link_wb_dat),
      .link_lbuf_wb_ready     (link_lbuf_wb_ready),
      .dat_busy_q             (dat_busy_q),
      .tx_send                (tx_send)
  );

  // Receive side
  rim_link_rx u_rx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .link_open              (link_open),
      .link_came_up           (link_came_up),
      .link_reset             (link_reset),
      .mesh_rim_rsp_valid     (mesh_rim_rsp_valid),
      .mesh_rim_rsp_flit      (mesh_rim_rsp_flit),
      .rim_mesh_rsp_credit    (rim_mesh_rsp_credit),
      .mesh_rim_snp_valid     (mesh_rim_snp_valid),
      .mesh_rim_snp_flit      (mesh_rim_snp_flit),
      .rim_mesh_snp_credit    (rim_mesh_snp_credit),
      .mesh_rim_dat_valid     (mesh_rim_dat_valid),
      .mesh_rim_dat_flit      (mesh_rim_dat_flit),
      .rim_mesh_dat_credit    (rim_mesh_dat_credit),
      .lbuf_link_dat_free     (lbuf_link_dat_free),
      .link_trk_rsp           (link_trk_rsp),
      .link_req_grant         (link_req_grant),
      .link_rx_dat_valid      (link_rx_dat_valid),
      .link_rx_dat_line       (link_rx_dat_line),
      .link_snp_snoop         (link_snp_snoop),
      .snp_link_snoop_credit  (snp_link_snoop_credit),
      .trk_link_protocol_error(trk_link_protocol_error),
      .snp_valid_s1           (snp_valid_s1),
      .link_error_s2          (link_error_s2),
      .link_ras_parity_error  (link_ras_parity_error),
      .link_ras_protocol_error(link_ras_protocol_error)
  );

endmodule
