// Register block reset from X

`timescale 1ns / 1ps

module tb_rim_ras_reset;

  import rim_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic                 clk;
  logic                 rst_n;

  // Inputs at their idle values
  logic                 apb_psel;
  logic                 apb_penable;
  logic                 apb_pwrite;
  logic          [11:0] apb_paddr;
  logic          [31:0] apb_pwdata;
  logic          [ 3:0] apb_pstrb;
  logic          [ 2:0] apb_pprot;
  err_event_t           axi_ras_error;
  err_event_t           trk_ras_error;
  err_event_t           lbuf_ras_error;
  ecc_counts_t          lbuf_ras_ecc_counts;
  err_event_t           link_ras_parity_error;
  err_event_t           link_ras_protocol_error;
  link_state_e          link_ras_state;
  stream_vec_t          order_ras_fenced;
  trk_count_t           trk_ras_parked_count;

  // Control outputs
  wire                  apb_pready;
  wire           [31:0] apb_prdata;
  wire                  apb_pslverr;
  wire                  rim_irq;
  link_control_t        ras_link_control;
  wire           [15:0] ras_trk_timeout_base;
  stream_vec_t          ras_order_fence_clear;
  stream_vec_t          ras_order_fence_set;

  rim_ras u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_pready             (apb_pready),
      .apb_prdata             (apb_prdata),
      .apb_pslverr            (apb_pslverr),
      .rim_irq                (rim_irq),
      .axi_ras_error          (axi_ras_error),
      .trk_ras_error          (trk_ras_error),
      .lbuf_ras_error         (lbuf_ras_error),
      .lbuf_ras_ecc_counts    (lbuf_ras_ecc_counts),
      .link_ras_parity_error  (link_ras_parity_error),
      .link_ras_protocol_error(link_ras_protocol_error),
      .ras_link_control       (ras_link_control),
      .link_ras_state         (link_ras_state),
      .ras_trk_timeout_base   (ras_trk_timeout_base),
      .trk_ras_parked_count   (trk_ras_parked_count),
      .order_ras_fenced       (order_ras_fenced),
      .ras_order_fence_clear  (ras_order_fence_clear),
      .ras_order_fence_set    (ras_order_fence_set)
  );

  always #1.39 clk = ~clk;

  // Collect the outputs that must be known
  wire [132:0] control = {
    apb_pready,
    apb_prdata,
    apb_pslverr,
    rim_irq,
    ras_link_control,
    ras_trk_timeout_base,
    ras_order_fence_clear,
    ras_order_fence_set
  };

  `include "rim_reset_from_x.svh"

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    axi_ras_error = '0;
    trk_ras_error = '0;
    lbuf_ras_error = '0;
    lbuf_ras_ecc_counts = '0;
    link_ras_parity_error = '0;
    link_ras_protocol_error = '0;
    link_ras_state = LINK_DOWN;
    order_ras_fenced = '0;
    trk_ras_parked_count = '0;

    check_reset_from_x();
  end

endmodule
