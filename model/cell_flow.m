-- Cell flow between units

const
  QUEUES: 2;
  BLOCK_CELLS: 2;
  TAIL_SLOTS: 4;
  HEAD_SLOTS: 4;
  PAGES: 2;
  PAGE_BLOCKS: 2;
  READ_IDS: 2;
  WRITE_RECORDS: 2;
  QUEUE_CELLS: 4;
  OTHER_QUEUE_CELLS: 2;
  DELAY_ENTRIES: 2;
  GRANT_ENTRIES: 1;
  APPEND_ENTRIES: 3;
  FLUSHES: 0;
  READ_ERRORS: 1;
  WRITE_ERRORS: 1;

  -- Rules under test. Setting one to false restores the rule it replaced,
  -- which the checker is expected to reject.
  CLAIM_OWNS_SLOTS: true;
  WRITEBACK_NEEDS_NO_CREDIT: true;
  PAGE_RELEASE_AFTER_READS: true;

type
  queue_t: 0..QUEUES-1;
  -- Slots, pages and read IDs are interchangeable while free, so they
  -- are scalarsets and the checker reduces by their symmetry.
  tail_slot_t: scalarset(TAIL_SLOTS);
  tail_pos_t: 0..TAIL_SLOTS-1;
  tail_count_t: 0..TAIL_SLOTS;
  head_slot_t: scalarset(HEAD_SLOTS);
  head_pos_t: 0..HEAD_SLOTS-1;
  head_count_t: 0..HEAD_SLOTS;
  page_t: scalarset(PAGES);
  chain_pos_t: 0..PAGES-1;
  page_count_t: 0..PAGES;
  page_block_t: 0..PAGE_BLOCKS-1;
  block_pos_t: 0..PAGE_BLOCKS;
  beat_t: 0..BLOCK_CELLS-1;
  seq_t: 0..QUEUE_CELLS-1;
  seq_count_t: 0..QUEUE_CELLS;
  block_count_t: 0..QUEUE_CELLS/BLOCK_CELLS;
  credit_t: 0..QUEUE_CELLS+BLOCK_CELLS;
  deficit_t: 1-BLOCK_CELLS..QUEUE_CELLS;
  read_id_t: scalarset(READ_IDS);
  write_index_t: 0..WRITE_RECORDS-1;
  write_count_t: 0..WRITE_RECORDS;
  delay_index_t: 0..DELAY_ENTRIES-1;
  delay_count_t: 0..DELAY_ENTRIES;
  grant_index_t: 0..GRANT_ENTRIES-1;
  grant_count_t: 0..GRANT_ENTRIES;
  append_index_t: 0..APPEND_ENTRIES-1;
  append_count_t: 0..APPEND_ENTRIES;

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

  -- tail writer's per-queue picture
  picture_t: record
    written: block_count_t;
    acked: block_count_t;
    consumed: block_count_t;
    credit: credit_t;
  end;

  write_record_t: record
    queue: queue_t;
    page: page_t;
    block: page_block_t;
    slot: array[beat_t] of tail_slot_t;
    claimed: boolean;
  end;

  append_kind_t: enum { APPEND_CELL, APPEND_BLOCK };

  head_append_t: record
    kind: append_kind_t;
    queue: queue_t;
    slot: tail_slot_t;
    owns: boolean;
    page: page_t;
    block: page_block_t;
    poison: boolean;
  end;

  page_state_t: enum { PAGE_FREE, PAGE_OWNED, PAGE_DRAINING };

  page_entry_t: record
    state: page_state_t;
    owner: queue_t;
    first_bad: block_pos_t;
  end;

  chain_t: record
    count: page_count_t;
    page: array[chain_pos_t] of page_t;
    read_block: page_block_t;
    write_block: block_pos_t;
  end;

  block_flags_t: record
    written: boolean;
    acked: boolean;
    claimed: boolean;
    read: boolean;
  end;

  read_record_t: record
    busy: boolean;
    queue: queue_t;
    page: page_t;
    block: page_block_t;
    slot: array[beat_t] of head_slot_t;
    beat: beat_t;
    poison: boolean;
  end;

  head_state_t: enum { HEAD_FREE, HEAD_RESERVED, HEAD_LANDED };

  head_entry_t: record
    state: head_state_t;
    cell: cell_t;
    poison: boolean;
  end;

  head_list_t: record
    count: head_count_t;
    slot: array[head_pos_t] of head_slot_t;
  end;

