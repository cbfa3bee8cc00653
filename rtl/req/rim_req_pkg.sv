// Request issue definitions

package rim_req_pkg;

  import rim_pkg::*;

  // Tracker groups of the pickers
  // The lower half of the tracker index places a tracker in its group and the
  // upper half names the group, so the Large build has 16 groups of 16.
  localparam int unsigned PlaceWidth = (TrkIdxWidth + 1) / 2;
  localparam int unsigned GroupWidth = TrkIdxWidth - PlaceWidth;
  localparam int unsigned GroupSize = 1 << PlaceWidth;
  localparam int unsigned NumGroups = 1 << GroupWidth;

  typedef logic [PlaceWidth-1:0] place_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [GroupSize-1:0] place_vec_t;
  typedef logic [NumGroups-1:0] group_vec_t;

  // Two picks from one request vector
  typedef struct packed {
    logic     first_valid;
    trk_idx_t first;
    logic     second_valid;
    trk_idx_t second;
  } pick_pair_t;

endpackage
