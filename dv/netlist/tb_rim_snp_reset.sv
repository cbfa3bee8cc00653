// Snoop unit reset from X

`timescale 1ns / 1ps

module tb_rim_snp_reset;

  import rim_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk;
  logic rst_n;

  // Inputs at their idle values
  snp_msg_t link_snp_snoop;
  logic trk_snp_lookup_valid;
  line_addr_t trk_snp_lookup_line;
  logic trk_alloc_valid;
  alloc_t trk_alloc;
  trk_vec_t trk_snp_chained;
  trk_vec_t trk_free_pulse;
  snoop_decision_t trk_snp_decision;
  trk_idx_t [1:0] req_snp_addr_idx;
  logic link_snp_resp_ready;
  logic lbuf_link_snp_valid;
  logic link_lbuf_snp_ready;
  logic link_reset;

  // Outputs
  wire snp_link_snoop_credit;
  wire snp_trk_lookup_hit;
  trk_idx_t snp_trk_lookup_tail;
  trk_vec_t snp_trk_snoop_lock;
  snoop_hit_t snp_trk_snoop;
  trk_ref_t snp_trk_supply_done;
  trk_vec_t snp_trk_escalate;
  line_addr_t [1:0] snp_req_line_addr;
  rsp_msg_t snp_link_resp;
  lbuf_dat_read_t snp_lbuf_read;
  wire snp_link_idle;

  rim_snp u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_snp_snoop       (link_snp_snoop),
      .snp_link_snoop_credit(snp_link_snoop_credit),
      .trk_snp_lookup_valid (trk_snp_lookup_valid),
      .trk_snp_lookup_line  (trk_snp_lookup_line),
      .snp_trk_lookup_hit   (snp_trk_lookup_hit),
      .snp_trk_lookup_tail  (snp_trk_lookup_tail),
      .trk_alloc_valid      (trk_alloc_valid),
      .trk_alloc            (trk_alloc),
      .trk_snp_chained      (trk_snp_chained),
      .trk_free_pulse       (trk_free_pulse),
      .snp_trk_snoop_lock   (snp_trk_snoop_lock),
      .snp_trk_snoop        (snp_trk_snoop),
      .trk_snp_decision     (trk_snp_decision),
      .snp_trk_supply_done  (snp_trk_supply_done),
      .snp_trk_escalate     (snp_trk_escalate),
      .req_snp_addr_idx     (req_snp_addr_idx),
      .snp_req_line_addr    (snp_req_line_addr),
      .snp_link_resp        (snp_link_resp),
      .link_snp_resp_ready  (link_snp_resp_ready),
      .snp_lbuf_read        (snp_lbuf_read),
      .lbuf_link_snp_valid  (lbuf_link_snp_valid),
      .link_lbuf_snp_ready  (link_lbuf_snp_ready),
      .snp_link_idle        (snp_link_idle),
      .link_reset           (link_reset)
  );

  always #1.39 clk = ~clk;

  // Collect the valid, credit and idle outputs
  // The escalation and lock vectors are per-tracker pulses, so they count as
  // control.
  wire [2*NumTrackers+5:0] control = {
    snp_link_snoop_credit,
    snp_trk_lookup_hit,
    snp_trk_snoop_lock,
    snp_trk_snoop.valid,
    snp_trk_supply_done.valid,
    snp_trk_escalate,
    snp_link_resp.valid,
    snp_lbuf_read.valid,
    snp_link_idle
  };

  `include "rim_reset_from_x.svh"

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    link_snp_snoop = '0;
    trk_snp_lookup_valid = 1'b0;
    trk_snp_lookup_line = '0;
    trk_alloc_valid = 1'b0;
    trk_alloc = '0;
    trk_snp_chained = '0;
    trk_free_pulse = '0;
    trk_snp_decision = '0;
    req_snp_addr_idx = '0;
    link_snp_resp_ready = 1'b1;
    lbuf_link_snp_valid = 1'b0;
    link_lbuf_snp_ready = 1'b1;
    link_reset = 1'b0;

    check_reset_from_x();
  end

endmodule
