Protocol models
===============

Two Murphi models check the protocol that moves a queue's cells between the
units before and alongside the RTL. ``model/cell_flow.m`` models the unit
messages that carry cells from intake to egress, one message at a time in any
interleaving. ``model/tail_pipeline.m`` models the tail writer's routing
pipeline cycle by cycle, with its per-queue state read at the pick and
written back later. Both are checked exhaustively with Rumur at the smallest
sizes at which two queues, two reads and two writes collide.

The models check ownership, cell order, the DRAM read rules and progress.
Cells are per-queue sequence numbers, so a cell that is lost, duplicated,
reordered or taken from another queue shows as a wrong number at the point
where it leaves.

Running the models
------------------

You need Rumur (``apt-get install rumur``) and a C compiler. ``make model``
at the top level runs every model. It generates C into ``build/model``,
compiles it with ``-O2 -mcx16``, runs each verifier with four threads and
fails on any invariant violation, failed assertion, deadlock or uncovered
situation. A missing ``rumur`` stops the run with an install hint.

.. code-block:: sh

   make model                       # every run, about 3 minutes
   make -C model cell_flow          # one run
   make -C model counterexamples    # the known-bad rules, each must fail

Each run prints its state count and time. A failing run prints the rules of
its counterexample, and the full trace is in ``build/model/<run>.log``.

``make -C model counterexamples`` puts back, one at a time, each rule that
the models had to replace, and passes only if the checker rejects every one
of them with the expected error. The constants that select these rules stay
in the model files (see Counterexamples).

Cell flow model
---------------

The model holds the state of every unit that a cell passes through and one
rule per message. A message that arrives in a state that does not expect it
is an explicit error of the receiving rule.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule (message)
     - What it does
   * - ``ingress commit``
     - Takes a free tail slot and links the cell at the end of its queue's
       tail list.
   * - ``lookahead request accepted``
     - Accepts a real request while the queue has a requestable cell, into a
       delay line of two entries.
   * - ``replenish grant``
     - Grants b cells to any queue with A(q) > C(q) (lookahead eligibility).
   * - ``tail_writer grant``
     - Routes the oldest grant: a ``CONSUME`` and a ``BLOCK`` append for an
       acknowledged block, a claim of an unacknowledged block (its retained
       slots pass to b ``CELL`` appends), or b cells of credit. A grant of a
       queue being flushed is discarded.
   * - ``tail_writer transfer``
     - Moves the oldest tail cell of a queue with credit as a ``CELL``
       append.
   * - ``tail_writer writeback``
     - Takes a block position (``APPEND``), writes the b oldest tail cells to
       DRAM and keeps them retained in a write record.
   * - ``mem_port write_rsp``
     - Takes the oldest write record, with OKAY or an error. An unclaimed
       record frees its retained slots, and an error on it poisons the page
       from that block on. A claimed record frees nothing.
   * - ``head_egress append CELL``
     - Reads the cell's tail slot, frees it, and writes the cell into a free
       head slot at the end of the queue's head list.
   * - ``head_egress append BLOCK``
     - Reserves b head slots at the end of the queue's head list into
       ``read_cmd``.
   * - ``mem_port read_cmd``
     - Takes a free read ID and issues the read.
   * - ``mem_port landing``
     - Lands the next beat of any outstanding read, OKAY or an error, into
       its reserved slot. Beats of different IDs interleave freely.
   * - ``head_egress exit``
     - Pops the head of the oldest request's queue once landed and checks
       the cell. A real request of a queue being flushed leaves as a
       placeholder and takes its head slot with it once landed.
   * - ``page_alloc release``
     - Returns a page whose blocks are all consumed once no read of it is
       pending.
   * - ``page_alloc flush start``, ``page_alloc flush_detach``
     - Start the flush of one queue (masks), and detach its lists, pages and
       counts once the queue is quiet.

The invariants and checks are:

- every tail slot is free or owned by exactly one of a tail list, a retained
  write record or a pending transfer, and no pending read names a free slot,
- every head slot is free or on exactly one head list, and a slot is
  reserved exactly while one read will land in it,
