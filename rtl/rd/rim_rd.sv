// Read return

module rim_rd
  import rim_pkg::*;
  import rim_rd_pkg::*;
#(
    parameter bit UseMacros = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Read burst records
    input  logic         axi_rd_burst_valid,
    output logic         rd_axi_burst_ready,
    output rd_burst_id_t rd_axi_burst_id,
    input  rd_burst_t    axi_rd_burst,

    // Records answered from a piece on after a link reset
    input logic         axi_rd_cut_valid,
    input rd_burst_id_t axi_rd_cut_rec,
    input piece_index_t axi_rd_cut_piece,

    // Allocation broadcast
    input logic   trk_alloc_valid,
    input alloc_t trk_alloc,

    // Fabric data and its command
    input logic         link_rx_dat_valid,
    input dat_line_t    link_rx_dat_line,
    input rd_data_cmd_t trk_rd_data,

    // Line buffer reads
    output lbuf_read_t rd_lbuf_read,
    input  logic       lbuf_rd_read_ready,
    input  logic       lbuf_rd_data_valid,
    input  trk_idx_t   lbuf_rd_data_idx,
    input  line_word_t lbuf_rd_data,

    // Atomic return values
    input logic       atom_rd_valid,
    input trk_idx_t   atom_rd_idx,
    input line_word_t atom_rd_data,

    // Tracker release
    output trk_ref_t rd_trk_done,

    // R channel
    output logic                         s_axi_rvalid,
    input  logic                         s_axi_rready,
    output axi_id_t                      s_axi_rid,
    output beat_data_t                   s_axi_rdata,
    output logic         [RespWidth-1:0] s_axi_rresp,
    output logic                         s_axi_rlast,
    output beat_poison_t                 s_axi_ruser
);

  // Records and trackers

  rd_burst_id_t      shape_rec;
  rd_shape_t         shape;
  logic              shape_active;
  rd_burst_id_t      shape_prev;
  logic              activate_valid;
  rd_burst_id_t      activate_rec;
  trk_ref_t          activate_trk;
  logic              succ_head_valid;
  rd_burst_id_t      succ_head_rec;
  trk_idx_t          succ_head_idx;
  logic              atom_fail_valid;
  rd_burst_id_t      atom_fail_rec;
  rd_burst_id_t      atom_rec;
  atom_chunk_index_t atom_chunk;

  logic              rec_pick_valid;
  rd_burst_id_t      rec_pick_rec;
  logic              rec_pick_fire;
  rd_burst_id_t      visit_rec;
  rd_shape_t         visit_shape;
  logic              visit_error;
  logic              visit_failed;
  record_vec_t       tail_pending;
  logic              final_valid;
  rd_burst_id_t      final_rec;

  logic              trk_pick_valid;
  visit_t            trk_pick_visit;
  logic              trk_pick_final;
  rd_burst_id_t      trk_pick_rec;
  logic              trk_pick_fire;
  logic              bypass_eligible;
  visit_t            bypass_visit;
  logic              bypass_final;
  rd_burst_id_t      bypass_rec;
  logic              bypass_fire;

  rim_rd_records u_records (
      .clk                 (clk),
      .rst_n               (rst_n),
      .axi_rd_burst_valid  (axi_rd_burst_valid),
      .rd_axi_burst_ready  (rd_axi_burst_ready),
      .rd_axi_burst_id     (rd_axi_burst_id),
      .axi_rd_burst        (axi_rd_burst),
      .shape_rec_in        (shape_rec),
      .shape_out           (shape),
      .shape_active_out    (shape_active),
      .shape_prev_out      (shape_prev),
      .activate_valid_out  (activate_valid),
      .activate_rec_out    (activate_rec),
      .succ_head_valid_in  (succ_head_valid),
      .succ_head_rec_in    (succ_head_rec),
      .succ_head_idx_in    (succ_head_idx),
      .activate_trk_out    (activate_trk),
      .cut_valid_in        (axi_rd_cut_valid),
      .cut_rec_in          (axi_rd_cut_rec),
      .cut_piece_in        (axi_rd_cut_piece),
      .tail_pending_in     (tail_pending),
      .atom_arrive_valid_in(atom_rd_valid),
      .atom_arrive_rec_in  (atom_rec),
      .atom_fail_valid_in  (atom_fail_valid),
      .atom_fail_rec_in    (atom_fail_rec),
      .pick_valid_out      (rec_pick_valid),
      .pick_rec_out        (rec_pick_rec),
      .pick_fire_in        (rec_pick_fire),
      .visit_rec_in        (visit_rec),
      .visit_shape_out     (visit_shape),
      .visit_error_out     (visit_error),
      .visit_failed_out    (visit_failed),
      .final_valid_in      (final_valid),
      .final_rec_in        (final_rec)
  );

  rim_rd_trackers u_trackers (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trk_alloc_valid     (trk_alloc_valid),
      .trk_alloc           (trk_alloc),
      .shape_rec_out       (shape_rec),
      .shape_in            (shape),
      .shape_active_in     (shape_active),
      .shape_prev_in       (shape_prev),
      .activate_valid_in   (activate_valid),
      .activate_rec_in     (activate_rec),
      .activate_trk_in     (activate_trk),
      .succ_head_valid_out (succ_head_valid),
      .succ_head_rec_out   (succ_head_rec),
      .succ_head_idx_out   (succ_head_idx),
      .trk_rd_data         (trk_rd_data),
      .atom_fail_valid_out (atom_fail_valid),
      .atom_fail_rec_out   (atom_fail_rec),
      .atom_arrive_valid_in(atom_rd_valid),
      .atom_idx_in         (atom_rd_idx),
      .atom_rec_out        (atom_rec),
      .atom_chunk_out      (atom_chunk),
      .pick_valid_out      (trk_pick_valid),
      .pick_visit_out      (trk_pick_visit),
      .pick_final_out      (trk_pick_final),
      .pick_rec_out        (trk_pick_rec),
      .pick_fire_in        (trk_pick_fire),
      .bypass_eligible_out (bypass_eligible),
      .bypass_visit_out    (bypass_visit),
      .bypass_final_out    (bypass_final),
      .bypass_rec_out      (bypass_rec),
      .bypass_fire_in      (bypass_fire),
      .done_in             (rd_trk_done),
      .tail_pending_out    (tail_pending)
  );

  // Visit choice

  logic         bypass_open;
  logic         pick_ready;
  logic         can_pick;
  logic         prefer_record_q;
  logic         beat_pick_valid;
  visit_kind_e  beat_pick_kind;
  rd_burst_id_t beat_pick_rec;

  // Send an arriving line straight to R when its piece is next
  assign bypass_fire = trk_rd_data.valid && trk_rd_data.bypass &&
      (trk_rd_data.status != RD_STATUS_SLVERR) && bypass_eligible && bypass_open;

  // Alternate between pieces and record visits when both wait
  assign can_pick = pick_ready && !bypass_fire;
  assign trk_pick_fire = can_pick && trk_pick_valid && (!rec_pick_valid || !prefer_record_q);
  assign rec_pick_fire = can_pick && rec_pick_valid && !trk_pick_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_record_q <= 1'b0;
    end else if (trk_pick_fire && rec_pick_valid) begin
      prefer_record_q <= 1'b1;
    end else if (rec_pick_fire) begin
      prefer_record_q <= 1'b0;
    end
  end

  assign beat_pick_valid = trk_pick_fire || rec_pick_fire;
  assign beat_pick_rec   = trk_pick_fire ? trk_pick_rec : rec_pick_rec;

  assign beat_pick_kind  = trk_pick_fire ? VISIT_PIECE : VISIT_RECORD;

  // Finish the record whose last visit is picked
  always_comb begin
    final_valid = rec_pick_fire;
    final_rec   = rec_pick_rec;
    if (bypass_fire) begin
      final_valid = bypass_final;
      final_rec   = bypass_rec;
    end else if (trk_pick_fire) begin
      final_valid = trk_pick_final;
      final_rec   = trk_pick_rec;
    end
  end

  // Beat path

  logic [AtomValueWidth-1:0] atom_value;

  // Keep the chunk of the original line that holds the returned value
  assign atom_value = {
    atom_rd_data.poison[AtomChunkWords*atom_chunk+:AtomChunkWords],
    atom_rd_data.data[AtomChunkWidth*atom_chunk+:AtomChunkWidth]
  };

  rim_rd_beats #(
      .UseMacros(UseMacros)
  ) u_beats (
      .clk                (clk),
      .rst_n              (rst_n),
      .pick_valid_in      (beat_pick_valid),
      .pick_kind_in       (beat_pick_kind),
      .pick_visit_in      (trk_pick_visit),
      .pick_rec_in        (beat_pick_rec),
      .pick_ready_out     (pick_ready),
      .visit_rec_out      (visit_rec),
      .visit_shape_in     (visit_shape),
      .visit_error_in     (visit_error),
      .visit_failed_in    (visit_failed),
      .rd_lbuf_read       (rd_lbuf_read),
      .lbuf_rd_read_ready (lbuf_rd_read_ready),
      .lbuf_rd_data_valid (lbuf_rd_data_valid),
      .lbuf_rd_data_idx   (lbuf_rd_data_idx),
      .lbuf_rd_data       (lbuf_rd_data),
      .atom_write_valid_in(atom_rd_valid),
      .atom_write_rec_in  (atom_rec),
      .atom_write_value_in(atom_value),
      .link_rx_dat_valid  (link_rx_dat_valid),
      .link_rx_dat_line   (link_rx_dat_line),
      .bypass_open_out    (bypass_open),
      .bypass_fire_in     (bypass_fire),
      .bypass_visit_in    (bypass_visit),
      .rd_trk_done        (rd_trk_done),
      .s_axi_rvalid       (s_axi_rvalid),
      .s_axi_rready       (s_axi_rready),
      .s_axi_rid          (s_axi_rid),
      .s_axi_rdata        (s_axi_rdata),
      .s_axi_rresp        (s_axi_rresp),
      .s_axi_rlast        (s_axi_rlast),
      .s_axi_ruser        (s_axi_ruser)
  );

endmodule
