// Directory home models and the CPU side of the coherence protocol

typedef class rim_tb_cpu;

typedef enum int {
  OP_READ_ONCE,
  OP_READ_UNIQUE,
  OP_MAKE_UNIQUE,
  OP_WRITE_PTL,
  OP_CPU_LOAD,
  OP_CPU_STORE
} rim_tb_op_kind_e;

typedef enum int {
  STAGE_NEW,
  STAGE_TIMER,
  STAGE_WAIT_ACK,
  STAGE_WAIT_SNOOP,
  STAGE_WAIT_DATA
} rim_tb_op_stage_e;

// Responses that a home can send with another home's number
typedef enum int {
  WRONG_HOME_NONE,
  WRONG_HOME_READ_DATA,
  WRONG_HOME_GRANT,
  WRONG_HOME_WRITE_BACK_DBID,
  WRONG_HOME_RETRY_ACK
} rim_tb_wrong_home_e;

// One transaction in a line's queue at its home
class rim_tb_op;
  rim_tb_op_kind_e kind;
  rim_tb_op_stage_e stage;
  int unsigned tag;
  rim_tb_piece piece;
  int unsigned cpu;
  bit notify;
  cycle_t arrival;
  cycle_t due;

  function bit from_bridge();
    return kind == OP_READ_ONCE || kind == OP_READ_UNIQUE || kind == OP_MAKE_UNIQUE ||
        kind == OP_WRITE_PTL;
  endfunction
endclass

// State of one bridge tag at the homes
class rim_tb_tag;
  bit active;
  rim_tb_piece piece;
  rim_pkg::line_addr_t line_addr;
  rim_tb_op_kind_e kind;
  bit grant_sent;
  bit granted;
  bit acked;
  bit wbf_seen;
  bit dbid_sent;
  bit dbid_delivered;
  bit supplied;
  bit released_at_wb;
  bit evict_seen;
  bit refused;
  bit dbid_bad;
  bit ack_owed;
  bit cpu_waits_for_wb;
endclass

// Directory entry of one line
class rim_tb_hline;
  rim_pkg::line_addr_t line_addr;
  rim_pkg::line_data_t mem;
  rim_pkg::line_poison_t poison;
  bit cpu_dirty;
  int cpu_owner;
  bit bridge_owned;
  int unsigned owner_tag;
  bit owner_acked;
  rim_pkg::line_data_t grant_data;
  rim_pkg::line_poison_t grant_poison;
  rim_tb_op ops[$];

  // Directed controls and counts
  int unsigned latency_override;
  int unsigned read_latency_override;
  int unsigned wb_latency_override;
  int unsigned evict_latency_override;
  int unsigned snoop_on_ack;
  int unsigned snoop_on_ack_delay;
  bit snoop_on_ack_store;

  // Snoop the line this many cycles after its grant reaches the bridge
  // This breaks the rule that no snoop comes before the CompAck.
  int unsigned snoop_on_grant;
  int unsigned snoop_on_grant_delay;

  // Keep the grant back, once due, until the test releases it
  bit hold_grant;

  // Keep the ReadOnce data back, once due, until the test releases it
  bit hold_read;

  // Keep the CompDBIDResp of a WriteBackFull or WritePtl back until the test releases it
  bit hold_write_back;
  bit write_back_held;
  rim_tb_rsp_out held_dbid;
  int unsigned grants;
  int unsigned snoops;
  int unsigned releases;
  int unsigned supplies;

  // Error injection on this line's responses
  rim_pkg::resp_err_e grant_error;
  int unsigned grant_errors;
  int unsigned dbid_errors;
  bit poison_on_release_set;
  rim_pkg::line_poison_t poison_on_release;
  int unsigned failed_grants;

  // Protocol faults of this line's home and what it received
  int unsigned evict_retries;
  int unsigned write_back_retries;
  int unsigned write_ptls_seen;
  rim_pkg::line_poison_t write_ptl_poison;
  int unsigned dbid_parity_errors;

  // Grants a test sends after their requester timed out
  int unsigned late_grants;

  // Send the line's next response of this kind with the next home's number
  // Such a message names no waiting tracker, so the bridge must drop it.
  rim_tb_wrong_home_e wrong_home;
endclass

// An outstanding snoop to the bridge
class rim_tb_snoop;
  int unsigned home;
  int unsigned id;
  rim_pkg::line_addr_t line_addr;
  bit probe;
  bit early;
  bit delivered;
  cycle_t arrival;
  int unsigned no_rsp_credit;
  int unsigned no_dat_credit;
endclass

// A refused request waiting for its CreditGrant
class rim_tb_retry;
  int unsigned tag;
  rim_tb_piece piece;
  bit delivered;
  cycle_t delivered_at;
endclass

// Retry and snoop state of one home
class rim_tb_port;
  rim_tb_retry retried[$];
  int unsigned grants_delivered;
  int unsigned grants_owed;
  int unsigned credited_seen;
  cycle_t last_grant_at;
  int unsigned next_snoop_id;
  int unsigned force_retries;
  bit no_random_retries;
  int unsigned grant_delay_override;
  bit hold_grants;
  int unsigned held_grants;
  int unsigned grant_before_retry;
  int unsigned retries;
  int unsigned credited;

  // Refuse this share of requests instead of the configured one, when set
  int unsigned refuse_pct;

  // Send each CreditGrant with its RetryAck or up to two cycles after it
  bit grant_with_retry;

  // Last cycle in which a delivered grant was owed to no waiting refusal
  cycle_t spare_grant_at;
  cycle_t last_retry_at;
  int unsigned grant_gaps[4];
  int unsigned requests_in_window;
endclass

typedef enum int {
  EV_WAKE,
  EV_RSP,
  EV_CPU_OP,
  EV_CREDIT_GRANT
} rim_tb_event_kind_e;

class rim_tb_event;
  rim_tb_event_kind_e kind;
  rim_tb_hline line;
  rim_tb_rsp_out rsp;
  rim_tb_op op;
  int unsigned home;
endclass

