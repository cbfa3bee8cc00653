// Ordering unit definitions

package rim_order_pkg;

  import rim_pkg::*;

  // Window and slots
  localparam int unsigned WindowDepth = 4;
  localparam int unsigned WindowIndexWidth = $clog2(WindowDepth);
  localparam int unsigned WindowCountWidth = $clog2(WindowDepth + 1);
  localparam int unsigned SlotCount = 2;
  localparam int unsigned FenceEventCount = 2;
  localparam int unsigned RecordEventCount = 4;
  localparam int unsigned EntryCodeWidth = 3;

  // A link read returns the next entry and the one after it
  localparam int unsigned LinksPerRead = 2;
  localparam int unsigned FetchCountWidth = $clog2(LinksPerRead + 1);

  // List lengths and arrival numbers
  // Listed entries of one stream span fewer than NumTrackers arrival numbers,
  // so one bit more than the tracker index keeps the modular compare exact.
  localparam int unsigned LengthWidth = TrkIdxWidth + 1;
  localparam int unsigned ArrivalWidth = TrkIdxWidth + 1;

  typedef logic [WindowIndexWidth-1:0] window_index_t;
  typedef logic [WindowCountWidth-1:0] window_count_t;
  typedef logic [LengthWidth-1:0] list_length_t;
  typedef logic [ArrivalWidth-1:0] arrival_t;
  typedef logic [FetchCountWidth-1:0] fetch_count_t;

  typedef trk_idx_t [WindowDepth-1:0] window_t;

  // Link read port
  typedef struct packed {
    logic valid;
    stream_t stream;
    trk_idx_t addr;
    fetch_count_t count;
  } fetch_port_t;

  // Entry action codes
  typedef enum logic [EntryCodeWidth-1:0] {
    CODE_IDLE    = 3'd0,
    CODE_PASS    = 3'd1,
    CODE_COMMIT  = 3'd2,
    CODE_START   = 3'd3,
    CODE_RELEASE = 3'd4,
    CODE_FAIL    = 3'd5
  } entry_code_e;

  // Entry joining the lists
  typedef struct packed {
    logic valid;
    logic listed;
    trk_idx_t idx;
    stream_t stream;
    axi_id_t id;
    piece_kind_e kind;
    order_class_e order_class;
    wr_burst_id_t burst;
  } join_entry_t;

  // Join stage payload, qualified by its own valid flop
  typedef struct packed {
    logic listed;
    trk_idx_t idx;
    stream_t stream;
    axi_id_t id;
    piece_kind_e kind;
    order_class_e order_class;
    wr_burst_id_t burst;
  } join_data_t;

  // Grant slot
  typedef struct packed {
    logic valid;
    trk_idx_t idx;
    logic pop;
    logic grant;
    grant_kind_e kind;
  } slot_action_t;

  // Entry facts for an error event
  typedef struct packed {
    stream_t stream;
    arrival_t arrival;
    logic listed;
    logic resolved;
  } entry_info_t;

  // Fence marking request
  typedef struct packed {
    logic valid;
    stream_t stream;
    arrival_t arrival;
    logic unlisted;
  } fence_event_t;

  // Piece resolution
  typedef struct packed {
    logic valid;
    trk_idx_t idx;
    logic failed;
  } resolve_event_t;

  // Burst record count update
  typedef struct packed {
    logic valid;
    wr_burst_id_t record;
    logic failed;
  } record_event_t;

  // Entry code of one tracker
  function automatic entry_code_e entry_code(input logic resolved, input logic permitted,
                                             input logic marked, input logic is_read,
                                             input logic commit_ready, input logic start_ready);
    entry_code_e code;
    if (resolved) begin
      code = CODE_PASS;
    end else if (permitted) begin
      code = CODE_IDLE;
    end else if (marked) begin
      code = CODE_FAIL;
    end else if (is_read) begin
      code = CODE_RELEASE;
    end else if (commit_ready) begin
      code = CODE_COMMIT;
    end else if (start_ready) begin
      code = CODE_START;
    end else begin
      code = CODE_IDLE;
    end
    return code;
  endfunction

  // Codes that take the entry off its stream list
  function automatic logic code_pops(input entry_code_e code);
    return (code == CODE_PASS) || (code == CODE_COMMIT) || (code == CODE_RELEASE) ||
        (code == CODE_FAIL);
  endfunction

  // Slot for a window entry
  function automatic slot_action_t code_slot(input logic valid, input trk_idx_t idx,
                                             input entry_code_e code);
    slot_action_t slot;
    slot.valid = valid && (code != CODE_IDLE);
    slot.idx   = idx;
    slot.pop   = code_pops(code);
    slot.grant = (code != CODE_PASS) && (code != CODE_IDLE);
    unique case (code)
      CODE_START: slot.kind = GRANT_START;
      CODE_RELEASE: slot.kind = GRANT_READ_RELEASE;
      CODE_FAIL: slot.kind = GRANT_FAIL;
      default: slot.kind = GRANT_COMMIT;
    endcase
    return slot;
  endfunction

  // Arrival order of two listed entries
  function automatic logic arrival_later(input arrival_t value, input arrival_t reference);
    arrival_t difference;
    difference = value - reference;
    return (difference != '0) && !difference[ArrivalWidth-1];
  endfunction

endpackage
