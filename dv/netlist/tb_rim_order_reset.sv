// Ordering unit reset from X

`timescale 1ns / 1ps

module tb_rim_order_reset;

  import rim_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk;
  logic rst_n;

  // Inputs at their idle values
  logic axi_order_burst_valid;
  wr_burst_t axi_order_burst;
  logic axi_order_burst_cut_valid;
  wr_burst_id_t axi_order_burst_cut_id;
  piece_count_t axi_order_burst_cut_pieces;
  logic axi_order_burst_wlast_valid;
  wr_burst_id_t axi_order_burst_wlast_id;
  logic trk_alloc_valid;
  alloc_t trk_alloc;
  trk_vec_t trk_order_commit_ready;
  trk_vec_t trk_order_start_ready;
  trk_event_t trk_order_done;
  trk_event_t trk_order_fail;
  logic s_axi_bready;
  stream_vec_t ras_order_fence_clear;
  stream_vec_t ras_order_fence_set;
  logic link_reset;

  // Outputs
  wire order_axi_burst_ready;
  wr_burst_id_t order_axi_burst_id;
  order_grant_t [1:0] order_trk_grant;
  trk_vec_t order_trk_unlisted_pulse;
  stream_vec_t order_trk_stream_busy;
  wire s_axi_bvalid;
  axi_id_t s_axi_bid;
  logic [RespWidth-1:0] s_axi_bresp;
  stream_vec_t order_ras_fenced;

  rim_order u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .axi_order_burst_valid      (axi_order_burst_valid),
      .order_axi_burst_ready      (order_axi_burst_ready),
      .order_axi_burst_id         (order_axi_burst_id),
      .axi_order_burst            (axi_order_burst),
      .axi_order_burst_cut_valid  (axi_order_burst_cut_valid),
      .axi_order_burst_cut_id     (axi_order_burst_cut_id),
      .axi_order_burst_cut_pieces (axi_order_burst_cut_pieces),
      .axi_order_burst_wlast_valid(axi_order_burst_wlast_valid),
      .axi_order_burst_wlast_id   (axi_order_burst_wlast_id),
      .trk_alloc_valid            (trk_alloc_valid),
      .trk_alloc                  (trk_alloc),
      .trk_order_commit_ready     (trk_order_commit_ready),
      .trk_order_start_ready      (trk_order_start_ready),
      .order_trk_grant            (order_trk_grant),
      .trk_order_done             (trk_order_done),
      .trk_order_fail             (trk_order_fail),
      .order_trk_unlisted_pulse   (order_trk_unlisted_pulse),
      .order_trk_stream_busy      (order_trk_stream_busy),
      .s_axi_bvalid               (s_axi_bvalid),
      .s_axi_bready               (s_axi_bready),
      .s_axi_bid                  (s_axi_bid),
      .s_axi_bresp                (s_axi_bresp),
      .order_ras_fenced           (order_ras_fenced),
      .ras_order_fence_clear      (ras_order_fence_clear),
      .ras_order_fence_set        (ras_order_fence_set),
      .link_reset                 (link_reset)
  );

  always #1.39 clk = ~clk;

  // Collect the valid outputs and the per-tracker and per-stream flags
  wire [4:0] valids = {
    order_axi_burst_ready,
    order_trk_grant[1].valid,
    order_trk_grant[0].valid,
    s_axi_bvalid,
    1'b0
  };
  wire [NumTrackers+2*NumStreams-1:0] flags = {
    order_trk_unlisted_pulse,
    order_trk_stream_busy,
    order_ras_fenced
  };
  wire [$bits(valids)+$bits(flags)-1:0] control = {valids, flags};

  `include "rim_reset_from_x.svh"

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    axi_order_burst_valid = 1'b0;
    axi_order_burst = '0;
    axi_order_burst_cut_valid = 1'b0;
    axi_order_burst_cut_id = '0;
    axi_order_burst_cut_pieces = '0;
    axi_order_burst_wlast_valid = 1'b0;
    axi_order_burst_wlast_id = '0;
    trk_alloc_valid = 1'b0;
    trk_alloc = '0;
    trk_order_commit_ready = '0;
    trk_order_start_ready = '0;
    trk_order_done = '0;
    trk_order_fail = '0;
    s_axi_bready = 1'b1;
    ras_order_fence_clear = '0;
    ras_order_fence_set = '0;
    link_reset = 1'b0;

    check_reset_from_x();
  end

endmodule
