-- Tracker and snoop pipeline model

const
  -- Every snoop is answered within this many cycles of its arrival.
  SNOOP_BOUND: 16;

  -- Snoop queue entries, equal to the SNP credits given to the mesh
  QUEUE_DEPTH: 4;

  -- DAT flits per line in the Small build, which has the longer snoop path
  FLITS_PER_LINE: 2;

  -- Data snoops to lines held by trackers outside the model. With the snoop
  -- to the other modelled line, two can queue ahead of a snoop. A third
  -- adds one cycle to its answer and four times the run time.
  BACKGROUND_SNOOPS: 1;

  -- A tracker that lost its line this often asks for it again only once it
  -- has commit permission, so that it commits at its grant.
  LOSS_LIMIT: 1;

type
  tracker_index_t: 0..1;
  line_t: 0..1;
  snoop_line_t: 0..2;
  byte_t: 0..2;
  queue_index_t: 0..QUEUE_DEPTH - 1;
  queue_count_t: 0..QUEUE_DEPTH;
  flit_count_t: 0..FLITS_PER_LINE;
  age_t: 0..SNOOP_BOUND;
  background_t: 0..BACKGROUND_SNOOPS;
  loss_t: 0..LOSS_LIMIT;

  line_value_t: record
    low: byte_t;
    high: byte_t;
  end;

  kind_t: enum { KIND_PARTIAL, KIND_ATOMIC };

  tracker_state_t: enum {
    TRK_REQUEST,
    TRK_ACQUIRE,
    TRK_FILL_READ,
    TRK_FILL_MERGE,
    TRK_FILLED,
    TRK_ACK,
    TRK_COMMIT_ACK,
    TRK_OWNED,
    TRK_ALU_READ,
    TRK_ALU_FIRST,
    TRK_ALU_SECOND,
    TRK_ALU_WRITE,
    TRK_COMMITTED,
    TRK_WRITEBACK_SENT,
    TRK_WRITEBACK_READ,
    TRK_WRITEBACK_LOADED,
    TRK_WRITEBACK_DATA,
    TRK_DONE
  };

  tracker_t: record
    state: tracker_state_t;
    losses: loss_t;
    acked: boolean;
    popped: boolean;
    released: boolean;
    row: line_value_t;
    staged: line_value_t;
  end;

  snoop_t: record
    line: snoop_line_t;
    observed: boolean;
  end;

  snoop_data_t: record
    line: snoop_line_t;
    observed: boolean;
    data: line_value_t;
    flits: flit_count_t;
  end;

  writeback_data_t: record
    cancelled: boolean;
    first_cancelled: boolean;
    data: line_value_t;
    flits: flit_count_t;
  end;

  nodata_response_t: record
    valid: boolean;
    observed: boolean;
  end;

  response_kind_t: enum { RSP_NONE, CompDBIDResp };

  -- Every register of the bridge, so that one clock rule updates it whole
  bridge_t: record
    trackers: array [tracker_index_t] of tracker_t;

    rx_snoop_valid: boolean;
    rx_snoop: snoop_t;
    rx_response: response_kind_t;
    rx_response_tracker: tracker_index_t;
    rx_data_valid: boolean;
    rx_data_tracker: tracker_index_t;
    rx_data: line_value_t;

    queue: array [queue_index_t] of snoop_t;
    queue_count: queue_count_t;

    snoop_read_valid: boolean;
    snoop_read: snoop_t;
    snoop_correct_valid: boolean;
    snoop_correct: snoop_data_t;
    snoop_nodata: array [line_t] of nodata_response_t;
    snoop_fifo: array [queue_index_t] of snoop_data_t;
    snoop_fifo_count: queue_count_t;

    writeback_correct_valid: boolean;
    writeback_correct_tracker: tracker_index_t;
    writeback_correct: line_value_t;
    writeback_out: array [tracker_index_t] of writeback_data_t;
  end;

  request_kind_t: enum { REQ_NONE, ReadUnique, WriteBackFull };

  writeback_kind_t: enum { WB_NONE, WriteBackData, WriteBackCancelled };

  home_writeback_t: record
    kind: writeback_kind_t;
    data: line_value_t;
  end;

  snoop_response_kind_t: enum { SNP_NONE, SnpResp, SnpRespData };

  home_snoop_response_t: record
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
    HOME_WAIT_WRITEBACK_FOR_CPU
  };

  cpu_state_t: enum { CPU_INVALID, CPU_WAITING, CPU_MODIFIED };

  read_user_t: enum {
    READ_NONE,
    READ_SNOOP,
    READ_WRITEBACK,
    READ_FILL,
    READ_ALU
  };

  write_user_t: enum { WRITE_NONE, WRITE_FABRIC, WRITE_FILL, WRITE_ALU };

