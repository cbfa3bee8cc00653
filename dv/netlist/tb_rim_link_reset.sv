// Link unit reset from X

`timescale 1ns / 1ps

module tb_rim_link_reset;

  import rim_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic                       clk;
  logic                       rst_n;

  // Inputs at their idle values
  logic                       mesh_rim_req_credit;
  logic                       mesh_rim_rsp_credit;
  logic                       mesh_rim_dat_credit;
  logic                       mesh_rim_rsp_valid;
  rsp_flit_t                  mesh_rim_rsp_flit;
  logic                       mesh_rim_snp_valid;
  snp_flit_t                  mesh_rim_snp_flit;
  logic                       mesh_rim_dat_valid;
  dat_flit_t                  mesh_rim_dat_flit;
  logic                       mesh_rim_link_ack;
  logic                       req_link_valid;
  req_msg_t      [       1:0] req_link_msg;
  rsp_msg_t                   snp_link_resp;
  rsp_msg_t                   trk_link_comp_ack;
  logic                       lbuf_link_snp_valid;
  dat_line_t                  lbuf_link_snp_dat;
  logic                       lbuf_link_wb_valid;
  dat_line_t                  lbuf_link_wb_dat;
  logic                       lbuf_link_dat_pending;
  logic          [NumBanks:0] lbuf_link_dat_free;
  logic                       snp_link_snoop_credit;
  logic                       snp_link_idle;
  logic                       trk_link_protocol_error;
  logic                       trk_link_idle;
  logic                       trk_link_lost_pending;
  link_control_t              ras_link_control;

  // Outputs
  wire                        rim_mesh_req_valid;
  req_flit_t                  rim_mesh_req_flit;
  wire                        rim_mesh_rsp_valid;
  rsp_flit_t                  rim_mesh_rsp_flit;
  wire                        rim_mesh_dat_valid;
  dat_flit_t                  rim_mesh_dat_flit;
  wire                        rim_mesh_rsp_credit;
  wire                        rim_mesh_snp_credit;
  wire                        rim_mesh_dat_credit;
  wire                        rim_mesh_link_req;
  wire                        link_req_ready;
  wire                        link_snp_resp_ready;
  wire                        link_trk_comp_ack_ready;
  wire                        link_lbuf_snp_ready;
  wire                        link_lbuf_wb_ready;
  rsp_msg_t      [       1:0] link_trk_rsp;
  rsp_msg_t      [       1:0] link_req_grant;
  wire                        link_rx_dat_valid;
  dat_line_t                  link_rx_dat_line;
  snp_msg_t                   link_snp_snoop;
  wire                        link_axi_accept;
  wire                        link_axi_reject;
  wire                        link_drain;
  wire                        link_reset;
  wire           [       2:0] link_ras_state;
  err_event_t                 link_ras_parity_error;
  err_event_t                 link_ras_protocol_error;

  rim_link u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rim_mesh_req_valid     (rim_mesh_req_valid),
      .rim_mesh_req_flit      (rim_mesh_req_flit),
      .mesh_rim_req_credit    (mesh_rim_req_credit),
      .rim_mesh_rsp_valid     (rim_mesh_rsp_valid),
      .rim_mesh_rsp_flit      (rim_mesh_rsp_flit),
      .mesh_rim_rsp_credit    (mesh_rim_rsp_credit),
      .rim_mesh_dat_valid     (rim_mesh_dat_valid),
      .rim_mesh_dat_flit      (rim_mesh_dat_flit),
      .mesh_rim_dat_credit    (mesh_rim_dat_credit),
      .mesh_rim_rsp_valid     (mesh_rim_rsp_valid),
      .mesh_rim_rsp_flit      (mesh_rim_rsp_flit),
      .rim_mesh_rsp_credit    (rim_mesh_rsp_credit),
      .mesh_rim_snp_valid     (mesh_rim_snp_valid),
      .mesh_rim_snp_flit      (mesh_rim_snp_flit),
      .rim_mesh_snp_credit    (rim_mesh_snp_credit),
      .mesh_rim_dat_valid     (mesh_rim_dat_valid),
      .mesh_rim_dat_flit      (mesh_rim_dat_flit),
      .rim_mesh_dat_credit    (rim_mesh_dat_credit),
      .rim_mesh_link_req      (rim_mesh_link_req),
      .mesh_rim_link_ack      (mesh_rim_link_ack),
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
      .lbuf_link_dat_pending  (lbuf_link_dat_pending),
      .lbuf_link_dat_free     (lbuf_link_dat_free),
      .link_trk_rsp           (link_trk_rsp),
      .link_req_grant         (link_req_grant),
      .link_rx_dat_valid      (link_rx_dat_valid),
      .link_rx_dat_line       (link_rx_dat_line),
      .link_snp_snoop         (link_snp_snoop),
      .snp_link_snoop_credit  (snp_link_snoop_credit),
      .snp_link_idle          (snp_link_idle),
      .trk_link_protocol_error(trk_link_protocol_error),
      .link_axi_accept        (link_axi_accept),
      .link_axi_reject        (link_axi_reject),
      .link_drain             (link_drain),
      .link_reset             (link_reset),
      .trk_link_idle          (trk_link_idle),
      .trk_link_lost_pending  (trk_link_lost_pending),
      .ras_link_control       (ras_link_control),
      .link_ras_state         (link_ras_state),
      .link_ras_parity_error  (link_ras_parity_error),
      .link_ras_protocol_error(link_ras_protocol_error)
  );

  always #1.39 clk = ~clk;

  // Collect the valid, ready, credit and link outputs
  wire [25:0] control = {
    rim_mesh_req_valid,
    rim_mesh_rsp_valid,
    rim_mesh_dat_valid,
    rim_mesh_rsp_credit,
    rim_mesh_snp_credit,
    rim_mesh_dat_credit,
    rim_mesh_link_req,
    link_req_ready,
    link_snp_resp_ready,
    link_trk_comp_ack_ready,
    link_lbuf_snp_ready,
    link_lbuf_wb_ready,
    link_trk_rsp[1].valid,
    link_trk_rsp[0].valid,
    link_req_grant[1].valid,
    link_req_grant[0].valid,
    link_rx_dat_valid,
    link_snp_snoop.valid,
    link_axi_accept,
    link_axi_reject,
    link_drain,
    link_reset,
    link_ras_state,
    link_ras_parity_error.valid,
    link_ras_protocol_error.valid
  };

  `include "rim_reset_from_x.svh"

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    mesh_rim_req_credit = 1'b0;
    mesh_rim_rsp_credit = 1'b0;
    mesh_rim_dat_credit = 1'b0;
    mesh_rim_rsp_valid = 1'b0;
    mesh_rim_rsp_flit = '0;
    mesh_rim_snp_valid = 1'b0;
    mesh_rim_snp_flit = '0;
    mesh_rim_dat_valid = 1'b0;
    mesh_rim_dat_flit = '0;
    mesh_rim_link_ack = 1'b0;
    req_link_valid = 1'b0;
    req_link_msg = '0;
    snp_link_resp = '0;
    trk_link_comp_ack = '0;
    lbuf_link_snp_valid = 1'b0;
    lbuf_link_snp_dat = '0;
    lbuf_link_wb_valid = 1'b0;
    lbuf_link_wb_dat = '0;
    lbuf_link_dat_pending = 1'b0;
    lbuf_link_dat_free = '0;
    snp_link_snoop_credit = 1'b0;
    snp_link_idle = 1'b1;
    trk_link_protocol_error = 1'b0;
    trk_link_idle = 1'b1;
    trk_link_lost_pending = 1'b0;
    ras_link_control = '0;
    ras_link_control.drain_timeout = 16'h0040;

    check_reset_from_x();
  end

endmodule
