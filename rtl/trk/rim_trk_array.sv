// Tracker array

module rim_trk_array
  import rim_pkg::*;
  import rim_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Events and shared inputs
    input entry_event_t  event_in     [NumTrackers],
    input entry_shared_t shared_in,
    input trk_vec_t      snoop_hit_in,
    input trk_vec_t      snoop_lock_in,

    // Registers and answers
    output entry_t        entry_out [NumTrackers],
    output entry_answer_t answer_out[NumTrackers],

    // Requests to the allocation and selection units
    output trk_vec_t     busy_out,
    output trk_vec_t     free_request_out,
    output trk_vec_t     park_out,
    output trk_vec_t     unpark_out,
    output ack_request_t ack_out          [NumTrackers],
    output wb_request_t  wb_out           [NumTrackers],
    output trk_vec_t     start_request_out
);

  localparam int unsigned GroupTrackers = 8;
  localparam int unsigned NumGroups = NumTrackers / GroupTrackers;

  if ((NumTrackers % GroupTrackers) != 0) begin : g_group_size_check
    $error("NumTrackers must be a multiple of GroupTrackers");
  end

  // Trackers in groups of eight
  // Each group is a module of its own, so a hierarchical synthesis maps the
  // next-state logic one group at a time instead of the whole array at once,
  // while simulation keeps one rolled loop per group.
  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    entry_event_t                      group_event      [GroupTrackers];
    logic          [GroupTrackers-1:0] group_snoop_hit;
    logic          [GroupTrackers-1:0] group_snoop_lock;
    entry_t                            group_entry      [GroupTrackers];
    entry_answer_t                     group_answer     [GroupTrackers];
    ack_request_t                      group_ack        [GroupTrackers];
    wb_request_t                       group_wb         [GroupTrackers];

    for (genvar member = 0; member < GroupTrackers; member++) begin : gen_member
      assign group_event[member] = event_in[group*GroupTrackers+member];
      assign entry_out[group*GroupTrackers+member] = group_entry[member];
      assign answer_out[group*GroupTrackers+member] = group_answer[member];
      assign ack_out[group*GroupTrackers+member] = group_ack[member];
      assign wb_out[group*GroupTrackers+member] = group_wb[member];
    end

    assign group_snoop_hit  = snoop_hit_in[group*GroupTrackers+:GroupTrackers];
    assign group_snoop_lock = snoop_lock_in[group*GroupTrackers+:GroupTrackers];

    rim_trk_group #(
        .GroupTrackers(GroupTrackers)
    ) u_group (
        .clk              (clk),
        .rst_n            (rst_n),
        .event_in         (group_event),
        .shared_in        (shared_in),
        .snoop_hit_in     (group_snoop_hit),
        .snoop_lock_in    (group_snoop_lock),
        .entry_out        (group_entry),
        .answer_out       (group_answer),
        .busy_out         (busy_out[group*GroupTrackers+:GroupTrackers]),
        .free_request_out (free_request_out[group*GroupTrackers+:GroupTrackers]),
        .park_out         (park_out[group*GroupTrackers+:GroupTrackers]),
        .unpark_out       (unpark_out[group*GroupTrackers+:GroupTrackers]),
        .ack_out          (group_ack),
        .wb_out           (group_wb),
        .start_request_out(start_request_out[group*GroupTrackers+:GroupTrackers])
    );
  end : g_group

endmodule
