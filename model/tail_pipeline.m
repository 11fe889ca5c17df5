-- Tail writer routing pipeline, cycle by cycle

const
  QUEUES: 2;
  BLOCK_CELLS: 2;
  TAIL_SLOTS: 4;
  WRITE_RECORDS: 2;
  QUEUE_CELLS: 4;
  OTHER_QUEUE_CELLS: 2;
  GRANT_ENTRIES: 2;
  MOVE_ENTRIES: 3;
  FLUSHES: 0;

  -- Write-backs of earlier cycles forwarded into the decide stage. The RAM
  -- read at pick misses the writes of the two operations ahead, so one is
  -- needed besides the write stage itself.
  FORWARD_RETIRED: 1;

  -- Cycles from flush start to the first quiet check
  FLUSH_HOLD: 2;

  WRITEBACK_NEEDS_NO_CREDIT: true;

type
  queue_t: 0..QUEUES-1;
  queue_in_t: 0..QUEUES;
  -- free slots are interchangeable, so the checker reduces by symmetry
  tail_slot_t: scalarset(TAIL_SLOTS);
  tail_pos_t: 0..TAIL_SLOTS-1;
  tail_count_t: 0..TAIL_SLOTS;
  beat_t: 0..BLOCK_CELLS-1;
  seq_t: 0..QUEUE_CELLS-1;
  seq_count_t: 0..QUEUE_CELLS;
  block_t: 0..QUEUE_CELLS/BLOCK_CELLS-1;
  block_count_t: 0..QUEUE_CELLS/BLOCK_CELLS;
  credit_t: 0..QUEUE_CELLS+BLOCK_CELLS;
  grant_count_t: 0..QUEUE_CELLS+BLOCK_CELLS;
  write_index_t: 0..WRITE_RECORDS-1;
  write_count_t: 0..WRITE_RECORDS;
  grant_index_t: 0..GRANT_ENTRIES-1;
  grant_fill_t: 0..GRANT_ENTRIES;
  move_index_t: 0..MOVE_ENTRIES-1;
  move_count_t: 0..MOVE_ENTRIES;
  hold_t: 0..FLUSH_HOLD;

  -- pick choices: none, write response, grant, transfer of q, writeback of q
  pick_t: 0..2+2*QUEUES;

  cell_t: record
    queue: queue_t;
    seq: seq_t;
  end;

  tail_owner_t: enum { TAIL_FREE, TAIL_LIST, TAIL_RETAINED, TAIL_TRANSFER };

  tail_entry_t: record
    owner: tail_owner_t;
    cell: cell_t;
  end;

  tail_list_t: record
    count: tail_count_t;
    slot: array[tail_pos_t] of tail_slot_t;
  end;

  -- per-queue state held in the read-modify-write RAM
  picture_t: record
    taken: seq_count_t;
    credit: credit_t;
    written: block_count_t;
    acked: block_count_t;
    consumed: block_count_t;
  end;

  op_kind_t: enum { OP_RESPONSE, OP_GRANT, OP_TRANSFER, OP_WRITEBACK };

  route_t: enum { ROUTE_NONE, ROUTE_READ, ROUTE_CLAIM, ROUTE_CREDIT, ROUTE_TRANSFER,
                  ROUTE_WRITEBACK, ROUTE_RESPONSE };

  stage_t: record
    valid: boolean;
    kind: op_kind_t;
    queue: queue_t;
    data: picture_t;
    route: route_t;
    block: block_t;
    result: picture_t;
  end;

  retired_t: record
    valid: boolean;
    queue: queue_t;
    value: picture_t;
  end;

  write_record_t: record
    queue: queue_t;
    block: block_t;
    slot: array[beat_t] of tail_slot_t;
    claimed: boolean;
    responded: boolean;
    picked: boolean;
  end;

  move_kind_t: enum { MOVE_CELL, MOVE_BLOCK };

  move_t: record
    kind: move_kind_t;
    queue: queue_t;
    slot: tail_slot_t;
    block: block_t;
  end;

