// Round-robin pick of two trackers

module rim_req_pick
  import rim_pkg::*;
  import rim_req_pkg::*;
(
    input  trk_vec_t   request_in,
    input  trk_vec_t   above_in,
    output pick_pair_t pick_out
);

  // Two picks in tracker order
  // Each group finds its two lowest requests on either side of the pointer,
  // and the groups that hold any are then ranked the same way. The two lowest
  // of a side are the first two of its lowest group, or the first of each of
  // its two lowest groups.
  typedef struct packed {
    logic   first_valid;
    place_t first;
    logic   second_valid;
    place_t second;
  } place_pair_t;

  typedef struct packed {
    logic   first_valid;
    group_t first;
    logic   second_valid;
    group_t second;
  } group_pair_t;

  place_pair_t [NumGroups-1:0] upper_place;
  place_pair_t [NumGroups-1:0] lower_place;
  group_vec_t                  upper_any;
  group_vec_t                  lower_any;
  group_pair_t                 upper_group;
  group_pair_t                 lower_group;
  pick_pair_t                  upper;
  pick_pair_t                  lower;

  // Rank the requests inside each group
  for (genvar group = 0; group < NumGroups; group++) begin : gen_group
    place_vec_t request;
    place_vec_t above;

    assign request = request_in[group*GroupSize+:GroupSize];
    assign above   = above_in[group*GroupSize+:GroupSize];

    rim_req_lowest_two #(
        .Width(GroupSize)
    ) u_upper_place (
        .request_in      (request & above),
        .first_valid_out (upper_place[group].first_valid),
        .first_index_out (upper_place[group].first),
        .second_valid_out(upper_place[group].second_valid),
        .second_index_out(upper_place[group].second)
    );

    rim_req_lowest_two #(
        .Width(GroupSize)
    ) u_lower_place (
        .request_in      (request & ~above),
        .first_valid_out (lower_place[group].first_valid),
        .first_index_out (lower_place[group].first),
        .second_valid_out(lower_place[group].second_valid),
        .second_index_out(lower_place[group].second)
    );

    assign upper_any[group] = upper_place[group].first_valid;
    assign lower_any[group] = lower_place[group].first_valid;
  end

  // Rank the groups
  rim_req_lowest_two #(
      .Width(NumGroups)
  ) u_upper_group (
      .request_in      (upper_any),
      .first_valid_out (upper_group.first_valid),
      .first_index_out (upper_group.first),
      .second_valid_out(upper_group.second_valid),
      .second_index_out(upper_group.second)
  );

  rim_req_lowest_two #(
      .Width(NumGroups)
  ) u_lower_group (
      .request_in      (lower_any),
      .first_valid_out (lower_group.first_valid),
      .first_index_out (lower_group.first),
      .second_valid_out(lower_group.second_valid),
      .second_index_out(lower_group.second)
  );

  // Join group and place
  function automatic pick_pair_t join_pair(place_pair_t [NumGroups-1:0] place, group_pair_t group);
    pick_pair_t pair;
    pair.first_valid = group.first_valid;
    pair.first = {group.first, place[group.first].first};
    if (place[group.first].second_valid) begin
      pair.second_valid = 1'b1;
      pair.second = {group.first, place[group.first].second};
    end else begin
      pair.second_valid = group.second_valid;
      pair.second = {group.second, place[group.second].first};
    end
    return pair;
  endfunction

  assign upper = join_pair(upper_place, upper_group);
  assign lower = join_pair(lower_place, lower_group);

  // Take the upper side first
  // Requests above the pointer come first, then those at or below it.
  always_comb begin
    if (upper.second_valid) begin
      pick_out = upper;
    end else if (upper.first_valid) begin
      pick_out.first_valid = 1'b1;
      pick_out.first = upper.first;
      pick_out.second_valid = lower.first_valid;
      pick_out.second = lower.first;
    end else begin
      pick_out = lower;
    end
  end

endmodule