class rim_tb_home;
  rim_tb_cfg cfg;
  rim_tb_rng rng;
  rim_tb_ref refm;
  rim_tb_link link;
  rim_tb_cpu cpu;

  rim_tb_hline lines[rim_pkg::line_addr_t];
  rim_tb_tag tags[int];
  rim_tb_port ports[rim_pkg::NumHomes];
  rim_tb_snoop snoops[int];
  rim_tb_event events[cycle_t][$];

  // Statistics
  int unsigned grants;
  int unsigned read_onces;
  int unsigned write_backs;
  int unsigned write_ptls;
  int unsigned evicts;
  int unsigned snoops_sent;
  int unsigned data_snoops;
  int unsigned release_snoops;
  int unsigned max_snoop_latency;
  int unsigned max_snoops_queued;
  int unsigned snoop_bursts;
  cycle_t snoop_times[$];
  int unsigned saved_dirty;
  int unsigned cpu_loads;
  int unsigned cpu_stores;
  int unsigned cpu_requests;
  int unsigned retries_sent;
  int unsigned credit_grants_sent;
  int unsigned grants_with_retry;
  int unsigned link_resets;
  cycle_t last_activity;
  int unsigned probes_answered;
  int unsigned early_snoops;
  int unsigned early_snoop_releases;
  int unsigned early_snoop_supplies;
  cycle_t early_snoop_due[$];
  rim_pkg::line_addr_t early_snoop_lines[$];
  int unsigned unanswered_at_link_reset;
  int unsigned error_grants;
  int unsigned error_grants_delivered;
  cycle_t error_grant_delivered_at;
  int unsigned bad_dbids;
  int unsigned retry_timeouts;
  int unsigned early_releases;
  int unsigned write_back_refusals;
  int unsigned dropped_dbids;
  int unsigned late_grants_answered;
  int unsigned snoops_cut_by_drain_timeout;
  int unsigned wrong_home_sent;
  cycle_t wrong_home_sent_at;
  cycle_t drain_started_at;

  function new(rim_tb_cfg cfg, rim_tb_rng rng, rim_tb_ref refm, rim_tb_link link);
    this.cfg  = cfg;
    this.rng  = rng;
    this.refm = refm;
    this.link = link;
    foreach (ports[h]) begin
      ports[h] = new();
    end
  endfunction

  function rim_tb_hline get_line(rim_pkg::line_addr_t line_addr);
    rim_tb_hline ln;
    if (lines.exists(line_addr)) begin
      return lines[line_addr];
    end
    ln = new();
    ln.line_addr = line_addr;
    ln.mem = rim_tb_initial_line(line_addr);
    ln.poison = '0;
    ln.cpu_owner = -1;
    lines[line_addr] = ln;
    return ln;
  endfunction

  local function void schedule(cycle_t due, rim_tb_event ev);
    if (due < rim_tb_log::now) begin
      due = rim_tb_log::now;
    end
    events[due].push_back(ev);
  endfunction

  local function void wake(rim_tb_hline ln, cycle_t due);
    rim_tb_event ev;
    ev = new();
    ev.kind = EV_WAKE;
    ev.line = ln;
    schedule(due, ev);
  endfunction

  // Queue a response message to the bridge
  local function rim_tb_rsp_out make_rsp(rim_pkg::rsp_opcode_e opcode, int unsigned home,
                                         int unsigned txn_id, rim_tb_out_kind_e kind);
    rim_tb_rsp_out o;
    o = new();
    o.msg = '0;
    o.msg.valid = 1'b1;
    o.msg.opcode = opcode;
    o.msg.err = rim_pkg::RESP_OK;
    o.msg.home = rim_pkg::home_t'(home);
    o.msg.txn_id = rim_pkg::txn_id_t'(txn_id);
    o.kind = kind;
    o.tag = txn_id;
    return o;
  endfunction

  local function void send_rsp_at(cycle_t due, rim_tb_rsp_out o);
    rim_tb_event ev;
    ev = new();
    ev.kind = EV_RSP;
    ev.rsp = o;
    schedule(due, ev);
  endfunction

  local function void send_comp_data(rim_tb_hline ln, int unsigned tag, rim_tb_out_kind_e kind,
                                     rim_pkg::resp_err_e err = rim_pkg::RESP_OK);
    rim_tb_dat_out o;
    o = new();
    o.header = '0;
    o.header.opcode = rim_pkg::DAT_COMP_DATA;
    o.header.err = err;
    o.header.home = rim_pkg::home_of(ln.line_addr);
    o.header.txn_id = rim_pkg::txn_id_t'(tag);
    o.data = ln.mem;
    o.poison = ln.poison;
    o.kind = kind;
    o.tag = tag;
    link.dat_q.push_back(o);
  endfunction

  function int unsigned ownership_latency(rim_tb_hline ln);
    if (ln.latency_override != 0) begin
      return ln.latency_override;
    end
    return cfg.own_latency + rng.below(cfg.own_spread + 1);
  endfunction

  // Save a CPU's dirty copy and take the line back from the CPUs
  local function void recall_cpus(rim_tb_hline ln);
    if (ln.cpu_dirty) begin
      saved_dirty++;
    end
    ln.cpu_dirty = 1'b0;
    ln.cpu_owner = -1;
  endfunction

  // Let a held grant go in the next cycle, or when it falls due
  function void release_grant(rim_pkg::line_addr_t line_addr);
    rim_tb_hline ln;
    ln = get_line(line_addr);
    ln.hold_grant = 1'b0;
    wake(ln, rim_tb_log::now + 1);
  endfunction

  // Let held ReadOnce data go in the next cycle, or when it falls due
  function void release_read(rim_pkg::line_addr_t line_addr);
    rim_tb_hline ln;
    ln = get_line(line_addr);
    ln.hold_read = 1'b0;
    wake(ln, rim_tb_log::now + 1);
  endfunction

  // Let a held CompDBIDResp go in the next cycle
  function void release_write_back(rim_pkg::line_addr_t line_addr);
    rim_tb_hline ln;
    ln = get_line(line_addr);
    ln.hold_write_back = 1'b0;
    if (ln.held_dbid != null) begin
      send_rsp_at(rim_tb_log::now + 1, ln.held_dbid);
      ln.held_dbid = null;
    end
    wake(ln, rim_tb_log::now + 1);
  endfunction

  // Refuse the held request at the head of a line, with the RetryAck delivered at a given cycle
  // The request leaves the line as if it had been refused on arrival, and
  // its CreditGrant follows grant_gap cycles after the RetryAck. A link reset
  // before either is sent drops it, as it drops every other message.
  function bit refuse_held(rim_pkg::line_addr_t line_addr, cycle_t delivery,
                           int unsigned grant_gap);
    rim_tb_hline ln;
    rim_tb_op op;
    rim_tb_retry r;
    rim_tb_event ev;
    int unsigned h;
    ln = get_line(line_addr);
    if (ln.ops.size() == 0 || !ln.ops[0].from_bridge() || ln.ops[0].stage != STAGE_TIMER ||
        !tags.exists(
            ln.ops[0].tag
        )) begin
      return 1'b0;
    end
    op = ln.ops.pop_front();
    h = rim_pkg::home_of(line_addr);
    ln.write_back_held = 1'b0;
    tags[op.tag].refused = 1'b1;
    retries_sent++;
    ports[h].retries++;
    ports[h].grants_owed++;
    r = new();
    r.tag = op.tag;
    r.piece = op.piece;
    ports[h].retried.push_back(r);
    rim_tb_log::info($sformatf(
                     "home: held %s of tag 0x%0h for %s refused, RetryAck due at %0d",
                     op.kind.name(),
                     op.tag,
                     rim_tb_line_name(
                         line_addr
                     ),
                     delivery
                     ));

    // The link model sends a queued message one cycle after it is queued
    send_rsp_at(delivery - 1, make_rsp(rim_pkg::RSP_RETRY_ACK, h, op.tag, OUT_RETRY));
    ev = new();
    ev.kind = EV_CREDIT_GRANT;
    ev.home = h;
    schedule(delivery - 1 + grant_gap, ev);
    process_line(ln);
    return 1'b1;
  endfunction

  // Per-cycle work
  function void step();
    cycle_t k;
    rim_tb_event q[$];
    while (events.first(
        k
    ) && k <= rim_tb_log::now) begin
      q = events[k];
      events.delete(k);
      foreach (q[i]) begin
        handle_event(q[i]);
      end
    end

    // Note the homes that hold a grant that no waiting refusal is owed
    foreach (ports[h]) begin
      if (spare_grants(h) > 0) begin
        ports[h].spare_grant_at = rim_tb_log::now;
      end
    end

    // Send the early snoops that fall due
    for (int i = early_snoop_due.size() - 1; i >= 0; i--) begin
      if (early_snoop_due[i] <= rim_tb_log::now) begin
        send_early_snoop(early_snoop_lines[i]);
        early_snoop_due.delete(i);
        early_snoop_lines.delete(i);
      end
    end

    // Count cycles without response credit for the snoop bound
    foreach (snoops[key]) begin
      if (snoops[key].delivered) begin
        if (!link.bridge_has_credit(ChRsp)) begin
          snoops[key].no_rsp_credit++;
        end
        // A DAT message starts only with credits for all its flits
        if (!link.bridge_has_credits(ChDat, rim_pkg::BeatsPerLine)) begin
          snoops[key].no_dat_credit++;
        end
      end
    end
  endfunction

  local function void handle_event(rim_tb_event ev);
    case (ev.kind)
      EV_WAKE: process_line(ev.line);
      EV_RSP:  link.rsp_q.push_back(ev.rsp);
      EV_CPU_OP: begin
        ev.line.ops.push_back(ev.op);
        process_line(ev.line);
      end
      EV_CREDIT_GRANT: begin
        if (ports[ev.home].hold_grants) begin
          ports[ev.home].held_grants++;
        end else begin
          link.rsp_q.push_back(make_rsp(rim_pkg::RSP_CREDIT_GRANT, ev.home, 0, OUT_CREDIT_GRANT));
          credit_grants_sent++;
        end
      end
      default: ;
    endcase
  endfunction

  // Whether a home owes no CreditGrant and keeps none unspent
  // A grant is not tied to a tracker, so a grant still owed or kept goes to
  // the next refused tracker of that home, whichever request it answered.
  function bit grants_settled(int unsigned home);
    return ports[home].grants_owed == 0 &&
        ports[home].grants_delivered == ports[home].credited_seen;
  endfunction

  // Send the CreditGrants a test held back
  function void release_grants(int unsigned home, int unsigned count);
    while (count > 0 && ports[home].held_grants > 0) begin
      ports[home].held_grants--;
      count--;
      link.rsp_q.push_back(make_rsp(rim_pkg::RSP_CREDIT_GRANT, home, 0, OUT_CREDIT_GRANT));
      credit_grants_sent++;
    end
  endfunction

  // A CPU load or store enters a line's queue
  function void cpu_request(int unsigned cpu_index, rim_pkg::line_addr_t line_addr, bit store,
                            bit notify, cycle_t due);
    rim_tb_event ev;
    rim_tb_op op;
    cpu_requests++;
    op = new();
    op.kind = store ? OP_CPU_STORE : OP_CPU_LOAD;
    op.stage = STAGE_NEW;
    op.cpu = cpu_index;
    op.notify = notify;
    op.arrival = due;
    ev = new();
    ev.kind = EV_CPU_OP;
    ev.line = get_line(line_addr);
    ev.op = op;
    schedule(due, ev);
  endfunction

  // Run the head of a line's queue as far as it can go
  function void process_line(rim_tb_hline ln);
    rim_tb_op op;
    while (ln.ops.size() != 0) begin
      op = ln.ops[0];
      case (op.stage)
        STAGE_NEW: begin
          if (op.from_bridge()) begin
            recall_cpus(ln);
            if (ln.bridge_owned) begin
              rim_tb_log::error("home", $sformatf(
                                "request tag 0x%0h for %s while tag 0x%0h still owns it",
                                op.tag,
                                rim_tb_line_name(
                                    ln.line_addr
                                ),
                                ln.owner_tag
                                ));
              ln.bridge_owned = 1'b0;
            end
            case (op.kind)
              OP_READ_ONCE:
              op.due = op.arrival + (ln.read_latency_override != 0 ?
                                     ln.read_latency_override : cfg.read_latency);
              OP_WRITE_PTL: op.due = op.arrival + cfg.wb_latency;
              default: op.due = op.arrival + ownership_latency(ln);
            endcase
            if (op.due <= rim_tb_log::now) begin
              op.due = rim_tb_log::now + 1;
            end
            op.stage = STAGE_TIMER;
            wake(ln, op.due);
            return;
          end
          if (ln.bridge_owned) begin
            void'(send_snoop(ln, op));
            op.stage = STAGE_WAIT_SNOOP;
            return;
          end
          perform_cpu(ln, op);
          void'(ln.ops.pop_front());
        end
        STAGE_TIMER: begin
          if (rim_tb_log::now < op.due) begin
            return;
          end
          case (op.kind)
            OP_READ_ONCE: begin
              if (ln.hold_read) begin
                return;
              end
              if (ln.wrong_home == WRONG_HOME_READ_DATA) begin
                send_wrong_home_data(ln, op.tag, "CompData of a ReadOnce");
                void'(ln.ops.pop_front());
                continue;
              end
              send_comp_data(ln, op.tag, OUT_READ_DATA);
              refm.read_served(op.piece, ln.mem, ln.poison);
              read_onces++;
              void'(ln.ops.pop_front());
            end
            OP_WRITE_PTL: begin
              if (ln.hold_write_back) begin
                ln.write_back_held = 1'b1;
                return;
              end
              link.rsp_q.push_back(
                  make_rsp(rim_pkg::RSP_COMP_DBID, rim_pkg::home_of(ln.line_addr), op.tag, OUT_DBID
                  ));
              tags[op.tag].dbid_sent = 1'b1;
              op.stage = STAGE_WAIT_DATA;
              return;
            end
            default: begin
              if (ln.hold_grant) begin
                return;
              end
              if (grant_fails(ln, op)) begin
                refuse_grant(ln, op);
                void'(ln.ops.pop_front());
                continue;
              end
              if (ln.wrong_home == WRONG_HOME_GRANT) begin
                if (op.kind == OP_MAKE_UNIQUE) begin
                  note_wrong_home(ln, "Comp of a MakeUnique", op.tag);
                  link.rsp_q.push_back(make_rsp(rim_pkg::RSP_COMP, wrong_home(ln), op.tag, OUT_PLAIN
                                       ));
                end else begin
                  send_wrong_home_data(ln, op.tag, "CompData of a ReadUnique");
                end
                void'(ln.ops.pop_front());
                continue;
              end
              grant(ln, op);
              op.stage = STAGE_WAIT_ACK;
              return;
            end
          endcase
        end
        default: return;
      endcase
    end
  endfunction

  // The home after the line's own, which must not answer for the line
  local function int unsigned wrong_home(rim_tb_hline ln);
    return (int'(rim_pkg::home_of(ln.line_addr)) + 1) % rim_pkg::NumHomes;
  endfunction

  local function void note_wrong_home(rim_tb_hline ln, string what, int unsigned tag);
    ln.wrong_home = WRONG_HOME_NONE;
    wrong_home_sent++;
    wrong_home_sent_at = rim_tb_log::now;
    rim_tb_log::info($sformatf(
                     "home: %s of tag 0x%0h for %s sent with home %0d instead of %0d",
                     what,
                     tag,
                     rim_tb_line_name(
                         ln.line_addr
                     ),
                     wrong_home(
                         ln
                     ),
                     rim_pkg::home_of(
                         ln.line_addr
                     )
                     ));
  endfunction

  // CompData from the wrong home, with the line's bytes inverted
  // The line is neither served nor granted, so data of this message that
  // reaches AXI or a write-back fails the data checks.
  local function void send_wrong_home_data(rim_tb_hline ln, int unsigned tag, string what);
    rim_tb_dat_out o;
    note_wrong_home(ln, what, tag);
    o = new();
    o.header = '0;
    o.header.opcode = rim_pkg::DAT_COMP_DATA;
    o.header.err = rim_pkg::RESP_OK;
    o.header.home = rim_pkg::home_t'(wrong_home(ln));
    o.header.txn_id = rim_pkg::txn_id_t'(tag);
    o.data = ~ln.mem;
    o.poison = '0;
    o.kind = OUT_PLAIN;
    o.tag = tag;
    link.dat_q.push_back(o);
  endfunction

  // Whether the next grant of a line carries an error that grants nothing
  local function bit grant_fails(rim_tb_hline ln, rim_tb_op op);
    if (ln.grant_errors == 0) begin
      return 1'b0;
    end
    return ln.grant_error == rim_pkg::RESP_NDERR ||
        (ln.grant_error == rim_pkg::RESP_DERR && op.kind == OP_MAKE_UNIQUE);
  endfunction

  // Answer a grant request with a non-data error and keep the line
  local function void refuse_grant(rim_tb_hline ln, rim_tb_op op);
    rim_tb_rsp_out o;
    ln.grant_errors--;
    ln.failed_grants++;
    error_grants++;
    rim_tb_log::info($sformatf(
                     "home: %s on the grant of tag 0x%0h for %s",
                     ln.grant_error.name(),
                     op.tag,
                     rim_tb_line_name(
                         ln.line_addr
                     )
                     ));
    if (op.kind == OP_MAKE_UNIQUE) begin
      o = make_rsp(rim_pkg::RSP_COMP, rim_pkg::home_of(ln.line_addr), op.tag, OUT_FAILED_GRANT);
      o.msg.err = ln.grant_error;
      link.rsp_q.push_back(o);
    end else begin
      send_comp_data(ln, op.tag, OUT_FAILED_GRANT, ln.grant_error);
    end
  endfunction

  // Give the bridge ownership of a clean line
  local function void grant(rim_tb_hline ln, rim_tb_op op);
    rim_tb_line rl;
    rim_pkg::resp_err_e err;
    bit in_memory;
    rim_tb_log::check(
        !ln.cpu_dirty && ln.cpu_owner < 0 && !ln.bridge_owned, "home", $sformatf(
        "home model grants %s while it is dirty or owned", rim_tb_line_name(ln.line_addr)));

    // Every earlier piece on the line must already be in memory
    rl = refm.lines[ln.line_addr];
    if (op.piece != null && op.piece.version > 0) begin
      in_memory = rim_tb_lanes_equal(ln.mem, rl.ver_data[op.piece.version-1],
                                     rl.known_lanes(op.piece.version - 1));
      rim_tb_log::check(in_memory, "chain", $sformatf(
                        "%s is granted before the earlier writes to its line are in memory (memory holds version %0d, expected %0d)",
                        op.piece.name(),
                        in_memory ? 0 : refm.version_of(
                            rl, ln.mem
                        ),
                        op.piece.version - 1
                        ));
    end
    ln.bridge_owned = 1'b1;
    ln.owner_tag = op.tag;
    ln.owner_acked = 1'b0;
    // A data error on CompData poisons every word of the fill
    err = rim_pkg::RESP_OK;
    if (ln.grant_errors != 0 && ln.grant_error == rim_pkg::RESP_DERR) begin
      ln.grant_errors--;
      err = rim_pkg::RESP_DERR;
      error_grants++;
      rim_tb_log::info($sformatf(
                       "home: RESP_DERR on the CompData of tag 0x%0h for %s",
                       op.tag,
                       rim_tb_line_name(
                           ln.line_addr
                       )
                       ));
    end
    ln.grant_data   = ln.mem;
    ln.grant_poison = err == rim_pkg::RESP_DERR ? '1 : ln.poison;
    ln.grants++;
    if (op.piece != null && op.piece.kind == rim_pkg::KIND_ATOMIC) begin
      op.piece.read_data = ln.mem;
      op.piece.read_poison = ln.grant_poison;
      op.piece.read_data_valid = 1'b1;
    end
    grants++;
    tags[op.tag].grant_sent = 1'b1;
    if (op.kind == OP_MAKE_UNIQUE) begin
      link.rsp_q.push_back(make_rsp(
                           rim_pkg::RSP_COMP, rim_pkg::home_of(ln.line_addr), op.tag, OUT_GRANT));
    end else begin
      send_comp_data(ln, op.tag, OUT_GRANT, err);
    end
  endfunction

  local function rim_tb_snoop send_snoop(rim_tb_hline ln, rim_tb_op op);
    rim_tb_snp_out o;
    rim_tb_snoop s;
    rim_tb_port port;
    int unsigned h;
    h = rim_pkg::home_of(ln.line_addr);
    port = ports[h];
    s = new();
    s.home = h;
    do begin
      s.id = port.next_snoop_id;
      port.next_snoop_id = (port.next_snoop_id + 1) % (1 << rim_pkg::TxnIdWidth);
    end while (snoops.exists(
        int'(h * 1024 + s.id)
    ));
    s.line_addr = ln.line_addr;
    snoops[int'(h*1024+s.id)] = s;
    o = new();
    o.msg = '0;
    o.msg.valid = 1'b1;
    o.msg.opcode = rim_pkg::snp_opcode_e'(rng.below(4));
    o.msg.home = rim_pkg::home_t'(h);
    o.msg.txn_id = rim_pkg::txn_id_t'(s.id);
    o.msg.line_addr = ln.line_addr;
    link.snp_q.push_back(o);
    ln.snoops++;
    snoops_sent++;
    return s;
  endfunction

  // Snoop a line for the test alone, with no CPU operation behind it
  function void send_probe_snoop(rim_pkg::line_addr_t line_addr);
    rim_tb_snp_out o;
    rim_tb_snoop   s;
    int unsigned   h;
    h = rim_pkg::home_of(line_addr);
    s = new();
    s.home = h;
    s.probe = 1'b1;
    do begin
      s.id = ports[h].next_snoop_id;
      ports[h].next_snoop_id = (ports[h].next_snoop_id + 1) % (1 << rim_pkg::TxnIdWidth);
    end while (snoops.exists(
        int'(h * 1024 + s.id)
    ));
    s.line_addr = line_addr;
    snoops[int'(h*1024+s.id)] = s;
    o = new();
    o.msg = '0;
    o.msg.valid = 1'b1;
    o.msg.opcode = rim_pkg::SNP_CLEAN_INVALID;
    o.msg.home = rim_pkg::home_t'(h);
    o.msg.txn_id = rim_pkg::txn_id_t'(s.id);
    o.msg.line_addr = line_addr;
    link.snp_q.push_back(o);
    snoops_sent++;
  endfunction

  // Snoop a line that the bridge was just granted, with no CPU operation behind it
  // The home takes the answer as it takes a CPU snoop's, so a SnpResp
  // releases the line and a SnpRespData supplies it.
  local function void send_early_snoop(rim_pkg::line_addr_t line_addr);
    rim_tb_hline ln;
    rim_tb_snoop s;
    ln = get_line(line_addr);
    s = send_snoop(ln, null);
    s.early = 1'b1;
    early_snoops++;
    rim_tb_log::info($sformatf(
                     "home: early snoop of %s sent %0d cycles after its grant",
                     rim_tb_line_name(
                         line_addr
                     ),
                     ln.snoop_on_grant_delay
                     ));
  endfunction

  // Finish a CPU load or store at the home
  local function void perform_cpu(rim_tb_hline ln, rim_tb_op op);
    bit [15:0] value;
    if (op.kind == OP_CPU_LOAD) begin
      cpu_loads++;
      refm.cpu_load(op.cpu, ln.line_addr, ln.mem);
    end else begin
      cpu_stores++;
      value = 16'(rng.next64());
      ln.mem[8*(CpuLaneBase+2*op.cpu)+:16] = value;
      ln.cpu_dirty = 1'b1;
      ln.cpu_owner = int'(op.cpu);
      refm.cpu_store(op.cpu, ln.line_addr, value);
    end
    if (op.notify) begin
      cpu.op_done(op);
    end
  endfunction

  // Whether a home refuses this request
  local function bit refuse(int unsigned h);
    if (ports[h].force_retries > 0) begin
      ports[h].force_retries--;
      return 1'b1;
    end
    if (ports[h].no_random_retries) begin
      return 1'b0;
    end
    if (ports[h].refuse_pct != 0) begin
      return rng.chance(ports[h].refuse_pct);
    end
    return rng.chance(cfg.pct_retry);
  endfunction

  // Refused requests of a home whose RetryAck reached the bridge and that still wait
  local function int unsigned refusals_waiting(int unsigned h);
    int unsigned waiting;
    waiting = 0;
    foreach (ports[h].retried[k]) begin
      if (!retry_stale(ports[h].retried[k]) && ports[h].retried[k].delivered) begin
        waiting++;
      end
    end
    return waiting;
  endfunction

  // Tag of the refusal that has waited longest on a home
  local function int unsigned oldest_refusal(int unsigned h);
    foreach (ports[h].retried[k]) begin
      if (!retry_stale(ports[h].retried[k]) && ports[h].retried[k].delivered) begin
        return ports[h].retried[k].tag;
      end
    end
    return 0;
  endfunction

  // Delivered grants of a home that are neither spent nor owed to a waiting refusal
  function int spare_grants(int unsigned h);
    return int'(ports[h].grants_delivered) - int'(ports[h].credited_seen) -
        int'(refusals_waiting(h));
  endfunction

  local function bit retry_gone(rim_tb_retry r);
    return r.piece == null || r.piece.failed || r.piece.done;
  endfunction

  local function bit retry_stale(rim_tb_retry r);
    return retry_gone(r) || r.piece.retry_may_end;
  endfunction

  // Check the CreditGrant rules on a request
  local function void check_credits(rim_pkg::req_msg_t m);
    rim_tb_port port;
    int idx;
    int unsigned waiting;
    port = ports[m.home];
    idx  = -1;
    foreach (port.retried[k]) begin
      if (port.retried[k].tag == m.txn_id && idx < 0) begin
        idx = k;
      end
    end
    // Count new requests sent while a refusal waits and its grant has just come
    if (idx < 0 && refusals_waiting(
            m.home
        ) != 0 && rim_tb_log::now <= port.last_grant_at + cfg.grant_window) begin
      port.requests_in_window++;
    end

    // Spend only a grant that no waiting refusal is owed
    // Every RetryAck is answered by one CreditGrant that never overtakes it,
    // so a grant is spare only once its refused tracker is gone. The slack
    // covers a refusal still on its way into the bridge when a spare grant
    // was spent.
    if (m.credited && idx < 0 && cfg.check_owed_grants && spare_grants(
            m.home
        ) <= 0 && rim_tb_log::now > port.spare_grant_at + cfg.kept_grant_slack) begin
      rim_tb_log::error("retry", $sformatf(
                        "new %s tag 0x%0h to home %0d spends a CreditGrant owed to a refused tracker (%0d grants delivered, %0d spent, %0d refusals waiting, oldest tag 0x%0h)",
                        m.opcode.name(),
                        m.txn_id,
                        m.home,
                        port.grants_delivered,
                        port.credited_seen,
                        refusals_waiting(
                            m.home
                        ),
                        oldest_refusal(
                            m.home
                        )
                        ));
    end
    if (m.credited) begin
      port.credited++;
      if (port.grants_delivered <= port.credited_seen) begin
        rim_tb_log::error("retry", $sformatf(
                          "credited %s tag 0x%0h to home %0d without a CreditGrant to spend",
                          m.opcode.name(),
                          m.txn_id,
                          m.home
                          ));
      end
      port.credited_seen++;
      if (idx >= 0) begin
        for (int k = 0; k < idx; k++) begin
          if (!retry_stale(port.retried[k]) && port.retried[k].delivered) begin
            rim_tb_log::error("retry", $sformatf(
                              "CreditGrant of home %0d spent by tag 0x%0h before the older refused tag 0x%0h",
                              m.home,
                              m.txn_id,
                              port.retried[k].tag
                              ));
            break;
          end
        end
        port.retried.delete(idx);
      end else begin
        foreach (port.retried[k]) begin
          if (!retry_stale(
                  port.retried[k]
              ) && port.retried[k].delivered &&
                  rim_tb_log::now > port.retried[k].delivered_at + cfg.kept_grant_slack) begin
            rim_tb_log::error("retry", $sformatf(
                              "new request tag 0x%0h took a kept grant of home %0d while tag 0x%0h waits",
                              m.txn_id,
                              m.home,
                              port.retried[k].tag
                              ));
            break;
          end
        end
      end
    end else begin
      if (idx >= 0) begin
        rim_tb_log::error(
            "retry", $sformatf(
            "refused tag 0x%0h resent to home %0d without credited set", m.txn_id, m.home));
        port.retried.delete(idx);
      end
      waiting = 0;
      foreach (port.retried[k]) begin
        if (!retry_stale(port.retried[k]) && port.retried[k].delivered) begin
          waiting++;
        end
      end
      if (port.grants_delivered > port.credited_seen + waiting &&
          rim_tb_log::now > port.last_grant_at + cfg.kept_grant_slack) begin
        rim_tb_log::error("retry", $sformatf(
                          "%s tag 0x%0h to home %0d does not spend the CreditGrant it keeps",
                          m.opcode.name(),
                          m.txn_id,
                          m.home
                          ));
      end
    end

    // Drop refused entries whose pieces are gone
    // A piece that a test only lets time out keeps its entry, because its
    // tracker may still get the grant and resend with credited set.
    while (port.retried.size() != 0 && retry_gone(
        port.retried[0]
    )) begin
      void'(port.retried.pop_front());
    end
  endfunction

  // Drop a refused request that will never be resent
  local function void forget_refused(int unsigned tag);
    rim_tb_port port;
    port = ports[rim_pkg::home_of(tags[tag].line_addr)];
    foreach (port.retried[k]) begin
      if (port.retried[k].tag == tag) begin
        port.retried.delete(k);
        break;
      end
    end
    retry_timeouts++;

    // Mark the piece failed before it leaves the line
    if (tags[tag].piece != null) begin
      refm.fail_unperformed(tags[tag].piece, "retry wait");
    end
    finish_tag(tag);
  endfunction

  // A request from the bridge
  function void on_req(rim_pkg::req_msg_t m);
    rim_tb_hline ln;
    rim_tb_tag t;
    rim_tb_op op;
    rim_tb_piece p;
    rim_tb_retry r;
    int unsigned tag;
    int unsigned grant_delay;
    last_activity = rim_tb_log::now;
    tag = int'(m.txn_id);
    rim_tb_log::check(
        m.home == rim_pkg::home_of(m.line_addr), "link", $sformatf(
        "%s to home %0d for %s", m.opcode.name(), m.home, rim_tb_line_name(m.line_addr)));
    rim_tb_log::check(tag < (1 << rim_pkg::TagWidth), "link", $sformatf(
                      "%s txn_id 0x%0h has bits above the tag", m.opcode.name(), tag));
    rim_tb_log::check(
        !m.credited || m.opcode inside {rim_pkg::REQ_READ_ONCE,
                      rim_pkg::REQ_READ_UNIQUE, rim_pkg::REQ_MAKE_UNIQUE, rim_pkg::REQ_WRITE_PTL} ||
            cfg.kept_grant_any_request,
        "link", $sformatf("%s with credited set", m.opcode.name()));
    ln = get_line(m.line_addr);

    // A WriteBackFull or Evict may spend a kept grant where a test allows it
    if (m.credited && m.opcode inside {rim_pkg::REQ_WRITE_BACK_FULL, rim_pkg::REQ_EVICT} &&
        cfg.kept_grant_any_request) begin
      rim_tb_log::check(ports[m.home].grants_delivered > ports[m.home].credited_seen, "retry",
                        $sformatf(
                        "credited %s tag 0x%0h to home %0d without a CreditGrant to spend",
                        m.opcode.name(),
                        m.txn_id,
                        m.home
                        ));
      ports[m.home].credited_seen++;
    end
    case (m.opcode)
      rim_pkg::REQ_WRITE_BACK_FULL: begin
        if (!tags.exists(
                tag
            ) || !tags[tag].active || tags[tag].line_addr != m.line_addr || !ln.bridge_owned ||
                ln.owner_tag != tag || tags[tag].wbf_seen) begin
          rim_tb_log::error("home", $sformatf(
                            "WriteBackFull tag 0x%0h for %s, which that tag does not own",
                            tag,
                            rim_tb_line_name(
                                m.line_addr
                            )
                            ));
          return;
        end
        tags[tag].wbf_seen = 1'b1;

        // Refuse the WriteBackFull, which a home never does
        // The bridge keeps the committed line, so the tag stays open and a
        // snoop may still take the line until the link reset.
        if (ln.write_back_retries != 0) begin
          ln.write_back_retries--;
          write_back_refusals++;
          rim_tb_log::info($sformatf(
                           "home: RetryAck to the WriteBackFull of tag 0x%0h for %s",
                           tag,
                           rim_tb_line_name(
                               m.line_addr
                           )
                           ));
          send_rsp_at(rim_tb_log::now + cfg.retry_latency, make_rsp(
                      rim_pkg::RSP_RETRY_ACK, m.home, tag, OUT_PLAIN));
          return;
        end
        write_backs++;
        if (ln.wrong_home == WRONG_HOME_WRITE_BACK_DBID) begin
          note_wrong_home(ln, "CompDBIDResp of a WriteBackFull", tag);
          send_rsp_at(rim_tb_log::now + cfg.wb_latency, make_rsp(
                      rim_pkg::RSP_COMP_DBID, wrong_home(ln), tag, OUT_PLAIN));
          tags[tag].dbid_sent = 1'b1;
          return;
        end
        begin
          rim_tb_rsp_out o;
          o = make_rsp(rim_pkg::RSP_COMP_DBID, m.home, tag, OUT_DBID);

          // Break the parity of the CompDBIDResp, so the bridge drops it
          // It never counts as delivered, and no WriteBack data may follow.
          if (ln.dbid_parity_errors != 0) begin
            ln.dbid_parity_errors--;
            dropped_dbids++;
            o.kind = OUT_PLAIN;
            o.corrupt = 1'b1;
            rim_tb_log::info($sformatf(
                             "home: CompDBIDResp of tag 0x%0h for %s queued with bad parity",
                             tag,
                             rim_tb_line_name(
                                 m.line_addr
                             )
                             ));
          end

          // A response error here is a protocol violation the bridge must drop
          if (ln.dbid_errors != 0) begin
            ln.dbid_errors--;
            bad_dbids++;
            o.msg.err = rim_pkg::RESP_NDERR;
            tags[tag].dbid_bad = 1'b1;
            rim_tb_log::info($sformatf(
                             "home: RESP_NDERR on the CompDBIDResp of tag 0x%0h for %s",
                             tag,
                             rim_tb_line_name(
                                 m.line_addr
                             )
                             ));
          end
          if (ln.hold_write_back) begin
            ln.write_back_held = 1'b1;
            ln.held_dbid = o;
          end else begin
            send_rsp_at(
                rim_tb_log::now + (ln.wb_latency_override != 0 ? ln.wb_latency_override :
                                           cfg.wb_latency),
                o);
          end
        end
        tags[tag].dbid_sent = 1'b1;
        if (rng.chance(cfg.cpu_snoop_at_wbf_pct)) begin
          cpu_request(rng.below(NumCpus), m.line_addr, 1'b0, 1'b0, rim_tb_log::now);
        end
      end
      rim_pkg::REQ_EVICT: begin
        if (!tags.exists(tag) || !tags[tag].active || tags[tag].line_addr != m.line_addr) begin
          rim_tb_log::error("home", $sformatf(
                            "Evict tag 0x%0h for %s with no request of that tag",
                            tag,
                            rim_tb_line_name(
                                m.line_addr
                            )
                            ));
          return;
        end
        evicts++;
        tags[tag].evict_seen = 1'b1;
        if (ln.bridge_owned && ln.owner_tag == tag) begin
          ln.bridge_owned = 1'b0;
          refm.release_without_data(tags[tag].piece, "Evict");
        end

        // Mark the piece failed, since only a failed piece sends Evict
        if (tags[tag].piece != null) begin
          refm.fail_unperformed(tags[tag].piece, "Evict");
        end

        // Refuse the Evict, which a home never does
        if (ln.evict_retries > 0) begin
          ln.evict_retries--;
          rim_tb_log::info(
              $sformatf(
              "home: RetryAck to the Evict of tag 0x%0h for %s", tag, rim_tb_line_name(m.line_addr)
              ));
          send_rsp_at(rim_tb_log::now + cfg.retry_latency, make_rsp(
                      rim_pkg::RSP_RETRY_ACK, m.home, tag, OUT_PLAIN));
          return;
        end
        send_rsp_at(
            rim_tb_log::now + (ln.evict_latency_override != 0 ?
                                       ln.evict_latency_override : cfg.comp_latency),
            make_rsp(rim_pkg::RSP_COMP, m.home, tag, OUT_FINAL_COMP));
      end
      default: begin
        if (m.opcode > rim_pkg::REQ_WRITE_PTL) begin
          rim_tb_log::error("link", $sformatf("REQ opcode %0d is reserved", m.opcode));
          return;
        end
        // A refused tag whose wait for its CreditGrant timed out may be reused
        // for another line at once, because the RetryAck ended its outstanding
        // state. The refused piece has failed, so it is finished here.
        if (tags.exists(
                tag
            ) && tags[tag].active && tags[tag].refused && !m.credited &&
                tags[tag].line_addr != m.line_addr) begin
          forget_refused(tag);
        end

        // Fail and finish a piece whose line a snoop took once it had failed
        // Such a tracker sends neither a new request nor an Evict (Trackers,
        // Commit), and its burst may answer much later, so its tag on another
        // line is the first sign at the home that the piece failed.
        if (tags.exists(
                tag
            ) && tags[tag].active && !tags[tag].refused && !tags[tag].grant_sent &&
                tags[tag].piece != null && tags[tag].piece.losses != 0 &&
                tags[tag].line_addr != m.line_addr && !tag_waits(
                tag
            )) begin
          refm.fail_unperformed(tags[tag].piece, "line taken by a snoop after the piece failed");
          finish_tag(tag);
        end

        // Finish the failed pieces of the request's line
        // A failed piece's tracker is freed once the piece is answered, so
        // another piece of the line may request it before the last beat of a
        // read burst fails the piece at the AXI side. A refused piece whose
        // wait a test let time out is finished the same way.
        if (refm.lines.exists(m.line_addr)) begin
          rim_tb_piece open[$];
          open = refm.lines[m.line_addr].pieces;
          foreach (open[k]) begin
            rim_tb_piece ahead;
            ahead = open[k];
            if (ahead.bound && ahead.tag != tag && ahead.retry_may_end && tags.exists(
                    ahead.tag
                ) && tags[ahead.tag].active && tags[ahead.tag].refused &&
                    tags[ahead.tag].piece == ahead) begin
              forget_refused(ahead.tag);
            end else if (!ahead.bound && ahead.kind == rim_pkg::KIND_READ && ahead.error_beat) begin
              rim_tb_log::info($sformatf(
                               "home: %s failed with SLVERR before its ReadOnce", ahead.name()));
              refm.fail_unrequested_read(ahead);
            end
          end
        end

        // Take the release from a re-acquisition that overtook its SnpResp
        // REQ and RSP are separate channels, so the request can arrive first
        // while RSP credits are short. The SnpResp then only ends the snoop.
        if (tags.exists(
                tag
            ) && tags[tag].active && tags[tag].line_addr == m.line_addr && tags[tag].grant_sent &&
                !tags[tag].wbf_seen && ln.bridge_owned && ln.owner_tag == tag && snoop_pending(
                m.line_addr
            )) begin
          early_releases++;
          if (tags[tag].granted && !tags[tag].acked) begin
            tags[tag].ack_owed = 1'b1;
          end
          release_line(ln, tags[tag]);
        end
        if (tags.exists(
                tag
            ) && tags[tag].active &&
                (tags[tag].line_addr != m.line_addr || tags[tag].grant_sent)) begin
          if (!tags[tag].piece.failed) begin
            rim_tb_log::error("home", $sformatf(
                              "%s tag 0x%0h for %s while the tag is busy with %s",
                              m.opcode.name(),
                              tag,
                              rim_tb_line_name(
                                  m.line_addr
                              ),
                              rim_tb_line_name(
                                  tags[tag].line_addr
                              )
                              ));
          end
        end
        // A ReadOnce tag stays marked until its CompData arrives
        if (cfg.check_tag_reuse && tags.exists(
                tag
            ) && tags[tag].active && tags[tag].kind == OP_READ_ONCE && !tags[tag].refused) begin
          rim_tb_log::error("tag", $sformatf(
                            "%s reuses tag 0x%0h while the ReadOnce of that tag for %s is unanswered",
                            m.opcode.name(),
                            tag,
                            rim_tb_line_name(
                                tags[tag].line_addr
                            )
                            ));
        end
        p = refm.match_request(m.line_addr, tag, m.opcode);
        if (p == null) begin
          return;
        end
        rim_tb_log::note($sformatf(
                         "home: %s tag 0x%0h%s for %s",
                         m.opcode.name(),
                         tag,
                         m.credited ? " credited" : "",
                         p.name()
                         ));
        // Requests that need every earlier write of the stream visible
        if (!p.is_write()) begin
          refm.check_preds(p, "ReadOnce");
        end else if (m.opcode == rim_pkg::REQ_WRITE_PTL) begin
          refm.check_preds(p, "WritePtl");
        end else if (p.kind == rim_pkg::KIND_ATOMIC && p.losses >= rim_pkg::LossEscalateCount) begin
          refm.check_preds(p, "escalated ReadUnique");
        end
        check_credits(m);
        t = new();
        t.active = 1'b1;
        t.piece = p;
        t.line_addr = m.line_addr;
        case (m.opcode)
          rim_pkg::REQ_READ_ONCE: t.kind = OP_READ_ONCE;
          rim_pkg::REQ_READ_UNIQUE: t.kind = OP_READ_UNIQUE;
          rim_pkg::REQ_MAKE_UNIQUE: t.kind = OP_MAKE_UNIQUE;
          default: t.kind = OP_WRITE_PTL;
        endcase

        // Keep a CompAck still owed for the line's earlier grant
        if (tags.exists(tag) && tags[tag].ack_owed) begin
          t.ack_owed = 1'b1;
        end
        tags[tag] = t;

        // Refuse it, and grant a credit later
        if (!m.credited && refuse(m.home)) begin
          // Refuse from the wrong home, with no grant to follow
          if (ln.wrong_home == WRONG_HOME_RETRY_ACK) begin
            note_wrong_home(ln, "RetryAck", tag);
            send_rsp_at(rim_tb_log::now + cfg.retry_latency, make_rsp(
                        rim_pkg::RSP_RETRY_ACK, wrong_home(ln), tag, OUT_PLAIN));
            return;
          end
          rim_tb_log::note($sformatf("home: RetryAck to tag 0x%0h", tag));
          retries_sent++;
          ports[m.home].retries++;
          ports[m.home].grants_owed++;
          t.refused = 1'b1;
          r = new();
          r.tag = tag;
          r.piece = p;
          ports[m.home].retried.push_back(r);

          // Let the CreditGrant overtake its RetryAck, which the mesh must never do
          if (ports[m.home].grant_before_retry > 0) begin
            ports[m.home].grant_before_retry--;
            begin
              rim_tb_event ev;
              ev = new();
              ev.kind = EV_CREDIT_GRANT;
              ev.home = m.home;
              schedule(rim_tb_log::now + cfg.retry_latency, ev);
            end
            send_rsp_at(rim_tb_log::now + cfg.retry_latency + 2, make_rsp(
                        rim_pkg::RSP_RETRY_ACK, m.home, tag, OUT_RETRY));
            rim_tb_log::info($sformatf(
                             "mesh: CreditGrant of home %0d queued ahead of the RetryAck of tag 0x%0h",
                             m.home,
                             tag
                             ));
            return;
          end
          send_rsp_at(rim_tb_log::now + cfg.retry_latency, make_rsp(
                      rim_pkg::RSP_RETRY_ACK, m.home, tag, OUT_RETRY));
          // Keep a delay that a test set for the home ahead of the random ones
          // A test that times out a refused request sets a late grant, which
          // the grants sent with their RetryAck must not replace.
          if (ports[m.home].grant_delay_override != 0) begin
            grant_delay = ports[m.home].grant_delay_override;
          end else if (ports[m.home].grant_with_retry || (cfg.pct_grant_with_retry != 0 && rng.chance(
                  cfg.pct_grant_with_retry
              ))) begin
            grant_delay = rng.below(3);
            grants_with_retry++;
          end else begin
            grant_delay = rng.range(cfg.grant_delay_min, cfg.grant_delay_max);
          end
          begin
            rim_tb_event ev;
            ev = new();
            ev.kind = EV_CREDIT_GRANT;
            ev.home = m.home;
            schedule(rim_tb_log::now + cfg.retry_latency + grant_delay, ev);
          end
          return;
        end

        op = new();
        op.kind = t.kind;
        op.stage = STAGE_NEW;
        op.tag = tag;
        op.piece = p;
        op.arrival = rim_tb_log::now;
        ln.ops.push_back(op);
        process_line(ln);
      end
    endcase
  endfunction

  // Expected line of a write piece leaving the bridge
  local function void check_line_out(rim_tb_hline ln, rim_tb_piece p, rim_pkg::line_data_t data,
                                     rim_pkg::line_poison_t poison, string how);
    rim_pkg::line_data_t   expected;
    rim_pkg::line_poison_t expected_poison;
    if (p == null) begin
      return;
    end
    // Apply the atomic to the granted line as its ALU read it
    // Words of the original line that an uncorrectable error poisoned count
    // as poisoned originals, and result words that depend on a lost word
    // are left out of the compare.
    if (p.kind == rim_pkg::KIND_ATOMIC) begin
      expected = p.txn.atomic_result(ln.grant_data);
      expected_poison = p.txn.atomic_result_poison(ln.grant_poison | p.ecc_poison);
      expected =
          rim_tb_merge(expected, data, rim_tb_word_lanes(p.txn.atomic_lost_words(p.ecc_unknown)));
    end else begin
      expected = rim_tb_merge(ln.grant_data, p.data, p.mask);
      expected_poison = rim_tb_merge_poison(ln.grant_poison, p.wpoison, p.mask);

      // Leave out words whose stored bits were lost to an uncorrectable error
      expected_poison = expected_poison | p.ecc_poison;
      expected = rim_tb_merge(expected, data, rim_tb_word_lanes(p.ecc_unknown));
    end
    if (data != expected) begin
      int unsigned bad;
      int first_bad;
      bad = 0;
      first_bad = -1;
      for (int b = 0; b < rim_pkg::LineBytes; b++) begin
        if (data[8*b+:8] != expected[8*b+:8]) begin
          bad++;
          if (first_bad < 0) begin
            first_bad = b;
          end
        end
      end
      rim_tb_log::error("data", $sformatf(
                        "%s of %s: %0d bytes differ from the granted line merged with the piece (first byte %0d, mask byte %0b)",
                        how,
                        p.name(),
                        bad,
                        first_bad,
                        p.mask[first_bad]
                        ));
    end
    rim_tb_log::check(poison == expected_poison, "data", $sformatf(
                      "%s of %s: poison 0x%0h, expected 0x%0h (W poison 0x%0h, granted line poison 0x%0h, byte mask 0x%016h)",
                      how,
                      p.name(),
                      poison,
                      expected_poison,
                      p.wpoison,
                      ln.grant_poison,
                      p.mask
                      ));
  endfunction

  // Snoop response checks common to both kinds
  local function rim_tb_snoop snoop_answer(int unsigned home, int unsigned id, bit data);
    rim_tb_snoop s;
    int key;
    int unsigned latency;
    key = int'(home * 1024 + id);
    if (!snoops.exists(key) || !snoops[key].delivered) begin
      rim_tb_log::error("snoop", $sformatf(
                        "%s for home %0d snoop 0x%0h, which is not outstanding",
                        data ? "SnpRespData" : "SnpResp",
                        home,
                        id
                        ));
      return null;
    end
    s = snoops[key];
    snoops.delete(key);
    latency = int'(rim_tb_log::now - s.arrival) - (data ? s.no_dat_credit : s.no_rsp_credit);
    if (latency > max_snoop_latency) begin
      max_snoop_latency = latency;
    end
    if (cfg.check_snoop_bound && latency > rim_pkg::SnoopAnswerBound) begin
      rim_tb_log::error("snoop", $sformatf(
                        "snoop of %s answered after %0d cycles, bound %0d",
                        rim_tb_line_name(
                            s.line_addr
                        ),
                        latency,
                        rim_pkg::SnoopAnswerBound
                        ));
    end
    return s;
  endfunction

  // Resume the CPU operation that waited for a snoop
  local function void snoop_done(rim_tb_hline ln);
    if (ln.ops.size() != 0 && ln.ops[0].stage == STAGE_WAIT_SNOOP) begin
      perform_cpu(ln, ln.ops[0]);
      void'(ln.ops.pop_front());
    end else begin
      rim_tb_log::error(
          "home", $sformatf(
          "snoop answer for %s with no CPU operation waiting", rim_tb_line_name(ln.line_addr)));
    end
    process_line(ln);
  endfunction

  // Forget a tag that the bridge will never use again
  // A late grant is answered with CompAck but the line is not kept, and no
  // Evict follows, so only the test knows when the tag is over.
  function void forget_tag(int unsigned tag);
    finish_tag(tag);
  endfunction

  local function void finish_tag(int unsigned tag);
    if (tags.exists(tag)) begin
      rim_tb_log::note($sformatf("home: tag 0x%0h finished", tag));
      if (tags[tag].piece != null) begin
        refm.piece_finished(tags[tag].piece);
      end
      tags.delete(tag);
    end
  endfunction

  // A response from the bridge
  function void on_rsp(rim_pkg::rsp_msg_t m);
    rim_tb_hline ln;
    rim_tb_snoop s;
    rim_tb_tag   t;
    int unsigned tag;
    last_activity = rim_tb_log::now;
    tag = int'(m.txn_id);
    case (m.opcode)
      rim_pkg::RSP_COMP_ACK: begin
        // Take the CompAck that a line released to an early snoop still owes
        if (tags.exists(tag) && tags[tag].ack_owed && !tags[tag].granted) begin
          t = tags[tag];
          t.ack_owed = 1'b0;
          ln = get_line(t.line_addr);
          if (ln.ops.size() != 0 && ln.ops[0].stage == STAGE_WAIT_ACK && ln.ops[0].tag == tag) begin
            void'(ln.ops.pop_front());
          end
          if (t.supplied) begin
            finish_tag(tag);
          end
          process_line(ln);
          return;
        end
        if (!tags.exists(tag) || !tags[tag].granted || tags[tag].acked) begin
          rim_tb_log::error("home", $sformatf(
                            "CompAck tag 0x%0h without a grant delivered to it", tag));
          return;
        end
        t  = tags[tag];
        ln = get_line(t.line_addr);
        rim_tb_log::check(m.home == rim_pkg::home_of(t.line_addr), "link", $sformatf(
                          "CompAck tag 0x%0h to home %0d", tag, m.home));
        t.acked = 1'b1;

        // Take the line back from a grant sent after its requester timed out
        // The bridge answers such a grant with CompAck and does not keep the
        // line, so no WriteBackFull, Evict or snoop answer follows.
        if (ln.late_grants != 0 && ln.bridge_owned && ln.owner_tag == tag) begin
          ln.late_grants--;
          late_grants_answered++;
          ln.bridge_owned = 1'b0;
          rim_tb_log::info($sformatf(
                           "home: CompAck of tag 0x%0h ends the late grant of %s",
                           tag,
                           rim_tb_line_name(
                               t.line_addr
                           )
                           ));
          if (ln.ops.size() != 0 && ln.ops[0].stage == STAGE_WAIT_ACK && ln.ops[0].tag == tag) begin
            void'(ln.ops.pop_front());
          end
          refm.release_without_data(t.piece, "late grant");
          finish_tag(tag);
          process_line(ln);
          return;
        end
        if (ln.bridge_owned && ln.owner_tag == tag) begin
          ln.owner_acked = 1'b1;
        end
        if (ln.ops.size() != 0 && ln.ops[0].stage == STAGE_WAIT_ACK && ln.ops[0].tag == tag) begin
          void'(ln.ops.pop_front());
        end
        held_line_snoop(ln);
        process_line(ln);
      end
      rim_pkg::RSP_SNP_RESP: begin
        s = snoop_answer(m.home, m.txn_id, 1'b0);
        if (s == null) begin
          return;
        end
        if (s.probe) begin
          probes_answered++;
          return;
        end
        ln = get_line(s.line_addr);
        release_snoops++;
        if (s.early) begin
          early_snoop_releases++;
        end
        if (ln.bridge_owned) begin
          t = tags[ln.owner_tag];

          // Take the line from the WriteBack data still to come
          // After the CompDBIDResp a SnpResp means that the data passed the
          // snoop inside the bridge, so the CPU operation waits for it.
          if (t.wbf_seen && t.dbid_delivered) begin
            t.released_at_wb = 1'b1;
            if (!s.early) begin
              t.cpu_waits_for_wb = 1'b1;
            end
            return;
          end

          // Expect the CompAck that a line released before it still owes
          if (s.early && t.granted && !t.acked) begin
            t.ack_owed = 1'b1;
          end
          if (t.wbf_seen) begin
            rim_tb_log::error("snoop", $sformatf(
                              "SnpResp without data for %s before its CompDBIDResp reached the bridge",
                              t.piece.name()
                              ));
          end
          release_line(ln, t);

          // Finish a failed piece here, since it neither requests its line
          // again nor sends an Evict for a line the snoop took
          if (t.piece.failed) begin
            finish_tag(ln.owner_tag);
          end
        end
        if (s.early) begin
          process_line(ln);
          return;
        end
        snoop_done(ln);
      end
      default: begin
        rim_tb_log::error("link", $sformatf("bridge sent %s on RSP", m.opcode.name()));
      end
    endcase
  endfunction

  // The bridge released a held line without data
  local function void release_line(rim_tb_hline ln, rim_tb_tag t);
    ln.bridge_owned = 1'b0;
    ln.releases++;
    if (ln.poison_on_release_set) begin
      ln.poison_on_release_set = 1'b0;
      ln.poison = ln.poison_on_release;
    end
    t.granted = 1'b0;
    t.acked = 1'b0;
    t.grant_sent = 1'b0;
    t.piece.losses++;
    refm.release_without_data(t.piece, "SnpResp");
  endfunction

  // Whether a snoop of a line waits for the bridge's answer
  local function bit snoop_pending(rim_pkg::line_addr_t line_addr);
    foreach (snoops[k]) begin
      if (snoops[k].delivered && snoops[k].line_addr == line_addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Start a CPU access to a line the bridge now holds
  local function void held_line_snoop(rim_tb_hline ln);
    bit store;
    int unsigned c;
    c = rng.below(NumCpus);
    store = cfg.cpu_lines && rim_tb_is_cpu_line(ln.line_addr) &&
        (ln.snoop_on_ack_store || rng.chance(50));
    if (ln.snoop_on_ack > 0) begin
      ln.snoop_on_ack--;
      cpu_request(c, ln.line_addr, store, 1'b0, rim_tb_log::now + ln.snoop_on_ack_delay);
    end else if (rng.chance(cfg.cpu_snoop_pct)) begin
      cpu_request(c, ln.line_addr, store, 1'b0, rim_tb_log::now + rng.below(
                  cfg.cpu_snoop_delay_max + 1));
    end
  endfunction

  // Data from the bridge
  function void on_dat(rim_pkg::dat_header_t h, rim_pkg::line_data_t data,
                       rim_pkg::line_mask_t mask, rim_pkg::line_poison_t poison);
    rim_tb_hline ln;
    rim_tb_snoop s;
    rim_tb_tag   t;
    int unsigned tag;
    last_activity = rim_tb_log::now;
    tag = int'(h.txn_id);
    if (h.opcode != rim_pkg::DAT_WRITE_PTL) begin
      rim_tb_log::check(mask == '1, "link", $sformatf(
                        "%s with byte mask 0x%0h", h.opcode.name(), mask));
    end
    case (h.opcode)
      rim_pkg::DAT_SNP_RESP_DATA: begin
        s = snoop_answer(h.home, h.txn_id, 1'b1);
        if (s == null) begin
          return;
        end
        if (s.probe) begin
          rim_tb_log::error("snoop", $sformatf(
                            "SnpRespData for a probe of %s, which the bridge never requested",
                            rim_tb_line_name(
                                s.line_addr
                            )
                            ));
          return;
        end
        ln = get_line(s.line_addr);
        data_snoops++;
        if (!ln.bridge_owned) begin
          rim_tb_log::error(
              "snoop", $sformatf(
              "SnpRespData for %s, which the bridge does not own", rim_tb_line_name(ln.line_addr)));
        end else begin
          t = tags[ln.owner_tag];
          check_line_out(ln, t.piece, data, poison, "SnpRespData");
          ln.mem = data;
          ln.poison = poison;
          ln.bridge_owned = 1'b0;
          ln.supplies++;
          t.supplied = 1'b1;
          refm.mark_visible(t.piece, "SnpRespData");

          // Keep the tag of a line supplied before its CompAck until the CompAck
          if (!t.wbf_seen && s.early && t.granted && !t.acked) begin
            t.ack_owed = 1'b1;
            t.granted  = 1'b0;
          end else if (!t.wbf_seen) begin
            finish_tag(ln.owner_tag);
          end
        end
        if (s.early) begin
          early_snoop_supplies++;
          process_line(ln);
          return;
        end
        snoop_done(ln);
      end
      rim_pkg::DAT_WRITE_BACK, rim_pkg::DAT_WRITE_BACK_CANCEL: begin
        if (tags.exists(tag) && tags[tag].dbid_bad) begin
          rim_tb_log::error(
              "home", $sformatf(
              "%s tag 0x%0h answers a CompDBIDResp that carried an error", h.opcode.name(), tag));
          return;
        end
        if (!tags.exists(
                tag
            ) || !(tags[tag].wbf_seen || tags[tag].kind == OP_WRITE_PTL) ||
                !tags[tag].dbid_delivered) begin
          rim_tb_log::error("home", $sformatf(
                            "%s tag 0x%0h without a CompDBIDResp delivered", h.opcode.name(), tag));
          return;
        end
        t  = tags[tag];
        ln = get_line(t.line_addr);
        if (t.kind == OP_WRITE_PTL && !t.wbf_seen) begin
          if (h.opcode == rim_pkg::DAT_WRITE_BACK) begin
            rim_tb_log::error("home", $sformatf(
                              "WriteBack data for the WritePtl of %s", t.piece.name()));
          end
          if (ln.ops.size() != 0 && ln.ops[0].tag == tag) begin
            void'(ln.ops.pop_front());
          end
          send_rsp_at(rim_tb_log::now + cfg.comp_latency, make_rsp(
                      rim_pkg::RSP_COMP, h.home, tag, OUT_FINAL_COMP));
          process_line(ln);
          return;
        end
        if (h.opcode == rim_pkg::DAT_WRITE_BACK) begin
          if (ln.bridge_owned && ln.owner_tag == tag) begin
            check_line_out(ln, t.piece, data, poison, "WriteBack");
            ln.mem = data;
            ln.poison = poison;
            ln.bridge_owned = 1'b0;
            refm.mark_visible(t.piece, "WriteBack");
            if (t.released_at_wb) begin
              finish_tag(tag);
              if (t.cpu_waits_for_wb) begin
                snoop_done(ln);
              end else begin
                process_line(ln);
              end
              return;
            end
          end else begin
            rim_tb_log::error(
                "snoop", $sformatf(
                "WriteBack data, not cancelled, for %s after a snoop took the line", t.piece.name()
                ));
          end
        end else if (ln.bridge_owned && ln.owner_tag == tag) begin
          if (t.released_at_wb) begin
            rim_tb_log::error(
                "snoop", $sformatf(
                "SnpResp without data for %s, but its WriteBack data came cancelled", t.piece.name()
                ));
          end else if (!cfg.allow_failures) begin
            rim_tb_log::error(
                "home", $sformatf(
                "cancelled WriteBack for %s, which the bridge still owns", t.piece.name()));
          end
          ln.bridge_owned = 1'b0;
          refm.release_without_data(t.piece, "cancelled WriteBack");
          if (t.released_at_wb) begin
            finish_tag(tag);
            if (t.cpu_waits_for_wb) begin
              snoop_done(ln);
            end else begin
              process_line(ln);
            end
            return;
          end
        end else if (t.supplied && t.released_at_wb) begin
          // Resume the CPU operation whose SnpResp overtook another snoop's SnpRespData
          // The SnpRespData took the line first inside the bridge, so the
          // SnpResp of the later snoop does not mean that valid data follows.
          finish_tag(tag);
          if (t.cpu_waits_for_wb) begin
            snoop_done(ln);
          end else begin
            process_line(ln);
          end
          return;
        end
        finish_tag(tag);
      end
      rim_pkg::DAT_WRITE_PTL: begin
        rim_pkg::line_mask_t expected_mask;
        if (!tags.exists(tag) || tags[tag].kind != OP_WRITE_PTL || !tags[tag].dbid_delivered) begin
          rim_tb_log::error("home", $sformatf(
                            "WritePtl data tag 0x%0h without its CompDBIDResp", tag));
          return;
        end
        t  = tags[tag];
        ln = get_line(t.line_addr);
        write_ptls++;
        ln.write_ptls_seen++;
        ln.write_ptl_poison = poison;
        expected_mask = t.piece.ecc_mask_lost ? '1 : t.piece.mask;
        rim_tb_log::check(
            mask == expected_mask, "data", $sformatf(
            "WritePtl of %s: byte mask 0x%0h, expected 0x%0h", t.piece.name(), mask, expected_mask
            ));
        rim_tb_log::check(rim_tb_lanes_equal(
                          data, t.piece.data, t.piece.mask & ~rim_tb_word_lanes(t.piece.ecc_unknown)
                          ), "data", $sformatf(
                          "WritePtl of %s: data differs under the byte mask", t.piece.name()));
        rim_tb_log::check(poison == (t.piece.wpoison | t.piece.ecc_poison), "data", $sformatf(
                          "WritePtl of %s: poison 0x%0h, expected W poison 0x%0h",
                          t.piece.name(),
                          poison,
                          t.piece.wpoison | t.piece.ecc_poison
                          ));
        ln.mem = rim_tb_merge(ln.mem, data, mask);
        ln.poison = rim_tb_merge_poison(ln.poison, poison, mask);
        refm.mark_visible(t.piece, "WritePtl");
        if (ln.ops.size() != 0 && ln.ops[0].tag == tag && ln.ops[0].stage == STAGE_WAIT_DATA) begin
          void'(ln.ops.pop_front());
        end
        send_rsp_at(rim_tb_log::now + cfg.comp_latency, make_rsp(
                    rim_pkg::RSP_COMP, h.home, tag, OUT_FINAL_COMP));
        process_line(ln);
      end
      default: begin
        rim_tb_log::error("link", $sformatf("bridge sent %s on DAT", h.opcode.name()));
      end
    endcase
  endfunction

  // A response flit reached the bridge
  function void rsp_delivered(rim_tb_rsp_out o);
    rim_tb_port  port;
    int unsigned h;
    h = int'(o.msg.home);
    port = ports[h];
    case (o.kind)
      OUT_RETRY: begin
        foreach (port.retried[k]) begin
          if (port.retried[k].tag == o.tag && !port.retried[k].delivered) begin
            port.retried[k].delivered = 1'b1;
            port.retried[k].delivered_at = rim_tb_log::now;
            break;
          end
        end
        port.last_retry_at = rim_tb_log::now;
        rim_tb_log::note($sformatf("mesh: RetryAck of tag 0x%0h from home %0d delivered", o.tag, h
                         ));
      end
      OUT_CREDIT_GRANT: begin
        // Cycles from the last RetryAck of the home, zero when both share a flit
        port.grant_gaps[(rim_tb_log::now-port.last_retry_at < 3)?(rim_tb_log::now-port.last_retry_at):3]++;
        rim_tb_log::note($sformatf("mesh: CreditGrant of home %0d delivered", h));
        port.grants_delivered++;
        if (port.grants_owed != 0) begin
          port.grants_owed--;
        end
        port.last_grant_at = rim_tb_log::now;
      end
      OUT_GRANT: grant_delivered(o.tag);
      OUT_FAILED_GRANT: failed_grant_delivered(o.tag);
      OUT_DBID: begin
        if (tags.exists(o.tag)) begin
          tags[o.tag].dbid_delivered = 1'b1;
        end
      end
      OUT_FINAL_COMP: begin
        if (tags.exists(
                o.tag
            ) && tags[o.tag].piece != null && tags[o.tag].kind == OP_WRITE_PTL) begin
          tags[o.tag].piece.final_comp = 1'b1;
        end
        finish_tag(o.tag);
      end
      default: ;
    endcase
  endfunction

  local function void failed_grant_delivered(int unsigned tag);
    error_grants_delivered++;
    error_grant_delivered_at = rim_tb_log::now;
    if (tags.exists(tag) && tags[tag].piece != null) begin
      refm.fail_unperformed(tags[tag].piece, "failed grant");
    end
    finish_tag(tag);
  endfunction

  local function void grant_delivered(int unsigned tag);
    rim_tb_hline ln;
    if (tags.exists(tag)) begin
      tags[tag].granted = 1'b1;
      if (tags[tag].piece != null) begin
        tags[tag].piece.granted = 1'b1;
      end

      // Schedule the early snoop of a line that asks for one
      ln = get_line(tags[tag].line_addr);
      if (ln.snoop_on_grant > 0) begin
        ln.snoop_on_grant--;
        early_snoop_due.push_back(rim_tb_log::now + ln.snoop_on_grant_delay);
        early_snoop_lines.push_back(ln.line_addr);
      end
    end
  endfunction

  function void dat_first_delivered(rim_tb_dat_out o);
    if (o.kind == OUT_READ_DATA && tags.exists(o.tag) && tags[o.tag].piece != null) begin
      tags[o.tag].piece.data_flit_cycle = rim_tb_log::now;
    end
  endfunction

  // Poison the words of a CompData whose second flit had bad parity
  function void dat_half_poisoned(rim_tb_dat_out o);
    rim_pkg::line_poison_t extra;
    rim_tb_piece p;
    rim_tb_hline ln;
    extra = '0;
    for (int w = rim_pkg::BeatWords; w < rim_pkg::WordsPerLine; w++) begin
      extra[w] = 1'b1;
    end
    if (!tags.exists(o.tag) || tags[o.tag].piece == null) begin
      return;
    end
    p = tags[o.tag].piece;
    rim_tb_log::info($sformatf(
                     "mesh: second flit of the CompData of %s sent with bad parity", p.name()));
    if (o.kind == OUT_READ_DATA) begin
      p.read_poison = p.read_poison | extra;
    end else if (o.kind == OUT_GRANT) begin
      ln = get_line(tags[o.tag].line_addr);
      ln.grant_poison = ln.grant_poison | extra;
      if (p.kind == rim_pkg::KIND_ATOMIC) begin
        p.read_poison = p.read_poison | extra;
      end
      refm.fill_poisoned(p, extra);
    end
  endfunction

  // Follow a payload bit flipped in the second flit of a CompData
  // The bridge takes the line with the header of the first flit, so only a
  // data bit of the bad flit reaches the line, in a word that is poisoned.
  function void dat_bit_flipped(rim_tb_dat_out o, int unsigned payload_bit);
    int unsigned data_low;
    int unsigned line_bit;
    rim_tb_piece p;
    rim_tb_hline ln;
    data_low = rim_pkg::DatHeaderWidth + rim_pkg::DatMaskWidth;
    if (payload_bit < data_low || !tags.exists(o.tag) || tags[o.tag].piece == null) begin
      return;
    end
    line_bit = rim_pkg::DataWidth * (rim_pkg::BeatsPerLine - 1) + payload_bit - data_low;
    p = tags[o.tag].piece;
    rim_tb_log::info(
        $sformatf(
        "mesh: bit %0d of the line in the CompData of %s flipped on the wire", line_bit, p.name()));
    if (o.kind == OUT_READ_DATA) begin
      p.read_data[line_bit] = ~p.read_data[line_bit];
    end else if (o.kind == OUT_GRANT) begin
      ln = get_line(tags[o.tag].line_addr);
      ln.grant_data[line_bit] = ~ln.grant_data[line_bit];
      if (p.kind == rim_pkg::KIND_ATOMIC) begin
        p.read_data[line_bit] = ~p.read_data[line_bit];
      end
      refm.fill_bytes_changed(p, rim_pkg::line_mask_t'(1) << (line_bit / 8));
    end
  endfunction

  function void dat_delivered(rim_tb_dat_out o);
    case (o.kind)
      OUT_GRANT: grant_delivered(o.tag);
      OUT_FAILED_GRANT: failed_grant_delivered(o.tag);
      OUT_READ_DATA: finish_tag(o.tag);
      default: ;
    endcase
  endfunction

  function void snp_delivered(rim_tb_snp_out o);
    int key;
    int unsigned queued;
    key = int'(o.msg.home) * 1024 + int'(o.msg.txn_id);

    // Leave a snoop whose flit had bad parity open without an answer due
    // The bridge drops the flit, and the link reset that follows ends the snoop.
    if (o.corrupt) begin
      rim_tb_log::info(
          $sformatf(
          "mesh: snoop of %s sent with bad parity, no answer due", rim_tb_line_name(o.msg.line_addr)
          ));
      return;
    end
    if (snoops.exists(key)) begin
      snoops[key].delivered = 1'b1;
      snoops[key].arrival   = rim_tb_log::now;
    end
    // Count four snoops in four consecutive cycles
    snoop_times.push_back(rim_tb_log::now);
    if (snoop_times.size() > 4) begin
      void'(snoop_times.pop_front());
    end
    if (snoop_times.size() == 4 && snoop_times[3] - snoop_times[0] == 3) begin
      snoop_bursts++;
      snoop_times.delete();
    end
    queued = 0;
    foreach (snoops[k]) begin
      if (snoops[k].delivered) begin
        queued++;
      end
    end
    if (queued > max_snoops_queued) begin
      max_snoops_queued = queued;
    end
  endfunction

  // Exchange two read pieces wherever the homes refer to them
  function void swap_pieces(rim_tb_piece a, rim_tb_piece b);
    foreach (tags[t]) begin
      tags[t].piece = swapped(tags[t].piece, a, b);
    end
    foreach (ports[h]) begin
      foreach (ports[h].retried[k]) begin
        ports[h].retried[k].piece = swapped(ports[h].retried[k].piece, a, b);
      end
    end
    foreach (lines[l]) begin
      foreach (lines[l].ops[k]) begin
        lines[l].ops[k].piece = swapped(lines[l].ops[k].piece, a, b);
      end
    end
  endfunction

  local function rim_tb_piece swapped(rim_tb_piece p, rim_tb_piece a, rim_tb_piece b);
    if (p == a) return b;
    if (p == b) return a;
    return p;
  endfunction

  // Whether an operation of a tag still waits at the line of the tag
  local function bit tag_waits(int unsigned tag);
    rim_tb_hline ln;
    ln = get_line(tags[tag].line_addr);
    foreach (ln.ops[k]) begin
      if (ln.ops[k].from_bridge() && ln.ops[k].tag == tag) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A piece failed on AXI while its tag waits for nothing at the homes
  function void piece_failed(rim_tb_piece p);
    rim_tb_hline ln;
    if (!p.bound || !tags.exists(p.tag) || tags[p.tag].piece != p || tags[p.tag].grant_sent) begin
      return;
    end
    ln = get_line(p.line_addr);
    foreach (ln.ops[k]) begin
      if (ln.ops[k].piece == p) begin
        return;
      end
    end
    finish_tag(p.tag);
  endfunction

  // The bridge dropped its link request: forget every bridge transaction
  function void link_reset(bit hardware = 1'b0);
    cycle_t k;
    rim_tb_event q[$];
    rim_tb_event keep[cycle_t][$];
    bit drain_timed_out;
    if (link.activations != 0) begin
      link_resets++;
      rim_tb_log::info("mesh: link down, homes abandon every transaction with the bridge");
    end

    // Every snoop whose flit reached the bridge must be answered before the link goes down
    // A flit in the cycle in which the request is already low is ignored by the bridge.
    // A drain that its timeout ends may cut a snoop inside its answer bound,
    // because the timeout does not wait for the snoops.
    drain_timed_out = cfg.drain_timeout_cycles != 0 && drain_started_at != 0 &&
        link.req_fall_cycle >= drain_started_at + cfg.drain_timeout_cycles;
    if (!hardware) begin
      foreach (snoops[key]) begin
        if (drain_timed_out && snoops[key].delivered &&
            snoops[key].arrival + rim_pkg::SnoopAnswerBound > link.req_fall_cycle) begin
          snoops_cut_by_drain_timeout++;
          rim_tb_log::info($sformatf(
                           "mesh: snoop of %s arrived at %0d, %0d cycles before the drain timeout ended the link",
                           rim_tb_line_name(
                               snoops[key].line_addr
                           ),
                           snoops[key].arrival,
                           link.req_fall_cycle - snoops[key].arrival
                           ));
        end else if (snoops[key].delivered && snoops[key].arrival < link.req_fall_cycle) begin
          unanswered_at_link_reset++;
          if (cfg.check_snoops_at_link_reset) begin
            rim_tb_log::error("snoop", $sformatf(
                              "snoop of %s arrived at %0d and was not answered before the link went down at %0d",
                              rim_tb_line_name(
                                  snoops[key].line_addr
                              ),
                              snoops[key].arrival,
                              link.req_fall_cycle
                              ));
          end
        end
      end
    end
    foreach (lines[a]) begin
      rim_tb_hline ln;
      ln = lines[a];
      ln.bridge_owned = 1'b0;
      for (int i = ln.ops.size() - 1; i >= 0; i--) begin
        if (ln.ops[i].from_bridge()) begin
          ln.ops.delete(i);
        end else if (ln.ops[i].stage == STAGE_WAIT_SNOOP) begin
          ln.ops[i].stage = STAGE_NEW;
        end
      end
    end
    foreach (events[c]) begin
      foreach (events[c][i]) begin
        if (events[c][i].kind == EV_CPU_OP || events[c][i].kind == EV_WAKE) begin
          keep[c].push_back(events[c][i]);
        end
      end
    end
    events = keep;
    tags.delete();
    snoops.delete();
    foreach (ports[h]) begin
      ports[h].retried.delete();
      ports[h].grants_delivered = 0;
      ports[h].grants_owed = 0;
      ports[h].credited_seen = 0;
      ports[h].held_grants = 0;
    end
    refm.abandon_all();
    drain_started_at = 0;
    foreach (lines[a]) begin
      process_line(lines[a]);
    end
  endfunction

  // A test saw a link drain start
  function void drain_starting();
    if (drain_started_at == 0) begin
      drain_started_at = rim_tb_log::now;
    end
  endfunction

  // Send a CreditGrant with bad parity, which the bridge must drop
  function void send_corrupt_grant(int unsigned home);
    rim_tb_rsp_out o;
    o = make_rsp(rim_pkg::RSP_CREDIT_GRANT, home, 0, OUT_PLAIN);
    o.corrupt = 1'b1;
    link.rsp_q.push_back(o);
    rim_tb_log::info($sformatf("mesh: CreditGrant of home %0d queued with bad parity", home));
  endfunction

  // Hardware reset of the whole system
  function void reset();
    link_reset(1'b1);
    events.delete();
    foreach (lines[a]) begin
      lines[a].ops.delete();
    end
  endfunction

  function bit idle();
    foreach (lines[a]) begin
      if (lines[a].ops.size() != 0 || lines[a].bridge_owned) begin
        return 1'b0;
      end
    end
    return tags.size() == 0 && snoops.size() == 0 && link.rsp_q.size() == 0 &&
        link.dat_q.size() == 0 && link.snp_q.size() == 0 && link.dat_cur == null;
  endfunction

  // Describe what is still open at the end
  function void report_open();
    foreach (lines[a]) begin
      if (lines[a].bridge_owned) begin
        rim_tb_log::error(
            "end", $sformatf(
            "%s still owned by the bridge (tag 0x%0h)", rim_tb_line_name(a), lines[a].owner_tag));
      end
      if (lines[a].ops.size() != 0) begin
        rim_tb_log::error("end", $sformatf(
                          "%s has %0d operations open at its home, head %s stage %s",
                          rim_tb_line_name(
                              a
                          ),
                          lines[a].ops.size(),
                          lines[a].ops[0].kind.name(),
                          lines[a].ops[0].stage.name()
                          ));
      end
    end
    foreach (tags[t]) begin
      rim_tb_log::error("end", $sformatf(
                        "tag 0x%0h open at the homes for %s (wbf %0b dbid %0b)",
                        t,
                        rim_tb_line_name(
                            tags[t].line_addr
                        ),
                        tags[t].wbf_seen,
                        tags[t].dbid_delivered
                        ));
    end
    foreach (snoops[k]) begin
      rim_tb_log::error("end", $sformatf(
                        "snoop of %s never answered", rim_tb_line_name(snoops[k].line_addr)));
    end
  endfunction
endclass