var
  -- ingress
  next_seq: array[queue_t] of seq_count_t;
  committed: array[queue_t] of seq_count_t;
  tail: array[tail_slot_t] of tail_entry_t;
  tail_list: array[queue_t] of tail_list_t;

  -- grants from replenish
  granted: array[queue_t] of grant_count_t;
  grant_fifo: array[grant_index_t] of queue_t;
  grant_count: grant_fill_t;

  -- pipeline: RAM, stages after pick, retired write-backs
  ram: array[queue_t] of picture_t;
  decide_stage: stage_t;
  write_stage: stage_t;
  retired: retired_t;

  -- reference applying each operation at its decision
  reference: array[queue_t] of picture_t;

  -- write table and the tail read and append stage
  write_table: array[write_index_t] of write_record_t;
  write_count: write_count_t;
  moves: array[move_index_t] of move_t;
  move_count: move_count_t;

  -- order check on the append stream
  block_first: array[queue_t] of array[block_t] of seq_t;
  expect: array[queue_t] of seq_count_t;

  -- flush
  flush_busy: boolean;
  flush_queue: queue_t;
  flush_hold: hold_t;
  flushes_left: 0..FLUSHES;

function cell_budget(q: queue_t): seq_count_t;
begin
  if q = 0 then return QUEUE_CELLS; end;
  return OTHER_QUEUE_CELLS;
end;

function tail_free_count(): tail_count_t;
var n: tail_count_t;
begin
  n := 0;
  for s: tail_slot_t do
    if tail[s].owner = TAIL_FREE then n := n + 1; end;
  end;
  return n;
end;

function free_tail_slot(): tail_slot_t;
begin
  for s: tail_slot_t do
    if tail[s].owner = TAIL_FREE then return s; end;
  end;
  error "no free tail slot";
end;

function masked(q: queue_t): boolean;
begin
  return flush_busy & flush_queue = q;
end;

-- Space that operations already picked may still take

function moves_claimed(): 0..2*BLOCK_CELLS;
var n: 0..2*BLOCK_CELLS;
begin
  n := 0;
  if decide_stage.valid then
    if decide_stage.kind = OP_GRANT then n := n + BLOCK_CELLS; end;
    if decide_stage.kind = OP_TRANSFER then n := n + 1; end;
  end;
  if write_stage.valid then
    if write_stage.route = ROUTE_CLAIM then n := n + BLOCK_CELLS; end;
    if write_stage.route = ROUTE_READ | write_stage.route = ROUTE_TRANSFER then n := n + 1; end;
  end;
  return n;
end;

function writes_claimed(): 0..2;
var n: 0..2;
begin
  n := 0;
  if decide_stage.valid then
    if decide_stage.kind = OP_WRITEBACK then n := n + 1; end;
  end;
  if write_stage.valid then
    if write_stage.route = ROUTE_WRITEBACK then n := n + 1; end;
  end;
  return n;
end;

function response_to_pick(): write_count_t;
begin
  for w: write_index_t do
    if w < write_count then
      if write_table[w].responded & !write_table[w].picked then return w; end;
    end;
  end;
  return WRITE_RECORDS;
end;

function response_pending(): boolean;
begin
  return exists w: write_index_t do w < write_count & !write_table[w].responded end;
end;

-- Ready bits: flops that follow the RAM write-back

function transfer_ready(q: queue_t): boolean;
begin
  return ram[q].credit > 0 & committed[q] > ram[q].taken;
end;

function writeback_ready(q: queue_t): boolean;
begin
  if WRITEBACK_NEEDS_NO_CREDIT then
    return ram[q].credit = 0 & committed[q] >= ram[q].taken + BLOCK_CELLS;
  else
    return committed[q] >= ram[q].taken + ram[q].credit + BLOCK_CELLS;
  end;
end;

function pick_legal(pick: pick_t): boolean;
var q: queue_t;
begin
  if pick = 0 then return true; end;
  if pick = 1 then return response_to_pick() < WRITE_RECORDS; end;
  if pick = 2 then
    return grant_count > 0 & move_count + moves_claimed() + BLOCK_CELLS <= MOVE_ENTRIES;
  end;
  if pick < 3 + QUEUES then
    q := pick - 3;
    return !masked(q) & transfer_ready(q) &
           move_count + moves_claimed() + 1 <= MOVE_ENTRIES;
  end;
  q := pick - 3 - QUEUES;
  return !masked(q) & writeback_ready(q) &
         write_count + writes_claimed() < WRITE_RECORDS;
end;

function op_in_flight(q: queue_t): boolean;
begin
  return (decide_stage.valid & decide_stage.queue = q) |
         (write_stage.valid & write_stage.queue = q);
