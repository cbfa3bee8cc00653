// Coherent link testbench

module tb_rim_link;

  localparam longint unsigned WatchdogCycles = 64'd100_000;

  import rim_pkg::*;
  import rim_common_tb_pkg::*;

  localparam int unsigned Beats = LineWidth / DataWidth;
  localparam int unsigned BeatByteCount = DataWidth / 8;
  localparam int unsigned MaxCredits = 31;
  localparam int unsigned RxLatencyLimit = 4;
  localparam int unsigned ErrorLatencyLimit = 4;

  // Cycles from a flit's arrival, or from rim_trk's report, to its error event
  localparam int unsigned FlitErrorLatency = 2;
  localparam int unsigned TrackerErrorLatency = 1;
  localparam int unsigned DrainUnit = 256;

  // Link-side credit depths and reserve of the coherent port chapter
  localparam int unsigned BridgeRspDepth = 8;
  localparam int unsigned BridgeDatDepth = 8;
  localparam int unsigned BridgeSnpDepth = 4;
  localparam int unsigned ReserveFlits = 2 * Beats;

  // Channel indices: transmit credits and receive credits
  localparam int ChannelReq = 0;
  localparam int ChannelRsp = 1;
  localparam int ChannelDat = 2;
  localparam int ChannelSnp = 0;

  logic                       clk;
  logic                       rst_n;

  // Mesh side
  logic                       rim_mesh_req_valid;
  req_flit_t                  rim_mesh_req_flit;
  logic                       mesh_rim_req_credit;
  logic                       rim_mesh_rsp_valid;
  rsp_flit_t                  rim_mesh_rsp_flit;
  logic                       mesh_rim_rsp_credit;
  logic                       rim_mesh_dat_valid;
  dat_flit_t                  rim_mesh_dat_flit;
  logic                       mesh_rim_dat_credit;
  logic                       mesh_rim_rsp_valid;
  rsp_flit_t                  mesh_rim_rsp_flit;
  logic                       rim_mesh_rsp_credit;
  logic                       mesh_rim_snp_valid;
  snp_flit_t                  mesh_rim_snp_flit;
  logic                       rim_mesh_snp_credit;
  logic                       mesh_rim_dat_valid;
  dat_flit_t                  mesh_rim_dat_flit;
  logic                       rim_mesh_dat_credit;
  logic                       rim_mesh_link_req;
  logic                       mesh_rim_link_ack;

  // Bridge side
  logic                       req_link_valid;
  logic                       link_req_ready;
  req_msg_t      [       1:0] req_link_msg;
  rsp_msg_t                   snp_link_resp;
  logic                       link_snp_resp_ready;
  rsp_msg_t                   trk_link_comp_ack;
  logic                       link_trk_comp_ack_ready;
  logic                       lbuf_link_snp_valid;
  dat_line_t                  lbuf_link_snp_dat;
  logic                       link_lbuf_snp_ready;
  logic                       lbuf_link_wb_valid;
  dat_line_t                  lbuf_link_wb_dat;
  logic                       link_lbuf_wb_ready;
  rsp_msg_t      [       1:0] link_trk_rsp;
  rsp_msg_t      [       1:0] link_req_grant;
  logic                       link_rx_dat_valid;
  dat_line_t                  link_rx_dat_line;
  snp_msg_t                   link_snp_snoop;
  logic                       snp_link_snoop_credit;
  logic                       snp_link_idle;
  logic                       trk_link_protocol_error;
  logic                       link_axi_accept;
  logic                       link_axi_reject;
  logic                       link_drain;
  logic                       link_reset;
  logic                       trk_link_idle;
  logic                       trk_link_lost_pending;
  logic                       lbuf_link_dat_pending;
  logic          [NumBanks:0] lbuf_link_dat_free;
  link_control_t              ras_link_control;
  link_state_e                link_ras_state;
  err_event_t                 link_ras_parity_error;
  err_event_t                 link_ras_protocol_error;

  // The line buffer holds data for the link while it offers a line
  assign lbuf_link_dat_pending = lbuf_link_snp_valid || lbuf_link_wb_valid;

  rim_link u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rim_mesh_req_valid     (rim_mesh_req_valid),
      .rim_mesh_req_flit      (rim_mesh_req_flit),
      .mesh_rim_req_credit    (mesh_rim_req_credit),
      .rim_mesh_rsp_valid     (rim_mesh_rsp_valid),
      .rim_mesh_rsp_flit      (rim_mesh_rsp_flit),
      .mesh_rim_rsp_credit    (mesh_rim_rsp_credit),
      .rim_mesh_dat_valid     (rim_mesh_dat_valid),
      .rim_mesh_dat_flit      (rim_mesh_dat_flit),
      .mesh_rim_dat_credit    (mesh_rim_dat_credit),
      .mesh_rim_rsp_valid     (mesh_rim_rsp_valid),
      .mesh_rim_rsp_flit      (mesh_rim_rsp_flit),
      .rim_mesh_rsp_credit    (rim_mesh_rsp_credit),
      .mesh_rim_snp_valid     (mesh_rim_snp_valid),
      .mesh_rim_snp_flit      (mesh_rim_snp_flit),
      .rim_mesh_snp_credit    (rim_mesh_snp_credit),
      .mesh_rim_dat_valid     (mesh_rim_dat_valid),
      .mesh_rim_dat_flit      (mesh_rim_dat_flit),
      .rim_mesh_dat_credit    (rim_mesh_dat_credit),
      .rim_mesh_link_req      (rim_mesh_link_req),
      .mesh_rim_link_ack      (mesh_rim_link_ack),
      .req_link_valid         (req_link_valid),
      .link_req_ready         (link_req_ready),
      .req_link_msg           (req_link_msg),
      .snp_link_resp          (snp_link_resp),
      .link_snp_resp_ready    (link_snp_resp_ready),
      .trk_link_comp_ack      (trk_link_comp_ack),
      .link_trk_comp_ack_ready(link_trk_comp_ack_ready),
      .lbuf_link_snp_valid    (lbuf_link_snp_valid),
      .lbuf_link_snp_dat      (lbuf_link_snp_dat),
      .link_lbuf_snp_ready    (link_lbuf_snp_ready),
      .lbuf_link_wb_valid     (lbuf_link_wb_valid),
      .lbuf_link_wb_dat       (lbuf_link_wb_dat),
      .link_lbuf_wb_ready     (link_lbuf_wb_ready),
      .link_trk_rsp           (link_trk_rsp),
      .link_req_grant         (link_req_grant),
      .link_rx_dat_valid      (link_rx_dat_valid),
      .link_rx_dat_line       (link_rx_dat_line),
      .link_snp_snoop         (link_snp_snoop),
      .snp_link_snoop_credit  (snp_link_snoop_credit),
      .snp_link_idle          (snp_link_idle),
      .trk_link_protocol_error(trk_link_protocol_error),
      .link_axi_accept        (link_axi_accept),
      .link_axi_reject        (link_axi_reject),
      .link_drain             (link_drain),
      .link_reset             (link_reset),
      .trk_link_idle          (trk_link_idle),
      .trk_link_lost_pending  (trk_link_lost_pending),
      .lbuf_link_dat_pending  (lbuf_link_dat_pending),
      .lbuf_link_dat_free     (lbuf_link_dat_free),
      .ras_link_control       (ras_link_control),
      .link_ras_state         (link_ras_state),
      .link_ras_parity_error  (link_ras_parity_error),
      .link_ras_protocol_error(link_ras_protocol_error)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  //--------------------------------------------------------------------------
  // Flit model
  //--------------------------------------------------------------------------

  // Even parity bit per 64 payload bits
  function automatic logic [15:0] even_parity(logic [1023:0] bits, int groups);
    logic [15:0] parity;
    parity = '0;
    for (int i = 0; i < groups; i++) parity[i] = ^bits[64*i+:64];
    return parity;
  endfunction

  function automatic req_flit_t model_req_flit(req_msg_t [1:0] msg);
    req_flit_t flit;
    flit = '0;
    flit.payload.slot = msg;
    flit.parity = ReqParityWidth'(even_parity(1024'(flit.payload), ReqParityWidth));
    return flit;
  endfunction

  function automatic rsp_flit_t model_rsp_flit(rsp_msg_t first, rsp_msg_t second);
    rsp_flit_t flit;
    flit = '0;
    flit.payload.slot[0] = first;
    flit.payload.slot[1] = second;
    flit.parity = RspParityWidth'(even_parity(1024'(flit.payload), RspParityWidth));
    return flit;
  endfunction

  // One DAT flit of a line as the coherent port chapter lays it out
  function automatic dat_flit_t model_dat_flit(dat_line_t line, int beat);
    dat_flit_t flit;
    flit = '0;
    flit.payload.header = line.header;
    flit.payload.header.beat = (Beats > 1) ? 1'(beat) : 1'b0;
    flit.payload.header.poison = '0;
    for (int w = 0; w < BeatWords; w++) begin
      flit.payload.header.poison[w] = line.poison[BeatWords*beat+w];
    end
    for (int b = 0; b < BeatByteCount; b++) begin
      flit.payload.byte_mask[b] = (line.header.opcode == DAT_WRITE_PTL) ?
          line.byte_mask[BeatByteCount*beat+b] : 1'b1;
    end
    flit.payload.data = line.data[DataWidth*beat+:DataWidth];
    flit.parity = DatParityWidth'(even_parity(1024'(flit.payload), DatParityWidth));
    return flit;
  endfunction

  //--------------------------------------------------------------------------
  // Test state
  //--------------------------------------------------------------------------

  string       test_name;
  int unsigned seed;
  rim_random   random;
  longint      cycle;

  // Knobs
  int          req_percent;
  int          ack_percent;
  int          snoop_resp_percent;
  int          snoop_data_percent;
  int          wb_percent;
  int          rx_rsp_percent;
  int          rx_snp_percent;
  int          rx_dat_percent;
  int          parity_percent;
  int          snoop_invalid_percent;
  int          violation_percent;
  int          mesh_return_percent;
  int          snoop_return_percent;
  int          mesh_credit_count     [3];
  bit          traffic_on;
  bit          mesh_hold_credits;

  // Credits the bridge holds, as counted by the mesh
  int          bridge_tx_credits     [3];

  // Credits the mesh holds for each receive channel of the bridge
  int          mesh_rx_credits       [3];
  int          mesh_owed             [3];
  int          snoop_returns_due;

  // Delivered fabric lines that the line buffer has not yet freed
  int          lines_to_free;

  // Expected outputs
  req_flit_t   expect_req            [$];
  rsp_flit_t   expect_rsp            [$];
  dat_flit_t   expect_dat            [$];
  dat_line_t   dat_line_q;
  int          dat_beats_left;
  typedef struct {
    longint         due;
    rsp_msg_t [1:0] msg;
  } rsp_pair_t;
  rsp_pair_t expect_trk  [$];
  rsp_pair_t expect_grant[$];
  typedef struct {
    longint   due;
    snp_msg_t msg;
  } snoop_expect_t;
  snoop_expect_t expect_snoop[$];
  typedef struct {
    longint    due;
    dat_line_t line;
  } line_expect_t;
  line_expect_t expect_line[$];
  typedef struct {
    longint    due;
    err_code_e code;
  } error_expect_t;
  error_expect_t expect_error          [$];

  // Receive state
  int            rx_beat;
  dat_line_t     rx_line;
  longint        state_since;
  longint        error_since;
  longint        idle_since;

  // Counters
  int            count_req;
  int            count_rsp;
  int            count_dat;
  int            count_rx_rsp;
  int            count_rx_snp;
  int            count_rx_dat;
  int            count_errors;
  int            count_parity_events;
  int            count_protocol_events;
  int            count_error_pairs;
  int            count_activations;
  int            count_bad;

  // An SNP flit seen in the last cycle while the link was open
  bit            snoop_arrived_last;

  // Refusals per home still owed a grant, as the bridge counts them and as the mesh sends them
  localparam int unsigned RefusalLimit = 2 * NumTrackers - 1;
  int        model_refusals         [NumHomes];
  bit        model_refusal_full     [NumHomes];
  bit        model_grant_check;
  int        mesh_owed_grants       [NumHomes];
  int        count_grants_early;
  int        count_grants_delivered;

  // Directed RSP and DAT flits, sent ahead of random traffic
  rsp_flit_t forced_rsp             [       $];
  dat_flit_t forced_dat             [       $];

  // The last fabric line delivered, and the count of lines
  dat_line_t last_rx_line;
  int        count_rx_lines;

  // Stimulus flags set by directed tests
  bit        snoop_hold;
  bit        force_snoop;
  bit        force_dat_mismatch;
  bit        force_bad_slot;
  bit        force_parity;
  int        force_channel;

  //--------------------------------------------------------------------------
  // Random messages
  //--------------------------------------------------------------------------

  function automatic logic [LineWidth-1:0] random_line_data();
    logic [LineWidth-1:0] data;
    for (int i = 0; i < LineWidth / 64; i++) data[64*i+:64] = random.next64();
    return data;
  endfunction

  function automatic txn_id_t random_tag();
    return txn_id_t'(random.below(1 << TagWidth));
  endfunction

  function automatic req_msg_t random_req(bit valid);
    req_msg_t msg;
    msg.valid = valid;
    msg.opcode = req_opcode_e'(random.below(6));
    msg.credited = random.chance(20);
    msg.line_addr = line_addr_t'(random.next64());
    msg.home = home_of(msg.line_addr);
    msg.txn_id = random_tag();
    return msg;
  endfunction

  function automatic rsp_msg_t random_out_rsp(rsp_opcode_e opcode);
    rsp_msg_t msg;
    msg.valid = 1'b1;
    msg.opcode = opcode;
    msg.err = RESP_OK;
    msg.home = home_t'(random.below(NumHomes));
    msg.txn_id = txn_id_t'(random.below(1024));
    return msg;
  endfunction

  function automatic dat_line_t random_out_line(bit snoop);
    dat_line_t line;
    line = '0;
    line.header.opcode = snoop ? DAT_SNP_RESP_DATA : dat_opcode_e'(2 + random.below(3));
    line.header.err = RESP_OK;
    line.header.home = home_t'(random.below(NumHomes));
    line.header.txn_id = snoop ? txn_id_t'(random.below(1024)) : random_tag();
    line.header.beat = 1'b0;
    line.header.poison = '0;
    line.byte_mask = line_mask_t'(random.next64());
    line.poison = line_poison_t'(random.below(256));
    line.data = random_line_data();
    return line;
  endfunction

  // A received response that the checks accept
  function automatic rsp_msg_t random_in_rsp(bit valid);
    rsp_msg_t msg;
    int       choice;
    msg.valid = valid;
    choice = random.below(100);
    msg.opcode = (choice < 40) ? RSP_COMP : ((choice < 65) ? RSP_COMP_DBID :
                                             ((choice < 85) ? RSP_RETRY_ACK : RSP_CREDIT_GRANT));
    msg.err = RESP_OK;
    if ((msg.opcode == RSP_COMP || msg.opcode == RSP_RETRY_ACK) && random.chance(15)) begin
      msg.err = resp_err_e'(1 + random.below(2));
    end
    msg.home   = home_t'(random.below(NumHomes));
    msg.txn_id = (msg.opcode == RSP_CREDIT_GRANT) ? '0 : random_tag();

    // A home grants only after its RetryAck
    if (msg.opcode == RSP_CREDIT_GRANT) begin
      int owing[$];
      foreach (mesh_owed_grants[h]) if (mesh_owed_grants[h] > 0) owing.push_back(h);
      if (owing.size() == 0) begin
        msg.opcode = RSP_COMP;
        msg.txn_id = random_tag();
      end else begin
        msg.home = home_t'(owing[random.below(owing.size())]);
      end
    end
    return msg;
  endfunction

  // A CreditGrant from a home that owes none
  function automatic rsp_msg_t early_grant();
    rsp_msg_t msg;
    int       quiet[$];
    msg = '0;
    msg.valid = 1'b1;
    msg.opcode = RSP_CREDIT_GRANT;
    msg.err = RESP_OK;
    foreach (mesh_owed_grants[h]) if (mesh_owed_grants[h] == 0) quiet.push_back(h);
    if (quiet.size() == 0) begin
      msg.err = resp_err_e'(2'd3);
    end else begin
      msg.home = home_t'(quiet[random.below(quiet.size())]);
    end
    return msg;
  endfunction

  // Keep the mesh's count of grants owed for a message it sends
  function automatic void owe_update(rsp_msg_t msg);
    if (!msg.valid || rsp_slot_bad(msg)) return;
    if (msg.opcode == RSP_RETRY_ACK) mesh_owed_grants[msg.home]++;
    if (msg.opcode == RSP_CREDIT_GRANT && mesh_owed_grants[msg.home] > 0) begin
      mesh_owed_grants[msg.home]--;
    end
  endfunction

  // A received response that breaks one rule of the incoming-message checks
  // The Large build's tag fills txn_id, so only the Small build can set a bit above it.
  function automatic rsp_msg_t bad_in_rsp();
    rsp_msg_t msg;
    if (random.chance(20)) return early_grant();
    msg = random_in_rsp(1'b1);
    unique case (random.below(
        (TagWidth < TxnIdWidth) ? 5 : 4
    ))
      0: msg.opcode = rsp_opcode_e'(4 + random.below(4));
      1: msg.err = resp_err_e'(2'd3);
      2: begin
        msg.opcode = RSP_COMP_DBID;
        msg.err = resp_err_e'(1 + random.below(2));
      end
      3: begin
        msg.opcode = RSP_CREDIT_GRANT;
        msg.err = resp_err_e'(1 + random.below(2));
      end
      default: begin
        msg.opcode = RSP_COMP;
        msg.txn_id = msg.txn_id | txn_id_t'(1 << (TagWidth + random.below(TxnIdWidth - TagWidth)));
      end
    endcase
    return msg;
  endfunction

  //--------------------------------------------------------------------------
  // Monitor and model, sampled at each rising edge
  //--------------------------------------------------------------------------

  function automatic bit state_open(link_state_e state);
    return (state == LINK_UP) || (state == LINK_DRAIN);
  endfunction

  // Inputs that decide the next link state
  typedef struct {
    bit          valid;
    link_state_e state;
    bit          hold_down;
    bit          drain_request;
    bit          ack;
    bit          idle;
    longint      drain_limit;
  } step_inputs_t;

  step_inputs_t last_step;

  // Check one link state step against the rules of link activation
  task automatic check_state_step(step_inputs_t step, link_state_e next);
    string label;
    label = $sformatf("cycle %0d: link %s to %s", cycle, step.state.name(), next.name());
    unique case (step.state)
      LINK_DOWN: begin
        rim_check::check(next == (step.hold_down ? LINK_DOWN : LINK_ACTIVATING), {
                         label, ", hold_down decides"});
      end
      LINK_ACTIVATING: begin
        rim_check::check(next == (step.ack ? LINK_UP : LINK_ACTIVATING), {
                         label, ", the acknowledge decides"});
      end
      LINK_UP: begin
        if (step.drain_request || step.hold_down) begin
          rim_check::check(next == LINK_DRAIN, {label, ", a drain was requested"});
        end else if (next != LINK_UP) begin
          rim_check::check(next == LINK_DRAIN && error_since >= 0, {
                           label, " without an error or a request"});
        end else begin
          rim_check::check(error_since < 0 || cycle - error_since <= ErrorLatencyLimit, {
                           label, ", a link error did not start the drain"});
        end
      end
      LINK_DRAIN: begin
        // The timeout counts from the first cycle of the drain, within one cycle
        if (next == LINK_DRAIN) begin
          rim_check::check(!step.idle, {label, ", the trackers are idle"});
          rim_check::check(step.drain_limit == 0 || cycle - state_since < step.drain_limit + 2, {
                           label, ", the drain timeout passed"});
        end else begin
          rim_check::check(
              next == LINK_DEACTIVATE && (step.idle || (step.drain_limit != 0 &&
                                                        cycle - state_since >= step.drain_limit - 1)),
              {label, " before idle or timeout"});
        end
      end
      LINK_DEACTIVATE: begin
        rim_check::check(next == (step.ack ? LINK_DEACTIVATE : LINK_RESET), {
                         label, ", the acknowledge decides"});
      end
      LINK_RESET: rim_check::check(next == LINK_DOWN, label);
      default: rim_check::check(1'b0, label);
    endcase
  endtask

  // Compare one expected receive output, or time it out
  task automatic check_rsp_pair(ref rsp_pair_t queue[$], input rsp_msg_t [1:0] seen,
                                input string name);
    if (seen[0].valid || seen[1].valid) begin
      if (queue.size() == 0) begin
        rim_check::check(1'b0, $sformatf("cycle %0d: unexpected %s %p", cycle, name, seen));
      end else begin
        rsp_pair_t front;
        // Name a dropped message before comparing the next one
        while (queue.size() > 1 && queue[0].msg != seen && queue[1].msg == seen) begin
          rim_check::check(1'b0, $sformatf(
                           "cycle %0d: %s %p not delivered", cycle, name, queue[0].msg));
          void'(queue.pop_front());
        end
        front = queue.pop_front();
        for (int i = 0; i < 2; i++) begin
          rim_check::check(
              seen[i].valid == front.msg[i].valid && (!seen[i].valid || seen[i] == front.msg[i]),
              $sformatf(
              "cycle %0d: %s slot %0d %p, expected %p", cycle, name, i, seen[i], front.msg[i]));
        end
      end
    end
    if (queue.size() != 0 && queue[0].due < cycle) begin
      rim_check::check(1'b0, $sformatf("cycle %0d: %s %p not delivered", cycle, name, queue[0].msg
                       ));
      void'(queue.pop_front());
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      last_step.valid = 1'b0;
      snoop_arrived_last = 1'b0;
      state_since = cycle;
      error_since = -1;
      rx_beat = 0;
    end else begin
      cycle++;
      monitor_cycle();
    end
  end

  task automatic monitor_cycle();
    link_state_e state;
    bit          open;
    bit          tx_open;
    bit          rx_open;
    bit          dat_send;
    bit          req_send;
    bit          snoop_go;
    bit          ack_go;
    bit          dat_take_snoop;
    bit          dat_take_wb;
    bit          busy;
    bit          closed;

    state = link_ras_state;
    if (!last_step.valid) begin
      rim_check::check(state == LINK_DOWN, $sformatf(
                       "cycle %0d: link leaves reset in %s", cycle, state.name()));
    end else begin
      check_state_step(last_step, state);
    end
    if (!last_step.valid || state != last_step.state) begin
      if (state == LINK_UP) begin
        count_activations++;
        model_grant_check = 1'b1;
        foreach (model_refusals[h]) begin
          model_refusals[h] = 0;
          model_refusal_full[h] = 1'b0;
        end
      end
      state_since = cycle;
      if (state != LINK_UP) error_since = -1;
    end
    open = state_open(state);
    rx_open = open;

    // A CompAck or write-back line offered while the link is reset, down or
    // activating belongs to no live transaction and is taken and dropped
    closed = state inside {LINK_RESET, LINK_DOWN, LINK_ACTIVATING};

    // Link outputs of the state
    rim_check::check(rim_mesh_link_req == (state inside {LINK_ACTIVATING, LINK_UP, LINK_DRAIN}),
                     $sformatf(
                     "cycle %0d: link request %0b in %s", cycle, rim_mesh_link_req, state.name()));
    rim_check::check(link_drain == (state == LINK_DRAIN), $sformatf(
                     "cycle %0d: link_drain %0b in %s", cycle, link_drain, state.name()));
    rim_check::check(link_reset == (state == LINK_RESET), $sformatf(
                     "cycle %0d: link_reset %0b in %s", cycle, link_reset, state.name()));
    rim_check::check(!link_axi_accept || state == LINK_UP, $sformatf(
                     "cycle %0d: AXI accepted in %s", cycle, state.name()));
    rim_check::check(
        link_axi_accept || state != LINK_UP || ras_link_control.hold_down ||
                         ras_link_control.drain_request,
        $sformatf("cycle %0d: AXI refused with the link up", cycle));
    rim_check::check(link_axi_reject == (state == LINK_DOWN && ras_link_control.hold_down),
                     $sformatf(
                     "cycle %0d: AXI reject %0b in %s", cycle, link_axi_reject, state.name()));

    //------------------------------------------------------------------------
    // Transmit
    //------------------------------------------------------------------------

    // Nothing is handed over in the drain's last cycle at the timeout, since
    // its flit would be on the wire after the request fell
    tx_open = open && !(state == LINK_DRAIN && ras_link_control.drain_timeout != '0 &&
                        cycle - state_since >= longint'(ras_link_control.drain_timeout) * DrainUnit);

    // REQ: sent only with a credit, and whenever a credit is held
    req_send = req_link_valid && link_req_ready;
    rim_check::check(!link_req_ready || (tx_open && bridge_tx_credits[ChannelReq] > 0), $sformatf(
                     "cycle %0d: REQ ready with %0d credits in %s",
                     cycle,
                     bridge_tx_credits[ChannelReq],
                     state.name()
                     ));
    rim_check::check(
        !req_link_valid || !tx_open || bridge_tx_credits[ChannelReq] == 0 || link_req_ready,
        $sformatf("cycle %0d: REQ held with %0d credits", cycle, bridge_tx_credits[ChannelReq]));
    if (req_send) begin
      expect_req.push_back(model_req_flit(req_link_msg));
      bridge_tx_credits[ChannelReq]--;
    end

    // RSP: a SnpResp may spend the last credits, a lone CompAck leaves the reserve
    snoop_go = snp_link_resp.valid && link_snp_resp_ready;
    ack_go   = trk_link_comp_ack.valid && link_trk_comp_ack_ready && !closed;
    rim_check::check(!link_snp_resp_ready || (tx_open && bridge_tx_credits[ChannelRsp] > 0),
                     $sformatf("cycle %0d: SnpResp sent without a credit", cycle));
    rim_check::check(
        !snp_link_resp.valid || !tx_open || bridge_tx_credits[ChannelRsp] == 0 || link_snp_resp_ready,
        $sformatf("cycle %0d: SnpResp held with %0d credits", cycle, bridge_tx_credits[ChannelRsp]
        ));
    rim_check::check(!trk_link_comp_ack.valid || !closed || link_trk_comp_ack_ready, $sformatf(
                     "cycle %0d: CompAck kept in %s", cycle, state.name()));
    rim_check::check(
        !link_trk_comp_ack_ready || closed || (tx_open && (snoop_go ||
                                                  bridge_tx_credits[ChannelRsp] > int'(SnoopReserveCredits))),
        $sformatf("cycle %0d: CompAck sent into the snoop reserve", cycle));
    rim_check::check(
        !trk_link_comp_ack.valid || !tx_open || link_trk_comp_ack_ready ||
                         (!snp_link_resp.valid &&
                          bridge_tx_credits[ChannelRsp] <= int'(SnoopReserveCredits)) ||
                         (snp_link_resp.valid && bridge_tx_credits[ChannelRsp] == 0),
        $sformatf("cycle %0d: CompAck held with %0d credits", cycle, bridge_tx_credits[ChannelRsp]
        ));
    if (snoop_go || ack_go) begin
      rsp_msg_t empty;
      empty = '0;
      if (snoop_go) begin
        expect_rsp.push_back(model_rsp_flit(snp_link_resp, ack_go ? trk_link_comp_ack : empty));
      end else begin
        expect_rsp.push_back(model_rsp_flit(trk_link_comp_ack, empty));
      end
      bridge_tx_credits[ChannelRsp]--;
    end

    // DAT: a line starts only with credits for all of its flits
    busy = (dat_beats_left > 0);
    dat_take_snoop = lbuf_link_snp_valid && link_lbuf_snp_ready;
    dat_take_wb = lbuf_link_wb_valid && link_lbuf_wb_ready && !closed;
    rim_check::check(!lbuf_link_wb_valid || !closed || link_lbuf_wb_ready, $sformatf(
                     "cycle %0d: write-back line kept in %s", cycle, state.name()));
    rim_check::check(!(link_lbuf_snp_ready && link_lbuf_wb_ready), $sformatf(
                     "cycle %0d: two DAT lines taken at once", cycle));
    rim_check::check(
        !link_lbuf_snp_ready || (tx_open && !busy && bridge_tx_credits[ChannelDat] >= int'(Beats)),
        $sformatf(
        "cycle %0d: snoop data taken with %0d credits", cycle, bridge_tx_credits[ChannelDat]));
    rim_check::check(
        !link_lbuf_wb_ready || closed || (tx_open && !busy && !lbuf_link_snp_valid &&
                                             bridge_tx_credits[ChannelDat] >=
                                             int'(Beats + ReserveFlits)),
        $sformatf(
        "cycle %0d: write-back data taken with %0d credits", cycle, bridge_tx_credits[ChannelDat]));
    rim_check::check(
        !lbuf_link_snp_valid || !tx_open || busy ||
                         bridge_tx_credits[ChannelDat] < int'(Beats) || link_lbuf_snp_ready,
        $sformatf(
        "cycle %0d: snoop data held with %0d credits", cycle, bridge_tx_credits[ChannelDat]));
    rim_check::check(
        !lbuf_link_wb_valid || lbuf_link_snp_valid || !tx_open || busy ||
                         bridge_tx_credits[ChannelDat] < int'(Beats + ReserveFlits) ||
                         link_lbuf_wb_ready,
        $sformatf(
        "cycle %0d: write-back data held with %0d credits", cycle, bridge_tx_credits[ChannelDat]));
    // A line's later flits wait while the link is closing, and the link reset drops them
    dat_send = (busy && tx_open) || dat_take_snoop || dat_take_wb;
    if (busy && tx_open) begin
      expect_dat.push_back(model_dat_flit(dat_line_q, Beats - dat_beats_left));
      bridge_tx_credits[ChannelDat]--;
      dat_beats_left--;
    end else if (dat_take_snoop || dat_take_wb) begin
      dat_line_q = dat_take_snoop ? lbuf_link_snp_dat : lbuf_link_wb_dat;
      expect_dat.push_back(model_dat_flit(dat_line_q, 0));
      bridge_tx_credits[ChannelDat]--;
      dat_beats_left = Beats - 1;
    end

    // Flits on the mesh side, each one cycle after its handshake, and only
    // while the link request is high
    rim_check::check(
        rim_mesh_link_req || !(rim_mesh_req_valid || rim_mesh_rsp_valid || rim_mesh_dat_valid),
        $sformatf("cycle %0d: flit sent with the link request low in %s", cycle, state.name()));
    if (rim_mesh_req_valid) begin
      count_req++;
      mesh_owed[ChannelReq]++;
      if (expect_req.size() == 0) begin
        rim_check::check(1'b0, $sformatf("cycle %0d: REQ flit without a request", cycle));
      end else begin
        req_flit_t expected;
        expected = expect_req.pop_front();
        rim_check::check(rim_mesh_req_flit == expected, $sformatf(
                         "cycle %0d: REQ flit %h, expected %h", cycle, rim_mesh_req_flit, expected
                         ));
      end
    end
    rim_check::check(expect_req.size() <= 1, $sformatf("cycle %0d: REQ flit missing", cycle));
    if (rim_mesh_rsp_valid) begin
      count_rsp++;
      mesh_owed[ChannelRsp]++;
      rim_check::check(rim_mesh_rsp_flit.payload.slot[0].valid, $sformatf(
                       "cycle %0d: RSP flit with slot 0 empty", cycle));
      if (expect_rsp.size() == 0) begin
        rim_check::check(1'b0, $sformatf("cycle %0d: RSP flit without a message", cycle));
      end else begin
        rsp_flit_t expected;
        expected = expect_rsp.pop_front();
        rim_check::check(rim_mesh_rsp_flit == expected, $sformatf(
                         "cycle %0d: RSP flit %h, expected %h", cycle, rim_mesh_rsp_flit, expected
                         ));
      end
    end
    rim_check::check(expect_rsp.size() <= 1, $sformatf("cycle %0d: RSP flit missing", cycle));
    if (rim_mesh_dat_valid) begin
      count_dat++;
      mesh_owed[ChannelDat]++;
      if (expect_dat.size() == 0) begin
        rim_check::check(1'b0, $sformatf("cycle %0d: DAT flit without a line", cycle));
      end else begin
        dat_flit_t expected;
        expected = expect_dat.pop_front();
        rim_check::check(rim_mesh_dat_flit == expected, $sformatf(
                         "cycle %0d: DAT flit header %h mask %h, expected %h mask %h",
                         cycle,
                         rim_mesh_dat_flit.payload.header,
                         rim_mesh_dat_flit.payload.byte_mask,
                         expected.payload.header,
                         expected.payload.byte_mask
                         ));
      end
    end
    rim_check::check(expect_dat.size() <= 1, $sformatf("cycle %0d: DAT flit missing", cycle));

    // Mesh credits to the bridge; the link reset voids them
    if (mesh_rim_req_credit) bridge_tx_credits[ChannelReq]++;
    if (mesh_rim_rsp_credit) bridge_tx_credits[ChannelRsp]++;
    if (mesh_rim_dat_credit) bridge_tx_credits[ChannelDat]++;
    foreach (bridge_tx_credits[c]) begin
      rim_check::check(bridge_tx_credits[c] <= int'(MaxCredits), $sformatf(
                       "cycle %0d: the mesh gave more than %0d credits", cycle, MaxCredits));
    end

    //------------------------------------------------------------------------
    // Receive
    //------------------------------------------------------------------------

    check_rsp_pair(expect_trk, link_trk_rsp, "tracker response");
    check_rsp_pair(expect_grant, link_req_grant, "credit grant");
    count_grants_delivered += int'(link_req_grant[0].valid) + int'(link_req_grant[1].valid);

    if (link_snp_snoop.valid) begin
      if (expect_snoop.size() == 0) begin
        rim_check::check(1'b0, $sformatf("cycle %0d: unexpected snoop", cycle));
      end else begin
        snoop_expect_t front;
        front = expect_snoop.pop_front();
        rim_check::check(link_snp_snoop == front.msg, $sformatf(
                         "cycle %0d: snoop %p, expected %p", cycle, link_snp_snoop, front.msg));
      end
      snoop_returns_due++;
    end
    if (expect_snoop.size() != 0 && expect_snoop[0].due < cycle) begin
      rim_check::check(1'b0, $sformatf("cycle %0d: snoop not delivered", cycle));
      void'(expect_snoop.pop_front());
    end

    if (link_rx_dat_valid) begin
      last_rx_line = link_rx_dat_line;
      count_rx_lines++;
      // The line buffer drops a fill that arrives with the link reset
      if (!link_reset) lines_to_free++;
      if (expect_line.size() == 0) begin
        rim_check::check(1'b0, $sformatf("cycle %0d: unexpected fabric data", cycle));
      end else begin
        line_expect_t front;
        front = expect_line.pop_front();
        rim_check::check(
            link_rx_dat_line.header.opcode == front.line.header.opcode &&
                             link_rx_dat_line.header.err == front.line.header.err &&
                             link_rx_dat_line.header.home == front.line.header.home &&
                             link_rx_dat_line.header.txn_id == front.line.header.txn_id,
            $sformatf(
            "cycle %0d: fabric data header %p, expected %p",
            cycle,
            link_rx_dat_line.header,
            front.line.header
            ));
        rim_check::check(link_rx_dat_line.poison == front.line.poison, $sformatf(
                         "cycle %0d: fabric data poison %h, expected %h",
                         cycle,
                         link_rx_dat_line.poison,
                         front.line.poison
                         ));
        rim_check::check(link_rx_dat_line.data == front.line.data, $sformatf(
                         "cycle %0d: fabric data differs", cycle));
      end
    end
    if (expect_line.size() != 0 && expect_line[0].due < cycle) begin
      rim_check::check(1'b0, $sformatf("cycle %0d: fabric data not delivered", cycle));
      void'(expect_line.pop_front());
    end

    // Errors of one code found in one cycle come as one event on that code's port
    if (link_ras_parity_error.valid && link_ras_protocol_error.valid) count_error_pairs++;
    check_error_port(link_ras_parity_error, ERR_LINK_PARITY);
    check_error_port(link_ras_protocol_error, ERR_LINK_PROTOCOL);
    for (int i = expect_error.size() - 1; i >= 0; i--) begin
      if (expect_error[i].due <= cycle) begin
        rim_check::check(1'b0, $sformatf(
                         "cycle %0d: link error %s due at %0d not reported",
                         cycle,
                         expect_error[i].code.name(),
                         expect_error[i].due
                         ));
        expect_error.delete(i);
      end
    end

    // Flits that arrive now
    // A tracker's error is found in the cycle that checks the RSP flit of this
    // cycle, and a flit's error one cycle later, so the tracker's error stops
    // the grant check first.
    if (trk_link_protocol_error) note_error(ERR_LINK_PROTOCOL, TrackerErrorLatency);
    if (mesh_rim_rsp_valid) receive_rsp(rx_open);
    if (mesh_rim_snp_valid) receive_snp(rx_open);
    if (mesh_rim_dat_valid) receive_dat(rx_open);

    // Bridge credits to the mesh
    if (rim_mesh_rsp_credit) mesh_rx_credits[ChannelRsp]++;
    if (rim_mesh_dat_credit) mesh_rx_credits[ChannelDat]++;
    if (rim_mesh_snp_credit) mesh_rx_credits[ChannelSnp]++;
    rim_check::check(
        mesh_rx_credits[ChannelRsp] <= int'(BridgeRspDepth) &&
                         mesh_rx_credits[ChannelDat] <= int'(BridgeDatDepth) &&
                         mesh_rx_credits[ChannelSnp] <= int'(BridgeSnpDepth),
        $sformatf(
        "cycle %0d: the bridge gave more credits than its buffers, %p", cycle, mesh_rx_credits));
    rim_check::check(
        !(rim_mesh_rsp_credit || rim_mesh_dat_credit || rim_mesh_snp_credit) ||
                         (rim_mesh_link_req && state inside {LINK_UP, LINK_DRAIN}),
        $sformatf("cycle %0d: credit given in %s", cycle, state.name()));

    // Inputs of this cycle decide the next state
    last_step.valid = 1'b1;
    last_step.state = state;
    last_step.hold_down = ras_link_control.hold_down;
    last_step.drain_request = ras_link_control.drain_request;
    last_step.ack = mesh_rim_link_ack;
    // The drain also waits for lines in the line buffer, for a line's flits on
    // the wire and for every snoop from its flit to its answer, and it ends
    // only in a cycle in which no flit is handed over
    last_step.idle = trk_link_idle && !lbuf_link_dat_pending && !busy && snp_link_idle &&
        !mesh_rim_snp_valid && !snoop_arrived_last && !req_send && !snoop_go && !ack_go &&
        !dat_send;
    snoop_arrived_last = open && mesh_rim_snp_valid;
    last_step.drain_limit = longint'(ras_link_control.drain_timeout) * DrainUnit;

    // The link reset voids every credit and the receive state
    if (state == LINK_RESET) begin
      foreach (bridge_tx_credits[c]) bridge_tx_credits[c] = 0;
      rx_beat = 0;
      dat_beats_left = 0;
    end
  endtask

  // Incoming flits against the incoming-message checks
  function automatic bit rsp_slot_bad(rsp_msg_t msg);
    if (!msg.valid) return 1'b0;
    if (msg.err == resp_err_e'(2'd3)) return 1'b1;
    unique case (msg.opcode)
      RSP_COMP, RSP_RETRY_ACK: return |(msg.txn_id >> TagWidth);
      RSP_COMP_DBID: return (msg.err != RESP_OK) || |(msg.txn_id >> TagWidth);
      RSP_CREDIT_GRANT: return msg.err != RESP_OK;
      default: return 1'b1;
    endcase
  endfunction

  task automatic note_error(err_code_e code, int unsigned latency = FlitErrorLatency);
    expect_error.push_back('{due: cycle + latency, code: code});
    model_grant_check = 1'b0;
    if (link_ras_state == LINK_UP && error_since < 0) error_since = cycle;
  endtask

  // Match an error event with the errors expected in its cycle
  task automatic check_error_port(err_event_t seen, err_code_e code);
    bit matched;
    if (!seen.valid) return;
    count_errors++;
    if (code == ERR_LINK_PARITY) count_parity_events++;
    else count_protocol_events++;
    rim_check::check(seen.code == code, $sformatf(
                     "cycle %0d: %s port carries %s", cycle, code.name(), seen.code.name()));
    rim_check::check(seen.stream == '0 && seen.idx == '0 && seen.line_addr == '0, $sformatf(
                     "cycle %0d: link error fields that do not apply are not zero", cycle));
    matched = 1'b0;
    for (int i = expect_error.size() - 1; i >= 0; i--) begin
      if (expect_error[i].code == code && expect_error[i].due == cycle) begin
        expect_error.delete(i);
        matched = 1'b1;
      end
    end
    rim_check::check(matched, $sformatf("cycle %0d: unexpected link error %s", cycle, code.name()));
  endtask

  task automatic receive_rsp(bit open);
    rsp_flit_t flit;
    rsp_pair_t to_trk;
    rsp_pair_t to_grant;
    bit        parity_ok;
    bit        early     [2];
    flit = mesh_rim_rsp_flit;
    mesh_rx_credits[ChannelRsp]--;
    if (!open) return;
    count_rx_rsp++;
    parity_ok = (even_parity(1024'(flit.payload), RspParityWidth) == 16'(flit.parity));
    if (!parity_ok) begin
      note_error(ERR_LINK_PARITY);
      return;
    end
    to_trk.due = cycle + RxLatencyLimit;
    to_grant.due = cycle + RxLatencyLimit;
    early = '{default: 1'b0};
    for (int i = 0; i < 2; i++) begin
      rsp_msg_t msg;
      msg = flit.payload.slot[i];

      // Count refusals, and find a grant that overtook its RetryAck
      if (msg.valid && !rsp_slot_bad(msg) && msg.opcode == RSP_RETRY_ACK) begin
        if (model_refusals[msg.home] == RefusalLimit) model_refusal_full[msg.home] = 1'b1;
        else model_refusals[msg.home]++;
      end
      if (msg.valid && !rsp_slot_bad(msg) && msg.opcode == RSP_CREDIT_GRANT) begin
        if (model_refusals[msg.home] != 0) begin
          model_refusals[msg.home]--;
        end else begin
          early[i] = model_grant_check && !model_refusal_full[msg.home];
        end
      end
      if (early[i]) count_grants_early++;

      // Each slot goes on alone; a bad message is dropped
      to_trk.msg[i] = msg;
      to_grant.msg[i] = msg;
      to_trk.msg[i].valid = msg.valid && !rsp_slot_bad(msg) && msg.opcode != RSP_CREDIT_GRANT;
      to_grant.msg[i].valid = msg.valid && !rsp_slot_bad(msg) && msg.opcode == RSP_CREDIT_GRANT &&
          !early[i];
    end
    if (rsp_slot_bad(
            flit.payload.slot[0]
        ) || rsp_slot_bad(
            flit.payload.slot[1]
        ) || early[0] || early[1]) begin
      note_error(ERR_LINK_PROTOCOL);
    end
    if (to_trk.msg[0].valid || to_trk.msg[1].valid) expect_trk.push_back(to_trk);
    if (to_grant.msg[0].valid || to_grant.msg[1].valid) expect_grant.push_back(to_grant);
  endtask

  task automatic receive_snp(bit open);
    snp_flit_t flit;
    flit = mesh_rim_snp_flit;
    mesh_rx_credits[ChannelSnp]--;
    if (!open) return;
    count_rx_snp++;
    if (even_parity(1024'(flit.payload), SnpParityWidth) != 16'(flit.parity)) begin
      note_error(ERR_LINK_PARITY);
      return;
    end
    if (!flit.payload.msg.valid) begin
      return;
    end
    expect_snoop.push_back('{due: cycle + RxLatencyLimit, msg: flit.payload.msg});
  endtask

  task automatic receive_dat(bit open);
    dat_flit_t   flit;
    dat_header_t header;
    bit          parity_ok;
    bit          header_ok;
    bit          last_poisoned;
    flit   = mesh_rim_dat_flit;
    header = flit.payload.header;
    mesh_rx_credits[ChannelDat]--;
    if (!open) return;
    count_rx_dat++;
    parity_ok = (even_parity(1024'(flit.payload), DatParityWidth) == 16'(flit.parity));
    header_ok = header.opcode == DAT_COMP_DATA && header.err != resp_err_e'(2'd3) &&
        !(|(header.txn_id >> TagWidth)) && (Beats == 1 || int'(header.beat) == rx_beat) &&
        (rx_beat == 0 || (header.txn_id == rx_line.header.txn_id &&
                          header.home == rx_line.header.home));
    // The Small build's last flit goes on with a parity error, its half poisoned
    last_poisoned = Beats > 1 && rx_beat == int'(Beats) - 1 && !parity_ok;
    // A dropped flit ends its unfinished line
    if (!parity_ok && !last_poisoned) begin
      note_error(ERR_LINK_PARITY);
      rx_beat = 0;
      return;
    end

    // Keep the first flit's header, err included, since this header is not checked
    if (last_poisoned) begin
      note_error(ERR_LINK_PARITY);
      for (int w = 0; w < BeatWords; w++) rx_line.poison[BeatWords*rx_beat+w] = 1'b1;
      rx_line.data[DataWidth*rx_beat+:DataWidth] = flit.payload.data;
      expect_line.push_back('{due: cycle + RxLatencyLimit, line: rx_line});
      rx_beat = 0;
      return;
    end

    if (!header_ok) begin
      note_error(ERR_LINK_PROTOCOL);
      rx_beat = 0;
      return;
    end
    if (rx_beat == 0) begin
      rx_line = '0;
      rx_line.header = header;
    end else if (header.err != RESP_OK) begin
      // The error of the second flit applies to the whole line
      rx_line.header.err = header.err;
    end
    for (int w = 0; w < BeatWords; w++) rx_line.poison[BeatWords*rx_beat+w] = header.poison[w];
    rx_line.data[DataWidth*rx_beat+:DataWidth] = flit.payload.data;
    if (rx_beat == int'(Beats) - 1) begin
      expect_line.push_back('{due: cycle + RxLatencyLimit, line: rx_line});
      rx_beat = 0;
    end else begin
      rx_beat++;
    end
  endtask

  //--------------------------------------------------------------------------
  // Drivers, at each falling edge
  //--------------------------------------------------------------------------

  // Handshakes seen at the last rising edge
  bit link_req_ready_seen;
  bit snoop_resp_ready_seen;
  bit ack_ready_seen;
  bit snoop_data_ready_seen;
  bit wb_ready_seen;

  always @(posedge clk) begin
    link_req_ready_seen <= link_req_ready;
    snoop_resp_ready_seen <= link_snp_resp_ready;
    ack_ready_seen <= link_trk_comp_ack_ready;
    snoop_data_ready_seen <= link_lbuf_snp_ready;
    wb_ready_seen <= link_lbuf_wb_ready;
  end

  int ack_delay;
  int mesh_grant_left[3];
  bit link_was_up;
  int mesh_beat;
  dat_header_t mesh_dat_header;
  int snoop_return_wait;

  task automatic clear_drivers();
    mesh_rim_req_credit = 1'b0;
    mesh_rim_rsp_credit = 1'b0;
    mesh_rim_dat_credit = 1'b0;
    mesh_rim_rsp_valid = 1'b0;
    mesh_rim_snp_valid = 1'b0;
    mesh_rim_dat_valid = 1'b0;
    mesh_rim_rsp_flit = '0;
    mesh_rim_snp_flit = '0;
    mesh_rim_dat_flit = '0;
    mesh_rim_link_ack = 1'b0;
    req_link_valid = 1'b0;
    req_link_msg = '0;
    snp_link_resp = '0;
    trk_link_comp_ack = '0;
    lbuf_link_snp_valid = 1'b0;
    lbuf_link_snp_dat = '0;
    lbuf_link_wb_valid = 1'b0;
    lbuf_link_wb_dat = '0;
    snp_link_snoop_credit = 1'b0;
    snp_link_idle = 1'b1;
    trk_link_protocol_error = 1'b0;
    trk_link_lost_pending = 1'b0;
    lbuf_link_dat_free = '0;
    lines_to_free = 0;
    ack_delay = 0;
    link_was_up = 1'b0;
    mesh_beat = 0;
    foreach (mesh_rx_credits[c]) begin
      mesh_rx_credits[c] = 0;
      mesh_owed[c] = 0;
      mesh_grant_left[c] = 0;
      bridge_tx_credits[c] = 0;
    end
    snoop_returns_due = 0;
    dat_beats_left = 0;
    foreach (mesh_owed_grants[h]) mesh_owed_grants[h] = 0;
    forced_rsp.delete();
    forced_dat.delete();
    expect_req.delete();
    expect_rsp.delete();
    expect_dat.delete();
    expect_trk.delete();
    expect_grant.delete();
    expect_snoop.delete();
    expect_line.delete();
    expect_error.delete();
  endtask

  // Build the next mesh flits
  function automatic rsp_flit_t mesh_rsp_flit();
    rsp_msg_t first;
    rsp_msg_t second;
    // A random violation rides alone, and the mixed flit has its own case
    if (force_bad_slot) begin
      first = random_in_rsp(1'b1);
      owe_update(first);
      second = bad_in_rsp();
      force_bad_slot = 1'b0;
    end else if (violation_percent != 0 && random.chance(violation_percent)) begin
      first  = bad_in_rsp();
      second = '0;
    end else begin
      first = random_in_rsp(!random.chance(10));
      owe_update(first);
      second = random_in_rsp(random.chance(50));
    end
    owe_update(second);
    return model_rsp_flit(first, second);
  endfunction

  function automatic dat_flit_t mesh_dat_flit();
    dat_flit_t flit;
    flit = '0;
    if (mesh_beat == 0) begin
      mesh_dat_header = '0;
      mesh_dat_header.opcode = DAT_COMP_DATA;
      mesh_dat_header.err = random.chance(10) ? resp_err_e'(1 + random.below(2)) : RESP_OK;
      mesh_dat_header.home = home_t'(random.below(NumHomes));
      mesh_dat_header.txn_id = random_tag();
    end
    flit.payload.header = mesh_dat_header;
    if (mesh_beat != 0 && random.chance(10)) begin
      flit.payload.header.err = resp_err_e'(random.below(3));
    end
    flit.payload.header.beat = (Beats > 1) ? 1'(mesh_beat) : 1'b0;
    flit.payload.header.poison = 8'(random.below(1 << BeatWords));
    flit.payload.byte_mask = '1;
    for (int i = 0; i < DataWidth / 64; i++) flit.payload.data[64*i+:64] = random.next64();
    if (violation_percent != 0 && random.chance(violation_percent)) begin
      unique case (random.below(
          5
      ))
        0: flit.payload.header.opcode = dat_opcode_e'(1 + random.below(7));
        1: flit.payload.header.err = resp_err_e'(2'd3);
        2: flit.payload.header.txn_id = flit.payload.header.txn_id | txn_id_t'(1 << TagWidth);
        3: begin
          // A second flit that names another transaction or home than its first
          if (mesh_beat == 0) begin
            flit.payload.header.opcode = dat_opcode_e'(1 + random.below(7));
          end else if (random.chance(50)) begin
            flit.payload.header.txn_id = flit.payload.header.txn_id ^
                txn_id_t'(1 + random.below((1 << TagWidth) - 1));
          end else begin
            flit.payload.header.home = flit.payload.header.home ^
                home_t'(1 + random.below(NumHomes - 1));
          end
        end
        default: flit.payload.header.beat = ~flit.payload.header.beat;
      endcase
      if (Beats == 1) flit.payload.header.beat = 1'b0;
    end
    // Name another transaction in a line's second flit
    if (force_dat_mismatch && mesh_beat != 0) begin
      force_dat_mismatch = 1'b0;
      flit.payload.header.txn_id = flit.payload.header.txn_id ^ txn_id_t'(1);
    end
    flit.parity = DatParityWidth'(even_parity(1024'(flit.payload), DatParityWidth));
    mesh_beat   = (mesh_beat + 1) % Beats;
    return flit;
  endfunction

  function automatic snp_flit_t mesh_snp_flit();
    snp_flit_t flit;
    flit = '0;
    flit.payload.msg.valid = !random.chance(snoop_invalid_percent);
    flit.payload.msg.opcode = snp_opcode_e'(random.below(4));
    flit.payload.msg.line_addr = line_addr_t'(random.next64());
    flit.payload.msg.home = home_t'(random.below(NumHomes));
    flit.payload.msg.txn_id = txn_id_t'(random.below(1024));
    flit.parity = SnpParityWidth'(even_parity(1024'(flit.payload), SnpParityWidth));
    return flit;
  endfunction

  // Flip one bit of a flit so that its parity fails
  function automatic bit corrupt(int percent);
    return (percent != 0) && random.chance(percent);
  endfunction

  always @(negedge clk) begin
    if (rst_n) drive_cycle();
  end

  task automatic drive_cycle();
    bit up;
    up = rim_mesh_link_req && mesh_rim_link_ack;

    // Link acknowledge follows the request after a few cycles
    if (rim_mesh_link_req != mesh_rim_link_ack) begin
      if (ack_delay == 0) ack_delay = 1 + random.below(4);
      ack_delay--;
      if (ack_delay == 0) mesh_rim_link_ack = rim_mesh_link_req;
    end

    // The mesh gives its credits once the link is up, and voids all when it is down
    if (up && !link_was_up) begin
      mesh_grant_left[ChannelReq] = mesh_credit_count[ChannelReq];
      mesh_grant_left[ChannelRsp] = mesh_credit_count[ChannelRsp];
      mesh_grant_left[ChannelDat] = mesh_credit_count[ChannelDat];
    end
    if (!rim_mesh_link_req && !mesh_rim_link_ack) begin
      foreach (mesh_rx_credits[c]) begin
        mesh_rx_credits[c] = 0;
        mesh_owed[c] = 0;
        mesh_grant_left[c] = 0;
      end
      snoop_returns_due = 0;
      mesh_beat = 0;
      foreach (mesh_owed_grants[h]) mesh_owed_grants[h] = 0;
    end
    link_was_up = up;

    mesh_rim_req_credit = 1'b0;
    mesh_rim_rsp_credit = 1'b0;
    mesh_rim_dat_credit = 1'b0;
    if (up) begin
      // Grant the initial credits, then return one per flit taken
      if (mesh_grant_left[ChannelReq] > 0) begin
        mesh_rim_req_credit = 1'b1;
        mesh_grant_left[ChannelReq]--;
      end else if (mesh_owed[ChannelReq] > 0 && !mesh_hold_credits && random.chance(
              mesh_return_percent
          )) begin
        mesh_rim_req_credit = 1'b1;
        mesh_owed[ChannelReq]--;
      end
      if (mesh_grant_left[ChannelRsp] > 0) begin
        mesh_rim_rsp_credit = 1'b1;
        mesh_grant_left[ChannelRsp]--;
      end else if (mesh_owed[ChannelRsp] > 0 && !mesh_hold_credits && random.chance(
              mesh_return_percent
          )) begin
        mesh_rim_rsp_credit = 1'b1;
        mesh_owed[ChannelRsp]--;
      end
      if (mesh_grant_left[ChannelDat] > 0) begin
        mesh_rim_dat_credit = 1'b1;
        mesh_grant_left[ChannelDat]--;
      end else if (mesh_owed[ChannelDat] > 0 && !mesh_hold_credits && random.chance(
              mesh_return_percent
          )) begin
        mesh_rim_dat_credit = 1'b1;
        mesh_owed[ChannelDat]--;
      end
    end

    // Flits from the mesh, each with a credit of the bridge
    mesh_rim_rsp_valid = 1'b0;
    mesh_rim_snp_valid = 1'b0;
    mesh_rim_dat_valid = 1'b0;
    if (up && traffic_on) begin
      if (mesh_rx_credits[ChannelRsp] > 0 && random.chance(rx_rsp_percent)) begin
        mesh_rim_rsp_valid = 1'b1;
        mesh_rim_rsp_flit  = mesh_rsp_flit();
        if (corrupt(parity_percent)) begin
          mesh_rim_rsp_flit[random.below($bits(rsp_flit_t))] ^= 1'b1;
        end
      end
      if (mesh_rx_credits[ChannelSnp] > 0 && random.chance(rx_snp_percent)) begin
        mesh_rim_snp_valid = 1'b1;
        mesh_rim_snp_flit  = mesh_snp_flit();
        if (corrupt(parity_percent)) begin
          mesh_rim_snp_flit[random.below($bits(snp_flit_t))] ^= 1'b1;
        end
      end
    end

    // Finish a started line after the traffic stops, since its first flit
    // holds a credit until the line is whole
    if (up && (traffic_on || mesh_beat != 0)) begin
      if (mesh_rx_credits[ChannelDat] > 0 && (random.chance(rx_dat_percent) || !traffic_on)) begin
        mesh_rim_dat_valid = 1'b1;
        mesh_rim_dat_flit  = mesh_dat_flit();
        if (corrupt(parity_percent)) begin
          mesh_rim_dat_flit[random.below($bits(dat_flit_t))] ^= 1'b1;
        end
      end
    end
    if (up && forced_rsp.size() != 0 && !mesh_rim_rsp_valid && mesh_rx_credits[ChannelRsp] > 0) begin
      mesh_rim_rsp_valid = 1'b1;
      mesh_rim_rsp_flit  = forced_rsp.pop_front();
    end
    if (up && forced_dat.size() != 0 && !mesh_rim_dat_valid && mesh_rx_credits[ChannelDat] > 0) begin
      mesh_rim_dat_valid = 1'b1;
      mesh_rim_dat_flit  = forced_dat.pop_front();
    end

    // Send one snoop in the cycle in which the trackers report idle
    if (force_snoop && up && mesh_rx_credits[ChannelSnp] > 0) begin
      force_snoop = 1'b0;
      trk_link_idle = 1'b1;
      mesh_rim_snp_valid = 1'b1;
      mesh_rim_snp_flit = mesh_snp_flit();
      mesh_rim_snp_flit.payload.msg.valid = 1'b1;
      mesh_rim_snp_flit.parity =
          SnpParityWidth'(even_parity(1024'(mesh_rim_snp_flit.payload), SnpParityWidth));
    end
    if (force_parity && up) begin
      force_parity = 1'b0;
      unique case (force_channel)
        0: begin
          mesh_rim_rsp_valid = 1'b1;
          mesh_rim_rsp_flit  = mesh_rsp_flit();
          mesh_rim_rsp_flit.parity ^= 1'b1;
        end
        1: begin
          mesh_rim_snp_valid = 1'b1;
          mesh_rim_snp_flit  = mesh_snp_flit();
          mesh_rim_snp_flit.payload.msg.line_addr[3] ^= 1'b1;
        end
        default: begin
          mesh_rim_dat_valid = 1'b1;
          mesh_rim_dat_flit  = mesh_dat_flit();
          mesh_rim_dat_flit.payload.data[DataWidth-1] ^= 1'b1;
        end
      endcase
    end

    // Line buffer frees delivered lines after a while, and drops them at the link reset
    lbuf_link_dat_free = '0;
    if (link_reset) lines_to_free = 0;
    for (int i = 0; i <= int'(NumBanks); i++) begin
      if (lines_to_free > 0 && random.chance(50)) begin
        lbuf_link_dat_free[i] = 1'b1;
        lines_to_free--;
      end
    end

    // Snoop queue entries free up after a while
    snp_link_snoop_credit = 1'b0;
    if (snoop_returns_due > 0 && !snoop_hold && random.chance(snoop_return_percent)) begin
      snp_link_snoop_credit = 1'b1;
      snoop_returns_due--;
    end

    // rim_snp is idle once every snoop it was given is answered
    snp_link_idle = !link_snp_snoop.valid && (snoop_returns_due == 0) && !snoop_hold;

    // Bridge sources hold their message until it is taken
    if (!req_link_valid || link_req_ready_seen) begin
      req_link_valid  = traffic_on && random.chance(req_percent);
      req_link_msg[0] = random_req(1'b1);
      req_link_msg[1] = random_req(random.chance(50));
    end
    if (!snp_link_resp.valid || snoop_resp_ready_seen) begin
      snp_link_resp = random_out_rsp(RSP_SNP_RESP);
      snp_link_resp.valid = traffic_on && random.chance(snoop_resp_percent);
    end
    if (!trk_link_comp_ack.valid || ack_ready_seen) begin
      trk_link_comp_ack = random_out_rsp(RSP_COMP_ACK);
      trk_link_comp_ack.valid = traffic_on && random.chance(ack_percent);
    end
    // Empty the line buffer queues at the link reset, and fill them only while the link is open
    if (link_reset) begin
      lbuf_link_snp_valid = 1'b0;
      lbuf_link_wb_valid  = 1'b0;
    end
    if (!lbuf_link_snp_valid || snoop_data_ready_seen) begin
      lbuf_link_snp_valid = traffic_on && state_open(link_ras_state) &&
          random.chance(snoop_data_percent);
      lbuf_link_snp_dat = random_out_line(1'b1);
    end
    if (!lbuf_link_wb_valid || wb_ready_seen) begin
      lbuf_link_wb_valid = traffic_on && state_open(link_ras_state) && random.chance(wb_percent);
      lbuf_link_wb_dat   = random_out_line(1'b0);
    end
  endtask


  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------

  task automatic set_traffic(int percent);
    req_percent = percent;
    ack_percent = percent;
    snoop_resp_percent = percent / 2;
    snoop_data_percent = percent / 3;
    wb_percent = percent / 2;
    rx_rsp_percent = percent;
    rx_snp_percent = percent / 2;
    rx_dat_percent = percent;
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_state(link_state_e state, int limit, string what);
    int waited;
    waited = 0;
    while (link_ras_state != state && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    rim_check::check(link_ras_state == state, $sformatf(
                     "%s: link in %s, expected %s after %0d cycles",
                     what,
                     link_ras_state.name(),
                     state.name(),
                     limit
                     ));
  endtask

  // Stop the traffic and let every credit come home
  task automatic quiesce(string what);
    traffic_on = 1'b0;
    mesh_hold_credits = 1'b0;
    mesh_return_percent = 100;
    snoop_return_percent = 100;
    run_cycles(80);
    rim_check::check(
        expect_req.size() == 0 && expect_rsp.size() == 0 &&
                         expect_dat.size() == 0 && dat_beats_left == 0,
        $sformatf("%s: transmit flits left over", what));
    rim_check::check(
        expect_trk.size() == 0 && expect_grant.size() == 0 &&
                         expect_snoop.size() == 0 && expect_line.size() == 0 &&
                         expect_error.size() == 0,
        $sformatf("%s: received messages left over", what));
    if (state_open(link_ras_state)) begin
      rim_check::check(mesh_rx_credits[ChannelRsp] == int'(BridgeRspDepth), $sformatf(
                       "%s: mesh holds %0d RSP credits, expected %0d",
                       what,
                       mesh_rx_credits[ChannelRsp],
                       BridgeRspDepth
                       ));
      rim_check::check(mesh_rx_credits[ChannelDat] == int'(BridgeDatDepth), $sformatf(
                       "%s: mesh holds %0d DAT credits, expected %0d",
                       what,
                       mesh_rx_credits[ChannelDat],
                       BridgeDatDepth
                       ));
      rim_check::check(mesh_rx_credits[ChannelSnp] == int'(BridgeSnpDepth), $sformatf(
                       "%s: mesh holds %0d SNP credits, expected %0d",
                       what,
                       mesh_rx_credits[ChannelSnp],
                       BridgeSnpDepth
                       ));
    end
    $display(
        "[%0d] %s: %0d REQ, %0d RSP, %0d DAT flits sent, %0d RSP, %0d SNP, %0d DAT received, %0d errors",
        cycle, what, count_req, count_rsp, count_dat, count_rx_rsp, count_rx_snp, count_rx_dat,
        count_errors);
  endtask

  // Bring the link up from reset
  task automatic bring_up(string what);
    wait_state(LINK_UP, 40, what);
    run_cycles(40);
  endtask

  // Normal traffic on every channel
  task automatic test_traffic();
    $display("[%0d] traffic: bringing the link up", cycle);
    bring_up("traffic");
    traffic_on = 1'b1;
    set_traffic(50);
    run_cycles(3000);
    quiesce("traffic full rate");
    $display("[%0d] traffic: scarce credits", cycle);
    traffic_on = 1'b1;
    set_traffic(70);
    mesh_return_percent  = 10;
    snoop_return_percent = 10;
    run_cycles(3000);
    quiesce("traffic scarce credits");
    rim_check::check(count_activations == 1, "traffic: the link came up once");
  endtask

  // Credit limits and the snoop reserve
  task automatic test_credits();
    int count_before;
    $display("[%0d] credits: the most credits the mesh may give", cycle);
    bring_up("credits");
    rim_check::check(bridge_tx_credits[ChannelReq] == mesh_credit_count[ChannelReq],
                     "credits: every initial REQ credit counted");
    mesh_hold_credits = 1'b1;
    traffic_on = 1'b1;
    set_traffic(0);
    req_percent  = 100;
    count_before = count_req;
    run_cycles(60);
    rim_check::check(count_req - count_before == mesh_credit_count[ChannelReq], $sformatf(
                     "credits: %0d REQ flits on %0d credits",
                     count_req - count_before,
                     mesh_credit_count[ChannelReq]
                     ));
    rim_check::check(!link_req_ready, "credits: REQ stops without credits");

    $display("[%0d] credits: CompAcks leave the snoop reserve", cycle);
    set_traffic(0);
    ack_percent  = 100;
    count_before = count_rsp;
    run_cycles(60);
    rim_check::check(
        count_rsp - count_before == mesh_credit_count[ChannelRsp] - int'(SnoopReserveCredits),
        $sformatf(
        "credits: %0d CompAck flits on %0d credits",
        count_rsp - count_before,
        mesh_credit_count[ChannelRsp]
        ));
    snoop_resp_percent = 100;
    run_cycles(20);
    rim_check::check(count_rsp - count_before == mesh_credit_count[ChannelRsp], $sformatf(
                     "credits: snoop responses use the reserve, %0d flits", count_rsp - count_before
                     ));

    $display("[%0d] credits: write-back data leaves the snoop reserve", cycle);
    set_traffic(0);
    wb_percent   = 100;
    count_before = count_dat;
    run_cycles(60);
    rim_check::check(
        count_dat - count_before == ((mesh_credit_count[ChannelDat] - int'(ReserveFlits)) /
                                             int'(Beats)) * int'(Beats),
        $sformatf(
        "credits: %0d write-back flits on %0d credits",
        count_dat - count_before,
        mesh_credit_count[ChannelDat]
        ));
    snoop_data_percent = 100;
    run_cycles(20);
    rim_check::check(
        bridge_tx_credits[ChannelDat] < int'(Beats), $sformatf(
        "credits: snoop data uses the reserve, %0d credits left", bridge_tx_credits[ChannelDat]));
    quiesce("credits");

    $display("[%0d] credits: a link reset voids the credits held", cycle);
    mesh_hold_credits = 1'b1;
    ras_link_control.drain_request = 1'b1;
    wait_state(LINK_DRAIN, 4, "credits drain");
    ras_link_control.drain_request = 1'b0;
    trk_link_idle = 1'b1;
    mesh_credit_count[ChannelReq] = 0;
    wait_state(LINK_UP, 40, "credits restart");
    traffic_on = 1'b1;
    set_traffic(0);
    req_percent  = 100;
    count_before = count_req;
    run_cycles(30);
    rim_check::check(count_req == count_before,
                     "credits: no REQ flit on credits from before the reset");
    mesh_credit_count[ChannelReq] = 4;
    traffic_on = 1'b0;
    quiesce("credits after reset");
  endtask

  // Drain and reset in every way the link can start one
  task automatic drain_and_restart(string what, int timeout, bit idle);
    longint start;
    wait_state(LINK_DRAIN, 8, what);
    start = cycle;
    ras_link_control.drain_request = 1'b0;
    ras_link_control.drain_timeout = 16'(timeout);
    trk_link_idle = idle;
    wait_state(LINK_DEACTIVATE, (timeout + 1) * int'(DrainUnit) + 8, what);
    $display("[%0d] %s: drain ended after %0d cycles", cycle, what, cycle - start);
    trk_link_idle = 1'b0;
    wait_state(LINK_RESET, 10, what);
    wait_state(LINK_UP, 20, what);
    run_cycles(30);
  endtask

  task automatic test_errors();
    int count_before;
    $display("[%0d] errors: bringing the link up", cycle);
    bring_up("errors");
    traffic_on = 1'b1;
    set_traffic(30);
    ras_link_control.drain_timeout = 16'd0;
    for (int channel = 0; channel < 3; channel++) begin
      run_cycles(100);
      $display("[%0d] errors: parity error on receive channel %0d", cycle, channel);
      force_channel = channel;
      force_parity  = 1'b1;
      run_cycles(1);
      drain_and_restart($sformatf("errors parity %0d", channel), 0, 1'b1);
    end

    $display("[%0d] errors: protocol error from rim_trk", cycle);
    run_cycles(50);
    trk_link_protocol_error = 1'b1;
    run_cycles(1);
    trk_link_protocol_error = 1'b0;
    drain_and_restart("errors rim_trk", 0, 1'b1);

    $display("[%0d] errors: drain timeout while the trackers stay busy", cycle);
    run_cycles(50);
    ras_link_control.drain_request = 1'b1;
    drain_and_restart("errors timeout", 2, 1'b0);

    $display("[%0d] errors: random message violations", cycle);
    violation_percent = 3;
    ras_link_control.drain_timeout = 16'd1;
    for (int round = 0; round < 6; round++) begin
      count_before = count_errors;
      while (link_ras_state == LINK_UP) run_cycles(1);
      trk_link_idle = random.chance(50);
      wait_state(LINK_UP, 400, "errors random violations");
      trk_link_idle = 1'b0;
    end
    violation_percent = 0;
    run_cycles(30);
    quiesce("errors");
  endtask

  // A flit with a good and a bad message drops only the bad one
  task automatic test_bad_slot();
    bring_up("bad_slot");
    traffic_on = 1'b1;
    set_traffic(30);
    ras_link_control.drain_timeout = 16'd0;
    for (int round = 0; round < 4; round++) begin
      run_cycles(50);
      $display("[%0d] bad_slot: a good and a bad message in one flit", cycle);
      force_bad_slot = 1'b1;
      while (force_bad_slot) begin
        rx_rsp_percent = 100;
        run_cycles(1);
      end
      set_traffic(30);
      drain_and_restart("bad_slot", 0, 1'b1);
    end
    quiesce("bad_slot");
  endtask

  // Both flits of a Small line must name one transaction and home
  task automatic test_dat_header();
    int protocol_before;
    int flits_before;
    bring_up("dat_header");
    ras_link_control.drain_timeout = 16'd0;
    traffic_on = 1'b1;
    set_traffic(0);
    rx_dat_percent = 50;
    $display("[%0d] dat_header: lines whose flits agree, with errors on either flit", cycle);
    protocol_before = count_protocol_events;
    flits_before = count_rx_dat;
    run_cycles(300);
    rim_check::check(count_protocol_events == protocol_before && count_rx_dat > flits_before,
                     "dat_header: agreeing flits gave a protocol event, or no flit arrived");
    if (Beats > 1) begin
      for (int round = 0; round < 4; round++) begin
        $display("[%0d] dat_header: a second flit that names another transaction", cycle);
        protocol_before = count_protocol_events;
        force_dat_mismatch = 1'b1;
        while (force_dat_mismatch) run_cycles(1);
        run_cycles(6);
        rim_check::check(count_protocol_events == protocol_before + 1, $sformatf(
                         "dat_header: %0d protocol events for a mismatched second flit",
                         count_protocol_events - protocol_before
                         ));
        drain_and_restart("dat_header", 0, 1'b1);
      end
    end
    quiesce("dat_header");
  endtask

  // Send one DAT flit and wait until the mesh has sent it
  task automatic send_dat(dat_flit_t flit);
    forced_dat.push_back(flit);
    while (forced_dat.size() != 0) run_cycles(1);
  endtask

  // One payload bit to flip, or -1 for a parity bit
  typedef struct {
    string name;
    int    position;
  } flip_t;

  // A second Small flit with bad parity changes nothing but its own poison
  task automatic test_dat_parity();
    flip_t                        flips           [$];
    dat_line_t                    line;
    dat_line_t                    seen;
    dat_flit_t                    second;
    logic      [DatFlitWidth-1:0] payload;
    int                           parity_before;
    int                           protocol_before;
    int                           lines_before;
    int                           errors_before;
    int                           parity_bit;
    int                           waited;

    if (Beats == 1) begin
      rim_check::check(1'b0, "dat_parity: the case needs two DAT flits per line");
      return;
    end
    bring_up("dat_parity");
    ras_link_control.drain_timeout = 16'd0;

    // Name one payload bit in each header field and outside the header
    flips.push_back('{"poison", 2});
    flips.push_back('{"unused poison", 6});
    flips.push_back('{"beat", 8});
    flips.push_back('{"txn_id tag", 10});
    flips.push_back('{"txn_id high", 9 + TagWidth});
    flips.push_back('{"home", 20});
    flips.push_back('{"err low", 22});
    flips.push_back('{"err high", 23});
    flips.push_back('{"opcode", 25});
    flips.push_back('{"reserved", 40});
    flips.push_back('{"byte_mask", 64 + 5});
    flips.push_back('{"data", 128 + 3});
    flips.push_back('{"top data", 128 + DataWidth - 1});
    flips.push_back('{"parity", -1});

    // Run every flip on a line whose first flit is OKAY, then with a response error
    for (int round = 0; round < 2 * flips.size(); round++) begin
      flip_t flip;
      flip = flips[round%flips.size()];
      line = '0;
      line.header.opcode = DAT_COMP_DATA;
      line.header.err = (round < flips.size()) ? RESP_OK : resp_err_e'(1 + random.below(2));
      line.header.home = home_t'(random.below(NumHomes));
      line.header.txn_id = random_tag();
      line.poison = line_poison_t'(random.below(1 << (2 * BeatWords)));
      line.byte_mask = '1;
      line.data = random_line_data();
      $display("[%0d] dat_parity: second flit with bad parity, %s bit flipped, first err %s",
               cycle, flip.name, line.header.err.name());

      // Flip the bit after the parity is computed
      second = model_dat_flit(line, 1);
      // Draw the parity bit once, since a compound assignment may read its index twice
      if (flip.position < 0) begin
        parity_bit = random.below(DatParityWidth);
        second.parity[parity_bit] ^= 1'b1;
      end else begin
        payload = second.payload;
        payload[flip.position] ^= 1'b1;
        second.payload = payload;
      end

      parity_before = count_parity_events;
      protocol_before = count_protocol_events;
      lines_before = count_rx_lines;
      errors_before = rim_check::error_count;
      send_dat(model_dat_flit(line, 0));
      run_cycles(random.below(3));
      send_dat(second);
      run_cycles(RxLatencyLimit + FlitErrorLatency);

      // The line carries its first flit's header and the second half poisoned
      rim_check::check(count_rx_lines == lines_before + 1, $sformatf(
                       "dat_parity: %s, %0d lines delivered, expected one",
                       flip.name,
                       count_rx_lines - lines_before
                       ));
      if (count_rx_lines != lines_before) begin
        seen = last_rx_line;
        rim_check::check(
            seen.header.opcode == line.header.opcode && seen.header.err == line.header.err &&
                seen.header.home == line.header.home && seen.header.txn_id == line.header.txn_id,
            $sformatf(
            "dat_parity: %s, line header %p, expected %p", flip.name, seen.header, line.header));
        rim_check::check(
            seen.poison[BeatWords-1:0] == line.poison[BeatWords-1:0] &&
                seen.poison[BeatWords+:BeatWords] == '1,
            $sformatf(
            "dat_parity: %s, line poison %h, expected %h in the first half and all ones above",
            flip.name,
            seen.poison,
            line.poison[BeatWords-1:0]
            ));
        rim_check::check(seen.data[DataWidth-1:0] == line.data[DataWidth-1:0], $sformatf(
                         "dat_parity: %s, first half data differs", flip.name));
      end

      // Only the parity error is reported, and the drain starts
      rim_check::check(
          count_parity_events == parity_before + 1 && count_protocol_events == protocol_before,
          $sformatf(
          "dat_parity: %s gave %0d parity and %0d protocol events, expected 1 and 0",
          flip.name,
          count_parity_events - parity_before,
          count_protocol_events - protocol_before
          ));
      rim_check::check(
          link_ras_state == LINK_DRAIN, $sformatf(
          "dat_parity: %s, link in %s, expected LINK_DRAIN", flip.name, link_ras_state.name()));

      // Wait for the line buffer to free the line and its credits to come back
      waited = 0;
      while ((lines_to_free != 0 || mesh_rx_credits[ChannelDat] != int'(BridgeDatDepth)) &&
             waited < 40) begin
        run_cycles(1);
        waited++;
      end
      rim_check::check(mesh_rx_credits[ChannelDat] == int'(BridgeDatDepth), $sformatf(
                       "dat_parity: %s, mesh holds %0d DAT credits, expected %0d",
                       flip.name,
                       mesh_rx_credits[ChannelDat],
                       BridgeDatDepth
                       ));
      $display("[%0d] dat_parity: %s, %0d checks failed", cycle, flip.name,
               rim_check::error_count - errors_before);
      drain_and_restart("dat_parity", 0, 1'b1);
    end
    quiesce("dat_parity");
  endtask

  // A parity error and a protocol violation found in one cycle are both reported
  task automatic test_error_pair();
    int pairs_before;
    bring_up("error_pair");
    ras_link_control.drain_timeout = 16'd0;
    for (int round = 0; round < 6; round++) begin
      traffic_on = 1'b1;
      set_traffic(0);
      run_cycles(20 + random.below(20));
      pairs_before = count_error_pairs;
      if (round % 3 == 0) begin
        $display("[%0d] error_pair: SNP parity error and a bad RSP message in one cycle", cycle);
        force_channel  = 1;
        force_parity   = 1'b1;
        force_bad_slot = 1'b1;
        rx_rsp_percent = 100;
        run_cycles(1);
        rx_rsp_percent = 0;
      end else begin
        $display("[%0d] error_pair: %s parity error with a protocol error from rim_trk", cycle,
                 (round % 3 == 1) ? "DAT" : "RSP");
        force_channel = (round % 3 == 1) ? 2 : 0;
        force_parity  = 1'b1;
        run_cycles(1);
        // Report the tracker's error one cycle later, when the flit's check is made
        trk_link_protocol_error = 1'b1;
        run_cycles(1);
        trk_link_protocol_error = 1'b0;
      end
      run_cycles(6);
      rim_check::check(count_error_pairs == pairs_before + 1, $sformatf(
                       "error_pair: round %0d gave %0d cycles with both events, expected one",
                       round,
                       count_error_pairs - pairs_before
                       ));
      traffic_on = 1'b0;
      drain_and_restart("error_pair", 0, 1'b1);
    end
    $display("[%0d] error_pair: %0d parity and %0d protocol events, %0d in pairs", cycle,
             count_parity_events, count_protocol_events, count_error_pairs);
    quiesce("error_pair");
  endtask

  // The drain ends only once every snoop that arrived is answered
  task automatic test_drain_snoops();
    longint start;
    bring_up("drain_snoops");
    ras_link_control.drain_timeout = 16'd0;
    traffic_on = 1'b1;
    set_traffic(0);
    for (int round = 0; round < 4; round++) begin
      rx_snp_percent = 60;
      snoop_return_percent = 20;
      run_cycles(30);
      $display("[%0d] drain_snoops: drain requested with snoops arriving and queued", cycle);
      ras_link_control.drain_request = 1'b1;
      wait_state(LINK_DRAIN, 8, "drain_snoops");
      ras_link_control.drain_request = 1'b0;
      trk_link_idle = 1'b1;
      snoop_hold = 1'b1;
      run_cycles(40);
      rim_check::check(
          link_ras_state == LINK_DRAIN, $sformatf(
          "drain_snoops: the drain ended in %s with snoops unanswered", link_ras_state.name()));
      rx_snp_percent = 0;
      snoop_return_percent = 100;
      snoop_hold = 1'b0;
      start = cycle;
      wait_state(LINK_DEACTIVATE, 40, "drain_snoops");
      rim_check::check(
          snoop_returns_due == 0, $sformatf(
          "drain_snoops: the link went down with %0d snoops unanswered", snoop_returns_due));
      $display("[%0d] drain_snoops: drain ended %0d cycles after the queued snoops were let go",
               cycle, cycle - start);
      trk_link_idle = 1'b0;
      wait_state(LINK_UP, 40, "drain_snoops");
      run_cycles(20);

      $display("[%0d] drain_snoops: a snoop arriving in the cycle the trackers become idle", cycle);
      ras_link_control.drain_request = 1'b1;
      wait_state(LINK_DRAIN, 8, "drain_snoops last cycle");
      ras_link_control.drain_request = 1'b0;
      run_cycles(5 + random.below(10));
      rim_check::check(snoop_returns_due == 0 && link_ras_state == LINK_DRAIN,
                       "drain_snoops: set-up, snoops left before the last one");
      force_snoop = 1'b1;
      while (force_snoop) run_cycles(1);
      run_cycles(1);
      rim_check::check(link_ras_state == LINK_DRAIN, $sformatf(
                       "drain_snoops: the drain ended in %s before the last snoop was answered",
                       link_ras_state.name()
                       ));
      wait_state(LINK_DEACTIVATE, 40, "drain_snoops last cycle");
      rim_check::check(snoop_returns_due == 0, "drain_snoops: the last snoop was not answered");
      trk_link_idle = 1'b0;
      wait_state(LINK_UP, 40, "drain_snoops last cycle");
      run_cycles(20);
    end
    quiesce("drain_snoops");
  endtask

  function automatic rsp_msg_t mesh_message(rsp_opcode_e opcode, int home);
    rsp_msg_t msg;
    msg = '0;
    msg.valid = 1'b1;
    msg.opcode = opcode;
    msg.err = RESP_OK;
    msg.home = home_t'(home);
    msg.txn_id = (opcode == RSP_CREDIT_GRANT) ? '0 : random_tag();
    return msg;
  endfunction

  // Send one RSP flit and wait until it has been checked
  task automatic send_rsp(rsp_msg_t first, rsp_msg_t second, bit bad_parity = 1'b0);
    rsp_flit_t flit;
    flit = model_rsp_flit(first, second);
    if (bad_parity) flit.parity ^= 1'b1;
    forced_rsp.push_back(flit);
    while (forced_rsp.size() != 0) run_cycles(1);
    run_cycles(3);
  endtask

  task automatic expect_events(int parity_before, int protocol_before, int parity_added,
                               int protocol_added, string what);
    rim_check::check(
        count_parity_events == parity_before + parity_added &&
            count_protocol_events == protocol_before + protocol_added,
        $sformatf(
        "grant_order: %s gave %0d parity and %0d protocol events, expected %0d and %0d",
        what,
        count_parity_events - parity_before,
        count_protocol_events - protocol_before,
        parity_added,
        protocol_added
        ));
  endtask

  // A CreditGrant that overtakes its RetryAck is a violation, and no legal order is
  task automatic test_grant_order();
    localparam int Home = 3;
    localparam int Other = 5;
    rsp_msg_t none;
    int parity_before;
    int protocol_before;
    int grants_before;
    none = '0;
    bring_up("grant_order");
    ras_link_control.drain_timeout = 16'd0;

    $display("[%0d] grant_order: grants after their RetryAcks", cycle);
    parity_before   = count_parity_events;
    protocol_before = count_protocol_events;
    grants_before   = count_grants_delivered;
    send_rsp(mesh_message(RSP_RETRY_ACK, Home), none);
    send_rsp(mesh_message(RSP_CREDIT_GRANT, Home), none);
    send_rsp(mesh_message(RSP_RETRY_ACK, Home), mesh_message(RSP_CREDIT_GRANT, Home));
    send_rsp(mesh_message(RSP_RETRY_ACK, Home), mesh_message(RSP_RETRY_ACK, Home));
    send_rsp(mesh_message(RSP_RETRY_ACK, Other), mesh_message(RSP_COMP, Other));
    send_rsp(mesh_message(RSP_CREDIT_GRANT, Home), mesh_message(RSP_CREDIT_GRANT, Other));
    send_rsp(mesh_message(RSP_CREDIT_GRANT, Home), none);
    run_cycles(10);
    expect_events(parity_before, protocol_before, 0, 0, "grants after their RetryAcks");
    rim_check::check(
        count_grants_delivered == grants_before + 5, $sformatf(
        "grant_order: %0d grants delivered, expected 5", count_grants_delivered - grants_before));
    rim_check::check(link_ras_state == LINK_UP, "grant_order: legal grants started a drain");

    $display("[%0d] grant_order: a grant ahead of its RetryAck in one flit", cycle);
    parity_before   = count_parity_events;
    protocol_before = count_protocol_events;
    send_rsp(mesh_message(RSP_CREDIT_GRANT, Home), mesh_message(RSP_RETRY_ACK, Home));
    expect_events(parity_before, protocol_before, 0, 1, "a grant in slot 0 before its RetryAck");
    drain_and_restart("grant_order slot order", 0, 1'b1);

    $display("[%0d] grant_order: a grant from a home owing none, beside a good Comp", cycle);
    parity_before   = count_parity_events;
    protocol_before = count_protocol_events;
    send_rsp(mesh_message(RSP_COMP, Home), mesh_message(RSP_CREDIT_GRANT, Other));
    expect_events(parity_before, protocol_before, 0, 1, "a grant owed by no RetryAck");
    drain_and_restart("grant_order spurious", 0, 1'b1);

    $display("[%0d] grant_order: the link reset clears the counts", cycle);
    send_rsp(mesh_message(RSP_RETRY_ACK, Home), none);
    ras_link_control.drain_request = 1'b1;
    drain_and_restart("grant_order reset", 0, 1'b1);
    parity_before   = count_parity_events;
    protocol_before = count_protocol_events;
    send_rsp(mesh_message(RSP_CREDIT_GRANT, Home), none);
    expect_events(parity_before, protocol_before, 0, 1, "a grant owed from before the link reset");
    drain_and_restart("grant_order after reset", 0, 1'b1);

    $display("[%0d] grant_order: no check after a parity error drops a RetryAck", cycle);
    parity_before   = count_parity_events;
    protocol_before = count_protocol_events;
    send_rsp(mesh_message(RSP_RETRY_ACK, Home), none, 1'b1);
    wait_state(LINK_DRAIN, 8, "grant_order parity");
    send_rsp(mesh_message(RSP_CREDIT_GRANT, Home), none);
    expect_events(parity_before, protocol_before, 1, 0, "the grant of a RetryAck lost to parity");
    trk_link_idle = 1'b1;
    wait_state(LINK_DEACTIVATE, 40, "grant_order parity");
    trk_link_idle = 1'b0;
    wait_state(LINK_UP, 40, "grant_order parity");
    run_cycles(20);

    $display("[%0d] grant_order: the check goes on in a drain that software requested", cycle);
    parity_before = count_parity_events;
    protocol_before = count_protocol_events;
    ras_link_control.drain_request = 1'b1;
    wait_state(LINK_DRAIN, 8, "grant_order software drain");
    ras_link_control.drain_request = 1'b0;
    send_rsp(mesh_message(RSP_CREDIT_GRANT, Other), none);
    expect_events(parity_before, protocol_before, 0, 1, "a grant owed by no RetryAck in a drain");
    trk_link_idle = 1'b1;
    wait_state(LINK_DEACTIVATE, 40, "grant_order software drain");
    trk_link_idle = 1'b0;
    wait_state(LINK_UP, 40, "grant_order software drain");
    run_cycles(20);

    $display("[%0d] grant_order: random traffic with grants only after their RetryAcks", cycle);
    protocol_before = count_protocol_events;
    traffic_on = 1'b1;
    set_traffic(60);
    run_cycles(2000);
    rim_check::check(count_protocol_events == protocol_before && count_activations > 0,
                     "grant_order: a legal random flow gave a protocol event");
    $display("[%0d] grant_order: %0d grants delivered, %0d found early", cycle,
             count_grants_delivered, count_grants_early);
    quiesce("grant_order");
  endtask

  // Each freed snoop entry returns its credit, also when a dropped flit frees one
  task automatic test_snoop_drop();
    bring_up("snoop_drop");
    $display("[%0d] snoop_drop: snoops with the valid bit clear among good ones", cycle);
    traffic_on = 1'b1;
    set_traffic(0);
    rx_snp_percent = 100;
    snoop_invalid_percent = 50;
    snoop_return_percent = 100;
    run_cycles(200);
    quiesce("snoop_drop");
  endtask

  // Hold down and drain requests, chip reset in mid traffic
  task automatic test_control();
    longint start;
    $display("[%0d] control: hold_down from reset keeps the link down", cycle);
    ras_link_control.hold_down = 1'b1;
    run_cycles(40);
    rim_check::check(link_ras_state == LINK_DOWN, "control: the link stays down");
    ras_link_control.hold_down = 1'b0;
    bring_up("control");
    traffic_on = 1'b1;
    set_traffic(40);
    run_cycles(200);

    $display("[%0d] control: hold_down while up drains and stays down", cycle);
    ras_link_control.hold_down = 1'b1;
    wait_state(LINK_DRAIN, 4, "control hold_down");
    trk_link_idle = 1'b1;
    // Snoops and lines that keep arriving hold the drain until the first quiet cycle
    start = cycle;
    wait_state(LINK_DOWN, 400, "control hold_down");
    $display("[%0d] control: down %0d cycles after the trackers became idle", cycle, cycle - start);
    trk_link_idle = 1'b0;
    run_cycles(50);
    rim_check::check(link_ras_state == LINK_DOWN, "control: held down after the drain");
    ras_link_control.hold_down = 1'b0;
    wait_state(LINK_UP, 20, "control release");
    run_cycles(200);

    $display("[%0d] control: chip reset in mid traffic", cycle);
    rst_n = 1'b0;
    clear_drivers();
    run_cycles(3);
    rst_n = 1'b1;
    // A request in the first cycle after reset waits for the link
    req_link_valid = 1'b1;
    req_link_msg[0] = random_req(1'b1);
    req_link_msg[1] = random_req(1'b0);
    traffic_on = 1'b1;
    wait_state(LINK_UP, 40, "control after reset");
    run_cycles(300);
    quiesce("control");
    rim_check::check(count_activations >= 2, "control: the link came up again");
  endtask

  // A drain that starts while the initial credits are still being given
  task automatic test_drain_credits();
    int given_at_fall;
    trk_link_idle = 1'b1;
    for (int round = 0; round < 4; round++) begin
      $display("[%0d] drain_credits: round %0d, hold the link down", cycle, round);
      ras_link_control.hold_down = 1'b1;
      wait_state(LINK_DOWN, 400, "drain_credits hold_down");
      run_cycles(4);

      // Let the link come up with a drain already requested
      ras_link_control.drain_request = 1'b1;
      ras_link_control.hold_down = 1'b0;
      wait_state(LINK_DEACTIVATE, 40, "drain_credits drain");
      given_at_fall = mesh_rx_credits[ChannelRsp];
      $display("[%0d] drain_credits: request fell after %0d of %0d RSP credits", cycle,
               given_at_fall, BridgeRspDepth);
      rim_check::check(given_at_fall < int'(BridgeRspDepth), $sformatf(
                       "drain_credits: round %0d, the drain ended after every RSP credit", round));
      ras_link_control.drain_request = 1'b0;

      // The next activation gives the full buffers and no more
      bring_up("drain_credits");
      rim_check::check(
          mesh_rx_credits[ChannelRsp] == int'(BridgeRspDepth) &&
                           mesh_rx_credits[ChannelDat] == int'(BridgeDatDepth) &&
                           mesh_rx_credits[ChannelSnp] == int'(BridgeSnpDepth),
          $sformatf("drain_credits: round %0d, credits after activation %p", round, mesh_rx_credits
          ));
    end
    trk_link_idle = 1'b0;
    traffic_on = 1'b1;
    set_traffic(40);
    run_cycles(300);
    quiesce("drain_credits");
    rim_check::check(count_activations == 8, $sformatf(
                     "drain_credits: %0d activations, expected 8", count_activations));
  endtask

  // Everything at once
  task automatic test_random();
    bring_up("random");
    traffic_on = 1'b1;
    for (int round = 0; round < 12; round++) begin
      set_traffic(10 + random.below(80));
      mesh_return_percent = 5 + random.below(95);
      snoop_return_percent = 5 + random.below(95);
      parity_percent = random.chance(30) ? 1 : 0;
      violation_percent = random.chance(30) ? 1 : 0;
      ras_link_control.drain_timeout = 16'(random.below(3));
      ras_link_control.drain_request = random.chance(20);
      repeat (400) begin
        @(negedge clk);
        if (link_ras_state == LINK_DRAIN) ras_link_control.drain_request = 1'b0;
        trk_link_idle = random.chance(5);
      end
      ras_link_control.drain_request = 1'b0;
      $display("[%0d] random: round %0d, state %s, %0d errors, %0d activations", cycle, round,
               link_ras_state.name(), count_errors, count_activations);
    end
    parity_percent = 0;
    violation_percent = 0;
    trk_link_idle = 1'b1;

    // End a drain at its timeout
    // The traffic goes on, and a drain without a timeout waits for a cycle
    // with no snoop and no line in flight, which it need not find.
    ras_link_control.drain_timeout = 16'd1;
    wait_state(LINK_UP, 2000, "random end");
    trk_link_idle = 1'b0;
    quiesce("random");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "test_link_traffic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("%s: seed %0d, %0d data bits, %0d flits per line", test_name, seed, DataWidth, Beats);
    random = new(64'(seed));
    cycle = 0;
    traffic_on = 1'b0;
    mesh_hold_credits = 1'b0;
    set_traffic(0);
    parity_percent = 0;
    snoop_invalid_percent = 0;
    violation_percent = 0;
    mesh_return_percent = 50;
    snoop_return_percent = 50;
    force_bad_slot = 1'b0;
    force_snoop = 1'b0;
    force_dat_mismatch = 1'b0;
    snoop_hold = 1'b0;
    force_parity = 1'b0;
    force_channel = 0;
    // The mesh gives between the least the reserve needs and the most counted
    mesh_credit_count[ChannelReq] = 1 + random.below(MaxCredits);
    mesh_credit_count[ChannelRsp] = int'(SnoopReserveCredits) + 1 + random.below(6);
    mesh_credit_count[ChannelDat] = int'(Beats + ReserveFlits) + random.below(8);
    if (test_name == "test_link_credits") mesh_credit_count[ChannelReq] = MaxCredits;
    ras_link_control = '0;
    ras_link_control.drain_timeout = 16'h0040;
    trk_link_idle = 1'b0;
    count_req = 0;
    count_rsp = 0;
    count_dat = 0;
    count_rx_rsp = 0;
    count_rx_snp = 0;
    count_rx_dat = 0;
    count_errors = 0;
    count_parity_events = 0;
    count_protocol_events = 0;
    count_error_pairs = 0;
    count_grants_early = 0;
    count_grants_delivered = 0;
    count_activations = 0;
    count_rx_lines = 0;
    rst_n = 1'b0;
    clear_drivers();
    run_cycles(4);
    rst_n = 1'b1;
    unique case (test_name)
      "test_link_traffic": test_traffic();
      "test_link_credits": test_credits();
      "test_link_errors": test_errors();
      "test_link_control": test_control();
      "test_link_random": test_random();
      "test_link_bad_slot": test_bad_slot();
      "test_link_snoop_drop": test_snoop_drop();
      "test_link_error_pair": test_error_pair();
      "test_link_drain_snoops": test_drain_snoops();
      "test_link_grant_order": test_grant_order();
      "test_link_dat_header": test_dat_header();
      "test_link_dat_parity": test_dat_parity();
      "test_link_drain_credits": test_drain_credits();
      default: rim_check::check(1'b0, $sformatf("unknown test %s", test_name));
    endcase
    rim_check::check(count_req + count_rx_rsp + count_rx_snp + count_rx_dat > 0, "no flit moved");
    rim_check::finish(test_name);
  end

  // Cycle watchdog
  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

endmodule
