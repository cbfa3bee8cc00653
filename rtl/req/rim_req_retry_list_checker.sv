// Retry wait list checker

module rim_req_retry_list_checker #(
    parameter  int unsigned NumNodes  = 256,
    parameter  int unsigned NumLists  = 8,
    localparam int unsigned NodeWidth = (NumNodes > 1) ? $clog2(NumNodes) : 1,
    localparam int unsigned ListWidth = (NumLists > 1) ? $clog2(NumLists) : 1,
    localparam int unsigned NumPushes = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                clear_in,
    input logic [NumPushes-1:0]                push_valid_in,
    input logic [NumPushes-1:0][ListWidth-1:0] push_list_in,
    input logic [NumPushes-1:0][NodeWidth-1:0] push_node_in,
    input logic                                pop_valid_in,
    input logic [ListWidth-1:0]                pop_list_in,
    input logic                                remove_valid_in,
    input logic [NodeWidth-1:0]                remove_node_in,
    input logic [ NumNodes-1:0]                remove_onehot_in,
    input logic [ NumLists-1:0]                head_valid_out,
    input logic [ NumLists-1:0][NodeWidth-1:0] head_node_out,
    input logic [ NumNodes-1:0]                node_listed_out,
    input logic [NumPushes-1:0]                push_fire,
    input logic                                pop_fire,
    input logic                                remove_fire,
    input logic [ NumNodes-1:0]                node_is_head,
    input logic [ NumNodes-1:0]                node_is_tail,
    input logic [ NumNodes-1:0][NodeWidth-1:0] node_next_q,
    input logic [ NumNodes-1:0][NodeWidth-1:0] node_prev_q
);

  localparam int unsigned LengthWidth = $clog2(NumNodes + 1);

  typedef logic [LengthWidth-1:0] length_t;

  // Shadow membership
  // The checker keeps each node's list and each list's length from the port
  // traffic, so the invariants below compare two views of the same lists.
  logic    [ListWidth-1:0] node_list_q  [NumNodes];
  length_t                 list_length_q[NumLists];
  logic    [ListWidth-1:0] remove_list;
  length_t                 listed_total;
  length_t                 length_total;

  assign remove_list = node_list_q[remove_node_in];

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NumPushes; slot++) begin
      if (push_fire[slot]) begin
        node_list_q[push_node_in[slot]] <= push_list_in[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned list = 0; list < NumLists; list++) begin
        list_length_q[list] <= '0;
      end
    end else if (clear_in) begin
      for (int unsigned list = 0; list < NumLists; list++) begin
        list_length_q[list] <= '0;
      end
    end else begin
      for (int unsigned list = 0; list < NumLists; list++) begin
        list_length_q[list] <= list_length_q[list]
            + LengthWidth'(push_fire[0] && (push_list_in[0] == ListWidth'(list)))
            + LengthWidth'(push_fire[1] && (push_list_in[1] == ListWidth'(list)))
            - LengthWidth'(pop_fire && (pop_list_in == ListWidth'(list)))
            - LengthWidth'(remove_fire && (remove_list == ListWidth'(list)));
      end
    end
  end

  always_comb begin
    listed_total = '0;
    length_total = '0;
    for (int unsigned node = 0; node < NumNodes; node++) begin
      listed_total = listed_total + LengthWidth'(node_listed_out[node]);
    end
    for (int unsigned list = 0; list < NumLists; list++) begin
      length_total = length_total + list_length_q[list];
    end
  end

  // Arrival order
  // Every push gets a rising sequence number, and each list's head must carry
  // the lowest number among the members of its list.
  logic [31:0] push_sequence_q;
  logic [31:0] node_sequence_q [NumNodes];
  logic [31:0] list_oldest     [NumLists];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_sequence_q <= '0;
    end else begin
      push_sequence_q <= push_sequence_q + 32'(push_fire[0]) + 32'(push_fire[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (push_fire[0]) begin
      node_sequence_q[push_node_in[0]] <= push_sequence_q;
    end
    if (push_fire[1]) begin
      node_sequence_q[push_node_in[1]] <= push_sequence_q + 32'(push_fire[0]);
    end
  end

  always_comb begin
    for (int unsigned list = 0; list < NumLists; list++) begin
      list_oldest[list] = '1;
      for (int unsigned node = 0; node < NumNodes; node++) begin
        if (node_listed_out[node] && node_list_q[node] == ListWidth'(list) &&
            node_sequence_q[node] < list_oldest[list]) begin
          list_oldest[list] = node_sequence_q[node];
        end
      end
    end
  end

  // Link invariants
  // The remove finds its neighbours by comparing every node's links, which is
  // right only while each listed node that is not a tail points to a listed
  // node of its list that points back, and the same going back.
  logic                 links_broken;
  logic [NodeWidth-1:0] links_broken_node;

  always_comb begin
    links_broken = 1'b0;
    links_broken_node = '0;
    for (int unsigned node = 0; node < NumNodes; node++) begin
      logic [NodeWidth-1:0] next;
      logic [NodeWidth-1:0] prev;
      next = node_next_q[node];
      prev = node_prev_q[node];
      if (node_listed_out[node] && !node_is_tail[node] &&
          !(node_listed_out[next] && !node_is_head[next] && node_prev_q[next] == NodeWidth'(node) &&
            node_list_q[next] == node_list_q[node])) begin
        links_broken = 1'b1;
        links_broken_node = NodeWidth'(node);
      end
      if (node_listed_out[node] && !node_is_head[node] &&
          !(node_listed_out[prev] && !node_is_tail[prev] && node_next_q[prev] == NodeWidth'(node) &&
            node_list_q[prev] == node_list_q[node])) begin
        links_broken = 1'b1;
        links_broken_node = NodeWidth'(node);
      end
    end
  end

  // These assertions sample the reset level at the clock on purpose, and the
  // linter would report that as a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // Legal requests
  for (genvar slot = 0; slot < NumPushes; slot++) begin : gen_push
    assert property (@(posedge clk) disable iff (!rst_n || clear_in)
        push_valid_in[slot] |-> !node_listed_out[push_node_in[slot]])
    else $error("rim_req_retry_list: push of listed node %0d", push_node_in[slot]);
  end

  assert property (@(posedge clk) disable iff (!rst_n || clear_in)
      push_valid_in[0] && push_valid_in[1] |-> push_node_in[0] != push_node_in[1])
  else $error("rim_req_retry_list: one node pushed twice");

  assert property (@(posedge clk) disable iff (!rst_n || clear_in)
      pop_valid_in |-> head_valid_out[pop_list_in])
  else $error("rim_req_retry_list: pop of empty list %0d", pop_list_in);

  assert property (@(posedge clk) disable iff (!rst_n || clear_in)
      remove_valid_in |-> node_listed_out[remove_node_in])
  else $error("rim_req_retry_list: remove of unlisted node %0d", remove_node_in);

  assert property (@(posedge clk) disable iff (!rst_n || clear_in)
      remove_valid_in && pop_valid_in |-> remove_node_in != head_node_out[pop_list_in])
  else $error("rim_req_retry_list: remove of the node being popped");

  assert property (@(posedge clk) disable iff (!rst_n || clear_in)
      remove_valid_in |-> remove_onehot_in == NumNodes'(1) << remove_node_in)
  else $error("rim_req_retry_list: remove one-hot vector does not name node %0d", remove_node_in);

  // Membership invariants
  assert property (@(posedge clk) disable iff (!rst_n) listed_total == length_total)
  else
    $error("rim_req_retry_list: %0d nodes listed but lists hold %0d", listed_total, length_total);

  assert property (@(posedge clk) disable iff (!rst_n) !links_broken)
  else
    $error("rim_req_retry_list: links of node %0d do not match its neighbours", links_broken_node);

  for (genvar list = 0; list < NumLists; list++) begin : gen_list
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid_out[list] == (list_length_q[list] != '0))
    else $error("rim_req_retry_list: list %0d head valid disagrees with its length", list);

    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid_out[list] |-> node_listed_out[head_node_out[list]] &&
        node_list_q[head_node_out[list]] == ListWidth'(unsigned'(list)))
    else $error("rim_req_retry_list: head of list %0d is not a member", list);

    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid_out[list] |-> node_sequence_q[head_node_out[list]] == list_oldest[list])
    else $error("rim_req_retry_list: head of list %0d is not its oldest member", list);
  end

  // Same-cycle cases
  cover property (@(posedge clk) disable iff (!rst_n) push_fire[0] && push_fire[1] &&
      push_list_in[0] == push_list_in[1]);
  cover property (@(posedge clk) disable iff (!rst_n) pop_fire && remove_fire && push_fire[0] &&
      remove_list == pop_list_in && push_list_in[0] == pop_list_in);
  cover property (@(posedge clk) disable iff (!rst_n) remove_fire && push_fire[0] &&
      node_is_tail[remove_node_in] && !node_is_head[remove_node_in] &&
      remove_list == push_list_in[0]);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rim_req_retry_list rim_req_retry_list_checker #(
    .NumNodes(NumNodes),
    .NumLists(NumLists)
) u_rim_req_retry_list_checker (
    .clk(clk),
    .rst_n(rst_n),
    .clear_in(clear_in),
    .push_valid_in(push_valid_in),
    .push_list_in(push_list_in),
    .push_node_in(push_node_in),
    .pop_valid_in(pop_valid_in),
    .pop_list_in(pop_list_in),
    .remove_valid_in(remove_valid_in),
    .remove_node_in(remove_node_in),
    .remove_onehot_in(remove_onehot_in),
    .head_valid_out(head_valid_out),
    .head_node_out(head_node_out),
    .node_listed_out(node_listed_out),
    .push_fire(push_fire),
    .pop_fire(pop_fire),
    .remove_fire(remove_fire),
    .node_is_head(node_is_head),
    .node_is_tail(node_is_tail),
    .node_next_q(node_next_q),
    .node_prev_q(node_prev_q)
);
