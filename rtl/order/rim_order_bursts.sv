// Write burst records and B

module rim_order_bursts
  import rim_pkg::*;
  import rim_order_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 link_reset,
    input  logic                                 axi_order_burst_valid,
    output logic                                 order_axi_burst_ready,
    output wr_burst_id_t                         order_axi_burst_id,
    input  wr_burst_t                            axi_order_burst,
    input  logic                                 axi_order_burst_cut_valid,
    input  wr_burst_id_t                         axi_order_burst_cut_id,
    input  piece_count_t                         axi_order_burst_cut_pieces,
    input  logic                                 axi_order_burst_wlast_valid,
    input  wr_burst_id_t                         axi_order_burst_wlast_id,
    input  record_event_t [RecordEventCount-1:0] record_event,
    output logic                                 s_axi_bvalid,
    input  logic                                 s_axi_bready,
    output axi_id_t                              s_axi_bid,
    output logic          [       RespWidth-1:0] s_axi_bresp
);

  typedef logic [NumWriteBursts-1:0] record_vec_t;
  typedef logic [RecordEventCount:0] event_count_t;

  // Record state
  record_vec_t  free_q;
  record_vec_t  open_q;
  record_vec_t  error_q;
  record_vec_t  chain_head_q;
  record_vec_t  chain_tail_q;
  record_vec_t  writing_q;
  piece_count_t pending_q           [NumWriteBursts];

  // Record fields
  // The AWID and the chain link are read only for open records.
  axi_id_t      id_q                [NumWriteBursts];
  wr_burst_id_t chain_next_q        [NumWriteBursts];

  stream_t      burst_stream_unused;

  assign burst_stream_unused = axi_order_burst.stream;

  // Offer a free record
  record_vec_t  free_pick;
  logic         free_pick_valid;
  wr_burst_id_t free_pick_id;
  logic         offer_valid_q;
  wr_burst_id_t offer_id_q;
  logic         open_fire;
  logic         offer_load;

  rim_arb_prio #(
      .Width(NumWriteBursts)
  ) u_free_pick (
      .request_in     (free_q),
      .grant_out      (free_pick),
      .grant_valid_out(free_pick_valid),
      .grant_index_out(free_pick_id)
  );

  assign open_fire  = axi_order_burst_valid && offer_valid_q;
  assign offer_load = !offer_valid_q || open_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_id_q <= '0;
    end else if (offer_load) begin
      offer_valid_q <= free_pick_valid;
      offer_id_q <= free_pick_id;
    end
  end

  assign order_axi_burst_ready = offer_valid_q;
  assign order_axi_burst_id = offer_id_q;

  // Find the AWID chain tail
  // Records of one AWID form a chain in acceptance order. A new record
  // becomes the chain head when its AWID has no open record or when the last
  // one leaves for B in this cycle.
  record_vec_t open_hit;
  record_vec_t chain_match;
  record_vec_t closing;
  logic        open_head;

  always_comb begin
    for (int unsigned record = 0; record < NumWriteBursts; record++) begin
      open_hit[record] = open_fire && (offer_id_q == wr_burst_id_t'(record));
      chain_match[record] = open_fire && open_q[record] && chain_tail_q[record] &&
          (id_q[record] == axi_order_burst.id);
    end
  end

  assign open_head = !(|chain_match) || (|(chain_match & closing));

  // Choose the next B
  record_vec_t  complete;
  record_vec_t  b_pick;
  logic         b_pick_valid;
  wr_burst_id_t b_pick_id_unused;
  logic         b_valid_q;
  axi_id_t      b_id_q;
  axi_resp_e    b_resp_q;
  logic         b_load;

  // Hold B until the burst's last W beat is taken
  // A link reset or a WLAST violation can resolve every piece while W beats
  // are still coming, and AXI forbids B before the last of them.
  record_vec_t  wlast_hit;

  always_comb begin
    for (int unsigned record = 0; record < NumWriteBursts; record++) begin
      wlast_hit[record] = axi_order_burst_wlast_valid &&
                          (axi_order_burst_wlast_id == wr_burst_id_t'(record));
      complete[record] = open_q[record] && chain_head_q[record] && !writing_q[record] &&
                         (pending_q[record] == '0);
    end
  end

  rim_arb_rr #(
      .Width(NumWriteBursts)
  ) u_b_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_in     (complete),
      .advance_in     (b_load),
      .grant_out      (b_pick),
      .grant_valid_out(b_pick_valid),
      .grant_index_out(b_pick_id_unused)
  );

  assign b_load  = b_pick_valid && (!b_valid_q || s_axi_bready);
  assign closing = b_pick & {NumWriteBursts{b_load}};

  // Read out the chosen record
  axi_id_t      pick_id;
  logic         pick_error;
  logic         pick_more;
  wr_burst_id_t pick_next;
  record_vec_t  chain_successor;

  always_comb begin
    pick_id = '0;
    pick_error = 1'b0;
    pick_more = 1'b0;
    pick_next = '0;
    for (int unsigned record = 0; record < NumWriteBursts; record++) begin
      pick_id |= {IdWidth{b_pick[record]}} & id_q[record];
      pick_error |= b_pick[record] && error_q[record];
      pick_more |= b_pick[record] && !chain_tail_q[record];
      pick_next |= {WrBurstIdWidth{b_pick[record]}} & chain_next_q[record];
    end
    for (int unsigned record = 0; record < NumWriteBursts; record++) begin
      chain_successor[record] = b_load && pick_more && (pick_next == wr_burst_id_t'(record));
    end
  end

  // B register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_id_q <= '0;
      b_resp_q <= AXI_RESP_OKAY;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
      b_id_q <= pick_id;
      b_resp_q <= pick_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else if (s_axi_bready) begin
      b_valid_q <= 1'b0;
    end
  end

  assign s_axi_bvalid = b_valid_q;
  assign s_axi_bid = b_id_q;
  assign s_axi_bresp = b_resp_q;

  // Count resolved pieces
  // A link reset answers every open record, so its pending count drops to
  // zero and it returns SLVERR in its turn.
  event_count_t count_hit[NumWriteBursts];
  record_vec_t  fail_hit;

  always_comb begin
    for (int unsigned record = 0; record < NumWriteBursts; record++) begin
      count_hit[record] = '0;
      fail_hit[record]  = 1'b0;
      for (int unsigned event_index = 0; event_index < RecordEventCount; event_index++) begin
        if (record_event[event_index].valid &&
            (record_event[event_index].record == wr_burst_id_t'(record))) begin
          count_hit[record] = count_hit[record] + 1'b1;
          fail_hit[record] |= record_event[event_index].failed;
        end
      end
    end
  end

  // Drop the pieces that a WLAST violation cut from a burst
  record_vec_t cut_hit;

  always_comb begin
    for (int unsigned record = 0; record < NumWriteBursts; record++) begin
      cut_hit[record] = axi_order_burst_cut_valid &&
                        (axi_order_burst_cut_id == wr_burst_id_t'(record));
    end
  end

  // Record registers
  record_vec_t offer_taken;

  assign offer_taken = free_pick & {NumWriteBursts{offer_load}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
      open_q <= '0;
      error_q <= '0;
      chain_head_q <= '0;
      chain_tail_q <= '0;
      writing_q <= '0;
      for (int unsigned record = 0; record < NumWriteBursts; record++) begin
        pending_q[record] <= '0;
      end
    end else begin
      free_q <= (free_q & ~offer_taken) | closing;
      for (int unsigned record = 0; record < NumWriteBursts; record++) begin
        if (open_hit[record]) begin
          open_q[record] <= 1'b1;
          error_q[record] <= axi_order_burst.error;
          pending_q[record] <= axi_order_burst.pieces;
          chain_head_q[record] <= open_head;
          chain_tail_q[record] <= 1'b1;
          writing_q[record] <= 1'b1;
        end else begin
          if (wlast_hit[record]) begin
            writing_q[record] <= 1'b0;
          end
          if (closing[record]) begin
            open_q[record] <= 1'b0;
          end
          if ((link_reset && open_q[record]) || fail_hit[record] || cut_hit[record]) begin
            error_q[record] <= 1'b1;
          end
          if (link_reset) begin
            pending_q[record] <= '0;
          end else if ((count_hit[record] != '0) || cut_hit[record]) begin
            pending_q[record] <= pending_q[record] - piece_count_t'(count_hit[record]) -
                                 (cut_hit[record] ? axi_order_burst_cut_pieces : '0);
          end
          if (closing[record] || chain_successor[record]) begin
            chain_head_q[record] <= chain_successor[record];
          end
          if (closing[record] || chain_match[record]) begin
            chain_tail_q[record] <= 1'b0;
          end
        end
      end
    end
  end

  // Record fields
  always_ff @(posedge clk) begin
    if (open_fire) begin
      id_q[offer_id_q] <= axi_order_burst.id;
    end
    for (int unsigned record = 0; record < NumWriteBursts; record++) begin
      if (chain_match[record]) begin
        chain_next_q[record] <= offer_id_q;
      end
    end
  end

endmodule
