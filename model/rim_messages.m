-- Coherent port message model

const
  -- The bridge escalates after four losses. Two losses reach the same
  -- escalation paths at a fraction of the state space.
  LOSS_LIMIT: 2;

  -- Grants the home may owe or have outstanding at one time
  CREDIT_LIMIT: 2;

type
  piece_t: 0..3;
  line_t: 0..1;
  stream_t: 0..1;
  position_t: 0..1;
  byte_t: 0..2;
  loss_t: 0..LOSS_LIMIT;
  credit_t: 0..CREDIT_LIMIT;
  queue_index_t: 0..3;
  queue_count_t: 0..4;

  line_value_t: record
    low: byte_t;
    high: byte_t;
  end;

  piece_kind_t: enum { PIECE_PARTIAL, PIECE_FULL, PIECE_ATOMIC };

  arrival_t: enum { STREAM_0_FIRST, STREAM_1_FIRST, HEADS_FIRST };

  tracker_state_t: enum {
    TRK_CHAINED,
    TRK_READY,
    TRK_ACQUIRE_SENT,
    TRK_ACQUIRE_REFUSED,
    TRK_OWNED,
    TRK_COMMITTED,
    TRK_WRITEBACK_SENT,
    TRK_WRITEBACK_DATA,
    TRK_PARTIAL_DATA_SENT,
    TRK_EVICT_SENT,
    TRK_DONE
  };

  tracker_t: record
    state: tracker_state_t;
    losses: loss_t;
    failed: boolean;
    popped: boolean;
    released: boolean;
    row: line_value_t;
  end;

  request_kind_t: enum {
    REQ_NONE,
    MakeUnique,
    ReadUnique,
    WriteBackFull,
    Evict,
    WritePtl
  };

  request_t: record
    kind: request_kind_t;
    credited: boolean;
  end;

  response_kind_t: enum { RSP_NONE, Comp, CompData, RetryAck, CompDBIDResp };

  -- A RetryAck counts the CreditGrants sent ahead of it, because the mesh
  -- delivers one home's RSP messages in order.
  response_t: record
    kind: response_kind_t;
    nonderr: boolean;
    data: line_value_t;
    grants_ahead: credit_t;
  end;

  data_kind_t: enum {
    DAT_NONE,
    WriteBackData,
    WriteBackCancelled,
    WritePtlData
  };

  data_message_t: record
    kind: data_kind_t;
    data: line_value_t;
  end;

  snoop_response_kind_t: enum { SNP_NONE, SnpResp, SnpRespData };

  snoop_response_t: record
    kind: snoop_response_kind_t;
    data: line_value_t;
  end;

  owner_t: enum { OWNER_NONE, OWNER_BRIDGE, OWNER_CPU };

  home_state_t: enum {
    HOME_IDLE,
    HOME_WAIT_COMPACK,
    HOME_SNOOP_BRIDGE,
    HOME_WAIT_WRITEBACK,
    HOME_WAIT_WRITEBACK_SNOOP,
    HOME_WAIT_WRITEBACK_FOR_CPU,
    HOME_WAIT_PARTIAL
  };

  home_line_t: record
    state: home_state_t;
    tracker: piece_t;
  end;

  cpu_state_t: enum { CPU_INVALID, CPU_WAITING, CPU_MODIFIED };

var
  -- bridge
  arrival: arrival_t;
  trackers: array [piece_t] of tracker_t;
  refused_queue: array [queue_index_t] of piece_t;
  refused_count: queue_count_t;
  kept_grants: credit_t;
  open_refusals: credit_t;
  fence_position: array [stream_t] of position_t;

  -- channels
  bridge_home_request: array [piece_t] of request_t;
  home_bridge_response: array [piece_t] of response_t;
  bridge_home_compack: array [piece_t] of boolean;
  bridge_home_data: array [piece_t] of data_message_t;
  home_bridge_snoop: array [line_t] of boolean;
  bridge_home_snoop_response: array [line_t] of snoop_response_t;
  home_bridge_grants: credit_t;

  -- home
  home_lines: array [line_t] of home_line_t;
  home_owner: array [line_t] of owner_t;
  home_memory: array [line_t] of line_value_t;
  home_owed_grants: credit_t;
  home_reserved_grants: credit_t;
  home_error_left: boolean;

  -- CPU
  cpu_state: array [line_t] of cpu_state_t;
  cpu_copy: array [line_t] of line_value_t;
  cpu_saw_flag: array [stream_t] of boolean;

  -- checks
  latest_value: array [line_t] of line_value_t;
  piece_visible: array [piece_t] of boolean;

