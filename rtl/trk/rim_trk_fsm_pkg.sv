// Tracker state machine

package rim_trk_fsm_pkg;

  import rim_pkg::*;
  import rim_trk_pkg::*;

  localparam timer_t TimerLast = timer_t'(TimeoutTicks - 1);

  // Each step of the next-state function reads only part of the records it
  // is handed.
  /* verilator lint_off UNUSEDSIGNAL */


  // CompAck of the current grant that may leave now
  // It waits for the fill of a ReadUnique, and for a tracker that commits
  // first, for the commit.
  function automatic logic ack_current_of(ack_state_e ack, trk_state_e state);
    return (ack == ACK_OWED) && (state != TRK_FILL) && (state != TRK_ATOMIC);
  endfunction

  // Data of the current write-back or WritePtl that may leave now
  function automatic logic wb_current_of(logic inflight, trk_state_e state, ptl_phase_e phase);
    return !inflight && ((state == TRK_WB_DATA) || ((state == TRK_WRITE_PTL) && (phase == PTL_DATA)));
  endfunction


  // Decode this cycle's inputs for one tracker
  function automatic entry_view_t entry_view(entry_t q, entry_event_t ev, entry_shared_t sh);
    entry_view_t v;

    v.marked = marked_of(q.mark);
    v.all_marked = &v.marked;
    v.next_gen = clean_gen_of(q.mark, q.gen);

    // Kind of piece
    v.is_read = (q.kind == KIND_READ);
    v.is_atomic = (q.kind == KIND_ATOMIC);
    v.acquire_opcode = (q.kind == KIND_WRITE_FULL) ? REQ_MAKE_UNIQUE : REQ_READ_UNIQUE;

    // Order grants to this tracker
    v.commit_now = 1'b0;
    v.start_now = 1'b0;
    v.release_now = 1'b0;
    v.fail_now = 1'b0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (ev.grant_hit[slot]) begin
        unique case (sh.grant[slot].kind)
          GRANT_COMMIT: v.commit_now = 1'b1;
          GRANT_START: v.start_now = 1'b1;
          GRANT_READ_RELEASE: v.release_now = 1'b1;
          default: v.fail_now = 1'b1;
        endcase
      end
    end

    v.failed_now = q.failed || v.fail_now;

    // Responses of the current generation from the tracker's home
    for (int unsigned slot = 0; slot < 2; slot++) begin
      v.rsp_current[slot] = ev.rsp_hit[slot] && (sh.rsp_gen[slot] == q.gen) &&
          (sh.rsp_home[slot] == q.home) && !v.marked[q.gen];
      v.rsp_stray[slot] = ev.rsp_hit[slot] && !v.rsp_current[slot] && !v.marked[sh.rsp_gen[slot]];
    end
    v.rsp_valid = |v.rsp_current;
    v.rsp_slot = !v.rsp_current[0];
    v.rsp_opcode = sh.rsp_opcode[v.rsp_slot];
    v.rsp_err = sh.rsp_err[v.rsp_slot];
    v.dat_current = ev.dat_hit && (sh.dat_gen == q.gen) && (sh.dat_home == q.home) &&
        !v.marked[q.gen];
    v.dat_stray = ev.dat_hit && !v.dat_current && !v.marked[sh.dat_gen];
    v.dat_err = sh.dat_err;
    v.fill_landed = !q.fill_pending || ev.fill_done;

    // Chain v.wake
    v.wake = (sh.free_event.valid && (sh.free_event.idx == q.pred)) ||
        (sh.free_event_last.valid && (sh.free_event_last.idx == q.pred));

    // Completion timer
    unique case (q.state)
      TRK_WAIT_GRANT, TRK_RETRY_WAIT, TRK_WRITE_BACK, TRK_EVICT:
      v.timed = !q.timeout_logged && !q.stranded;
      TRK_WRITE_PTL: v.timed = (q.phase != PTL_DATA);
      default: v.timed = 1'b0;
    endcase
    v.timeout = sh.tick && v.timed && (q.timer == TimerLast);

    // Current CompAck and data the selectors may load
    // entry_finish reads both from this view. A function argument is a copy,
    // so a value set in entry_decide would never reach it.
    v.ack_current = ack_current_of(q.ack, q.state);
    v.wb_current = wb_current_of(q.wb_inflight, q.state, q.phase);
    return v;
  endfunction

  // Decide the next state of one tracker
  function automatic entry_decision_t entry_decide(entry_t q, entry_event_t ev, entry_shared_t sh,
                                                   entry_view_t v);
    entry_t          d;
    logic            act_start;
    logic            act_release;
    logic            act_evict;
    logic            act_read_fail;
    logic            act_write_fail;
    logic            act_supply;
    logic            act_fail_report;
    logic            act_retry;
    logic            act_grant;
    logic            act_done_report;
    logic            done_error_new;
    logic            act_rdrep;
    logic            grant_error;
    logic            rsp_used;
    logic            rsp_error;
    logic            dat_used;
    err_code_e       new_err;
    mark_request_t   mark_request;
    snoop_answer_t   snoop_answer;
    dat_answer_t     dat_answer;
    entry_decision_t x;

    d = q;

    d.unlisted = q.unlisted | ev.unlisted;
    d.rd_done = q.rd_done | ev.rd_done;
    d.supply_wait = q.supply_wait & ~ev.supply_done;
    d.started = q.started | ev.start_load;
    d.wb_inflight = q.wb_inflight & ~ev.wb_accept;

    if (ev.ack_load && v.ack_current) begin
      d.ack = ACK_SENDING;
    end
    if (ev.ack_accept && (q.ack == ACK_SENDING)) begin
      d.ack = ACK_NONE;
    end

    act_start = 1'b0;
    act_release = 1'b0;
    act_evict = 1'b0;
    act_read_fail = 1'b0;
    act_write_fail = 1'b0;
    act_supply = 1'b0;
    act_fail_report = 1'b0;
    act_retry = 1'b0;
    act_grant = 1'b0;
    act_done_report = 1'b0;
    done_error_new = 1'b0;
    act_rdrep = 1'b0;
    grant_error = 1'b0;
    rsp_used = 1'b0;
    rsp_error = 1'b0;
    dat_used = 1'b0;
    new_err = ERR_NONE;
    mark_request = '0;

    snoop_answer.result = SNOOP_NOT_HELD;
    snoop_answer.cancel = 1'b0;
    dat_answer.mode = FILL_DROP;
    dat_answer.data_error = 1'b0;
    dat_answer.read = 1'b0;
    dat_answer.status = RD_STATUS_OK;

    unique case (q.state)

      // Free or parked
      TRK_FREE: begin
        if (ev.alloc) begin
          d.kind = sh.alloc_kind;
          d.home = sh.alloc_home;
          d.pred = sh.alloc_tail;
          d.released = sh.alloc_released;
          d.unlisted = sh.alloc_released;
          d.perm = 1'b0;
          d.failed = 1'b0;
          d.rd_done = 1'b0;
          d.rd_reported = 1'b0;
          d.supply_wait = 1'b0;
          d.wb_cancel = 1'b0;
          d.wb_inflight = 1'b0;
          d.timeout_logged = 1'b0;
          d.stranded = 1'b0;
          d.reacquire = 1'b0;
          d.started = 1'b0;
          d.flushed = 1'b0;
          d.hold = '0;
          d.phase = PTL_WAIT_DBID;
          if (sh.alloc_chained) begin
            d.state = TRK_CHAINED;
          end else begin
            act_start = 1'b1;
          end
        end else if (q.parked && !v.all_marked && !q.err_pending) begin
          d.parked = 1'b0;
          d.gen = v.next_gen;
        end
      end

      // Behind another tracker on the line
      TRK_CHAINED: begin
        if (v.release_now) begin
          d.released = 1'b1;
        end
        if (v.fail_now) begin
          d.failed = 1'b1;
          if (v.is_read && !q.rd_reported) begin
            act_rdrep = 1'b1;
            d.rd_reported = 1'b1;
          end
        end
        if (v.wake) begin
          act_start = 1'b1;
        end
      end

      // Waiting for read release or escalation permission
      TRK_WAIT_ORDER: begin
        if (v.is_read) begin
          if (v.release_now) begin
            d.released = 1'b1;
            if (sh.drain) begin
              act_read_fail = 1'b1;
            end else begin
              d.state  = TRK_REQUEST;
              d.opcode = REQ_READ_ONCE;
            end
          end else if (v.fail_now) begin
            act_read_fail = 1'b1;
          end
        end else begin
          if (v.start_now) begin
            d.perm = 1'b1;
            if (sh.drain) begin
              act_write_fail  = 1'b1;
              act_fail_report = 1'b1;
            end else begin
              d.state = TRK_REQUEST;
              d.hold  = '0;
            end
          end else if (v.fail_now) begin
            act_write_fail = 1'b1;
          end
        end
      end

      // Request to send
      TRK_REQUEST: begin
        if (q.opcode == REQ_EVICT) begin
          if (ev.sent) begin
            d.state = TRK_EVICT;
          end else if (ev.snoop) begin
            snoop_answer.result = SNOOP_RELEASE;
            d.state = TRK_DONE;
          end
        end else if (ev.sent) begin
          d.state = (q.opcode == REQ_WRITE_PTL) ? TRK_WRITE_PTL : TRK_WAIT_GRANT;
          d.phase = PTL_WAIT_DBID;
          if (v.fail_now) begin
            d.failed = 1'b1;
          end
        end else if (v.fail_now) begin
          if (v.is_read) begin
            act_read_fail = 1'b1;
          end else begin
            act_write_fail = 1'b1;
          end
        end else if (sh.drain) begin
          if (v.is_read) begin
            act_read_fail = 1'b1;
          end else begin
            act_write_fail  = 1'b1;
            act_fail_report = 1'b1;
          end
        end else if (q.hold != '0) begin
          d.hold = q.hold - 1'b1;
          if ((q.hold == hold_t'(1)) && ev.escalate && q.reacquire && !q.perm && !v.is_read) begin
            d.state  = TRK_WAIT_ORDER;
            d.opcode = v.is_atomic ? REQ_READ_UNIQUE : REQ_WRITE_PTL;
          end
        end
      end

      // Ownership or read request outstanding
      // A failure meanwhile is kept, and the grant that follows is answered
      // and its line released.
      TRK_WAIT_GRANT: begin
        if (v.fail_now) begin
          d.failed = 1'b1;
        end
        if (v.dat_current && (q.opcode == REQ_READ_ONCE)) begin
          dat_used = 1'b1;
          dat_answer.read = 1'b1;
          d.rd_reported = 1'b1;
          d.state = TRK_READ_DATA;
          if (v.dat_err == RESP_NDERR) begin
            dat_answer.status = RD_STATUS_SLVERR;
            d.failed = 1'b1;
            act_fail_report = 1'b1;
            new_err = ERR_NDERR;
          end else begin
            dat_answer.mode = FILL_FULL;
            if (v.dat_err == RESP_DERR) begin
              dat_answer.status = RD_STATUS_POISON;
              dat_answer.data_error = 1'b1;
              new_err = ERR_DERR;
            end
          end
        end else if (v.dat_current && (q.opcode == REQ_READ_UNIQUE)) begin
          dat_used = 1'b1;
          act_grant = 1'b1;
          grant_error = grant_refused_of(1'b0, v.dat_err);
          if (!grant_error && !v.failed_now && !sh.drain) begin
            d.state = TRK_FILL;
            dat_answer.mode = (q.kind == KIND_WRITE_PARTIAL) ? FILL_MERGE : FILL_FULL;
            if (v.dat_err == RESP_DERR) begin
              dat_answer.data_error = 1'b1;
              new_err = ERR_DERR;
            end
          end
        end else if (v.rsp_valid) begin
          if (v.rsp_opcode == RSP_RETRY_ACK) begin
            rsp_used  = 1'b1;
            act_retry = 1'b1;
          end else if ((v.rsp_opcode == RSP_COMP) && (q.opcode == REQ_MAKE_UNIQUE)) begin
            rsp_used = 1'b1;
            act_grant = 1'b1;
            grant_error = grant_refused_of(1'b1, v.rsp_err);
            if (!grant_error && !v.failed_now && !sh.drain) begin
              d.state = TRK_OWNED;
            end
          end
        end else if (v.timeout) begin
          mark_request.valid = 1'b1;
          unique case (q.opcode)
            REQ_READ_ONCE: mark_request.kind = LATE_READ_ONCE;
            REQ_MAKE_UNIQUE: mark_request.kind = LATE_MAKE_UNIQUE;
            default: mark_request.kind = LATE_READ_UNIQUE;
          endcase
          if (v.is_read) begin
            act_read_fail = 1'b1;
            new_err = ERR_READ_TIMEOUT;
          end else begin
            act_write_fail = 1'b1;
            act_fail_report = !v.failed_now;
            new_err = ERR_WRITE_TIMEOUT;
          end
        end
      end

      // Refused and waiting for a credit grant
      TRK_RETRY_WAIT: begin
        if (ev.sent) begin
          d.state = (q.opcode == REQ_WRITE_PTL) ? TRK_WRITE_PTL : TRK_WAIT_GRANT;
          d.phase = PTL_WAIT_DBID;
          if (v.fail_now) begin
            d.failed = 1'b1;
          end
        end else if (v.fail_now || sh.drain || v.timeout) begin
          if (v.is_read) begin
            act_read_fail = 1'b1;
          end else begin
            act_write_fail  = 1'b1;
            act_fail_report = !v.fail_now && !q.failed;
          end
          if (!v.fail_now && !sh.drain) begin
            new_err = v.is_read ? ERR_READ_TIMEOUT : ERR_WRITE_TIMEOUT;
          end
        end
      end

      // Fill of a ReadUnique grant
      // The line counts as owned only once rim_lbuf reports the row write, so
      // no commit, CompAck or snoop supply can reach a row whose fill waits in
      // a bank queue.
      TRK_FILL: begin
        if (ev.snoop) begin
          act_release = 1'b1;
        end else if (!v.fill_landed) begin
          if (v.fail_now) begin
            d.failed = 1'b1;
          end
        end else if (v.fail_now || q.failed) begin
          act_evict = 1'b1;
        end else if (q.perm) begin
          d.state = TRK_ATOMIC;
        end else if (sh.drain) begin
          act_evict = 1'b1;
          act_fail_report = 1'b1;
        end else begin
          d.state = TRK_OWNED;
        end
      end

      // Owned, uncommitted
      TRK_OWNED: begin
        if (v.commit_now) begin
          if (ev.snoop) begin
            snoop_answer.result = SNOOP_SUPPLY;
            d.state = TRK_DONE;
            act_supply = 1'b1;
          end else begin
            d.state = TRK_COMMITTED;
          end
        end else if (v.start_now) begin
          d.perm = 1'b1;
          if (ev.snoop) begin
            act_release = 1'b1;
          end else begin
            d.state = TRK_ATOMIC;
          end
        end else if (ev.snoop) begin
          act_release = 1'b1;
        end else if (v.fail_now) begin
          act_evict = 1'b1;
        end else if (sh.drain && !q.commit_ready && !q.start_ready) begin
          // Evict only once the ready bit is down, because rim_order may have
          // picked this tracker from the bit of the last cycle.
          act_evict = 1'b1;
          act_fail_report = 1'b1;
        end
      end

      // Atomic ALU working on the row
      TRK_ATOMIC: begin
        if (ev.written) begin
          if (q.flushed) begin
            d.state = TRK_DONE;
          end else begin
            act_done_report = 1'b1;
            if (ev.snoop) begin
              snoop_answer.result = SNOOP_SUPPLY;
              d.state = TRK_DONE;
              act_supply = 1'b1;
            end else begin
              d.state = TRK_COMMITTED;
            end
          end
        end else if (ev.snoop && !q.flushed) begin
          act_release = 1'b1;
          snoop_answer.cancel = q.started;
        end
      end

      // Committed, write-back to send
      TRK_COMMITTED: begin
        if (ev.sent) begin
          d.state = TRK_WRITE_BACK;
          if (ev.snoop) begin
            snoop_answer.result = SNOOP_SUPPLY_WB_SENT;
            d.wb_cancel = 1'b1;
            act_supply = 1'b1;
          end
        end else if (ev.snoop) begin
          snoop_answer.result = SNOOP_SUPPLY;
          d.state = TRK_DONE;
          act_supply = 1'b1;
        end
      end

      // WriteBackFull outstanding
      // The home never refuses a WriteBackFull, so a RetryAck is reported as
      // a protocol violation and strands the committed line here, where a
      // snoop can still take it. A stranded tracker no longer holds the drain,
      // and the link reset logs its line as lost.
      TRK_WRITE_BACK: begin
        if (v.rsp_valid) begin
          if (v.rsp_opcode == RSP_COMP_DBID) begin
            rsp_used   = 1'b1;
            rsp_error  = (v.rsp_err != RESP_OK);
            d.state    = TRK_WB_DATA;
            d.stranded = 1'b0;
          end else if (v.rsp_opcode == RSP_RETRY_ACK) begin
            rsp_used   = 1'b1;
            rsp_error  = 1'b1;
            d.stranded = 1'b1;
          end
        end else if (v.timeout) begin
          d.timeout_logged = 1'b1;
          new_err = ERR_WB_TIMEOUT;
        end

        // Give up a timed-out wait in a drain
        // A link error can drop the CompDBIDResp, and nothing else would end
        // the drain when its timeout is off.
        if (sh.drain && d.timeout_logged && (d.state == TRK_WRITE_BACK)) begin
          d.stranded = 1'b1;
        end

        if (ev.snoop && !q.wb_cancel) begin
          snoop_answer.result = SNOOP_SUPPLY_WB_SENT;
          d.wb_cancel = 1'b1;
          act_supply = 1'b1;
        end
      end

      // Write-back data to send
      // Loading the data request is the point that orders it against a
      // snoop. A snoop up to and including the load cycle takes the line and
      // the load carries the cancel, and a later snoop finds the line gone.
      TRK_WB_DATA: begin
        if (ev.wb_load && v.wb_current) begin
          d.wb_inflight = 1'b1;
        end
        if (ev.wb_accept) begin
          d.wb_inflight = 1'b0;
          d.state = TRK_DONE;
        end
        if (ev.snoop && !q.wb_cancel && !q.wb_inflight) begin
          snoop_answer.result = SNOOP_SUPPLY_WB_SENT;
          d.wb_cancel = 1'b1;
          act_supply = 1'b1;
        end
      end

      // Read data on its way to R
      TRK_READ_DATA: begin
        if (q.rd_done || ev.rd_done) begin
          d.state = TRK_DONE;
        end
      end

      // Escalated WritePtl
      TRK_WRITE_PTL: begin
        unique case (q.phase)
          PTL_WAIT_DBID: begin
            if (v.rsp_valid) begin
              if (v.rsp_opcode == RSP_COMP_DBID) begin
                rsp_used  = 1'b1;
                rsp_error = (v.rsp_err != RESP_OK);
                d.phase   = PTL_DATA;
              end else if (v.rsp_opcode == RSP_RETRY_ACK) begin
                rsp_used  = 1'b1;
                act_retry = 1'b1;
              end
            end else if (v.timeout) begin
              mark_request.valid = 1'b1;
              mark_request.kind = LATE_PTL_DBID;
              act_write_fail = 1'b1;
              act_fail_report = 1'b1;
              new_err = ERR_WRITE_TIMEOUT;
            end
          end
          PTL_DATA: begin
            if (ev.wb_load && v.wb_current) begin
              d.wb_inflight = 1'b1;
            end
            if (ev.wb_accept) begin
              d.wb_inflight = 1'b0;
              d.phase = PTL_WAIT_COMP;
            end
          end
          default: begin
            if (v.rsp_valid && (v.rsp_opcode == RSP_COMP)) begin
              rsp_used = 1'b1;
              d.state = TRK_DONE;
              act_done_report = 1'b1;
              done_error_new = grant_refused_of(1'b1, v.rsp_err);
              if (grant_refused_of(1'b1, v.rsp_err)) begin
                d.failed = 1'b1;
                new_err  = ERR_NDERR;
              end
            end else if (!v.rsp_valid && v.timeout) begin
              mark_request.valid = 1'b1;
              mark_request.kind = LATE_PTL_COMP;
              act_write_fail = 1'b1;
              act_fail_report = 1'b1;
              new_err = ERR_WRITE_TIMEOUT;
            end
          end
        endcase
      end

      // Evict outstanding
      // The first response ends the Evict. The home never refuses an Evict,
      // so any response other than Comp is reported as a protocol violation.
      // A Comp with an error only logs it, because the piece has failed.
      TRK_EVICT: begin
        if (v.rsp_valid) begin
          rsp_used  = 1'b1;
          rsp_error = (v.rsp_opcode != RSP_COMP);
          d.state   = TRK_DONE;
          if ((v.rsp_opcode == RSP_COMP) && grant_refused_of(1'b1, v.rsp_err)) begin
            new_err = ERR_NDERR;
          end
        end else if (v.timeout) begin
          d.timeout_logged = 1'b1;
          new_err = ERR_WB_TIMEOUT;
        end

        // Give up a timed-out wait in a drain
        if (sh.drain && d.timeout_logged && (d.state == TRK_EVICT)) begin
          d.stranded = 1'b1;
        end
      end

      // Mesh work done
      TRK_DONE: begin
        if (ev.free_grant) begin
          d.state = TRK_FREE;
          if (v.all_marked) begin
            d.parked = 1'b1;
          end else begin
            d.gen = v.next_gen;
          end
        end
      end

      default: ;
    endcase

    x.d = d;
    x.act_start = act_start;
    x.act_release = act_release;
    x.act_evict = act_evict;
    x.act_read_fail = act_read_fail;
    x.act_write_fail = act_write_fail;
    x.act_supply = act_supply;
    x.act_fail_report = act_fail_report;
    x.act_retry = act_retry;
    x.act_grant = act_grant;
    x.act_done_report = act_done_report;
    x.done_error_new = done_error_new;
    x.act_rdrep = act_rdrep;
    x.grant_error = grant_error;
    x.rsp_used = rsp_used;
    x.rsp_error = rsp_error;
    x.dat_used = dat_used;
    x.new_err = new_err;
    x.mark_request = mark_request;
    x.snoop_answer = snoop_answer;
    x.dat_answer = dat_answer;
    return x;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
