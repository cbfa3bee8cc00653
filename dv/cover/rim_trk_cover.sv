// Tracker cover points

// The cover module reads only the state and kind of each tracker.
/* verilator lint_off UNUSEDSIGNAL */
module rim_trk_cover
  import rim_pkg::*;
  import rim_trk_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input entry_event_t event_in    [NumTrackers],
    input trk_vec_t     snoop_hit_in,
    input entry_t       entry_out   [NumTrackers]
);

  localparam int unsigned NumStates = 16;

  typedef logic [NumStates-1:0] state_vec_t;

  trk_state_e                 state_q         [NumTrackers];
  state_vec_t                 state_seen;
  state_vec_t [NumStates-1:0] move_seen;
  state_vec_t                 snoop_seen;
  logic                       escalate_write;
  logic                       escalate_atomic;

  // Previous state of every tracker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumTrackers; i++) begin
        state_q[i] <= TRK_FREE;
      end
    end else begin
      for (int i = 0; i < NumTrackers; i++) begin
        state_q[i] <= entry_out[i].state;
      end
    end
  end

  // Gather this cycle's states, moves, snoops and escalations
  always_comb begin
    state_seen = '0;
    move_seen = '0;
    snoop_seen = '0;
    escalate_write = 1'b0;
    escalate_atomic = 1'b0;
    for (int i = 0; i < NumTrackers; i++) begin
      state_seen[entry_out[i].state] = 1'b1;
      if (state_q[i] != entry_out[i].state) begin
        move_seen[state_q[i]][entry_out[i].state] = 1'b1;
      end
      if (snoop_hit_in[i]) begin
        snoop_seen[entry_out[i].state] = 1'b1;
      end
      if (event_in[i].escalate) begin
        escalate_atomic |= (entry_out[i].kind == KIND_ATOMIC);
        escalate_write |= (entry_out[i].kind == KIND_WRITE_FULL) ||
            (entry_out[i].kind == KIND_WRITE_PARTIAL);
      end
    end
  end

  // Every state
  state_free :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_FREE]);
  state_chained :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_CHAINED]);
  state_wait_order :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_WAIT_ORDER]);
  state_request :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_REQUEST]);
  state_wait_grant :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_WAIT_GRANT]);
  state_retry_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_RETRY_WAIT]);
  state_fill :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_FILL]);
  state_owned :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_OWNED]);
  state_atomic :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_ATOMIC]);
  state_committed :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_COMMITTED]);
  state_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_WRITE_BACK]);
  state_wb_data :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_WB_DATA]);
  state_read_data :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_READ_DATA]);
  state_write_ptl :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_WRITE_PTL]);
  state_evict :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_EVICT]);
  state_done :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[TRK_DONE]);

  // Every transition of the tracker state machine
  // A refused request is sent again straight from TRK_RETRY_WAIT, and an Evict
  // leaves from TRK_REQUEST. The home never refuses an Evict or a
  // WriteBackFull, so neither TRK_EVICT nor TRK_WRITE_BACK moves to
  // TRK_RETRY_WAIT.
  move_free_to_chained :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_FREE][TRK_CHAINED]);
  move_free_to_wait_order :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_FREE][TRK_WAIT_ORDER]);
  move_free_to_request :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_FREE][TRK_REQUEST]);
  move_chained_to_wait_order :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_CHAINED][TRK_WAIT_ORDER]);
  move_chained_to_request :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_CHAINED][TRK_REQUEST]);
  move_wait_order_to_request :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_WAIT_ORDER][TRK_REQUEST]);
  move_wait_order_to_done :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_WAIT_ORDER][TRK_DONE]);
  move_wait_order_to_read_data :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_WAIT_ORDER][TRK_READ_DATA]);
  move_request_to_wait_grant :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_REQUEST][TRK_WAIT_GRANT]);
  move_request_to_write_ptl :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_REQUEST][TRK_WRITE_PTL]);
  move_request_to_evict :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_REQUEST][TRK_EVICT]);
  move_request_to_wait_order :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_REQUEST][TRK_WAIT_ORDER]);
  move_request_to_done :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_REQUEST][TRK_DONE]);
  move_request_to_read_data :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_REQUEST][TRK_READ_DATA]);
  move_wait_grant_to_owned :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_WAIT_GRANT][TRK_OWNED]);
  move_wait_grant_to_fill :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_WAIT_GRANT][TRK_FILL]);
  move_wait_grant_to_read_data :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_WAIT_GRANT][TRK_READ_DATA]);
  move_wait_grant_to_retry_wait :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_WAIT_GRANT][TRK_RETRY_WAIT]);
  move_wait_grant_to_done :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_WAIT_GRANT][TRK_DONE]);
  move_wait_grant_to_request :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_WAIT_GRANT][TRK_REQUEST]);
  move_retry_wait_to_wait_grant :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_RETRY_WAIT][TRK_WAIT_GRANT]);
  move_retry_wait_to_write_ptl :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_RETRY_WAIT][TRK_WRITE_PTL]);
  move_retry_wait_to_done :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_RETRY_WAIT][TRK_DONE]);
  move_fill_to_owned :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_FILL][TRK_OWNED]);
  move_fill_to_atomic :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_FILL][TRK_ATOMIC]);
  move_owned_to_committed :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_OWNED][TRK_COMMITTED]);
  move_owned_to_atomic :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_OWNED][TRK_ATOMIC]);
  move_owned_to_request :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_OWNED][TRK_REQUEST]);
  move_atomic_to_committed :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_ATOMIC][TRK_COMMITTED]);
  move_atomic_to_request :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_ATOMIC][TRK_REQUEST]);
  move_committed_to_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_COMMITTED][TRK_WRITE_BACK]);
  move_committed_to_done :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_COMMITTED][TRK_DONE]);
  move_write_back_to_wb_data :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_WRITE_BACK][TRK_WB_DATA]);
  move_wb_data_to_done :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_WB_DATA][TRK_DONE]);
  move_read_data_to_done :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_READ_DATA][TRK_DONE]);
  move_write_ptl_to_done :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_WRITE_PTL][TRK_DONE]);
  move_write_ptl_to_retry_wait :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_WRITE_PTL][TRK_RETRY_WAIT]);
  move_evict_to_done :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_EVICT][TRK_DONE]);
  move_done_to_free :
  cover property (@(posedge clk) disable iff (!rst_n) move_seen[TRK_DONE][TRK_FREE]);

  // A snoop meeting each state that holds a line address
  snoop_in_wait_order :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_seen[TRK_WAIT_ORDER]);
  snoop_in_request :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_seen[TRK_REQUEST]);
  snoop_in_wait_grant :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_seen[TRK_WAIT_GRANT]);
  snoop_in_retry_wait :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_seen[TRK_RETRY_WAIT]);
  snoop_in_fill :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_seen[TRK_FILL]);
  snoop_in_owned :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_seen[TRK_OWNED]);
  snoop_in_atomic :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_seen[TRK_ATOMIC]);
  snoop_in_committed :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_seen[TRK_COMMITTED]);
  snoop_in_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_seen[TRK_WRITE_BACK]);
  snoop_in_wb_data :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_seen[TRK_WB_DATA]);
  snoop_in_read_data :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_seen[TRK_READ_DATA]);
  snoop_in_write_ptl :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_seen[TRK_WRITE_PTL]);
  snoop_in_evict :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_seen[TRK_EVICT]);
  snoop_in_done :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_seen[TRK_DONE]);

  // Escalation
  escalate_of_write :
  cover property (@(posedge clk) disable iff (!rst_n) escalate_write);
  escalate_of_atomic :
  cover property (@(posedge clk) disable iff (!rst_n) escalate_atomic);

  // A committed line stranded in its write-back
  logic stranded_write_back;

  always_comb begin
    stranded_write_back = 1'b0;
    for (int i = 0; i < NumTrackers; i++) begin
      stranded_write_back |= (entry_out[i].state == TRK_WRITE_BACK) && entry_out[i].stranded;
    end
  end

  stranded_line :
  cover property (@(posedge clk) disable iff (!rst_n) stranded_write_back);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind rim_trk_array rim_trk_cover u_rim_trk_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .event_in    (event_in),
    .snoop_hit_in(snoop_hit_in),
    .entry_out   (entry_out)
);