-- Piece table
--
-- Stream 0 writes its data line (piece 0, line 0) and then sets its flag
-- with a partial write of the low byte (piece 1, line 1). Stream 1 writes
-- the flag line whole (piece 2) and then runs an atomic increment on the
-- high byte of the data line (piece 3). The second piece of a stream is the
-- one that can hold its line without permission, so pieces 1 and 3 are the
-- ones that lose lines and escalate.

function stream_of(piece: piece_t): stream_t;
begin
  return piece / 2;
end;

function position_of(piece: piece_t): position_t;
begin
  return piece % 2;
end;

function line_of(piece: piece_t): line_t;
begin
  return (piece + stream_of(piece)) % 2;
end;

function other_on_line(piece: piece_t): piece_t;
begin
  return 3 - piece;
end;

-- Each line has one piece of each stream. The one that arrived second is
-- chained behind the other. Arrival follows stream order, so the order in
-- which stream 1 came first on the data line and stream 0 came first on the
-- flag line cannot happen.
function arrived_second(piece: piece_t; arrival: arrival_t): boolean;
begin
  switch arrival
  case STREAM_0_FIRST:
    return stream_of(piece) = 1;
  case STREAM_1_FIRST:
    return stream_of(piece) = 0;
  case HEADS_FIRST:
    return position_of(piece) = 1;
  endswitch;
end;

function kind_of(piece: piece_t): piece_kind_t;
begin
  if piece = 1 then
    return PIECE_PARTIAL;
  elsif piece = 3 then
    return PIECE_ATOMIC;
  else
    return PIECE_FULL;
  endif;
end;

function full_write_value(piece: piece_t): line_value_t;
var
  value: line_value_t;
begin
  value.low := stream_of(piece) + 1;
  value.high := stream_of(piece) + 1;
  return value;
end;

-- Tracker conditions

function escalated(piece: piece_t): boolean;
begin
  return trackers[piece].losses = LOSS_LIMIT;
end;

-- A tracker is freed only after the tracker ahead of it on its line.
function freed(piece: piece_t): boolean;
var
  ahead: piece_t;
begin
  ahead := other_on_line(piece);
  return trackers[piece].state = TRK_DONE
       & trackers[piece].popped
       & (!arrived_second(piece, arrival)
          | (trackers[ahead].state = TRK_DONE & trackers[ahead].popped));
end;

function has_permission(piece: piece_t): boolean;
begin
  return !trackers[piece].popped
       & (position_of(piece) = 0 | trackers[piece - 1].popped);
end;

function fence_applies(piece: piece_t): boolean;
var
  stream: stream_t;
begin
  stream := stream_of(piece);
  return !isundefined(fence_position[stream])
       & fence_position[stream] < position_of(piece);
end;

function may_commit(piece: piece_t): boolean;
begin
  return has_permission(piece) & !fence_applies(piece) & !trackers[piece].failed;
end;

function acquire_kind(piece: piece_t): request_kind_t;
begin
  if escalated(piece) & kind_of(piece) != PIECE_ATOMIC then
    return WritePtl;
  elsif kind_of(piece) = PIECE_FULL then
    return MakeUnique;
  else
    return ReadUnique;
  endif;
end;

function holds_line(piece: piece_t): boolean;
begin
  switch trackers[piece].state
  case TRK_OWNED, TRK_COMMITTED:
    return true;
  case TRK_WRITEBACK_SENT, TRK_WRITEBACK_DATA:
    return !trackers[piece].released;
  else
    return false;
  endswitch;
end;

function holds_dirty_line(piece: piece_t): boolean;
begin
  switch trackers[piece].state
  case TRK_COMMITTED:
    return true;
  case TRK_WRITEBACK_SENT, TRK_WRITEBACK_DATA:
    return !trackers[piece].released;
  else
    return false;
  endswitch;
end;

function active(piece: piece_t): boolean;
begin
  switch trackers[piece].state
  case TRK_CHAINED, TRK_DONE:
    return false;
  else
    return true;
  endswitch;
end;

function all_done(): boolean;
begin
  return forall piece: piece_t do freed(piece) endforall;
end;

-- Refused queue

procedure enqueue_refused(piece: piece_t);
begin
  assert refused_count < 4 "refused queue overflow";
  refused_queue[refused_count] := piece;
  refused_count := refused_count + 1;
end;

procedure remove_refused(piece: piece_t);
var
  found: boolean;
