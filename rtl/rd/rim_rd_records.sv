// Read burst records

module rim_rd_records
  import rim_pkg::*;
  import rim_rd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Record allocation
    input  logic         axi_rd_burst_valid,
    output logic         rd_axi_burst_ready,
    output rd_burst_id_t rd_axi_burst_id,
    input  rd_burst_t    axi_rd_burst,

    // Shape of a record for a piece allocation
    input  rd_burst_id_t shape_rec_in,
    output rd_shape_t    shape_out,
    output logic         shape_active_out,
    output rd_burst_id_t shape_prev_out,

    // Record becoming the head of its ID this cycle
    output logic         activate_valid_out,
    output rd_burst_id_t activate_rec_out,

    // First piece of a record that waits for its predecessor
    input  logic         succ_head_valid_in,
    input  rd_burst_id_t succ_head_rec_in,
    input  trk_idx_t     succ_head_idx_in,
    output trk_ref_t     activate_trk_out,

    // Records answered from a piece on after a link reset
    input logic         cut_valid_in,
    input rd_burst_id_t cut_rec_in,
    input piece_index_t cut_piece_in,
    input record_vec_t  tail_pending_in,

    // Atomic outcomes
    input logic         atom_arrive_valid_in,
    input rd_burst_id_t atom_arrive_rec_in,
    input logic         atom_fail_valid_in,
    input rd_burst_id_t atom_fail_rec_in,

    // Record visits
    output logic         pick_valid_out,
    output rd_burst_id_t pick_rec_out,
    input  logic         pick_fire_in,
    input  rd_burst_id_t visit_rec_in,
    output rd_shape_t    visit_shape_out,
    output logic         visit_error_out,
    output logic         visit_failed_out,

    // Final visit of a record picked
    input logic         final_valid_in,
    input rd_burst_id_t final_rec_in
);

  // Record state
  record_vec_t  free_q;
  record_vec_t  open_q;
  record_vec_t  error_q;
  record_vec_t  atomic_q;
  record_vec_t  active_q;
  record_vec_t  chain_tail_q;
  record_vec_t  arrived_q;
  record_vec_t  failed_q;
  record_vec_t  succ_valid_q;

  // Record fields
  // Links and fields are read only while their record is open.
  rd_shape_t    shape_q         [NumReadBursts];
  rd_burst_id_t chain_next_q    [NumReadBursts];
  rd_burst_id_t prev_q          [NumReadBursts];
  trk_idx_t     succ_head_q     [NumReadBursts];

  // Offer a free record

  record_vec_t  free_pick;
  logic         free_pick_valid;
  rd_burst_id_t free_pick_id;
  logic         offer_valid_q;
  rd_burst_id_t offer_id_q;
  logic         open_fire;
  logic         offer_load;
  record_vec_t  offer_taken;

  rim_arb_prio #(
      .Width(NumReadBursts)
  ) u_free_pick (
      .request_in     (free_q),
      .grant_out      (free_pick),
      .grant_valid_out(free_pick_valid),
      .grant_index_out(free_pick_id)
  );

  assign open_fire   = axi_rd_burst_valid && offer_valid_q;
  assign offer_load  = !offer_valid_q || open_fire;
  assign offer_taken = free_pick & {NumReadBursts{offer_load}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_id_q    <= '0;
    end else if (offer_load) begin
      offer_valid_q <= free_pick_valid;
      offer_id_q    <= free_pick_id;
    end
  end

  assign rd_axi_burst_ready = offer_valid_q;
  assign rd_axi_burst_id = offer_id_q;

  // Register the accepted record
  // The chain search runs a cycle after the handshake, off the AXI address
  // inputs. A piece of the record is allocated one cycle later at the earliest.
  logic         open_valid_q;
  rd_burst_id_t open_rec_q;
  rd_burst_t    open_burst_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
    end else begin
      open_valid_q <= open_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (open_fire) begin
      open_rec_q   <= offer_id_q;
      open_burst_q <= axi_rd_burst;
    end
  end

  // Completion of a record

  logic         complete_valid_q;
  rd_burst_id_t complete_rec_q;
  logic         complete_more;
  rd_burst_id_t complete_next;

  // Finish the record a cycle after its final visit is picked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_valid_q <= 1'b0;
      complete_rec_q   <= '0;
    end else begin
      complete_valid_q <= final_valid_in;
      if (final_valid_in) begin
        complete_rec_q <= final_rec_in;
      end
    end
  end

  // Atomic records are in no chain, so they never hand on an ID
  assign complete_more = complete_valid_q && !chain_tail_q[complete_rec_q] &&
      !atomic_q[complete_rec_q];
  assign complete_next = chain_next_q[complete_rec_q];

  // Hand the ID to the next record of the chain
  assign activate_valid_out = complete_more;
  assign activate_rec_out = complete_next;
  assign activate_trk_out.valid = complete_more && succ_valid_q[complete_rec_q];
  assign activate_trk_out.idx = succ_head_q[complete_rec_q];

  // Opening a record

  record_vec_t  chain_match;
  record_vec_t  closing;
  logic         open_active;
  rd_burst_id_t match_id;

  // Find the open chain tail of the same ARID
  // Atomic records stay outside the chains, because the R order of an atomic
  // and another transaction with its ID is free.
  always_comb begin
    match_id = '0;
    for (int unsigned record = 0; record < NumReadBursts; record++) begin
      chain_match[record] = open_valid_q && !open_burst_q.atomic && open_q[record] &&
          chain_tail_q[record] && (shape_q[record].id == open_burst_q.id);
      if (chain_match[record]) begin
        match_id = rd_burst_id_t'(record);
      end
    end
  end

  assign closing = complete_valid_q ? (record_vec_t'(1) << complete_rec_q) : '0;

  // The new record leads its ID when no chain is open or the chain's last
  // record finishes in this cycle.
  assign open_active = open_burst_q.atomic || !(|chain_match) || (|(chain_match & closing));

  // Record cuts

  // Turn the rest of a cut record into an error visit
  // The record keeps only the beats from the cut piece on, which its record
  // visit answers with SLVERR once every earlier piece has been picked.
  logic         cut_valid_q;
  rd_burst_id_t cut_rec_q;
  piece_index_t cut_piece_q;
  rd_shape_t    cut_shape;
  beat_count_t  cut_size_bytes;
  line_offset_t cut_aligned;
  beat_count_t  cut_first_beats;
  beat_count_t  cut_later_beats;
  beat_count_t  cut_beats_before;
  axi_len_t     cut_len;
  record_vec_t  cut_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_valid_q <= 1'b0;
    end else begin
      cut_valid_q <= cut_valid_in;
    end
  end

  always_ff @(posedge clk) begin
    if (cut_valid_in) begin
      cut_rec_q   <= cut_rec_in;
      cut_piece_q <= cut_piece_in;
    end
  end

  assign cut_shape = shape_q[cut_rec_q];
  assign cut_size_bytes = beat_count_t'(1) << cut_shape.size;
  assign cut_aligned = cut_shape.offset & ~line_offset_t'(cut_size_bytes - beat_count_t'(1));
  assign cut_first_beats = (beat_count_t'(LineBytes) - beat_count_t'(cut_aligned)) >> cut_shape.size;
  assign cut_later_beats = beat_count_t'(piece_index_t'(cut_piece_q - 1'b1))
                         << (axi_size_t'(LineOffsetWidth) - cut_shape.size);
  assign cut_beats_before = (cut_piece_q == '0) ? '0 : (cut_first_beats + cut_later_beats);
  assign cut_len = axi_len_t'(beat_count_t'(cut_shape.len) - cut_beats_before);
  assign cut_hit = cut_valid_q ? (record_vec_t'(1) << cut_rec_q) : '0;

  // Record visits

  record_vec_t pick_request;
  record_vec_t pick_grant;

  // Offer error records and atomics with their outcome
  assign pick_request = open_q & active_q &
      ((error_q & ~tail_pending_in) | (atomic_q & (arrived_q | failed_q)));

  rim_arb_rr #(
      .Width(NumReadBursts)
  ) u_pick_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_in     (pick_request),
      .advance_in     (pick_fire_in),
      .grant_out      (pick_grant),
      .grant_valid_out(pick_valid_out),
      .grant_index_out(pick_rec_out)
  );

  assign visit_shape_out = shape_q[visit_rec_in];
  assign visit_error_out = error_q[visit_rec_in];
  assign visit_failed_out = failed_q[visit_rec_in];

  // Shape lookup for a piece allocation
  assign shape_out = shape_q[shape_rec_in];
  assign shape_active_out = active_q[shape_rec_in];
  assign shape_prev_out = prev_q[shape_rec_in];

  // Record registers

  record_vec_t open_hit;
  record_vec_t activate_hit;
  record_vec_t picked;
  record_vec_t arrive_hit;
  record_vec_t fail_hit;
  record_vec_t succ_hit;
  record_vec_t open_error;
  record_vec_t open_atomic;
  record_vec_t open_lead;

  // Decode the events of this cycle
  assign open_hit = open_valid_q ? (record_vec_t'(1) << open_rec_q) : '0;
  assign activate_hit = complete_more ? (record_vec_t'(1) << complete_next) : '0;
  assign arrive_hit = atom_arrive_valid_in ? (record_vec_t'(1) << atom_arrive_rec_in) : '0;
  assign fail_hit = atom_fail_valid_in ? (record_vec_t'(1) << atom_fail_rec_in) : '0;
  assign succ_hit = succ_head_valid_in ? (record_vec_t'(1) << succ_head_rec_in) : '0;
  assign picked = pick_grant & {NumReadBursts{pick_fire_in}};

  assign open_error = open_hit & {NumReadBursts{open_burst_q.error}};
  assign open_atomic = open_hit & {NumReadBursts{open_burst_q.atomic}};
  assign open_lead = open_hit & {NumReadBursts{open_active}};

  // A record is closed and reopened in different cycles, so opening simply
  // overrides every other event of the record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q       <= '1;
      open_q       <= '0;
      error_q      <= '0;
      atomic_q     <= '0;
      active_q     <= '0;
      chain_tail_q <= '0;
      arrived_q    <= '0;
      failed_q     <= '0;
      succ_valid_q <= '0;
    end else begin
      free_q <= (free_q & ~offer_taken) | closing;
      open_q <= (open_q & ~closing) | open_hit;
      error_q <= (error_q & ~open_hit) | open_error | cut_hit;
      atomic_q <= (atomic_q & ~open_hit) | open_atomic;
      active_q <= (((active_q & ~picked) | activate_hit) & ~open_hit) | open_lead;
      chain_tail_q <= (chain_tail_q & ~closing & ~chain_match & ~open_hit) |
          (open_hit & ~open_atomic);
      arrived_q <= (arrived_q | arrive_hit) & ~open_hit;
      failed_q <= (failed_q | fail_hit) & ~open_hit;
      succ_valid_q <= (succ_valid_q | succ_hit) & ~open_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (open_valid_q) begin
      prev_q[open_rec_q] <= match_id;
    end
    if (|chain_match) begin
      chain_next_q[match_id] <= open_rec_q;
    end
    if (succ_head_valid_in) begin
      succ_head_q[succ_head_rec_in] <= succ_head_idx_in;
    end
  end

  // Store each burst shape in a register of its own record. Every record is
  // compared at once for the chain tail, and one array of records would be
  // inferred as a memory that synthesis refuses in the Large build.
  for (genvar record = 0; record < NumReadBursts; record++) begin : gen_shape
    rd_shape_t shape_entry_q;

    always_ff @(posedge clk) begin
      if (open_valid_q && (open_rec_q == rd_burst_id_t'(record))) begin
        shape_entry_q <= '{
            id: open_burst_q.id,
            offset: open_burst_q.addr[LineOffsetWidth-1:0],
            len: open_burst_q.len,
            size: open_burst_q.size,
            burst: open_burst_q.burst,
            pieces: open_burst_q.pieces
        };
      end
      if (cut_valid_q && (cut_rec_q == rd_burst_id_t'(record))) begin
        shape_entry_q.len <= cut_len;
      end
    end

    assign shape_q[record] = shape_entry_q;
  end

  // Only the low address bits place the beats of a line, and a cut needs
  // neither the ID, the burst type nor the piece count of its record
  logic unused_burst_addr;

  assign unused_burst_addr = ^{open_burst_q.addr[AddrWidth-1:LineOffsetWidth], cut_shape.id,
                               cut_shape.burst, cut_shape.pieces};

endmodule