var
  -- ingress
  next_seq: array[queue_t] of seq_count_t;
  tail: array[tail_slot_t] of tail_entry_t;
  tail_list: array[queue_t] of tail_list_t;

  -- lookahead and replenish
  requestable: array[queue_t] of seq_count_t;
  deficit: array[queue_t] of deficit_t;
  delay_line: array[delay_index_t] of queue_t;
  delay_count: delay_count_t;
  grant_fifo: array[grant_index_t] of queue_t;
  grant_count: grant_count_t;

  -- tail writer
  picture: array[queue_t] of picture_t;
  write_table: array[write_index_t] of write_record_t;
  write_count: write_count_t;
  append_fifo: array[append_index_t] of head_append_t;
  append_count: append_count_t;

  -- page_alloc and DRAM
  page: array[page_t] of page_entry_t;
  chain: array[queue_t] of chain_t;
  dram: array[page_t] of array[page_block_t] of array[beat_t] of cell_t;
  block_flags: array[page_t] of array[page_block_t] of block_flags_t;

  -- read_cmd from head_egress, and mem_port reads
  read_cmd: read_record_t;
  read_table: array[read_id_t] of read_record_t;

  -- head_egress
  head: array[head_slot_t] of head_entry_t;
  head_list: array[queue_t] of head_list_t;
  expect: array[queue_t] of seq_count_t;

  -- flush
  flush_busy: boolean;
  flush_queue: queue_t;
  flushes_left: 0..FLUSHES;

  -- fault budget
  read_errors_left: 0..READ_ERRORS;
  write_errors_left: 0..WRITE_ERRORS;

-- Cells offered to a queue over one run: queue 0 fills two blocks of a
-- page, the others one block
function cell_budget(q: queue_t): seq_count_t;
begin
  if q = 0 then return QUEUE_CELLS; end;
  return OTHER_QUEUE_CELLS;
end;

-- Count free resources

function tail_free_count(): tail_count_t;
var n: tail_count_t;
begin
  n := 0;
  for s: tail_slot_t do
    if tail[s].owner = TAIL_FREE then n := n + 1; end;
  end;
  return n;
end;

function head_free_count(): head_count_t;
var n: head_count_t;
begin
  n := 0;
  for s: head_slot_t do
    if head[s].state = HEAD_FREE then n := n + 1; end;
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

function free_head_slot(): head_slot_t;
begin
  for s: head_slot_t do
    if head[s].state = HEAD_FREE then return s; end;
  end;
  error "no free head slot";
end;

function read_id_free(): boolean;
begin
  return exists r: read_id_t do !read_table[r].busy end;
end;

function free_read_record(): read_id_t;
begin
  for r: read_id_t do
    if !read_table[r].busy then return r; end;
  end;
  error "no free read ID";
end;

function page_free_exists(): boolean;
begin
  return exists p: page_t do page[p].state = PAGE_FREE end;
end;

function spare_page(): page_t;
begin
  for p: page_t do
    if page[p].state = PAGE_FREE then return p; end;
  end;
  error "no free page";
end;

-- Reads that may still fetch a block

function read_pending(p: page_t; b: page_block_t): boolean;
begin
  if read_cmd.busy & read_cmd.page = p & read_cmd.block = b then return true; end;
  if exists r: read_id_t do
       read_table[r].busy & read_table[r].page = p & read_table[r].block = b
     end then
    return true;
  end;
  for i: append_index_t do
    if i < append_count then
      if append_fifo[i].kind = APPEND_BLOCK & append_fifo[i].page = p &
         append_fifo[i].block = b then
        return true;
      end;
    end;
  end;
  return false;
end;

function page_read_pending(p: page_t): boolean;
begin
  return exists b: page_block_t do read_pending(p, b) end;
end;

-- Queue state used by the flush

function queue_quiet(q: queue_t): boolean;
begin
  for w: write_index_t do
    if w < write_count then
      if write_table[w].queue = q then return false; end;
    end;
  end;
  for r: read_id_t do
    if read_table[r].busy & read_table[r].queue = q then return false; end;
  end;
  if read_cmd.busy & read_cmd.queue = q then return false; end;
  for i: append_index_t do
    if i < append_count then
      if append_fifo[i].queue = q then return false; end;
    end;
  end;
  for g: grant_index_t do
    if g < grant_count then
      if grant_fifo[g] = q then return false; end;
    end;
  end;
  for d: delay_index_t do
    if d < delay_count then
      if delay_line[d] = q then return false; end;
    end;
  end;
  return true;
end;

function flushing(q: queue_t): boolean;
begin
  return flush_busy & flush_queue = q;
end;

function errors_seen(): boolean;
begin
  return read_errors_left < READ_ERRORS | write_errors_left < WRITE_ERRORS;
end;

function drained(): boolean;
begin
  return !flush_busy & write_count = 0 & append_count = 0 & grant_count = 0 &
         delay_count = 0 &
         (forall s: tail_slot_t do tail[s].owner = TAIL_FREE end) &
         (forall s: head_slot_t do head[s].state = HEAD_FREE end) &
         (forall r: read_id_t do !read_table[r].busy end) & !read_cmd.busy &
         (forall p: page_t do page[p].state != PAGE_DRAINING end) &
         (forall q: queue_t do picture[q].consumed = picture[q].written end);
