// Retry and credit grant cover points

// The cover module reads only the opcode and home of each grant.
/* verilator lint_off UNUSEDSIGNAL */
module rim_req_cover
  import rim_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input rsp_msg_t [         1:0] link_req_grant,
    input logic     [NumHomes-1:0] home_waiting_q,
    input logic     [NumHomes-1:0] kept_any_q,
    input logic     [         1:0] send_credited,
    input home_t    [         1:0] send_home,
    input logic                    send_fire
);

  logic grant_late;
  logic grant_early;
  logic kept_spent;

  // Sort each grant by whether a refused tracker already waits at its home
  always_comb begin
    grant_late  = 1'b0;
    grant_early = 1'b0;
    kept_spent  = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      if (link_req_grant[slot].valid && (link_req_grant[slot].opcode == RSP_CREDIT_GRANT)) begin
        grant_late |= home_waiting_q[link_req_grant[slot].home];
        grant_early |= !home_waiting_q[link_req_grant[slot].home];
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
/* verilator lint_on UNUSEDSIGNAL */

bind rim_req rim_req_cover u_rim_req_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_req_grant(link_req_grant),
    .home_waiting_q(home_waiting_q),
    .kept_any_q    (kept_any_q),
    .send_credited (send_credited),
    .send_home     (send_home),
    .send_fire     (send_fire)
);