- every page is free, draining or on exactly one chain,
- a cell leaves in its queue's order, with nothing lost or duplicated, except
  that a poisoned cell only counts its place and the cells of a flushed queue
  are dropped,
- a poisoned cell leaves only after a memory error,
- a block is read only after its write response, never after it was claimed,
  and at most once,
- no block is written while a read of its address is pending, and no block
  is overwritten before it was consumed,
- a state with anything buffered or in flight has an enabled rule, and a
  drained state has lost no cell.

Sizes
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Constant
     - ``cell_flow``
     - ``cell_flow_flush``
   * - Queues
     - 2
     - 2
   * - Block size b
     - 2
     - 2
   * - Cells offered, queue 0 and queue 1
     - 4 and 2
     - 4 and 2
   * - Tail slots, head slots
     - 4, 4
     - 4, 4
   * - Pages, blocks per page
     - 2, 2
     - 1, 2
   * - Read IDs, write records
     - 2, 2
     - 2, 2
   * - Delay-line entries, grant FIFO, append stream
     - 2, 1, 3
     - 2, 1, 3
   * - Read errors, write errors, flushes per run
     - 1, 1, 0
     - 0, 1, 1

Slots, pages and read IDs are scalarsets, so the checker reduces states that
differ only by which free slot, page or ID was taken.

Tail pipeline model
-------------------

Each rule firing is one clock cycle, with every combination of the cycle's
inputs: a commit, a grant, a write response, the head side taking or
refusing an append, and the pick. The per-queue state (cells taken from the
tail, credit, blocks written, acknowledged and consumed) is a RAM entry read
at the pick and written back two cycles later.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - Pick
     - Choose one of: the oldest answered write record, the oldest grant, a
       transfer-ready queue, a writeback-ready queue. Ready bits follow the
       RAM write-back. Read the queue's RAM entry. A grant of a queue being
       flushed is discarded here.
   * - Decide
     - Forward the entry from the write stage and from the write-back of the
       previous cycle, then route: read, claim, credit, transfer one cell,
       write back b cells, or retire a write record. A pick that the
       forwarded state no longer supports does nothing.
   * - Write
     - Write the entry back. Pop tail cells, push write records and appends,
       mark claimed records, and free the retained slots of a retired
       unclaimed record.

A reference copy of the per-queue state applies each operation atomically at
its decision. The model checks that the forwarded entry equals the reference
at every decision and that the RAM equals it once written back. It also
checks tail slot ownership, the order of the append stream per queue and,
in the flush run, that no operation of the flushed queue is in flight at the
detach.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Constant
     - ``tail_pipeline``
     - ``tail_pipeline_flush``
   * - Queues, block size b
     - 2, 2
     - 2, 2
   * - Cells offered, queue 0 and queue 1
     - 4 and 2
     - 3 and 2
   * - Tail slots, write records
     - 4, 2
     - 4, 2
   * - Grant FIFO, append stage
     - 2, 3
     - 2, 3
   * - Flushes per run, hold before the quiet check
     - 0
     - 1, 2 cycles

Results
-------

Measured with ``make model`` on the 8-core build machine while other builds
were running (load averages of 10 to 18), four threads per run, over three
runs. The times follow the load. The state counts do not change.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time
     - Result
   * - ``cell_flow``
     - 555,019
     - 23 to 59 s
     - pass
   * - ``cell_flow_flush``
     - 1,284,108
     - 34 to 72 s
     - pass
   * - ``tail_pipeline``
     - 228,507
     - 11 to 22 s
     - pass
   * - ``tail_pipeline_flush``
     - 474,307
     - 16 to 38 s
     - pass

The whole target, with generation and compilation, took 2 minutes 47
seconds to 3 minutes 25 seconds, and ``make -C model counterexamples`` took
about one minute.

Every run must also reach each situation named by a ``cover`` in its model,
for example a claim, a read of a poisoned block, beats of two reads
interleaved, a page release waiting for a read, writeback waiting for a page,
a flush with a read, a write and an append in flight, a stale pick and each
forwarding path. An unreached situation fails the run. A situation that a
run's constants rule out, such as a flush in a run without flushes, is
written to hold trivially in that run.

What the models leave out
-------------------------

Both models:

