// Request issue reset from X

`timescale 1ns / 1ps

module tb_rim_req_reset;

  import rim_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk;
  logic rst_n;

  // Inputs at their idle values
  trk_vec_t trk_req_want;
  req_opcode_e [NumTrackers-1:0] trk_req_opcode;
  trk_vec_t trk_req_priority;
  trk_vec_t trk_req_retry_wait;
  gen_t [NumTrackers-1:0] trk_req_gen;
  trk_ref_t [1:0] trk_req_retry;
  line_addr_t [1:0] snp_req_line_addr;
  rsp_msg_t [1:0] link_req_grant;
  logic link_req_ready;
  logic link_drain;
  logic link_reset;

  // Outputs
  trk_ref_t [1:0] req_trk_sent;
  trk_idx_t [1:0] req_snp_addr_idx;
  wire req_link_valid;
  req_msg_t [1:0] req_link_msg;

  rim_req u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .trk_req_want      (trk_req_want),
      .trk_req_opcode    (trk_req_opcode),
      .trk_req_priority  (trk_req_priority),
      .trk_req_retry_wait(trk_req_retry_wait),
      .trk_req_gen       (trk_req_gen),
      .req_trk_sent      (req_trk_sent),
      .trk_req_retry     (trk_req_retry),
      .req_snp_addr_idx  (req_snp_addr_idx),
      .snp_req_line_addr (snp_req_line_addr),
      .link_req_grant    (link_req_grant),
      .req_link_valid    (req_link_valid),
      .link_req_ready    (link_req_ready),
      .req_link_msg      (req_link_msg),
      .link_drain        (link_drain),
      .link_reset        (link_reset)
  );

  always #1.39 clk = ~clk;

  // Collect the valid outputs
  wire [4:0] control = {
    req_trk_sent[1].valid,
    req_trk_sent[0].valid,
    req_link_valid,
    req_link_msg[1].valid,
    req_link_msg[0].valid
  };

  `include "rim_reset_from_x.svh"

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    trk_req_want = '0;
    trk_req_opcode = '0;
    trk_req_priority = '0;
    trk_req_retry_wait = '0;
    trk_req_gen = '0;
    trk_req_retry = '0;
    snp_req_line_addr = '0;
    link_req_grant = '0;
    link_req_ready = 1'b1;
    link_drain = 1'b0;
    link_reset = 1'b0;

    check_reset_from_x();
  end

endmodule
