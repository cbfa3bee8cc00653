// AXI intake reset from X

`timescale 1ns / 1ps

module tb_rim_axi_in_reset;

  import rim_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk;
  logic rst_n;

  // Inputs at their idle values
  logic s_axi_awvalid;
  axi_id_t s_axi_awid;
  addr_t s_axi_awaddr;
  axi_len_t s_axi_awlen;
  axi_size_t s_axi_awsize;
  logic [1:0] s_axi_awburst;
  axi_atop_t s_axi_awatop;
  axi_user_t s_axi_awuser;
  logic s_axi_wvalid;
  beat_data_t s_axi_wdata;
  beat_strb_t s_axi_wstrb;
  logic s_axi_wlast;
  beat_poison_t s_axi_wuser;
  logic s_axi_arvalid;
  axi_id_t s_axi_arid;
  addr_t s_axi_araddr;
  axi_len_t s_axi_arlen;
  axi_size_t s_axi_arsize;
  logic [1:0] s_axi_arburst;
  axi_user_t s_axi_aruser;
  logic trk_axi_wr_ready;
  logic trk_axi_rd_ready;
  logic order_axi_burst_ready;
  wr_burst_id_t order_axi_burst_id;
  logic rd_axi_burst_ready;
  rd_burst_id_t rd_axi_burst_id;
  logic link_axi_accept;
  logic link_axi_reject;
  logic link_reset;

  // Outputs
  wire s_axi_awready;
  wire s_axi_wready;
  wire s_axi_arready;
  wire axi_trk_wr_valid;
  wr_piece_t axi_trk_wr_piece;
  piece_data_t axi_lbuf_piece_data;
  atom_operand_t axi_atom_operand;
  wire axi_trk_rd_valid;
  rd_piece_t axi_trk_rd_piece;
  wire axi_order_burst_valid;
  wr_burst_t axi_order_burst;
  wire axi_rd_burst_valid;
  rd_burst_t axi_rd_burst;
  wire axi_order_burst_cut_valid;
  wr_burst_id_t axi_order_burst_cut_id;
  piece_count_t axi_order_burst_cut_pieces;
  wire axi_order_burst_wlast_valid;
  wr_burst_id_t axi_order_burst_wlast_id;
  wire axi_rd_cut_valid;
  rd_burst_id_t axi_rd_cut_rec;
  piece_index_t axi_rd_cut_piece;
  err_event_t axi_ras_error;

  rim_axi_in u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .s_axi_awvalid              (s_axi_awvalid),
      .s_axi_awready              (s_axi_awready),
      .s_axi_awid                 (s_axi_awid),
      .s_axi_awaddr               (s_axi_awaddr),
      .s_axi_awlen                (s_axi_awlen),
      .s_axi_awsize               (s_axi_awsize),
      .s_axi_awburst              (s_axi_awburst),
      .s_axi_awatop               (s_axi_awatop),
      .s_axi_awuser               (s_axi_awuser),
      .s_axi_wvalid               (s_axi_wvalid),
      .s_axi_wready               (s_axi_wready),
      .s_axi_wdata                (s_axi_wdata),
      .s_axi_wstrb                (s_axi_wstrb),
      .s_axi_wlast                (s_axi_wlast),
      .s_axi_wuser                (s_axi_wuser),
      .s_axi_arvalid              (s_axi_arvalid),
      .s_axi_arready              (s_axi_arready),
      .s_axi_arid                 (s_axi_arid),
      .s_axi_araddr               (s_axi_araddr),
      .s_axi_arlen                (s_axi_arlen),
      .s_axi_arsize               (s_axi_arsize),
      .s_axi_arburst              (s_axi_arburst),
      .s_axi_aruser               (s_axi_aruser),
      .axi_trk_wr_valid           (axi_trk_wr_valid),
      .trk_axi_wr_ready           (trk_axi_wr_ready),
      .axi_trk_wr_piece           (axi_trk_wr_piece),
      .axi_lbuf_piece_data        (axi_lbuf_piece_data),
      .axi_atom_operand           (axi_atom_operand),
      .axi_trk_rd_valid           (axi_trk_rd_valid),
      .trk_axi_rd_ready           (trk_axi_rd_ready),
      .axi_trk_rd_piece           (axi_trk_rd_piece),
      .axi_order_burst_valid      (axi_order_burst_valid),
      .order_axi_burst_ready      (order_axi_burst_ready),
      .order_axi_burst_id         (order_axi_burst_id),
      .axi_order_burst            (axi_order_burst),
      .axi_rd_burst_valid         (axi_rd_burst_valid),
      .rd_axi_burst_ready         (rd_axi_burst_ready),
      .rd_axi_burst_id            (rd_axi_burst_id),
      .axi_rd_burst               (axi_rd_burst),
      .link_axi_accept            (link_axi_accept),
      .link_axi_reject            (link_axi_reject),
      .link_reset                 (link_reset),
      .axi_order_burst_cut_valid  (axi_order_burst_cut_valid),
      .axi_order_burst_cut_id     (axi_order_burst_cut_id),
      .axi_order_burst_cut_pieces (axi_order_burst_cut_pieces),
      .axi_order_burst_wlast_valid(axi_order_burst_wlast_valid),
      .axi_order_burst_wlast_id   (axi_order_burst_wlast_id),
      .axi_rd_cut_valid           (axi_rd_cut_valid),
      .axi_rd_cut_rec             (axi_rd_cut_rec),
      .axi_rd_cut_piece           (axi_rd_cut_piece),
      .axi_ras_error              (axi_ras_error)
  );

  always #1.39 clk = ~clk;

  // Collect the valid and ready outputs
  wire [10:0] control = {
    s_axi_awready,
    s_axi_wready,
    s_axi_arready,
    axi_trk_wr_valid,
    axi_trk_rd_valid,
    axi_order_burst_valid,
    axi_rd_burst_valid,
    axi_order_burst_cut_valid,
    axi_order_burst_wlast_valid,
    axi_rd_cut_valid,
    axi_ras_error.valid
  };

  `include "rim_reset_from_x.svh"

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    s_axi_awvalid = 1'b0;
    s_axi_awid = '0;
    s_axi_awaddr = '0;
    s_axi_awlen = '0;
    s_axi_awsize = '0;
    s_axi_awburst = '0;
    s_axi_awatop = '0;
    s_axi_awuser = '0;
    s_axi_wvalid = 1'b0;
    s_axi_wdata = '0;
    s_axi_wstrb = '0;
    s_axi_wlast = 1'b0;
    s_axi_wuser = '0;
    s_axi_arvalid = 1'b0;
    s_axi_arid = '0;
    s_axi_araddr = '0;
    s_axi_arlen = '0;
    s_axi_arsize = '0;
    s_axi_arburst = '0;
    s_axi_aruser = '0;
    trk_axi_wr_ready = 1'b1;
    trk_axi_rd_ready = 1'b1;
    order_axi_burst_ready = 1'b1;
    order_axi_burst_id = '0;
    rd_axi_burst_ready = 1'b1;
    rd_axi_burst_id = '0;
    link_axi_accept = 1'b1;
    link_axi_reject = 1'b0;
    link_reset = 1'b0;

    check_reset_from_x();
  end

endmodule
