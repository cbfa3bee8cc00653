// FIFO checker

module rim_fifo_checker #(
    parameter int unsigned DataWidth = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear_in,
    input logic                  push_valid_in,
    input logic                  push_ready_out,
    input logic [ DataWidth-1:0] push_data_in,
    input logic                  pop_valid_out,
    input logic                  pop_ready_in,
    input logic [ DataWidth-1:0] pop_data_out,
    input logic [CountWidth-1:0] count_out
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid_in && push_ready_out;
  assign pop_fire  = pop_valid_out && pop_ready_in;

  // These assertions sample the reset level at the clock on purpose, and the
  // linter would report that as a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // Occupancy
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_out) <= Depth)
  else $error("rim_fifo: count above depth");

  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> count_out < FullCount)
  else $error("rim_fifo: push while full");

  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> count_out != '0)
  else $error("rim_fifo: pop while empty");

  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_out == (count_out != '0))
  else $error("rim_fifo: pop_valid_out disagrees with count");

  assert property (@(posedge clk) disable iff (!rst_n) push_ready_out == (count_out != FullCount))
  else $error("rim_fifo: push_ready_out disagrees with count");

  assert property (@(posedge clk) disable iff (!rst_n) !clear_in |=> count_out == $past(
      count_out
  ) + CountWidth'($past(
      push_fire
  )) - CountWidth'($past(
      pop_fire
  )))
  else $error("rim_fifo: count does not follow pushes and pops");

  // Clear
  assert property (@(posedge clk) disable iff (!rst_n) clear_in |=> count_out == '0)
  else $error("rim_fifo: entries left after a clear");

  // Output handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid_out && !pop_ready_in && !clear_in |=> pop_valid_out && $stable(
      pop_data_out
  ))
  else $error("rim_fifo: head entry dropped or changed while stalled");

  // Nothing lost or duplicated
  // A shadow queue of the pushed data gives the item each pop must return. A
  // clear empties it as it empties the FIFO.
  localparam int unsigned ShadowPointerWidth = (Depth > 1) ? $clog2(Depth) : 1;

  typedef logic [ShadowPointerWidth-1:0] shadow_pointer_t;

  logic            [DataWidth-1:0] shadow_q       [Depth];
  shadow_pointer_t                 shadow_write_q;
  shadow_pointer_t                 shadow_read_q;

  always_ff @(posedge clk) begin
    if (push_fire) begin
      shadow_q[shadow_write_q] <= push_data_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_write_q <= '0;
      shadow_read_q  <= '0;
    end else if (clear_in) begin
      shadow_write_q <= '0;
      shadow_read_q  <= '0;
    end else begin
      if (push_fire) begin
        shadow_write_q <= (32'(shadow_write_q) == Depth - 1) ? '0 : shadow_write_q + 1'b1;
      end
      if (pop_fire) begin
        shadow_read_q <= (32'(shadow_read_q) == Depth - 1) ? '0 : shadow_read_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_fire |-> pop_data_out == shadow_q[shadow_read_q])
  else $error("rim_fifo: popped item differs from the oldest pushed item");

  // Full-rate case
  cover property (@(posedge clk) disable iff (!rst_n) push_fire && pop_fire);

  // Clear of a filled FIFO
  cover property (@(posedge clk) disable iff (!rst_n) clear_in && pop_valid_out);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rim_fifo rim_fifo_checker #(
    .DataWidth($bits(T)),
    .Depth(Depth)
) u_rim_fifo_checker (
    .clk(clk),
    .rst_n(rst_n),
    .clear_in(clear_in),
    .push_valid_in(push_valid_in),
    .push_ready_out(push_ready_out),
    .push_data_in(push_data_in),
    .pop_valid_out(pop_valid_out),
    .pop_ready_in(pop_ready_in),
    .pop_data_out(pop_data_out),
    .count_out(count_out)
);