var
  -- bridge
  kinds: array [tracker_index_t] of kind_t;
  bridge: bridge_t;

  -- messages in flight to the home
  home_request: array [tracker_index_t] of request_kind_t;
  home_compack: array [tracker_index_t] of boolean;
  home_writeback: array [tracker_index_t] of home_writeback_t;
  home_snoop_response: array [line_t] of home_snoop_response_t;

  -- home and CPU
  home_state: array [line_t] of home_state_t;
  home_owner: array [line_t] of owner_t;
  home_memory: array [line_t] of line_value_t;
  background_left: background_t;
  cpu_state: array [line_t] of cpu_state_t;
  cpu_copy: array [line_t] of line_value_t;

  -- checks
  latest_value: array [line_t] of line_value_t;
  tracker_visible: array [tracker_index_t] of boolean;
  observed_age: age_t;

-- Tracker conditions

-- Tracker 0 is the head of the stream and tracker 1 follows it. Tracker i
-- works on line i.
function has_permission(tracker: tracker_index_t): boolean;
begin
  return !bridge.trackers[tracker].popped
       & (tracker = 0 | bridge.trackers[0].popped);
end;

function may_request(tracker: tracker_index_t): boolean;
begin
  return bridge.trackers[tracker].losses < LOSS_LIMIT | has_permission(tracker);
end;

function holds_line(tracker: tracker_index_t): boolean;
begin
  switch bridge.trackers[tracker].state
  case TRK_REQUEST, TRK_ACQUIRE, TRK_DONE:
    return false;
  case TRK_WRITEBACK_SENT, TRK_WRITEBACK_READ:
    return !bridge.trackers[tracker].released;
  case TRK_WRITEBACK_LOADED, TRK_WRITEBACK_DATA:
    return false;
  else
    return true;
  endswitch;
end;

function tracker_has_work(tracker: tracker_index_t): boolean;
begin
  switch bridge.trackers[tracker].state
  case TRK_REQUEST:
    return may_request(tracker);
  case TRK_OWNED:
    return has_permission(tracker);
  case TRK_ACQUIRE, TRK_WRITEBACK_SENT, TRK_DONE:
    return false;
  else
    return true;
  endswitch;
end;

function clock_has_work(): boolean;
begin
  return bridge.rx_snoop_valid
       | bridge.rx_response != RSP_NONE
       | bridge.rx_data_valid
       | bridge.queue_count > 0
       | bridge.snoop_read_valid
       | bridge.snoop_correct_valid
       | bridge.snoop_nodata[0].valid
       | bridge.snoop_nodata[1].valid
       | bridge.snoop_fifo_count > 0
       | bridge.writeback_correct_valid
       | (exists tracker: tracker_index_t do tracker_has_work(tracker) endexists);
end;

function all_done(): boolean;
begin
  return forall tracker: tracker_index_t do
    bridge.trackers[tracker].state = TRK_DONE
  endforall;
end;

-- Snoop latency

procedure answer_observed(observed: boolean);
begin
  if observed then
    assert !isundefined(observed_age) "observed snoop answered twice";
    cover "snoop answered after 8 cycles" observed_age = 8;
    undefine observed_age;
  endif;
end;

-- Commit

-- Check the stream order and the bytes the commit relies on. An atomic
-- commits its ALU result, computed from the operand it read.
procedure commit(var next: bridge_t; tracker: tracker_index_t);
var
  line: line_t;
begin
  line := tracker;

  if tracker = 1 then
    assert tracker_visible[0] "stream order: later tracker committed first";
  endif;

  switch kinds[tracker]
  case KIND_PARTIAL:
    assert next.trackers[tracker].row.high = latest_value[line].high "partial write commits stale bytes";
  case KIND_ATOMIC:
    assert next.trackers[tracker].staged = latest_value[line] "ALU operand is stale";
    next.trackers[tracker].row := next.trackers[tracker].staged;
    next.trackers[tracker].row.high := (next.trackers[tracker].staged.high + 1) % 3;
    undefine next.trackers[tracker].staged;
  endswitch;

  latest_value[line] := next.trackers[tracker].row;
  tracker_visible[tracker] := true;
  next.trackers[tracker].popped := true;
end;

-- Send one flit of a tracker's write-back data

