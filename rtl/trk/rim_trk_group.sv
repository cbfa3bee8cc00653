// Tracker group

module rim_trk_group
  import rim_pkg::*;
  import rim_trk_pkg::*;
  import rim_trk_fsm_pkg::*;
#(
    parameter int unsigned GroupTrackers = 8
) (
    input logic clk,
    input logic rst_n,

    // Events and shared inputs
    input entry_event_t                      event_in     [GroupTrackers],
    input entry_shared_t                     shared_in,
    input logic          [GroupTrackers-1:0] snoop_hit_in,
    input logic          [GroupTrackers-1:0] snoop_lock_in,

    // Registers and answers
    output entry_t        entry_out [GroupTrackers],
    output entry_answer_t answer_out[GroupTrackers],

    // Requests to the allocation and selection units
    output logic         [GroupTrackers-1:0] busy_out,
    output logic         [GroupTrackers-1:0] free_request_out,
    output logic         [GroupTrackers-1:0] park_out,
    output logic         [GroupTrackers-1:0] unpark_out,
    output ack_request_t                     ack_out          [GroupTrackers],
    output wb_request_t                      wb_out           [GroupTrackers],
    output logic         [GroupTrackers-1:0] start_request_out
);

  // Each step of the next-state function reads only part of the records it
  // is handed.
  /* verilator lint_off UNUSEDSIGNAL */

  // Common steps after the state-machine decision
  function automatic entry_step_t entry_finish(entry_t q, entry_event_t ev, entry_shared_t sh,
                                               entry_view_t v, entry_decision_t x);
    entry_t        d;
    logic          act_start;
    logic          act_release;
    logic          act_evict;
    logic          act_read_fail;
    logic          act_write_fail;
    logic          act_supply;
    logic          act_fail_report;
    logic          act_retry;
    logic          retry_kept;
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
    logic          lost_line;
    mark_step_t    mark_step;
    entry_step_t   result;

    d = x.d;
    act_start = x.act_start;
    act_release = x.act_release;
    act_evict = x.act_evict;
    act_read_fail = x.act_read_fail;
    act_write_fail = x.act_write_fail;
    act_supply = x.act_supply;
    act_fail_report = x.act_fail_report;
    act_retry = x.act_retry;
    act_grant = x.act_grant;
    act_done_report = x.act_done_report;
    done_error_new = x.done_error_new;
    act_rdrep = x.act_rdrep;
    grant_error = x.grant_error;
    rsp_used = x.rsp_used;
    rsp_error = x.rsp_error;
    dat_used = x.dat_used;
    new_err = x.new_err;
    mark_request = x.mark_request;
    snoop_answer = x.snoop_answer;
    dat_answer = x.dat_answer;


    // Start the piece's work
    if (act_start) begin
      if (d.failed) begin
        if (d.kind == KIND_READ) begin
          d.state = d.rd_done ? TRK_DONE : TRK_READ_DATA;
        end else begin
          d.state = TRK_DONE;
        end
      end else if (d.kind == KIND_READ) begin
        d.state  = d.released ? TRK_REQUEST : TRK_WAIT_ORDER;
        d.opcode = REQ_READ_ONCE;
      end else begin
        d.state  = TRK_REQUEST;
        d.opcode = (d.kind == KIND_WRITE_FULL) ? REQ_MAKE_UNIQUE : REQ_READ_UNIQUE;
      end
    end

    // Answer a RetryAck
    // A failed piece drops its refused request, and a drain fails a refused
    // request instead of letting it wait for a CreditGrant. Only ownership,
    // read and WritePtl requests get here, because a RetryAck to a
    // WriteBackFull or an Evict is left unused and reported as unexpected.
    retry_kept = act_retry && !(v.failed_now && (q.state == TRK_WAIT_GRANT)) && !sh.drain;
    if (act_retry) begin
      if (v.failed_now && (q.state == TRK_WAIT_GRANT)) begin
        d.state = TRK_DONE;
      end else if (sh.drain) begin
        if (v.is_read) begin
          act_read_fail = 1'b1;
        end else begin
          act_write_fail  = 1'b1;
          act_fail_report = 1'b1;
        end
      end
    end
    if (retry_kept) begin
      d.state = TRK_RETRY_WAIT;
    end

    // Take a grant
    // A grant owes one CompAck, also when it reaches a tracker that has failed
    // meanwhile. A response with an error grants nothing and owes none.
    if (act_grant) begin
      if (grant_error) begin
        d.failed = 1'b1;
        d.state = TRK_DONE;
        act_fail_report = !v.failed_now;
        new_err = ERR_NDERR;
      end else begin
        d.ack = ACK_OWED;
        if (v.failed_now || sh.drain) begin
          act_evict = 1'b1;
          act_fail_report = !v.failed_now;
        end
      end
    end

    // Give up the line to a snoop
    // A piece that has failed, or fails in this cycle, ends here instead of
    // asking for the line again, because its burst may already be answered.
    if (act_release) begin
      snoop_answer.result = SNOOP_RELEASE;
      if (v.failed_now) begin
        d.failed = 1'b1;
        d.state  = TRK_DONE;
      end else begin
        d.state = TRK_REQUEST;
        d.opcode = v.acquire_opcode;
        d.hold = hold_t'(ReleaseHoldCycles);
        d.reacquire = 1'b1;
        d.started = 1'b0;
      end
    end

    // Release an owned line of a failed piece
    if (act_evict) begin
      d.state = TRK_REQUEST;
      d.opcode = REQ_EVICT;
      d.failed = 1'b1;
      d.hold = '0;
      d.wb_cancel = 1'b0;
    end

    // Fail the piece
    // A failed read needs no flag, because it moves to TRK_READ_DATA or
    // TRK_DONE, where nothing reads the flag before the next allocation.
    if (act_read_fail) begin
      d.state = d.rd_done ? TRK_DONE : TRK_READ_DATA;
      if (!q.rd_reported) begin
        act_rdrep = 1'b1;
        d.rd_reported = 1'b1;
      end
    end

    if (act_write_fail) begin
      d.failed = 1'b1;
      d.state  = TRK_DONE;
    end

    if (act_supply) begin
      d.supply_wait = 1'b1;
    end

    // Track the fill until its row write
    // A tracker with a fill still queued in rim_lbuf neither requests again
    // nor is freed, so it has at most one fill in flight, and the next
    // report of its row is the one it waits for.
    d.fill_pending = (q.fill_pending && !ev.fill_done) ||
        (ev.dat_hit && (dat_answer.mode != FILL_DROP));

    // Commit-time write-back request
    if ((d.state == TRK_COMMITTED) && (q.state != TRK_COMMITTED)) begin
      d.opcode = REQ_WRITE_BACK_FULL;
    end

    // Levels for the next cycle
    // Take the levels from the state before the flush and clear them with the
    // link reset. The flush leaves no tracker with a level set, and this keeps
    // its decision, which waits for the allocation and the line CAM, off the
    // level registers.
    d.want = !sh.reset && (d.ack == ACK_NONE) &&
        (((d.state == TRK_REQUEST) && (d.hold == '0) && !d.fill_pending &&
          ((d.opcode == REQ_EVICT) || !sh.drain)) ||
         (d.state == TRK_COMMITTED));
    // Ready bits that a grant of the next cycle can still find
    // A drain evicts an owned line without a grant, so it lowers the bits of
    // owned trackers first. A write waiting for its start leaves only on a
    // grant, so the drain leaves its bit alone. The snoop lock is applied
    // at the register, outside this function.
    d.commit_ready = !sh.reset && (d.state == TRK_OWNED) && !sh.drain &&
        ((d.kind == KIND_WRITE_FULL) || (d.kind == KIND_WRITE_PARTIAL));
    d.start_ready = !sh.reset &&
        (((d.state == TRK_OWNED) && (d.kind == KIND_ATOMIC) && !d.perm && !sh.drain) ||
         ((d.state == TRK_WAIT_ORDER) && (d.kind != KIND_READ)));
    d.chained = !sh.reset && (d.state == TRK_CHAINED);
    d.retry_wait = !sh.reset && (d.state == TRK_RETRY_WAIT);

    // Flush every piece at link reset
    // Reads still owe their R answer and a running ALU owes its row write,
    // so those two wait. Everything else is done at once, except that a
    // CompAck or data already handed to an output register is let go first.
    if (sh.reset && (d.state != TRK_FREE)) begin
      if ((d.state == TRK_ATOMIC) && (d.started || ev.start_load)) begin
        d.flushed = 1'b1;
      end else if (d.kind == KIND_READ) begin
        d.failed = 1'b1;
        d.state  = d.rd_done ? TRK_DONE : TRK_READ_DATA;
        if (!d.rd_reported) begin
          act_rdrep = 1'b1;
          d.rd_reported = 1'b1;
        end
      end else begin
        d.failed = 1'b1;
        d.state  = TRK_DONE;
      end
      d.unlisted = 1'b1;
      d.supply_wait = 1'b0;
      d.reacquire = 1'b0;
      d.hold = '0;
      if (d.ack == ACK_OWED) begin
        d.ack = ACK_NONE;
      end
    end

    // Committed line that a link reset loses
    // An atomic whose ALU has not written its row is not committed, so the
    // reset only fails it. WriteBack data still in rim_lbuf is dropped by the
    // reset, so its line is lost as well, and so is a line whose SnpRespData
    // the link has not yet taken.
    lost_line = (q.supply_wait && !ev.supply_done) || act_supply ||
        (q.state == TRK_COMMITTED) ||
        ((q.state == TRK_DONE) && ev.wb_leaving && !q.wb_cancel) ||
        ((q.state == TRK_WRITE_BACK) && !q.wb_cancel) ||
        ((q.state == TRK_WB_DATA) && !q.wb_cancel && !q.wb_inflight);

    // Answer the R beat of a failed atomic
    // An atomic owes its R answer until its ALU row write returns the original
    // value, so its first failure before that write sends SLVERR. rim_rd keeps
    // the answer only for an atomic that returns data.
    if ((d.kind == KIND_ATOMIC) && ev.written) begin
      d.rd_reported = 1'b1;
    end
    if ((d.kind == KIND_ATOMIC) && d.failed && !d.rd_reported) begin
      act_rdrep = 1'b1;
      d.rd_reported = 1'b1;
    end

    // Report flags
    // A report stays pending until its selector loads it, and the tracker is
    // not freed before then.
    d.done_pending = (q.done_pending & ~ev.done_load) | act_done_report;
    d.done_error = act_done_report ? done_error_new : q.done_error;
    d.fail_pending = (q.fail_pending & ~ev.fail_load) | act_fail_report;
    d.rdrep_pending = (q.rdrep_pending & ~ev.rdrep_load) | act_rdrep;
    d.err_pending = q.err_pending & ~ev.err_load;
    if ((new_err != ERR_NONE) && !d.err_pending) begin
      d.err_pending = 1'b1;
      d.err_code = new_err;
    end
    // A lost line replaces any other report still pending, because its
    // report is what fences the stream.
    if (sh.reset && lost_line) begin
      d.err_pending = 1'b1;
      d.err_code = ERR_LOST_LINE;
    end

    // Drop order reports of a flushed piece
    // rim_order empties its lists at link reset and answers every entry.
    if (sh.reset) begin
      d.done_pending = 1'b0;
      d.fail_pending = 1'b0;
    end

    // Restart the timer with every new wait
    if ((d.state != q.state) || (d.phase != q.phase)) begin
      d.timer = '0;
    end else if (sh.tick && v.timed && (q.timer != TimerLast)) begin
      d.timer = q.timer + 1'b1;
    end

    // Generation marks
    mark_step = mark_next(
        q.mark,
        q.gen,
        q.home,
        mark_request,
        ev.rsp_hit,
        sh.rsp_opcode,
        sh.rsp_err,
        sh.rsp_gen,
        sh.rsp_home,
        ev.dat_hit,
        sh.dat_gen,
        sh.dat_err,
        sh.dat_home,
        ev.ack_load && !v.ack_current,
        ev.wb_load && !v.wb_current,
        sh.reset
    );
    d.mark = mark_step.mark;

    // Answers
    result.entry = d;
    result.answer.snoop = ev.snoop ? snoop_answer : '0;
    result.answer.dat = ev.dat_hit ? dat_answer : '0;
    result.answer.dat_check.late = mark_step.dat_late;
    result.answer.dat_check.unexpected = v.dat_stray || mark_step.dat_unexpected ||
        (v.dat_current && !dat_used);
    for (int unsigned slot = 0; slot < 2; slot++) begin
      logic slot_used;
      slot_used = rsp_used && (v.rsp_slot == slot[0]);
      // Report a kept refusal from the retry step rather than from the final
      // state, which keeps the link-reset flush off the path to the report
      // register. rim_trk_rsp drops the report of a link-reset cycle.
      result.answer.rsp[slot].retry = slot_used && retry_kept;
      result.answer.rsp[slot].late = mark_step.rsp_late[slot];
      result.answer.rsp[slot].unexpected = v.rsp_stray[slot] || mark_step.rsp_unexpected[slot] ||
          (v.rsp_current[slot] && !slot_used) || (slot_used && rsp_error);
    end
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Next state of one tracker
  function automatic entry_step_t entry_next(entry_t q, entry_event_t ev, entry_shared_t sh);
    entry_view_t view;
    view = entry_view(q, ev, sh);
    return entry_finish(q, ev, sh, view, entry_decide(q, ev, sh, view));
  endfunction

  // Tracker registers
  entry_t      entry_q   [GroupTrackers];
  entry_t      entry_d   [GroupTrackers];
  entry_step_t entry_step[GroupTrackers];

  always_comb begin
    for (int unsigned member = 0; member < GroupTrackers; member++) begin
      entry_step[member] = entry_next(entry_q[member], event_in[member], shared_in);
    end
  end

  // Lower the ready bits of a locked tracker
  // The lock arrives late, behind the line compare of rim_snp, so it is the
  // last gate in front of the two ready flops. Its snoop comes in the next
  // cycle and may move the tracker without a grant.
  always_comb begin
    for (int unsigned member = 0; member < GroupTrackers; member++) begin
      entry_d[member] = entry_step[member].entry;
      entry_d[member].commit_ready = entry_step[member].entry.commit_ready &&
          !snoop_lock_in[member];
      entry_d[member].start_ready = entry_step[member].entry.start_ready && !snoop_lock_in[member];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned member = 0; member < GroupTrackers; member++) begin
        entry_q[member] <= '0;
      end
    end else begin
      for (int unsigned member = 0; member < GroupTrackers; member++) begin
        entry_q[member] <= entry_d[member];
      end
    end
  end

  for (genvar member = 0; member < GroupTrackers; member++) begin : gen_member
    assign entry_out[member]  = entry_q[member];
    assign answer_out[member] = entry_step[member].answer;
  end

  // Requests of each tracker
  always_comb begin
    for (int unsigned member = 0; member < GroupTrackers; member++) begin
      // The requests read only part of the register
      /* verilator lint_off UNUSEDSIGNAL */
      entry_t q;
      /* verilator lint_on UNUSEDSIGNAL */
      q = entry_q[member];

      unique case (q.state)
        TRK_FREE, TRK_CHAINED, TRK_WAIT_ORDER, TRK_READ_DATA, TRK_DONE: busy_out[member] = 1'b0;
        TRK_WRITE_BACK, TRK_EVICT: busy_out[member] = !q.stranded;
        default: busy_out[member] = 1'b1;
      endcase
      if ((q.ack != ACK_NONE) || q.wb_inflight || late_ack_of(
              q.mark
          ).valid || late_wb_of(
              q.mark
          ).valid) begin
        busy_out[member] = 1'b1;
      end

      free_request_out[member] = (q.state == TRK_DONE) && q.unlisted &&
          ((q.kind != KIND_READ) || q.rd_done) && !q.supply_wait && (q.ack == ACK_NONE) &&
          !q.wb_inflight && !q.fill_pending && !q.done_pending && !q.fail_pending &&
          !q.rdrep_pending && !q.err_pending;
      park_out[member] = &marked_of(q.mark);
      unpark_out[member] = (q.state == TRK_FREE) && q.parked && !(&marked_of(q.mark)) &&
          !q.err_pending;

      if (ack_current_of(q.ack, q.state)) begin
        ack_out[member].valid = 1'b1;
        ack_out[member].late  = 1'b0;
        ack_out[member].gen   = q.gen;
        ack_out[member].home  = q.home;
      end else begin
        ack_out[member] = late_ack_of(q.mark);
      end

      if (wb_current_of(q.wb_inflight, q.state, q.phase)) begin
        wb_out[member].valid = 1'b1;
        wb_out[member].late  = 1'b0;
        wb_out[member].gen   = q.gen;
        wb_out[member].home  = q.home;
        // Cancel data whose line a snoop in this cycle takes
        if (q.state == TRK_WRITE_PTL) begin
          wb_out[member].opcode = DAT_WRITE_PTL;
        end else if (q.wb_cancel || snoop_hit_in[member]) begin
          wb_out[member].opcode = DAT_WRITE_BACK_CANCEL;
        end else begin
          wb_out[member].opcode = DAT_WRITE_BACK;
        end
      end else begin
        wb_out[member] = late_wb_of(q.mark);
      end

      // Hold back the ALU start of a tracker being snooped
      // The snoop releases the line in this cycle, so the start would run on
      // a row the tracker no longer owns.
      start_request_out[member] = (q.state == TRK_ATOMIC) && !q.started && !q.flushed &&
          !snoop_hit_in[member];
    end
  end

endmodule