end;

function queue_quiet(q: queue_t): boolean;
begin
  for w: write_index_t do
    if w < write_count then
      if write_table[w].queue = q then return false; end;
    end;
  end;
  for m: move_index_t do
    if m < move_count then
      if moves[m].queue = q then return false; end;
    end;
  end;
  for g: grant_index_t do
    if g < grant_count then
      if grant_fifo[g] = q then return false; end;
    end;
  end;
  return true;
end;

function drained(): boolean;
begin
  return !flush_busy & !decide_stage.valid & !write_stage.valid &
         write_count = 0 & move_count = 0 & grant_count = 0 &
         (forall q: queue_t do tail_list[q].count = 0 & ram[q].consumed = ram[q].written end);
end;

-- Decide: forward, then route on the current picture

procedure decide(var st: stage_t);
var p: picture_t;
    tail_cells: seq_count_t;
begin
  p := st.data;
  if FORWARD_RETIRED >= 1 then
    if retired.valid & retired.queue = st.queue then
      cover "decide forwards the previous write-back" true;
      p := retired.value;
    end;
  end;
  if write_stage.valid & write_stage.queue = st.queue then
    cover "decide forwards the write stage" true;
    p := write_stage.result;
  end;

  if p != reference[st.queue] then error "forwarded state differs from the reference"; end;

  tail_cells := committed[st.queue] - p.taken;
  st.route := ROUTE_NONE;
  switch st.kind
  case OP_RESPONSE:
    st.route := ROUTE_RESPONSE;
    p.acked := p.acked + 1;
  case OP_GRANT:
    if p.consumed < p.acked then
      st.route := ROUTE_READ;
      st.block := p.consumed;
      p.consumed := p.consumed + 1;
    elsif p.consumed < p.written then
      st.route := ROUTE_CLAIM;
      st.block := p.consumed;
      p.consumed := p.consumed + 1;
    else
      st.route := ROUTE_CREDIT;
      p.credit := p.credit + BLOCK_CELLS;
    end;
  case OP_TRANSFER:
    -- a pick made on a stale ready bit does nothing
    if p.credit > 0 & tail_cells > 0 then
      st.route := ROUTE_TRANSFER;
      p.credit := p.credit - 1;
      p.taken := p.taken + 1;
    end;
  case OP_WRITEBACK:
    if (WRITEBACK_NEEDS_NO_CREDIT & p.credit = 0 & tail_cells >= BLOCK_CELLS) |
       (!WRITEBACK_NEEDS_NO_CREDIT & tail_cells >= p.credit + BLOCK_CELLS) then
      st.route := ROUTE_WRITEBACK;
      st.block := p.written;
      p.written := p.written + 1;
      p.taken := p.taken + BLOCK_CELLS;
    end;
  end;
  cover "pick dropped on a stale ready bit" st.route = ROUTE_NONE;
  cover "grant reads a block" st.route = ROUTE_READ;
  cover "grant claims a block" st.route = ROUTE_CLAIM;
  cover "grant becomes credit" st.route = ROUTE_CREDIT;
  cover "cell transferred" st.route = ROUTE_TRANSFER;
  cover "block written back" st.route = ROUTE_WRITEBACK;
  st.result := p;
  reference[st.queue] := p;
  undefine st.data;
end;

function pop_tail(q: queue_t): tail_slot_t;
var s: tail_slot_t;
begin
  if tail_list[q].count = 0 then error "tail list pop on an empty list"; end;
  s := tail_list[q].slot[0];
  for i: tail_pos_t do
    if i + 1 < tail_list[q].count then tail_list[q].slot[i] := tail_list[q].slot[i + 1]; end;
  end;
  tail_list[q].count := tail_list[q].count - 1;
  undefine tail_list[q].slot[tail_list[q].count];
  if tail[s].owner != TAIL_LIST then error "tail list holds a slot it does not own"; end;
  return s;
end;

procedure push_move(m: move_t);
begin
  if move_count = MOVE_ENTRIES then error "append stage overflow"; end;
  moves[move_count] := m;
  move_count := move_count + 1;
end;

-- Write stage: RAM write-back and the operation's effects

procedure write_back(st: stage_t);
var q: queue_t;
    s: tail_slot_t;
    m: move_t;
    w: write_count_t;