procedure send_writeback_flit(var next: bridge_t; index: tracker_index_t);
begin
  next.writeback_out[index].flits := bridge.writeback_out[index].flits - 1;
  if bridge.writeback_out[index].flits = FLITS_PER_LINE then
    next.writeback_out[index].first_cancelled := bridge.writeback_out[index].cancelled;
  else
    assert bridge.writeback_out[index].cancelled = bridge.writeback_out[index].first_cancelled "write-back flits of one message disagree";
  endif;
  if next.writeback_out[index].flits = 0 then
    assert home_writeback[index].kind = WB_NONE "write-back slot busy";
    if bridge.writeback_out[index].cancelled then
      home_writeback[index].kind := WriteBackCancelled;
    else
      home_writeback[index].kind := WriteBackData;
      home_writeback[index].data := bridge.writeback_out[index].data;
    endif;
    undefine next.writeback_out[index];
    next.writeback_out[index].flits := 0;
    undefine next.trackers[index].row;
    undefine next.trackers[index].released;
    next.trackers[index].state := TRK_DONE;
  endif;
end;

-- Clock

procedure clock(request_stall: boolean);
var
  next: bridge_t;
  read_user: read_user_t;
  read_tracker: tracker_index_t;
  write_user: write_user_t;
  write_tracker: tracker_index_t;
  committed_now: array [tracker_index_t] of boolean;
  issued_now: array [tracker_index_t] of boolean;
  loaded: boolean;
  rsp_slots: 0..2;
  dat_sent: boolean;
  head: snoop_t;
  line: line_t;
  tracker: tracker_index_t;
  permission: boolean;
