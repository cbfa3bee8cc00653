// Line buffer bank reset from X

`timescale 1ns / 1ps

module tb_rim_lbuf_bank_reset;

  import rim_pkg::*;
  import rim_lbuf_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;
  localparam int FillCountWidth = $clog2(FillQueueDepth + 1);
  localparam int ControlWidth = FillCountWidth + 12;

  logic clk;
  logic rst_n;

  // Inputs at their idle values
  logic piece_push_valid;
  piece_entry_t piece_push_entry;
  logic fill_push_valid;
  fill_entry_t fill_push_entry;
  logic snoop_read_valid;
  trk_idx_t snoop_read_idx;
  logic wb_read_valid;
  trk_idx_t wb_read_idx;
  logic atom_read_valid;
  trk_idx_t atom_read_idx;
  logic data_read_valid;
  trk_idx_t data_read_idx;
  logic atom_write_valid;
  trk_idx_t atom_write_idx;
  line_poison_t atom_write_poison;
  line_data_t atom_write_data;

  // Outputs
  // The structs are taken as flat vectors, because Icarus picks the wrong bit
  // for some fields of packed structs on a netlist port.
  wire piece_room_next;
  wire fill_crowded;
  wire fill_pop_out;
  wire [FillCountWidth-1:0] fill_count_out;
  wire [$bits(trk_ref_t)-1:0] fill_done_out;
  wire snoop_read_hazard;
  wire wb_read_grant;
  wire atom_read_ready;
  wire data_read_ready;
  wire atom_write_ready;
  wire [$bits(read_result_t)-1:0] read_result;
  wire [$bits(ecc_result_t)-1:0] ecc_result;

  // The netlist carries the macro choice of its synthesis run
  rim_lbuf_bank u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .piece_push_valid (piece_push_valid),
      .piece_push_entry (piece_push_entry),
      .piece_room_next  (piece_room_next),
      .fill_push_valid  (fill_push_valid),
      .fill_push_entry  (fill_push_entry),
      .fill_crowded     (fill_crowded),
      .fill_pop_out     (fill_pop_out),
      .fill_count_out   (fill_count_out),
      .fill_done_out    (fill_done_out),
      .snoop_read_valid (snoop_read_valid),
      .snoop_read_idx   (snoop_read_idx),
      .snoop_read_hazard(snoop_read_hazard),
      .wb_read_valid    (wb_read_valid),
      .wb_read_idx      (wb_read_idx),
      .wb_read_grant    (wb_read_grant),
      .atom_read_valid  (atom_read_valid),
      .atom_read_idx    (atom_read_idx),
      .atom_read_ready  (atom_read_ready),
      .data_read_valid  (data_read_valid),
      .data_read_idx    (data_read_idx),
      .data_read_ready  (data_read_ready),
      .atom_write_valid (atom_write_valid),
      .atom_write_idx   (atom_write_idx),
      .atom_write_poison(atom_write_poison),
      .atom_write_data  (atom_write_data),
      .atom_write_ready (atom_write_ready),
      .read_result      (read_result),
      .ecc_result       (ecc_result)
  );

  always #1.39 clk = ~clk;

  // Collect the ready, valid, count and error outputs
  // The valid bit leads trk_ref_t and read_result_t, and the two error flags
  // lead ecc_result_t.
  wire [ControlWidth-1:0] control = {
    piece_room_next,
    fill_crowded,
    fill_pop_out,
    fill_count_out,
    fill_done_out[$bits(trk_ref_t)-1],
    snoop_read_hazard,
    wb_read_grant,
    atom_read_ready,
    data_read_ready,
    atom_write_ready,
    read_result[$bits(read_result_t)-1],
    ecc_result[$bits(ecc_result_t)-1-:2]
  };

  `include "rim_reset_from_x.svh"

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    piece_push_valid = 1'b0;
    piece_push_entry = '0;
    fill_push_valid = 1'b0;
    fill_push_entry = '0;
    snoop_read_valid = 1'b0;
    snoop_read_idx = '0;
    wb_read_valid = 1'b0;
    wb_read_idx = '0;
    atom_read_valid = 1'b0;
    atom_read_idx = '0;
    data_read_valid = 1'b0;
    data_read_idx = '0;
    atom_write_valid = 1'b0;
    atom_write_idx = '0;
    atom_write_poison = '0;
    atom_write_data = '0;

    check_reset_from_x();
  end

endmodule