end;

-- FIFO helpers

procedure push_append(a: head_append_t);
begin
  if append_count = APPEND_ENTRIES then error "head append stream overflow"; end;
  append_fifo[append_count] := a;
  append_count := append_count + 1;
end;

procedure pop_append();
begin
  for i: append_index_t do
    if i + 1 < append_count then append_fifo[i] := append_fifo[i + 1]; end;
  end;
  append_count := append_count - 1;
  undefine append_fifo[append_count];
end;

procedure pop_grant();
begin
  for i: grant_index_t do
    if i + 1 < grant_count then grant_fifo[i] := grant_fifo[i + 1]; end;
  end;
  grant_count := grant_count - 1;
  undefine grant_fifo[grant_count];
end;

procedure pop_delay();
begin
  for i: delay_index_t do
    if i + 1 < delay_count then delay_line[i] := delay_line[i + 1]; end;
  end;
  delay_count := delay_count - 1;
  undefine delay_line[delay_count];
end;

procedure pop_write();
begin
  for i: write_index_t do
    if i + 1 < write_count then write_table[i] := write_table[i + 1]; end;
  end;
  write_count := write_count - 1;
  undefine write_table[write_count];
end;

function pop_tail(q: queue_t): tail_slot_t;
var s: tail_slot_t;
begin
  if tail_list[q].count = 0 then error "tail list pop on an empty list"; end;
  s := tail_list[q].slot[0];
  for i: tail_pos_t do
    if i + 1 < tail_list[q].count then
      tail_list[q].slot[i] := tail_list[q].slot[i + 1];
    end;
  end;
  tail_list[q].count := tail_list[q].count - 1;
  undefine tail_list[q].slot[tail_list[q].count];
  if tail[s].owner != TAIL_LIST then error "tail list holds a slot it does not own"; end;
  return s;
end;

procedure pop_head(q: queue_t);
begin
  for i: head_pos_t do
    if i + 1 < head_list[q].count then
      head_list[q].slot[i] := head_list[q].slot[i + 1];
    end;
  end;
  head_list[q].count := head_list[q].count - 1;
  undefine head_list[q].slot[head_list[q].count];
end;

procedure link_head(q: queue_t; s: head_slot_t);
begin
  if head_list[q].count = HEAD_SLOTS then error "head list overflow"; end;
  head_list[q].slot[head_list[q].count] := s;
  head_list[q].count := head_list[q].count + 1;
end;

-- page_alloc

procedure free_page(p: page_t);
begin
  page[p].state := PAGE_FREE;
  undefine page[p].owner;
  undefine page[p].first_bad;
end;

-- Forget the contents of a page that no read can reach
procedure forget_page(p: page_t);
begin
  undefine dram[p];
  undefine block_flags[p];
end;

-- PAGE_OP_APPEND: next block address for a writeback
procedure page_append(q: queue_t; var p: page_t; var b: page_block_t);
var n: page_t;
begin
  if chain[q].count = 0 | chain[q].write_block = PAGE_BLOCKS then
    if !page_free_exists() then error "page append without a free page"; end;
    n := spare_page();
    page[n].state := PAGE_OWNED;
    page[n].owner := q;
    page[n].first_bad := PAGE_BLOCKS;
    if chain[q].count = 0 then chain[q].read_block := 0; end;
    chain[q].page[chain[q].count] := n;
    chain[q].count := chain[q].count + 1;
    chain[q].write_block := 0;
  end;
  p := chain[q].page[chain[q].count - 1];
  b := chain[q].write_block;
  chain[q].write_block := chain[q].write_block + 1;
end;

-- PAGE_OP_CONSUME: oldest block of the queue, with its poison
procedure page_consume(q: queue_t; var p: page_t; var b: page_block_t; var poison: boolean);
begin
  if chain[q].count = 0 then error "page consume on an empty chain"; end;
  if chain[q].count = 1 & chain[q].read_block >= chain[q].write_block then
    error "page consume of an unwritten block";
  end;
  p := chain[q].page[0];
  b := chain[q].read_block;
  poison := page[p].first_bad <= b;

  -- Leave the page when its last block is consumed, or when the chain
  -- drains, so that a drained queue holds no page
  if b + 1 = PAGE_BLOCKS | (chain[q].count = 1 & b + 1 = chain[q].write_block) then
    for i: chain_pos_t do
      if i + 1 < chain[q].count then chain[q].page[i] := chain[q].page[i + 1]; end;
    end;
    chain[q].count := chain[q].count - 1;
    undefine chain[q].page[chain[q].count];
    chain[q].read_block := 0;
    if chain[q].count = 0 then
      undefine chain[q].read_block;
      undefine chain[q].write_block;
    end;
    if PAGE_RELEASE_AFTER_READS then
      page[p].state := PAGE_DRAINING;
      undefine page[p].owner;
      undefine page[p].first_bad;
    else
      free_page(p);
    end;
  else
    chain[q].read_block := b + 1;
  end;
