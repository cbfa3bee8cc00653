// Mesh side of the coherent port: activation, credits, flits and parity

// Channels from the bridge that the mesh gives credits for
localparam int unsigned ChReq = 0;
localparam int unsigned ChRsp = 1;
localparam int unsigned ChDat = 2;
localparam int unsigned NumOutChannels = 3;

// Cycles after the acknowledge by which the bridge has given its initial credits
localparam int unsigned InitialCreditCycles = 24;

// Kinds of messages sent to the bridge, for delivery callbacks
typedef enum int {
  OUT_PLAIN,
  OUT_RETRY,
  OUT_CREDIT_GRANT,
  OUT_GRANT,
  OUT_DBID,
  OUT_FINAL_COMP,
  OUT_READ_DATA,
  OUT_FAILED_GRANT
} rim_tb_out_kind_e;

class rim_tb_rsp_out;
  rim_pkg::rsp_msg_t msg;
  rim_tb_out_kind_e kind;
  int unsigned tag;
  bit corrupt;
  cycle_t sent_at;
endclass

class rim_tb_snp_out;
  rim_pkg::snp_msg_t msg;
  bit corrupt;
  cycle_t sent_at;
endclass

class rim_tb_dat_out;
  rim_pkg::dat_header_t header;
  rim_pkg::line_data_t data;
  rim_pkg::line_poison_t poison;
  rim_tb_out_kind_e kind;
  int unsigned tag;
endclass

