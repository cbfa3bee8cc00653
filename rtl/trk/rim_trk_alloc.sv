// Tracker allocation and free list

module rim_trk_alloc
  import rim_pkg::*;
  import rim_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pieces from intake
    input  logic      axi_trk_wr_valid,
    output logic      trk_axi_wr_ready,
    input  wr_piece_t axi_trk_wr_piece,
    input  logic      axi_trk_rd_valid,
    output logic      trk_axi_rd_ready,
    input  rd_piece_t axi_trk_rd_piece,

    // Piece write into the row
    input  logic     lbuf_trk_wpiece_ready,
    output trk_ref_t trk_lbuf_wpiece,

    // Line CAM allocation port
    output logic       trk_snp_lookup_valid,
    output line_addr_t trk_snp_lookup_line,
    input  logic       snp_trk_lookup_hit,

    // Read release at allocation
    input stream_vec_t order_trk_stream_busy,

    // Allocation broadcast
    output logic   trk_alloc_valid,
    output alloc_t trk_alloc,
    output home_t  alloc_home_out,

    // Trackers leaving service
    input  trk_vec_t free_request_in,
    input  trk_vec_t park_in,
    input  trk_vec_t unpark_in,
    input  trk_vec_t read_in,
    output trk_vec_t free_grant_out,
    output trk_vec_t trk_free_pulse,
    output trk_ref_t free_event_out,
    output trk_ref_t free_event_last_out,

    // Link reset
    input logic link_reset
);

  localparam int unsigned CountWidth = $clog2(NumTrackers + 1);
  localparam int unsigned StarveWidth = $clog2(WriteStarveLimit + 1);
  localparam int unsigned NumSlots = 2;
  localparam int unsigned ReadSlot = 0;
  localparam int unsigned WriteSlot = 1;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [StarveWidth-1:0] starve_t;

  localparam count_t ReadLimit = count_t'(NumTrackers - ReservedWriteTrackers);
  localparam count_t WriteLimit = count_t'(NumTrackers - ReservedReadTrackers);
  localparam starve_t StarveLast = starve_t'(WriteStarveLimit);

  // Free pool and prefetched entries
  // The two slots hold free trackers taken out of the pool a cycle ahead, so
  // the allocation cycle reads a register instead of searching the pool.
  trk_vec_t                pool_q;
  logic     [NumSlots-1:0] slot_valid_q;
  trk_idx_t [NumSlots-1:0] slot_idx_q;

  // Class occupancy
  count_t                  read_used_q;
  count_t                  write_used_q;
  logic                    read_room_q;
  logic                    write_room_q;
  starve_t                 starve_count_q;

  // Choose the piece
  // Select the piece, slot and line without the link reset, to keep it off the
  // CAM search. No allocation fires in a link-reset cycle, so only the valids,
  // readies and state updates carry it.
  logic                    any_slot;
  logic                    read_can;
  logic                    write_can;
  logic                    write_starved;
  logic                    select_write;
  logic                    pick_write;
  logic                    pick_read;
  logic                    alloc_fire;

  assign any_slot = |slot_valid_q;
  assign write_starved = (starve_count_q == StarveLast);
  assign read_can = axi_trk_rd_valid && read_room_q && any_slot;
  assign write_can = axi_trk_wr_valid && write_room_q && any_slot && lbuf_trk_wpiece_ready;
  assign select_write = write_can && (!read_can || write_starved);

  // Gate the picks with the link reset
  assign pick_write = select_write && !link_reset;
  assign pick_read = read_can && !select_write && !link_reset;
  assign alloc_fire = pick_write || pick_read;

  // Choose the slot
  // A read takes its own slot first and a write its own, and either falls back
  // on the other slot, so neither class waits while a free tracker is at hand.
  logic     use_write_slot;
  trk_idx_t alloc_idx;

  assign use_write_slot = select_write ? slot_valid_q[WriteSlot] : !slot_valid_q[ReadSlot];
  assign alloc_idx = use_write_slot ? slot_idx_q[WriteSlot] : slot_idx_q[ReadSlot];

  // Handshakes
  assign trk_axi_wr_ready = pick_write;
  assign trk_axi_rd_ready = pick_read;
  assign trk_lbuf_wpiece.valid = pick_write;
  assign trk_lbuf_wpiece.idx = alloc_idx;

  // Look up the chosen line
  line_addr_t alloc_line;

  assign alloc_line = select_write ? axi_trk_wr_piece.line_addr : axi_trk_rd_piece.line_addr;
  assign trk_snp_lookup_valid = alloc_fire;
  assign trk_snp_lookup_line = alloc_line;

  // Allocation broadcast
  always_comb begin
    trk_alloc.idx = alloc_idx;
    trk_alloc.line_addr = alloc_line;
    trk_alloc.chained = snp_trk_lookup_hit;
    if (select_write) begin
      trk_alloc.kind = axi_trk_wr_piece.kind;
      trk_alloc.order_class = axi_trk_wr_piece.order_class;
      trk_alloc.stream = axi_trk_wr_piece.stream;
      trk_alloc.id = axi_trk_wr_piece.id;
      trk_alloc.wr_burst = axi_trk_wr_piece.burst;
      trk_alloc.rd_burst = axi_trk_wr_piece.rd_burst;
      trk_alloc.returns_data = axi_trk_wr_piece.returns_data;
      trk_alloc.piece = '0;
      trk_alloc.released = 1'b0;
    end else begin
      trk_alloc.kind = KIND_READ;
      trk_alloc.order_class = ORDER_ORDERED;
      trk_alloc.stream = axi_trk_rd_piece.stream;
      trk_alloc.id = axi_trk_rd_piece.id;
      trk_alloc.wr_burst = '0;
      trk_alloc.rd_burst = axi_trk_rd_piece.burst;
      trk_alloc.returns_data = 1'b1;
      trk_alloc.piece = axi_trk_rd_piece.piece;
      trk_alloc.released = !order_trk_stream_busy[axi_trk_rd_piece.stream];
    end
  end

  assign trk_alloc_valid = alloc_fire;
  assign alloc_home_out  = home_of(alloc_line);

  // Write starvation count
  logic    starve_enable;
  starve_t starve_count_d;

  always_comb begin
    starve_enable  = 1'b0;
    starve_count_d = starve_count_q;
    if (select_write) begin
      starve_enable  = !link_reset;
      starve_count_d = '0;
    end else if (write_can && !write_starved) begin
      starve_enable  = !link_reset;
      starve_count_d = starve_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_count_q <= '0;
    end else if (starve_enable) begin
      starve_count_q <= starve_count_d;
    end
  end

  // Pick one tracker to free
  logic     free_valid;
  trk_idx_t free_idx;
  logic     free_read;

  rim_arb_rr #(
      .Width(NumTrackers)
  ) u_free_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_in     (free_request_in),
      .advance_in     (1'b1),
      .grant_out      (free_grant_out),
      .grant_valid_out(free_valid),
      .grant_index_out(free_idx)
  );

  assign free_read = |(free_grant_out & read_in);

  // Free pulse and chain wake events
  // Load each stage with a free and once more to clear it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_free_pulse <= '0;
      free_event_out <= '0;
    end else if (free_valid || free_event_out.valid) begin
      trk_free_pulse <= free_grant_out;
      free_event_out.valid <= free_valid;
      free_event_out.idx <= free_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_event_last_out <= '0;
    end else if (free_event_out.valid || free_event_last_out.valid) begin
      free_event_last_out <= free_event_out;
    end
  end

  // Class occupancy counts
  // A parked tracker leaves its class at the free pick like any other.
  count_t read_used_d;
  count_t write_used_d;
  logic   count_enable;

  always_comb begin
    read_used_d  = read_used_q;
    write_used_d = write_used_q;
    if (pick_read) begin
      read_used_d = read_used_d + 1'b1;
    end
    if (pick_write) begin
      write_used_d = write_used_d + 1'b1;
    end
    if (free_valid && free_read) begin
      read_used_d = read_used_d - 1'b1;
    end
    if (free_valid && !free_read) begin
      write_used_d = write_used_d - 1'b1;
    end
    count_enable = alloc_fire || free_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_used_q  <= '0;
      write_used_q <= '0;
      read_room_q  <= 1'b1;
      write_room_q <= 1'b1;
    end else if (count_enable) begin
      read_used_q  <= read_used_d;
      write_used_q <= write_used_d;
      read_room_q  <= (read_used_d < ReadLimit);
      write_room_q <= (write_used_d < WriteLimit);
    end
  end

  // Find the lowest and highest pooled trackers
  trk_vec_t pool_reversed;

  // The finds are used through their index outputs only.
  /* verilator lint_off UNUSEDSIGNAL */
  trk_vec_t low_grant;
  trk_vec_t high_grant_reversed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     low_valid;
  logic     high_valid;
  trk_idx_t low_idx;
  trk_idx_t high_idx_reversed;
  trk_idx_t high_idx;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < NumTrackers; bit_index++) begin
      pool_reversed[bit_index] = pool_q[NumTrackers-1-bit_index];
    end
  end

  rim_arb_prio #(
      .Width(NumTrackers)
  ) u_low_find (
      .request_in     (pool_q),
      .grant_out      (low_grant),
      .grant_valid_out(low_valid),
      .grant_index_out(low_idx)
  );

  rim_arb_prio #(
      .Width(NumTrackers)
  ) u_high_find (
      .request_in     (pool_reversed),
      .grant_out      (high_grant_reversed),
      .grant_valid_out(high_valid),
      .grant_index_out(high_idx_reversed)
  );

  assign high_idx = trk_idx_t'(NumTrackers - 1) - high_idx_reversed;

  // Refill the slots
  logic [NumSlots-1:0] slot_used;
  logic [NumSlots-1:0] slot_load;

  always_comb begin
    slot_used[WriteSlot] = alloc_fire && use_write_slot;
    slot_used[ReadSlot] = alloc_fire && !use_write_slot;
    slot_load[ReadSlot] = (!slot_valid_q[ReadSlot] || slot_used[ReadSlot]) && low_valid;
    slot_load[WriteSlot] = (!slot_valid_q[WriteSlot] || slot_used[WriteSlot]) && high_valid &&
        !(slot_load[ReadSlot] && (low_idx == high_idx));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_idx_q   <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (slot_load[slot] || slot_used[slot]) begin
          slot_valid_q[slot] <= slot_load[slot];
        end
      end
      if (slot_load[ReadSlot]) begin
        slot_idx_q[ReadSlot] <= low_idx;
      end
      if (slot_load[WriteSlot]) begin
        slot_idx_q[WriteSlot] <= high_idx;
      end
    end
  end

  // Pool updates
  trk_vec_t pool_insert;
  trk_vec_t pool_remove;

  always_comb begin
    pool_insert = (free_grant_out & ~park_in) | unpark_in;
    pool_remove = '0;
    if (slot_load[ReadSlot]) begin
      pool_remove[low_idx] = 1'b1;
    end
    if (slot_load[WriteSlot]) begin
      pool_remove[high_idx] = 1'b1;
    end
  end

  logic pool_enable;

  // Change the pool only when a slot loads, a tracker is freed or one unparks
  assign pool_enable = (slot_load != '0) || free_valid || (unpark_in != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q <= '1;
    end else if (pool_enable) begin
      pool_q <= (pool_q & ~pool_remove) | pool_insert;
    end
  end

endmodule