end;

-- PAGE_OP_POISON: write error on a block that is not consumed
procedure page_poison(q: queue_t; p: page_t; b: page_block_t);
begin
  if page[p].state != PAGE_OWNED then error "page poison for a page that is not owned"; end;
  if page[p].owner != q then error "page poison for a page of another queue"; end;
  if b < page[p].first_bad then page[p].first_bad := b; end;
end;

startstate
begin
  undefine tail;
  undefine tail_list;
  undefine delay_line;
  undefine grant_fifo;
  undefine write_table;
  undefine append_fifo;
  undefine page;
  undefine chain;
  undefine dram;
  undefine block_flags;
  undefine read_table;
  undefine read_cmd;
  read_cmd.busy := false;
  undefine head;
  undefine head_list;
  undefine flush_queue;
  for q: queue_t do
    next_seq[q] := 0;
    tail_list[q].count := 0;
    requestable[q] := 0;
    deficit[q] := 0;
    picture[q].written := 0;
    picture[q].acked := 0;
    picture[q].consumed := 0;
    picture[q].credit := 0;
    chain[q].count := 0;
    head_list[q].count := 0;
    expect[q] := 0;
  end;
  for s: tail_slot_t do tail[s].owner := TAIL_FREE; end;
  for s: head_slot_t do
    head[s].state := HEAD_FREE;
  end;
  for p: page_t do page[p].state := PAGE_FREE; end;
  for r: read_id_t do read_table[r].busy := false; end;
  delay_count := 0;
  grant_count := 0;
  write_count := 0;
  append_count := 0;
  flush_busy := false;
  flushes_left := FLUSHES;
  read_errors_left := READ_ERRORS;
  write_errors_left := WRITE_ERRORS;
end;

ruleset q: queue_t do

  -- Accept a cell into a free tail slot
  rule "ingress commit"
    next_seq[q] < cell_budget(q) & !flushing(q) & tail_free_count() > 0
  ==>
  var s: tail_slot_t;
  begin
    s := free_tail_slot();
    tail[s].owner := TAIL_LIST;
    tail[s].cell.queue := q;
    tail[s].cell.seq := next_seq[q];
    tail_list[q].slot[tail_list[q].count] := s;
    tail_list[q].count := tail_list[q].count + 1;
    next_seq[q] := next_seq[q] + 1;
    requestable[q] := requestable[q] + 1;
  end;

  -- Accept a real request into the delay line
  rule "lookahead request accepted"
    requestable[q] > 0 & !flushing(q) & delay_count < DELAY_ENTRIES
  ==>
  begin
    delay_line[delay_count] := q;
    delay_count := delay_count + 1;
    requestable[q] := requestable[q] - 1;
    deficit[q] := deficit[q] + 1;
  end;

  -- Grant b cells to a queue with an uncovered request
  rule "replenish grant"
    deficit[q] > 0 & !flushing(q) & grant_count < GRANT_ENTRIES
  ==>
  begin
    deficit[q] := deficit[q] - BLOCK_CELLS;
    grant_fifo[grant_count] := q;
    grant_count := grant_count + 1;
  end;

  -- Move one tail cell under credit
  rule "tail_writer transfer"
    !flushing(q) & picture[q].credit > 0 & tail_list[q].count > 0 &
    append_count < APPEND_ENTRIES
  ==>
  var a: head_append_t;
      s: tail_slot_t;
  begin
    cover "credit of a whole grant moves a cell"
      picture[q].credit = BLOCK_CELLS;
    s := pop_tail(q);
    tail[s].owner := TAIL_TRANSFER;
    undefine a;
    a.kind := APPEND_CELL;
    a.queue := q;
    a.slot := s;
    a.owns := true;
    push_append(a);
    picture[q].credit := picture[q].credit - 1;
  end;

  -- Write the oldest b tail cells to DRAM and retain their copies
  rule "tail_writer writeback"
    !flushing(q) & write_count < WRITE_RECORDS &
    (WRITEBACK_NEEDS_NO_CREDIT
       -> picture[q].credit = 0 & tail_list[q].count >= BLOCK_CELLS) &
    (!WRITEBACK_NEEDS_NO_CREDIT
       -> tail_list[q].count >= picture[q].credit + BLOCK_CELLS) &
    ((chain[q].count > 0 & chain[q].write_block < PAGE_BLOCKS) | page_free_exists())
  ==>
  var p: page_t;
      b: page_block_t;
      s: tail_slot_t;
  begin
    page_append(q, p, b);
    if read_pending(p, b) then error "write to a block with a read outstanding"; end;
    if !isundefined(block_flags[p][b].written) then
      if block_flags[p][b].written & !block_flags[p][b].claimed &
         !block_flags[p][b].read then
        error "write over a block that was never consumed";
      end;
    end;
    write_table[write_count].queue := q;
    write_table[write_count].page := p;
    write_table[write_count].block := b;
    write_table[write_count].claimed := false;
    for i: beat_t do
      s := pop_tail(q);
      tail[s].owner := TAIL_RETAINED;
      write_table[write_count].slot[i] := s;
      dram[p][b][i] := tail[s].cell;
    end;
    write_count := write_count + 1;
    block_flags[p][b].written := true;
    block_flags[p][b].acked := false;
    block_flags[p][b].claimed := false;
    block_flags[p][b].read := false;
    picture[q].written := picture[q].written + 1;
  end;

  -- Start a flush: masks take effect in this step
  rule "page_alloc flush start"
    !flush_busy & flushes_left > 0
  ==>
  begin
    flush_busy := true;
    flush_queue := q;
    flushes_left := flushes_left - 1;
  end;