begin
  found := false;
  for index: queue_index_t do
    if index < refused_count then
      if !found & refused_queue[index] = piece then
        found := true;
      endif;
      if found then
        if index + 1 < refused_count then
          refused_queue[index] := refused_queue[index + 1];
        else
          undefine refused_queue[index];
        endif;
      endif;
    endif;
  endfor;
  assert found "removed tracker is not refused";
  refused_count := refused_count - 1;
end;

-- Bridge request issue

-- A new request spends a kept grant only when no refused tracker waits.
procedure send_request(piece: piece_t; kind: request_kind_t);
begin
  assert bridge_home_request[piece].kind = REQ_NONE "request slot busy";
  bridge_home_request[piece].kind := kind;
  if kept_grants > 0 & refused_count = 0 then
    cover "new request spends a kept grant" true;
    kept_grants := kept_grants - 1;
    bridge_home_request[piece].credited := true;
  else
    bridge_home_request[piece].credited := false;
  endif;
end;

procedure send_credited_request(piece: piece_t; kind: request_kind_t);
begin
  assert bridge_home_request[piece].kind = REQ_NONE "request slot busy";
  bridge_home_request[piece].kind := kind;
  bridge_home_request[piece].credited := true;
end;

procedure resend_refused(piece: piece_t);
begin
  assert trackers[piece].state = TRK_ACQUIRE_REFUSED "resent tracker is not refused";
  send_credited_request(piece, acquire_kind(piece));
  trackers[piece].state := TRK_ACQUIRE_SENT;
end;

-- A request sent before a grant was kept can be refused after it. The
-- refused tracker then takes the kept grant at once, since no new request
-- may.
procedure refuse_request(piece: piece_t);
begin
  if kept_grants > 0 then
    cover "refused tracker takes a kept grant" true;
    kept_grants := kept_grants - 1;
    resend_refused(piece);
  else
    enqueue_refused(piece);
  endif;
end;

procedure send_compack(piece: piece_t);
begin
  assert !bridge_home_compack[piece] "CompAck slot busy";
  bridge_home_compack[piece] := true;
end;

procedure fence_stream(piece: piece_t);
var
  stream: stream_t;
begin
  stream := stream_of(piece);
  if isundefined(fence_position[stream]) then
    fence_position[stream] := position_of(piece);
  elsif position_of(piece) < fence_position[stream] then
    fence_position[stream] := position_of(piece);
  endif;
end;

-- Commit

-- Check the bytes the piece did not write against the last committed line,
-- so a stale fill cannot reach the home unnoticed.
procedure commit(piece: piece_t);
var
  line: line_t;
begin
  line := line_of(piece);

  if position_of(piece) = 1 then
    assert piece_visible[piece - 1] "stream order: flag committed before its data";
  endif;

  switch kind_of(piece)
  case PIECE_PARTIAL:
    cover "partial write commits after a refill" trackers[piece].losses > 0;
    assert trackers[piece].row.high = latest_value[line].high "partial write merged stale bytes";
  case PIECE_ATOMIC:
    assert trackers[piece].row = latest_value[line] "atomic read a stale line";
    trackers[piece].row.high := (trackers[piece].row.high + 1) % 3;
  case PIECE_FULL:
  endswitch;

  latest_value[line] := trackers[piece].row;
  piece_visible[piece] := true;
  trackers[piece].popped := true;
  trackers[piece].state := TRK_COMMITTED;
end;

-- Grant handling

-- A tracker that already has commit permission commits before its CompAck,
-- because the home may snoop the line as soon as the CompAck arrives. A grant
-- with NDERR grants nothing and gets no CompAck.
procedure take_grant(piece: piece_t; nonderr: boolean);
begin
  if nonderr then
    trackers[piece].failed := true;
    fence_stream(piece);
    undefine trackers[piece].row;
    trackers[piece].state := TRK_DONE;
  elsif trackers[piece].failed then
    cover "grant reaches a failed tracker" true;
    undefine trackers[piece].row;
    send_compack(piece);
    send_request(piece, Evict);
    trackers[piece].state := TRK_EVICT_SENT;
  elsif may_commit(piece) then
    cover "grant with permission commits before CompAck" true;
    if kind_of(piece) = PIECE_ATOMIC & escalated(piece) then
      cover "escalated atomic commits at its grant" true;
    endif;
    commit(piece);
    send_compack(piece);
  else
    send_compack(piece);
    trackers[piece].state := TRK_OWNED;
  endif;
end;

procedure receive_response(piece: piece_t);
var
  response: response_t;
