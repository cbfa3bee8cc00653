// Tracker event selection

module rim_trk_select
  import rim_pkg::*;
  import rim_trk_pkg::*;
#(
    parameter bit UseMacros = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // CompAck
    input  ack_request_t ack_request_in         [NumTrackers],
    output trk_vec_t     ack_load_out,
    output trk_vec_t     ack_accept_out,
    output rsp_msg_t     trk_link_comp_ack,
    input  logic         link_trk_comp_ack_ready,

    // Write-back and WritePtl data
    input  wb_request_t    wb_request_in    [NumTrackers],
    output trk_vec_t       wb_load_out,
    output trk_vec_t       wb_accept_out,
    output lbuf_dat_read_t trk_lbuf_wb,
    input  logic           lbuf_trk_wb_ready,

    // Order events
    input  trk_vec_t   done_request_in,
    input  trk_vec_t   done_error_in,
    output trk_vec_t   done_load_out,
    output trk_event_t trk_order_done,
    input  trk_vec_t   fail_request_in,
    output trk_vec_t   fail_load_out,
    output trk_event_t trk_order_fail,

    // Read answers
    input  trk_vec_t     rdrep_request_in,
    output trk_vec_t     rdrep_load_out,
    input  rd_data_cmd_t dat_rd_in,
    output rd_data_cmd_t trk_rd_data,

    // ALU start
    input  trk_vec_t start_request_in,
    output trk_vec_t start_load_out,
    output trk_ref_t trk_atom_start,

    // Errors
    input  trk_vec_t         err_request_in,
    input  err_code_e        err_code_in    [NumTrackers],
    output trk_vec_t         err_load_out,
    input  logic       [1:0] late_events_in,
    input  trk_idx_t         late_idx_in,
    input  logic             alloc_valid_in,
    input  trk_idx_t         alloc_idx_in,
    input  line_addr_t       alloc_line_in,
    input  stream_t          alloc_stream_in,
    output err_event_t       trk_ras_error
);

  // CompAck selection
  trk_vec_t     ack_valid;
  trk_vec_t     ack_grant;
  logic         ack_grant_valid;
  trk_idx_t     ack_grant_idx;
  ack_request_t ack_pick;
  logic         ack_load_enable;
  logic         ack_late_q;
  trk_idx_t     ack_idx_q;

  always_comb begin
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      ack_valid[index] = ack_request_in[index].valid;
    end
  end

  rim_arb_rr #(
      .Width(NumTrackers)
  ) u_ack_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_in     (ack_valid),
      .advance_in     (ack_load_enable),
      .grant_out      (ack_grant),
      .grant_valid_out(ack_grant_valid),
      .grant_index_out(ack_grant_idx)
  );

  always_comb begin
    ack_pick = '0;
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      ack_pick = ack_pick | ({$bits(ack_request_t) {ack_grant[index]}} & ack_request_in[index]);
    end
  end

  assign ack_load_enable = !trk_link_comp_ack.valid || link_trk_comp_ack_ready;
  assign ack_load_out = ack_load_enable ? ack_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_link_comp_ack <= '0;
      ack_late_q <= 1'b0;
      ack_idx_q <= '0;
    end else if (ack_load_enable) begin
      trk_link_comp_ack.valid <= ack_grant_valid;
      trk_link_comp_ack.opcode <= RSP_COMP_ACK;
      trk_link_comp_ack.err <= RESP_OK;
      trk_link_comp_ack.home <= ack_pick.home;
      trk_link_comp_ack.txn_id <= txn_of(ack_pick.gen, ack_grant_idx);
      ack_late_q <= ack_pick.late;
      ack_idx_q <= ack_grant_idx;
    end
  end

  always_comb begin
    ack_accept_out = '0;
    ack_accept_out[ack_idx_q] = trk_link_comp_ack.valid && link_trk_comp_ack_ready && !ack_late_q;
  end

  // Write-back data selection
  trk_vec_t    wb_valid;
  trk_vec_t    wb_grant;
  logic        wb_grant_valid;
  trk_idx_t    wb_grant_idx;
  wb_request_t wb_pick;
  logic        wb_load_enable;
  logic        wb_late_q;

  always_comb begin
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      wb_valid[index] = wb_request_in[index].valid;
    end
  end

  rim_arb_rr #(
      .Width(NumTrackers)
  ) u_wb_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_in     (wb_valid),
      .advance_in     (wb_load_enable),
      .grant_out      (wb_grant),
      .grant_valid_out(wb_grant_valid),
      .grant_index_out(wb_grant_idx)
  );

  always_comb begin
    wb_pick = '0;
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      wb_pick = wb_pick | ({$bits(wb_request_t) {wb_grant[index]}} & wb_request_in[index]);
    end
  end

  assign wb_load_enable = !trk_lbuf_wb.valid || lbuf_trk_wb_ready;
  assign wb_load_out = wb_load_enable ? wb_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_lbuf_wb <= '0;
      wb_late_q   <= 1'b0;
    end else if (wb_load_enable) begin
      trk_lbuf_wb.valid <= wb_grant_valid;
      trk_lbuf_wb.idx <= wb_grant_idx;
      trk_lbuf_wb.header.opcode <= wb_pick.opcode;
      trk_lbuf_wb.header.err <= RESP_OK;
      trk_lbuf_wb.header.home <= wb_pick.home;
      trk_lbuf_wb.header.txn_id <= txn_of(wb_pick.gen, wb_grant_idx);
      trk_lbuf_wb.header.beat <= 1'b0;
      trk_lbuf_wb.header.poison <= '0;
      wb_late_q <= wb_pick.late;
    end
  end

  always_comb begin
    wb_accept_out = '0;
    wb_accept_out[trk_lbuf_wb.idx] = trk_lbuf_wb.valid && lbuf_trk_wb_ready && !wb_late_q;
  end

  // Done events
  trk_vec_t done_grant;
  logic     done_grant_valid;
  trk_idx_t done_grant_idx;

  rim_arb_rr #(
      .Width(NumTrackers)
  ) u_done_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_in     (done_request_in),
      .advance_in     (1'b1),
      .grant_out      (done_grant),
      .grant_valid_out(done_grant_valid),
      .grant_index_out(done_grant_idx)
  );

  assign done_load_out = done_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_order_done <= '0;
    end else if (done_grant_valid || trk_order_done.valid) begin
      trk_order_done.valid <= done_grant_valid;
      trk_order_done.idx   <= done_grant_idx;
      trk_order_done.error <= |(done_grant & done_error_in);
    end
  end

  // Fail events
  trk_vec_t fail_grant;
  logic     fail_grant_valid;
  trk_idx_t fail_grant_idx;

  rim_arb_rr #(
      .Width(NumTrackers)
  ) u_fail_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_in     (fail_request_in),
      .advance_in     (1'b1),
      .grant_out      (fail_grant),
      .grant_valid_out(fail_grant_valid),
      .grant_index_out(fail_grant_idx)
  );

  assign fail_load_out = fail_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_order_fail <= '0;
    end else if (fail_grant_valid || trk_order_fail.valid) begin
      trk_order_fail.valid <= fail_grant_valid;
      trk_order_fail.idx   <= fail_grant_idx;
      trk_order_fail.error <= 1'b1;
    end
  end

  // Failed read and atomic answers
  // Fabric data owns trk_rd_data in the cycle after it arrives, so a failed
  // read waits in a one-entry buffer for a cycle without data. Its tracker
  // stays pending until the answer leaves, because a failed atomic has no
  // rd_trk_done to hold it until then.
  trk_vec_t rdrep_grant;
  trk_vec_t rdrep_held;
  logic     rdrep_grant_valid;
  trk_idx_t rdrep_grant_idx;
  trk_ref_t rdrep_q;
  logic     rdrep_send;
  logic     rdrep_load_enable;

  assign rdrep_send = rdrep_q.valid && !dat_rd_in.valid;
  assign rdrep_load_enable = !rdrep_q.valid || rdrep_send;
  assign rdrep_held = rdrep_q.valid ? (trk_vec_t'(1) << rdrep_q.idx) : '0;

  rim_arb_rr #(
      .Width(NumTrackers)
  ) u_rdrep_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_in     (rdrep_request_in & ~rdrep_held),
      .advance_in     (rdrep_load_enable),
      .grant_out      (rdrep_grant),
      .grant_valid_out(rdrep_grant_valid),
      .grant_index_out(rdrep_grant_idx)
  );

  assign rdrep_load_out = rdrep_send ? rdrep_held : '0;

  // The buffer takes the encoded grant, so its one-hot form is not needed
  logic unused_rdrep_grant;

  assign unused_rdrep_grant = ^rdrep_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdrep_q <= '0;
    end else if (rdrep_load_enable) begin
      rdrep_q.valid <= rdrep_grant_valid;
      rdrep_q.idx   <= rdrep_grant_idx;
    end
  end

  always_comb begin
    if (dat_rd_in.valid) begin
      trk_rd_data = dat_rd_in;
    end else begin
      trk_rd_data.valid = rdrep_q.valid;
      trk_rd_data.idx = rdrep_q.idx;
      trk_rd_data.status = RD_STATUS_SLVERR;
      trk_rd_data.bypass = 1'b0;
    end
  end

  // ALU start
  // The start leaves in the cycle it is chosen, so a snoop one cycle later
  // already finds the tracker started and cancels the ALU.
  logic     start_grant_valid;
  trk_idx_t start_grant_idx;

  rim_arb_rr #(
      .Width(NumTrackers)
  ) u_start_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_in     (start_request_in),
      .advance_in     (1'b1),
      .grant_out      (start_load_out),
      .grant_valid_out(start_grant_valid),
      .grant_index_out(start_grant_idx)
  );

  assign trk_atom_start.valid = start_grant_valid;
  assign trk_atom_start.idx   = start_grant_idx;

  // Error events
  trk_vec_t  err_grant;
  logic      err_grant_valid;
  trk_idx_t  err_grant_idx;
  err_code_e err_pick;

  rim_arb_rr #(
      .Width(NumTrackers)
  ) u_err_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_in     (err_request_in),
      .advance_in     (1'b1),
      .grant_out      (err_grant),
      .grant_valid_out(err_grant_valid),
      .grant_index_out(err_grant_idx)
  );

  always_comb begin
    err_pick = ERR_NONE;
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      err_pick =
          err_code_e'(err_pick | ({$bits(err_code_e) {err_grant[index]}} & err_code_in[index]));
    end
  end

  assign err_load_out = err_grant;

  // Late response count
  // Late responses are reported one per cycle behind tracker errors, and the
  // count saturates instead of wrapping.
  typedef logic [LateCountWidth-1:0] late_count_t;

  late_count_t late_count_q;
  late_count_t late_count_d;
  logic        late_send;
  trk_idx_t    late_idx_q;

  assign late_send = !err_grant_valid && (late_count_q != '0);

  always_comb begin
    logic [LateCountWidth:0] late_sum;
    late_sum = {1'b0, late_count_q} + (LateCountWidth + 1)'(late_events_in) -
        (LateCountWidth + 1)'(late_send);
    late_count_d = late_sum[LateCountWidth] ? '1 : late_sum[LateCountWidth-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_count_q <= '0;
      late_idx_q   <= '0;
    end else begin
      if ((late_events_in != '0) || late_send) begin
        late_count_q <= late_count_d;
      end
      if (late_events_in != '0) begin
        late_idx_q <= late_idx_in;
      end
    end
  end

  // Error pipeline, first stage
  logic      err_a_valid;
  trk_idx_t  err_a_idx;
  err_code_e err_a_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_a_valid <= 1'b0;
      err_a_idx   <= '0;
      err_a_code  <= ERR_NONE;
    end else if (err_grant_valid || late_send || err_a_valid) begin
      err_a_valid <= err_grant_valid || late_send;
      err_a_idx   <= err_grant_valid ? err_grant_idx : late_idx_q;
      err_a_code  <= err_grant_valid ? err_pick : ERR_LATE_RESPONSE;
    end
  end

  // Line and stream of each tracker
  localparam int unsigned InfoBankDepth = (NumTrackers > 128) ? 128 : NumTrackers;
  localparam int unsigned InfoBanks = NumTrackers / InfoBankDepth;
  localparam int unsigned InfoAddressWidth = $clog2(InfoBankDepth);
  localparam int unsigned InfoWidth = LineAddrWidth + StreamWidth;

  typedef struct packed {
    stream_t    stream;
    line_addr_t line_addr;
  } info_t;

  logic     [InfoAddressWidth-1:0] info_wr_address;
  logic     [InfoAddressWidth-1:0] info_rd_address;
  info_t                           info_wr_data;
  info_t    [       InfoBanks-1:0] info_rd_data;
  info_t                           info_read;
  trk_idx_t                        err_b_idx;

  assign info_wr_address = alloc_idx_in[InfoAddressWidth-1:0];
  assign info_rd_address = err_a_idx[InfoAddressWidth-1:0];
  assign info_wr_data.stream = alloc_stream_in;
  assign info_wr_data.line_addr = alloc_line_in;

  for (genvar bank = 0; bank < InfoBanks; bank++) begin : gen_info_bank
    logic bank_write;

    if (InfoBanks > 1) begin : gen_select
      assign bank_write = alloc_valid_in && (32'(alloc_idx_in >> InfoAddressWidth) == bank);
    end else begin : gen_single
      assign bank_write = alloc_valid_in;
    end

    rim_ram_1r1w #(
        .Width    (InfoWidth),
        .Depth    (InfoBankDepth),
        .UseMacros(UseMacros)
    ) u_info_ram (
        .clk          (clk),
        .wr_enable_in (bank_write),
        .wr_address_in(info_wr_address),
        .wr_data_in   (info_wr_data),
        .wr_mask_in   ('1),
        .rd_enable_in (err_a_valid),
        .rd_address_in(info_rd_address),
        .rd_data_out  (info_rd_data[bank])
    );
  end

  if (InfoBanks > 1) begin : gen_info_pick
    assign info_read = info_rd_data[err_b_idx>>InfoAddressWidth];
  end else begin : gen_info_single
    assign info_read = info_rd_data[0];
  end

  // Error pipeline, second stage
  logic      err_b_valid;
  err_code_e err_b_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_b_valid <= 1'b0;
      err_b_idx   <= '0;
      err_b_code  <= ERR_NONE;
    end else if (err_a_valid || err_b_valid) begin
      err_b_valid <= err_a_valid;
      err_b_idx   <= err_a_idx;
      err_b_code  <= err_a_code;
    end
  end

  // A late response belongs to a past piece, so it carries no line or stream.
  always_comb begin
    trk_ras_error.valid = err_b_valid;
    trk_ras_error.code  = err_b_code;
    trk_ras_error.idx   = err_b_idx;
    if (err_b_code == ERR_LATE_RESPONSE) begin
      trk_ras_error.stream = '0;
      trk_ras_error.line_addr = '0;
    end else begin
      trk_ras_error.stream = info_read.stream;
      trk_ras_error.line_addr = info_read.line_addr;
    end
  end

endmodule
