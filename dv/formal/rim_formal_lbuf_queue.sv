// Line buffer queue proof harness

module rim_formal_lbuf_queue #(
    parameter int unsigned Depth = 4,
    localparam int unsigned DataWidth = 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 push_valid_in,
    input logic [DataWidth-1:0] push_data_in,
    input logic                 pop_in,
    input logic [    Depth-1:0] kill_in,
    input logic                 clear_in
);

  typedef logic [DataWidth-1:0] data_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [IndexWidth-1:0] index_t;

  localparam count_t FullCount = count_t'(Depth);

  data_t              entry_out    [Depth];
  logic   [Depth-1:0] occupied_out;
  logic   [Depth-1:0] live_out;
  count_t             count_out;

  rim_lbuf_queue #(
      .T    (data_t),
      .Depth(Depth)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid_in(push_valid_in),
      .push_data_in (push_data_in),
      .pop_in       (pop_in),
      .kill_in      (kill_in),
      .clear_in     (clear_in),
      .entry_out    (entry_out),
      .occupied_out (occupied_out),
      .live_out     (live_out),
      .count_out    (count_out)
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

  // Handshakes seen at the ports
  logic pop_fire;
  logic push_fire;

  assign pop_fire  = pop_in && (count_out != '0) && !clear_in;
  assign push_fire = push_valid_in && !clear_in;

  // Push only with room
  // The line buffer pushes into a full queue only in a cycle that pops it.
  always_comb begin
    if (push_valid_in && !clear_in) begin
      assume ((count_out != FullCount) || pop_fire);
    end
  end

  // Tagged item
  // The environment pushes the tag value at most once between resets, which
  // makes the one item carrying it the tracked item.
  data_t  tag_data;
  logic   tag_push;
  logic   tag_pop;
  logic   pushed_q;
  logic   inside_q;
  logic   live_q;
  index_t position_q;

  always_ff @(posedge clk) begin
    tag_data <= tag_data;
  end

  assign tag_push = push_fire && (push_data_in == tag_data);
  assign tag_pop  = pop_fire && inside_q && (position_q == '0);

  always_comb begin
    if (pushed_q) begin
      assume (!(push_valid_in && (push_data_in == tag_data)));
    end
  end

  // Follow the tagged item to the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q   <= 1'b0;
      inside_q   <= 1'b0;
      live_q     <= 1'b0;
      position_q <= '0;
    end else if (clear_in) begin
      inside_q <= 1'b0;
    end else if (tag_push) begin
      pushed_q   <= 1'b1;
      inside_q   <= 1'b1;
      live_q     <= 1'b1;
      position_q <= index_t'(count_out - count_t'(pop_fire));
    end else if (tag_pop) begin
      inside_q <= 1'b0;
    end else if (inside_q) begin
      live_q <= live_q && !kill_in[position_q];
      if (pop_fire) begin
        position_q <= position_q - 1'b1;
      end
    end
  end

  // Nothing lost, and the live flag follows its entry
  assert property (@(posedge clk) disable iff (!rst_n)
      !inside_q || (occupied_out[position_q] && (entry_out[position_q] == tag_data) &&
      (live_out[position_q] == live_q)));

  // Nothing duplicated
  for (genvar slot = 0; slot < Depth; slot++) begin : gen_slot
    assert property (@(posedge clk) disable iff (!rst_n)
        !(occupied_out[slot] && (entry_out[slot] == tag_data)) ||
        (inside_q && (position_q == index_t'(slot))));
  end

endmodule
