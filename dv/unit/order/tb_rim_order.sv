// Ordering unit testbench

module tb_rim_order;

  localparam longint unsigned WatchdogCycles = 64'd60_000;

  import rim_pkg::*;
  import rim_common_tb_pkg::*;
  import tb_rim_order_pkg::*;

  localparam int unsigned StallLimit = 3000;
  localparam int unsigned WatchdogStall = 2 * StallLimit;

  logic               clk;
  logic               rst_n;
  logic               running;
  order_drive_t       drive_q;
  alloc_t             alloc;
  logic               order_axi_burst_ready;
  wr_burst_id_t       order_axi_burst_id;
  order_grant_t [1:0] order_trk_grant;
  trk_vec_t           order_trk_unlisted_pulse;
  stream_vec_t        order_trk_stream_busy;
  logic               s_axi_bvalid;
  axi_id_t            s_axi_bid;
  logic         [1:0] s_axi_bresp;
  stream_vec_t        order_ras_fenced;

  // Release a read at allocation as rim_trk does
  always_comb begin
    alloc = drive_q.alloc;
    alloc.released = (drive_q.alloc.kind == KIND_READ) &&
        !order_trk_stream_busy[drive_q.alloc.stream];
  end

  rim_order u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .axi_order_burst_valid      (drive_q.burst_valid),
      .order_axi_burst_ready      (order_axi_burst_ready),
      .order_axi_burst_id         (order_axi_burst_id),
      .axi_order_burst            (drive_q.burst),
      .axi_order_burst_cut_valid  (1'b0),
      .axi_order_burst_cut_id     ('0),
      .axi_order_burst_cut_pieces ('0),
      .axi_order_burst_wlast_valid(drive_q.wlast_valid),
      .axi_order_burst_wlast_id   (drive_q.wlast_id),
      .trk_alloc_valid            (drive_q.alloc_valid),
      .trk_alloc                  (alloc),
      .trk_order_commit_ready     (drive_q.commit_ready),
      .trk_order_start_ready      (drive_q.start_ready),
      .order_trk_grant            (order_trk_grant),
      .trk_order_done             (drive_q.done),
      .trk_order_fail             (drive_q.fail),
      .order_trk_unlisted_pulse   (order_trk_unlisted_pulse),
      .order_trk_stream_busy      (order_trk_stream_busy),
      .s_axi_bvalid               (s_axi_bvalid),
      .s_axi_bready               (drive_q.bready),
      .s_axi_bid                  (s_axi_bid),
      .s_axi_bresp                (s_axi_bresp),
      .order_ras_fenced           (order_ras_fenced),
      .ras_order_fence_clear      (drive_q.fence_clear),
      .ras_order_fence_set        (drive_q.fence_set),
      .link_reset                 (drive_q.link_reset)
  );

  order_env    env;
  string       test_name;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Events worth counting
  int vector_grants = 0;
  int double_pops = 0;
  int single_slot_cycles = 0;
  int hold_cycles = 0;
  int batch_clear_cycles = 0;

  always @(negedge clk) begin
    if (running) begin
      batch_clear_cycles += int'(($countones(
          u_dut.ras_order_fence_clear & u_dut.fence_q
      ) > 2) && (u_dut.u_trackers.mark_q != '0));
      vector_grants += $countones(u_dut.vector_used);
      double_pops += int'(u_dut.window_slot[0].valid && u_dut.window_slot[0].pop &&
                          u_dut.window_slot[1].valid && u_dut.window_slot[1].pop);
      single_slot_cycles += int'(u_dut.single_slot_q);
      hold_cycles += int'(u_dut.vector_hold);
    end
  end

  // Sample each cycle at the falling edge, when its outputs are settled
  always @(negedge clk) begin
    if (running) begin
      order_sample_t sample;
      sample.burst_ready = order_axi_burst_ready;
      sample.burst_id = order_axi_burst_id;
      sample.alloc_released = alloc.released;
      sample.grant = order_trk_grant;
      sample.unlisted_pulse = order_trk_unlisted_pulse;
      sample.busy = order_trk_stream_busy;
      sample.bvalid = s_axi_bvalid;
      sample.bid = s_axi_bid;
      sample.bresp = s_axi_bresp;
      sample.fenced = order_ras_fenced;
      env.step(sample);
    end
  end

  // Apply the planned inputs at the rising edge
  always @(posedge clk) begin
    if (running) begin
      drive_q <= env.applied;
    end else begin
      drive_q <= '{default: '0};
    end
  end

  // Stall watchdog
  // A wait that the test itself does not bound, such as a full transfer
  // queue, ends here once work is pending and nothing moves for this long.
  int watch_progress = 0;
  int watch_stalled = 0;

  always @(negedge clk) begin
    if (!running || env.idle() || (env.last_progress != watch_progress)) begin
      watch_progress = (env != null) ? env.last_progress : 0;
      watch_stalled  = 0;
    end else begin
      watch_stalled++;
      if (watch_stalled > WatchdogStall) begin
        rim_check::check(1'b0, $sformatf(
                         "watchdog: work pending and no progress for %0d cycles at cycle %0d",
                         WatchdogStall,
                         env.now
                         ));
        rim_check::finish(test_name);
      end
    end
  end

  // Run until every transfer is answered
  task automatic run_until_idle(input string phase, input int limit);
    int start;
    start = env.now;
    while (!env.idle()) begin
      @(negedge clk);
      #1;
      if ((env.now - env.last_progress > StallLimit) || (env.now - start > limit)) begin
        rim_check::check(1'b0, $sformatf("%s: no progress at cycle %0d", phase, env.now));
        return;
      end
    end
    $display("[%0d] %s: idle, %0d commits, %0d B (%0d SLVERR), %0d pulses", env.now, phase,
             env.model.grant_count[GRANT_COMMIT], env.model.b_count, env.model.b_error_count,
             env.model.pulse_count);
  endtask

  task automatic run_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      #1;
    end
  endtask

  // Final state after draining
  task automatic finish_checks(input string phase);
    env.release_holds();
    env.clear_request = 1'b1;
    run_cycles(4);
    run_until_idle(phase, 200000);
    run_cycles(4);
    rim_check::check(env.model.lists_empty(), $sformatf("%s: lists not empty at the end", phase));
    rim_check::check(env.model.records_answered(), $sformatf("%s: bursts left unanswered", phase));
    rim_check::check(
        order_trk_stream_busy == order_ras_fenced, $sformatf(
        "%s: busy %h with fences %h at the end", phase, order_trk_stream_busy, order_ras_fenced));
    $display("%s: %0d vector grants, %0d double pops, %0d single-slot cycles, %0d fence holds",
             phase, vector_grants, double_pops, single_slot_cycles, hold_cycles);
    begin
      int low;
      int high;
      delay_range(env.grant_delay[GRANT_COMMIT], low, high);
      $display("%s: %0d commit grants %0d to %0d cycles after their ready level rose", phase,
               env.grant_delay[GRANT_COMMIT].size(), low, high);
      rim_check::check((low < 0) || (low >= 1), $sformatf(
                       "%s: commit grant %0d cycles after its ready level", phase, low));
      foreach (env.pulse_delay[kind]) begin
        delay_range(env.pulse_delay[kind], low, high);
        if (low < 0) continue;
        $display("%s: %0d unlisted pulses %0d to %0d cycles after their %s", phase,
                 env.pulse_delay[kind].size(), low, high, grant_words(grant_kind_e'(kind)));
        rim_check::check(low >= 1, $sformatf(
                         "%s: unlisted pulse %0d cycles after its %s",
                         phase,
                         low,
                         grant_words(
                             grant_kind_e'(kind)
                         )
                         ));
      end
    end
  endtask

  // Delays from a ready level to its grant and from a grant to its pulse
  function automatic void delay_range(input int delays[$], output int low, output int high);
    low  = delays.size() ? delays.min() [0] : -1;
    high = delays.size() ? delays.max() [0] : -1;
  endfunction

  function automatic string grant_words(input grant_kind_e kind);
    unique case (kind)
      GRANT_COMMIT: return "commit grant";
      GRANT_START: return "start grant";
      GRANT_READ_RELEASE: return "read release";
      default: return "fence failure grant";
    endcase
  endfunction

  // Random piece timing
  function automatic void shape_piece(order_piece piece, int ready_max, int loss_count,
                                      int fail_percent, int escalate_percent,
                                      int done_error_percent);
    piece.ready_delay = env.random.below(ready_max + 1);
    piece.losses = loss_count;
    if (piece.kind != KIND_READ) begin
      if (env.random.chance(fail_percent)) piece.fail_delay = 2 + env.random.below(ready_max + 20);
      if (piece.kind != KIND_ATOMIC) piece.escalate = env.random.chance(escalate_percent);
      piece.done_delay = 1 + env.random.below(12);
      piece.done_error = env.random.chance(done_error_percent);
    end else begin
      piece.read_fail = env.random.chance(fail_percent);
    end
  endfunction

  // Random transfers
  task automatic random_traffic(input int count, input int stream_count, input int id_count,
                                input int ready_max, input int fail_percent,
                                input int queue_limit = 8);
    for (int number = 0; number < count; number++) begin
      stream_t       stream;
      axi_id_t       id;
      int            choice;
      order_transfer transfer;
      stream = stream_t'(env.random.below(stream_count) * (NumStreams / stream_count));
      id = axi_id_t'(env.random.below(id_count));
      choice = env.random.below(100);
      if (choice < 15) begin
        transfer = env.add_read(stream, id, 1 + env.random.below(4));
      end else if (choice < 18) begin
        transfer = env.add_error_write(stream, id);
      end else begin
        order_class_e order_class;
        piece_kind_e  kind;
        int           pieces;
        int           class_choice;
        class_choice = env.random.below(100);
        order_class = (class_choice < 60) ? ORDER_ORDERED :
            ((class_choice < 80) ? ORDER_RELAXED : ORDER_ID_ORDERED);
        if (env.random.chance(8)) begin
          kind   = KIND_ATOMIC;
          pieces = 1;
        end else begin
          kind   = env.random.chance(30) ? KIND_WRITE_PARTIAL : KIND_WRITE_FULL;
          pieces = 1 + env.random.below(6);
        end
        transfer = env.add_write(stream, id, order_class, pieces, kind);
      end
      foreach (transfer.pieces[piece]) begin
        shape_piece(transfer.pieces[piece], ready_max, env.random.below(3), fail_percent, 5, 15);
      end
      // Keep the queue short so that transfers arrive while others finish
      while (env.transfers.size() > queue_limit) begin
        @(negedge clk);
        #1;
      end
    end
  endtask

  // Directed: one ordered burst and a read
  task automatic test_smoke();
    order_transfer transfer;
    transfer = env.add_write(2, 5, ORDER_ORDERED, 8);
    foreach (transfer.pieces[piece]) transfer.pieces[piece].ready_delay = env.random.below(30);
    void'(env.add_read(2, 5, 2));
    run_until_idle("smoke", 5000);
    rim_check::check(env.model.grant_count[GRANT_COMMIT] == 8, "smoke: eight commits");
    rim_check::check(env.model.b_count == 1, "smoke: one B");
    rim_check::check(env.model.b_error_count == 0, "smoke: B is OKAY");
    finish_checks("smoke");
  endtask

  // Directed: ordered writes on several streams with losses
  task automatic test_ordered();
    env.loss_percent = 5;
    for (int number = 0; number < 40; number++) begin
      order_transfer transfer;
      transfer = env.add_write(stream_t'(number % 4), axi_id_t'(number % 3), ORDER_ORDERED,
                               1 + env.random.below(6));
      foreach (transfer.pieces[piece]) shape_piece(transfer.pieces[piece], 60, 2, 0, 0, 0);
    end
    run_until_idle("ordered", 50000);
    rim_check::check(env.model.b_error_count == 0, "ordered: every B is OKAY");
    finish_checks("ordered");
  endtask

  // Directed: relaxed writes pass a stalled ordered head and stay listed
  task automatic test_relaxed();
    order_transfer head;
    order_transfer relaxed;
    order_transfer later;
    int            commits_before;
    head = env.add_write(1, 0, ORDER_ORDERED, 1);
    head.pieces[0].hold = 1'b1;
    relaxed = env.add_write(1, 1, ORDER_RELAXED, 4);
    later = env.add_write(1, 2, ORDER_ORDERED, 2);
    foreach (relaxed.pieces[piece]) relaxed.pieces[piece].ready_delay = 1;
    foreach (later.pieces[piece]) later.pieces[piece].ready_delay = 1;
    run_cycles(100);
    commits_before = env.model.grant_count[GRANT_COMMIT];
    $display("[%0d] relaxed: %0d commits while the head is held", env.now, commits_before);
    rim_check::check(commits_before == 4, "relaxed: only the relaxed writes commit early");
    rim_check::check(env.model.pulse_count == 0, "relaxed: nothing leaves the list early");
    rim_check::check(env.model.b_count == 1, "relaxed: the relaxed burst is answered early");
    env.release_holds();
    run_until_idle("relaxed", 5000);
    rim_check::check(env.model.b_count == 3, "relaxed: three B");
    rim_check::check(env.model.b_error_count == 0, "relaxed: every B is OKAY");
    finish_checks("relaxed");
  endtask

  // Directed: ID-ordered writes wait only for their pair
  task automatic test_id_ordered();
    order_transfer head;
    order_transfer pair_one;
    order_transfer pair_two;
    order_transfer later;
    order_transfer pair_head;
    order_transfer pair_next;
    int            commits_before;
    head = env.add_write(3, 0, ORDER_ORDERED, 1);
    head.pieces[0].hold = 1'b1;
    pair_one = env.add_write(3, 1, ORDER_ID_ORDERED, 3);
    pair_two = env.add_write(3, 2, ORDER_ID_ORDERED, 2);
    later = env.add_write(3, 3, ORDER_ORDERED, 1);
    pair_head = env.add_write(3, 4, ORDER_ORDERED, 1);
    pair_head.pieces[0].hold = 1'b1;
    pair_next = env.add_write(3, 4, ORDER_ID_ORDERED, 2);
    foreach (pair_one.pieces[piece]) pair_one.pieces[piece].ready_delay = 2;
    foreach (pair_two.pieces[piece]) pair_two.pieces[piece].ready_delay = 2;
    foreach (pair_next.pieces[piece]) pair_next.pieces[piece].ready_delay = 2;
    later.pieces[0].ready_delay = 2;
    run_cycles(100);
    commits_before = env.model.grant_count[GRANT_COMMIT];
    $display("[%0d] id_ordered: %0d commits while the heads are held", env.now, commits_before);
    rim_check::check(commits_before == 5,
                     "id_ordered: the two free pairs commit, the held pair waits");
    env.release_holds();
    run_until_idle("id_ordered", 5000);
    rim_check::check(env.model.b_count == 6, "id_ordered: six B");
    finish_checks("id_ordered");
  endtask

  // Directed: reads behind writes and on idle streams
  task automatic test_reads();
    order_transfer write;
    int            released_before;
    void'(env.add_read(4, 1, 3));
    run_until_idle("reads idle", 2000);
    rim_check::check(env.model.grant_count[GRANT_READ_RELEASE] == 0,
                     "reads: an idle stream releases reads at allocation");
    write = env.add_write(4, 2, ORDER_RELAXED, 1);
    write.pieces[0].hold = 1'b1;
    void'(env.add_read(4, 1, 2));
    run_cycles(60);
    released_before = env.model.grant_count[GRANT_READ_RELEASE];
    rim_check::check(released_before == 0, "reads: a read waits for a held relaxed write");
    env.release_holds();
    run_until_idle("reads behind a write", 2000);
    rim_check::check(env.model.grant_count[GRANT_READ_RELEASE] == 2,
                     "reads: both reads released at the head");
    for (int number = 0; number < 30; number++) begin
      order_transfer transfer;
      if (env.random.chance(50)) begin
        transfer =
            env.add_read(stream_t'(number % 3), axi_id_t'(number % 2), 1 + env.random.below(3));
      end else begin
        transfer = env.add_write(stream_t'(number % 3), axi_id_t'(number % 2), ORDER_ORDERED,
                                 1 + env.random.below(3));
      end
      foreach (transfer.pieces[piece]) shape_piece(transfer.pieces[piece], 40, 1, 0, 0, 0);
    end
    run_until_idle("reads mixed", 20000);
    finish_checks("reads");
  endtask

  // Directed: atomics and escalated writes hold the head until done
  task automatic test_atomics();
    for (int number = 0; number < 30; number++) begin
      order_transfer transfer;
      order_class_e  order_class;
      order_class = (number % 3 == 0) ? ORDER_ORDERED :
          ((number % 3 == 1) ? ORDER_RELAXED : ORDER_ID_ORDERED);
      if (number % 2 == 0) begin
        transfer = env.add_write(stream_t'(number % 2), axi_id_t'(number % 4), order_class, 1,
                                 KIND_ATOMIC);
      end else begin
        transfer = env.add_write(stream_t'(number % 2), axi_id_t'(number % 4), order_class,
                                 1 + env.random.below(4));
      end
      foreach (transfer.pieces[piece]) shape_piece(transfer.pieces[piece], 30, 0, 0, 40, 0);
    end
    run_until_idle("atomics", 20000);
    rim_check::check(env.model.grant_count[GRANT_START] > 10, "atomics: start grants seen");
    rim_check::check(env.model.b_error_count == 0, "atomics: every B is OKAY");
    finish_checks("atomics");
  endtask

  // Directed: a failure fences later entries and spares earlier ones
  task automatic test_fence();
    order_transfer early;
    order_transfer failing;
    order_transfer relaxed;
    order_transfer later;
    order_transfer read;
    order_transfer other;
    logic          fence_seen;
    env.auto_clear = 1'b0;
    early = env.add_write(6, 0, ORDER_ORDERED, 3);
    foreach (early.pieces[piece]) early.pieces[piece].hold = 1'b1;
    failing = env.add_write(6, 1, ORDER_ORDERED, 2);
    failing.pieces[1].fail_delay = 20;
    relaxed = env.add_write(6, 2, ORDER_RELAXED, 2);
    later = env.add_write(6, 3, ORDER_ORDERED, 2);
    read = env.add_read(6, 4, 1);
    other = env.add_write(7, 0, ORDER_ORDERED, 3);
    foreach (relaxed.pieces[piece]) relaxed.pieces[piece].ready_delay = 60;
    foreach (later.pieces[piece]) later.pieces[piece].ready_delay = 5;
    run_cycles(40);
    fence_seen = order_ras_fenced[6];
    rim_check::check(fence_seen == 1, "fence: stream 6 fenced after the failure");
    rim_check::check(order_ras_fenced[7] == 1'b0, "fence: stream 7 untouched");
    env.release_holds();
    run_cycles(200);
    rim_check::check(env.model.b_count == 5, "fence: every burst answered while fenced");
    // Early OKAY, failing SLVERR, relaxed OKAY, later SLVERR, other stream OKAY
    rim_check::check(env.model.b_error_count == 2, "fence: two bursts answered SLVERR");
    rim_check::check(order_ras_fenced[6] == 1'b1, "fence: fence holds until cleared");
    env.clear_request = 1'b1;
    run_cycles(3);
    rim_check::check(order_ras_fenced[6] == 1'b0, "fence: clear drops the fence");
    later = env.add_write(6, 3, ORDER_ORDERED, 2);
    run_until_idle("fence", 5000);
    rim_check::check(env.model.b_error_count == 2, "fence: traffic after the clear is OKAY");
    finish_checks("fence");
  endtask

  // Directed: a failed data write fails the flag write of its pair
  task automatic test_fence_pair();
    order_transfer blocker;
    order_transfer data;
    order_transfer flag;
    env.auto_clear = 1'b0;
    blocker = env.add_write(5, 1, ORDER_ORDERED, 1);
    blocker.pieces[0].hold = 1'b1;
    data = env.add_write(5, 7, ORDER_ID_ORDERED, 2);
    data.pieces[0].ready_delay = 2;
    data.pieces[1].ready_delay = 200;
    data.pieces[1].fail_delay = 30;
    flag = env.add_write(5, 7, ORDER_ID_ORDERED, 1);
    flag.pieces[0].ready_delay = 1;
    run_cycles(120);
    rim_check::check(env.model.b_count == 2, "fence_pair: data and flag answered");
    rim_check::check(env.model.b_error_count == 2, "fence_pair: data and flag get SLVERR");
    env.release_holds();
    run_until_idle("fence_pair", 5000);
    rim_check::check(env.model.b_error_count == 2, "fence_pair: the earlier blocker is OKAY");
    finish_checks("fence_pair");
  endtask

  // Directed: a link reset fences the streams of the writes it fails, and a
  // lost line fences its stream
  task automatic test_link_reset_fence();
    order_transfer waiting;
    order_transfer finished;
    order_transfer read;
    order_transfer later;
    order_transfer other;
    int            errors_before;
    env.auto_clear = 1'b0;

    // Stream 3 has a write that never owns its line, stream 4 one that
    // commits, and stream 5 only a read that waits for its release
    waiting = env.add_write(3, 0, ORDER_ORDERED, 2);
    foreach (waiting.pieces[piece]) waiting.pieces[piece].hold = 1'b1;
    finished = env.add_write(4, 0, ORDER_ORDERED, 1);
    run_cycles(60);
    read = env.add_read(5, 1, 1);
    read.pieces[0].hold = 1'b1;
    run_cycles(10);
    env.reset_request = 1'b1;
    $display("[%0d] link_reset_fence: reset requested", env.now);
    run_cycles(4);
    rim_check::check(order_ras_fenced[3] == 1'b1, "link_reset_fence: stream 3 not fenced");
    rim_check::check(order_ras_fenced[4] == 1'b0, "link_reset_fence: stream 4 fenced");
    rim_check::check(order_ras_fenced[5] == 1'b0, "link_reset_fence: read-only stream 5 fenced");
    env.release_holds();
    run_until_idle("link_reset_fence reset", 5000);

    // A later ordered write of the fenced stream fails, another stream's does not
    errors_before = env.model.b_error_count;
    later = env.add_write(3, 1, ORDER_ORDERED, 1);
    other = env.add_write(4, 1, ORDER_ORDERED, 1);
    run_until_idle("link_reset_fence after", 5000);
    rim_check::check(env.model.b_error_count == errors_before + 1,
                     "link_reset_fence: later write of the fenced stream not failed alone");

    // A lost line fences its stream
    env.fence_set_request[6] = 1'b1;
    run_cycles(3);
    rim_check::check(order_ras_fenced[6] == 1'b1, "link_reset_fence: lost line did not fence");
    errors_before = env.model.b_error_count;
    later = env.add_write(6, 2, ORDER_ORDERED, 2);
    run_until_idle("link_reset_fence lost line", 5000);
    rim_check::check(env.model.b_error_count == errors_before + 1,
                     "link_reset_fence: write after the lost line not failed");

    // Clearing the fences lets the streams run again
    env.clear_request = 1'b1;
    run_cycles(3);
    errors_before = env.model.b_error_count;
    later = env.add_write(3, 1, ORDER_ORDERED, 1);
    other = env.add_write(6, 2, ORDER_ORDERED, 1);
    run_until_idle("link_reset_fence cleared", 5000);
    rim_check::check(env.model.b_error_count == errors_before,
                     "link_reset_fence: traffic after the clear failed");
    finish_checks("link_reset_fence");
  endtask

  // Directed: B in per-AWID order with backpressure
  task automatic test_b_order();
    env.bready_percent = 30;
    for (int number = 0; number < 60; number++) begin
      order_transfer transfer;
      if (number % 7 == 3) begin
        transfer = env.add_error_write(stream_t'(number % 5), axi_id_t'(number % 3));
      end else begin
        transfer = env.add_write(
            stream_t'(number % 5),
            axi_id_t'(number % 3),
            (number % 2 == 0) ? ORDER_RELAXED : ORDER_ORDERED,
            1 + env.random.below(
                4)
        );
      end
      foreach (transfer.pieces[piece]) shape_piece(transfer.pieces[piece], 80, 0, 0, 0, 0);
    end
    run_until_idle("b_order", 50000);
    rim_check::check(env.model.b_count == 60, "b_order: sixty B");
    rim_check::check(env.model.b_error_count >= 8, "b_order: error bursts answered SLVERR");
    finish_checks("b_order");
  endtask

  // Directed: link reset in mid traffic
  task automatic test_link_reset();
    env.bready_percent = 60;
    fork
      random_traffic(80, 4, 3, 60, 2);
    join_none
    run_cycles(300);
    env.reset_request = 1'b1;
    $display("[%0d] link_reset: reset requested", env.now);
    run_cycles(2);
    wait fork;
    run_until_idle("link_reset first", 100000);
    fork
      random_traffic(60, 4, 3, 60, 2);
    join_none
    // Reset while a write burst still has pieces to allocate
    // The bursts cut off there are the ones whose last W beat is held back.
    run_cycles(100);
    for (
        int wait_cycles = 0; (wait_cycles < 100) && (env.open_write_count() == 0); wait_cycles++
    ) begin
      run_cycles(1);
    end
    $display("[%0d] link_reset: second reset requested with %0d open write bursts", env.now,
             env.open_write_count());
    env.reset_request = 1'b1;
    run_cycles(1);
    wait fork;
    run_until_idle("link_reset second", 100000);
    rim_check::check(env.held_wlast_count > 0,
                     "link_reset: no burst had its last W beat held back");
    $display("[%0d] link_reset: %0d bursts answered before their last W beat", env.now,
             env.held_wlast_count);
    finish_checks("link_reset");
  endtask

  // Throughput: one stream of ordered full-line writes
  task automatic test_throughput();
    int  pieces;
    int  first;
    int  last;
    real rate;
    pieces = IsLarge ? 640 : 320;
    for (int number = 0; number < pieces / 8; number++) begin
      order_transfer transfer;
      transfer = env.add_write(9, 1, ORDER_ORDERED, 8);
      foreach (transfer.pieces[piece]) transfer.pieces[piece].ready_delay = 40;
    end
    run_until_idle("throughput", 20000);
    first = env.commit_cycle[9][0];
    last  = env.commit_cycle[9][pieces-1];
    rate  = real'(pieces) / real'(last - first + 1);
    $display("throughput: %0d commits in %0d cycles, %0.3f lines per cycle", pieces,
             last - first + 1, rate);
    rim_check::check(rate >= 0.95, $sformatf("throughput: %0.3f lines per cycle", rate));
    finish_checks("throughput");
  endtask

  // Catch-up: a stalled head with a long owned backlog
  task automatic test_catch_up();
    order_transfer head;
    int            backlog;
    int            first;
    int            last;
    real           rate;
    backlog = IsLarge ? 160 : 56;
    head = env.add_write(11, 0, ORDER_ORDERED, 1);
    head.pieces[0].hold = 1'b1;
    for (int number = 0; number < backlog / 8; number++) begin
      order_transfer transfer;
      transfer = env.add_write(11, axi_id_t'(number % 4), ORDER_ORDERED, 8);
      foreach (transfer.pieces[piece]) transfer.pieces[piece].ready_delay = 0;
    end
    while (env.transfers.size() != 0) begin
      @(negedge clk);
      #1;
    end
    run_cycles(20);
    rim_check::check(env.commit_cycle[11].size() == 0, "catch_up: nothing commits past the head");
    env.release_holds();
    run_until_idle("catch_up", 5000);
    first = env.commit_cycle[11][0];
    last  = env.commit_cycle[11][backlog];
    rate  = real'(backlog + 1) / real'(last - first + 1);
    $display("catch_up: %0d commits in %0d cycles, %0.3f lines per cycle", backlog + 1,
             last - first + 1, rate);
    rim_check::check(rate >= 1.9, $sformatf("catch_up: %0.3f lines per cycle", rate));
    finish_checks("catch_up");
  endtask

  // Random mix with failures, clears and backpressure
  // The seed also picks how many streams share the traffic and how long
  // ownership takes, from one deep stream to sixteen shallow ones.
  task automatic test_random();
    int stream_choices[5] = '{1, 2, 4, 8, 16};
    int ready_choices [3] = '{20, 60, 150};
    int stream_count;
    int ready_max;
    int id_count;
    stream_count = stream_choices[seed%5];
    ready_max = ready_choices[seed%3];
    id_count = 1 + (seed % 4);
    $display("random: %0d streams, %0d IDs, ownership within %0d cycles", stream_count, id_count,
             ready_max);
    env.bready_percent = 70;
    env.loss_percent = 3;
    env.clear_after = 60;
    env.free_delay_max = 6;
    random_traffic(IsLarge ? 1500 : 1000, stream_count, id_count, ready_max, 2);
    run_until_idle("random", 400000);
    finish_checks("random");
  endtask

  // Clears of every fence at once
  // Failures on many streams leave marked entries on several fenced streams
  // when one clear names all of them. Fences mostly stand until such a clear,
  // which comes in about one cycle in a hundred.
  task automatic test_fence_batch();
    int stream_count;
    stream_count = (NumStreams < 16) ? NumStreams : 16;
    $display("fence_batch: %0d streams, clears of every fence at once", stream_count);
    env.bready_percent = 90;
    env.clear_after = 300;
    env.clear_all_percent = 1;
    env.free_delay_max = 4;
    random_traffic(IsLarge ? 1500 : 1000, stream_count, 2, 60, 15);
    run_until_idle("fence_batch", 400000);
    $display("fence_batch: %0d cycles clear more than two fenced streams with marks standing",
             batch_clear_cycles);
    rim_check::check(
        batch_clear_cycles != 0,
        "fence_batch: no clear named more than two fenced streams with marks standing");
    finish_checks("fence_batch");
  endtask

  // Directed: a grant comes one cycle after the ready level it answers, and
  // the unlisted pulse of an entry popped by a grant one cycle after it
  task automatic test_grant_timing();
    order_transfer ordered;
    order_transfer atomic;
    order_transfer head;
    order_transfer relaxed;
    int            low;
    int            high;
    int            relaxed_from;

    // Ordered writes on an idle stream, ready one after another at the head
    ordered = env.add_write(2, 1, ORDER_ORDERED, 6);
    foreach (ordered.pieces[piece]) ordered.pieces[piece].ready_delay = 10 + 5 * piece;
    run_until_idle("grant_timing ordered", 2000);
    delay_range(env.grant_delay[GRANT_COMMIT], low, high);
    $display("[%0d] grant_timing: %0d commit grants %0d to %0d cycles after ready", env.now,
             env.grant_delay[GRANT_COMMIT].size(), low, high);
    rim_check::check((env.grant_delay[GRANT_COMMIT].size() == 6) && (low == 1) && (high == 1),
                     "grant_timing: an ordered head is not granted one cycle after its ready");
    // A write leaves its pair list one cycle after it leaves its stream list
    delay_range(env.pulse_delay[GRANT_COMMIT], low, high);
    $display("[%0d] grant_timing: %0d pulses %0d to %0d cycles after their commit grant", env.now,
             env.pulse_delay[GRANT_COMMIT].size(), low, high);
    rim_check::check((env.pulse_delay[GRANT_COMMIT].size() == 6) && (low == 2) && (high == 2),
                     "grant_timing: a pulse does not come two cycles after its commit grant");

    // A read released at the head of its stream
    head = env.add_write(8, 0, ORDER_ORDERED, 1);
    head.pieces[0].ready_delay = 20;
    void'(env.add_read(8, 1, 2));
    run_until_idle("grant_timing read", 2000);
    delay_range(env.pulse_delay[GRANT_READ_RELEASE], low, high);
    $display("[%0d] grant_timing: %0d pulses %0d to %0d cycles after their read release", env.now,
             env.pulse_delay[GRANT_READ_RELEASE].size(), low, high);
    rim_check::check((env.pulse_delay[GRANT_READ_RELEASE].size() == 2) && (low == 1) && (high == 1),
                     "grant_timing: a pulse does not come one cycle after its read release");

    // An atomic on another idle stream
    atomic = env.add_write(4, 2, ORDER_ORDERED, 1, KIND_ATOMIC);
    atomic.pieces[0].ready_delay = 8;
    run_until_idle("grant_timing atomic", 2000);
    delay_range(env.grant_delay[GRANT_START], low, high);
    $display("[%0d] grant_timing: %0d start grants %0d to %0d cycles after ready", env.now,
             env.grant_delay[GRANT_START].size(), low, high);
    rim_check::check((env.grant_delay[GRANT_START].size() == 1) && (low == 1) && (high == 1),
                     "grant_timing: an atomic is not started one cycle after its ready");

    // Relaxed writes behind a held head, granted by the vector pick
    relaxed_from = env.grant_delay[GRANT_COMMIT].size();
    head = env.add_write(6, 0, ORDER_ORDERED, 1);
    head.pieces[0].hold = 1'b1;
    relaxed = env.add_write(6, 3, ORDER_RELAXED, 3);
    foreach (relaxed.pieces[piece]) relaxed.pieces[piece].ready_delay = 12 + 6 * piece;
    run_cycles(80);
    rim_check::check(env.grant_delay[GRANT_COMMIT].size() == relaxed_from + 3,
                     "grant_timing: the relaxed writes are not granted behind the held head");
    for (int number = relaxed_from; number < env.grant_delay[GRANT_COMMIT].size(); number++) begin
      rim_check::check(env.grant_delay[GRANT_COMMIT][number] == 1, $sformatf(
                       "grant_timing: relaxed write granted %0d cycles after its ready",
                       env.grant_delay[GRANT_COMMIT][number]
                       ));
    end
    $display("[%0d] grant_timing: relaxed writes granted one cycle after ready", env.now);
    env.release_holds();
    run_until_idle("grant_timing relaxed", 2000);
    finish_checks("grant_timing");
  endtask

  // Chip reset in mid traffic, then an access in the first cycle after it
  task automatic test_reset();
    random_traffic(40, 4, 3, 60, 2, 1000);
    run_cycles(150);
    $display("[%0d] reset: reset asserted with traffic in flight", env.now);
    running = 1'b0;
    rst_n   = 1'b0;
    repeat (3) @(posedge clk);
    env = new(seed + 100);
    void'(env.add_read(3, 1, 2));
    void'(env.add_write(3, 2, ORDER_ORDERED, 4));
    void'(env.add_read(3, 1, 1));
    env.prime();
    @(negedge clk);
    #1;
    rst_n   = 1'b1;
    running = 1'b1;
    run_until_idle("reset", 5000);
    rim_check::check(env.model.grant_count[GRANT_COMMIT] == 4, "reset: four commits after reset");
    rim_check::check(env.model.b_count == 1, "reset: one B after reset");
    random_traffic(100, 4, 3, 60, 2);
    run_until_idle("reset traffic", 50000);
    finish_checks("reset");
  endtask

  initial begin
    running = 1'b0;
    rst_n   = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "test_order_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("%s: seed %0d, %0d trackers, %0d streams", test_name, seed, NumTrackers, NumStreams);
    env = new(seed);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(negedge clk);
    running = 1'b1;
    #1;
    unique case (test_name)
      "test_order_smoke": test_smoke();
      "test_order_ordered": test_ordered();
      "test_order_relaxed": test_relaxed();
      "test_order_id_ordered": test_id_ordered();
      "test_order_reads": test_reads();
      "test_order_atomics": test_atomics();
      "test_order_fence": test_fence();
      "test_order_fence_pair": test_fence_pair();
      "test_order_b_order": test_b_order();
      "test_order_link_reset": test_link_reset();
      "test_order_link_reset_fence": test_link_reset_fence();
      "test_order_throughput": test_throughput();
      "test_order_catch_up": test_catch_up();
      "test_order_random": test_random();
      "test_order_fence_batch": test_fence_batch();
      "test_order_reset": test_reset();
      "test_order_grant_timing": test_grant_timing();
      default: rim_check::check(1'b0, $sformatf("unknown test %s", test_name));
    endcase
    rim_check::finish(test_name);
  end

  // Cycle watchdog
  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

endmodule
