// Atomic unit reset from X

`timescale 1ns / 1ps

module tb_rim_atom_reset;

  import rim_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk;
  logic rst_n;

  // Inputs at their idle values
  logic trk_alloc_valid;
  alloc_t trk_alloc;
  atom_operand_t axi_atom_operand;
  trk_ref_t trk_atom_start;
  trk_ref_t trk_atom_cancel;
  logic lbuf_atom_read_ready;
  logic lbuf_atom_data_valid;
  trk_idx_t lbuf_atom_data_idx;
  line_word_t lbuf_atom_data;
  logic lbuf_atom_write_ready;

  // Outputs
  trk_ref_t atom_trk_written;
  lbuf_read_t atom_lbuf_read;
  lbuf_write_t atom_lbuf_write;
  wire atom_rd_valid;
  trk_idx_t atom_rd_idx;
  line_word_t atom_rd_data;

  // The netlist carries the macro choice of its synthesis run
  rim_atom u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_alloc_valid      (trk_alloc_valid),
      .trk_alloc            (trk_alloc),
      .axi_atom_operand     (axi_atom_operand),
      .trk_atom_start       (trk_atom_start),
      .trk_atom_cancel      (trk_atom_cancel),
      .atom_trk_written     (atom_trk_written),
      .atom_lbuf_read       (atom_lbuf_read),
      .lbuf_atom_read_ready (lbuf_atom_read_ready),
      .lbuf_atom_data_valid (lbuf_atom_data_valid),
      .lbuf_atom_data_idx   (lbuf_atom_data_idx),
      .lbuf_atom_data       (lbuf_atom_data),
      .atom_lbuf_write      (atom_lbuf_write),
      .lbuf_atom_write_ready(lbuf_atom_write_ready),
      .atom_rd_valid        (atom_rd_valid),
      .atom_rd_idx          (atom_rd_idx),
      .atom_rd_data         (atom_rd_data)
  );

  always #1.39 clk = ~clk;

  // Collect the valid outputs
  wire [3:0] control = {
    atom_trk_written.valid, atom_lbuf_read.valid, atom_lbuf_write.valid, atom_rd_valid
  };

  `include "rim_reset_from_x.svh"

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    trk_alloc_valid = 1'b0;
    trk_alloc = '0;
    axi_atom_operand = '0;
    trk_atom_start = '0;
    trk_atom_cancel = '0;
    lbuf_atom_read_ready = 1'b1;
    lbuf_atom_data_valid = 1'b0;
    lbuf_atom_data_idx = '0;
    lbuf_atom_data = '0;
    lbuf_atom_write_ready = 1'b1;

    check_reset_from_x();
  end

endmodule