class rim_tb_link;
  virtual rim_tb_mesh_if vif;
  rim_tb_cfg cfg;
  rim_tb_rng rng;
  rim_tb_home home;

  // Activation
  bit ack_d;
  bit req_seen;
  int unsigned ack_count;
  int unsigned down_count;
  int unsigned activations;
  cycle_t up_cycle;

  // Credits the mesh gives the bridge
  int unsigned give_initial[NumOutChannels];
  cycle_t return_due[NumOutChannels][$];
  int unsigned given[NumOutChannels];
  int unsigned taken[NumOutChannels];
  bit pulse_d[NumOutChannels];

  // Credits the bridge gives the mesh
  int unsigned held_rsp;
  int unsigned held_snp;
  int unsigned held_dat;

  // Credits the bridge gave in the current activation, RSP, SNP and DAT
  int unsigned activation_given[3];
  bit initial_checked;

  // Bridge outputs seen while rim_mesh_link_req was low
  int unsigned closed_pulses;
  int unsigned closed_flits;
  cycle_t first_closed_cycle;

  // Messages waiting for the bridge
  rim_tb_rsp_out rsp_q[$];
  rim_tb_snp_out snp_q[$];
  rim_tb_dat_out dat_q[$];
  rim_tb_dat_out dat_cur;
  int unsigned dat_cur_beat;

  // Flits shown this cycle
  bit rsp_valid_d;
  rim_tb_rsp_out rsp_sent[$];
  bit snp_valid_d;
  rim_tb_snp_out snp_sent;
  bit dat_valid_d;
  rim_tb_dat_out dat_sent;
  bit dat_sent_last;
  bit dat_sent_first;

  // Incoming two-flit DAT messages
  bit dat_in_open;
  rim_pkg::dat_header_t dat_in_header;
  rim_pkg::line_data_t dat_in_data;
  rim_pkg::line_mask_t dat_in_mask;
  rim_pkg::line_poison_t dat_in_poison;

  // Directed holds: credits of a held channel are given only while allowed
  bit credit_hold[NumOutChannels];
  int unsigned credit_allow[NumOutChannels];
  bit snp_hold;

  // Statistics
  int unsigned flits_in[NumOutChannels];
  int unsigned flits_to_bridge;
  bit parity_injected;
  int unsigned dat_flits_to_bridge;
  int unsigned payload_flips;
  int last_flip_bit;
  int unsigned req_falls;
  cycle_t req_fall_cycle;
  int unsigned req_msgs;
  int unsigned two_slot_req_flits;

  function new(virtual rim_tb_mesh_if vif, rim_tb_cfg cfg, rim_tb_rng rng);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
  endfunction

  function bit up();
    return ack_d && req_seen;
  endfunction

  // Whether the bridge holds a credit of a channel to the mesh
  function bit bridge_has_credit(int unsigned ch);
    return given[ch] > taken[ch];
  endfunction

  // Whether the bridge holds the credits for a whole message of a channel
  function bit bridge_has_credits(int unsigned ch, int unsigned flits);
    return given[ch] >= taken[ch] + flits;
  endfunction

  function void clear_credits();
    for (int ch = 0; ch < NumOutChannels; ch++) begin
      give_initial[ch] = 0;
      return_due[ch].delete();
      given[ch]   = 0;
      taken[ch]   = 0;
      pulse_d[ch] = 1'b0;
    end
    held_rsp = 0;
    held_snp = 0;
    held_dat = 0;
    rsp_q.delete();
    snp_q.delete();
    dat_q.delete();
    dat_cur = null;
    dat_in_open = 1'b0;
    rsp_valid_d = 1'b0;
    snp_valid_d = 1'b0;
    dat_valid_d = 1'b0;
    rsp_sent.delete();
    snp_sent = null;
    dat_sent = null;
  endfunction

  function void reset();
    clear_credits();
    ack_d = 1'b0;
    req_seen = 1'b0;
    ack_count = 0;
    down_count = 0;
  endfunction

  // Describe the link state at a stop
  function void report_open();
    rim_tb_log::info($sformatf(
                     {
                       "link: up %0b, request %0b, %0d activations, credits held for the bridge ",
                       "RSP %0d SNP %0d DAT %0d, queued RSP %0d SNP %0d DAT %0d, credits given ",
                       "REQ %0d/%0d RSP %0d/%0d DAT %0d/%0d (given/used)"
                     },
                     up(),
                     req_seen,
                     activations,
                     held_rsp,
                     held_snp,
                     held_dat,
                     rsp_q.size(),
                     snp_q.size(),
                     dat_q.size() + (dat_cur != null),
                     given[ChReq],
                     taken[ChReq],
                     given[ChRsp],
                     taken[ChRsp],
                     given[ChDat],
                     taken[ChDat]
                     ));
  endfunction

  function void drive_idle();
    vif.req_credit = 1'b0;
    vif.rsp_out_credit = 1'b0;
    vif.dat_out_credit = 1'b0;
    vif.rsp_in_valid = 1'b0;
    vif.rsp_in_flit = '0;
    vif.snp_valid = 1'b0;
    vif.snp_flit = '0;
    vif.dat_in_valid = 1'b0;
    vif.dat_in_flit = '0;
    vif.link_ack = 1'b0;
  endfunction

  // Outputs while the block is in reset
  function void check_reset_outputs();
    rim_tb_log::check(
        vif.req_valid !== 1'b1 && vif.rsp_out_valid !== 1'b1 && vif.dat_out_valid !== 1'b1, "reset",
        "a mesh valid is high in reset");
    rim_tb_log::check(
        vif.rsp_in_credit !== 1'b1 && vif.snp_credit !== 1'b1 && vif.dat_in_credit !== 1'b1,
        "reset", "a credit is given in reset");
    rim_tb_log::check(vif.link_req !== 1'b1, "reset", "rim_mesh_link_req is high in reset");
  endfunction

  // Everything seen at this edge
  function void sample ();
    rim_pkg::req_msg_t req_msgs_now[$];
    rim_pkg::rsp_msg_t rsp_msgs_now[$];
    bit dat_ready;
    bit link_req;

    link_req = vif.link_req === 1'b1;

    // Check that a closed link carries nothing from the bridge
    if (!link_req) begin
      check_closed();
    end

    // Flits from the bridge
    if (vif.req_valid === 1'b1) begin
      take_req(req_msgs_now);
    end
    if (vif.rsp_out_valid === 1'b1) begin
      take_rsp(rsp_msgs_now);
    end
    dat_ready = 1'b0;
    if (vif.dat_out_valid === 1'b1) begin
      dat_ready = take_dat();
    end

    // Credits given at this edge
    for (int ch = 0; ch < NumOutChannels; ch++) begin
      if (pulse_d[ch]) begin
        given[ch]++;
      end
    end

    // Credits the bridge gives
    if (up()) begin
      count_activation_credits();
      if (vif.rsp_in_credit === 1'b1) begin
        held_rsp++;
        rim_tb_log::check(held_rsp <= rim_pkg::RspRxDepth, "link", $sformatf(
                          "bridge gave RSP credit %0d, more than its %0d buffer entries",
                          held_rsp,
                          rim_pkg::RspRxDepth
                          ));
      end
      if (vif.snp_credit === 1'b1) begin
        held_snp++;
        rim_tb_log::check(held_snp <= rim_pkg::SnoopQueueDepth, "link", $sformatf(
                          "bridge gave SNP credit %0d, more than its %0d queue entries",
                          held_snp,
                          rim_pkg::SnoopQueueDepth
                          ));
      end
      if (vif.dat_in_credit === 1'b1) begin
        held_dat++;
        rim_tb_log::check(held_dat <= rim_pkg::DatRxDepth, "link", $sformatf(
                          "bridge gave DAT credit %0d, more than its %0d buffer entries",
                          held_dat,
                          rim_pkg::DatRxDepth
                          ));
      end
    end

    // Our flits taken at this edge
    if (rsp_valid_d) begin
      foreach (rsp_sent[k]) begin
        home.rsp_delivered(rsp_sent[k]);
      end
    end
    if (snp_valid_d) begin
      home.snp_delivered(snp_sent);
    end
    if (dat_valid_d && dat_sent_first) begin
      home.dat_first_delivered(dat_sent);
    end
    if (dat_valid_d && dat_sent_last) begin
      home.dat_delivered(dat_sent);
    end

    // Hand the bridge's messages to the homes in a safe order
    // Write-backs and evictions first, then responses, then data, then new
    // requests, so that a chained request is never seen ahead of the data
    // that freed its line in the same cycle.
    foreach (req_msgs_now[k]) begin
      if (req_msgs_now[k].opcode == rim_pkg::REQ_WRITE_BACK_FULL ||
          req_msgs_now[k].opcode == rim_pkg::REQ_EVICT) begin
        home.on_req(req_msgs_now[k]);
      end
    end
    foreach (rsp_msgs_now[k]) begin
      home.on_rsp(rsp_msgs_now[k]);
    end
    if (dat_ready) begin
      home.on_dat(dat_in_header, dat_in_data, dat_in_mask, dat_in_poison);
    end
    foreach (req_msgs_now[k]) begin
      if (req_msgs_now[k].opcode != rim_pkg::REQ_WRITE_BACK_FULL &&
          req_msgs_now[k].opcode != rim_pkg::REQ_EVICT) begin
        home.on_req(req_msgs_now[k]);
      end
    end

    // Activation and deactivation
    if (!ack_d) begin
      if (link_req) begin
        ack_count++;
      end else begin
        ack_count = 0;
      end
    end else if (!link_req) begin
      down_count++;
    end
    if (req_seen && !link_req) begin
      req_falls++;
      req_fall_cycle = rim_tb_log::now;
    end
    req_seen = link_req;
  endfunction

  // Bridge outputs in a cycle in which rim_mesh_link_req is low
  // Nothing may be sent once the request has fallen, and a credit pulse of a
  // closed link would be counted by a mesh that still listens to it, so that
  // its next activation starts with credits the bridge's buffers do not back.
  local function void check_closed();
    string seen;
    int unsigned pulses;
    int unsigned flits;
    seen   = "";
    pulses = 0;
    flits  = 0;
    if (vif.rsp_in_credit === 1'b1) begin
      seen = {seen, " rim_mesh_rsp_credit"};
      pulses++;
    end
    if (vif.snp_credit === 1'b1) begin
      seen = {seen, " rim_mesh_snp_credit"};
      pulses++;
    end
    if (vif.dat_in_credit === 1'b1) begin
      seen = {seen, " rim_mesh_dat_credit"};
      pulses++;
    end
    if (vif.req_valid === 1'b1) begin
      seen = {seen, " rim_mesh_req_valid"};
      flits++;
    end
    if (vif.rsp_out_valid === 1'b1) begin
      seen = {seen, " rim_mesh_rsp_valid"};
      flits++;
    end
    if (vif.dat_out_valid === 1'b1) begin
      seen = {seen, " rim_mesh_dat_valid"};
      flits++;
    end
    if (pulses + flits == 0) begin
      return;
    end
    if (closed_pulses + closed_flits == 0) begin
      first_closed_cycle = rim_tb_log::now;
    end
    closed_pulses += pulses;
    closed_flits += flits;
    rim_tb_log::error("link", $sformatf(
                      "%s high while rim_mesh_link_req is low (acknowledge %0b, request low since %0d)",
                      seen.substr(
                          1, seen.len() - 1
                      ),
                      ack_d,
                      req_seen ? rim_tb_log::now : req_fall_cycle
                      ));
  endfunction

  // Count the bridge's credit pulses of this activation
  // The bridge's buffers are empty when the link comes up, so it owes exactly
  // its initial credits, one pulse per cycle per channel. Once the largest
  // of them has had time to arrive, each channel must have given them all.
  local function void count_activation_credits();
    int unsigned depth[3];
    bit pulse[3];
    string names[3];
    depth = '{rim_pkg::RspRxDepth, rim_pkg::SnoopQueueDepth, rim_pkg::DatRxDepth};
    pulse = '{vif.rsp_in_credit === 1'b1, vif.snp_credit === 1'b1, vif.dat_in_credit === 1'b1};
    names = '{"RSP", "SNP", "DAT"};
    for (int ch = 0; ch < 3; ch++) begin
      if (pulse[ch]) begin
        activation_given[ch]++;
      end
    end
    if (initial_checked || rim_tb_log::now < up_cycle + InitialCreditCycles) begin
      return;
    end
    initial_checked = 1'b1;
    for (int ch = 0; ch < 3; ch++) begin
      rim_tb_log::check(activation_given[ch] >= depth[ch], "link", $sformatf(
                        "activation %0d: the bridge gave %0d %s credits in its first %0d cycles, not its %0d initial ones",
                        activations,
                        activation_given[ch],
                        names[ch],
                        InitialCreditCycles,
                        depth[ch]
                        ));
    end
  endfunction

  // Credit and link checks common to every received flit
  local function bit take_common(int unsigned ch, string name);
    flits_in[ch]++;
    if (!up()) begin
      rim_tb_log::error("link", $sformatf("%s flit sent while the link is not up", name));
      return 1'b0;
    end
    if (given[ch] <= taken[ch]) begin
      rim_tb_log::error(
          "link", $sformatf(
          "%s flit sent without a credit (%0d given, %0d used)", name, given[ch], taken[ch]));
    end
    taken[ch]++;
    return_due[ch].push_back(rim_tb_log::now + cfg.mesh_credit_delay);
    return 1'b1;
  endfunction

  local function void take_req(ref rim_pkg::req_msg_t msgs[$]);
    rim_pkg::req_flit_t flit;
    flit = vif.req_flit;
    if (!take_common(ChReq, "REQ")) begin
      return;
    end
    rim_tb_log::check(
        flit.parity === rim_tb_req_parity(flit.payload), "link", $sformatf(
        "REQ flit parity 0x%0h, expected 0x%0h", flit.parity, rim_tb_req_parity(flit.payload)));
    rim_tb_log::check(flit.payload.reserved == '0, "link", "REQ flit reserved bits set");
    rim_tb_log::check(flit.payload.slot[0].valid === 1'b1, "link", $sformatf(
                      "REQ flit without a message in slot 0 (slot 1 %s %s txn 0x%0h)",
                      flit.payload.slot[1].valid ? "holds" : "is empty too",
                      flit.payload.slot[1].opcode.name(),
                      flit.payload.slot[1].txn_id
                      ));
    if (flit.payload.slot[1].valid === 1'b1) begin
      two_slot_req_flits++;
    end
    for (int s = 0; s < 2; s++) begin
      if (flit.payload.slot[s].valid === 1'b1) begin
        msgs.push_back(flit.payload.slot[s]);
        req_msgs++;
      end
    end
  endfunction

  local function void take_rsp(ref rim_pkg::rsp_msg_t msgs[$]);
    rim_pkg::rsp_flit_t flit;
    flit = vif.rsp_out_flit;
    if (!take_common(ChRsp, "RSP")) begin
      return;
    end
    rim_tb_log::check(
        flit.parity === rim_tb_rsp_parity(flit.payload), "link", $sformatf(
        "RSP flit parity 0x%0h, expected 0x%0h", flit.parity, rim_tb_rsp_parity(flit.payload)));
    rim_tb_log::check(flit.payload.reserved == '0, "link", "RSP flit reserved bits set");
    rim_tb_log::check(flit.payload.slot[0].valid === 1'b1, "link", $sformatf(
                      "RSP flit without a message in slot 0 (slot 1 %s %s txn 0x%0h)",
                      flit.payload.slot[1].valid ? "holds" : "is empty too",
                      flit.payload.slot[1].opcode.name(),
                      flit.payload.slot[1].txn_id
                      ));
    for (int s = 0; s < 2; s++) begin
      if (flit.payload.slot[s].valid === 1'b1) begin
        rim_tb_log::check(flit.payload.slot[s].err == rim_pkg::RESP_OK, "link",
                          "bridge RSP message with a response error");
        msgs.push_back(flit.payload.slot[s]);
      end
    end
  endfunction

  // Collect a DAT message, two flits in the Small build
  local function bit take_dat();
    rim_pkg::dat_flit_t flit;
    rim_pkg::dat_header_t h;
    int unsigned beat;
    int unsigned low;
    int unsigned bytes;
    flit = vif.dat_out_flit;
    if (!take_common(ChDat, "DAT")) begin
      return 1'b0;
    end
    h = flit.payload.header;
    rim_tb_log::check(
        flit.parity === rim_tb_dat_parity(flit.payload), "link", $sformatf(
        "DAT flit parity 0x%0h, expected 0x%0h", flit.parity, rim_tb_dat_parity(flit.payload)));
    rim_tb_log::check(flit.payload.reserved == '0, "link", "DAT flit reserved bits set");
    rim_tb_log::check(h.err == rim_pkg::RESP_OK, "link", "bridge DAT message with err not OK");
    beat  = int'(h.beat);
    bytes = rim_pkg::DataWidth / 8;
    if (rim_pkg::BeatsPerLine == 1) begin
      rim_tb_log::check(beat == 0, "link", "DAT beat bit set in the Large build");
      dat_in_header = h;
      dat_in_data   = rim_pkg::line_data_t'(flit.payload.data);
      dat_in_mask   = flit.payload.byte_mask;
      dat_in_poison = h.poison;
      return 1'b1;
    end
    if (!dat_in_open) begin
      if (beat != 0) begin
        rim_tb_log::error("link", "DAT message starts with beat 1");
        return 1'b0;
      end
      dat_in_open   = 1'b1;
      dat_in_header = h;
      dat_in_data   = '0;
      dat_in_mask   = '0;
      dat_in_poison = '0;
    end else begin
      if (beat != 1 || h.opcode != dat_in_header.opcode || h.txn_id != dat_in_header.txn_id ||
          h.home != dat_in_header.home) begin
        rim_tb_log::error("link", $sformatf(
                          "DAT flit %s txn 0x%0h beat %0d between the two flits of %s txn 0x%0h",
                          h.opcode.name(),
                          h.txn_id,
                          beat,
                          dat_in_header.opcode.name(),
                          dat_in_header.txn_id
                          ));
        dat_in_open = 1'b0;
        return 1'b0;
      end
      dat_in_open = 1'b0;
    end

    // Take the words this flit carries
    low = beat * bytes;
    dat_in_data[8*low+:rim_pkg::DataWidth] = flit.payload.data;
    // Mask and poison bits are numbered within the flit
    for (int unsigned b = low; b < low + bytes; b++) begin
      dat_in_mask[b] = flit.payload.byte_mask[b-low];
    end
    for (int unsigned w = low / 8; w < (low + bytes) / 8; w++) begin
      dat_in_poison[w] = h.poison[w-low/8];
    end
    return !dat_in_open;
  endfunction

  // Values for the next cycle
  function void drive();
    bit link_req;
    link_req = req_seen;

    // Acknowledge
    if (!ack_d && link_req && ack_count >= cfg.link_ack_delay) begin
      ack_d = 1'b1;
      activations++;
      up_cycle = rim_tb_log::now;
      activation_given = '{0, 0, 0};
      initial_checked = 1'b0;
      give_initial[ChReq] = cfg.mesh_req_depth;
      give_initial[ChRsp] = cfg.mesh_rsp_depth;
      give_initial[ChDat] = cfg.mesh_dat_depth;
    end else if (ack_d && !link_req && down_count >= cfg.link_ack_drop_delay) begin
      rim_tb_log::info($sformatf(
                       "link: activation %0d from cycle %0d ends, bridge gave RSP %0d SNP %0d DAT %0d credits",
                       activations,
                       up_cycle,
                       activation_given[0],
                       activation_given[1],
                       activation_given[2]
                       ));
      ack_d = 1'b0;
      down_count = 0;
      ack_count = 0;
      clear_credits();
      home.link_reset();
    end
    vif.link_ack = ack_d;

    rsp_valid_d  = 1'b0;
    snp_valid_d  = 1'b0;
    dat_valid_d  = 1'b0;
    for (int ch = 0; ch < NumOutChannels; ch++) begin
      pulse_d[ch] = 1'b0;
    end
    if (ack_d && link_req) begin
      drive_credits();
      drive_rsp();
      drive_snp();
      drive_dat();
    end
    vif.req_credit = pulse_d[ChReq];
    vif.rsp_out_credit = pulse_d[ChRsp];
    vif.dat_out_credit = pulse_d[ChDat];
    vif.rsp_in_valid = rsp_valid_d;
    vif.snp_valid = snp_valid_d;
    vif.dat_in_valid = dat_valid_d;
  endfunction

  local function void drive_credits();
    for (int ch = 0; ch < NumOutChannels; ch++) begin
      if (credit_hold[ch] && credit_allow[ch] == 0) begin
        continue;
      end
      if (give_initial[ch] > 0) begin
        give_initial[ch]--;
        pulse_d[ch] = 1'b1;
      end else if (return_due[ch].size() != 0 && return_due[ch][0] <= rim_tb_log::now) begin
        void'(return_due[ch].pop_front());
        pulse_d[ch] = 1'b1;
      end
      if (pulse_d[ch] && credit_hold[ch]) begin
        credit_allow[ch]--;
      end
    end
  endfunction

  // Parity of a flit to the bridge, broken once if asked
  local function bit corrupt_next();
    flits_to_bridge++;
    if (cfg.parity_error_flit != 0 && flits_to_bridge == cfg.parity_error_flit) begin
      parity_injected = 1'b1;
      rim_tb_log::info($sformatf(
                       "injecting a parity error on flit %0d to the bridge", flits_to_bridge));
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Payload bit that breaks a corrupted flit's parity, or -1 for parity bit 0
  local function int payload_flip(int unsigned width, string channel);
    if (!cfg.parity_flip_payload) begin
      return -1;
    end
    last_flip_bit = int'(rng.below(width));
    payload_flips++;
    rim_tb_log::info($sformatf(
                     "breaking the parity of %s flit %0d with payload bit %0d",
                     channel,
                     flits_to_bridge,
                     last_flip_bit
                     ));
    return last_flip_bit;
  endfunction

  // Payload bit of the directed DAT flip
  local function int directed_flip(int unsigned width);
    if (cfg.dat_flip_bit >= width) begin
      rim_tb_log::error(
          "link", $sformatf(
          "DAT flip of payload bit %0d asked, the payload has %0d bits", cfg.dat_flip_bit, width));
      return -1;
    end
    last_flip_bit = int'(cfg.dat_flip_bit);
    payload_flips++;
    rim_tb_log::info($sformatf(
                     "flipping payload bit %0d of DAT flit %0d to the bridge after its parity",
                     last_flip_bit,
                     dat_flits_to_bridge
                     ));
    return last_flip_bit;
  endfunction

  local function void drive_rsp();
    rim_pkg::rsp_flit_t flit;
    int unsigned count;
    int unsigned first;
    int flip;
    rsp_sent.delete();
    if (held_rsp == 0) begin
      return;
    end
    flit = '0;
    if (rng.chance(cfg.pct_empty_flit)) begin
      count = 0;
    end else if (rsp_q.size() == 0) begin
      return;
    end else begin
      count = (rsp_q.size() >= 2 && !rng.chance(cfg.pct_single_slot)) ? 2 : 1;

      // Send a message meant to be dropped alone, so that no other is lost
      if (rsp_q[0].corrupt || (count == 2 && rsp_q[1].corrupt)) begin
        count = 1;
      end
    end

    // Put a lone message in slot 1 now and then
    first = (count == 1 && rng.chance(cfg.pct_single_slot / 2)) ? 1 : 0;
    for (int s = 0; s < count; s++) begin
      rsp_sent.push_back(rsp_q.pop_front());
      rsp_sent[s].sent_at = rim_tb_log::now + 1;
      flit.payload.slot[first+s] = rsp_sent[s].msg;
    end
    flit.parity = rim_tb_rsp_parity(flit.payload);
    if (corrupt_next() || (count == 1 && rsp_sent[0].corrupt)) begin
      flip = payload_flip($bits(flit.payload), "RSP");
      if (flip < 0) begin
        flit.parity[0] = ~flit.parity[0];
      end else begin
        flit.payload[flip] = ~flit.payload[flip];
      end
      parity_injected = 1'b1;
    end
    held_rsp--;
    rsp_valid_d = 1'b1;
    vif.rsp_in_flit = flit;
  endfunction

  local function void drive_snp();
    rim_pkg::snp_flit_t flit;
    int flip;
    if (snp_hold || held_snp == 0 || snp_q.size() == 0) begin
      return;
    end
    snp_sent = snp_q.pop_front();
    snp_sent.sent_at = rim_tb_log::now + 1;
    flit = '0;
    flit.payload.msg = snp_sent.msg;
    flit.parity = rim_tb_snp_parity(flit.payload);
    if (corrupt_next() || snp_sent.corrupt) begin
      flip = payload_flip($bits(flit.payload), "SNP");
      if (flip < 0) begin
        flit.parity[0] = ~flit.parity[0];
      end else begin
        flit.payload[flip] = ~flit.payload[flip];
      end
      snp_sent.corrupt = 1'b1;
    end
    held_snp--;
    snp_valid_d  = 1'b1;
    vif.snp_flit = flit;
  endfunction

  local function void drive_dat();
    rim_pkg::dat_flit_t flit;
    int unsigned bytes;
    bit corrupt;
    bit directed;
    int flip;
    if (dat_cur == null) begin
      if (dat_q.size() == 0 || held_dat < rim_pkg::BeatsPerLine) begin
        return;
      end
      dat_cur = dat_q.pop_front();
      dat_cur_beat = 0;
    end
    if (held_dat == 0) begin
      return;
    end
    bytes = rim_pkg::DataWidth / 8;
    flit = '0;
    flit.payload.header = dat_cur.header;
    flit.payload.header.beat = (rim_pkg::BeatsPerLine > 1) ? 1'(dat_cur_beat) : 1'b0;
    // Poison bits are numbered within the flit
    flit.payload.header.poison = '0;
    for (int unsigned w = 0; w < rim_pkg::BeatWords; w++) begin
      flit.payload.header.poison[w] = dat_cur.poison[rim_pkg::BeatWords*dat_cur_beat+w];
    end
    flit.payload.byte_mask = '0;
    flit.payload.byte_mask[rim_pkg::DataWidth/8-1:0] = '1;
    flit.payload.data = dat_cur.data[8*bytes*dat_cur_beat+:rim_pkg::DataWidth];
    flit.parity = rim_tb_dat_parity(flit.payload);
    corrupt = corrupt_next();
    dat_flits_to_bridge++;
    directed = cfg.dat_flip_flit != 0 && dat_flits_to_bridge == cfg.dat_flip_flit;
    if (corrupt || directed) begin
      if (directed) begin
        flip = directed_flip($bits(flit.payload));
      end else begin
        flip = payload_flip($bits(flit.payload), "DAT");
      end
      if (flip < 0) begin
        flit.parity[0] = ~flit.parity[0];
      end else begin
        flit.payload[flip] = ~flit.payload[flip];
      end
      parity_injected = 1'b1;

      // The bridge passes on a bad second flit with every word poisoned
      // Any other flit with bad parity is dropped, whatever bit was flipped.
      if (rim_pkg::BeatsPerLine > 1 && dat_cur_beat == 1) begin
        home.dat_half_poisoned(dat_cur);
        if (flip >= 0) begin
          home.dat_bit_flipped(dat_cur, flip);
        end
      end
    end
    held_dat--;
    dat_valid_d = 1'b1;
    dat_sent = dat_cur;
    dat_sent_first = dat_cur_beat == 0;
    dat_cur_beat++;
    dat_sent_last = dat_cur_beat == rim_pkg::BeatsPerLine;
    if (dat_sent_last) begin
      dat_cur = null;
    end
    vif.dat_in_flit = flit;
  endfunction
endclass