- There is no time. A request leaves whenever its cell has landed, so a head
  miss is a stall, and the latency cover, the fixed delay and the head bound
  are not checked. With no flush the head never ran short of slots at four
  slots (two pending requests plus Q(b-1)).
- Only lookahead mode is modeled. Low-latency grants and the transfers
  without credit in that mode are left out, and so are mode changes, reset,
  the read and write deadlines, contract violations, late responses, drops
  (a full tail only stops intake) and refused requests other than those of a
  flushed queue.
- The lazy threshold and the high watermark are left out: a ready queue may
  be written back at any time. This covers every threshold for safety but
  not for progress.

The cell flow model merges ``tail_read`` and ``tail_data`` into the append:
a ``CELL`` reads and frees its tail slot when head_egress takes it. A write
burst with its ``APPEND`` is one step, DRAM takes the data at once and a read
takes its data at its R beat, which gives the widest window for a write to
meet a read of the same address. Head halves, prefetched slot groups,
reclaim chains (a detach frees at once) and the output FIFO are left out. The
cell budgets keep each queue's page chain to one page, so chains of several
pages are not exercised.

The tail pipeline model has one pick per cycle, chosen freely among the ready
sources. As built, the tail writer runs the writeback pick, the transfer pick
and the decision pipeline side by side, each with its own conflict checks
against the others, and a transfer moves up to its credit at once. That
structure is not modeled, so its conflict checks are not covered by this
run. A writeback pops its b cells in its write stage, the tail read port,
write buffer and page requests are left out, and grants may arrive in any
cycle with room in the FIFO.

The runs are cut to finish in a few minutes each. The two-page run has no
flush, and the flush run has one page and no read errors, so a flush is
never checked against two pages in use or against a read error. The
pipeline's flush run offers queue 0 three cells instead of four, so it never
has two blocks of queue 0 in flight during a flush.

Rules the models needed
-----------------------

The architecture left these points open. The models pass with each rule as
written here, and the specification should state them.

#. A queue with credit is not writeback-ready. Its credit covers its oldest
   tail cells, which must move to the head before any later cell is written
   back.
#. A grant is routed on the queue's state including every writeback already
   picked for it: the oldest unconsumed block is read if acknowledged,
   claimed if written but unacknowledged, and only a queue with nothing in
   DRAM gets credit.
#. A claim's b ``CELL`` appends enter the append stream together, at the
   position of the claim, with no other append of that queue between them.
#. A block's poison is taken from the ``CONSUME`` response when the grant is
   routed. This is final because write responses return in order, so every
   error at or before the block in its page has arrived before the block is
   acknowledged.
#. A write response of a claimed record frees nothing and records no
   poison, also when it is an error.
#. A page leaves its chain when its last block is consumed or when the chain
   drains, but returns to the free list only after every read of a block in
   it has delivered its last beat. This holds for a consumed block that is
   read, a claimed one, and a drained chain alike.
#. Write responses of a flushed queue are still processed while its masks
   are up. Only picks and grants are masked.
#. The tail writer reports a flushed queue quiet only when its grant FIFO
   holds no grant of that queue, so that no grant from before the flush
   gives credit to the emptied queue after the detach.
#. A real request of a flushed queue that leaves as a placeholder frees its
   head slot only once the slot has landed.
#. In a read-modify-write pipeline that reads at the pick and writes two
   cycles later, the decide stage forwards from the write stage and from the
   write-back of the previous cycle. A read at the pick misses both.
#. A pick made on a ready bit that has not yet seen an operation in flight is
   checked again at the decide stage against the forwarded state and does
   nothing if the queue is no longer ready.
#. A pick reserves its append entries and its write record when it is made,
   because the write stage cannot stall.
#. The flush masks hold at least as long as the pick-to-write pipeline
   before the quiet check starts (two cycles in the model).

Counterexamples
---------------

Each counterexample below is reproduced by ``make -C model
counterexamples`` with the named constant. Each is also written as a
directed test for the top-level testbench, in terms of the ports.

