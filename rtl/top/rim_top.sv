// Rimini-IOCB top level

module rim_top
  import rim_pkg::*;
#(
    parameter bit UseMacros = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // AXI5 AW channel
    input  logic                       s_axi_awvalid,
    output logic                       s_axi_awready,
    input  axi_id_t                    s_axi_awid,
    input  addr_t                      s_axi_awaddr,
    input  axi_len_t                   s_axi_awlen,
    input  axi_size_t                  s_axi_awsize,
    input  logic      [BurstWidth-1:0] s_axi_awburst,
    input  axi_atop_t                  s_axi_awatop,
    input  axi_user_t                  s_axi_awuser,

    // AXI5 W channel
    input  logic         s_axi_wvalid,
    output logic         s_axi_wready,
    input  beat_data_t   s_axi_wdata,
    input  beat_strb_t   s_axi_wstrb,
    input  logic         s_axi_wlast,
    input  beat_poison_t s_axi_wuser,

    // AXI5 B channel
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    output axi_id_t                 s_axi_bid,
    output logic    [RespWidth-1:0] s_axi_bresp,

    // AXI5 AR channel
    input  logic                       s_axi_arvalid,
    output logic                       s_axi_arready,
    input  axi_id_t                    s_axi_arid,
    input  addr_t                      s_axi_araddr,
    input  axi_len_t                   s_axi_arlen,
    input  axi_size_t                  s_axi_arsize,
    input  logic      [BurstWidth-1:0] s_axi_arburst,
    input  axi_user_t                  s_axi_aruser,

    // AXI5 R channel
    output logic                         s_axi_rvalid,
    input  logic                         s_axi_rready,
    output axi_id_t                      s_axi_rid,
    output beat_data_t                   s_axi_rdata,
    output logic         [RespWidth-1:0] s_axi_rresp,
    output logic                         s_axi_rlast,
    output beat_poison_t                 s_axi_ruser,

    // Coherent port, bridge to mesh
    output logic      rim_mesh_req_valid,
    output req_flit_t rim_mesh_req_flit,
    input  logic      mesh_rim_req_credit,
    output logic      rim_mesh_rsp_valid,
    output rsp_flit_t rim_mesh_rsp_flit,
    input  logic      mesh_rim_rsp_credit,
    output logic      rim_mesh_dat_valid,
    output dat_flit_t rim_mesh_dat_flit,
    input  logic      mesh_rim_dat_credit,

    // Coherent port, mesh to bridge
    input  logic      mesh_rim_rsp_valid,
    input  rsp_flit_t mesh_rim_rsp_flit,
    output logic      rim_mesh_rsp_credit,
    input  logic      mesh_rim_snp_valid,
    input  snp_flit_t mesh_rim_snp_flit,
    output logic      rim_mesh_snp_credit,
    input  logic      mesh_rim_dat_valid,
    input  dat_flit_t mesh_rim_dat_flit,
    output logic      rim_mesh_dat_credit,

    // Link activation
    output logic rim_mesh_link_req,
    input  logic mesh_rim_link_ack,

    // APB4
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [ApbAddrWidth-1:0] apb_paddr,
    input  logic [ApbDataWidth-1:0] apb_pwdata,
    input  logic [ApbStrbWidth-1:0] apb_pstrb,
    input  logic [ApbProtWidth-1:0] apb_pprot,
    output logic                    apb_pready,
    output logic [ApbDataWidth-1:0] apb_prdata,
    output logic                    apb_pslverr,

    // Error interrupt
    output logic rim_irq
);

  // Reset
  logic rst_sync_n;

  rim_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // Reset stage per unit
  // Each unit's reset leaves a flop placed at its boundary, so the long top-level
  // distance is a full-cycle recovery path from the synchronizer to the stage,
  // and the unit sees its reset launched by a register as its constraints assume.
  logic rst_axi_in_n;
  logic rst_trk_n;
  logic rst_snp_n;
  logic rst_lbuf_n;
  logic rst_order_n;
  logic rst_req_n;
  logic rst_rd_n;
  logic rst_atom_n;
  logic rst_link_n;
  logic rst_ras_n;

  rim_reset_stage u_reset_stage_axi_in (
      .clk      (clk),
      .rst_n_in (rst_sync_n),
      .rst_n_out(rst_axi_in_n)
  );

  rim_reset_stage u_reset_stage_trk (
      .clk      (clk),
      .rst_n_in (rst_sync_n),
      .rst_n_out(rst_trk_n)
  );

  rim_reset_stage u_reset_stage_snp (
      .clk      (clk),
      .rst_n_in (rst_sync_n),
      .rst_n_out(rst_snp_n)
  );

  rim_reset_stage u_reset_stage_lbuf (
      .clk      (clk),
      .rst_n_in (rst_sync_n),
      .rst_n_out(rst_lbuf_n)
  );

  rim_reset_stage u_reset_stage_order (
      .clk      (clk),
      .rst_n_in (rst_sync_n),
      .rst_n_out(rst_order_n)
  );

  rim_reset_stage u_reset_stage_req (
      .clk      (clk),
      .rst_n_in (rst_sync_n),
      .rst_n_out(rst_req_n)
  );

  rim_reset_stage u_reset_stage_rd (
      .clk      (clk),
      .rst_n_in (rst_sync_n),
      .rst_n_out(rst_rd_n)
  );

  rim_reset_stage u_reset_stage_atom (
      .clk      (clk),
      .rst_n_in (rst_sync_n),
      .rst_n_out(rst_atom_n)
  );

  rim_reset_stage u_reset_stage_link (
      .clk      (clk),
      .rst_n_in (rst_sync_n),
      .rst_n_out(rst_link_n)
  );

  rim_reset_stage u_reset_stage_ras (
      .clk      (clk),
      .rst_n_in (rst_sync_n),
      .rst_n_out(rst_ras_n)
  );

  // Intake
  logic                              axi_trk_wr_valid;
  logic                              trk_axi_wr_ready;
  wr_piece_t                         axi_trk_wr_piece;
  piece_data_t                       axi_lbuf_piece_data;
  atom_operand_t                     axi_atom_operand;
  logic                              axi_trk_rd_valid;
  logic                              trk_axi_rd_ready;
  rd_piece_t                         axi_trk_rd_piece;
  logic                              axi_order_burst_valid;
  logic                              order_axi_burst_ready;
  wr_burst_id_t                      order_axi_burst_id;
  wr_burst_t                         axi_order_burst;
  logic                              axi_order_burst_cut_valid;
  wr_burst_id_t                      axi_order_burst_cut_id;
  piece_count_t                      axi_order_burst_cut_pieces;
  logic                              axi_order_burst_wlast_valid;
  wr_burst_id_t                      axi_order_burst_wlast_id;
  logic                              axi_rd_cut_valid;
  rd_burst_id_t                      axi_rd_cut_rec;
  piece_index_t                      axi_rd_cut_piece;
  logic                              axi_rd_burst_valid;
  logic                              rd_axi_burst_ready;
  rd_burst_id_t                      rd_axi_burst_id;
  rd_burst_t                         axi_rd_burst;
  err_event_t                        axi_ras_error;

  // Tracker
  logic                              trk_alloc_valid;
  alloc_t                            trk_alloc;
  trk_vec_t                          trk_free_pulse;
  logic                              lbuf_trk_wpiece_ready;
  trk_ref_t                          trk_lbuf_wpiece;
  logic                              trk_snp_lookup_valid;
  line_addr_t                        trk_snp_lookup_line;
  logic                              snp_trk_lookup_hit;
  trk_idx_t                          snp_trk_lookup_tail;
  trk_vec_t                          trk_snp_chained;
  trk_vec_t                          snp_trk_snoop_lock;
  snoop_hit_t                        snp_trk_snoop;
  snoop_decision_t                   trk_snp_decision;
  trk_ref_t                          snp_trk_supply_done;
  trk_vec_t                          snp_trk_escalate;
  trk_vec_t                          trk_order_commit_ready;
  trk_vec_t                          trk_order_start_ready;
  order_grant_t    [            1:0] order_trk_grant;
  trk_event_t                        trk_order_done;
  trk_event_t                        trk_order_fail;
  trk_vec_t                          order_trk_unlisted_pulse;
  stream_vec_t                       order_trk_stream_busy;
  trk_vec_t                          trk_req_want;
  req_opcode_e     [NumTrackers-1:0] trk_req_opcode;
  trk_vec_t                          trk_req_priority;
  trk_vec_t                          trk_req_retry_wait;
  gen_t            [NumTrackers-1:0] trk_req_gen;
  trk_ref_t        [            1:0] req_trk_sent;
  trk_ref_t        [            1:0] trk_req_retry;
  rsp_msg_t                          trk_link_comp_ack;
  logic                              link_trk_comp_ack_ready;
  logic                              trk_link_protocol_error;
  fill_cmd_t                         trk_lbuf_fill;
  trk_ref_t        [   NumBanks-1:0] lbuf_trk_fill_done;
  rd_data_cmd_t                      trk_rd_data;
  lbuf_dat_read_t                    trk_lbuf_wb;
  logic                              lbuf_trk_wb_ready;
  trk_ref_t                          trk_atom_start;
  trk_ref_t                          trk_atom_cancel;
  trk_ref_t                          atom_trk_written;
  trk_ref_t                          rd_trk_done;
  logic                              trk_link_idle;
  logic                              trk_link_lost_pending;
  err_event_t                        trk_ras_error;

  // Snoop unit
  logic                              snp_link_snoop_credit;
  logic                              snp_link_idle;
  trk_idx_t        [            1:0] req_snp_addr_idx;
  line_addr_t      [            1:0] snp_req_line_addr;
  rsp_msg_t                          snp_link_resp;
  logic                              link_snp_resp_ready;
  lbuf_dat_read_t                    snp_lbuf_read;

  // Line buffer
  lbuf_read_t                        atom_lbuf_read;
  logic                              lbuf_atom_read_ready;
  logic                              lbuf_atom_data_valid;
  trk_idx_t                          lbuf_atom_data_idx;
  line_word_t                        lbuf_atom_data;
  lbuf_write_t                       atom_lbuf_write;
  logic                              lbuf_atom_write_ready;
  logic                              lbuf_link_snp_valid;
  dat_line_t                         lbuf_link_snp_dat;
  logic                              link_lbuf_snp_ready;
  logic                              lbuf_link_wb_valid;
  dat_line_t                         lbuf_link_wb_dat;
  logic                              link_lbuf_wb_ready;
  lbuf_read_t                        rd_lbuf_read;
  logic                              lbuf_rd_read_ready;
  logic                              lbuf_rd_data_valid;
  trk_idx_t                          lbuf_rd_data_idx;
  line_word_t                        lbuf_rd_data;
  ecc_counts_t                       lbuf_ras_ecc_counts;
  err_event_t                        lbuf_ras_error;

  // Requests and link
  logic                              req_link_valid;
  logic                              link_req_ready;
  req_msg_t        [            1:0] req_link_msg;
  rsp_msg_t        [            1:0] link_trk_rsp;
  rsp_msg_t        [            1:0] link_req_grant;
  logic                              link_rx_dat_valid;
  dat_line_t                         link_rx_dat_line;
  snp_msg_t                          link_snp_snoop;
  logic                              link_axi_accept;
  logic                              link_axi_reject;
  logic                              link_drain;
  logic                              link_reset;
  link_state_e                       link_ras_state;
  err_event_t                        link_ras_parity_error;
  err_event_t                        link_ras_protocol_error;

  // Atomics and read return
  logic                              atom_rd_valid;
  trk_idx_t                          atom_rd_idx;
  line_word_t                        atom_rd_data;

  // Registers
  link_control_t                     ras_link_control;
  timeout_base_t                     ras_trk_timeout_base;
  trk_count_t                        trk_ras_parked_count;
  stream_vec_t                       order_ras_fenced;
  stream_vec_t                       ras_order_fence_clear;
  stream_vec_t                       ras_order_fence_set;
  logic            [     NumBanks:0] lbuf_link_dat_free;
  logic                              lbuf_link_dat_pending;

  // AXI intake
  rim_axi_in u_axi_in (
      .clk                        (clk),
      .rst_n                      (rst_axi_in_n),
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
      .axi_order_burst_cut_valid  (axi_order_burst_cut_valid),
      .axi_order_burst_cut_id     (axi_order_burst_cut_id),
      .axi_order_burst_cut_pieces (axi_order_burst_cut_pieces),
      .axi_order_burst_wlast_valid(axi_order_burst_wlast_valid),
      .axi_order_burst_wlast_id   (axi_order_burst_wlast_id),
      .axi_rd_cut_valid           (axi_rd_cut_valid),
      .axi_rd_cut_rec             (axi_rd_cut_rec),
      .axi_rd_cut_piece           (axi_rd_cut_piece),
      .axi_rd_burst_valid         (axi_rd_burst_valid),
      .rd_axi_burst_ready         (rd_axi_burst_ready),
      .rd_axi_burst_id            (rd_axi_burst_id),
      .axi_rd_burst               (axi_rd_burst),
      .link_axi_accept            (link_axi_accept),
      .link_axi_reject            (link_axi_reject),
      .link_reset                 (link_reset),
      .axi_ras_error              (axi_ras_error)
  );

  // Tracker array
  rim_trk #(
      .UseMacros(UseMacros)
  ) u_trk (
      .clk                     (clk),
      .rst_n                   (rst_trk_n),
      .axi_trk_wr_valid        (axi_trk_wr_valid),
      .trk_axi_wr_ready        (trk_axi_wr_ready),
      .axi_trk_wr_piece        (axi_trk_wr_piece),
      .axi_trk_rd_valid        (axi_trk_rd_valid),
      .trk_axi_rd_ready        (trk_axi_rd_ready),
      .axi_trk_rd_piece        (axi_trk_rd_piece),
      .trk_alloc_valid         (trk_alloc_valid),
      .trk_alloc               (trk_alloc),
      .trk_free_pulse          (trk_free_pulse),
      .lbuf_trk_wpiece_ready   (lbuf_trk_wpiece_ready),
      .trk_lbuf_wpiece         (trk_lbuf_wpiece),
      .trk_snp_lookup_valid    (trk_snp_lookup_valid),
      .trk_snp_lookup_line     (trk_snp_lookup_line),
      .snp_trk_lookup_hit      (snp_trk_lookup_hit),
      .snp_trk_lookup_tail     (snp_trk_lookup_tail),
      .trk_snp_chained         (trk_snp_chained),
      .snp_trk_snoop_lock      (snp_trk_snoop_lock),
      .snp_trk_snoop           (snp_trk_snoop),
      .trk_snp_decision        (trk_snp_decision),
      .snp_trk_supply_done     (snp_trk_supply_done),
      .snp_trk_escalate        (snp_trk_escalate),
      .trk_order_commit_ready  (trk_order_commit_ready),
      .trk_order_start_ready   (trk_order_start_ready),
      .order_trk_grant         (order_trk_grant),
      .trk_order_done          (trk_order_done),
      .trk_order_fail          (trk_order_fail),
      .order_trk_unlisted_pulse(order_trk_unlisted_pulse),
      .order_trk_stream_busy   (order_trk_stream_busy),
      .trk_req_want            (trk_req_want),
      .trk_req_opcode          (trk_req_opcode),
      .trk_req_priority        (trk_req_priority),
      .trk_req_retry_wait      (trk_req_retry_wait),
      .trk_req_gen             (trk_req_gen),
      .req_trk_sent            (req_trk_sent),
      .trk_req_retry           (trk_req_retry),
      .link_trk_rsp            (link_trk_rsp),
      .link_rx_dat_valid       (link_rx_dat_valid),
      .link_rx_dat_line        (link_rx_dat_line),
      .trk_link_comp_ack       (trk_link_comp_ack),
      .link_trk_comp_ack_ready (link_trk_comp_ack_ready),
      .trk_link_protocol_error (trk_link_protocol_error),
      .trk_lbuf_fill           (trk_lbuf_fill),
      .trk_rd_data             (trk_rd_data),
      .lbuf_trk_fill_done      (lbuf_trk_fill_done),
      .trk_lbuf_wb             (trk_lbuf_wb),
      .lbuf_trk_wb_ready       (lbuf_trk_wb_ready),
      .lbuf_link_wb_valid      (lbuf_link_wb_valid),
      .lbuf_link_wb_header     (lbuf_link_wb_dat.header),
      .link_lbuf_wb_ready      (link_lbuf_wb_ready),
      .trk_atom_start          (trk_atom_start),
      .trk_atom_cancel         (trk_atom_cancel),
      .atom_trk_written        (atom_trk_written),
      .rd_trk_done             (rd_trk_done),
      .link_drain              (link_drain),
      .link_reset              (link_reset),
      .trk_link_idle           (trk_link_idle),
      .trk_link_lost_pending   (trk_link_lost_pending),
      .ras_trk_timeout_base    (ras_trk_timeout_base),
      .trk_ras_parked_count    (trk_ras_parked_count),
      .trk_ras_error           (trk_ras_error)
  );

  // Snoop unit and line CAM
  rim_snp u_snp (
      .clk                  (clk),
      .rst_n                (rst_snp_n),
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

  // Line buffer
  rim_lbuf #(
      .UseMacros(UseMacros)
  ) u_lbuf (
      .clk                  (clk),
      .rst_n                (rst_lbuf_n),
      .lbuf_trk_wpiece_ready(lbuf_trk_wpiece_ready),
      .trk_lbuf_wpiece      (trk_lbuf_wpiece),
      .axi_lbuf_piece_data  (axi_lbuf_piece_data),
      .link_rx_dat_valid    (link_rx_dat_valid),
      .link_rx_dat_line     (link_rx_dat_line),
      .trk_lbuf_fill        (trk_lbuf_fill),
      .lbuf_link_dat_free   (lbuf_link_dat_free),
      .lbuf_trk_fill_done   (lbuf_trk_fill_done),
      .lbuf_link_dat_pending(lbuf_link_dat_pending),
      .link_reset           (link_reset),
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
      .rd_lbuf_read         (rd_lbuf_read),
      .lbuf_rd_read_ready   (lbuf_rd_read_ready),
      .lbuf_rd_data_valid   (lbuf_rd_data_valid),
      .lbuf_rd_data_idx     (lbuf_rd_data_idx),
      .lbuf_rd_data         (lbuf_rd_data),
      .lbuf_ras_ecc_counts  (lbuf_ras_ecc_counts),
      .lbuf_ras_error       (lbuf_ras_error)
  );

  // Ordering and B
  rim_order u_order (
      .clk                        (clk),
      .rst_n                      (rst_order_n),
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

  // Request issue
  rim_req u_req (
      .clk               (clk),
      .rst_n             (rst_req_n),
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

  // Read return
  rim_rd #(
      .UseMacros(UseMacros)
  ) u_rd (
      .clk               (clk),
      .rst_n             (rst_rd_n),
      .axi_rd_burst_valid(axi_rd_burst_valid),
      .rd_axi_burst_ready(rd_axi_burst_ready),
      .rd_axi_burst_id   (rd_axi_burst_id),
      .axi_rd_burst      (axi_rd_burst),
      .axi_rd_cut_valid  (axi_rd_cut_valid),
      .axi_rd_cut_rec    (axi_rd_cut_rec),
      .axi_rd_cut_piece  (axi_rd_cut_piece),
      .trk_alloc_valid   (trk_alloc_valid),
      .trk_alloc         (trk_alloc),
      .link_rx_dat_valid (link_rx_dat_valid),
      .link_rx_dat_line  (link_rx_dat_line),
      .trk_rd_data       (trk_rd_data),
      .rd_lbuf_read      (rd_lbuf_read),
      .lbuf_rd_read_ready(lbuf_rd_read_ready),
      .lbuf_rd_data_valid(lbuf_rd_data_valid),
      .lbuf_rd_data_idx  (lbuf_rd_data_idx),
      .lbuf_rd_data      (lbuf_rd_data),
      .atom_rd_valid     (atom_rd_valid),
      .atom_rd_idx       (atom_rd_idx),
      .atom_rd_data      (atom_rd_data),
      .rd_trk_done       (rd_trk_done),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast),
      .s_axi_ruser       (s_axi_ruser)
  );

  // Atomic unit
  rim_atom #(
      .UseMacros(UseMacros)
  ) u_atom (
      .clk                  (clk),
      .rst_n                (rst_atom_n),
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

  // Coherent link
  rim_link u_link (
      .clk                    (clk),
      .rst_n                  (rst_link_n),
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
      .link_trk_rsp           (link_trk_rsp),
      .link_req_grant         (link_req_grant),
      .link_rx_dat_valid      (link_rx_dat_valid),
      .lbuf_link_dat_free     (lbuf_link_dat_free),
      .lbuf_link_dat_pending  (lbuf_link_dat_pending),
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

  // Registers and error logs
  rim_ras u_ras (
      .clk                    (clk),
      .rst_n                  (rst_ras_n),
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

endmodule
