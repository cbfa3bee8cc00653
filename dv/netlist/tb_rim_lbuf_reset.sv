// Line buffer reset from X

`timescale 1ns / 1ps

module tb_rim_lbuf_reset;

  import rim_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;
  localparam int ControlWidth = 2 * NumBanks + 12 + 3 * EccCountWidth;

  logic clk;
  logic rst_n;

  // Inputs at their idle values
  trk_ref_t trk_lbuf_wpiece;
  piece_data_t axi_lbuf_piece_data;
  logic link_rx_dat_valid;
  dat_line_t link_rx_dat_line;
  fill_cmd_t trk_lbuf_fill;
  lbuf_read_t atom_lbuf_read;
  lbuf_write_t atom_lbuf_write;
  lbuf_dat_read_t snp_lbuf_read;
  logic link_lbuf_snp_ready;
  lbuf_dat_read_t trk_lbuf_wb;
  logic link_lbuf_wb_ready;
  lbuf_read_t rd_lbuf_read;
  logic link_reset;

  // Outputs
  wire lbuf_trk_wpiece_ready;
  wire [NumBanks:0] lbuf_link_dat_free;
  wire [NumBanks*$bits(trk_ref_t)-1:0] lbuf_trk_fill_done;
  wire lbuf_atom_read_ready;
  wire lbuf_atom_data_valid;
  trk_idx_t lbuf_atom_data_idx;
  line_word_t lbuf_atom_data;
  wire lbuf_atom_write_ready;
  wire lbuf_link_snp_valid;
  dat_line_t lbuf_link_snp_dat;
  wire lbuf_trk_wb_ready;
  wire lbuf_link_wb_valid;
  dat_line_t lbuf_link_wb_dat;
  wire lbuf_link_dat_pending;
  wire lbuf_rd_read_ready;
  wire lbuf_rd_data_valid;
  trk_idx_t lbuf_rd_data_idx;
  line_word_t lbuf_rd_data;
  ecc_counts_t lbuf_ras_ecc_counts;
  err_event_t lbuf_ras_error;

  // The netlist carries the macro choice of its synthesis run
  rim_lbuf u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lbuf_trk_wpiece_ready(lbuf_trk_wpiece_ready),
      .trk_lbuf_wpiece      (trk_lbuf_wpiece),
      .axi_lbuf_piece_data  (axi_lbuf_piece_data),
      .link_rx_dat_valid    (link_rx_dat_valid),
      .link_rx_dat_line     (link_rx_dat_line),
      .trk_lbuf_fill        (trk_lbuf_fill),
      .lbuf_link_dat_free   (lbuf_link_dat_free),
      .lbuf_trk_fill_done   (lbuf_trk_fill_done),
      .atom_lbuf_read       (atom_lbuf_read),
      .lbuf_atom_read_ready (lbuf_atom_read_ready),
      .lbuf_atom_data_valid (lbuf_atom_data_valid),
      .lbuf_atom_data_idx   (lbuf_atom_data_idx),
      .lbuf_atom_data       (lbuf_atom_data),
      .atom_lbuf_write      (atom_lbuf_write),
      .lbuf_atom_write_ready(lbuf_atom_write_ready),
      .snp_lbuf_read        (snp_lbuf_read),
      .lbuf_link_snp_valid  (lbuf_link_snp_valid),
      .lbuf_link_snp_dat    (lbuf_link_snp_dat),
      .link_lbuf_snp_ready  (link_lbuf_snp_ready),
      .trk_lbuf_wb          (trk_lbuf_wb),
      .lbuf_trk_wb_ready    (lbuf_trk_wb_ready),
      .lbuf_link_wb_valid   (lbuf_link_wb_valid),
      .lbuf_link_wb_dat     (lbuf_link_wb_dat),
      .link_lbuf_wb_ready   (link_lbuf_wb_ready),
      .lbuf_link_dat_pending(lbuf_link_dat_pending),
      .rd_lbuf_read         (rd_lbuf_read),
      .lbuf_rd_read_ready   (lbuf_rd_read_ready),
      .lbuf_rd_data_valid   (lbuf_rd_data_valid),
      .lbuf_rd_data_idx     (lbuf_rd_data_idx),
      .lbuf_rd_data         (lbuf_rd_data),
      .link_reset           (link_reset),
      .lbuf_ras_ecc_counts  (lbuf_ras_ecc_counts),
      .lbuf_ras_error       (lbuf_ras_error)
  );

  always #1.39 clk = ~clk;

  // Collect the fill done valid bits
  // The port is taken as a flat vector, because Icarus picks the wrong bit for a
  // field of one element of a packed array of structs.
  wire [NumBanks-1:0] fill_done_valid;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_fill_done
    assign fill_done_valid[bank] = lbuf_trk_fill_done[(bank+1)*$bits(trk_ref_t)-1];
  end

  // Collect the ready, valid and credit outputs
  wire [ControlWidth-1:0] control = {
    lbuf_trk_wpiece_ready,
    lbuf_link_dat_free,
    fill_done_valid,
    lbuf_atom_read_ready,
    lbuf_atom_data_valid,
    lbuf_atom_write_ready,
    lbuf_link_snp_valid,
    lbuf_trk_wb_ready,
    lbuf_link_wb_valid,
    lbuf_link_dat_pending,
    lbuf_rd_read_ready,
    lbuf_rd_data_valid,
    lbuf_ras_ecc_counts,
    lbuf_ras_error.valid
  };

  `include "rim_reset_from_x.svh"

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    trk_lbuf_wpiece = '0;
    axi_lbuf_piece_data = '0;
    link_rx_dat_valid = 1'b0;
    link_rx_dat_line = '0;
    trk_lbuf_fill = '0;
    atom_lbuf_read = '0;
    atom_lbuf_write = '0;
    snp_lbuf_read = '0;
    link_lbuf_snp_ready = 1'b1;
    trk_lbuf_wb = '0;
    link_lbuf_wb_ready = 1'b1;
    rd_lbuf_read = '0;
    link_reset = 1'b0;

    check_reset_from_x();
  end

endmodule
