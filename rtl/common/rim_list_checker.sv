// Linked list checker

module rim_list_checker #(
    parameter  int unsigned NumNodes  = 256,
    parameter  int unsigned NumLists  = 8,
    localparam int unsigned NodeWidth = (NumNodes > 1) ? $clog2(NumNodes) : 1,
    localparam int unsigned ListWidth = (NumLists > 1) ? $clog2(NumLists) : 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                push_valid_in,
    input logic [ListWidth-1:0]                push_list_in,
    input logic [NodeWidth-1:0]                push_node_in,
    input logic                                pop_valid_in,
    input logic [ListWidth-1:0]                pop_list_in,
    input logic                                remove_valid_in,
    input logic [NodeWidth-1:0]                remove_node_in,
    input logic [ NumLists-1:0]                head_valid_out,
    input logic [ NumLists-1:0][NodeWidth-1:0] head_node_out,
    input logic [ NumNodes-1:0]                node_listed_out
);

  localparam int unsigned LengthWidth = $clog2(NumNodes + 1);

  typedef logic [LengthWidth-1:0] length_t;

  // Shadow membership
  // The checker keeps each node's list and each list's length from the port
  // traffic, so the invariants below compare two views of the same lists.
  logic    [ListWidth-1:0] node_list_q  [NumNodes];
  length_t                 list_length_q[NumLists];
  logic                    push_fire;
  logic                    pop_fire;
  logic    [NodeWidth-1:0] pop_node;
  logic                    remove_same;
  logic                    remove_fire;
  logic    [ListWidth-1:0] remove_list;
  length_t                 listed_total;
  length_t                 length_total;

  assign push_fire = push_valid_in && !node_listed_out[push_node_in];
  assign pop_fire = pop_valid_in && head_valid_out[pop_list_in];
  assign pop_node = head_node_out[pop_list_in];
  assign remove_same = pop_fire && (remove_node_in == pop_node);
  assign remove_fire = remove_valid_in && node_listed_out[remove_node_in] && !remove_same;
  assign remove_list = node_list_q[remove_node_in];

  always_ff @(posedge clk) begin
    if (push_fire) begin
      node_list_q[push_node_in] <= push_list_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned list = 0; list < NumLists; list++) begin
        list_length_q[list] <= '0;
      end
    end else begin
      for (int unsigned list = 0; list < NumLists; list++) begin
        list_length_q[list] <= list_length_q[list]
            + LengthWidth'(push_fire && (push_list_in == ListWidth'(list)))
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

  // These assertions sample the reset level at the clock on purpose, and the
  // linter would report that as a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // Legal requests
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid_in |-> 32'(push_list_in) < NumLists)
  else $error("rim_list: push to list %0d out of range", push_list_in);

  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_in |-> 32'(pop_list_in) < NumLists)
  else $error("rim_list: pop of list %0d out of range", pop_list_in);

  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid_in |-> !node_listed_out[push_node_in])
  else $error("rim_list: push of listed node %0d", push_node_in);

  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_in |-> head_valid_out[pop_list_in])
  else $error("rim_list: pop of empty list %0d", pop_list_in);

  assert property (@(posedge clk) disable iff (!rst_n)
      remove_valid_in |-> node_listed_out[remove_node_in])
  else $error("rim_list: remove of unlisted node %0d", remove_node_in);

  // Membership invariants
  assert property (@(posedge clk) disable iff (!rst_n) listed_total == length_total)
  else $error("rim_list: %0d nodes listed but lists hold %0d", listed_total, length_total);

  for (genvar list = 0; list < NumLists; list++) begin : gen_list
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid_out[list] == (list_length_q[list] != '0))
    else $error("rim_list: list %0d head valid disagrees with its length", list);

    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid_out[list] |-> node_listed_out[head_node_out[list]] &&
        node_list_q[head_node_out[list]] == ListWidth'(unsigned'(list)))
    else $error("rim_list: head of list %0d is not a member", list);
  end

  // Lists keep push order
  // Every push gets a sequence number, and no member of a list may be older
  // than its head, so no node is skipped or overtaken.
  localparam int unsigned SequenceWidth = 32;

  typedef logic [SequenceWidth-1:0] sequence_t;

  sequence_t                push_count_q;
  sequence_t                node_sequence_q [NumNodes];
  logic      [NumLists-1:0] older_than_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count_q <= '0;
    end else if (push_fire) begin
      push_count_q <= push_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push_fire) begin
      node_sequence_q[push_node_in] <= push_count_q;
    end
  end

  always_comb begin
    for (int unsigned list = 0; list < NumLists; list++) begin
      older_than_head[list] = 1'b0;
      for (int unsigned node = 0; node < NumNodes; node++) begin
        if (node_listed_out[node] && (node_list_q[node] == ListWidth'(list)) &&
            (node_sequence_q[node] < node_sequence_q[head_node_out[list]])) begin
          older_than_head[list] = 1'b1;
        end
      end
    end
  end

  for (genvar list = 0; list < NumLists; list++) begin : gen_order
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid_out[list] |-> !older_than_head[list])
    else $error("rim_list: list %0d has a member older than its head", list);
  end

  // Same-cycle cases
  cover property (@(posedge clk) disable iff (!rst_n) pop_fire && remove_valid_in && remove_same);
  cover property (@(posedge clk) disable iff (!rst_n) pop_fire && remove_fire && push_fire &&
      remove_list == pop_list_in && push_list_in == pop_list_in);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rim_list rim_list_checker #(
    .NumNodes(NumNodes),
    .NumLists(NumLists)
) u_rim_list_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid_in(push_valid_in),
    .push_list_in(push_list_in),
    .push_node_in(push_node_in),
    .pop_valid_in(pop_valid_in),
    .pop_list_in(pop_list_in),
    .remove_valid_in(remove_valid_in),
    .remove_node_in(remove_node_in),
    .head_valid_out(head_valid_out),
    .head_node_out(head_node_out),
    .node_listed_out(node_listed_out)
);