Writeback under credit (fault in the architecture plan)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The plan calls a queue writeback-ready when it has b tail cells not covered
by credit. The cells covered by credit are the oldest in the tail list, so
the writeback pops them, and the credit then moves later cells to the head
first. Constant ``WRITEBACK_NEEDS_NO_CREDIT`` set to false, in both models.

Trace (cell flow): queue 0 commits cells 0 to 3. One request is accepted and
granted. The grant finds nothing in DRAM and gives 2 cells of credit. The
writeback takes cells 0 and 1 (4 cells minus 2 of credit leaves 2). The
transfer moves cell 2, which leaves first: "cell leaves out of order". The
pipeline model finds the same through a writeback picked while the grant's
credit was still in the write stage. Rule 1 above removes it, and the
microarchitecture as built states it ("no credit").

Directed test: in mode 0 with ``LAZY_THRESHOLD`` at 0, send 1 cell to queue
5 and then one request for it, so that a grant leaves 7 cells of credit.
Then send 15 cells to queue 5 in consecutive cycles while other queues keep
transfers busy, and request all of them. Queue 5's 16 cells must leave in
order of their tags, all with status OK. ``top_writeback_under_credit`` runs
13 such episodes in one simulation, with the 15 cells starting 4 to 28
cycles after the request, over traffic on queues 1 to 4.

Page reused while a read of it is pending (fault in the microarchitecture, fixed)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The plan does not say when a page returns to the free list. The page
allocator first released a page in the ``CONSUME`` of its last block or of
the block that drains the chain, before the read of that block is issued.
The released page went to the prefetch, or to the head of the free list, and
a writeback could take it at once and write the address that the read had
not yet fetched. AXI does not order the write against the read, so the read
could return the new data, and the cell would leave with another cell's data
and status OK. Constant ``PAGE_RELEASE_AFTER_READS`` set to false releases
at the ``CONSUME``, as the allocator did before the fix.

Trace (cell flow, shortest): queue 0 commits cells 0 to 3 and makes one
request, which is granted. Cells 0 and 1 are written to page P block 0 and
acknowledged. The grant reads that block: its ``CONSUME`` drains queue 0's
chain and releases P while the ``BLOCK`` append is still in the append
stream. The next writeback of queue 0 takes P again and writes cells 2 and 3
to block 0: "write to a block with a read outstanding". The same error is
also reached through a claim of a page's last block while a read of its
first block still has a beat outstanding, with queue 1 taking the page.

Pages come from the never-used counter before the free list, so the fault
appears only after every page has been handed out once, about 32,768 block
allocations after reset (under a millisecond at full load when each block
drains its chain). Rule 6 above removes it.

The RTL now follows rule 6. ``pbm_mem_port`` counts retired reads on
``read_retired``: a read retires once all its beats have landed, from R or
synthesized after the deadline, and so has every read accepted before it.
``pbm_page_alloc`` counts the ``CONSUME`` requests it accepts, each of which
is followed by exactly one read in the same order, and a ``CLAIM`` counts
nothing. A page that a ``CONSUME`` or ``CLAIM`` removes from its chain waits
in a release queue, tagged with the ``CONSUME`` count after that request,
and returns to the free list only once ``read_retired`` has reached the tag.
Every read of the page's blocks was issued for a ``CONSUME`` at or before the
one that released it, so all of them have completed by then. A claim sent
as ``CONSUME`` makes the count too high, which holds every later release
until the count is brought level the next time the read path is idle (see
the microarchitecture). The flush splice is unchanged: it runs once the queue is
quiet, so no read of its chain is pending, and released pages belong to no
chain. The Murphi model keeps release after reads as its rule and does not
model the count.

Directed test: build the top level with ``PBM_NUM_PAGES`` of 8 and set
``LAZY_THRESHOLD`` to 0. First write back and read back 8 blocks on 8 queues
so that every page has been used. Then send b cells to queue 3 and wait for
its write response, request the b cells, and send b more cells to queue 3 at
once, without requests, so that they are written back. Right after the
request, also write back one block on each of four other queues whose
chains are empty, so that the released page is handed out again while the
read is held. The memory model holds the read for the full 128 cycles,
takes each write when its W beats arrive and returns read data as stored
when each R beat is sent. The first b
cells of queue 3 must leave with their own data and tags and status OK, and
no AW may name a block whose read has not completed. This is
``top_page_reused_while_read_pending``, built with that define. With seed
``tansy`` the read of queue 3's block in page 0 is held 128 cycles, and the
five writes issued meanwhile take pages 1 and 4 to 7. The testbench memory
checks the last rule in every top-level run.