begin
  next := bridge;

  if !isundefined(observed_age) then
    assert observed_age < SNOOP_BOUND "snoop not answered within the bound";
    observed_age := observed_age + 1;
  endif;

  -- Arbitrate the read port: snoop data, then write-back data, then fill and ALU reads
  read_user := READ_NONE;
  undefine read_tracker;
  if bridge.snoop_read_valid then
    read_user := READ_SNOOP;
  else
    for index: tracker_index_t do
      if read_user = READ_NONE & bridge.trackers[index].state = TRK_WRITEBACK_LOADED then
        read_user := READ_WRITEBACK;
        read_tracker := index;
      endif;
    endfor;
    for index: tracker_index_t do
      if read_user = READ_NONE & bridge.trackers[index].state = TRK_FILL_READ then
        read_user := READ_FILL;
        read_tracker := index;
      elsif read_user = READ_NONE & bridge.trackers[index].state = TRK_ALU_READ then
        read_user := READ_ALU;
        read_tracker := index;
      endif;
    endfor;
  endif;

  -- Arbitrate the write port: fabric data, then fill merges and ALU results
  write_user := WRITE_NONE;
  undefine write_tracker;
  if bridge.rx_data_valid & kinds[bridge.rx_data_tracker] = KIND_ATOMIC then
    write_user := WRITE_FABRIC;
    write_tracker := bridge.rx_data_tracker;
  else
    for index: tracker_index_t do
      if write_user = WRITE_NONE & bridge.trackers[index].state = TRK_FILL_MERGE then
        write_user := WRITE_FILL;
        write_tracker := index;
      elsif write_user = WRITE_NONE & bridge.trackers[index].state = TRK_ALU_WRITE then
        write_user := WRITE_ALU;
        write_tracker := index;
      endif;
    endfor;
  endif;

  -- Send one DAT flit
  -- The second flit of a write-back goes right after its first, since no
  -- DAT flit may pass between the two flits of one message. Otherwise snoop
  -- data goes first.
  dat_sent := false;
  for index: tracker_index_t do
    if bridge.writeback_out[index].flits > 0 & bridge.writeback_out[index].flits < FLITS_PER_LINE then
      cover "second write-back flit ahead of snoop data" bridge.snoop_fifo_count > 0;
      dat_sent := true;
      send_writeback_flit(next, index);
    endif;
  endfor;

  if !dat_sent & bridge.snoop_fifo_count > 0 then
    dat_sent := true;
    next.snoop_fifo[0].flits := bridge.snoop_fifo[0].flits - 1;
    if next.snoop_fifo[0].flits = 0 then
      if bridge.snoop_fifo[0].line != 2 then
        line := bridge.snoop_fifo[0].line;
        assert home_snoop_response[line].kind = SNP_NONE "snoop response slot busy";
        home_snoop_response[line].kind := SnpRespData;
        home_snoop_response[line].data := bridge.snoop_fifo[0].data;
      endif;
      answer_observed(bridge.snoop_fifo[0].observed);
      for index: queue_index_t do
        if index + 1 < bridge.snoop_fifo_count then
          next.snoop_fifo[index] := bridge.snoop_fifo[index + 1];
        elsif index < bridge.snoop_fifo_count then
          undefine next.snoop_fifo[index];
        endif;
      endfor;
      next.snoop_fifo_count := bridge.snoop_fifo_count - 1;
    endif;
  endif;

  for index: tracker_index_t do
    if !dat_sent & bridge.writeback_out[index].flits > 0 then
      dat_sent := true;
      send_writeback_flit(next, index);
    endif;
  endfor;

  -- Send up to two RSP messages, snoop responses first
  rsp_slots := 2;
  for index: line_t do
    if rsp_slots > 0 & bridge.snoop_nodata[index].valid then
      rsp_slots := rsp_slots - 1;
      assert home_snoop_response[index].kind = SNP_NONE "snoop response slot busy";
      home_snoop_response[index].kind := SnpResp;
      answer_observed(bridge.snoop_nodata[index].observed);
      next.snoop_nodata[index].valid := false;
      undefine next.snoop_nodata[index].observed;
    endif;
  endfor;
  for index: tracker_index_t do
    if rsp_slots > 0
       & (bridge.trackers[index].state = TRK_ACK
          | bridge.trackers[index].state = TRK_COMMIT_ACK) then
      rsp_slots := rsp_slots - 1;
      assert !home_compack[index] "CompAck slot busy";
      home_compack[index] := true;
      next.trackers[index].acked := true;
      if bridge.trackers[index].state = TRK_ACK then
        next.trackers[index].state := TRK_OWNED;
      else
        next.trackers[index].state := TRK_COMMITTED;
      endif;
    endif;
  endfor;

  -- Send requests, two REQ messages per flit, unless REQ has no credit
  for index: tracker_index_t do
    issued_now[index] := false;
    if request_stall then
    elsif bridge.trackers[index].state = TRK_REQUEST & may_request(index) then
      assert home_request[index] = REQ_NONE "request slot busy";
      home_request[index] := ReadUnique;
      next.trackers[index].acked := false;
      next.trackers[index].state := TRK_ACQUIRE;
    elsif bridge.trackers[index].state = TRK_COMMITTED then
      assert home_request[index] = REQ_NONE "request slot busy";
      home_request[index] := WriteBackFull;
      issued_now[index] := true;
      next.trackers[index].released := false;
      next.trackers[index].state := TRK_WRITEBACK_SENT;
    endif;
  endfor;

  -- Row reads
  switch read_user
  case READ_SNOOP:
    next.snoop_read_valid := false;
    undefine next.snoop_read;
    next.snoop_correct_valid := true;
    next.snoop_correct.line := bridge.snoop_read.line;
    next.snoop_correct.observed := bridge.snoop_read.observed;
    next.snoop_correct.flits := FLITS_PER_LINE;
    if bridge.snoop_read.line = 2 then
      next.snoop_correct.data.low := 0;
      next.snoop_correct.data.high := 0;
    else
      tracker := bridge.snoop_read.line;
      next.snoop_correct.data := bridge.trackers[tracker].row;
      if next.trackers[tracker].state = TRK_DONE then
        undefine next.trackers[tracker].row;
      endif;
    endif;
  case READ_WRITEBACK:
    next.writeback_correct_valid := true;
    next.writeback_correct_tracker := read_tracker;
    next.writeback_correct := bridge.trackers[read_tracker].row;
    next.trackers[read_tracker].state := TRK_WRITEBACK_DATA;
  case READ_FILL:
    -- Merge the fill under the inverse of the byte mask, which covers the low byte
    next.trackers[read_tracker].staged.low := bridge.trackers[read_tracker].row.low;
    next.trackers[read_tracker].state := TRK_FILL_MERGE;
  case READ_ALU:
    next.trackers[read_tracker].staged := bridge.trackers[read_tracker].row;
    next.trackers[read_tracker].state := TRK_ALU_FIRST;
  case READ_NONE:
  endswitch;

  -- Correction stages
  if bridge.snoop_correct_valid then
    assert bridge.snoop_fifo_count < QUEUE_DEPTH "snoop data FIFO overflow";
    next.snoop_fifo[next.snoop_fifo_count] := bridge.snoop_correct;
    next.snoop_fifo_count := next.snoop_fifo_count + 1;
    if read_user != READ_SNOOP then
      next.snoop_correct_valid := false;
      undefine next.snoop_correct;
    endif;
  endif;

  if bridge.writeback_correct_valid then
    tracker := bridge.writeback_correct_tracker;
    next.writeback_out[tracker].cancelled := bridge.trackers[tracker].released;
    next.writeback_out[tracker].data := bridge.writeback_correct;
    next.writeback_out[tracker].flits := FLITS_PER_LINE;
    if read_user != READ_WRITEBACK then
      next.writeback_correct_valid := false;
      undefine next.writeback_correct_tracker;
      undefine next.writeback_correct;
    endif;
  endif;

  -- Fill merge and ALU stages
  if write_user = WRITE_FILL then
    next.trackers[write_tracker].row := bridge.trackers[write_tracker].staged;
    undefine next.trackers[write_tracker].staged;
    next.trackers[write_tracker].state := TRK_FILLED;
  endif;

  for index: tracker_index_t do
    if bridge.trackers[index].state = TRK_ALU_FIRST then
      next.trackers[index].state := TRK_ALU_SECOND;
    elsif bridge.trackers[index].state = TRK_ALU_SECOND then
      next.trackers[index].state := TRK_ALU_WRITE;
    endif;
  endfor;

  -- Decide commits. A commit pops the stream head, so the next tracker may
  -- commit in the same cycle.
  for index: tracker_index_t do
    committed_now[index] := false;
  endfor;

  for index: tracker_index_t do
    permission := !bridge.trackers[index].popped
                & (index = 0 | bridge.trackers[0].popped | committed_now[0]);

    switch bridge.trackers[index].state
    case TRK_FILLED:
      if permission & kinds[index] = KIND_ATOMIC then
        next.trackers[index].state := TRK_ALU_READ;
      elsif permission then
        cover "grant with permission commits before CompAck" true;
        commit(next, index);
        committed_now[index] := true;
        next.trackers[index].state := TRK_COMMIT_ACK;
      else
        next.trackers[index].state := TRK_ACK;
      endif;

    case TRK_OWNED:
      if permission & kinds[index] = KIND_ATOMIC then
        next.trackers[index].state := TRK_ALU_READ;
      elsif permission then
        commit(next, index);
        committed_now[index] := true;
        next.trackers[index].state := TRK_COMMITTED;
      endif;

    case TRK_ALU_WRITE:
      if write_user = WRITE_ALU & write_tracker = index then
        commit(next, index);
        committed_now[index] := true;
        if bridge.trackers[index].acked then
          next.trackers[index].state := TRK_COMMITTED;
        else
          cover "atomic commits before its CompAck" true;
          next.trackers[index].state := TRK_COMMIT_ACK;
        endif;
      else
        cover "ALU write waits for the write port" true;
      endif;

    else
    endswitch;
  endfor;

  if committed_now[0] & committed_now[1] then
    cover "two commits in one cycle" true;
  endif;

  -- Decide the snoop at the queue head, after the commits of this cycle
  if bridge.queue_count > 0 then
    head := bridge.queue[0];
    for index: queue_index_t do
      if index + 1 < bridge.queue_count then
        next.queue[index] := bridge.queue[index + 1];
      elsif index < bridge.queue_count then
        undefine next.queue[index];
      endif;
    endfor;
    next.queue_count := bridge.queue_count - 1;

    if head.line = 2 then
      next.snoop_read_valid := true;
      next.snoop_read := head;
    else
      tracker := head.line;

      if committed_now[tracker] then
        cover "commit and snoop meet on one tracker" true;
        assert bridge.trackers[tracker].acked "snoop before CompAck";
        next.snoop_read_valid := true;
        next.snoop_read := head;
        next.trackers[tracker].state := TRK_DONE;
      else
        switch bridge.trackers[tracker].state
        -- A WriteBackFull issued in this cycle is already on its way, so
        -- the tracker waits for its CompDBIDResp and cancels the data.
        case TRK_COMMITTED:
          next.snoop_read_valid := true;
          next.snoop_read := head;
          if issued_now[tracker] then
            cover "snoop meets the WriteBackFull issue" true;
            next.trackers[tracker].released := true;
          else
            cover "snoop takes a committed line before its write-back" true;
            next.trackers[tracker].state := TRK_DONE;
          endif;

        -- Up to the load of the WriteBack data request, and in the cycle of
        -- the load, the snoop takes the line and the data goes as cancelled.
        case TRK_WRITEBACK_SENT, TRK_WRITEBACK_READ:
          assert !bridge.trackers[tracker].released "second snoop after a write-back";
          if bridge.trackers[tracker].state = TRK_WRITEBACK_SENT then
            cover "snoop crosses a WriteBackFull" true;
          else
            cover "snoop meets the write-back load" true;
          endif;
          next.snoop_read_valid := true;
          next.snoop_read := head;
          next.trackers[tracker].released := true;

        -- After the load the valid data brings the line to the home
        case TRK_WRITEBACK_LOADED, TRK_WRITEBACK_DATA:
          assert !bridge.trackers[tracker].released "second snoop after a write-back";
          if bridge.writeback_out[tracker].flits = FLITS_PER_LINE then
            cover "snoop after the load with no flit sent" true;
          elsif bridge.writeback_out[tracker].flits > 0 then
            cover "snoop between the two write-back flits" true;
          endif;
          assert !next.snoop_nodata[tracker].valid "two snoop responses for one line";
          next.snoop_nodata[tracker].valid := true;
          next.snoop_nodata[tracker].observed := head.observed;

        case TRK_OWNED, TRK_ALU_READ, TRK_ALU_FIRST, TRK_ALU_SECOND, TRK_ALU_WRITE:
          assert bridge.trackers[tracker].acked "snoop before CompAck";
          if bridge.trackers[tracker].state != TRK_OWNED then
            cover "snoop discards an ALU result" true;
          endif;
          assert !next.snoop_nodata[tracker].valid "two snoop responses for one line";
          next.snoop_nodata[tracker].valid := true;
          next.snoop_nodata[tracker].observed := head.observed;
          next.trackers[tracker].losses := bridge.trackers[tracker].losses + 1;
          undefine next.trackers[tracker].staged;
          if kinds[tracker] = KIND_PARTIAL then
            undefine next.trackers[tracker].row.high;
          elsif kinds[tracker] = KIND_ATOMIC then
            undefine next.trackers[tracker].row;
          endif;
          next.trackers[tracker].state := TRK_REQUEST;

        case TRK_REQUEST, TRK_ACQUIRE, TRK_DONE:
          assert !next.snoop_nodata[tracker].valid "two snoop responses for one line";
          next.snoop_nodata[tracker].valid := true;
          next.snoop_nodata[tracker].observed := head.observed;

        else
          error "snoop in a state that expects none";
        endswitch;
      endif;
    endif;
  endif;

  -- Load one WriteBack data request
  -- The request takes the cancel of a snoop decided before it or in its own
  -- cycle, and the line buffer reads the row only after the load.
  loaded := false;
  for index: tracker_index_t do
    if !loaded & bridge.trackers[index].state = TRK_WRITEBACK_READ then
      loaded := true;
      next.trackers[index].state := TRK_WRITEBACK_LOADED;
    endif;
  endfor;

  -- Take the RX registers
  if bridge.rx_snoop_valid then
    assert next.queue_count < QUEUE_DEPTH "snoop queue overflow";
    next.queue[next.queue_count] := bridge.rx_snoop;
    next.queue_count := next.queue_count + 1;
    next.rx_snoop_valid := false;
    undefine next.rx_snoop;
  endif;

  if bridge.rx_response != RSP_NONE then
    tracker := bridge.rx_response_tracker;
    switch bridge.rx_response
    case CompDBIDResp:
      assert bridge.trackers[tracker].state = TRK_WRITEBACK_SENT "unexpected CompDBIDResp";
      if bridge.trackers[tracker].released then
        cover "write-back data sent as cancelled" true;
        next.writeback_out[tracker].cancelled := true;
        next.writeback_out[tracker].flits := FLITS_PER_LINE;
        undefine next.trackers[tracker].row;
        next.trackers[tracker].state := TRK_WRITEBACK_DATA;
      else
        next.trackers[tracker].state := TRK_WRITEBACK_READ;
      endif;
    else
    endswitch;
    next.rx_response := RSP_NONE;
    undefine next.rx_response_tracker;
  endif;

  if bridge.rx_data_valid then
    tracker := bridge.rx_data_tracker;
    assert bridge.trackers[tracker].state = TRK_ACQUIRE "unexpected CompData";
    if kinds[tracker] = KIND_ATOMIC then
      next.trackers[tracker].row := bridge.rx_data;
      next.trackers[tracker].state := TRK_FILLED;
    else
      next.trackers[tracker].staged.high := bridge.rx_data.high;
      next.trackers[tracker].state := TRK_FILL_READ;
    endif;
    next.rx_data_valid := false;
    undefine next.rx_data_tracker;
    undefine next.rx_data;
  endif;

  assert request_stall | next != bridge "clock tick without progress";
  bridge := next;
