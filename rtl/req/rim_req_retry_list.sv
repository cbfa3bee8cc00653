// Retry wait lists

module rim_req_retry_list #(
    parameter  int unsigned NumNodes  = 256,
    parameter  int unsigned NumLists  = 8,
    localparam int unsigned NodeWidth = (NumNodes > 1) ? $clog2(NumNodes) : 1,
    localparam int unsigned ListWidth = (NumLists > 1) ? $clog2(NumLists) : 1,
    localparam int unsigned NumPushes = 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear_in,
    input  logic [NumPushes-1:0]                push_valid_in,
    input  logic [NumPushes-1:0][ListWidth-1:0] push_list_in,
    input  logic [NumPushes-1:0][NodeWidth-1:0] push_node_in,
    input  logic                                pop_valid_in,
    input  logic [ListWidth-1:0]                pop_list_in,
    input  logic                                remove_valid_in,
    input  logic [NodeWidth-1:0]                remove_node_in,
    input  logic [ NumNodes-1:0]                remove_onehot_in,
    output logic [ NumLists-1:0]                head_valid_out,
    output logic [ NumLists-1:0][NodeWidth-1:0] head_node_out,
    output logic [ NumNodes-1:0]                node_listed_out
);

  // Same-cycle rules
  // The pop takes the head of its list as it stood at the start of the cycle,
  // and the remove takes its node out of whatever list holds it. Both pushes
  // then append to the tails of what is left, push 0 ahead of push 1 when both
  // go to one list. A push of a listed node and a pop of an empty list are
  // ignored. The caller removes only a listed node other than the one being
  // popped, and names it both by index and as a one-hot vector, so the remove
  // never waits for a listed-flag read or an index decode. The checker asserts
  // all three.

  typedef logic [NodeWidth-1:0] node_t;
  typedef logic [ListWidth-1:0] list_t;

  // Per-list state
  logic  [NumLists-1:0] list_valid_q;
  node_t                list_head_q   [NumLists];
  node_t                list_tail_q   [NumLists];

  // Per-node state
  // Links are read only while their node is listed and its neighbour exists,
  // so they are datapath and stay unreset. They are packed arrays so that
  // synthesis keeps one register per node. As unpacked arrays they become a
  // memory with one write port per node, whose port priorities Yosys does not
  // finish sorting out at 256 nodes.
  logic  [NumNodes-1:0] node_listed_q;
  node_t [NumNodes-1:0] node_next_q;
  node_t [NumNodes-1:0] node_prev_q;

  // Pop side
  logic                 pop_fire;
  node_t                pop_head;
  node_t                pop_head_next;
  logic                 pop_single;

  assign pop_fire = pop_valid_in & list_valid_q[pop_list_in] & ~clear_in;
  assign pop_head = list_head_q[pop_list_in];
  assign pop_head_next = node_next_q[pop_head];
  assign pop_single = (pop_head == list_tail_q[pop_list_in]);

  // List ends by node
  logic [NumNodes-1:0] node_is_head;
  logic [NumNodes-1:0] node_is_tail;

  always_comb begin
    node_is_head = '0;
    node_is_tail = '0;
    for (int unsigned list = 0; list < NumLists; list++) begin
      if (list_valid_q[list]) begin
        node_is_head[list_head_q[list]] = 1'b1;
        node_is_tail[list_tail_q[list]] = 1'b1;
      end
    end
  end

  // Remove side
  logic                 remove_fire;
  node_t                remove_prev;
  node_t                remove_next;
  logic  [NumLists-1:0] remove_is_head;
  logic  [NumLists-1:0] remove_is_tail;
  logic                 remove_second;
  logic  [NumNodes-1:0] remove_prev_match;
  logic  [NumNodes-1:0] remove_next_match;

  assign remove_fire = remove_valid_in & ~clear_in;

  // Read the removed node's links
  // Each link bit is one AND-OR tree over the one-hot vector, so the read does
  // not wait for the index and a multiplexer over every node.
  always_comb begin
    for (int unsigned link_bit = 0; link_bit < NodeWidth; link_bit++) begin
      logic [NumNodes-1:0] prev_bits;
      logic [NumNodes-1:0] next_bits;
      for (int unsigned node = 0; node < NumNodes; node++) begin
        prev_bits[node] = node_prev_q[node][link_bit];
        next_bits[node] = node_next_q[node][link_bit];
      end
      remove_prev[link_bit] = |(remove_onehot_in & prev_bits);
      remove_next[link_bit] = |(remove_onehot_in & next_bits);
    end
  end

  // Find the removed node's neighbours
  // Every node compares its own links with the removed index, which gives the
  // nodes to relink without decoding a link read through the index. Only a
  // listed node that is not a tail has a next, and only one that is not a head
  // has a previous node, so stale links never match.
  always_comb begin
    for (int unsigned node = 0; node < NumNodes; node++) begin
      remove_prev_match[node] = node_listed_q[node] & ~node_is_tail[node] &
          (node_next_q[node] == remove_node_in);
      remove_next_match[node] = node_listed_q[node] & ~node_is_head[node] &
          (node_prev_q[node] == remove_node_in);
    end
  end

  // Find the list ends the removed node sits on
  // A node is in one list only, so matching a list's head or tail also names
  // its list and no per-node list number is kept.
  always_comb begin
    for (int unsigned list = 0; list < NumLists; list++) begin
      remove_is_head[list] = list_valid_q[list] & (list_head_q[list] == remove_node_in);
      remove_is_tail[list] = list_valid_q[list] & (list_tail_q[list] == remove_node_in);
    end
  end

  assign remove_second = remove_fire & pop_fire & ~pop_single & (remove_node_in == pop_head_next);

  // Push side
  logic [NumPushes-1:0] push_fire;
  logic                 push_chained;

  assign push_fire[0] = push_valid_in[0] & ~node_listed_q[push_node_in[0]] & ~clear_in;
  assign push_fire[1] = push_valid_in[1] & ~node_listed_q[push_node_in[1]] & ~clear_in &
      ~(push_fire[0] & (push_node_in[1] == push_node_in[0]));
  assign push_chained = push_fire[0] & push_fire[1] & (push_list_in[0] == push_list_in[1]);

  // List updates
  logic  [NumLists-1:0] list_enable;
  logic  [NumLists-1:0] list_valid_next;
  node_t                list_head_next  [NumLists];
  node_t                list_tail_next  [NumLists];
  logic  [NumLists-1:0] middle_valid;
  node_t                middle_head     [NumLists];
  node_t                middle_tail     [NumLists];

  always_comb begin
    for (int unsigned list = 0; list < NumLists; list++) begin
      logic pop_here;
      logic remove_head_here;
      logic remove_tail_here;
      logic push_first_here;
      logic push_second_here;

      pop_here = pop_fire & (pop_list_in == list_t'(list));
      remove_head_here = remove_fire & remove_is_head[list];
      remove_tail_here = remove_fire & remove_is_tail[list];
      push_first_here = push_fire[0] & (push_list_in[0] == list_t'(list));
      push_second_here = push_fire[1] & (push_list_in[1] == list_t'(list));

      // Take out the popped and removed nodes
      middle_valid[list] = list_valid_q[list];
      middle_head[list] = list_head_q[list];
      middle_tail[list] = list_tail_q[list];

      if (pop_here) begin
        if (pop_single) begin
          middle_valid[list] = 1'b0;
        end else if (remove_second) begin
          if (remove_tail_here) begin
            middle_valid[list] = 1'b0;
          end else begin
            middle_head[list] = remove_next;
          end
        end else begin
          middle_head[list] = pop_head_next;
          if (remove_tail_here) begin
            middle_tail[list] = remove_prev;
          end
        end
      end else if (remove_head_here) begin
        if (remove_tail_here) begin
          middle_valid[list] = 1'b0;
        end else begin
          middle_head[list] = remove_next;
        end
      end else if (remove_tail_here) begin
        middle_tail[list] = remove_prev;
      end

      // Append the pushed nodes
      list_valid_next[list] = middle_valid[list] | push_first_here | push_second_here;

      if (middle_valid[list]) begin
        list_head_next[list] = middle_head[list];
      end else if (push_first_here) begin
        list_head_next[list] = push_node_in[0];
      end else begin
        list_head_next[list] = push_node_in[1];
      end

      if (push_second_here) begin
        list_tail_next[list] = push_node_in[1];
      end else if (push_first_here) begin
        list_tail_next[list] = push_node_in[0];
      end else begin
        list_tail_next[list] = middle_tail[list];
      end

      list_enable[list] = pop_here | remove_head_here | remove_tail_here | push_first_here |
          push_second_here;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_q <= '0;
    end else if (clear_in) begin
      list_valid_q <= '0;
    end else begin
      for (int unsigned list = 0; list < NumLists; list++) begin
        if (list_enable[list]) begin
          list_valid_q[list] <= list_valid_next[list];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned list = 0; list < NumLists; list++) begin
        list_head_q[list] <= '0;
        list_tail_q[list] <= '0;
      end
    end else begin
      for (int unsigned list = 0; list < NumLists; list++) begin
        if (list_enable[list]) begin
          list_head_q[list] <= list_head_next[list];
          list_tail_q[list] <= list_tail_next[list];
        end
      end
    end
  end

  // Link writes
  // A push links behind its list's tail after the pop and the remove, which
  // is the removed node's previous node when the remove took the tail. That
  // node also takes the unlink of the removed tail, and the push link wins
  // because the removed node's next is stale.
  logic  [NumPushes-1:0]               push_link;
  node_t [NumPushes-1:0]               push_link_tail;
  node_t [NumPushes-1:0]               push_tail;
  logic  [NumPushes-1:0]               push_tail_removed;
  logic  [NumPushes-1:0][NumNodes-1:0] push_onehot;
  logic  [NumPushes-1:0][NumNodes-1:0] push_target;

  always_comb begin
    for (int unsigned slot = 0; slot < NumPushes; slot++) begin
      push_onehot[slot] = NumNodes'(1) << push_node_in[slot];
      push_tail[slot] = list_tail_q[push_list_in[slot]];
      push_tail_removed[slot] = remove_fire & remove_is_tail[push_list_in[slot]];
      push_target[slot] = push_tail_removed[slot] ? remove_prev_match :
          NumNodes'(1) << push_tail[slot];
    end

    // Link push 1 behind push 0 when both go to one list
    if (push_chained) begin
      push_target[1] = push_onehot[0];
    end
  end

  assign push_link[0] = push_fire[0] & middle_valid[push_list_in[0]];
  assign push_link_tail[0] = middle_tail[push_list_in[0]];
  assign push_link[1] = push_fire[1] & (push_chained | middle_valid[push_list_in[1]]);
  assign push_link_tail[1] = push_chained ? push_node_in[0] : middle_tail[push_list_in[1]];

  // Write each node's links from one-hot enables
  always_ff @(posedge clk) begin
    for (int unsigned node = 0; node < NumNodes; node++) begin
      if (push_link[0] & push_target[0][node]) begin
        node_next_q[node] <= push_node_in[0];
      end else if (push_link[1] & push_target[1][node]) begin
        node_next_q[node] <= push_node_in[1];
      end else if (remove_fire & remove_prev_match[node]) begin
        node_next_q[node] <= remove_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned node = 0; node < NumNodes; node++) begin
      if (push_fire[0] & push_onehot[0][node]) begin
        node_prev_q[node] <= push_link_tail[0];
      end else if (push_fire[1] & push_onehot[1][node]) begin
        node_prev_q[node] <= push_link_tail[1];
      end else if (remove_fire & remove_next_match[node]) begin
        node_prev_q[node] <= remove_prev;
      end
    end
  end

  // Listed flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_listed_q <= '0;
    end else if (clear_in) begin
      node_listed_q <= '0;
    end else begin
      for (int unsigned node = 0; node < NumNodes; node++) begin
        if ((push_fire[0] & push_onehot[0][node]) | (push_fire[1] & push_onehot[1][node])) begin
          node_listed_q[node] <= 1'b1;
        end else if ((pop_fire & (pop_head == node_t'(node))) |
                     (remove_fire & remove_onehot_in[node])) begin
          node_listed_q[node] <= 1'b0;
        end
      end
    end
  end

  // Outputs
  assign head_valid_out  = list_valid_q;
  assign node_listed_out = node_listed_q;

  always_comb begin
    for (int unsigned list = 0; list < NumLists; list++) begin
      head_node_out[list] = list_head_q[list];
    end
  end

endmodule