begin
  q := st.queue;
  ram[q] := st.result;
  switch st.route
  case ROUTE_NONE, ROUTE_CREDIT:
  case ROUTE_READ:
    undefine m;
    m.kind := MOVE_BLOCK;
    m.queue := q;
    m.block := st.block;
    push_move(m);
  case ROUTE_CLAIM:
    w := WRITE_RECORDS;
    for i: write_index_t do
      if i < write_count then
        if write_table[i].queue = q & write_table[i].block = st.block then w := i; end;
      end;
    end;
    if w = WRITE_RECORDS then error "claim finds no write record"; end;
    if write_table[w].claimed then error "block claimed twice"; end;
    write_table[w].claimed := true;
    for i: beat_t do
      s := write_table[w].slot[i];
      if tail[s].owner != TAIL_RETAINED then error "claim of a slot that is not retained"; end;
      tail[s].owner := TAIL_TRANSFER;
      undefine m;
      m.kind := MOVE_CELL;
      m.queue := q;
      m.slot := s;
      push_move(m);
    end;
  case ROUTE_TRANSFER:
    s := pop_tail(q);
    tail[s].owner := TAIL_TRANSFER;
    undefine m;
    m.kind := MOVE_CELL;
    m.queue := q;
    m.slot := s;
    push_move(m);
  case ROUTE_WRITEBACK:
    if write_count = WRITE_RECORDS then error "write table overflow"; end;
    write_table[write_count].queue := q;
    write_table[write_count].block := st.block;
    write_table[write_count].claimed := false;
    write_table[write_count].responded := false;
    write_table[write_count].picked := false;
    for i: beat_t do
      s := pop_tail(q);
      tail[s].owner := TAIL_RETAINED;
      write_table[write_count].slot[i] := s;
      if i = 0 then
        block_first[q][st.block] := tail[s].cell.seq;
      elsif tail[s].cell.seq != block_first[q][st.block] + i then
        error "block written with cells out of order";
      end;
    end;
    write_count := write_count + 1;
  case ROUTE_RESPONSE:
    if write_count = 0 | write_table[0].queue != q | !write_table[0].picked then
      error "write response with no matching record";
    end;
    cover "write response of a claimed block frees nothing" write_table[0].claimed;
    if !write_table[0].claimed then
      for i: beat_t do
        s := write_table[0].slot[i];
        if tail[s].owner != TAIL_RETAINED then error "write response frees a slot it does not own"; end;
        tail[s].owner := TAIL_FREE;
        undefine tail[s].cell;
      end;
    end;
    for i: write_index_t do
      if i + 1 < write_count then write_table[i] := write_table[i + 1]; end;
    end;
    write_count := write_count - 1;
    undefine write_table[write_count];
  end;
end;

-- Tail read and append of the oldest move

procedure send_move();
var m: move_t;
    s: tail_slot_t;
begin
  m := moves[0];
  for i: move_index_t do
    if i + 1 < move_count then moves[i] := moves[i + 1]; end;
  end;
  move_count := move_count - 1;
  undefine moves[move_count];
  if m.kind = MOVE_CELL then
    s := m.slot;
    if tail[s].owner != TAIL_TRANSFER then error "transfer reads a slot it does not own"; end;
    if tail[s].cell.queue != m.queue then error "transfer reads a cell of another queue"; end;
    if tail[s].cell.seq != expect[m.queue] then error "append CELL out of order"; end;
    expect[m.queue] := expect[m.queue] + 1;
    tail[s].owner := TAIL_FREE;
    undefine tail[s].cell;
  else
    if block_first[m.queue][m.block] != expect[m.queue] then error "append BLOCK out of order"; end;
    expect[m.queue] := expect[m.queue] + BLOCK_CELLS;
  end;
end;

procedure detach(q: queue_t);
var s: tail_slot_t;
begin
  if op_in_flight(q) then error "flush detach with an operation in flight"; end;
  for i: tail_pos_t do
    if i < tail_list[q].count then
      s := tail_list[q].slot[i];
      if tail[s].owner != TAIL_LIST then error "detach of a slot not on the list"; end;
      tail[s].owner := TAIL_FREE;
      undefine tail[s].cell;
    end;
  end;
  undefine tail_list[q];
  tail_list[q].count := 0;
  committed[q] := 0;
  granted[q] := 0;
  ram[q].taken := 0;
  ram[q].credit := 0;
  ram[q].written := 0;
  ram[q].acked := 0;
  ram[q].consumed := 0;
  reference[q] := ram[q];
  undefine block_first[q];
  expect[q] := next_seq[q];