end;

-- Home actions

-- Take the line back from the CPU with its data, so that every grant to the
-- bridge is clean.
procedure recall_from_cpu(line: line_t);
begin
  if home_owner[line] = OWNER_CPU then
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
  if home_state[line] != HOME_WAIT_WRITEBACK then
    home_state[line] := HOME_IDLE;
  endif;
end;

function snoop_credit(): boolean;
begin
  return !bridge.rx_snoop_valid & bridge.queue_count < QUEUE_DEPTH;
end;

procedure send_snoop(line: snoop_line_t; observe: boolean);
begin
  bridge.rx_snoop_valid := true;
  bridge.rx_snoop.line := line;
  bridge.rx_snoop.observed := observe;
  if observe then
    observed_age := 0;
  endif;
end;

ruleset first_kind: kind_t do
ruleset second_kind: kind_t do
  startstate "tracker kinds"
  begin
    undefine bridge;
    undefine observed_age;
    kinds[0] := first_kind;
    kinds[1] := second_kind;

    for tracker: tracker_index_t do
      bridge.trackers[tracker].state := TRK_REQUEST;
      bridge.trackers[tracker].losses := 0;
      bridge.trackers[tracker].acked := false;
      bridge.trackers[tracker].popped := false;

      -- Write the piece's bytes into the row
      if kinds[tracker] = KIND_PARTIAL then
        bridge.trackers[tracker].row.low := 1;
      endif;

      bridge.writeback_out[tracker].flits := 0;
      home_request[tracker] := REQ_NONE;
      home_compack[tracker] := false;
      undefine home_writeback[tracker];
      home_writeback[tracker].kind := WB_NONE;
      tracker_visible[tracker] := false;
    endfor;

    bridge.rx_snoop_valid := false;
    bridge.rx_response := RSP_NONE;
    bridge.rx_data_valid := false;
    bridge.queue_count := 0;
    bridge.snoop_read_valid := false;
    bridge.snoop_correct_valid := false;
    bridge.snoop_fifo_count := 0;
    bridge.writeback_correct_valid := false;

    for line: line_t do
      bridge.snoop_nodata[line].valid := false;
      undefine home_snoop_response[line];
      home_snoop_response[line].kind := SNP_NONE;
      home_state[line] := HOME_IDLE;
      home_owner[line] := OWNER_NONE;
      home_memory[line].low := 0;
      home_memory[line].high := 0;
      latest_value[line] := home_memory[line];
      cpu_state[line] := CPU_INVALID;
      undefine cpu_copy[line];
    endfor;

    background_left := BACKGROUND_SNOOPS;
  end;