Retained copies freed during a claimed transfer (DR-3 before its fix)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Constant ``CLAIM_OWNS_SLOTS`` set to false lets the write response free the
retained slots while the claimed transfer still reads them.

Trace: queue 0 commits 2 cells and writes them back. A request is granted,
and the grant claims the unacknowledged block. The OKAY write response frees
both retained slots while their ``CELL`` appends are pending: "tail slot free
or owned by exactly one owner". The fix in the architecture (the transfer
owns and frees the slots, the claimed record frees nothing) passes.

Directed test: in mode 0, write back one block of queue 5, then request its
cells so that the grant comes before BRESP. Hold BVALID and release it in
each cycle of the claimed transfer in turn (one run per offset). The cells
must leave in order with their own tags, the tail slot ownership assertion
must hold, and the tail slots must all be free after the drain.
``top_claimed_transfer_bresp_offsets`` runs one episode per response
latency in one simulation: every cycle from 2 to 33 cycles after the last W
beat, then every 4 cycles up to 64.

Forwarding from the write stage only (pipeline rule)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Constant ``FORWARD_RETIRED`` set to 0 forwards only from the write stage.

Trace: two grants of queue 0 are picked two cycles apart. The first writes
its result back in the cycle in which the second reads the RAM, so the
second reads the old entry, and the write stage no longer holds the first:
"forwarded state differs from the reference". Rule 10 above removes it, and
the microarchitecture as built forwards the value written in the previous
cycle.

Directed test: in mode 0, write back two blocks of queue 5 and hold the
write response of the second. Request 16 cells of queue 5 so that two grants
come 8 cycles apart, and release the held response in each cycle from 3
before to 3 after the second grant (one run per offset). Each block must be
read or claimed exactly once (one AR or one claimed transfer per block, never
both), and the 16 cells must leave in order. The grants are not visible at
the ports, so ``top_second_grant_bresp_offsets`` moves the second response
from 2 to 64 cycles after its last W beat in steps of 3, one episode each.
The testbench memory fails any block read twice without a write in between.

Flush hold shorter than the pipeline (DR-5)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Constant ``FLUSH_HOLD`` set to 1 (with ``FLUSHES`` at 1) starts the quiet
check one cycle after the masks.

Trace: a grant of queue 0 is picked, the flush of queue 0 starts in the next
cycle, and the detach comes while the grant is in its write stage: "flush
detach with an operation in flight". A hold of two cycles, the pick-to-write
depth, passes.

Directed test: in mode 0, for each offset from 4 cycles before to 4 cycles
after a writeback pick, a grant and a transfer of queue 7 (one run per
offset and kind), write the ``FLUSH`` register for queue 7 while queues 1 and
2 carry traffic. Queue 7's cells must stop or leave as placeholders with the
flushed status, queues 1 and 2 must stay intact and in order, the ownership
assertions must hold, ``FLUSHES`` must count one, and after draining the
free-page count must read 32,768.

The pick and the grant are not visible at the ports, so the tests place each
flush by what the ports show, one episode per offset in one simulation.
``top_flush_sweep_writeback_pick`` flushes in every cycle from the b-th cell
of queue 7 to 2 cycles after its AW while queues 1 and 2 carry traffic.
``top_flush_sweep_grant_read`` and ``top_flush_sweep_grant_transfer`` flush
in each cycle from 4 before to 12 (read) or 16 (transfer) after the grant,
taken as the AR of a calibration episode less the 11-cycle path from grant
to AR in the microarchitecture. They run on an otherwise idle block, so that
the decision period falls at the same point after every request. The
phantom queue can still win the first decision, which moves the grant one
period later, so the extra 8 offsets keep the grant inside the sweep. With
seed ``rowan`` the AR came 26 or 34 cycles after the request, and a flush
between the grant and the AR left the block unread, its request leaving as a
flushed placeholder.
