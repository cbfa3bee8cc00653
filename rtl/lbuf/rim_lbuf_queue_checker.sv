// Line buffer queue checker

module rim_lbuf_queue_checker #(
    parameter int unsigned DataWidth = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid_in,
    input logic [ DataWidth-1:0] push_data_in,
    input logic                  pop_in,
    input logic [     Depth-1:0] kill_in,
    input logic                  clear_in,
    input logic [ DataWidth-1:0] entry_out    [Depth],
    input logic [     Depth-1:0] occupied_out,
    input logic [     Depth-1:0] live_out,
    input logic [CountWidth-1:0] count_out,
    input logic                  push_fire,
    input logic                  pop_fire
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  // These assertions sample the reset level at the clock on purpose, and the
  // linter would report that as a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // Controls known
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {push_valid_in, pop_in, kill_in, clear_in}
  ))
  else $error("rim_lbuf_queue: unknown control");

  // Occupancy
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_out) <= Depth)
  else $error("rim_lbuf_queue: count above depth");

  assert property (@(posedge clk) disable iff (!rst_n) push_valid_in && !clear_in |-> push_fire)
  else $error("rim_lbuf_queue: push into a full queue was lost");

  assert property (@(posedge clk) disable iff (!rst_n) pop_in && !clear_in |-> count_out != '0)
  else $error("rim_lbuf_queue: pop while empty");

  assert property (@(posedge clk) disable iff (!rst_n) !clear_in |=> count_out == $past(
      count_out
  ) + CountWidth'($past(
      push_fire
  )) - CountWidth'($past(
      pop_fire
  )))
  else $error("rim_lbuf_queue: count does not follow pushes and pops");

  // Entries fill from the head
  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(
      occupied_out
  )) == 32'(count_out) && ((occupied_out & (occupied_out + 1'b1)) == '0))
  else $error("rim_lbuf_queue: occupied entries are not a run from the head");

  // Live entries are occupied
  assert property (@(posedge clk) disable iff (!rst_n) (live_out & ~occupied_out) == '0)
  else $error("rim_lbuf_queue: live flag on an empty entry");

  // A fresh entry is live
  assert property (@(posedge clk) disable iff (!rst_n)
      push_fire && !pop_fire |=> live_out[IndexWidth'(count_out-1'b1)])
  else $error("rim_lbuf_queue: pushed entry not live");

  cover property (@(posedge clk) disable iff (!rst_n) count_out == FullCount);
  cover property (@(posedge clk) disable iff (!rst_n) push_fire && pop_fire && count_out == FullCount);
  cover property (@(posedge clk) disable iff (!rst_n) (kill_in & live_out) != '0);

  // Nothing lost or duplicated
  // A shadow of the queue, shifted on every pop, gives the item each
  // occupied entry must hold.
  logic [DataWidth-1:0] shadow_q[Depth];
  logic [CountWidth-1:0] shadow_kept;

  assign shadow_kept = count_out - CountWidth'(pop_fire);

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (push_fire && (shadow_kept == CountWidth'(slot))) begin
        shadow_q[slot] <= push_data_in;
      end else if (pop_fire && (slot + 1 < Depth)) begin
        shadow_q[slot] <= shadow_q[(slot+1)%Depth];
      end
    end
  end

  for (genvar slot = 0; slot < Depth; slot++) begin : gen_shadow
    assert property (@(posedge clk) disable iff (!rst_n)
        occupied_out[slot] |-> entry_out[slot] == shadow_q[slot])
    else $error("rim_lbuf_queue: entry %0d differs from the item pushed into it", slot);
  end

  // A clear empties the queue
  assert property (@(posedge clk) disable iff (!rst_n) clear_in |=> count_out == '0)
  else $error("rim_lbuf_queue: entries left after a clear");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rim_lbuf_queue rim_lbuf_queue_checker #(
    .DataWidth($bits(T)),
    .Depth(Depth)
) u_rim_lbuf_queue_checker (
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
    .count_out    (count_out),
    .push_fire    (push_fire),
    .pop_fire     (pop_fire)
);