begin
  response := home_bridge_response[piece];
  undefine home_bridge_response[piece];
  home_bridge_response[piece].kind := RSP_NONE;

  switch response.kind
  case RetryAck:
    assert trackers[piece].state = TRK_ACQUIRE_SENT "unexpected RetryAck";
    open_refusals := open_refusals + 1;
    if trackers[piece].failed then
      trackers[piece].state := TRK_DONE;
    else
      trackers[piece].state := TRK_ACQUIRE_REFUSED;
      refuse_request(piece);
    endif;

  case Comp:
    switch trackers[piece].state
    case TRK_ACQUIRE_SENT:
      assert acquire_kind(piece) = MakeUnique "Comp for a request that expects data";
      take_grant(piece, response.nonderr);
    case TRK_PARTIAL_DATA_SENT:
      if response.nonderr then
        trackers[piece].failed := true;
        fence_stream(piece);
      endif;
      assert has_permission(piece) "WritePtl completed without permission";
      undefine trackers[piece].row;
      trackers[piece].popped := true;
      trackers[piece].state := TRK_DONE;
    case TRK_EVICT_SENT:
      assert !response.nonderr "error on an Evict";
      trackers[piece].state := TRK_DONE;
    else
      error "unexpected Comp";
    endswitch;

  case CompData:
    if trackers[piece].state = TRK_ACQUIRE_SENT & acquire_kind(piece) = ReadUnique then
      if !response.nonderr then
        if kind_of(piece) = PIECE_PARTIAL then
          trackers[piece].row.high := response.data.high;
        else
          trackers[piece].row := response.data;
        endif;
      endif;
      take_grant(piece, response.nonderr);
    else
      error "unexpected CompData";
    endif;

  case CompDBIDResp:
    assert !response.nonderr "error on a CompDBIDResp";
    switch trackers[piece].state
    case TRK_WRITEBACK_SENT:
      trackers[piece].state := TRK_WRITEBACK_DATA;
    case TRK_ACQUIRE_SENT:
      assert acquire_kind(piece) = WritePtl "CompDBIDResp for an ownership request";
      cover "escalated partial write sends WritePtl data" true;
      assert bridge_home_data[piece].kind = DAT_NONE "data slot busy";
      bridge_home_data[piece].kind := WritePtlData;
      bridge_home_data[piece].data := trackers[piece].row;
      trackers[piece].state := TRK_PARTIAL_DATA_SENT;
    else
      error "unexpected CompDBIDResp";
    endswitch;

  else
    error "empty response slot";
  endswitch;
end;

-- Snoop answer

procedure answer_snoop(line: line_t);
var
  piece: piece_t;
  found: boolean;
  answer: snoop_response_t;
begin
  found := false;
  for candidate: piece_t do
    if line_of(candidate) = line & active(candidate) then
      assert !found "two active trackers on one line";
      found := true;
      piece := candidate;
    endif;
  endfor;

  undefine answer;
  answer.kind := SnpResp;

  if found then
    switch trackers[piece].state
    case TRK_OWNED:
      assert !escalated(piece) "escalated tracker lost its line";
      cover "uncommitted line lost to a snoop" true;
      trackers[piece].losses := trackers[piece].losses + 1;
      if kind_of(piece) = PIECE_PARTIAL then
        undefine trackers[piece].row.high;
      elsif kind_of(piece) = PIECE_ATOMIC then
        undefine trackers[piece].row;
      endif;
      trackers[piece].state := TRK_READY;

    case TRK_COMMITTED:
      cover "snoop takes a committed line before its write-back" true;
      answer.kind := SnpRespData;
      answer.data := trackers[piece].row;
      undefine trackers[piece].row;
      trackers[piece].state := TRK_DONE;

    case TRK_WRITEBACK_SENT, TRK_WRITEBACK_DATA:
      assert !trackers[piece].released "second snoop after a write-back";
      if trackers[piece].state = TRK_WRITEBACK_SENT then
        cover "snoop crosses a WriteBackFull" true;
      else
        cover "snoop after CompDBIDResp takes the line" true;
      endif;
      answer.kind := SnpRespData;
      answer.data := trackers[piece].row;
      trackers[piece].released := true;

    case TRK_EVICT_SENT:
      cover "snoop crosses an Evict" true;

    else
    endswitch;
  endif;

  bridge_home_snoop_response[line] := answer;
end;

-- Home actions

-- Take the line back from the CPU with its data, so that every grant to the
-- bridge is clean.
procedure recall_from_cpu(line: line_t);
begin
  if home_owner[line] = OWNER_CPU then
    cover "home saves dirty CPU data before a grant" cpu_copy[line] != latest_value[line] | cpu_copy[line].high = 2;
    home_memory[line] := cpu_copy[line];
    undefine cpu_copy[line];
    cpu_state[line] := CPU_INVALID;
    home_owner[line] := OWNER_NONE;
  endif;
