// Retry and credit grant cover points

module rim_req_cover
  import rim_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic  [         1:0] grant_valid_q,
    input home_t [         1:0] grant_home_q,
    input logic  [NumHomes-1:0] home_waiting_q,
    input logic  [NumHomes-1:0] kept_any_q,
    input logic  [         1:0] send_credited,
    input home_t [         1:0] send_home,
    input logic                 send_fire
);

  logic grant_late;
  logic grant_early;
  logic kept_spent;

  // Sort each grant by whether a refused tracker already waits at its home
  // A grant is sorted in the cycle it is counted, one cycle after rim_link
  // passes it on.
  always_comb begin
    grant_late  = 1'b0;
    grant_early = 1'b0;
    kept_spent  = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      if (grant_valid_q[slot]) begin
        grant_late |= home_waiting_q[grant_home_q[slot]];
        grant_early |= !home_waiting_q[grant_home_q[slot]];
      end
      kept_spent |= send_fire && send_credited[slot] && kept_any_q[send_home[slot]] &&
          !home_waiting_q[send_home[slot]];
    end
  end

  retry_grant_late :
  cover property (@(posedge clk) disable iff (!rst_n) grant_late);
  retry_grant_early :
  cover property (@(posedge clk) disable iff (!rst_n) grant_early);
  retry_kept_grant_spent :
  cover property (@(posedge clk) disable iff (!rst_n) kept_spent);

endmodule

bind rim_req rim_req_cover u_rim_req_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .grant_valid_q (grant_valid_q),
    .grant_home_q  (grant_home_q),
    .home_waiting_q(home_waiting_q),
    .kept_any_q    (kept_any_q),
    .send_credited (send_credited),
    .send_home     (send_home),
    .send_fire     (send_fire)
);
