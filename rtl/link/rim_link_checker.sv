// Coherent link checker

module rim_link_checker
  import rim_pkg::*;
  import rim_link_pkg::*;
#(
    parameter int unsigned SnpPendingWidth = $clog2(2 * SnoopQueueDepth + 1)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              req_link_valid,
    input logic                              link_req_ready,
    input req_msg_t    [   SlotsPerFlit-1:0] req_link_msg,
    input logic                              req_send,
    input credit_t                           req_credits_q,
    input logic                              mesh_rim_req_credit,
    input logic                              rsp_send,
    input credit_t                           rsp_credits_q,
    input logic                              mesh_rim_rsp_credit,
    input logic                              rsp_ack_go,
    input logic                              dat_send,
    input logic                              dat_take,
    input credit_t                           dat_credits_q,
    input logic                              mesh_rim_dat_credit,
    input logic                              lbuf_link_snp_valid,
    input logic                              link_lbuf_snp_ready,
    input dat_line_t                         lbuf_link_snp_dat,
    input logic                              lbuf_link_wb_valid,
    input logic                              link_lbuf_wb_ready,
    input dat_line_t                         lbuf_link_wb_dat,
    input rsp_msg_t                          trk_link_comp_ack,
    input logic                              link_trk_comp_ack_ready,
    input rsp_msg_t                          snp_link_resp,
    input logic                              link_snp_resp_ready,
    input logic                              link_reset,
    input logic                              link_drain,
    input logic                              link_axi_accept,
    input logic                              link_axi_reject,
    input link_state_e                       link_state_q,
    input logic                              rim_mesh_req_valid,
    input logic                              rim_mesh_rsp_valid,
    input logic                              rim_mesh_dat_valid,
    input logic                              rim_mesh_link_req,
    input logic                              rim_mesh_rsp_credit,
    input logic                              rim_mesh_dat_credit,
    input logic                              trk_link_idle,
    input logic                              trk_link_lost_pending,
    input logic                              lbuf_link_dat_pending,
    input logic                              dat_busy_q,
    input logic                              drain_timeout_hit,
    input logic                              rsp_flit_ok_s1,
    input logic        [   SlotsPerFlit-1:0] rsp_slot_valid_s1,
    input logic        [   SlotsPerFlit-1:0] rsp_slot_bad_s1,
    input logic        [   SlotsPerFlit-1:0] rsp_grant_early_s1,
    input logic        [   SlotsPerFlit-1:0] link_trk_rsp_valid,
    input logic        [   SlotsPerFlit-1:0] link_req_grant_valid,
    input logic                              mesh_rim_snp_valid,
    input logic                              rim_mesh_snp_credit,
    input logic                              snp_valid_s1,
    input logic                              link_snp_snoop_valid,
    input logic                              snp_link_snoop_credit,
    input logic        [SnpPendingWidth-1:0] snp_credit_pending,
    input logic                              parity_error_s1,
    input logic                              protocol_error_s1,
    input logic                              parity_event_valid,
    input logic                              protocol_event_valid,
    input logic                              snp_link_idle,
    input logic                              rsp_parity_error_s1,
    input logic                              rsp_bad_message_s1,
    input logic                              dat_parity_error_s1,
    input logic                              dat_bad_message_s1,
    // Only the Small build reads these, and only some fields of the line
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                              dat_good_s1,
    input logic                              dat_first_flit_s1,
    input logic                              dat_last_flit_s1,
    input dat_header_t                       dat_header_s1,
    input logic                              link_rx_dat_valid,
    input dat_line_t                         link_rx_dat_line
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Credits
  a_req_credit :
  assert property (req_send |-> req_credits_q != '0);
  a_rsp_credit :
  assert property (rsp_send |-> rsp_credits_q != '0);
  a_dat_credit :
  assert property (dat_send |-> dat_credits_q != '0);
  a_ack_reserve :
  assert property (rsp_ack_go && !link_snp_resp_ready |->
                   rsp_credits_q > credit_t'(SnoopReserveCredits));

  // Credit returns never wrap a credit counter
  a_req_credit_wrap :
  assert property (mesh_rim_req_credit && !req_send && !link_reset |-> req_credits_q != '1);
  a_rsp_credit_wrap :
  assert property (mesh_rim_rsp_credit && !rsp_send && !link_reset |-> rsp_credits_q != '1);
  a_dat_credit_wrap :
  assert property (mesh_rim_dat_credit && !dat_send && !link_reset |-> dat_credits_q != '1);

  // Handshakes hold until taken
  a_req_hold :
  assert property (disable iff (!rst_n || link_reset)
                               req_link_valid && !link_req_ready |=>
                               req_link_valid && $stable(
      req_link_msg
  ));
  a_snp_dat_hold :
  assert property (disable iff (!rst_n || link_reset)
                                   lbuf_link_snp_valid && !link_lbuf_snp_ready |=>
                                   lbuf_link_snp_valid && $stable(
      lbuf_link_snp_dat
  ));
  a_wb_dat_hold :
  assert property (disable iff (!rst_n || link_reset)
                                  lbuf_link_wb_valid && !link_lbuf_wb_ready |=>
                                  lbuf_link_wb_valid && $stable(
      lbuf_link_wb_dat
  ));
  a_ack_hold :
  assert property (disable iff (!rst_n || link_reset)
                               trk_link_comp_ack.valid && !link_trk_comp_ack_ready |=>
                               trk_link_comp_ack.valid && $stable(
      trk_link_comp_ack
  ));
  a_snp_resp_hold :
  assert property (disable iff (!rst_n || link_reset)
                                    snp_link_resp.valid && !link_snp_resp_ready |=>
                                    snp_link_resp.valid && $stable(
      snp_link_resp
  ));

  // Ready only to a valid source
  a_snp_ready_valid :
  assert property (link_snp_resp_ready |-> snp_link_resp.valid);
  a_ack_ready_valid :
  assert property (link_trk_comp_ack_ready |-> trk_link_comp_ack.valid);
  a_take_one :
  assert property (!(link_lbuf_snp_ready && link_lbuf_wb_ready));
  a_take_valid :
  assert property (dat_take |-> lbuf_link_snp_valid || lbuf_link_wb_valid);

  // Snoop data never waits behind write-back data
  // A closed link takes write-back lines only to drop them, so that case is left out.
  a_snoop_first :
  assert property (lbuf_link_snp_valid && !(link_state_q inside {LINK_RESET, LINK_DOWN, LINK_ACTIVATING})
                   |-> !link_lbuf_wb_ready);

  // Link state outputs
  a_reset_pulse :
  assert property (link_reset |=> !link_reset);
  a_reset_state :
  assert property (link_reset == (link_state_q == LINK_RESET));
  a_accept_reject :
  assert property (!(link_axi_accept && link_axi_reject));
  a_accept_not_drain :
  assert property (link_drain |-> !link_axi_accept);

  // Drain and reset
  // The drain ends only with nothing left to send, or at its timeout. A link
  // that is reset or down sends nothing, and leaves LINK_DOWN only once every
  // lost line is reported and no stale line is left in the line buffer.
  a_drain_end :
  assert property (link_state_q == LINK_DRAIN && !drain_timeout_hit &&
                   !(trk_link_idle && !lbuf_link_dat_pending && !dat_busy_q) |=>
                   link_state_q == LINK_DRAIN);

  // Every snoop that arrived while the link was open is answered before it goes down
  a_drain_snoops :
  assert property (link_state_q == LINK_DRAIN && !drain_timeout_hit &&
                   !(snp_link_idle && !snp_valid_s1 && !mesh_rim_snp_valid) |=>
                   link_state_q == LINK_DRAIN);
  a_closed_silent :
  assert property (link_state_q inside {LINK_DEACTIVATE, LINK_RESET, LINK_DOWN} |=>
                   !rim_mesh_req_valid && !rim_mesh_rsp_valid && !rim_mesh_dat_valid);

  // No flit and no credit while the link request is low
  a_request_low_silent :
  assert property (!rim_mesh_link_req |->
                   !rim_mesh_req_valid && !rim_mesh_rsp_valid && !rim_mesh_dat_valid &&
                   !rim_mesh_rsp_credit && !rim_mesh_snp_credit && !rim_mesh_dat_credit);

  // Received messages
  // A message that passes its checks in a flit with good parity is delivered,
  // whatever the other slot holds. A grant that overtook its RetryAck is
  // dropped like a bad message.
  for (genvar i = 0; i < SlotsPerFlit; i++) begin : gen_slot
    a_good_slot_delivered :
    assert property (rsp_flit_ok_s1 && rsp_slot_valid_s1[i] && !rsp_slot_bad_s1[i] &&
                     !rsp_grant_early_s1[i] |=> link_trk_rsp_valid[i] || link_req_grant_valid[i]);
    a_bad_slot_dropped :
    assert property (rsp_flit_ok_s1 && (rsp_slot_bad_s1[i] || rsp_grant_early_s1[i]) |=>
                     !link_trk_rsp_valid[i] && !link_req_grant_valid[i]);
    a_early_reported :
    assert property (rsp_grant_early_s1[i] |-> protocol_error_s1);
    c_grant_early :
    cover property (rsp_grant_early_s1[i]);
  end

  // Flits with bad parity
  // A flit with bad parity is checked for nothing else, so none of its
  // fields can raise the protocol error.
  a_rsp_parity_not_protocol :
  assert property (rsp_parity_error_s1 |-> !rsp_bad_message_s1);
  a_dat_parity_not_protocol :
  assert property (dat_parity_error_s1 |-> !dat_bad_message_s1);

  // Pass on a Small line from a last flit with bad parity
  // The line keeps its first flit's header, err included, and the last half
  // is poisoned in every word, whatever the header of the last flit holds.
  if (BeatsPerLine > 1) begin : gen_dat_last_flit
    dat_header_t dat_first_header_q;

    // Keep the header of each line's first flit
    always_ff @(posedge clk) begin
      if (dat_good_s1 && dat_first_flit_s1) begin
        dat_first_header_q <= dat_header_s1;
      end
    end

    a_dat_last_poisoned_out :
    assert property (dat_parity_error_s1 && dat_last_flit_s1 |-> link_rx_dat_valid);
    a_dat_last_poisoned_header :
    assert property (dat_parity_error_s1 && dat_last_flit_s1 && link_rx_dat_valid |->
                     link_rx_dat_line.header == dat_first_header_q);
    a_dat_last_poisoned_words :
    assert property (dat_parity_error_s1 && dat_last_flit_s1 && link_rx_dat_valid |->
                     &link_rx_dat_line.poison[BeatWords*(BeatsPerLine-1)+:BeatWords]);
    c_dat_last_poisoned :
    cover property (dat_parity_error_s1 && dat_last_flit_s1);
  end

  // Snoop credits
  // While the link is open, every SNP credit is with the mesh, in a flit on
  // its way, in a rim_snp entry or owed to the mesh, so no credit is lost
  // when a dropped flit and a freed entry return theirs in one cycle.
  localparam int unsigned SnoopCountWidth = 8;

  typedef logic [SnoopCountWidth-1:0] snoop_count_t;

  snoop_count_t snoop_mesh_credits_q;
  snoop_count_t snoop_entries_q;
  snoop_count_t snoop_credit_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_mesh_credits_q <= '0;
      snoop_entries_q      <= '0;
    end else if (link_reset) begin
      snoop_mesh_credits_q <= '0;
      snoop_entries_q      <= '0;
    end else begin
      snoop_mesh_credits_q <= snoop_mesh_credits_q + snoop_count_t'(rim_mesh_snp_credit) -
          snoop_count_t'(mesh_rim_snp_valid);
      snoop_entries_q <= snoop_entries_q + snoop_count_t'(link_snp_snoop_valid) -
          snoop_count_t'(snp_link_snoop_credit);
    end
  end

  assign snoop_credit_total = snoop_mesh_credits_q + snoop_count_t'(snp_valid_s1) +
      snoop_count_t'(link_snp_snoop_valid) + snoop_entries_q + snoop_count_t'(snp_credit_pending);

  a_snoop_credits_kept :
  assert property (link_state_q inside {LINK_UP, LINK_DRAIN} |->
                   snoop_credit_total == snoop_count_t'(SnoopQueueDepth));

  // Error events
  // Each code has its own port, so an error of one code never hides the other.
  a_parity_reported :
  assert property (parity_error_s1 |=> parity_event_valid);
  a_protocol_reported :
  assert property (protocol_error_s1 |=> protocol_event_valid);
  a_event_cause :
  assert property (parity_event_valid || protocol_event_valid |-> $past(
      parity_error_s1 || protocol_error_s1
  ));

  a_down_waits_idle :
  assert property (link_state_q == LINK_DOWN && (trk_link_lost_pending || lbuf_link_dat_pending) |=>
                   link_state_q == LINK_DOWN);

endmodule

bind rim_link rim_link_checker u_rim_link_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req_link_valid(req_link_valid),
    .link_req_ready(link_req_ready),
    .req_link_msg(req_link_msg),
    .req_send(u_tx.req_send),
    .req_credits_q(u_tx.req_credits_q),
    .mesh_rim_req_credit(mesh_rim_req_credit),
    .rsp_send(u_tx.rsp_send),
    .rsp_credits_q(u_tx.rsp_credits_q),
    .mesh_rim_rsp_credit(mesh_rim_rsp_credit),
    .rsp_ack_go(u_tx.rsp_ack_go),
    .dat_send(u_tx.dat_send),
    .dat_take(u_tx.dat_take),
    .dat_credits_q(u_tx.dat_credits_q),
    .mesh_rim_dat_credit(mesh_rim_dat_credit),
    .lbuf_link_snp_valid(lbuf_link_snp_valid),
    .link_lbuf_snp_ready(link_lbuf_snp_ready),
    .lbuf_link_snp_dat(lbuf_link_snp_dat),
    .lbuf_link_wb_valid(lbuf_link_wb_valid),
    .link_lbuf_wb_ready(link_lbuf_wb_ready),
    .lbuf_link_wb_dat(lbuf_link_wb_dat),
    .trk_link_comp_ack(trk_link_comp_ack),
    .link_trk_comp_ack_ready(link_trk_comp_ack_ready),
    .snp_link_resp(snp_link_resp),
    .link_snp_resp_ready(link_snp_resp_ready),
    .link_reset(link_reset),
    .link_drain(link_drain),
    .link_axi_accept(link_axi_accept),
    .link_axi_reject(link_axi_reject),
    .link_state_q(link_state_q),
    .rim_mesh_req_valid(rim_mesh_req_valid),
    .rim_mesh_rsp_valid(rim_mesh_rsp_valid),
    .rim_mesh_dat_valid(rim_mesh_dat_valid),
    .rim_mesh_link_req(rim_mesh_link_req),
    .rim_mesh_rsp_credit(rim_mesh_rsp_credit),
    .rim_mesh_dat_credit(rim_mesh_dat_credit),
    .trk_link_idle(trk_link_idle),
    .trk_link_lost_pending(trk_link_lost_pending),
    .lbuf_link_dat_pending(lbuf_link_dat_pending),
    .dat_busy_q(dat_busy_q),
    .drain_timeout_hit(drain_timeout_hit),
    .rsp_flit_ok_s1(u_rx.rsp_flit_ok_s1),
    .rsp_slot_valid_s1({
      u_rx.rsp_flit_s1.payload.slot[1].valid, u_rx.rsp_flit_s1.payload.slot[0].valid
    }),
    .rsp_slot_bad_s1(u_rx.rsp_slot_bad_s1),
    .rsp_grant_early_s1(u_rx.rsp_grant_early_s1),
    .link_trk_rsp_valid({link_trk_rsp[1].valid, link_trk_rsp[0].valid}),
    .link_req_grant_valid({link_req_grant[1].valid, link_req_grant[0].valid}),
    .mesh_rim_snp_valid(mesh_rim_snp_valid),
    .rim_mesh_snp_credit(rim_mesh_snp_credit),
    .snp_valid_s1(snp_valid_s1),
    .link_snp_snoop_valid(link_snp_snoop.valid),
    .snp_link_snoop_credit(snp_link_snoop_credit),
    .snp_credit_pending(u_rx.u_snp_credit_out.pending_q),
    .parity_error_s1(u_rx.parity_error_s1),
    .protocol_error_s1(u_rx.protocol_error_s1),
    .parity_event_valid(link_ras_parity_error.valid),
    .protocol_event_valid(link_ras_protocol_error.valid),
    .snp_link_idle(snp_link_idle),
    .rsp_parity_error_s1(u_rx.rsp_parity_error_s1),
    .rsp_bad_message_s1(u_rx.rsp_bad_message_s1),
    .dat_parity_error_s1(u_rx.dat_parity_error_s1),
    .dat_bad_message_s1(u_rx.dat_bad_message_s1),
    .dat_good_s1(u_rx.dat_good_s1),
    .dat_first_flit_s1(u_rx.dat_rx_beat_q == '0),
    .dat_last_flit_s1(u_rx.dat_last_flit_s1),
    .dat_header_s1(u_rx.dat_header_s1),
    .link_rx_dat_valid(link_rx_dat_valid),
    .link_rx_dat_line(link_rx_dat_line)
);