end;

procedure grant_cpu(line: line_t);
begin
  cpu_copy[line] := home_memory[line];
  cpu_state[line] := CPU_MODIFIED;
  home_owner[line] := OWNER_CPU;
end;

procedure home_idle(line: line_t);
begin
  home_lines[line].state := HOME_IDLE;
  undefine home_lines[line].tracker;
end;

procedure send_response(piece: piece_t; kind: response_kind_t; nonderr: boolean);
begin
  assert home_bridge_response[piece].kind = RSP_NONE "response slot busy";
  home_bridge_response[piece].kind := kind;
  home_bridge_response[piece].nonderr := nonderr;
  if kind = RetryAck then
    home_bridge_response[piece].grants_ahead := home_bridge_grants;
  endif;
end;

procedure home_wait(line: line_t; state: home_state_t; piece: piece_t);
begin
  home_lines[line].state := state;
  home_lines[line].tracker := piece;
end;

-- Every piece is in the bridge from the start. Only the arrival order on each
-- line matters, because a piece does nothing on the mesh until it may request.
ruleset order: arrival_t do
startstate "arrival order"
begin
  arrival := order;

  for piece: piece_t do
    undefine trackers[piece];
    trackers[piece].losses := 0;
    trackers[piece].failed := false;
    trackers[piece].popped := false;

    -- Write the piece's bytes into its row
    switch kind_of(piece)
    case PIECE_PARTIAL:
      trackers[piece].row.low := 1;
    case PIECE_FULL:
      trackers[piece].row := full_write_value(piece);
    case PIECE_ATOMIC:
    endswitch;

    if arrived_second(piece, order) then
      trackers[piece].state := TRK_CHAINED;
    else
      trackers[piece].state := TRK_READY;
    endif;

    undefine bridge_home_request[piece];
    bridge_home_request[piece].kind := REQ_NONE;
    undefine home_bridge_response[piece];
    home_bridge_response[piece].kind := RSP_NONE;
    bridge_home_compack[piece] := false;
    undefine bridge_home_data[piece];
    bridge_home_data[piece].kind := DAT_NONE;
    piece_visible[piece] := false;
  endfor;

  undefine refused_queue;
  refused_count := 0;
  kept_grants := 0;
  open_refusals := 0;
  undefine fence_position;
  home_bridge_grants := 0;

  for line: line_t do
    home_bridge_snoop[line] := false;
    undefine bridge_home_snoop_response[line];
    bridge_home_snoop_response[line].kind := SNP_NONE;
    undefine home_lines[line];
    home_lines[line].state := HOME_IDLE;
    home_owner[line] := OWNER_NONE;
    home_memory[line].low := 0;
    home_memory[line].high := 0;
    latest_value[line] := home_memory[line];
    cpu_state[line] := CPU_INVALID;
    undefine cpu_copy[line];
  endfor;

  home_owed_grants := 0;
  home_reserved_grants := 0;
  home_error_left := true;

  for stream: stream_t do
    cpu_saw_flag[stream] := false;
  endfor;
end;
endruleset;

-- Bridge rules