end;

procedure reset_all();
begin
  undefine tail;
  undefine tail_list;
  undefine grant_fifo;
  undefine decide_stage;
  undefine write_stage;
  undefine retired;
  undefine write_table;
  undefine moves;
  undefine block_first;
  undefine flush_queue;
  for q: queue_t do
    next_seq[q] := 0;
    committed[q] := 0;
    tail_list[q].count := 0;
    granted[q] := 0;
    ram[q].taken := 0;
    ram[q].credit := 0;
    ram[q].written := 0;
    ram[q].acked := 0;
    ram[q].consumed := 0;
    expect[q] := 0;
  end;
  reference := ram;
  for s: tail_slot_t do tail[s].owner := TAIL_FREE; end;
  decide_stage.valid := false;
  write_stage.valid := false;
  retired.valid := false;
  grant_count := 0;
  write_count := 0;
  move_count := 0;
  flush_busy := false;
  flush_hold := 0;
  flushes_left := FLUSHES;
end;

startstate
begin
  reset_all();
end;

-- Start over once drained, so a drained state is not a deadlock
rule "drained"
  drained()
==>
begin
  for q: queue_t do
    if expect[q] != next_seq[q] then error "drained with cells lost"; end;
  end;
  reset_all();
end;

-- One clock cycle with every combination of inputs
ruleset commit_in: queue_in_t; grant_in: queue_in_t; response_in: boolean;
        pick: pick_t; append_ready: boolean do
  rule "cycle"
    (append_ready -> move_count > 0) &
    (grant_in < QUEUES ->
       grant_count < GRANT_ENTRIES & granted[grant_in] < committed[grant_in] &
       !masked(grant_in)) &
    (commit_in < QUEUES ->
       next_seq[commit_in] < cell_budget(commit_in) & !masked(commit_in) &
       tail_free_count() > 0) &
    (response_in -> response_pending()) &
    pick_legal(pick)
  ==>
  var next_write: stage_t;
      picked: stage_t;
      s: tail_slot_t;
      w: write_count_t;
      q: queue_t;
      detached: boolean;
  begin
    detached := false;

    -- Flush sequencing: hold, then detach once quiet
    if flush_busy then
      if flush_hold > 0 then
        flush_hold := flush_hold - 1;
      elsif queue_quiet(flush_queue) then
        detach(flush_queue);
        detached := true;
      end;
    end;

    -- Pick one operation and read its RAM entry
    undefine picked;
    picked.valid := false;
    if pick = 1 then
      w := response_to_pick();
      write_table[w].picked := true;
      picked.valid := true;
      picked.kind := OP_RESPONSE;
      picked.queue := write_table[w].queue;
    elsif pick = 2 then
      q := grant_fifo[0];
      for i: grant_index_t do
        if i + 1 < grant_count then grant_fifo[i] := grant_fifo[i + 1]; end;
      end;
      grant_count := grant_count - 1;
      undefine grant_fifo[grant_count];
      -- grants for a flushed queue are discarded
      if !masked(q) then
        picked.valid := true;
        picked.kind := OP_GRANT;
        picked.queue := q;
      end;
    elsif pick >= 3 then
      picked.valid := true;
      if pick < 3 + QUEUES then
        picked.kind := OP_TRANSFER;
        picked.queue := pick - 3;
      else
        picked.kind := OP_WRITEBACK;
        picked.queue := pick - 3 - QUEUES;
      end;
    end;
    if picked.valid then picked.data := ram[picked.queue]; end;

    if detached then
      flush_busy := false;
      undefine flush_queue;
    end;

    -- Decide the operation read in the previous cycle
    next_write := decide_stage;
    if next_write.valid then decide(next_write); end;

    -- Retire the write stage
    if write_stage.valid then
      write_back(write_stage);
      retired.valid := true;
      retired.queue := write_stage.queue;
      retired.value := write_stage.result;
    else
      undefine retired;
      retired.valid := false;
    end;

    write_stage := next_write;
    decide_stage := picked;
    if !write_stage.valid then undefine write_stage; write_stage.valid := false; end;
    if !decide_stage.valid then undefine decide_stage; decide_stage.valid := false; end;

    -- Tail read and append
    if append_ready then send_move(); end;

    -- Write response from DRAM, in order
    if response_in then
      w := WRITE_RECORDS;
      for i: write_index_t do
        if w = WRITE_RECORDS & i < write_count then
          if !write_table[i].responded then w := i; end;
        end;
      end;
      write_table[w].responded := true;
    end;

    -- Grant from replenish
    if grant_in < QUEUES then
      grant_fifo[grant_count] := grant_in;
      grant_count := grant_count + 1;
      granted[grant_in] := granted[grant_in] + BLOCK_CELLS;
    end;

    -- Commit from ingress
    if commit_in < QUEUES then
      s := free_tail_slot();
      tail[s].owner := TAIL_LIST;
      tail[s].cell.queue := commit_in;
      tail[s].cell.seq := next_seq[commit_in];
      tail_list[commit_in].slot[tail_list[commit_in].count] := s;
      tail_list[commit_in].count := tail_list[commit_in].count + 1;
      next_seq[commit_in] := next_seq[commit_in] + 1;
      committed[commit_in] := committed[commit_in] + 1;
    end;
  end;
