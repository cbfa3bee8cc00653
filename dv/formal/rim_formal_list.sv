// Linked list proof harness

module rim_formal_list #(
    parameter  int unsigned NumNodes  = 4,
    parameter  int unsigned NumLists  = 2,
    localparam int unsigned NodeWidth = (NumNodes > 1) ? $clog2(NumNodes) : 1,
    localparam int unsigned ListWidth = (NumLists > 1) ? $clog2(NumLists) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 push_valid_in,
    input logic [ListWidth-1:0] push_list_in,
    input logic [NodeWidth-1:0] push_node_in,
    input logic                 pop_valid_in,
    input logic [ListWidth-1:0] pop_list_in,
    input logic                 remove_valid_in,
    input logic [NodeWidth-1:0] remove_node_in
);

  localparam int unsigned NumTags = 2;

  typedef logic [NodeWidth-1:0] node_t;
  typedef logic [ListWidth-1:0] list_t;

  logic [NumLists-1:0]                head_valid_out;
  logic [NumLists-1:0][NodeWidth-1:0] head_node_out;
  logic [NumNodes-1:0]                node_listed_out;

  rim_list #(
      .NumNodes(NumNodes),
      .NumLists(NumLists)
  ) u_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid_in  (push_valid_in),
      .push_list_in   (push_list_in),
      .push_node_in   (push_node_in),
      .pop_valid_in   (pop_valid_in),
      .pop_list_in    (pop_list_in),
      .remove_valid_in(remove_valid_in),
      .remove_node_in (remove_node_in),
      .head_valid_out (head_valid_out),
      .head_node_out  (head_node_out),
      .node_listed_out(node_listed_out)
  );

  // Start in reset
  // The solver needs one initialized flop to place the first reset, so this
  // harness flop carries an initial value and nothing else does.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Two tagged nodes
  // Each tag is an unreset flop that only holds itself, so the solver picks
  // two distinct nodes once and the proof covers every pair.
  node_t [NumTags-1:0] tag_node;
  logic  [NumTags-1:0] tag_listed_q;
  list_t [NumTags-1:0] tag_list_q;
  logic  [NumTags-1:0] tag_push;
  logic  [NumTags-1:0] tag_leave;
  logic  [NumTags-1:0] tag_earlier_q;
  logic                pop_fire;
  node_t               pop_node;

  always_ff @(posedge clk) begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      tag_node[tag] <= tag_node[tag];
    end
  end

  always_comb begin
    assume (tag_node[0] != tag_node[1]);
  end

  assign pop_fire = pop_valid_in && head_valid_out[pop_list_in];
  assign pop_node = head_node_out[pop_list_in];

  // Follow each tagged node in and out of its list
  // A push of a listed node, a pop of an empty list and a remove of an
  // unlisted node are ignored by the list, so the environment is left free.
  always_comb begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      tag_push[tag] = push_valid_in && (push_node_in == tag_node[tag]) && !tag_listed_q[tag];
      tag_leave[tag] = tag_listed_q[tag] &&
          ((pop_fire && (pop_node == tag_node[tag])) ||
           (remove_valid_in && (remove_node_in == tag_node[tag])));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_listed_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < NumTags; tag++) begin
        if (tag_push[tag]) begin
          tag_listed_q[tag] <= 1'b1;
        end else if (tag_leave[tag]) begin
          tag_listed_q[tag] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      if (tag_push[tag]) begin
        tag_list_q[tag] <= push_list_in;
      end
    end
  end

  // Record which tagged node joined first
  // tag_earlier_q[tag] is set while both nodes sit in one list and this one
  // joined it first. A node pushed in the cycle its partner leaves has no
  // partner to follow.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_earlier_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < NumTags; tag++) begin
        if (tag_leave[0] || tag_leave[1]) begin
          tag_earlier_q[tag] <= 1'b0;
        end else if (tag_push[1-tag] && tag_listed_q[tag] && (tag_list_q[tag] == push_list_in)) begin
          tag_earlier_q[tag] <= 1'b1;
        end
      end
    end
  end

  // Membership matches the pushes, pops and removes
  for (genvar tag = 0; tag < NumTags; tag++) begin : gen_tag
    assert property (@(posedge clk) disable iff (!rst_n)
        node_listed_out[tag_node[tag]] == tag_listed_q[tag]);

    // Keep a list with a tagged member non-empty
    assert property (@(posedge clk) disable iff (!rst_n)
        !tag_listed_q[tag] || head_valid_out[tag_list_q[tag]]);

    // Show a tagged node at the head of its own list only
    for (genvar list = 0; list < NumLists; list++) begin : gen_list
      assert property (@(posedge clk) disable iff (!rst_n)
          !(head_valid_out[list] && (head_node_out[list] == tag_node[tag])) ||
          (tag_listed_q[tag] && (tag_list_q[tag] == list_t'(list))));
    end

    // Keep a later node behind an earlier one
    assert property (@(posedge clk) disable iff (!rst_n)
        !(tag_earlier_q[1-tag] && head_valid_out[tag_list_q[tag]] &&
          (head_node_out[tag_list_q[tag]] == tag_node[tag])));
  end

  // Induction invariants
  // Each list is walked from its head for NumNodes steps. The walk must end
  // at the tail over listed nodes whose prev links point back, every listed
  // node must sit on exactly one walk, and the tagged nodes must sit on the
  // walk of their own list in the order they joined. These read the list
  // registers of rim_list, the only internal names this harness uses.
  typedef logic [NodeWidth:0] position_t;

  node_t     [NumLists-1:0][NumNodes-1:0] walk_node;
  logic      [NumLists-1:0][NumNodes-1:0] walk_on;
  position_t [NumLists-1:0]               walk_length;
  position_t [ NumTags-1:0]               tag_position;
  position_t [NumNodes-1:0]               node_seen;

  // Walk each list one step per block, so that no signal feeds itself
  for (genvar list = 0; list < NumLists; list++) begin : gen_step_list
    for (genvar step = 0; step < NumNodes; step++) begin : gen_step
      node_t node;
      logic  on;

      if (step == 0) begin : gen_first
        assign node = u_list.list_head_q[list];
        assign on   = u_list.list_valid_q[list];
      end else begin : gen_next
        assign node = u_list.node_next_q[gen_step[step-1].node];
        assign on   = gen_step[step-1].on && (gen_step[step-1].node != u_list.list_tail_q[list]);
      end

      assign walk_node[list][step] = node;
      assign walk_on[list][step]   = on;
    end
  end

  always_comb begin
    node_seen = '0;
    tag_position = '0;
    for (int unsigned list = 0; list < NumLists; list++) begin
      walk_length[list] = '0;
      for (int unsigned step = 0; step < NumNodes; step++) begin
        if (walk_on[list][step]) begin
          walk_length[list] = walk_length[list] + 1'b1;
          node_seen[walk_node[list][step]] = node_seen[walk_node[list][step]] + 1'b1;
          for (int unsigned tag = 0; tag < NumTags; tag++) begin
            if (walk_node[list][step] == tag_node[tag]) begin
              tag_position[tag] = position_t'(step);
            end
          end
        end
      end
    end
  end

  for (genvar list = 0; list < NumLists; list++) begin : gen_walk
    for (genvar step = 0; step < NumNodes; step++) begin : gen_step
      always_comb begin
        if (rst_n && walk_on[list][step]) begin
          assert (u_list.node_listed_q[walk_node[list][step]]);
          if (step > 0) begin
            assert (u_list.node_prev_q[walk_node[list][step]] == walk_node[list][step-1]);
          end
          if (step == NumNodes - 1) begin
            assert (walk_node[list][step] == u_list.list_tail_q[list]);
          end
        end
      end
    end
  end

  for (genvar node = 0; node < NumNodes; node++) begin : gen_node
    always_comb begin
      if (rst_n) begin
        assert (node_seen[node] == position_t'(u_list.node_listed_q[node]));
      end
    end
  end

  for (genvar tag = 0; tag < NumTags; tag++) begin : gen_tag_walk
    always_comb begin
      if (rst_n && tag_listed_q[tag]) begin
        assert (u_list.list_valid_q[tag_list_q[tag]]);
        assert (walk_node[tag_list_q[tag]][tag_position[tag]] == tag_node[tag]);
        assert (walk_on[tag_list_q[tag]][tag_position[tag]]);
      end
      if (rst_n && tag_earlier_q[tag]) begin
        assert (tag_listed_q[0] && tag_listed_q[1] && (tag_list_q[0] == tag_list_q[1]) &&
                (tag_position[tag] < tag_position[1-tag]));
      end
    end
  end

endmodule
