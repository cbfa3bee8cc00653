// Tracker unit definitions

package rim_trk_pkg;

  import rim_pkg::*;

  // Wait after a loss before the escalation flag is read
  // The loss is counted by rim_snp one cycle after the decision and its flag
  // is a flop behind the count, so three cycles make the flag current.
  localparam int unsigned ReleaseHoldCycles = 3;
  localparam int unsigned HoldWidth = $clog2(ReleaseHoldCycles + 1);

  // Completion timer ticks
  localparam int unsigned TimeoutTicks = 3;
  localparam int unsigned TimerWidth = $clog2(TimeoutTicks);

  // Late response counter
  localparam int unsigned LateCountWidth = 8;

  typedef logic [HoldWidth-1:0] hold_t;
  typedef logic [TimerWidth-1:0] timer_t;
  typedef logic [NumGens-1:0] gen_vec_t;

  // CompAck of the current grant
  typedef enum logic [1:0] {
    ACK_NONE    = 2'd0,
    ACK_OWED    = 2'd1,
    ACK_SENDING = 2'd2
  } ack_state_e;

  // Steps of an escalated WritePtl
  typedef enum logic [1:0] {
    PTL_WAIT_DBID = 2'd0,
    PTL_DATA      = 2'd1,
    PTL_WAIT_COMP = 2'd2
  } ptl_phase_e;

  // Response still expected for a marked generation
  typedef enum logic [2:0] {
    LATE_READ_ONCE   = 3'd0,
    LATE_READ_UNIQUE = 3'd1,
    LATE_MAKE_UNIQUE = 3'd2,
    LATE_PTL_DBID    = 3'd3,
    LATE_PTL_COMP    = 3'd4
  } late_kind_e;

  typedef struct packed {
    logic       marked;
    late_kind_e kind;
    home_t      home;
    logic       owed;
  } gen_mark_t;

  // Timeout mark of the current generation
  typedef struct packed {
    logic       valid;
    late_kind_e kind;
  } mark_request_t;

  // CompAck wanted by one tracker
  typedef struct packed {
    logic  valid;
    logic  late;
    gen_t  gen;
    home_t home;
  } ack_request_t;

  // Write-back or WritePtl data wanted by one tracker
  typedef struct packed {
    logic        valid;
    logic        late;
    gen_t        gen;
    home_t       home;
    dat_opcode_e opcode;
  } wb_request_t;

  // Answer of one tracker to a snoop
  typedef struct packed {
    snoop_result_e result;
    logic          cancel;
  } snoop_answer_t;

  // Answer of one tracker to fabric data
  typedef struct packed {
    fill_mode_e mode;
    logic       data_error;
    logic       read;
    rd_status_e status;
  } dat_answer_t;

  // Answer of one tracker to one response slot
  typedef struct packed {
    logic retry;
    logic late;
    logic unexpected;
  } rsp_answer_t;

  // Late and unexpected flags of one tracker for fabric data
  typedef struct packed {
    logic late;
    logic unexpected;
  } dat_check_t;

  // Registers of one tracker
  typedef struct packed {
    trk_state_e              state;
    piece_kind_e             kind;
    req_opcode_e             opcode;
    gen_t                    gen;
    home_t                   home;
    trk_idx_t                pred;
    ptl_phase_e              phase;
    ack_state_e              ack;
    hold_t                   hold;
    timer_t                  timer;
    err_code_e               err_code;
    logic                    released;
    logic                    perm;
    logic                    failed;
    logic                    unlisted;
    logic                    rd_done;
    logic                    rd_reported;
    logic                    supply_wait;
    logic                    wb_cancel;
    logic                    wb_inflight;
    logic                    fill_pending;
    logic                    timeout_logged;
    logic                    stranded;
    logic                    reacquire;
    logic                    started;
    logic                    flushed;
    logic                    parked;
    logic                    done_pending;
    logic                    done_error;
    logic                    fail_pending;
    logic                    rdrep_pending;
    logic                    err_pending;
    logic                    chained;
    logic                    want;
    logic                    retry_wait;
    logic                    commit_ready;
    logic                    start_ready;
    gen_mark_t [NumGens-1:0] mark;
  } entry_t;

  // Events addressed to one tracker
  typedef struct packed {
    logic       alloc;
    logic       free_grant;
    logic [1:0] grant_hit;
    logic       unlisted;
    logic       sent;
    logic       escalate;
    logic [1:0] rsp_hit;
    logic       dat_hit;
    logic       fill_done;
    logic       snoop;
    logic       supply_done;
    logic       written;
    logic       rd_done;
    logic       ack_load;
    logic       ack_accept;
    logic       wb_load;
    logic       wb_accept;
    logic       wb_leaving;
    logic       done_load;
    logic       fail_load;
    logic       rdrep_load;
    logic       err_load;
    logic       start_load;
  } entry_event_t;

  // Inputs shared by every tracker
  typedef struct packed {
    piece_kind_e        alloc_kind;
    logic               alloc_chained;
    logic               alloc_released;
    trk_idx_t           alloc_tail;
    home_t              alloc_home;
    trk_ref_t           free_event;
    trk_ref_t           free_event_last;
    order_grant_t [1:0] grant;
    rsp_opcode_e [1:0]  rsp_opcode;
    resp_err_e [1:0]    rsp_err;
    gen_t [1:0]         rsp_gen;
    home_t [1:0]        rsp_home;
    gen_t               dat_gen;
    resp_err_e          dat_err;
    home_t              dat_home;
    logic               tick;
    logic               drain;
    logic               reset;
  } entry_shared_t;

  // Answers of one tracker to this cycle's events
  typedef struct packed {
    snoop_answer_t     snoop;
    dat_answer_t       dat;
    dat_check_t        dat_check;
    rsp_answer_t [1:0] rsp;
  } entry_answer_t;

  // Next state of one tracker with its answers
  typedef struct packed {
    entry_t        entry;
    entry_answer_t answer;
  } entry_step_t;

  // Generation marks after one cycle, with the flags of the late responses
  typedef struct packed {
    gen_mark_t [NumGens-1:0] mark;
    logic [1:0]              rsp_late;
    logic [1:0]              rsp_unexpected;
    logic                    dat_late;
    logic                    dat_unexpected;
  } mark_step_t;

  // Decoded inputs of one tracker for one cycle
  typedef struct packed {
    gen_vec_t    marked;
    logic        all_marked;
    gen_t        next_gen;
    logic        is_read;
    logic        is_atomic;
    req_opcode_e acquire_opcode;
    logic        commit_now;
    logic        start_now;
    logic        release_now;
    logic        fail_now;
    logic        failed_now;
    logic [1:0]  rsp_current;
    logic [1:0]  rsp_stray;
    logic        rsp_valid;
    logic        rsp_slot;
    rsp_opcode_e rsp_opcode;
    resp_err_e   rsp_err;
    logic        dat_current;
    logic        dat_stray;
    resp_err_e   dat_err;
    logic        fill_landed;
    logic        wake;
    logic        timed;
    logic        timeout;
    logic        ack_current;
    logic        wb_current;
  } entry_view_t;

  // State-machine decision of one tracker before the common steps
  typedef struct packed {
    entry_t        d;
    logic          act_start;
    logic          act_release;
    logic          act_evict;
    logic          act_read_fail;
    logic          act_write_fail;
    logic          act_supply;
    logic          act_fail_report;
    logic          act_retry;
    logic          act_grant;
    logic          act_done_report;
    logic          done_error_new;
    logic          act_rdrep;
    logic          grant_error;
    logic          rsp_used;
    logic          rsp_error;
    logic          dat_used;
    err_code_e     new_err;
    mark_request_t mark_request;
    snoop_answer_t snoop_answer;
    dat_answer_t   dat_answer;
  } entry_decision_t;

  // Grant response that carries an error and grants no ownership
  // A data error on CompData still grants the line with poisoned words, but
  // on a Comp it is taken as a non-data error.
  function automatic logic grant_refused_of(logic is_comp, resp_err_e err);
    return (err == RESP_NDERR) || (is_comp && (err == RESP_DERR));
  endfunction

  // Marked generations
  function automatic gen_vec_t marked_of(gen_mark_t [NumGens-1:0] mark);
    gen_vec_t marked;
    for (int unsigned gen = 0; gen < NumGens; gen++) begin
      marked[gen] = mark[gen].marked;
    end
    return marked;
  endfunction

  // Lowest generation owing a late CompAck
  function automatic ack_request_t late_ack_of(gen_mark_t [NumGens-1:0] mark);
    ack_request_t request;
    request = '0;
    request.late = 1'b1;
    for (int gen = NumGens - 1; gen >= 0; gen--) begin
      if (mark[gen].marked && mark[gen].owed && (mark[gen].kind != LATE_PTL_COMP)) begin
        request.valid = 1'b1;
        request.gen   = gen_t'(gen);
        request.home  = mark[gen].home;
      end
    end
    return request;
  endfunction

  // Lowest generation owing cancelled WritePtl data
  function automatic wb_request_t late_wb_of(gen_mark_t [NumGens-1:0] mark);
    wb_request_t request;
    request = '0;
    request.late = 1'b1;
    request.opcode = DAT_WRITE_BACK_CANCEL;
    for (int gen = NumGens - 1; gen >= 0; gen--) begin
      if (mark[gen].marked && mark[gen].owed && (mark[gen].kind == LATE_PTL_COMP)) begin
        request.valid = 1'b1;
        request.gen   = gen_t'(gen);
        request.home  = mark[gen].home;
      end
    end
    return request;
  endfunction

  // Next clean generation
  // The search starts after the current one and wraps round to it, so a
  // tracker keeps its generation only when the other three are marked.
  function automatic gen_t clean_gen_of(gen_mark_t [NumGens-1:0] mark, gen_t gen);
    gen_t clean;
    clean = gen;
    for (int step = NumGens; step >= 1; step--) begin
      gen_t candidate;
      candidate = gen + gen_t'(step);
      if (!mark[candidate].marked) begin
        clean = candidate;
      end
    end
    return clean;
  endfunction

  // Apply one cycle of late responses, loads and timeouts to the marks
  // A late response must come from the home of the request that its
  // generation still waits for. One from another home is neither expected
  // nor late.
  function automatic mark_step_t mark_next(
      gen_mark_t [NumGens-1:0] mark, gen_t gen, home_t home, mark_request_t request,
      logic [1:0] rsp_hit, rsp_opcode_e [1:0] rsp_opcode, resp_err_e [1:0] rsp_err,
      gen_t [1:0] rsp_gen, home_t [1:0] rsp_home, logic dat_hit, gen_t dat_gen, resp_err_e dat_err,
      home_t dat_home, logic ack_load, logic wb_load, logic reset);
    localparam int unsigned NumEvents = 3;
    localparam int unsigned DatEvent = 2;
    mark_step_t                 result;
    logic                       ack_valid;
    gen_t                       ack_gen;
    logic                       wb_valid;
    gen_t                       wb_gen;
    logic       [NumEvents-1:0] event_valid;
    gen_t       [NumEvents-1:0] event_gen;
    home_t      [NumEvents-1:0] event_home;
    logic       [NumEvents-1:0] event_late;
    logic       [NumEvents-1:0] event_unexpected;

    ack_valid = 1'b0;
    ack_gen = '0;
    wb_valid = 1'b0;
    wb_gen = '0;
    for (int gen_index = NumGens - 1; gen_index >= 0; gen_index--) begin
      if (mark[gen_index].marked && mark[gen_index].owed) begin
        if (mark[gen_index].kind == LATE_PTL_COMP) begin
          wb_valid = 1'b1;
          wb_gen   = gen_t'(gen_index);
        end else begin
          ack_valid = 1'b1;
          ack_gen   = gen_t'(gen_index);
        end
      end
    end
    result.mark = mark;
    event_valid = {dat_hit, rsp_hit};
    event_gen = {dat_gen, rsp_gen};
    event_home = {dat_home, rsp_home};
    event_late = '0;
    event_unexpected = '0;

    for (int unsigned slot = 0; slot < NumGens; slot++) begin
      logic taken;
      taken = 1'b0;

      // Clear what the selectors loaded
      if (ack_load && ack_valid && (ack_gen == gen_t'(slot))) begin
        result.mark[slot].marked = 1'b0;
        result.mark[slot].owed   = 1'b0;
      end
      if (wb_load && wb_valid && (wb_gen == gen_t'(slot))) begin
        result.mark[slot].owed = 1'b0;
      end

      // Take at most one late response per generation
      for (int unsigned index = 0; index < NumEvents; index++) begin
        if (event_valid[index] && mark[slot].marked && (event_gen[index] == gen_t'(slot))) begin
          logic is_data;
          logic is_comp;
          logic is_dbid;
          logic is_retry;
          logic refused;
          is_data = (index == DatEvent);
          is_comp = !is_data && (rsp_opcode[index[0]] == RSP_COMP);
          is_dbid = !is_data && (rsp_opcode[index[0]] == RSP_COMP_DBID);
          is_retry = !is_data && (rsp_opcode[index[0]] == RSP_RETRY_ACK);
          refused = is_data ? grant_refused_of(1'b0, dat_err) :
              grant_refused_of(1'b1, rsp_err[index[0]]);
          if (taken || mark[slot].owed || (event_home[index] != mark[slot].home)) begin
            event_unexpected[index] = 1'b1;
          end else begin
            taken = 1'b1;
            if (is_retry && (mark[slot].kind != LATE_PTL_COMP)) begin
              result.mark[slot].marked = 1'b0;
            end else if (is_data && (mark[slot].kind == LATE_READ_ONCE)) begin
              result.mark[slot].marked = 1'b0;
            end else if ((is_data && (mark[slot].kind == LATE_READ_UNIQUE)) ||
                         (is_comp && (mark[slot].kind == LATE_MAKE_UNIQUE))) begin
              // Answer a late grant with CompAck, but end a refused one here
              result.mark[slot].owed   = !refused;
              result.mark[slot].marked = !refused;
            end else if (is_dbid && (mark[slot].kind == LATE_PTL_DBID)) begin
              result.mark[slot].owed = 1'b1;
              result.mark[slot].kind = LATE_PTL_COMP;
            end else if (is_comp && (mark[slot].kind == LATE_PTL_COMP)) begin
              result.mark[slot].marked = 1'b0;
            end else begin
              event_unexpected[index] = 1'b1;
            end
            event_late[index] = !event_unexpected[index];
          end
        end
      end
    end

    // Mark the current generation on a timeout
    if (request.valid) begin
      result.mark[gen].marked = 1'b1;
      result.mark[gen].kind   = request.kind;
      result.mark[gen].home   = home;
      result.mark[gen].owed   = 1'b0;
    end

    if (reset) begin
      for (int unsigned slot = 0; slot < NumGens; slot++) begin
        result.mark[slot].marked = 1'b0;
        result.mark[slot].owed   = 1'b0;
      end
    end

    result.rsp_late = event_late[1:0];
    result.rsp_unexpected = event_unexpected[1:0];
    result.dat_late = event_late[DatEvent];
    result.dat_unexpected = event_unexpected[DatEvent];
    return result;
  endfunction

  // Decode a tracker reference into a vector
  function automatic trk_vec_t decode_ref(trk_ref_t ref_in);
    trk_vec_t hot;
    hot = '0;
    hot[ref_in.idx] = ref_in.valid;
    return hot;
  endfunction

  // Tag carried in a transaction identifier
  // The identifier is wider than the tag in the Small build, and its upper
  // bits are checked for zero where messages are decoded.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tag_t tag_of(txn_id_t txn_id);
    return tag_t'(txn_id);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic txn_id_t txn_of(gen_t gen, trk_idx_t idx);
    tag_t tag;
    tag.gen = gen;
    tag.idx = idx;
    return txn_id_t'(tag);
  endfunction

endpackage
