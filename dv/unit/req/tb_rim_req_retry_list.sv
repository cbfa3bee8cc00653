// Retry wait list unit test

module tb_rim_req_retry_list;

  localparam longint unsigned WatchdogCycles = 64'd100_000;

  import rim_common_tb_pkg::*;

  localparam int unsigned NumNodes = 16;
  localparam int unsigned NumLists = 4;
  localparam int unsigned NodeWidth = $clog2(NumNodes);
  localparam int unsigned ListWidth = $clog2(NumLists);
  localparam int unsigned Cycles = 40000;

  logic                                clk;
  logic                                rst_n;
  logic                                clear;
  logic [          1:0]                push_valid;
  logic [          1:0][ListWidth-1:0] push_list;
  logic [          1:0][NodeWidth-1:0] push_node;
  logic                                pop_valid;
  logic [ListWidth-1:0]                pop_list;
  logic                                remove_valid;
  logic [NodeWidth-1:0]                remove_node;
  logic [ NumNodes-1:0]                remove_onehot;
  logic [ NumLists-1:0]                head_valid;
  logic [ NumLists-1:0][NodeWidth-1:0] head_node;
  logic [ NumNodes-1:0]                node_listed;

  rim_req_retry_list #(
      .NumNodes(NumNodes),
      .NumLists(NumLists)
  ) u_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_in        (clear),
      .push_valid_in   (push_valid),
      .push_list_in    (push_list),
      .push_node_in    (push_node),
      .pop_valid_in    (pop_valid),
      .pop_list_in     (pop_list),
      .remove_valid_in (remove_valid),
      .remove_node_in  (remove_node),
      .remove_onehot_in(remove_onehot),
      .head_valid_out  (head_valid),
      .head_node_out   (head_node),
      .node_listed_out (node_listed)
  );

  assign remove_onehot = NumNodes'(1) << remove_node;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference lists
  int model[NumLists][$];

  function automatic int model_list_of(int node);
    for (int list = 0; list < NumLists; list++) begin
      foreach (model[list][entry]) begin
        if (model[list][entry] == node) begin
          return list;
        end
      end
    end
    return -1;
  endfunction

  // Compare the outputs with the reference
  task automatic compare(int cycle);
    for (int list = 0; list < NumLists; list++) begin
      rim_check::check(head_valid[list] == (model[list].size() != 0), $sformatf(
                       "cycle %0d: list %0d valid %0b, model size %0d",
                       cycle,
                       list,
                       head_valid[list],
                       model[list].size()
                       ));
      if (model[list].size() != 0) begin
        rim_check::check(
            int'(head_node[list]) == model[list][0], $sformatf(
            "cycle %0d: list %0d head %0d, model %0d", cycle, list, head_node[list], model[list][0]
            ));
      end
    end
    for (int node = 0; node < NumNodes; node++) begin
      rim_check::check(node_listed[node] == (model_list_of(node) >= 0), $sformatf(
                       "cycle %0d: node %0d listed flag wrong", cycle, node));
    end
  endtask

  // Operation counts
  int unsigned pushes;
  int unsigned pops;
  int unsigned removes;
  int unsigned both_same;

  // Run one cycle of the driven operations
  // The reference follows the same rules as the list, so a directed cycle and
  // a random one are checked alike.
  task automatic run_cycle(int cycle);
    int popped;
    int removed;
    int removed_list;
    int pushed[2];

    popped = pop_valid ? model[int'(pop_list)][0] : -1;
    removed = remove_valid ? int'(remove_node) : -1;
    removed_list = remove_valid ? model_list_of(removed) : -1;
    for (int slot = 0; slot < 2; slot++) begin
      pushed[slot] = push_valid[slot] ? int'(push_node[slot]) : -1;
    end
    if (push_valid == 2'b11 && push_list[0] == push_list[1]) begin
      both_same++;
    end

    @(negedge clk);
    compare(cycle);

    // Apply the same operations to the reference
    if (clear) begin
      for (int list = 0; list < NumLists; list++) begin
        model[list].delete();
      end
    end else begin
      if (popped >= 0) begin
        void'(model[int'(pop_list)].pop_front());
        pops++;
      end
      if (removed >= 0) begin
        foreach (model[removed_list][entry]) begin
          if (model[removed_list][entry] == removed) begin
            model[removed_list].delete(entry);
            break;
          end
        end
        removes++;
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (pushed[slot] >= 0) begin
          model[int'(push_list[slot])].push_back(pushed[slot]);
          pushes++;
        end
      end
    end

    @(posedge clk);
    #1;
  endtask

  // Drive one directed cycle
  // A node or list of -1 leaves that operation out.
  task automatic directed_cycle(int cycle, int pop_from, int remove, int push_first,
                                int push_first_list, int push_second, int push_second_list);
    clear = 1'b0;
    pop_valid = (pop_from >= 0);
    pop_list = ListWidth'(pop_from);
    remove_valid = (remove >= 0);
    remove_node = NodeWidth'(remove);
    push_valid[0] = (push_first >= 0);
    push_node[0] = NodeWidth'(push_first);
    push_list[0] = ListWidth'(push_first_list);
    push_valid[1] = (push_second >= 0);
    push_node[1] = NodeWidth'(push_second);
    push_list[1] = ListWidth'(push_second_list);
    run_cycle(cycle);
  endtask

  initial begin
    rim_random random;
    int        cycle;

    random = new(64'd77);
    rst_n = 1'b0;
    clear = 1'b0;
    push_valid = '0;
    push_list = '0;
    push_node = '0;
    pop_valid = 1'b0;
    pop_list = '0;
    remove_valid = 1'b0;
    remove_node = '0;
    pushes = 0;
    pops = 0;
    removes = 0;
    both_same = 0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle = 0;

    // Tail removed while a push joins another list
    // Node 2 ends list 1 with a stale next link that names node 3, the tail
    // removed from list 0 while both lists take a push. Only list 0's tail
    // predecessor may link to the push into list 0.
    $display("directed: tail removed beside a tail with a stale link to it");
    directed_cycle(cycle++, -1, -1, 2, 1, 3, 1);
    directed_cycle(cycle++, 1, -1, -1, 0, -1, 0);
    directed_cycle(cycle++, -1, 3, 2, 1, 1, 0);
    directed_cycle(cycle++, -1, -1, 3, 0, -1, 0);
    directed_cycle(cycle++, -1, 3, 4, 0, 5, 1);
    directed_cycle(cycle++, 1, -1, -1, 0, -1, 0);
    directed_cycle(cycle++, 0, -1, -1, 0, -1, 0);
    directed_cycle(cycle++, 0, -1, -1, 0, -1, 0);
    directed_cycle(cycle++, 1, -1, -1, 0, -1, 0);

    // Tail removed while an unlisted node with a stale link to it joins
    // Node 6 is popped from list 2 with its next link still naming node 7,
    // then joins list 3 in the cycle that removes node 7 from its tail, with
    // node 9 chained behind it.
    $display("directed: tail removed while a node with a stale link to it joins");
    directed_cycle(cycle++, -1, -1, 6, 2, 7, 2);
    directed_cycle(cycle++, 2, -1, -1, 0, -1, 0);
    directed_cycle(cycle++, 2, -1, 8, 3, -1, 0);
    directed_cycle(cycle++, -1, -1, 7, 3, -1, 0);
    directed_cycle(cycle++, -1, 7, 6, 3, 9, 3);
    directed_cycle(cycle++, 3, -1, -1, 0, -1, 0);
    directed_cycle(cycle++, 3, -1, -1, 0, -1, 0);
    directed_cycle(cycle++, 3, -1, -1, 0, -1, 0);
    directed_cycle(cycle++, -1, -1, -1, 0, -1, 0);
    rim_check::check(head_valid == '0, "directed: lists not empty at the end");

    $display("random: %0d cycles", Cycles);
    for (int step_count = 0; step_count < int'(Cycles); step_count++) begin
      int popped;
      int pushed_first;

      // Choose this cycle's operations from the reference state
      popped = -1;
      pushed_first = -1;
      pop_valid = 1'b0;
      remove_valid = 1'b0;
      push_valid = '0;
      clear = (random.below(2000) == 0);

      if (random.chance(45)) begin
        int list;
        list = int'(random.below(NumLists));
        if (model[list].size() != 0) begin
          pop_valid = 1'b1;
          pop_list = ListWidth'(list);
          popped = model[list][0];
        end
      end

      if (random.chance(35)) begin
        int node;
        node = int'(random.below(NumNodes));
        if (model_list_of(node) >= 0 && node != popped) begin
          remove_valid = 1'b1;
          remove_node  = NodeWidth'(node);
        end
      end

      for (int slot = 0; slot < 2; slot++) begin
        if (random.chance(50)) begin
          int node;
          node = int'(random.below(NumNodes));
          if (model_list_of(node) < 0 && (slot == 0 || node != pushed_first)) begin
            push_valid[slot] = 1'b1;
            push_node[slot]  = NodeWidth'(node);
            push_list[slot]  = ListWidth'(random.below(NumLists));
            if (slot == 0) begin
              pushed_first = node;
            end
          end
        end
      end

      run_cycle(cycle++);
      if (step_count % 10000 == 0) begin
        $display("cycle %0d: %0d pushes, %0d pops, %0d removes", cycle, pushes, pops, removes);
      end
    end

    $display("%0d pushes (%0d pairs into one list), %0d pops, %0d removes", pushes, both_same,
             pops, removes);
    rim_check::finish("tb_rim_req_retry_list");
  end

  // Cycle watchdog
  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

endmodule