end;

-- Room in the append stream for the oldest grant

function route_ready(): boolean;
var q: queue_t;
begin
  if grant_count = 0 then return false; end;
  q := grant_fifo[0];
  if flushing(q) then return true; end;
  if picture[q].consumed < picture[q].acked then
    return append_count < APPEND_ENTRIES;
  end;
  if picture[q].consumed < picture[q].written then
    return append_count + BLOCK_CELLS <= APPEND_ENTRIES;
  end;
  return true;
end;

-- Route the oldest grant: DRAM read, claim, or credit
rule "tail_writer grant"
  route_ready()
==>
var q: queue_t;
    a: head_append_t;
    p: page_t;
    b: page_block_t;
    poison: boolean;
    w: write_count_t;
begin
  q := grant_fifo[0];
  if flushing(q) then
    -- grant still on its way when the flush started
    pop_grant();
  elsif picture[q].consumed < picture[q].acked then
    -- oldest block acknowledged: DRAM read
    cover "grant reads an acknowledged block" true;
    page_consume(q, p, b, poison);
    undefine a;
    a.kind := APPEND_BLOCK;
    a.queue := q;
    a.page := p;
    a.block := b;
    a.poison := poison;
    push_append(a);
    picture[q].consumed := picture[q].consumed + 1;
    pop_grant();
  elsif picture[q].consumed < picture[q].written then
    -- oldest block still unacknowledged: claim its retained copies
    w := WRITE_RECORDS;
    for i: write_index_t do
      if w = WRITE_RECORDS & i < write_count then
        if write_table[i].queue = q & !write_table[i].claimed then w := i; end;
      end;
    end;
    if w = WRITE_RECORDS then error "claim finds no retained block"; end;
    cover "grant claims an unacknowledged block" true;
    p := write_table[w].page;
    b := write_table[w].block;
    if block_flags[p][b].acked then error "claim of an acknowledged block"; end;
    block_flags[p][b].claimed := true;
    write_table[w].claimed := true;
    page_consume(q, p, b, poison);
    if write_table[w].page != p | write_table[w].block != b then
      error "claimed record and page chain disagree";
    end;
    for i: beat_t do
      undefine a;
      a.kind := APPEND_CELL;
      a.queue := q;
      a.slot := write_table[w].slot[i];
      a.owns := CLAIM_OWNS_SLOTS;
      push_append(a);
      if CLAIM_OWNS_SLOTS then
        if tail[a.slot].owner != TAIL_RETAINED then
          error "claim of a slot that is not retained";
        end;
        tail[a.slot].owner := TAIL_TRANSFER;
      end;
    end;
    picture[q].consumed := picture[q].consumed + 1;
    pop_grant();
  else
    -- nothing in DRAM: the grant becomes credit
    cover "grant becomes credit" true;
    picture[q].credit := picture[q].credit + BLOCK_CELLS;
    pop_grant();
  end;
end;

