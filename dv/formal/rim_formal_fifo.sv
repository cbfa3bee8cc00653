// FIFO proof harness

module rim_formal_fifo #(
    parameter int unsigned Depth = 4,
    localparam int unsigned DataWidth = 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear_in,
    input logic                 push_valid_in,
    input logic [DataWidth-1:0] push_data_in,
    input logic                 pop_ready_in
);

  typedef logic [DataWidth-1:0] data_t;
  typedef logic [CountWidth-1:0] count_t;

  logic   push_ready_out;
  logic   pop_valid_out;
  data_t  pop_data_out;
  count_t count_out;

  rim_fifo #(
      .T    (data_t),
      .Depth(Depth)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_in      (clear_in),
      .push_valid_in (push_valid_in),
      .push_ready_out(push_ready_out),
      .push_data_in  (push_data_in),
      .pop_valid_out (pop_valid_out),
      .pop_ready_in  (pop_ready_in),
      .pop_data_out  (pop_data_out),
      .count_out     (count_out)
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

  // Tagged item
  // The tag is an unreset flop that only holds itself, so the solver picks
  // its value once. The environment pushes the tag value at most once
  // between resets, which makes the one item carrying it the tracked item.
  // A clear drops the tracked item with everything else, and a push in its
  // cycle is lost.
  data_t  tag_data;
  logic   push_fire;
  logic   pop_fire;
  logic   tag_push;
  logic   tag_pop;
  logic   pushed_q;
  logic   inside_q;
  count_t ahead_q;

  always_ff @(posedge clk) begin
    tag_data <= tag_data;
  end

  assign push_fire = push_valid_in && push_ready_out;
  assign pop_fire  = pop_valid_out && pop_ready_in;
  assign tag_push  = push_fire && !clear_in && (push_data_in == tag_data);
  assign tag_pop   = pop_fire && inside_q && (ahead_q == '0);

  always_comb begin
    if (pushed_q) begin
      assume (!(push_valid_in && (push_data_in == tag_data)));
    end
  end

  // Count the entries ahead of the tagged item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= 1'b0;
      inside_q <= 1'b0;
      ahead_q  <= '0;
    end else if (clear_in) begin
      inside_q <= 1'b0;
    end else if (tag_push) begin
      pushed_q <= 1'b1;
      inside_q <= 1'b1;
      ahead_q  <= count_out - count_t'(pop_fire);
    end else if (tag_pop) begin
      inside_q <= 1'b0;
    end else if (inside_q && pop_fire) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // Nothing lost
  assert property (@(posedge clk) disable iff (!rst_n) !inside_q || (ahead_q < count_out));

  assert property (@(posedge clk) disable iff (!rst_n) !tag_pop || (pop_data_out == tag_data));

  // Nothing duplicated or reordered
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pop_fire && (pop_data_out == tag_data)) || tag_pop);

  // Nothing left after a clear
  logic cleared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else begin
      cleared_q <= clear_in;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !cleared_q || (count_out == '0));

endmodule
