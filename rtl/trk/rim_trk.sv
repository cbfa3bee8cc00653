// Tracker unit

module rim_trk
  import rim_pkg::*;
  import rim_trk_pkg::*;
#(
    parameter bit UseMacros = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Pieces from intake
    input  logic      axi_trk_wr_valid,
    output logic      trk_axi_wr_ready,
    input  wr_piece_t axi_trk_wr_piece,
    input  logic      axi_trk_rd_valid,
    output logic      trk_axi_rd_ready,
    input  rd_piece_t axi_trk_rd_piece,

    // Allocation broadcast
    output logic     trk_alloc_valid,
    output alloc_t   trk_alloc,
    output trk_vec_t trk_free_pulse,

    // Piece write into the row
    input  logic     lbuf_trk_wpiece_ready,
    output trk_ref_t trk_lbuf_wpiece,

    // Line CAM allocation port
    output logic       trk_snp_lookup_valid,
    output line_addr_t trk_snp_lookup_line,
    input  logic       snp_trk_lookup_hit,
    input  trk_idx_t   snp_trk_lookup_tail,
    output trk_vec_t   trk_snp_chained,

    // Snoop decisions
    // The snoop's home and identifier travel on in rim_snp, not here.
    input  trk_vec_t        snp_trk_snoop_lock,
    /* verilator lint_off UNUSEDSIGNAL */
    input  snoop_hit_t      snp_trk_snoop,
    /* verilator lint_on UNUSEDSIGNAL */
    output snoop_decision_t trk_snp_decision,
    input  trk_ref_t        snp_trk_supply_done,
    input  trk_vec_t        snp_trk_escalate,

    // Ordering
    output trk_vec_t           trk_order_commit_ready,
    output trk_vec_t           trk_order_start_ready,
    input  order_grant_t [1:0] order_trk_grant,
    output trk_event_t         trk_order_done,
    output trk_event_t         trk_order_fail,
    input  trk_vec_t           order_trk_unlisted_pulse,
    input  stream_vec_t        order_trk_stream_busy,

    // Requests
    output trk_vec_t                      trk_req_want,
    output req_opcode_e [NumTrackers-1:0] trk_req_opcode,
    output trk_vec_t                      trk_req_priority,
    output trk_vec_t                      trk_req_retry_wait,
    output gen_t        [NumTrackers-1:0] trk_req_gen,
    input  trk_ref_t    [            1:0] req_trk_sent,
    output trk_ref_t    [            1:0] trk_req_retry,

    // Responses from the mesh
    input  rsp_msg_t  [1:0] link_trk_rsp,
    input  logic            link_rx_dat_valid,
    // The data, mask and poison of the line go to rim_lbuf and rim_rd.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dat_line_t       link_rx_dat_line,
    /* verilator lint_on UNUSEDSIGNAL */
    output rsp_msg_t        trk_link_comp_ack,
    input  logic            link_trk_comp_ack_ready,
    output logic            trk_link_protocol_error,

    // Fabric data commands and row writes
    output fill_cmd_t                   trk_lbuf_fill,
    output rd_data_cmd_t                trk_rd_data,
    input  trk_ref_t     [NumBanks-1:0] lbuf_trk_fill_done,

    // Write-back and WritePtl data
    output lbuf_dat_read_t trk_lbuf_wb,
    input  logic           lbuf_trk_wb_ready,

    // Write-back data taken by the link
    // Only the tag in the header is read.
    input logic        lbuf_link_wb_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input dat_header_t lbuf_link_wb_header,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        link_lbuf_wb_ready,

    // Atomics
    output trk_ref_t trk_atom_start,
    output trk_ref_t trk_atom_cancel,
    input  trk_ref_t atom_trk_written,

    // Read return
    input trk_ref_t rd_trk_done,

    // Link drain and reset
    input  logic link_drain,
    input  logic link_reset,
    output logic trk_link_idle,
    output logic trk_link_lost_pending,

    // Registers and errors
    input  timeout_base_t ras_trk_timeout_base,
    output trk_count_t    trk_ras_parked_count,
    output err_event_t    trk_ras_error
);

  // Completion timer tick
  // One shared prescaler divides the clock by ras_trk_timeout_base, so each
  // tracker needs only a two-bit count of ticks.
  timeout_base_t prescale_q;
  logic          tick_q;
  logic          prescale_enable;

  // Stop the prescaler once it has settled with the timeouts off
  assign prescale_enable = (ras_trk_timeout_base != '0) || (prescale_q != '0) || tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q <= '0;
      tick_q <= 1'b0;
    end else if (prescale_enable) begin
      if (ras_trk_timeout_base == '0) begin
        prescale_q <= '0;
        tick_q <= 1'b0;
      end else if (prescale_q >= (ras_trk_timeout_base - 1'b1)) begin
        prescale_q <= '0;
        tick_q <= 1'b1;
      end else begin
        prescale_q <= prescale_q + 1'b1;
        tick_q <= 1'b0;
      end
    end
  end

  // Event decode
  trk_vec_t       alloc_hit;
  trk_vec_t [1:0] grant_hit;
  trk_vec_t       sent_hit;
  trk_vec_t       snoop_hit;
  trk_vec_t       supply_done_hit;
  trk_vec_t       fill_done_hit;
  trk_vec_t       written_hit;
  trk_vec_t       rd_done_hit;

  always_comb begin
    trk_ref_t alloc_ref;
    trk_ref_t snoop_ref;
    alloc_ref.valid = trk_alloc_valid;
    alloc_ref.idx = trk_alloc.idx;
    snoop_ref.valid = snp_trk_snoop.valid;
    snoop_ref.idx = snp_trk_snoop.idx;
    alloc_hit = decode_ref(alloc_ref);
    for (int unsigned slot = 0; slot < 2; slot++) begin
      trk_ref_t grant_ref;
      grant_ref.valid = order_trk_grant[slot].valid;
      grant_ref.idx   = order_trk_grant[slot].idx;
      grant_hit[slot] = decode_ref(grant_ref);
    end
    sent_hit = decode_ref(req_trk_sent[0]) | decode_ref(req_trk_sent[1]);
    snoop_hit = decode_ref(snoop_ref);
    supply_done_hit = decode_ref(snp_trk_supply_done);
    fill_done_hit = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      fill_done_hit = fill_done_hit | decode_ref(lbuf_trk_fill_done[bank]);
    end
    written_hit = decode_ref(atom_trk_written);
    rd_done_hit = decode_ref(rd_trk_done);
  end

  // Allocation and free list
  trk_vec_t wb_leaving_q;
  trk_vec_t free_ready;
  home_t    alloc_home;
  trk_vec_t free_request;
  trk_vec_t park;
  trk_vec_t unpark;
  trk_vec_t read_vec;
  trk_vec_t free_grant;
  trk_ref_t free_event;
  trk_ref_t free_event_last;

  rim_trk_alloc u_alloc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .axi_trk_wr_valid     (axi_trk_wr_valid),
      .trk_axi_wr_ready     (trk_axi_wr_ready),
      .axi_trk_wr_piece     (axi_trk_wr_piece),
      .axi_trk_rd_valid     (axi_trk_rd_valid),
      .trk_axi_rd_ready     (trk_axi_rd_ready),
      .axi_trk_rd_piece     (axi_trk_rd_piece),
      .lbuf_trk_wpiece_ready(lbuf_trk_wpiece_ready),
      .trk_lbuf_wpiece      (trk_lbuf_wpiece),
      .trk_snp_lookup_valid (trk_snp_lookup_valid),
      .trk_snp_lookup_line  (trk_snp_lookup_line),
      .snp_trk_lookup_hit   (snp_trk_lookup_hit),
      .order_trk_stream_busy(order_trk_stream_busy),
      .trk_alloc_valid      (trk_alloc_valid),
      .trk_alloc            (trk_alloc),
      .alloc_home_out       (alloc_home),
      .free_request_in      (free_ready),
      .park_in              (park),
      .unpark_in            (unpark),
      .read_in              (read_vec),
      .free_grant_out       (free_grant),
      .trk_free_pulse       (trk_free_pulse),
      .free_event_out       (free_event),
      .free_event_last_out  (free_event_last),
      .link_reset           (link_reset)
  );

  // Response decode
  trk_vec_t     [1:0] rsp_hit;
  rsp_opcode_e  [1:0] rsp_opcode;
  resp_err_e    [1:0] rsp_err;
  gen_t         [1:0] rsp_gen;
  home_t        [1:0] rsp_home;
  trk_vec_t           dat_hit;
  gen_t               dat_gen;
  resp_err_e          dat_err;
  home_t              dat_home;
  rsp_answer_t  [1:0] rsp_answer  [NumTrackers];
  dat_answer_t        dat_answer  [NumTrackers];
  dat_check_t         dat_check   [NumTrackers];
  rd_data_cmd_t       dat_rd;
  logic         [1:0] late_events;
  trk_idx_t           late_idx;

  rim_trk_rsp u_rsp (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .link_reset             (link_reset),
      .link_trk_rsp           (link_trk_rsp),
      .link_rx_dat_valid      (link_rx_dat_valid),
      .link_rx_dat_opcode     (link_rx_dat_line.header.opcode),
      .link_rx_dat_err        (link_rx_dat_line.header.err),
      .link_rx_dat_txn_id     (link_rx_dat_line.header.txn_id),
      .link_rx_dat_home       (link_rx_dat_line.header.home),
      .rsp_hit_out            (rsp_hit),
      .rsp_opcode_out         (rsp_opcode),
      .rsp_err_out            (rsp_err),
      .rsp_gen_out            (rsp_gen),
      .rsp_home_out           (rsp_home),
      .dat_hit_out            (dat_hit),
      .dat_gen_out            (dat_gen),
      .dat_err_out            (dat_err),
      .dat_home_out           (dat_home),
      .rsp_answer_in          (rsp_answer),
      .dat_answer_in          (dat_answer),
      .dat_check_in           (dat_check),
      .trk_lbuf_fill          (trk_lbuf_fill),
      .dat_rd_out             (dat_rd),
      .trk_req_retry          (trk_req_retry),
      .late_events_out        (late_events),
      .late_idx_out           (late_idx),
      .trk_link_protocol_error(trk_link_protocol_error)
  );

  // Tracker array
  entry_event_t  entry_event   [NumTrackers];
  entry_shared_t entry_shared;
  entry_t        entry         [NumTrackers];
  entry_answer_t entry_answer  [NumTrackers];
  trk_vec_t      busy;
  trk_vec_t      start_request;
  ack_request_t  ack_request   [NumTrackers];
  wb_request_t   wb_request    [NumTrackers];
  trk_vec_t      ack_load;
  trk_vec_t      ack_accept;
  trk_vec_t      wb_load;
  trk_vec_t      wb_accept;
  trk_vec_t      done_load;
  trk_vec_t      fail_load;
  trk_vec_t      rdrep_load;
  trk_vec_t      err_load;
  trk_vec_t      start_load;

  // Events of each tracker
  always_comb begin
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      entry_event[index].alloc = alloc_hit[index];
      entry_event[index].free_grant = free_grant[index];
      entry_event[index].grant_hit = {grant_hit[1][index], grant_hit[0][index]};
      entry_event[index].unlisted = order_trk_unlisted_pulse[index];
      entry_event[index].sent = sent_hit[index];
      entry_event[index].escalate = snp_trk_escalate[index];
      entry_event[index].rsp_hit = {rsp_hit[1][index], rsp_hit[0][index]};
      entry_event[index].dat_hit = dat_hit[index];
      entry_event[index].fill_done = fill_done_hit[index];
      entry_event[index].snoop = snoop_hit[index];
      entry_event[index].supply_done = supply_done_hit[index];
      entry_event[index].written = written_hit[index];
      entry_event[index].rd_done = rd_done_hit[index];
      entry_event[index].ack_load = ack_load[index];
      entry_event[index].ack_accept = ack_accept[index];
      entry_event[index].wb_load = wb_load[index];
      entry_event[index].wb_accept = wb_accept[index];
      entry_event[index].wb_leaving = wb_leaving_q[index];
      entry_event[index].done_load = done_load[index];
      entry_event[index].fail_load = fail_load[index];
      entry_event[index].rdrep_load = rdrep_load[index];
      entry_event[index].err_load = err_load[index];
      entry_event[index].start_load = start_load[index];
    end
  end

  // Inputs shared by every tracker
  always_comb begin
    entry_shared.alloc_kind = trk_alloc.kind;
    entry_shared.alloc_chained = trk_alloc.chained;
    entry_shared.alloc_released = trk_alloc.released;
    entry_shared.alloc_tail = snp_trk_lookup_tail;
    entry_shared.alloc_home = alloc_home;
    entry_shared.free_event = free_event;
    entry_shared.free_event_last = free_event_last;
    entry_shared.grant = order_trk_grant;
    entry_shared.rsp_opcode = rsp_opcode;
    entry_shared.rsp_err = rsp_err;
    entry_shared.rsp_gen = rsp_gen;
    entry_shared.rsp_home = rsp_home;
    entry_shared.dat_gen = dat_gen;
    entry_shared.dat_err = dat_err;
    entry_shared.dat_home = dat_home;
    entry_shared.tick = tick_q;
    entry_shared.drain = link_drain;
    entry_shared.reset = link_reset;
  end

  rim_trk_array u_array (
      .clk              (clk),
      .rst_n            (rst_n),
      .event_in         (entry_event),
      .shared_in        (entry_shared),
      .snoop_hit_in     (snoop_hit),
      .snoop_lock_in    (snp_trk_snoop_lock),
      .entry_out        (entry),
      .answer_out       (entry_answer),
      .busy_out         (busy),
      .free_request_out (free_request),
      .park_out         (park),
      .unpark_out       (unpark),
      .ack_out          (ack_request),
      .wb_out           (wb_request),
      .start_request_out(start_request)
  );

  // Pack the tracker outputs
  // A link reset clears every tracker at the end of its cycle, so a done or
  // fail report picked in that cycle would reach rim_order one cycle late for
  // a piece that the reset has already answered. Hold both requests off.
  trk_vec_t done_request;
  trk_vec_t done_error;
  trk_vec_t fail_request;
  trk_vec_t rdrep_request;
  trk_vec_t err_request;
  err_code_e err_code[NumTrackers];

  always_comb begin
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      read_vec[index] = (entry[index].kind == KIND_READ);
      trk_snp_chained[index] = entry[index].chained;
      trk_req_want[index] = entry[index].want;
      trk_req_opcode[index] = entry[index].opcode;
      trk_req_priority[index] = entry[index].reacquire;
      trk_req_retry_wait[index] = entry[index].retry_wait;
      trk_req_gen[index] = entry[index].gen;
      trk_order_commit_ready[index] = entry[index].commit_ready;
      trk_order_start_ready[index] = entry[index].start_ready;
      done_request[index] = entry[index].done_pending && !link_reset;
      done_error[index] = entry[index].done_error;
      fail_request[index] = entry[index].fail_pending && !link_reset;
      rdrep_request[index] = entry[index].rdrep_pending;
      err_request[index] = entry[index].err_pending;
      err_code[index] = entry[index].err_code;
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      rsp_answer[index] = entry_answer[index].rsp;
      dat_answer[index] = entry_answer[index].dat;
      dat_check[index]  = entry_answer[index].dat_check;
    end
  end

  // Event selection
  rim_trk_select #(
      .UseMacros(UseMacros)
  ) u_select (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ack_request_in         (ack_request),
      .ack_load_out           (ack_load),
      .ack_accept_out         (ack_accept),
      .trk_link_comp_ack      (trk_link_comp_ack),
      .link_trk_comp_ack_ready(link_trk_comp_ack_ready),
      .wb_request_in          (wb_request),
      .wb_load_out            (wb_load),
      .wb_accept_out          (wb_accept),
      .trk_lbuf_wb            (trk_lbuf_wb),
      .lbuf_trk_wb_ready      (lbuf_trk_wb_ready),
      .done_request_in        (done_request),
      .done_error_in          (done_error),
      .done_load_out          (done_load),
      .trk_order_done         (trk_order_done),
      .fail_request_in        (fail_request),
      .fail_load_out          (fail_load),
      .trk_order_fail         (trk_order_fail),
      .rdrep_request_in       (rdrep_request),
      .rdrep_load_out         (rdrep_load),
      .dat_rd_in              (dat_rd),
      .trk_rd_data            (trk_rd_data),
      .start_request_in       (start_request),
      .start_load_out         (start_load),
      .trk_atom_start         (trk_atom_start),
      .err_request_in         (err_request),
      .err_code_in            (err_code),
      .err_load_out           (err_load),
      .late_events_in         (late_events),
      .late_idx_in            (late_idx),
      .alloc_valid_in         (trk_alloc_valid),
      .alloc_idx_in           (trk_alloc.idx),
      .alloc_line_in          (trk_alloc.line_addr),
      .alloc_stream_in        (trk_alloc.stream),
      .trk_ras_error          (trk_ras_error)
  );

  // Write-back data still in the line buffer
  // A tracker whose data rim_lbuf has accepted is held out of the free list
  // until the link takes that data. Freed earlier, it would let the next
  // tracker on its line send a request that reaches the home ahead of the
  // data, most of all in the Small build, where a line takes two DAT flits.
  tag_t     wb_sent_tag;
  trk_vec_t wb_sent;

  assign wb_sent_tag = tag_of(lbuf_link_wb_header.txn_id);

  // Match the data's whole tag, because late data of an older generation
  // can leave ahead of the current data of the same tracker.
  always_comb begin
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      wb_sent[index] = lbuf_link_wb_valid && link_lbuf_wb_ready &&
          (wb_sent_tag.idx == trk_idx_t'(index)) && (wb_sent_tag.gen == entry[index].gen);
    end
  end

  logic wb_leaving_enable;

  // Update the flags only when rim_lbuf accepts data or the link takes some
  assign wb_leaving_enable = (wb_accept != '0) || (lbuf_link_wb_valid && link_lbuf_wb_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_leaving_q <= '0;
    end else if (link_reset) begin
      wb_leaving_q <= '0;
    end else if (wb_leaving_enable) begin
      wb_leaving_q <= (wb_leaving_q | wb_accept) & ~wb_sent;
    end
  end

  assign free_ready = free_request & ~wb_leaving_q;

  // Snoop decision stage
  // The trackers decide in the cycle of the snoop, seeing that cycle's order
  // grants, and the decision leaves registered one cycle later.
  snoop_answer_t snoop_pick;

  always_comb begin
    snoop_pick = '0;
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      snoop_pick = snoop_pick | entry_answer[index].snoop;
    end
  end

  // Load the decision with each snoop and once more to clear it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_snp_decision <= '0;
    end else if (snp_trk_snoop.valid || trk_snp_decision.valid) begin
      trk_snp_decision.valid <= snp_trk_snoop.valid;
      trk_snp_decision.idx <= snp_trk_snoop.idx;
      trk_snp_decision.result <= snoop_pick.result;
    end
  end

  // Cancel the ALU in the snoop cycle
  assign trk_atom_cancel.valid = snp_trk_snoop.valid && snoop_pick.cancel;
  assign trk_atom_cancel.idx   = snp_trk_snoop.idx;

  // Link idle
  // WriteBack data that rim_lbuf still holds keeps the link busy, so that a
  // drain never takes the link down in front of it.
  logic idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= (busy == '0) && !trk_link_comp_ack.valid && !trk_lbuf_wb.valid &&
          (wb_leaving_q == '0);
    end
  end

  // Lost lines still to be reported
  // The link stays down after a reset until they are out, so that their
  // streams are fenced before new requests arrive. The flag stays up until
  // the last report has left the two error stages of the selector.
  localparam int unsigned LostReportStages = 3;

  trk_vec_t lost_report;
  logic [1:0] lost_hold_q;

  always_comb begin
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      lost_report[index] = entry[index].err_pending && (entry[index].err_code == ERR_LOST_LINE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_hold_q <= '0;
    end else if (lost_report != '0) begin
      lost_hold_q <= 2'(LostReportStages);
    end else if (lost_hold_q != '0) begin
      lost_hold_q <= lost_hold_q - 1'b1;
    end
  end

  assign trk_link_lost_pending = (lost_hold_q != '0);

  assign trk_link_idle = idle_q;

  // Parked tracker count
  // The count only feeds a status register and a threshold, so it is summed
  // over two register stages, sixteen trackers per group in the first.
  localparam int unsigned ParkGroupTrackers = 16;
  localparam int unsigned NumParkGroups = NumTrackers / ParkGroupTrackers;
  localparam int unsigned ParkGroupCountWidth = $clog2(ParkGroupTrackers + 1);

  if ((NumTrackers % ParkGroupTrackers) != 0) begin : g_park_group_check
    $error("NumTrackers must be a multiple of ParkGroupTrackers");
  end

  typedef logic [ParkGroupCountWidth-1:0] park_group_count_t;

  park_group_count_t [NumParkGroups-1:0] park_group_count_q;

  // Count a group only while it has parked trackers or a count to clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_group_count_q <= '0;
    end else begin
      for (int unsigned group = 0; group < NumParkGroups; group++) begin
        park_group_count_t                         count;
        logic              [ParkGroupTrackers-1:0] parked;
        count = '0;
        for (int unsigned member = 0; member < ParkGroupTrackers; member++) begin
          parked[member] = entry[group*ParkGroupTrackers+member].parked;
          count = count + park_group_count_t'(parked[member]);
        end
        if ((parked != '0) || (park_group_count_q[group] != '0)) begin
          park_group_count_q[group] <= count;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_ras_parked_count <= '0;
    end else if ((park_group_count_q != '0) || (trk_ras_parked_count != '0)) begin
      trk_count_t total;
      total = '0;
      for (int unsigned group = 0; group < NumParkGroups; group++) begin
        total = total + trk_count_t'(park_group_count_q[group]);
      end
      trk_ras_parked_count <= total;
    end
  end

endmodule