ruleset piece: piece_t do

  rule "chained tracker starts"
    trackers[piece].state = TRK_CHAINED & freed(other_on_line(piece))
  ==>
  begin
    cover "chained tracker starts" true;
    trackers[piece].state := TRK_READY;
  end;

  -- An escalated write or atomic asks for the line only once it may commit.
  rule "send ownership request"
    trackers[piece].state = TRK_READY
    & !trackers[piece].failed
    & bridge_home_request[piece].kind = REQ_NONE
    & (!escalated(piece) | may_commit(piece))
  ==>
  begin
    send_request(piece, acquire_kind(piece));
    trackers[piece].state := TRK_ACQUIRE_SENT;
  end;

  rule "receive response"
    home_bridge_response[piece].kind != RSP_NONE
    & !(home_bridge_response[piece].kind = RetryAck
        & home_bridge_response[piece].grants_ahead > 0)
  ==>
  begin
    receive_response(piece);
  end;

  rule "commit at permission"
    trackers[piece].state = TRK_OWNED & may_commit(piece)
  ==>
  begin
    commit(piece);
  end;

  rule "send WriteBackFull"
    trackers[piece].state = TRK_COMMITTED
  ==>
  begin
    send_request(piece, WriteBackFull);
    trackers[piece].released := false;
    trackers[piece].state := TRK_WRITEBACK_SENT;
  end;

  rule "send write-back data"
    trackers[piece].state = TRK_WRITEBACK_DATA
  ==>
  begin
    assert bridge_home_data[piece].kind = DAT_NONE "data slot busy";
    if trackers[piece].released then
      bridge_home_data[piece].kind := WriteBackCancelled;
    else
      bridge_home_data[piece].kind := WriteBackData;
      bridge_home_data[piece].data := trackers[piece].row;
    endif;
    undefine trackers[piece].row;
    undefine trackers[piece].released;
    trackers[piece].state := TRK_DONE;
  end;

  -- Fail a later entry of a fenced stream when it reaches the stream head.
  rule "fail at stream head"
    has_permission(piece) & fence_applies(piece) & !trackers[piece].failed
  ==>
  begin
    trackers[piece].failed := true;
    trackers[piece].popped := true;

    switch trackers[piece].state
    case TRK_CHAINED, TRK_READY:
      undefine trackers[piece].row;
      trackers[piece].state := TRK_DONE;
    case TRK_ACQUIRE_REFUSED:
      cover "fenced tracker leaves the refused queue" true;
      remove_refused(piece);
      undefine trackers[piece].row;
      trackers[piece].state := TRK_DONE;
    case TRK_ACQUIRE_SENT:
    case TRK_OWNED:
      cover "fenced tracker releases its line with Evict" true;
      undefine trackers[piece].row;
      send_request(piece, Evict);
      trackers[piece].state := TRK_EVICT_SENT;
    else
      error "fence reached a tracker past its commit";
    endswitch;
  end;

  rule "pop failed entry"
    has_permission(piece) & trackers[piece].failed
  ==>
  begin
    trackers[piece].popped := true;
  end;

  -- Home rules

  ruleset refuse: boolean do
  ruleset nonderr: boolean do
    rule "home takes request"
      bridge_home_request[piece].kind != REQ_NONE
      & home_lines[line_of(piece)].state = HOME_IDLE
      & (!refuse
         | (!bridge_home_request[piece].credited
            & bridge_home_request[piece].kind != WriteBackFull
            & bridge_home_request[piece].kind != Evict
            & home_owed_grants + home_reserved_grants < CREDIT_LIMIT))
      & (!nonderr
         | (!refuse
            & home_error_left
            & (bridge_home_request[piece].kind = MakeUnique
               | bridge_home_request[piece].kind = ReadUnique)))
    ==>
    var
      line: line_t;
      request: request_t;
    begin
      line := line_of(piece);
      request := bridge_home_request[piece];
      undefine bridge_home_request[piece];
      bridge_home_request[piece].kind := REQ_NONE;

      -- Refuse, owing a grant
      if refuse then
        home_owed_grants := home_owed_grants + 1;
        send_response(piece, RetryAck, false);
      else
        if request.credited then
          assert home_reserved_grants > 0 "credited request without a grant";
          home_reserved_grants := home_reserved_grants - 1;
        endif;

        switch request.kind
        case MakeUnique, ReadUnique:
          assert home_owner[line] != OWNER_BRIDGE "ownership request for a line the bridge owns";
          if nonderr then
            home_error_left := false;
            if request.kind = MakeUnique then
              send_response(piece, Comp, true);
            else
              send_response(piece, CompData, true);
            endif;
          else
            recall_from_cpu(line);
            home_owner[line] := OWNER_BRIDGE;
            if request.kind = MakeUnique then
              send_response(piece, Comp, false);
            else
              send_response(piece, CompData, false);
              home_bridge_response[piece].data := home_memory[line];
            endif;
            home_wait(line, HOME_WAIT_COMPACK, piece);
          endif;

        case WriteBackFull:
          send_response(piece, CompDBIDResp, false);
          home_wait(line, HOME_WAIT_WRITEBACK, piece);

        case Evict:
          if home_owner[line] = OWNER_BRIDGE then
            home_owner[line] := OWNER_NONE;
          endif;
          send_response(piece, Comp, false);

        case WritePtl:
          assert home_owner[line] != OWNER_BRIDGE "WritePtl for a line the bridge owns";
          recall_from_cpu(line);
          send_response(piece, CompDBIDResp, false);
          home_wait(line, HOME_WAIT_PARTIAL, piece);

        else
          error "unknown request";
        endswitch;
      endif;
    end;
  endruleset;
  endruleset;

  rule "home receives CompAck"
    bridge_home_compack[piece]
  ==>
  var
    line: line_t;
  begin
    line := line_of(piece);
    assert home_lines[line].state = HOME_WAIT_COMPACK "unexpected CompAck";
    assert home_lines[line].tracker = piece "CompAck from another tracker";
    bridge_home_compack[piece] := false;
    home_idle(line);
  end;

  -- A requester that lost the line to a snoop sends its write-back data as
  -- cancelled, and the home drops it.
  ruleset nonderr: boolean do
    rule "home receives data"
      bridge_home_data[piece].kind != DAT_NONE
      & (!nonderr
         | (home_error_left & bridge_home_data[piece].kind = WritePtlData))
    ==>
    var
      line: line_t;
      message: data_message_t;
    begin
      line := line_of(piece);
      message := bridge_home_data[piece];
      undefine bridge_home_data[piece];
      bridge_home_data[piece].kind := DAT_NONE;

      switch message.kind
      case WriteBackData, WriteBackCancelled:
        assert home_lines[line].tracker = piece "write-back data from another tracker";
        switch home_lines[line].state
        case HOME_WAIT_WRITEBACK:
          if home_owner[line] = OWNER_BRIDGE then
            assert message.kind = WriteBackData "owner cancelled its write-back data";
            home_memory[line] := message.data;
            home_owner[line] := OWNER_NONE;
          else
            assert message.kind = WriteBackCancelled "write-back data not cancelled after a snoop";
            cover "home drops cancelled write-back data" true;
          endif;
          home_idle(line);

        -- The line comes with the snoop response when the data is cancelled
        case HOME_WAIT_WRITEBACK_SNOOP:
          if message.kind = WriteBackData then
            assert home_owner[line] = OWNER_BRIDGE "write-back data from a requester that does not own the line";
            home_memory[line] := message.data;
            home_owner[line] := OWNER_NONE;
          endif;
          home_lines[line].state := HOME_SNOOP_BRIDGE;
          undefine home_lines[line].tracker;

        case HOME_WAIT_WRITEBACK_FOR_CPU:
          assert message.kind = WriteBackData "SnpResp without data and cancelled write-back data";
          cover "home takes the line from write-back data after a SnpResp" true;
          home_memory[line] := message.data;
          home_owner[line] := OWNER_NONE;
          grant_cpu(line);
          home_idle(line);

        else
          error "unexpected write-back data";
        endswitch;

      case WritePtlData:
        assert home_lines[line].state = HOME_WAIT_PARTIAL "unexpected WritePtl data";
        assert home_lines[line].tracker = piece "WritePtl data from another tracker";
        if nonderr then
          cover "WritePtl fails with NDERR" true;
          home_error_left := false;
          send_response(piece, Comp, true);
        else
          -- Merge under the byte mask, which is visible at this point
          if kind_of(piece) = PIECE_PARTIAL then
            home_memory[line].low := message.data.low;
          else
            home_memory[line] := message.data;
          endif;
          if position_of(piece) = 1 then
            assert piece_visible[piece - 1] "stream order: flag written before its data";
          endif;
          cover "escalated write made visible by the home" true;
          latest_value[line] := home_memory[line];
          piece_visible[piece] := true;
          send_response(piece, Comp, false);
        endif;
        home_idle(line);

      else
        error "unknown data message";
      endswitch;
    end;
  endruleset;

