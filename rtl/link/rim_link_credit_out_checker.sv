// Link credit return checker

module rim_link_credit_out_checker #(
    parameter int unsigned InitialCredits = 4,
    parameter int unsigned ReturnWidth = 1,
    parameter int unsigned CountWidth = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   open_in,
    input logic                   grant_in,
    input logic                   clear_in,
    input logic [ReturnWidth-1:0] return_count_in,
    input logic                   credit_out,
    input logic [ CountWidth-1:0] pending_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Sum the next count one bit wider than the counter
  logic [CountWidth:0] pending_next;

  always_comb begin
    pending_next = {1'b0, pending_q};
    if (open_in) begin
      pending_next = pending_next + (CountWidth + 1)'(return_count_in);
    end
    if (grant_in) begin
      pending_next = pending_next + (CountWidth + 1)'(InitialCredits);
    end
    if (credit_out) begin
      pending_next = pending_next - 1'b1;
    end
  end

  // Owed credits never wrap the pending counter
  a_pending_wrap :
  assert property (!clear_in |-> !pending_next[CountWidth]);

  // No credit leaves while the link is closed, and none owed is kept past the link reset
  a_credit_open :
  assert property (credit_out |-> open_in);
  a_clear_empties :
  assert property (clear_in |=> pending_q == '0);

endmodule

bind rim_link_credit_out rim_link_credit_out_checker #(
    .InitialCredits(InitialCredits),
    .ReturnWidth   (ReturnWidth),
    .CountWidth    (CountWidth)
) u_rim_link_credit_out_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .open_in        (open_in),
    .grant_in       (grant_in),
    .clear_in       (clear_in),
    .return_count_in(return_count_in),
    .credit_out     (credit_out),
    .pending_q      (pending_q)
);
