// Stream ordering and write responses

module rim_order
  import rim_pkg::*;
  import rim_order_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write burst records
    input  logic         axi_order_burst_valid,
    output logic         order_axi_burst_ready,
    output wr_burst_id_t order_axi_burst_id,
    input  wr_burst_t    axi_order_burst,
    input  logic         axi_order_burst_cut_valid,
    input  wr_burst_id_t axi_order_burst_cut_id,
    input  piece_count_t axi_order_burst_cut_pieces,
    input  logic         axi_order_burst_wlast_valid,
    input  wr_burst_id_t axi_order_burst_wlast_id,

    // Allocation broadcast
    input logic   trk_alloc_valid,
    input alloc_t trk_alloc,

    // Tracker readiness, grants and events
    input  trk_vec_t           trk_order_commit_ready,
    input  trk_vec_t           trk_order_start_ready,
    output order_grant_t [1:0] order_trk_grant,
    input  trk_event_t         trk_order_done,
    input  trk_event_t         trk_order_fail,
    output trk_vec_t           order_trk_unlisted_pulse,
    output stream_vec_t        order_trk_stream_busy,

    // B channel
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    output axi_id_t                 s_axi_bid,
    output logic    [RespWidth-1:0] s_axi_bresp,

    // Fences
    output stream_vec_t order_ras_fenced,
    input  stream_vec_t ras_order_fence_clear,
    input  stream_vec_t ras_order_fence_set,

    // Link reset
    input logic link_reset
);

  // Join stage
  // Allocations are registered first, so the list and pair searches start
  // from flops rather than behind the line-address CAM of the allocation.
  join_entry_t join_q;
  join_data_t  join_data_q;
  logic        join_valid_q;
  logic        alloc_listed;

  assign alloc_listed = trk_alloc_valid && !((trk_alloc.kind == KIND_READ) && trk_alloc.released);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_valid_q <= 1'b0;
    end else begin
      join_valid_q <= trk_alloc_valid && !link_reset;
    end
  end

  always_ff @(posedge clk) begin
    if (trk_alloc_valid) begin
      join_data_q.listed <= alloc_listed;
      join_data_q.idx <= trk_alloc.idx;
      join_data_q.stream <= trk_alloc.stream;
      join_data_q.id <= trk_alloc.id;
      join_data_q.kind <= trk_alloc.kind;
      join_data_q.order_class <= trk_alloc.order_class;
      join_data_q.burst <= trk_alloc.wr_burst;
    end
  end

  always_comb begin
    join_q.valid = join_valid_q;
    join_q.listed = join_data_q.listed;
    join_q.idx = join_data_q.idx;
    join_q.stream = join_data_q.stream;
    join_q.id = join_data_q.id;
    join_q.kind = join_data_q.kind;
    join_q.order_class = join_data_q.order_class;
    join_q.burst = join_data_q.burst;
  end

  // Unused input fields
  line_addr_t   alloc_line_unused;
  rd_burst_id_t alloc_rd_burst_unused;
  piece_index_t alloc_piece_unused;
  logic         alloc_chained_unused;
  logic         alloc_returns_unused;
  logic         fail_error_unused;

  assign alloc_line_unused = trk_alloc.line_addr;
  assign alloc_rd_burst_unused = trk_alloc.rd_burst;
  assign alloc_piece_unused = trk_alloc.piece;
  assign alloc_chained_unused = trk_alloc.chained;
  assign alloc_returns_unused = trk_alloc.returns_data;
  assign fail_error_unused = trk_order_fail.error;

  // Fence state
  // A failure sets the fence of its stream at once. The entries behind the
  // failed one are marked in the next cycle, and that stream's window and all
  // ID-ordered grants wait for that one cycle.
  stream_vec_t                        fence_q;
  stream_vec_t                        fence_next;
  stream_vec_t                        fence_set;
  fence_event_t [FenceEventCount-1:0] fence_event_q;
  fence_event_t [FenceEventCount-1:0] fence_event_d;
  entry_info_t                        done_info;
  entry_info_t                        fail_info;
  logic                               done_fence;
  logic                               fail_fence;

  assign fail_fence = trk_order_fail.valid && !link_reset;
  assign done_fence = trk_order_done.valid && trk_order_done.error && !link_reset;

  // Fence at the link reset every stream with an unfinished write or atomic,
  // because the reset fails it, and every stream that lost a committed line
  stream_vec_t reset_fence;

  always_comb begin
    fence_set = ras_order_fence_set;
    if (link_reset) begin
      fence_set = fence_set | reset_fence;
    end
    if (fail_fence) begin
      fence_set[fail_info.stream] = 1'b1;
    end
    if (done_fence) begin
      fence_set[done_info.stream] = 1'b1;
    end
    fence_next = (fence_q & ~ras_order_fence_clear) | fence_set;

    fence_event_d[0].valid = fail_fence;
    fence_event_d[0].stream = fail_info.stream;
    fence_event_d[0].arrival = fail_info.arrival;
    fence_event_d[0].unlisted = !fail_info.listed;
    fence_event_d[1].valid = done_fence;
    fence_event_d[1].stream = done_info.stream;
    fence_event_d[1].arrival = done_info.arrival;
    fence_event_d[1].unlisted = !done_info.listed;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_q <= '0;
      fence_event_q <= '0;
    end else begin
      fence_q <= fence_next;
      fence_event_q <= fence_event_d;
    end
  end

  // Hold the vector grants while a stream is being marked
  logic vector_hold;

  always_comb begin
    vector_hold = 1'b0;
    for (int unsigned event_index = 0; event_index < FenceEventCount; event_index++) begin
      vector_hold |= fence_event_q[event_index].valid;
    end
  end

  // Mark a joining entry of a fenced stream
  logic join_mark;

  assign join_mark = join_q.listed && (join_q.kind == KIND_READ ||
      join_q.order_class != ORDER_RELAXED) && fence_q[join_q.stream] &&
      !ras_order_fence_clear[join_q.stream];

  // Stream lists
  logic                           single_slot_q;
  entry_code_e  [NumTrackers-1:0] trk_code;
  stream_t      [NumTrackers-1:0] trk_stream;
  arrival_t                       join_arrival;
  trk_vec_t     [  SlotCount-1:0] window_pick;
  slot_action_t [  SlotCount-1:0] window_slot;
  trk_vec_t                       window_open;
  stream_vec_t                    stream_occupied_next;

  rim_order_streams u_streams (
      .clk                 (clk),
      .rst_n               (rst_n),
      .link_reset          (link_reset),
      .trk_code            (trk_code),
      .trk_stream          (trk_stream),
      .fence_event_next    (fence_event_d),
      .single_slot         (single_slot_q),
      .join_valid          (join_q.valid && join_q.listed),
      .join_idx            (join_q.idx),
      .join_stream         (join_q.stream),
      .join_arrival        (join_arrival),
      .window_pick         (window_pick),
      .window_slot         (window_slot),
      .window_open         (window_open),
      .stream_occupied_next(stream_occupied_next)
  );

  // Merge the window and vector grants
  // Window actions come first, and a vector pick fills a free slot. The
  // vector picks leave out the heads that the window may pick, so the two
  // never name one entry. A vector pick that found no slot leaves the window
  // a single slot in the next cycle, so relaxed and ID-ordered grants get at
  // least every other second slot. The picks reach the tracker flags as
  // vectors and are encoded only for the grant register and the events.
  slot_action_t [SlotCount-1:0] vector_slot;
  trk_vec_t     [SlotCount-1:0] vector_choice;
  slot_action_t [SlotCount-1:0] final_slot;
  logic         [SlotCount-1:0] vector_used;
  trk_vec_t                     final_window_pick;
  trk_vec_t                     final_vector_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_slot_q <= 1'b0;
    end else begin
      single_slot_q <= vector_slot[0].valid && !(|vector_used) && !link_reset;
    end
  end

  always_comb begin
    final_slot  = window_slot;
    vector_used = '0;
    if (link_reset) begin
      final_slot = '0;
    end else if (!window_slot[0].valid) begin
      final_slot  = vector_slot;
      vector_used = {vector_slot[1].valid, vector_slot[0].valid};
    end else if (!window_slot[1].valid && vector_slot[0].valid) begin
      final_slot[1]  = vector_slot[0];
      vector_used[0] = 1'b1;
    end

    final_window_pick = (window_pick[0] | window_pick[1]) & {NumTrackers{!link_reset}};
    final_vector_pick = (vector_choice[0] & {NumTrackers{vector_used[0]}}) |
        (vector_choice[1] & {NumTrackers{vector_used[1]}});
  end

  // Grant register
  // rim_trk takes a grant one cycle after its pick, from this register. The
  // tracker flags change at the pick, so no tracker is picked twice.
  order_grant_t [SlotCount-1:0] grant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else if (link_reset) begin
      grant_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SlotCount; slot++) begin
        grant_q[slot].valid <= final_slot[slot].valid && final_slot[slot].grant;
        grant_q[slot].idx   <= final_slot[slot].idx;
        grant_q[slot].kind  <= final_slot[slot].kind;
      end
    end
  end

  assign order_trk_grant = grant_q;

  // Per-tracker state
  trk_ref_t done_ref;
  trk_ref_t fail_ref;

  assign done_ref.valid = trk_order_done.valid;
  assign done_ref.idx   = trk_order_done.idx;
  assign fail_ref.valid = trk_order_fail.valid;
  assign fail_ref.idx   = trk_order_fail.idx;

  trk_idx_t     [RecordEventCount-1:0] record_idx;
  wr_burst_id_t [RecordEventCount-1:0] record_burst;
  logic         [RecordEventCount-1:0] record_read;

  rim_order_trackers u_trackers (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .link_reset              (link_reset),
      .trk_order_commit_ready  (trk_order_commit_ready),
      .trk_order_start_ready   (trk_order_start_ready),
      .join_entry              (join_q),
      .join_arrival            (join_arrival),
      .join_mark               (join_mark),
      .final_slot              (final_slot),
      .window_pick             (final_window_pick),
      .vector_pick             (final_vector_pick),
      .window_open             (window_open),
      .done_ref                (done_ref),
      .fail_ref                (fail_ref),
      .fence_event             (fence_event_q),
      .fence_clear             (ras_order_fence_clear),
      .vector_hold             (vector_hold),
      .vector_used             (vector_used),
      .trk_code                (trk_code),
      .trk_stream              (trk_stream),
      .vector_slot             (vector_slot),
      .vector_choice           (vector_choice),
      .order_trk_unlisted_pulse(order_trk_unlisted_pulse),
      .done_info               (done_info),
      .fail_info               (fail_info),
      .record_idx              (record_idx),
      .record_burst            (record_burst),
      .record_read             (record_read),
      .reset_fence             (reset_fence)
  );

  // Resolutions, first stage
  // A piece resolves by a commit or fail grant, by its done report or by a
  // fail report. Reports for an entry already resolved are dropped here.
  resolve_event_t [RecordEventCount-1:0] resolve_d;
  resolve_event_t [RecordEventCount-1:0] resolve_q;

  always_comb begin
    for (int unsigned slot = 0; slot < SlotCount; slot++) begin
      resolve_d[slot].valid = final_slot[slot].valid && final_slot[slot].grant &&
          ((final_slot[slot].kind == GRANT_COMMIT) || (final_slot[slot].kind == GRANT_FAIL));
      resolve_d[slot].idx = final_slot[slot].idx;
      resolve_d[slot].failed = (final_slot[slot].kind == GRANT_FAIL);
    end
    resolve_d[2].valid = trk_order_done.valid && !done_info.resolved && !link_reset;
    resolve_d[2].idx = trk_order_done.idx;
    resolve_d[2].failed = trk_order_done.error;
    resolve_d[3].valid = trk_order_fail.valid && !fail_info.resolved && !link_reset;
    resolve_d[3].idx = trk_order_fail.idx;
    resolve_d[3].failed = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_q <= '0;
    end else if (link_reset) begin
      resolve_q <= '0;
    end else begin
      resolve_q <= resolve_d;
    end
  end

  // Resolutions, second stage
  // A fail report for an entry that a grant or a done report resolved in the
  // same cycle is dropped, and reads carry no burst record.
  record_event_t [RecordEventCount-1:0] record_event;

  always_comb begin
    logic [RecordEventCount-1:0] duplicate;
    duplicate = '0;
    for (int unsigned later = 1; later < RecordEventCount; later++) begin
      for (int unsigned earlier = 0; earlier < later; earlier++) begin
        if (resolve_q[earlier].valid && (resolve_q[earlier].idx == resolve_q[later].idx)) begin
          duplicate[later] = 1'b1;
        end
      end
    end
    for (int unsigned event_index = 0; event_index < RecordEventCount; event_index++) begin
      record_idx[event_index] = resolve_q[event_index].idx;
      record_event[event_index].valid = resolve_q[event_index].valid && !duplicate[event_index] &&
          !record_read[event_index] && !link_reset;
      record_event[event_index].record = record_burst[event_index];
      record_event[event_index].failed = resolve_q[event_index].failed;
    end
  end

  // Burst records and B
  rim_order_bursts u_bursts (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .link_reset                 (link_reset),
      .axi_order_burst_valid      (axi_order_burst_valid),
      .order_axi_burst_ready      (order_axi_burst_ready),
      .order_axi_burst_id         (order_axi_burst_id),
      .axi_order_burst            (axi_order_burst),
      .axi_order_burst_cut_valid  (axi_order_burst_cut_valid),
      .axi_order_burst_cut_id     (axi_order_burst_cut_id),
      .axi_order_burst_cut_pieces (axi_order_burst_cut_pieces),
      .axi_order_burst_wlast_valid(axi_order_burst_wlast_valid),
      .axi_order_burst_wlast_id   (axi_order_burst_wlast_id),
      .record_event               (record_event),
      .s_axi_bvalid               (s_axi_bvalid),
      .s_axi_bready               (s_axi_bready),
      .s_axi_bid                  (s_axi_bid),
      .s_axi_bresp                (s_axi_bresp)
  );

  // Busy flags
  // A stream is busy while any entry of it is listed or about to join, or
  // while it is fenced. A listed read counts too, so that a read released at
  // allocation is later than every listed entry of its stream. A flag drops
  // one cycle late, because rim_trk takes the grant of the last entry one
  // cycle after its pick, and rises at once.
  stream_vec_t busy_q;
  stream_vec_t busy_late_q;
  stream_vec_t busy_next;

  always_comb begin
    busy_next = stream_occupied_next | fence_next;
    if (alloc_listed && !link_reset) begin
      busy_next[trk_alloc.stream] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      busy_late_q <= '0;
    end else begin
      busy_q <= busy_next;
      busy_late_q <= busy_q;
    end
  end

  assign order_trk_stream_busy = busy_q | busy_late_q;
  assign order_ras_fenced = fence_q;

endmodule