endruleset;

-- Credit grants

rule "home sends CreditGrant"
  home_owed_grants > 0
==>
begin
  home_owed_grants := home_owed_grants - 1;
  home_reserved_grants := home_reserved_grants + 1;
  home_bridge_grants := home_bridge_grants + 1;
end;

-- Give a grant to the oldest refused tracker, or keep it for the next request.
-- The grant goes only after every RetryAck sent ahead of it. The bridge
-- counts the RetryAcks that no grant has answered yet, and a grant without
-- one is a link protocol violation.
rule "receive CreditGrant"
  home_bridge_grants > 0
  & !exists other: piece_t do
       home_bridge_response[other].kind = RetryAck
       & home_bridge_response[other].grants_ahead = 0
     endexists
==>
var
  piece: piece_t;
begin
  home_bridge_grants := home_bridge_grants - 1;
  for other: piece_t do
    if home_bridge_response[other].kind = RetryAck then
      home_bridge_response[other].grants_ahead := home_bridge_response[other].grants_ahead - 1;
    endif;
  endfor;

  assert open_refusals > 0 "CreditGrant without an open refusal";
  open_refusals := open_refusals - 1;

  if refused_count > 0 then
    cover "grant goes to the older of two refused trackers" refused_count = 2;
    piece := refused_queue[0];
    remove_refused(piece);
    resend_refused(piece);
  else
    kept_grants := kept_grants + 1;
  endif;
end;

-- Snoops and the CPU

