// Ordering unit testbench classes

package tb_rim_order_pkg;

  import rim_pkg::*;
  import rim_common_tb_pkg::*;

  localparam int unsigned MaxIds = 1 << IdWidth;

  // Inputs driven into the unit for one cycle
  typedef struct {
    logic         burst_valid;
    wr_burst_t    burst;
    logic         wlast_valid;
    wr_burst_id_t wlast_id;
    logic         alloc_valid;
    alloc_t       alloc;
    trk_vec_t     commit_ready;
    trk_vec_t     start_ready;
    trk_event_t   done;
    trk_event_t   fail;
    logic         bready;
    stream_vec_t  fence_clear;
    stream_vec_t  fence_set;
    logic         link_reset;
  } order_drive_t;

  // Outputs seen in one cycle
  typedef struct {
    logic               burst_ready;
    wr_burst_id_t       burst_id;
    logic               alloc_released;
    order_grant_t [1:0] grant;
    trk_vec_t           unlisted_pulse;
    stream_vec_t        busy;
    logic               bvalid;
    axi_id_t            bid;
    logic [1:0]         bresp;
    stream_vec_t        fenced;
  } order_sample_t;

  // One piece as the tracker model will play it
  class order_piece;
    piece_kind_e  kind;
    order_class_e order_class;
    stream_t      stream;
    axi_id_t      id;
    int           ready_delay;
    bit           hold;
    bit           escalate;
    int           fail_delay;
    int           done_delay;
    bit           done_error;
    bit           read_fail;
    int           losses;
    int           transfer_number;

    function new(piece_kind_e kind, order_class_e order_class, stream_t stream, axi_id_t id);
      this.kind = kind;
      this.order_class = order_class;
      this.stream = stream;
      this.id = id;
      ready_delay = 4;
      hold = 1'b0;
      escalate = 1'b0;
      fail_delay = -1;
      done_delay = 3;
      done_error = 1'b0;
      read_fail = 1'b0;
      losses = 0;
      transfer_number = 0;
    endfunction
  endclass

  // One AW or AR in acceptance order
  class order_transfer;
    bit           is_write;
    axi_id_t      id;
    stream_t      stream;
    bit           error;
    bit           opened;
    wr_burst_id_t record;
    int           number;
    order_piece   pieces     [$];
    int           next_piece;

    function new(bit is_write, stream_t stream, axi_id_t id);
      this.is_write = is_write;
      this.stream = stream;
      this.id = id;
      error = 1'b0;
      opened = 1'b0;
      record = '0;
      number = 0;
      next_piece = 0;
    endfunction
  endclass

  // Reference model entry
  class model_entry;
    trk_idx_t     idx;
    int           arrival;
    stream_t      stream;
    axi_id_t      id;
    piece_kind_e  kind;
    order_class_e order_class;
    int           record_key;
    bit           listed;
    bit           pulsed;
    bit           resolved;
    bit           failed;
    bit           permitted;
  endclass

  // Reference model burst record
  class model_record;
    int      key;
    axi_id_t id;
    int      pieces;
    int      allocated;
    int      resolved;
    bit      failed;
    bit      error;
    bit      reset_hit;
    bit      reset_maybe;
    bit      answered;
    bit      wlast_due;
    int      transfer_number;
    int      response;
  endclass

  // Ordering rules
  // The model judges every grant, pulse, busy flag, fence flag and B response
  // against the rules of the specification. It accepts any choice among the
  // entries that the rules allow at that moment.
  class order_model;
    model_entry  entries              [   NumTrackers];
    model_entry  stream_queue         [    NumStreams] [$];
    model_record record_of            [NumWriteBursts];
    model_record id_queue             [        MaxIds] [$];
    model_record pending_records[int];
    int          failure_cycle        [    NumStreams] [$];
    int          failure_arrival      [    NumStreams] [$];
    int          clear_cycle          [    NumStreams] [$];
    int          arrival_count;
    int          record_count;
    int          grant_count          [             4];
    int          b_count;
    int          b_error_count;
    int          pulse_count;

    function new();
      arrival_count = 0;
      record_count = 0;
      b_count = 0;
      b_error_count = 0;
      pulse_count = 0;
      foreach (grant_count[kind]) grant_count[kind] = 0;
    endfunction

    // Stream fence as seen by software
    function bit fenced(stream_t stream, int now);
      for (int f = 0; f < failure_cycle[stream].size(); f++) begin
        bit cleared;
        if (failure_cycle[stream][f] > now - 1) continue;
        cleared = 1'b0;
        foreach (clear_cycle[stream][c]) begin
          if ((clear_cycle[stream][c] > failure_cycle[stream][f]) &&
              (clear_cycle[stream][c] <= now - 1)) begin
            cleared = 1'b1;
          end
        end
        if (!cleared) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Entry behind a failure that is still fenced
    function bit marked(model_entry entry, int now);
      if (entry.kind != KIND_READ && entry.order_class == ORDER_RELAXED) return 1'b0;
      for (int f = 0; f < failure_cycle[entry.stream].size(); f++) begin
        bit cleared;
        if (failure_arrival[entry.stream][f] >= entry.arrival) continue;
        if (failure_cycle[entry.stream][f] > now - 2) continue;
        cleared = 1'b0;
        foreach (clear_cycle[entry.stream][c]) begin
          if ((clear_cycle[entry.stream][c] >= failure_cycle[entry.stream][f] + 1) &&
              (clear_cycle[entry.stream][c] <= now - 1)) begin
            cleared = 1'b1;
          end
        end
        if (!cleared) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Entry behind a failure of the previous cycle
    function bit fence_pending(model_entry entry, int now);
      if (entry.kind != KIND_READ && entry.order_class == ORDER_RELAXED) return 1'b0;
      for (int f = 0; f < failure_cycle[entry.stream].size(); f++) begin
        if ((failure_arrival[entry.stream][f] < entry.arrival) &&
            (failure_cycle[entry.stream][f] == now - 1)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Every earlier entry of the stream, or of the pair, is resolved
    function bit earlier_resolved(model_entry entry, bit pair_only);
      foreach (stream_queue[entry.stream][position]) begin
        model_entry other;
        other = stream_queue[entry.stream][position];
        if (other == entry) return 1'b1;
        if (other.resolved) continue;
        if (pair_only && ((other.kind == KIND_READ) || (other.id != entry.id))) continue;
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void open_record(wr_burst_id_t record, axi_id_t id, int pieces, bit error,
                              int transfer_number);
      model_record item;
      // A record leaves the table when its B is loaded, which can be before
      // the B handshake, so an earlier use must be complete.
      if (record_of[record] != null) begin
        model_record earlier;
        earlier = record_of[record];
        rim_check::check(
            earlier.reset_hit || earlier.reset_maybe ||
                         ((earlier.allocated == earlier.pieces) &&
                          (earlier.resolved == earlier.pieces)),
            $sformatf("record %0d offered while still waiting for pieces", record));
      end
      item = new();
      item.key = record_count++;
      item.id = id;
      item.wlast_due = 1'b1;
      item.pieces = pieces;
      item.allocated = 0;
      item.resolved = 0;
      item.failed = 1'b0;
      item.error = error;
      item.reset_hit = 1'b0;
      item.reset_maybe = 1'b0;
      item.answered = 1'b0;
      item.transfer_number = transfer_number;
      item.response = -1;
      record_of[record] = item;
      id_queue[id].push_back(item);
      pending_records[item.key] = item;
    endfunction

    function void alloc(trk_idx_t idx, order_piece piece, wr_burst_id_t record, bit released,
                        int now);
      model_entry entry;
      rim_check::check(entries[idx] == null, $sformatf("tracker %0d allocated twice", idx));
      entry = new();
      entry.idx = idx;
      entry.arrival = arrival_count++;
      entry.stream = piece.stream;
      entry.id = piece.id;
      entry.kind = piece.kind;
      entry.order_class = piece.order_class;
      entry.record_key = -1;
      entry.listed = !((piece.kind == KIND_READ) && released);
      entry.pulsed = 1'b0;
      entry.resolved = 1'b0;
      entry.failed = 1'b0;
      entry.permitted = 1'b0;
      if (piece.kind != KIND_READ) begin
        rim_check::check(record_of[record] != null, $sformatf(
                         "piece allocated to closed record %0d", record));
        if (record_of[record] != null) begin
          entry.record_key = record_of[record].key;
          record_of[record].allocated++;
        end
      end
      if (released) begin
        // A read is released at allocation only behind resolved entries
        rim_check::check(!fenced(piece.stream, now), $sformatf(
                         "read %0d released at allocation on fenced stream %0d", idx, piece.stream
                         ));
        foreach (stream_queue[piece.stream][position]) begin
          rim_check::check(stream_queue[piece.stream][position].resolved, $sformatf(
                           "read %0d released past unresolved tracker %0d",
                           idx,
                           stream_queue[piece.stream][position].idx
                           ));
        end
        entry.resolved  = 1'b1;
        entry.permitted = 1'b1;
      end
      entries[idx] = entry;
      if (entry.listed) begin
        stream_queue[piece.stream].push_back(entry);
      end
    endfunction

    function model_record record_for(model_entry entry);
      if (pending_records.exists(entry.record_key)) return pending_records[entry.record_key];
      return null;
    endfunction

    function void resolve(model_entry entry, bit failed);
      model_record item;
      if (entry.resolved) return;
      entry.resolved = 1'b1;
      entry.failed   = failed;
      if (entry.kind == KIND_READ) return;
      item = record_for(entry);
      if (item != null) begin
        item.resolved++;
        item.failed |= failed;
      end
    endfunction

    function void grant(order_grant_t grant, int now);
      model_entry entry;
      bit         allowed;
      bit         relaxed;
      entry = entries[grant.idx];
      if (entry == null) begin
        rim_check::check(1'b0, $sformatf("grant to free tracker %0d", grant.idx));
        return;
      end
      grant_count[grant.kind]++;
      rim_check::check(
          entry.listed && !entry.pulsed && !entry.resolved && !entry.permitted, $sformatf(
          "grant %s to tracker %0d that is not waiting", grant.kind.name(), grant.idx));
      relaxed = (entry.kind != KIND_READ) && (entry.order_class == ORDER_RELAXED);

      // Permission point
      if (relaxed) begin
        allowed = 1'b1;
      end else if ((entry.kind != KIND_READ) && (entry.order_class == ORDER_ID_ORDERED)) begin
        allowed = earlier_resolved(entry, 1'b1);
      end else begin
        allowed = earlier_resolved(entry, 1'b0);
      end
      rim_check::check(allowed, $sformatf(
                       "%s to tracker %0d (stream %0d) before its turn",
                       grant.kind.name(),
                       grant.idx,
                       entry.stream
                       ));

      // Fence
      if (relaxed) begin
        rim_check::check(grant.kind != GRANT_FAIL, $sformatf(
                         "relaxed tracker %0d failed by a fence", grant.idx));
      end else begin
        rim_check::check(!fence_pending(entry, now), $sformatf(
                         "tracker %0d granted while its fence was being set", grant.idx));
        if (grant.kind == GRANT_FAIL) begin
          rim_check::check(marked(entry, now), $sformatf(
                           "tracker %0d failed without a fence ahead of it", grant.idx));
        end else begin
          rim_check::check(!marked(entry, now), $sformatf(
                           "tracker %0d granted %s behind a fence", grant.idx, grant.kind.name()));
        end
      end

      // Kind of grant
      unique case (grant.kind)
        GRANT_READ_RELEASE: begin
          rim_check::check(entry.kind == KIND_READ, $sformatf(
                           "read release to write tracker %0d", grant.idx));
          entry.permitted = 1'b1;
          resolve(entry, 1'b0);
        end
        GRANT_COMMIT: begin
          rim_check::check(entry.kind != KIND_READ, $sformatf(
                           "commit to read tracker %0d", grant.idx));
          entry.permitted = 1'b1;
          resolve(entry, 1'b0);
        end
        GRANT_START: begin
          rim_check::check(entry.kind != KIND_READ, $sformatf("start to read tracker %0d", grant.idx
                           ));
          entry.permitted = 1'b1;
        end
        default: begin
          entry.permitted = 1'b1;
          resolve(entry, 1'b1);
        end
      endcase
    endfunction

    function void add_failure(model_entry entry, int now);
      failure_cycle[entry.stream].push_back(now);
      failure_arrival[entry.stream].push_back(entry.arrival);
    endfunction

    function void done(trk_event_t report, int now);
      model_entry entry;
      entry = entries[report.idx];
      if (entry == null) begin
        rim_check::check(1'b0, $sformatf("done report for free tracker %0d", report.idx));
        return;
      end
      rim_check::check(entry.permitted && !entry.resolved, $sformatf(
                       "done report for tracker %0d that was not started", report.idx));
      resolve(entry, report.error);
      if (report.error) add_failure(entry, now);
    endfunction

    function void fail(trk_event_t report, int now);
      model_entry entry;
      entry = entries[report.idx];
      if (entry == null) begin
        rim_check::check(1'b0, $sformatf("fail report for free tracker %0d", report.idx));
        return;
      end
      resolve(entry, 1'b1);
      add_failure(entry, now);
    endfunction

    function void clear(stream_t stream, int now);
      clear_cycle[stream].push_back(now);
    endfunction

    // A lost line fences its stream for every entry that joins later
    function void fence_set(stream_t stream, int now);
      failure_cycle[stream].push_back(now);
      failure_arrival[stream].push_back(arrival_count - 1);
    endfunction

    // An entry leaves both lists only when it and everything before it is resolved
    function void unlisted(trk_idx_t idx);
      model_entry entry;
      entry = entries[idx];
      pulse_count++;
      if (entry == null) begin
        rim_check::check(1'b0, $sformatf("unlisted pulse for free tracker %0d", idx));
        return;
      end
      rim_check::check(entry.listed && !entry.pulsed, $sformatf(
                       "unlisted pulse for tracker %0d that is not listed", idx));
      rim_check::check(entry.resolved, $sformatf("unlisted pulse for unresolved tracker %0d", idx));
      rim_check::check(earlier_resolved(entry, 1'b0), $sformatf(
                       "tracker %0d left its stream list before earlier entries", idx));
      entry.pulsed = 1'b1;
      foreach (stream_queue[entry.stream][position]) begin
        if (stream_queue[entry.stream][position] == entry) begin
          stream_queue[entry.stream].delete(position);
          break;
        end
      end
    endfunction

    function void release_tracker(trk_idx_t idx);
      entries[idx] = null;
    endfunction

    // B in per-AWID order, once every piece is resolved
    function void b_response(axi_id_t id, logic [1:0] response);
      model_record item;
      bit          expect_error;
      b_count++;
      if (response == AXI_RESP_SLVERR) b_error_count++;
      if (id_queue[id].size() == 0) begin
        rim_check::check(1'b0, $sformatf("B with BID %0d and no open burst", id));
        return;
      end
      item = id_queue[id].pop_front();
      rim_check::check(!item.wlast_due, $sformatf(
                       "B for BID %0d before the last W beat of its burst", id));
      rim_check::check(
          item.reset_hit || ((item.allocated == item.pieces) && (item.resolved == item.pieces)),
          $sformatf("B for BID %0d with %0d of %0d pieces resolved", id, item.resolved, item.pieces
          ));
      expect_error = item.error || item.failed || item.reset_hit;
      // A burst that was complete at a link reset may already sit in the B
      // register with its own response, or be answered SLVERR.
      if (item.reset_maybe && (response == AXI_RESP_SLVERR)) expect_error = 1'b1;
      rim_check::check(response == (expect_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY), $sformatf(
                       "BID %0d BRESP %0d, expected %0d",
                       id,
                       response,
                       expect_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY
                       ));
      item.answered = 1'b1;
      item.response = int'(response);
      pending_records.delete(item.key);
      for (int record = 0; record < NumWriteBursts; record++) begin
        if (record_of[record] == item) record_of[record] = null;
      end
    endfunction

    // Link reset empties every list and answers every open burst
    // It fails every unresolved write and atomic, so their streams are
    // fenced, and every entry that joins later is behind that failure.
    function void link_reset(int now);
      foreach (entries[idx]) begin
        if ((entries[idx] != null) && entries[idx].listed && !entries[idx].resolved &&
            (entries[idx].kind != KIND_READ)) begin
          failure_cycle[entries[idx].stream].push_back(now);
          failure_arrival[entries[idx].stream].push_back(arrival_count - 1);
        end
      end
      foreach (entries[idx]) entries[idx] = null;
      foreach (stream_queue[stream]) stream_queue[stream].delete();
      foreach (pending_records[key]) begin
        model_record item;
        item = pending_records[key];
        if ((item.allocated == item.pieces) && (item.resolved == item.pieces)) begin
          item.reset_maybe = 1'b1;
        end else begin
          item.reset_hit = 1'b1;
        end
      end
    endfunction

    // Last W beat of a burst
    function void wlast(wr_burst_id_t record);
      if (record_of[record] == null) begin
        rim_check::check(1'b0, $sformatf("last W beat of record %0d, which is not open", record));
        return;
      end
      rim_check::check(record_of[record].wlast_due, $sformatf(
                       "second last W beat of record %0d", record));
      record_of[record].wlast_due = 1'b0;
    endfunction

    // Busy flags
    // A stream with an unresolved listed entry allocated before this cycle,
    // or with a fence, is busy.
    function void check_flags(order_sample_t sample, int now, int alloc_cycle[NumTrackers]);
      for (int stream = 0; stream < NumStreams; stream++) begin
        bit should_fence;
        should_fence = fenced(stream_t'(stream), now);
        rim_check::check(
            sample.fenced[stream] == should_fence, $sformatf(
            "stream %0d fence flag %0d, expected %0d", stream, sample.fenced[stream], should_fence
            ));
        if (should_fence) begin
          rim_check::check(sample.busy[stream], $sformatf("fenced stream %0d not busy", stream));
        end
        foreach (stream_queue[stream][position]) begin
          model_entry entry;
          entry = stream_queue[stream][position];
          if (!entry.resolved && (alloc_cycle[entry.idx] < now)) begin
            rim_check::check(sample.busy[stream], $sformatf(
                             "stream %0d not busy with tracker %0d listed", stream, entry.idx));
            break;
          end
        end
      end
    endfunction

    function bit records_answered();
      return pending_records.size() == 0;
    endfunction

    function bit lists_empty();
      foreach (stream_queue[stream]) begin
        if (stream_queue[stream].size() != 0) return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

  // Tracker model states
  typedef enum int {
    TRACK_FREE,
    TRACK_WAIT,
    TRACK_READY,
    TRACK_STARTED,
    TRACK_READ_WAIT,
    TRACK_READ_ACTIVE,
    TRACK_DONE
  } track_state_e;

  // Test bench environment
  // It plays intake and rim_trk around the unit: it opens burst records,
  // allocates pieces in acceptance order, raises and drops readiness, answers
  // grants, reports done and fail events and frees trackers after their
  // unlisted pulse.
  class order_env;
    rim_random     random;
    order_model    model;
    order_drive_t  drive;
    order_drive_t  applied;
    order_drive_t  applied_before;
    order_transfer transfers         [          $];
    int            transfer_count;
    int            now;

    // Tracker model
    track_state_e  state             [NumTrackers];
    order_piece    piece_of          [NumTrackers];
    int            timer             [NumTrackers];
    int            fail_timer        [NumTrackers];
    int            free_timer        [NumTrackers];
    int            alloc_cycle       [NumTrackers];
    bit            listed            [NumTrackers];
    bit            pulsed            [NumTrackers];
    bit            report_pending    [NumTrackers];
    bit            failed_by_report  [NumTrackers];
    int            losses_left       [NumTrackers];
    bit            leaving           [NumTrackers];
    bit            leave_fails       [NumTrackers];
    trk_idx_t      free_list         [          $];
    trk_event_t    done_queue        [          $];
    trk_event_t    fail_queue        [          $];

    // Last W beats still to report, and those held back after a link reset
    wr_burst_id_t  wlast_queue       [          $];
    wr_burst_id_t  wlast_held        [          $];
    int            wlast_hold_until;
    int            held_wlast_count;

    // Knobs
    int            bready_percent;
    int            loss_percent;
    int            free_delay_max;
    int            clear_after;
    int            clear_all_percent;
    int            tracker_limit;
    bit            reset_request;
    bit            clear_request;
    stream_vec_t   fence_set_request;
    bit            auto_clear;

    // Fence clears
    int            fenced_since      [ NumStreams];

    // Measurements
    // ready_since holds the first cycle of a tracker's current ready level,
    // and the delays run from it to the grant and from the grant to the
    // unlisted pulse.
    int            commit_cycle      [ NumStreams] [$];
    int            ready_since       [NumTrackers];
    int            grant_cycle       [NumTrackers];
    grant_kind_e   grant_kind        [NumTrackers];
    int            grant_delay       [          4] [$];
    int            pulse_delay       [          4] [$];
    int            last_progress;
    int            active_trackers;

    function new(int unsigned seed);
      random = new(64'(seed));
      model = new();
      drive = '{default: '0};
      applied = '{default: '0};
      applied_before = '{default: '0};
      transfer_count = 0;
      now = 0;
      bready_percent = 100;
      loss_percent = 0;
      free_delay_max = 2;
      clear_after = 100;
      clear_all_percent = 0;
      tracker_limit = NumTrackers;
      reset_request = 1'b0;
      clear_request = 1'b0;
      fence_set_request = '0;
      auto_clear = 1'b1;
      last_progress = 0;
      active_trackers = 0;
      wlast_hold_until = 0;
      held_wlast_count = 0;
      foreach (state[idx]) begin
        state[idx] = TRACK_FREE;
        piece_of[idx] = null;
        listed[idx] = 1'b0;
        pulsed[idx] = 1'b0;
        report_pending[idx] = 1'b0;
        failed_by_report[idx] = 1'b0;
        leaving[idx] = 1'b0;
        leave_fails[idx] = 1'b0;
        ready_since[idx] = -1;
        grant_cycle[idx] = -1;
        free_list.push_back(trk_idx_t'(idx));
      end
      foreach (fenced_since[stream]) fenced_since[stream] = -1;
    endfunction

    // Queue a write burst or an atomic
    function order_transfer add_write(stream_t stream, axi_id_t id, order_class_e order_class,
                                      int pieces, piece_kind_e kind = KIND_WRITE_FULL);
      order_transfer transfer;
      transfer = new(1'b1, stream, id);
      transfer.number = transfer_count++;
      for (int number = 0; number < pieces; number++) begin
        order_piece piece;
        piece = new(kind, order_class, stream, id);
        piece.transfer_number = transfer.number;
        transfer.pieces.push_back(piece);
      end
      transfers.push_back(transfer);
      return transfer;
    endfunction

    // Queue a burst answered with SLVERR by intake
    function order_transfer add_error_write(stream_t stream, axi_id_t id);
      order_transfer transfer;
      transfer = new(1'b1, stream, id);
      transfer.number = transfer_count++;
      transfer.error = 1'b1;
      transfers.push_back(transfer);
      return transfer;
    endfunction

    // Queue a read burst
    function order_transfer add_read(stream_t stream, axi_id_t id, int pieces);
      order_transfer transfer;
      transfer = new(1'b0, stream, id);
      transfer.number = transfer_count++;
      for (int number = 0; number < pieces; number++) begin
        order_piece piece;
        piece = new(KIND_READ, ORDER_ORDERED, stream, id);
        piece.transfer_number = transfer.number;
        transfer.pieces.push_back(piece);
      end
      transfers.push_back(transfer);
      return transfer;
    endfunction

    // Oldest write transfer without a record
    function int first_unopened();
      foreach (transfers[position]) begin
        if (transfers[position].is_write && !transfers[position].opened) return position;
      end
      return -1;
    endfunction

    // Write bursts with a record whose pieces are not all allocated
    function int open_write_count();
      int count;
      count = 0;
      foreach (transfers[position]) begin
        if (transfers[position].is_write && transfers[position].opened) count++;
      end
      return count;
    endfunction

    // Let held pieces become ready
    function void release_holds();
      foreach (piece_of[idx]) begin
        if (piece_of[idx] != null) piece_of[idx].hold = 1'b0;
      end
      foreach (transfers[position]) begin
        foreach (transfers[position].pieces[number]) transfers[position].pieces[number].hold = 1'b0;
      end
    endfunction

    function bit idle();
      if (transfers.size() != 0) return 1'b0;
      if (done_queue.size() != 0 || fail_queue.size() != 0) return 1'b0;
      if (wlast_queue.size() != 0 || wlast_held.size() != 0) return 1'b0;
      foreach (state[idx]) begin
        if (state[idx] != TRACK_FREE) return 1'b0;
      end
      return model.records_answered() && !applied.alloc_valid && !applied.done.valid &&
          !applied.fail.valid;
    endfunction

    // Observe one cycle
    // A grant leaves rim_order one cycle after its pick, so the model judges
    // it against the state of the pick cycle, before the reports, fence sets
    // and clears of that cycle, which it takes here one cycle late.
    function void observe(order_sample_t sample);
      // Grants of the cycle before
      for (int slot = 0; slot < 2; slot++) begin
        if (sample.grant[slot].valid) begin
          model.grant(sample.grant[slot], now - 1);
          if (!applied.link_reset) take_grant(sample.grant[slot]);
          last_progress = now;
        end
      end

      // Reports and clears of the cycle before
      // A tracker stays allocated until the model has taken its report.
      if (applied_before.done.valid) begin
        model.done(applied_before.done, now - 1);
        report_pending[applied_before.done.idx] = 1'b0;
      end
      if (applied_before.fail.valid) begin
        model.fail(applied_before.fail, now - 1);
        report_pending[applied_before.fail.idx] = 1'b0;
      end
      for (int stream = 0; stream < NumStreams; stream++) begin
        if (applied_before.fence_set[stream]) model.fence_set(stream_t'(stream), now - 1);
        if (applied_before.fence_clear[stream]) model.clear(stream_t'(stream), now - 1);
      end

      // Pulses come a cycle after the grant that popped their entry
      for (int idx = 0; idx < NumTrackers; idx++) begin
        if (sample.unlisted_pulse[idx]) begin
          model.unlisted(trk_idx_t'(idx));
          pulsed[idx] = 1'b1;
          if (grant_cycle[idx] >= 0) pulse_delay[grant_kind[idx]].push_back(now - grant_cycle[idx]);
        end
      end

      // Link reset before the record handshake, so a record opened in the
      // same cycle is a new one
      if (applied.link_reset) begin
        model.link_reset(now);
        foreach (state[idx]) begin
          if (state[idx] != TRACK_FREE) begin
            state[idx] = TRACK_FREE;
            piece_of[idx] = null;
            free_list.push_back(trk_idx_t'(idx));
          end
          report_pending[idx] = 1'b0;
          leaving[idx] = 1'b0;
          ready_since[idx] = -1;
          grant_cycle[idx] = -1;
        end
        done_queue.delete();
        fail_queue.delete();
        active_trackers = 0;
        // Pieces of bursts accepted before the reset are never allocated
        // The last W beats of those bursts are held back for a while, and
        // their B must wait for them.
        for (int position = transfers.size() - 1; position >= 0; position--) begin
          if (transfers[position].opened ||
              (!transfers[position].is_write && (transfers[position].next_piece != 0))) begin
            if (transfers[position].opened) begin
              wlast_held.push_front(transfers[position].record);
            end
            transfers.delete(position);
          end
        end
        wlast_hold_until = now + 200;
        last_progress = now;
      end

      // Record handshake
      if (applied.burst_valid && sample.burst_ready) begin
        int position;
        position = first_unopened();
        if (position >= 0) begin
          transfers[position].opened = 1'b1;
          transfers[position].record = sample.burst_id;
          model.open_record(sample.burst_id, transfers[position].id,
                            transfers[position].pieces.size(), transfers[position].error,
                            transfers[position].number);
        end
        last_progress = now;
      end

      // Allocation
      if (applied.alloc_valid && !applied.link_reset) begin
        trk_idx_t   idx;
        order_piece piece;
        idx   = applied.alloc.idx;
        piece = piece_of[idx];
        model.alloc(idx, piece, applied.alloc.wr_burst, sample.alloc_released, now);
        alloc_cycle[idx] = now;
        listed[idx] = !((piece.kind == KIND_READ) && sample.alloc_released);
        if (piece.kind == KIND_READ) begin
          state[idx] = sample.alloc_released ? TRACK_READ_ACTIVE : TRACK_READ_WAIT;
          timer[idx] = 2 + random.below(6);
        end
        last_progress = now;
      end

      // Flags use the state after the grants picked in the cycle before
      model.check_flags(sample, now, alloc_cycle);

      // B
      if (applied.wlast_valid) model.wlast(applied.wlast_id);
      if (sample.bvalid && applied.bready) begin
        model.b_response(sample.bid, sample.bresp);
        last_progress = now;
      end

      for (int stream = 0; stream < NumStreams; stream++) begin
        if (!sample.fenced[stream]) begin
          fenced_since[stream] = -1;
        end else if (fenced_since[stream] < 0) begin
          fenced_since[stream] = now;
        end
      end
    endfunction

    // Tracker model reaction to a grant
    function void take_grant(order_grant_t grant);
      trk_idx_t   idx;
      order_piece piece;
      idx   = grant.idx;
      piece = piece_of[idx];
      if (piece == null) return;
      unique case (grant.kind)
        GRANT_COMMIT: begin
          rim_check::check((state[idx] == TRACK_READY) && applied_before.commit_ready[idx],
                           $sformatf(
                           "commit grant to tracker %0d in state %s, ready %0b before",
                           idx,
                           state[idx].name(),
                           applied_before.commit_ready[idx]
                           ));
          note_grant_delay(idx, grant.kind);
          leaving[idx] = 1'b0;
          state[idx] = TRACK_DONE;
          free_timer[idx] = random.below(free_delay_max + 1);
          commit_cycle[piece.stream].push_back(now);
        end
        GRANT_START: begin
          rim_check::check((state[idx] == TRACK_READY) && applied_before.start_ready[idx],
                           $sformatf(
                           "start grant to tracker %0d in state %s, ready %0b before",
                           idx,
                           state[idx].name(),
                           applied_before.start_ready[idx]
                           ));
          note_grant_delay(idx, grant.kind);
          leaving[idx] = 1'b0;
          state[idx]   = TRACK_STARTED;
          timer[idx]   = piece.done_delay;
        end
        GRANT_READ_RELEASE: begin
          rim_check::check(state[idx] == TRACK_READ_WAIT, $sformatf(
                           "read release to tracker %0d in state %s", idx, state[idx].name()));
          grant_cycle[idx] = now;
          grant_kind[idx] = grant.kind;
          state[idx] = TRACK_READ_ACTIVE;
          timer[idx] = 2 + random.below(6);
        end
        default: begin
          if ((state[idx] == TRACK_DONE) && failed_by_report[idx]) begin
            // The tracker has failed already and ignores the grant
          end else begin
            rim_check::check(
                (state[idx] == TRACK_WAIT) || (state[idx] == TRACK_READY) ||
                             (state[idx] == TRACK_READ_WAIT),
                $sformatf("fail grant to tracker %0d in state %s", idx, state[idx].name()));
            grant_cycle[idx] = now;
            grant_kind[idx] = grant.kind;
            leaving[idx] = 1'b0;
            state[idx] = TRACK_DONE;
            free_timer[idx] = random.below(free_delay_max + 1);
          end
        end
      endcase
    endfunction

    // Record how long a granted tracker was ready
    function void note_grant_delay(trk_idx_t idx, grant_kind_e kind);
      grant_cycle[idx] = now;
      grant_kind[idx]  = kind;
      if (ready_since[idx] >= 0) grant_delay[kind].push_back(now - ready_since[idx]);
    endfunction

    // Queue a fail report and stop the tracker
    function void report_fail(trk_idx_t idx);
      trk_event_t report;
      report.valid = 1'b1;
      report.idx   = idx;
      report.error = 1'b1;
      fail_queue.push_back(report);
      report_pending[idx] = 1'b1;
      failed_by_report[idx] = 1'b1;
      state[idx] = TRACK_DONE;
      free_timer[idx] = random.below(free_delay_max + 1);
    endfunction

    // Advance every tracker by one cycle
    function void advance_trackers();
      for (int idx = 0; idx < NumTrackers; idx++) begin
        order_piece piece;
        piece = piece_of[idx];
        if (state[idx] == TRACK_FREE) continue;

        // Leave the ready state one cycle after the ready level dropped
        // A grant picked in the last ready cycle arrives meanwhile and wins.
        if (leaving[idx]) begin
          leaving[idx] = 1'b0;
          if (state[idx] == TRACK_READY) begin
            if (leave_fails[idx]) begin
              report_fail(trk_idx_t'(idx));
              continue;
            end
            state[idx] = TRACK_WAIT;
            timer[idx] = 1 + random.below(20);
          end
          continue;
        end

        // Injected failure
        // A ready tracker lowers its ready level first, as rim_trk promises.
        if ((piece.kind != KIND_READ) && (fail_timer[idx] >= 0)) begin
          if (fail_timer[idx] == 0) begin
            fail_timer[idx] = -1;
            if (state[idx] == TRACK_READY) begin
              leaving[idx] = 1'b1;
              leave_fails[idx] = 1'b1;
              continue;
            end else if ((state[idx] == TRACK_WAIT) || (state[idx] == TRACK_STARTED)) begin
              report_fail(trk_idx_t'(idx));
              continue;
            end
          end else begin
            fail_timer[idx]--;
          end
        end

        unique case (state[idx])
          TRACK_WAIT: begin
            if (!piece.hold) begin
              if (timer[idx] > 0) begin
                timer[idx]--;
              end else begin
                state[idx] = TRACK_READY;
              end
            end
          end
          TRACK_READY: begin
            if ((losses_left[idx] > 0) && random.chance(loss_percent)) begin
              losses_left[idx]--;
              leaving[idx] = 1'b1;
              leave_fails[idx] = 1'b0;
            end
          end
          TRACK_STARTED: begin
            if (timer[idx] > 0) begin
              timer[idx]--;
            end else begin
              trk_event_t report;
              report.valid = 1'b1;
              report.idx   = trk_idx_t'(idx);
              report.error = piece.done_error;
              done_queue.push_back(report);
              report_pending[idx] = 1'b1;
              state[idx] = TRACK_DONE;
              free_timer[idx] = random.below(free_delay_max + 1);
            end
          end
          TRACK_READ_ACTIVE: begin
            if (timer[idx] > 0) begin
              timer[idx]--;
            end else if (piece.read_fail) begin
              piece.read_fail = 1'b0;
              report_fail(trk_idx_t'(idx));
            end else begin
              state[idx] = TRACK_DONE;
              free_timer[idx] = random.below(free_delay_max + 1);
            end
          end
          TRACK_DONE: begin
            if ((pulsed[idx] || !listed[idx]) && !report_pending[idx]) begin
              if (free_timer[idx] > 0) begin
                free_timer[idx]--;
              end else begin
                state[idx] = TRACK_FREE;
                piece_of[idx] = null;
                model.release_tracker(trk_idx_t'(idx));
                free_list.push_back(trk_idx_t'(idx));
                active_trackers--;
              end
            end
          end
          default: ;
        endcase
      end
    endfunction

    // Choose the inputs of the next cycle
    function void plan();
      drive.link_reset  = 1'b0;
      drive.wlast_valid = 1'b0;

      // Last W beats, one per cycle, after the record is open
      if (wlast_queue.size() != 0) begin
        drive.wlast_valid = 1'b1;
        drive.wlast_id = wlast_queue.pop_front();
      end else if ((wlast_held.size() != 0) && (now >= wlast_hold_until)) begin
        drive.wlast_valid = 1'b1;
        drive.wlast_id = wlast_held.pop_front();
        held_wlast_count++;
      end
      drive.alloc_valid = 1'b0;
      drive.done = '0;
      drive.fail = '0;
      drive.fence_clear = '0;
      drive.fence_set = fence_set_request;
      fence_set_request = '0;

      if (reset_request) begin
        reset_request = 1'b0;
        drive.link_reset = 1'b1;
      end

      advance_trackers();

      // Reports, one of each kind per cycle
      if (!drive.link_reset) begin
        if (done_queue.size() != 0) begin
          drive.done = done_queue.pop_front();
        end
        if (fail_queue.size() != 0) begin
          drive.fail = fail_queue.pop_front();
        end
      end

      // Readiness levels
      for (int idx = 0; idx < NumTrackers; idx++) begin
        bit starts;
        bit ready;
        starts = (piece_of[idx] != null) &&
            ((piece_of[idx].kind == KIND_ATOMIC) || piece_of[idx].escalate);
        ready = (state[idx] == TRACK_READY) && !leaving[idx];
        drive.commit_ready[idx] = ready && !starts;
        drive.start_ready[idx] = ready && starts;
        if (!ready) begin
          ready_since[idx] = -1;
        end else if (ready_since[idx] < 0) begin
          ready_since[idx] = now + 1;
        end
      end

      drive.bready = random.chance(bready_percent);

      // Burst record request
      // Records open in acceptance order ahead of allocation, as AW runs
      // ahead of its W beats.
      drive.burst_valid = 1'b0;
      begin
        int position;
        position = first_unopened();
        if (position >= 0) begin
          drive.burst_valid = 1'b1;
          drive.burst.id = transfers[position].id;
          drive.burst.stream = transfers[position].stream;
          drive.burst.pieces = piece_count_t'(transfers[position].pieces.size());
          drive.burst.error = transfers[position].error;
        end
      end

      // Drop answered bursts that carry no pieces
      while ((transfers.size() != 0) && transfers[0].is_write && transfers[0].opened &&
             (transfers[0].pieces.size() == 0)) begin
        wlast_queue.push_back(transfers[0].record);
        void'(transfers.pop_front());
      end

      // Allocation in acceptance order
      if (!drive.link_reset && (transfers.size() != 0) && (free_list.size() != 0) &&
          (active_trackers < tracker_limit) &&
          (!transfers[0].is_write || transfers[0].opened)) begin
        order_transfer transfer;
        order_piece    piece;
        trk_idx_t      idx;
        transfer = transfers[0];
        piece = transfer.pieces[transfer.next_piece];
        idx = free_list.pop_front();
        active_trackers++;
        piece_of[idx] = piece;
        state[idx] = TRACK_WAIT;
        timer[idx] = piece.ready_delay;
        fail_timer[idx] = piece.fail_delay;
        losses_left[idx] = piece.losses;
        listed[idx] = 1'b1;
        pulsed[idx] = 1'b0;
        report_pending[idx] = 1'b0;
        failed_by_report[idx] = 1'b0;
        leaving[idx] = 1'b0;
        grant_cycle[idx] = -1;
        drive.alloc_valid = 1'b1;
        drive.alloc = '0;
        drive.alloc.idx = idx;
        drive.alloc.kind = piece.kind;
        drive.alloc.order_class = piece.order_class;
        drive.alloc.stream = piece.stream;
        drive.alloc.id = piece.id;
        drive.alloc.wr_burst = transfer.record;
        drive.alloc.piece = piece_index_t'(transfer.next_piece);
        transfer.next_piece++;
        if (transfer.next_piece == transfer.pieces.size()) begin
          if (transfer.is_write) wlast_queue.push_back(transfer.record);
          void'(transfers.pop_front());
        end
      end

      // Clear fences that have stood long enough
      if (clear_request) begin
        clear_request = 1'b0;
        drive.fence_clear = '1;
      end else if (auto_clear && clear_all_due()) begin
        drive.fence_clear = '1;
      end else if (auto_clear) begin
        for (int stream = 0; stream < NumStreams; stream++) begin
          if ((fenced_since[stream] >= 0) && (now - fenced_since[stream] >= clear_after) &&
              random.chance(
                  20
              )) begin
            drive.fence_clear[stream] = 1'b1;
          end
        end
      end
    endfunction

    // Draw a clear of every fence
    // A test that leaves the knob at zero draws no random number, so its
    // stimulus does not change.
    function bit clear_all_due();
      return (clear_all_percent != 0) && random.chance(clear_all_percent);
    endfunction

    // Plan the first cycle after a reset, before any sample exists
    function void prime();
      plan();
      applied_before = '{default: '0};
      applied = drive;
      now++;
    endfunction

    // One cycle: see what happened, then choose the next inputs
    function void step(order_sample_t sample);
      observe(sample);
      plan();
      applied_before = applied;
      applied = drive;
      now++;
    endfunction
  endclass

endpackage