endruleset;
endruleset;

function writeback_pending(): boolean;
begin
  return exists tracker: tracker_index_t do
    bridge.trackers[tracker].state = TRK_COMMITTED
  endexists;
end;

ruleset request_stall: boolean do
  rule "clock"
    clock_has_work() & (request_stall -> writeback_pending())
  ==>
  begin
    clock(request_stall);
  end;
endruleset;

-- Home rules

ruleset tracker: tracker_index_t do

  rule "home takes request"
    home_request[tracker] != REQ_NONE
    & home_state[tracker] = HOME_IDLE
    & (home_request[tracker] = ReadUnique -> !bridge.rx_data_valid)
    & (home_request[tracker] = WriteBackFull -> bridge.rx_response = RSP_NONE)
  ==>
  var
    line: line_t;
  begin
    line := tracker;

    switch home_request[tracker]
    case ReadUnique:
      assert home_owner[line] != OWNER_BRIDGE "ownership request for a line the bridge owns";
      recall_from_cpu(line);
      home_owner[line] := OWNER_BRIDGE;
      bridge.rx_data_valid := true;
      bridge.rx_data_tracker := tracker;
      bridge.rx_data := home_memory[line];
      home_state[line] := HOME_WAIT_COMPACK;

    case WriteBackFull:
      bridge.rx_response := CompDBIDResp;
      bridge.rx_response_tracker := tracker;
      home_state[line] := HOME_WAIT_WRITEBACK;

    else
      error "unknown request";
    endswitch;

    home_request[tracker] := REQ_NONE;
  end;

  rule "home receives CompAck"
    home_compack[tracker]
  ==>
  begin
    assert home_state[tracker] = HOME_WAIT_COMPACK "unexpected CompAck";
    home_compack[tracker] := false;
    home_state[tracker] := HOME_IDLE;
  end;

  -- The home drops write-back data from a requester that lost the line.
  rule "home receives write-back data"
    home_writeback[tracker].kind != WB_NONE
  ==>
  var
    line: line_t;
    valid: boolean;
  begin
    line := tracker;
    valid := home_writeback[tracker].kind = WriteBackData;

    switch home_state[line]
    case HOME_WAIT_WRITEBACK:
      if home_owner[line] = OWNER_BRIDGE then
        assert valid "owner cancelled its write-back data";
        assert home_writeback[tracker].data = latest_value[line] "stale write-back data reached the home";
        home_memory[line] := home_writeback[tracker].data;
        home_owner[line] := OWNER_NONE;
      else
        assert !valid "valid write-back data from a bridge that gave the line away";
      endif;
      home_state[line] := HOME_IDLE;

    -- The line comes with the snoop response when the data is cancelled
    case HOME_WAIT_WRITEBACK_SNOOP:
      if valid then
        assert home_writeback[tracker].data = latest_value[line] "stale write-back data reached the home";
        home_memory[line] := home_writeback[tracker].data;
      endif;
      home_state[line] := HOME_SNOOP_BRIDGE;

    case HOME_WAIT_WRITEBACK_FOR_CPU:
      assert valid "SnpResp without data and cancelled write-back data";
      assert home_writeback[tracker].data = latest_value[line] "stale write-back data reached the home";
      cover "home takes the line from write-back data after a SnpResp" true;
      home_memory[line] := home_writeback[tracker].data;
      home_owner[line] := OWNER_NONE;
      grant_cpu(line);

    else
      error "unexpected write-back data";
    endswitch;

    undefine home_writeback[tracker];
    home_writeback[tracker].kind := WB_NONE;
  end;