-- In-order write response, OKAY or an error
ruleset bad: boolean do
  rule "mem_port write_rsp"
    write_count > 0 & (bad -> write_errors_left > 0)
  ==>
  var q: queue_t;
      s: tail_slot_t;
  begin
    q := write_table[0].queue;
    if bad then write_errors_left := write_errors_left - 1; end;
    if !write_table[0].claimed | !CLAIM_OWNS_SLOTS then
      for i: beat_t do
        s := write_table[0].slot[i];
        if CLAIM_OWNS_SLOTS & tail[s].owner != TAIL_RETAINED then
          error "write response frees a slot it does not own";
        end;
        tail[s].owner := TAIL_FREE;
        undefine tail[s].cell;
      end;
    end;
    cover "write response frees retained copies" !write_table[0].claimed;
    cover "write response of a claimed block frees nothing" write_table[0].claimed;
    cover "write error on a claimed block" write_table[0].claimed & bad;
    if !write_table[0].claimed then
      block_flags[write_table[0].page][write_table[0].block].acked := true;
      if bad then page_poison(q, write_table[0].page, write_table[0].block); end;
    end;
    picture[q].acked := picture[q].acked + 1;
    pop_write();
  end;
end;

-- Head append of a transfer cell: read and free its tail slot
rule "head_egress append CELL"
  append_count > 0 & append_fifo[0].kind = APPEND_CELL & head_free_count() > 0
==>
var q: queue_t;
    t: tail_slot_t;
    h: head_slot_t;
begin
  q := append_fifo[0].queue;
  t := append_fifo[0].slot;
  if append_fifo[0].owns & tail[t].owner != TAIL_TRANSFER then
    error "transfer reads a slot it does not own";
  end;
  if tail[t].owner = TAIL_FREE | tail[t].owner = TAIL_LIST then
    error "transfer reads a slot that was freed";
  end;
  if tail[t].cell.queue != q then error "transfer reads a cell of another queue"; end;
  h := free_head_slot();
  head[h].state := HEAD_LANDED;
  head[h].cell := tail[t].cell;
  head[h].poison := false;
  link_head(q, h);
  if append_fifo[0].owns then
    tail[t].owner := TAIL_FREE;
    undefine tail[t].cell;
  end;
  pop_append();
end;

-- Head append of a block: reserve b slots and hold them in read_cmd
rule "head_egress append BLOCK"
  append_count > 0 & append_fifo[0].kind = APPEND_BLOCK &
  head_free_count() >= BLOCK_CELLS & !read_cmd.busy
==>
var q: queue_t;
    h: head_slot_t;
begin
  q := append_fifo[0].queue;
  read_cmd.busy := true;
  read_cmd.queue := q;
  read_cmd.page := append_fifo[0].page;
  read_cmd.block := append_fifo[0].block;
  read_cmd.beat := 0;
  read_cmd.poison := append_fifo[0].poison;
  for i: beat_t do
    h := free_head_slot();
    head[h].state := HEAD_RESERVED;
    read_cmd.slot[i] := h;
    link_head(q, h);
  end;
  pop_append();
end;

-- Take read_cmd into a free read ID and issue AR
rule "mem_port read_cmd"
  read_cmd.busy & read_id_free()
==>
var r: read_id_t;
    p: page_t;
    b: page_block_t;
begin
  p := read_cmd.page;
  b := read_cmd.block;
  if isundefined(block_flags[p][b].written) then error "read of a block never written"; end;
  if !block_flags[p][b].acked then error "read of a block before its write response"; end;
  if block_flags[p][b].claimed then error "read of a block consumed by transfer"; end;
  if block_flags[p][b].read then error "second read of a block"; end;
  block_flags[p][b].read := true;
  cover "read of a poisoned block" read_cmd.poison;
  cover "read issued while another is outstanding" !read_id_free() | exists r2: read_id_t do read_table[r2].busy end;
  r := free_read_record();
  read_table[r] := read_cmd;
  undefine read_cmd;
  read_cmd.busy := false;
end;

-- Read beat of any outstanding ID, OKAY or an error
ruleset r: read_id_t; bad: boolean do
  rule "mem_port landing"
    read_table[r].busy & (bad -> read_errors_left > 0)
  ==>
  var h: head_slot_t;
      i: beat_t;
  begin
    i := read_table[r].beat;
    h := read_table[r].slot[i];
    if head[h].state != HEAD_RESERVED then error "landing into a slot that is not reserved"; end;
    if bad then read_errors_left := read_errors_left - 1; end;
    cover "beat lands while another read is outstanding"
      exists r2: read_id_t do r2 != r & read_table[r2].busy end;
    head[h].state := HEAD_LANDED;
    head[h].cell := dram[read_table[r].page][read_table[r].block][i];
    head[h].poison := read_table[r].poison | bad;
    if i + 1 = BLOCK_CELLS then
      undefine read_table[r];
      read_table[r].busy := false;
    else
      read_table[r].beat := i + 1;
    end;
  end;
end;

-- Oldest request leaves the delay line. A real request of a flushed queue
-- leaves as a placeholder, and takes its head slot with it once landed.
rule "head_egress exit"
  delay_count > 0 &
  (head_list[delay_line[0]].count = 0 -> flushing(delay_line[0])) &
  (head_list[delay_line[0]].count > 0 ->
     head[head_list[delay_line[0]].slot[0]].state = HEAD_LANDED)