end;

-- Flush start: the masks hold from the next cycle on, which is the cycle
-- of the register write
ruleset q: queue_t do
  rule "flush start"
    !flush_busy & flushes_left > 0
  ==>
  begin
    flush_busy := true;
    flush_queue := q;
    flush_hold := FLUSH_HOLD;
    flushes_left := flushes_left - 1;
  end;
end;

-- Ownership and agreement with the reference

function tail_owners_ok(): boolean;
var list_refs: array[tail_slot_t] of 0..2*TAIL_SLOTS;
    retained_refs: array[tail_slot_t] of 0..2*TAIL_SLOTS;
    transfer_refs: array[tail_slot_t] of 0..2*TAIL_SLOTS;
begin
  for s: tail_slot_t do
    list_refs[s] := 0;
    retained_refs[s] := 0;
    transfer_refs[s] := 0;
  end;
  for q: queue_t do
    for i: tail_pos_t do
      if i < tail_list[q].count then
        list_refs[tail_list[q].slot[i]] := list_refs[tail_list[q].slot[i]] + 1;
      end;
    end;
  end;
  for w: write_index_t do
    if w < write_count then
      if !write_table[w].claimed then
        for i: beat_t do
          retained_refs[write_table[w].slot[i]] := retained_refs[write_table[w].slot[i]] + 1;
        end;
      end;
    end;
  end;
  for m: move_index_t do
    if m < move_count then
      if moves[m].kind = MOVE_CELL then
        transfer_refs[moves[m].slot] := transfer_refs[moves[m].slot] + 1;
      end;
    end;
  end;
  for s: tail_slot_t do
    if list_refs[s] + retained_refs[s] + transfer_refs[s] > 1 then return false; end;
    switch tail[s].owner
    case TAIL_FREE:
      if list_refs[s] + retained_refs[s] + transfer_refs[s] != 0 then return false; end;
    case TAIL_LIST:
      if list_refs[s] != 1 then return false; end;
    case TAIL_RETAINED:
      if retained_refs[s] != 1 then return false; end;
    case TAIL_TRANSFER:
      if transfer_refs[s] != 1 then return false; end;
    end;
  end;
  return true;
end;

invariant "tail slot free or owned by exactly one owner" tail_owners_ok();

invariant "RAM equals the reference once written back"
  forall q: queue_t do
    (write_stage.valid & write_stage.queue = q) | ram[q] = reference[q]
  end;

invariant "tail list length matches the picture"
  forall q: queue_t do
    (write_stage.valid & write_stage.queue = q) |
      tail_list[q].count = committed[q] - ram[q].taken
  end;

-- Situations the run must reach. A run without flushes cannot reach the
-- flush cases.

cover "flush starts with an operation of the queue in flight"
  FLUSHES = 0 | (flush_busy & flush_hold = FLUSH_HOLD & op_in_flight(flush_queue));

cover "grant for a flushed queue waits to be discarded"
  FLUSHES = 0 |
  (flush_busy & exists i: grant_index_t do i < grant_count & grant_fifo[i] = flush_queue end);

cover "detach about to free tail cells"
  FLUSHES = 0 |
  (flush_busy & flush_hold = 0 & queue_quiet(flush_queue) & tail_list[flush_queue].count > 0);
