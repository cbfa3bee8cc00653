// Link credit return

module rim_link_credit_out #(
    parameter int unsigned InitialCredits = 4,
    parameter int unsigned ReturnWidth = 1
) (
    input logic clk,
    input logic rst_n,
    input logic open_in,
    input logic grant_in,
    input logic clear_in,
    input logic [ReturnWidth-1:0] return_count_in,
    output logic credit_out
);

  localparam int unsigned CountWidth = $clog2(2 * InitialCredits + 1);

  typedef logic [CountWidth-1:0] count_t;

  count_t pending_q;
  count_t pending_d;

  // Owe the whole buffer at activation, then one credit per freed entry
  // Entries freed while the link is not open belong to no activation, so
  // their credits are dropped and the next activation starts from the full
  // buffer.
  always_comb begin
    pending_d = pending_q;
    if (open_in) begin
      pending_d = pending_d + count_t'(return_count_in);
    end
    if (grant_in) begin
      pending_d = pending_d + count_t'(InitialCredits);
    end
    if (credit_out) begin
      pending_d = pending_d - 1'b1;
    end
  end

  // Give credits only while the link is open
  assign credit_out = open_in && (pending_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (clear_in) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

endmodule