==>
var q: queue_t;
    h: head_slot_t;
begin
  q := delay_line[0];
  if head_list[q].count > 0 then
    h := head_list[q].slot[0];
    if !flushing(q) then
      cover "cell leaves poisoned" head[h].poison;
      if head[h].poison then
        if !errors_seen() then error "poisoned cell without a memory error"; end;
      else
        if head[h].cell.queue != q then error "cell of another queue leaves"; end;
        if head[h].cell.seq != expect[q] then error "cell leaves out of order"; end;
      end;
      expect[q] := expect[q] + 1;
    end;
    head[h].state := HEAD_FREE;
    undefine head[h].cell;
    undefine head[h].poison;
    pop_head(q);
  end;
  pop_delay();
end;

-- Return a consumed page once no read of it remains
ruleset p: page_t do
  rule "page_alloc release"
    page[p].state = PAGE_DRAINING & !page_read_pending(p)
  ==>
  begin
    cover "page released after its reads" true;
    free_page(p);
    forget_page(p);
  end;
end;

-- Detach the flushed queue once quiet
rule "page_alloc flush_detach"
  flush_busy & queue_quiet(flush_queue)
==>
var q: queue_t;
    s: tail_slot_t;
    h: head_slot_t;
    p: page_t;
begin
  q := flush_queue;
  for i: tail_pos_t do
    if i < tail_list[q].count then
      s := tail_list[q].slot[i];
      if tail[s].owner != TAIL_LIST then error "detach of a tail slot not on the list"; end;
      tail[s].owner := TAIL_FREE;
      undefine tail[s].cell;
    end;
  end;
  undefine tail_list[q];
  tail_list[q].count := 0;
  for i: head_pos_t do
    if i < head_list[q].count then
      h := head_list[q].slot[i];
      if head[h].state != HEAD_LANDED then error "detach of a head slot still landing"; end;
      head[h].state := HEAD_FREE;
      undefine head[h].cell;
      undefine head[h].poison;
    end;
  end;
  undefine head_list[q];
  head_list[q].count := 0;
  for i: chain_pos_t do
    if i < chain[q].count then
      p := chain[q].page[i];
      if page[p].state != PAGE_OWNED | page[p].owner != q then
        error "detach of a page the queue does not own";
      end;
      free_page(p);
      forget_page(p);
    end;
  end;
  undefine chain[q];
  chain[q].count := 0;
  picture[q].written := 0;
  picture[q].acked := 0;
  picture[q].consumed := 0;
  picture[q].credit := 0;
  requestable[q] := 0;
  deficit[q] := 0;
  expect[q] := next_seq[q];
  flush_busy := false;
  undefine flush_queue;
end;

-- Drained: nothing buffered and nothing in flight
rule "drained"
  drained()
==>
begin
  for q: queue_t do
    if expect[q] != next_seq[q] then error "drained with cells lost"; end;
  end;
end;

-- Ownership

function tail_owners_ok(): boolean;
var list_refs: array[tail_slot_t] of 0..2*TAIL_SLOTS;
    retained_refs: array[tail_slot_t] of 0..2*TAIL_SLOTS;
    transfer_refs: array[tail_slot_t] of 0..2*TAIL_SLOTS;
    reads: array[tail_slot_t] of 0..2*TAIL_SLOTS;
begin
  for s: tail_slot_t do
    list_refs[s] := 0;
    retained_refs[s] := 0;
    transfer_refs[s] := 0;
    reads[s] := 0;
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
      if !write_table[w].claimed | !CLAIM_OWNS_SLOTS then
        for i: beat_t do
          retained_refs[write_table[w].slot[i]] := retained_refs[write_table[w].slot[i]] + 1;
        end;
      end;
    end;
  end;
  for i: append_index_t do
    if i < append_count then
      if append_fifo[i].kind = APPEND_CELL then
        reads[append_fifo[i].slot] := reads[append_fifo[i].slot] + 1;
        if append_fifo[i].owns then
          transfer_refs[append_fifo[i].slot] := transfer_refs[append_fifo[i].slot] + 1;
        end;
      end;
    end;
  end;
  for s: tail_slot_t do
    if list_refs[s] + retained_refs[s] + transfer_refs[s] > 1 then return false; end;
    switch tail[s].owner
    case TAIL_FREE:
      if list_refs[s] + retained_refs[s] + reads[s] != 0 then return false; end;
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

function head_owners_ok(): boolean;
var list_refs: array[head_slot_t] of 0..2*HEAD_SLOTS;
    landing_refs: array[head_slot_t] of 0..2*HEAD_SLOTS;