endruleset;

ruleset line: line_t do

  -- The home may snoop a line while it waits for the write-back data that
  -- follows its CompDBIDResp.
  ruleset observe: boolean do
    rule "home takes CPU request"
      cpu_state[line] = CPU_WAITING
      & (home_state[line] = HOME_IDLE | home_state[line] = HOME_WAIT_WRITEBACK)
      & (home_owner[line] = OWNER_BRIDGE -> snoop_credit())
      & (observe -> isundefined(observed_age) & home_owner[line] = OWNER_BRIDGE)
    ==>
    begin
      assert home_owner[line] != OWNER_CPU "CPU requests a line it owns";
      if home_owner[line] != OWNER_BRIDGE then
        grant_cpu(line);
      elsif home_state[line] = HOME_IDLE then
        send_snoop(line, observe);
        home_state[line] := HOME_SNOOP_BRIDGE;
      else
        cover "home snoops after its CompDBIDResp" true;
        send_snoop(line, observe);
        home_state[line] := HOME_WAIT_WRITEBACK_SNOOP;
      endif;
    end;
  endruleset;

  rule "home receives snoop response"
    home_snoop_response[line].kind != SNP_NONE
  ==>
  var
    with_data: boolean;
  begin
    with_data := home_snoop_response[line].kind = SnpRespData;
    if with_data then
      assert home_snoop_response[line].data = latest_value[line] "stale snoop data reached the home";
      home_memory[line] := home_snoop_response[line].data;
    endif;
    undefine home_snoop_response[line];
    home_snoop_response[line].kind := SNP_NONE;

    switch home_state[line]
    case HOME_SNOOP_BRIDGE:
      home_owner[line] := OWNER_NONE;
      grant_cpu(line);

    -- Without data, the line comes with the write-back data still to arrive
    case HOME_WAIT_WRITEBACK_SNOOP:
      if with_data then
        home_owner[line] := OWNER_NONE;
        grant_cpu(line);
        home_state[line] := HOME_WAIT_WRITEBACK;
      else
        home_state[line] := HOME_WAIT_WRITEBACK_FOR_CPU;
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

  rule "CPU stores"
    cpu_state[line] = CPU_MODIFIED & cpu_copy[line].high != 2
  ==>
  begin
    cpu_copy[line].high := 2;
    latest_value[line] := cpu_copy[line];
  end;

endruleset;

rule "home sends background snoop"
  background_left > 0 & snoop_credit()
==>
begin
  background_left := background_left - 1;
  send_snoop(2, false);
end;

rule "all trackers done"
  all_done()
==>
begin
end;

-- Checks

invariant "one owner per line"
  forall line: line_t do
       !(cpu_state[line] = CPU_MODIFIED & holds_line(line))
     endforall;

invariant "CPU sees the last committed value"
  forall line: line_t do
       cpu_state[line] = CPU_MODIFIED -> cpu_copy[line] = latest_value[line]
     endforall;

invariant "no committed result lost"
  all_done() & !clock_has_work()
  -> forall line: line_t do
       (cpu_state[line] != CPU_MODIFIED
        & home_state[line] = HOME_IDLE
        & home_snoop_response[line].kind = SNP_NONE
        & home_writeback[line].kind = WB_NONE)
       -> home_memory[line] = latest_value[line]
     endforall;

liveness "every tracker completes"
  all_done();