ruleset line: line_t do

  rule "receive snoop"
    home_bridge_snoop[line] & bridge_home_snoop_response[line].kind = SNP_NONE
  ==>
  begin
    home_bridge_snoop[line] := false;
    answer_snoop(line);
  end;

  -- The home may snoop a line while it waits for the write-back data that
  -- follows its CompDBIDResp.
  rule "home takes CPU request"
    cpu_state[line] = CPU_WAITING
    & (home_lines[line].state = HOME_IDLE | home_lines[line].state = HOME_WAIT_WRITEBACK)
  ==>
  begin
    assert home_owner[line] != OWNER_CPU "CPU requests a line it owns";
    if home_owner[line] != OWNER_BRIDGE then
      grant_cpu(line);
    elsif home_lines[line].state = HOME_IDLE then
      home_bridge_snoop[line] := true;
      home_lines[line].state := HOME_SNOOP_BRIDGE;
    else
      cover "home snoops after its CompDBIDResp" true;
      home_bridge_snoop[line] := true;
      home_lines[line].state := HOME_WAIT_WRITEBACK_SNOOP;
    endif;
  end;

  rule "home receives snoop response"
    bridge_home_snoop_response[line].kind != SNP_NONE
  ==>
  var
    with_data: boolean;
  begin
    with_data := bridge_home_snoop_response[line].kind = SnpRespData;
    if with_data then
      home_memory[line] := bridge_home_snoop_response[line].data;
    endif;
    undefine bridge_home_snoop_response[line];
    bridge_home_snoop_response[line].kind := SNP_NONE;

    switch home_lines[line].state
    case HOME_SNOOP_BRIDGE:
      home_owner[line] := OWNER_NONE;
      grant_cpu(line);
      home_idle(line);

    -- Without data, the line comes with the write-back data still to arrive
    case HOME_WAIT_WRITEBACK_SNOOP:
      if with_data then
        home_owner[line] := OWNER_NONE;
        grant_cpu(line);
        home_lines[line].state := HOME_WAIT_WRITEBACK;
      else
        home_lines[line].state := HOME_WAIT_WRITEBACK_FOR_CPU;
      endif;

    else
      error "unexpected snoop response";
    endswitch;
  end;

  rule "CPU requests line"
    cpu_state[line] = CPU_INVALID
  ==>
  begin
    cpu_state[line] := CPU_WAITING;
  end;

endruleset;

rule "CPU stores to data line"
  cpu_state[0] = CPU_MODIFIED & cpu_copy[0].high != 2
==>
begin
  cpu_copy[0].high := 2;
  latest_value[0] := cpu_copy[0];
end;

rule "CPU loads flag of stream 0"
  cpu_state[1] = CPU_MODIFIED & !cpu_saw_flag[0] & cpu_copy[1].low = 1
==>
begin
  assert piece_visible[0] "CPU sees a flag before its data is visible";
  cover "CPU sees the flag of stream 0" true;
  cpu_saw_flag[0] := true;
end;

rule "CPU loads atomic result of stream 1"
  cpu_state[0] = CPU_MODIFIED & !cpu_saw_flag[1] & piece_visible[3]
==>
begin
  assert piece_visible[2] "CPU sees an atomic result before the earlier write";
  cover "CPU sees the atomic result of stream 1" true;
  cpu_saw_flag[1] := true;
end;

rule "all pieces done"
  all_done()
==>
begin
end;

-- Checks

invariant "one owner per line"
  forall line: line_t do
    !(cpu_state[line] = CPU_MODIFIED
      & exists piece: piece_t do line_of(piece) = line & holds_line(piece) endexists)
  endforall;

invariant "kept grant only while no tracker is refused"
  kept_grants > 0 -> refused_count = 0;

invariant "CPU sees the last committed value"
  forall line: line_t do
    cpu_state[line] = CPU_MODIFIED -> cpu_copy[line] = latest_value[line]
  endforall;

invariant "committed row holds the last committed value"
  forall piece: piece_t do
    holds_dirty_line(piece) -> trackers[piece].row = latest_value[line_of(piece)]
  endforall;

invariant "CPU that saw a flag sees its data"
  (cpu_saw_flag[0] & cpu_state[0] = CPU_MODIFIED -> cpu_copy[0].low = 1)
  & (cpu_saw_flag[1] & cpu_state[1] = CPU_MODIFIED -> cpu_copy[1].high = 2);

invariant "failed data keeps its flag hidden"
  forall stream: stream_t do
    trackers[stream * 2].failed -> !piece_visible[stream * 2 + 1]
  endforall;

liveness "every piece completes"
  all_done();