begin
  for s: head_slot_t do
    list_refs[s] := 0;
    landing_refs[s] := 0;
  end;
  for q: queue_t do
    for i: head_pos_t do
      if i < head_list[q].count then
        list_refs[head_list[q].slot[i]] := list_refs[head_list[q].slot[i]] + 1;
      end;
    end;
  end;
  for r: read_id_t do
    if read_table[r].busy then
      for i: beat_t do
        if i >= read_table[r].beat then
          landing_refs[read_table[r].slot[i]] := landing_refs[read_table[r].slot[i]] + 1;
        end;
      end;
    end;
  end;
  if read_cmd.busy then
    for i: beat_t do
      landing_refs[read_cmd.slot[i]] := landing_refs[read_cmd.slot[i]] + 1;
    end;
  end;
  for s: head_slot_t do
    if head[s].state = HEAD_FREE then
      if list_refs[s] != 0 | landing_refs[s] != 0 then return false; end;
    else
      if list_refs[s] != 1 then return false; end;
      if (head[s].state = HEAD_RESERVED) != (landing_refs[s] = 1) then return false; end;
      if landing_refs[s] > 1 then return false; end;
    end;
  end;
  return true;
end;

function page_owners_ok(): boolean;
var refs: array[page_t] of 0..2*PAGES;
begin
  for p: page_t do refs[p] := 0; end;
  for q: queue_t do
    for i: chain_pos_t do
      if i < chain[q].count then
        if page[chain[q].page[i]].state != PAGE_OWNED then return false; end;
        if page[chain[q].page[i]].owner != q then return false; end;
        refs[chain[q].page[i]] := refs[chain[q].page[i]] + 1;
      end;
    end;
  end;
  for p: page_t do
    if (page[p].state = PAGE_OWNED) != (refs[p] = 1) then return false; end;
    if refs[p] > 1 then return false; end;
  end;
  return true;
end;

invariant "tail slot free or owned by exactly one owner" tail_owners_ok();
invariant "head slot free or owned by exactly one queue" head_owners_ok();
invariant "page free, draining or on exactly one chain" page_owners_ok();

-- Situations the run must reach. A run without flushes, read errors or
-- with one page cannot reach some of them, which the constants mark.

cover "read error on a beat"
  READ_ERRORS = 0 | read_errors_left < READ_ERRORS;

cover "flush active with a read in flight"
  FLUSHES = 0 |
  (flush_busy & exists r: read_id_t do read_table[r].busy & read_table[r].queue = flush_queue end);

cover "flush active with a write in flight"
  FLUSHES = 0 |
  (flush_busy & exists w: write_index_t do
     w < write_count & write_table[w].queue = flush_queue end);

cover "flush active with an append in flight"
  FLUSHES = 0 |
  (flush_busy & exists i: append_index_t do
     i < append_count & append_fifo[i].queue = flush_queue end);

cover "grant for a flushed queue still on its way"
  FLUSHES = 0 |
  (flush_busy & exists g: grant_index_t do g < grant_count & grant_fifo[g] = flush_queue end);

cover "flushed request about to take its landed cell"
  FLUSHES = 0 |
  (flush_busy & delay_count > 0 & delay_line[0] = flush_queue &
   head_list[flush_queue].count > 0 &
   head[head_list[flush_queue].slot[0]].state = HEAD_LANDED);

cover "detach about to free tail cells"
  FLUSHES = 0 | (flush_busy & queue_quiet(flush_queue) & tail_list[flush_queue].count > 0);

cover "detach about to free head cells"
  FLUSHES = 0 | (flush_busy & queue_quiet(flush_queue) & head_list[flush_queue].count > 0);

cover "detach about to return a page"
  FLUSHES = 0 | (flush_busy & queue_quiet(flush_queue) & chain[flush_queue].count > 0);

cover "block reservation waits for head slots"
  FLUSHES = 0 |
  (append_count > 0 & append_fifo[0].kind = APPEND_BLOCK & head_free_count() < BLOCK_CELLS);

cover "page release waits for a read"
  exists p: page_t do page[p].state = PAGE_DRAINING & page_read_pending(p) end;

cover "writeback waits for a page"
  PAGES > 1 | exists q: queue_t do
    !flushing(q) & picture[q].credit = 0 & tail_list[q].count >= BLOCK_CELLS &
    write_count < WRITE_RECORDS &
    !((chain[q].count > 0 & chain[q].write_block < PAGE_BLOCKS) | page_free_exists())
  end;

cover "egress waits for a landing"
  delay_count > 0 & head_list[delay_line[0]].count > 0 &
  head[head_list[delay_line[0]].slot[0]].state = HEAD_RESERVED;

cover "writes of both queues outstanding"
  PAGES = 1 | (write_count = 2 & write_table[0].queue != write_table[1].queue);

cover "tail full"
  tail_free_count() = 0;
