// Tracker allocation proof harness

module rim_formal_trk_alloc
  import rim_pkg::*;
  import rim_trk_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        axi_trk_wr_valid,
    input wr_piece_t   axi_trk_wr_piece,
    input logic        axi_trk_rd_valid,
    input rd_piece_t   axi_trk_rd_piece,
    input logic        lbuf_trk_wpiece_ready,
    input logic        snp_trk_lookup_hit,
    input stream_vec_t order_trk_stream_busy,
    input trk_vec_t    free_request_in,
    input trk_vec_t    park_in,
    input trk_vec_t    unpark_in,
    input trk_vec_t    read_in,
    input logic        link_reset
);

  localparam int unsigned CountWidth = $clog2(NumTrackers + 1);
  localparam int unsigned AgeWidth = 2;
  localparam int unsigned SettledAge = 1;
  localparam int unsigned WaitWidth = $clog2(NumTrackers + 1);
  localparam int unsigned StarveWidth = $clog2(WriteStarveLimit + 2);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [WaitWidth-1:0] wait_t;
  typedef logic [StarveWidth-1:0] starve_t;

  localparam count_t ReadLimit = count_t'(NumTrackers - ReservedWriteTrackers);
  localparam count_t WriteLimit = count_t'(NumTrackers - ReservedReadTrackers);

  logic       trk_axi_wr_ready;
  logic       trk_axi_rd_ready;
  trk_ref_t   trk_lbuf_wpiece;
  logic       trk_snp_lookup_valid;
  line_addr_t trk_snp_lookup_line;
  logic       trk_alloc_valid;
  alloc_t     trk_alloc;
  home_t      alloc_home_out;
  trk_vec_t   free_grant_out;
  trk_vec_t   trk_free_pulse;
  trk_ref_t   free_event_out;
  trk_ref_t   free_event_last_out;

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
      .alloc_home_out       (alloc_home_out),
      .free_request_in      (free_request_in),
      .park_in              (park_in),
      .unpark_in            (unpark_in),
      .read_in              (read_in),
      .free_grant_out       (free_grant_out),
      .trk_free_pulse       (trk_free_pulse),
      .free_event_out       (free_event_out),
      .free_event_last_out  (free_event_last_out),
      .link_reset           (link_reset)
  );

  // Start in reset
  // The solver needs one initialized flop to place the first reset, so this
  // harness flop carries an initial value and nothing else does.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Tracker life as the tracker array sees it
  trk_vec_t service_q;
  trk_vec_t read_q;
  trk_vec_t parked_q;
  trk_vec_t alloc_onehot;

  assign alloc_onehot = trk_vec_t'(trk_alloc_valid) << trk_alloc.idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      service_q <= '0;
      read_q    <= '0;
      parked_q  <= '0;
    end else begin
      service_q <= (service_q & ~free_grant_out) | alloc_onehot;
      read_q    <= (read_q & ~alloc_onehot) | (alloc_onehot & {NumTrackers{trk_axi_rd_ready}});
      parked_q  <= (parked_q & ~unpark_in) | (free_grant_out & park_in);
    end
  end

  // Environment rules
  // Only a tracker in service asks to be freed, the array reports the class
  // of every tracker in service, and only a parked tracker is unparked.
  always_comb begin
    assume ((free_request_in & ~service_q) == '0);
    assume (((read_in ^ read_q) & service_q) == '0);
    assume ((unpark_in & ~parked_q) == '0);
  end

  // Class counts
  count_t read_count;
  count_t write_count;

  always_comb begin
    read_count  = '0;
    write_count = '0;
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      read_count  = read_count + count_t'(service_q[trk] && read_q[trk]);
      write_count = write_count + count_t'(service_q[trk] && !read_q[trk]);
    end
  end

  // Trackers back in the pool
  // A tracker counts as settled once it has been out of service and unparked
  // for SettledAge cycles after its free, the time the pool and the
  // prefetched slots take to take it back.
  age_t [NumTrackers-1:0] idle_age_q;
  logic                   settled_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_age_q <= '0;
    end else begin
      for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
        if (service_q[trk] || parked_q[trk] || alloc_onehot[trk]) begin
          idle_age_q[trk] <= '0;
        end else if (idle_age_q[trk] != '1) begin
          idle_age_q[trk] <= idle_age_q[trk] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    settled_any = 1'b0;
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      if (!service_q[trk] && !parked_q[trk] && (idle_age_q[trk] >= age_t'(SettledAge))) begin
        settled_any = 1'b1;
      end
    end
  end

  // No tracker given twice
  assert property (@(posedge clk) disable iff (!rst_n)
      !trk_alloc_valid || !(service_q[trk_alloc.idx] || parked_q[trk_alloc.idx]));

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_alloc_valid == (trk_axi_wr_ready || trk_axi_rd_ready));

  assert property (@(posedge clk) disable iff (!rst_n) !(trk_axi_wr_ready && trk_axi_rd_ready));

  // Reservations kept
  assert property (@(posedge clk) disable iff (!rst_n) read_count <= ReadLimit);

  assert property (@(posedge clk) disable iff (!rst_n) write_count <= WriteLimit);

  // Frees go to requesting trackers, one at a time
  assert property (@(posedge clk) disable iff (!rst_n) (free_grant_out & ~free_request_in) == '0);

  assert property (@(posedge clk) disable iff (!rst_n) (free_grant_out & (free_grant_out - 1'b1)) == '0);

  // Every free request granted within NumTrackers cycles
  wait_t [NumTrackers-1:0] free_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_wait_q <= '0;
    end else begin
      for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
        if (free_request_in[trk] && !free_grant_out[trk]) begin
          free_wait_q[trk] <= free_wait_q[trk] + 1'b1;
        end else begin
          free_wait_q[trk] <= '0;
        end
      end
    end
  end

  for (genvar trk = 0; trk < NumTrackers; trk++) begin : gen_wait
    assert property (@(posedge clk) disable iff (!rst_n) free_wait_q[trk] < wait_t'(NumTrackers));
  end

  // Every freed tracker comes back
  // A piece is refused only when its class is full, no tracker has settled
  // in the pool, the link is in reset or the other class wins the cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
      !(axi_trk_rd_valid && !link_reset && (read_count < ReadLimit) && settled_any) ||
      trk_axi_rd_ready || trk_axi_wr_ready);

  assert property (@(posedge clk) disable iff (!rst_n)
      !(axi_trk_wr_valid && lbuf_trk_wpiece_ready && !link_reset && (write_count < WriteLimit) &&
        settled_any) || trk_axi_rd_ready || trk_axi_wr_ready);

  // Writes lose to reads for at most WriteStarveLimit cycles
  starve_t write_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_wait_q <= '0;
    end else if (axi_trk_wr_valid && lbuf_trk_wpiece_ready && !link_reset &&
                 (write_count < WriteLimit) && settled_any && !trk_axi_wr_ready) begin
      write_wait_q <= write_wait_q + 1'b1;
    end else begin
      write_wait_q <= '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) write_wait_q <= starve_t'(WriteStarveLimit));

endmodule
