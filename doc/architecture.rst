Microarchitecture
=================

Armadale-PBM buffers 128-byte cells for up to 512 queues. A cell enters on
the AXI4-Stream intake and is linked into its queue in the tail SRAM. It
reaches the head SRAM either directly (a tail-to-head transfer) or inside a
block of b cells that is written to DRAM and later read back. A dequeue
request names a queue, waits in a delay line, and its cell leaves a fixed
number of cycles after the request was accepted. The replenishment scheduler
decides every b advance cycles which queue's head to refill, so that the cell
is in the head SRAM when its request leaves the delay line.

Everything runs on one clock (``clk_i``, 400 MHz) with one active-low
asynchronous reset (``rst_ni``).

Units
-----

The top level ``pbm_top`` connects eight units. Each unit is one file in
``rtl/``, and the larger ones are split into submodules, one file each.
Every RAM is a ``pbm_ram_1r1w`` instance (one write port and one read port,
one cycle read latency, the old data for a read of the address written in
that cycle, and read data held between reads), and every small queue is a
``pbm_fifo``. The one long queue, of credit decisions, is a ``pbm_ram_fifo``
on a ``pbm_ram_1r1w``. The ASAP7 build replaces ``pbm_ram_1r1w`` with a version
tiled from ``fakeregfile_128x64`` macros.

.. code-block:: text

                               pbm_page_alloc (page chains, free list, flush)
                                     ^  |
                            page_req |  | page_rsp
                commit, tail reads   |  v           write_cmd, beats
    s_axis --> pbm_ingress <-----> pbm_tail_writer ----------------> pbm_mem_port <==AXI4==> DRAM
    (cells)        |               ^            |  <--- write_rsp --- |   ^
                   |          grant|      append|             landing |   | read_cmd
                   | commit        |            +-------------+       |   |
                   v               |                          v       v   |
    deq -----> pbm_lookahead --> pbm_replenish              pbm_head_egress -----> m_axis
    (requests) delay line      tournament                   head SRAM             (cells)
                   |  ^                                       |  ^
                   |  +--------------- advance ---------------+  |
                   +------------------ exit ---------------------+

    APB4 <---> pbm_regs (mode, thresholds, counters, status, irq_o)

.. list-table::
   :header-rows: 1

   * - Unit
     - Submodules
     - Contents
   * - ``pbm_ingress``
     - ``pbm_tail_lists``, ``pbm_tail_slots``, two ``pbm_occupancy_counter``
     - Cell intake and drop classification, the tail cell RAM, the per-queue
       tail lists, the tail slot free list, and the per-queue committed and
       departed counts behind ``QUEUE_OCCUPANCY``.
   * - ``pbm_tail_writer``
     - ``pbm_tail_queue_state`` (four ``pbm_tail_counter``, 512
       ``pbm_tail_queue_flags``, ``pbm_tail_queue_reads``),
       ``pbm_tail_picks`` (two ``pbm_find_first``), ``pbm_tail_decision``,
       ``pbm_tail_page_requests``, ``pbm_write_table``, ``pbm_tail_reader``,
       ``pbm_write_buffer``, ``pbm_append_buffer``
     - Per-queue tail counts and credit, the writeback and transfer picks,
       the grant decisions, the page requests, the DRAM write records, the
       tail reads, the copies of blocks being written, and the ordered
       stream of head appends.
       ``pbm_tail_writer_checker`` is a simulation-only order and ownership
       checker.
   * - ``pbm_page_alloc``
     - ``pbm_page_chains``, ``pbm_page_release``, ``pbm_page_free_list``,
       ``pbm_page_links``, ``pbm_page_splice`` (with ``pbm_flush_seq``)
     - The request pipeline and per-queue page chains, the release queue, the
       never-used count, free list head and prefetch, the page link RAM, and
       the flush splice and sequencer. ``pbm_page_alloc_checker`` is a
       simulation-only page ownership checker.
   * - ``pbm_lookahead``
     -
     - Request intake and classification, the requestable and pending counts,
       and the delay line.
   * - ``pbm_replenish``
     - ``pbm_leader_lists``, ``pbm_tournament``
     - Deficits, leader lists, the read tokens and the tournament tree.
   * - ``pbm_mem_port``
     - ``pbm_write_tracker``, ``pbm_read_tracker`` (with ``pbm_read_address``,
       ``pbm_read_landing`` and ``pbm_read_retire``)
     - The AXI4 manager, write and read records, the landing table, deadlines
       and the quarantine after reset.
   * - ``pbm_head_egress``
     - ``pbm_head_slots``, ``pbm_head_lists``, ``pbm_head_read_cmds``,
       ``pbm_head_cells``, ``pbm_head_pipeline``
     - Head slot allocation, the per-queue head lists, the read command
       queue, the head cell RAM and landed flags, and the egress pipeline.
   * - ``pbm_regs``
     -
     - APB4 registers, mode control, counters, status and the interrupt.

Normal operation
----------------

In lookahead mode, with the tail at or above the lazy-writeback threshold,
a cell passes through the steps below.

#. **Intake.** A cell is accepted in every cycle with TVALID high outside
   reset and mode changes. In the next cycle it is classified, takes a
   prefetched tail slot, and its data and tag are written to the tail cell
   RAM. One cycle later it is linked at the end of its queue's tail list and
   ``commit`` is sent. The tail writer adds it to the queue's unwritten count,
   the lookahead to the queue's requestable count, and the committed counter
   of ``QUEUE_OCCUPANCY`` counts it. In low-latency mode the replenisher also
   counts it as a cell not yet granted.
#. **Request.** A request is accepted while ``advance`` is high. It is
   classified against the requestable count and written to the delay line.
   Every advance cycle writes one entry (real, refused or idle) and sends one
   ``request`` event to the replenisher, with the phantom queue number for a
   refused or idle entry.
#. **Writeback.** A queue with at least b unwritten cells, no credit and no
   flush is writeback-ready while the tail holds ``LAZY_THRESHOLD`` cells or
   more. A queue with nothing in DRAM and uncovered requests is held back
   until the tail holds more cells than both ``HIGH_WATERMARK`` and
   Q(b-1), since its next grant would otherwise claim the block and read it
   from the tail a second time. The writeback find-first picks one ready
   queue per cycle. A pick takes a write record and b entries of the copy
   buffer, and asks ``pbm_page_alloc`` to append a block to the queue's page
   chain. The tail reader then pops the b cells into the copy buffer and
   frees their tail slots. Once the whole block is there, ``pbm_mem_port``
   writes it as one AXI burst with the write record's index as its AWID.
   Once the write responses of this block and every earlier block are in,
   the record retires, the queue's count of acknowledged blocks goes up by
   one, and the block's copy-buffer entries are freed.
#. **Grant.** Every b advance cycles the replenisher picks the queue with the
   oldest uncovered request and sends a ``grant``. The tail writer turns it
   into the first of three actions that applies. A queue with an
   acknowledged block consumes its oldest block, with a page ``CONSUME``
   request and a ``BLOCK`` entry in the append ring. A queue with a block
   that is written but not yet acknowledged claims the oldest such block.
   Its cells are sent from the copy buffer once all b are there, and its
   copy is freed after the later of its write response and its last cell.
   A queue with nothing in DRAM gets b cells of credit.
#. **Transfer.** A queue with credit and unwritten cells is transfer-ready.
   The transfer find-first picks it, and the tail reader pops up to the
   credited number of cells, frees their tail slots, and places them in the
   append ring as ``CELL`` entries.
#. **Head append.** The append ring releases its entries in allocation order
   to ``pbm_head_egress``. A ``CELL`` takes one free head slot from the half
   that no landing writes in that cycle. A ``BLOCK`` takes a prefetched group
   of b slots, links them at the end of the queue's head list, and pushes a
   read command with the slot list.
#. **Read.** ``pbm_mem_port`` takes a free read record, stores the slot list
   in the landing table, and issues AR with the record number as ARID. Each R
   beat looks up its slot and is written to the head cell RAM, and the slot's
   landed flag is set.
#. **Egress.** When the request leaves the delay line, egress pops the head
   of its queue's head list, checks the landed flag, reads the cell and
   pushes it to the output FIFO. The slot returns to the head free list and
   ``depart`` reaches the departed counter.

Below the lazy-writeback threshold nothing is written, and cells move from
tail to head only by transfers. In low-latency mode a queue with nothing in
DRAM, a short head and granted cells not yet requested below the head target
also transfers up to b cells without a grant, and the replenisher counts
them as granted.

Unit messages
-------------

Every message between units is a packed struct from ``pbm_pkg`` with a
``valid`` signal, and a ``ready`` signal where the table says so. A message
without ``ready`` is always accepted, and the receiver carries an assertion
that it can take it. Cycle numbers below are counted from the cycle in which
a message is valid.

.. list-table::
   :header-rows: 1

   * - Message
     - From, to
     - Handshake
     - Meaning
   * - ``commit``
     - ingress to tail writer, lookahead, replenish
     - valid
     - One accepted cell (queue, tail slot). Its data, tag and link are
       written before the commit is valid, so the tail writer may pop it in
       the same cycle.
   * - ``tail_read``
     - tail writer to ingress
     - valid
     - Read one tail cell. Mode ``POP`` takes the oldest cell of the queue's
       tail list. Mode ``SLOT`` reads the given slot. With ``free_slot`` the
       slot returns to the tail free list after the read. The tail writer
       sends only ``POP`` with ``free_slot``, and pops only cells whose
       commit it has seen.
   * - ``tail_data``
     - ingress to tail writer
     - valid
     - The cell read by a ``tail_read`` exactly ``TAIL_READ_LATENCY`` (2)
       cycles earlier, with its queue and slot.
   * - ``tail_free``
     - tail writer to ingress
     - valid
     - Return one slot to the tail free list. At most one of ``tail_free``
       and a ``tail_read`` with ``free_slot`` is valid in one cycle. The
       tail writer holds it low, because every pop frees its own slot.
   * - ``grant``
     - replenish to tail writer
     - valid
     - b cells of credit for one queue, b of the current mode. At most one
       grant every b cycles. The tail writer keeps a grant FIFO and asserts
       that it never overflows.
   * - ``uncovered``
     - replenish to tail writer
     - vector
     - Bit q is set while A(q) > C(q): the queue has real requests that no
       grant covers yet.
   * - ``below_target``
     - replenish to tail writer
     - vector
     - Bit q is set in low-latency mode while C(q) - A(q) is below the head
       target, which a grantless transfer requires.
   * - ``grantless``
     - tail writer to replenish
     - valid
     - A grantless transfer of the queue went one cycle earlier, with its
       number of cells (1 to b).
   * - ``grantless_next``
     - tail writer to replenish
     - valid
     - The queue of the transfer that may go in this cycle without a grant.
   * - ``grant_settled``
     - tail writer to replenish
     - valid
     - A grant was decided one cycle earlier as credit, a claim or a
       discard, so it takes no read ID.
   * - ``read_ids_free``, ``read_taken``
     - mem_port to replenish
     - level, valid
     - Read IDs free now or within ``READ_ID_LEAD`` cycles of the next
       cycle, and a read command taken, both registered from the same cycle.
   * - ``page_req``
     - tail writer to page_alloc
     - valid, ready
     - ``APPEND``: allocate the position of the queue's next DRAM block.
       ``CONSUME``: take the queue's oldest block, which is then read from
       DRAM by exactly one ``read_cmd``, in request order. ``CLAIM``: take the
       queue's oldest block without a DRAM read, for a block whose cells are
       sent from the tail writer's copy. ``POISON``: mark a page poisoned
       from the given block on.
   * - ``page_rsp``
     - page_alloc to tail writer
     - valid
     - One response per ``APPEND``, ``CONSUME`` or ``CLAIM``, in request
       order, with the page and block. ``ok`` is low when an ``APPEND`` found
       no page, and the chain is then unchanged. A ``CONSUME`` or ``CLAIM``
       response sets ``poison`` when the block is at or after the page's
       first failed block.
   * - ``write_cmd``, ``write_beat``
     - tail writer to mem_port
     - valid, ready
     - One DRAM write of a block (queue, page, block), followed by exactly b
       beats, ``last`` on the b-th.
   * - ``write_rsp``
     - mem_port to tail writer
     - valid
     - One per ``write_cmd``, in command order whatever the order of the B
       transfers: the write's own BRESP, or ``timeout`` with SLVERR when its
       B missed the deadline. After the first time-out no new
       ``write_cmd`` is taken until reset, and every one already taken still
       gets its own response. Blocks whose commands were never issued stay
       in the copy buffer, and a claim sends their cells from there.
   * - ``append``
     - tail writer to head_egress
     - valid, ready
     - The one ordered stream of head appends. ``CELL`` carries one
       transferred cell. ``BLOCK`` reserves b head slots for a DRAM block of
       the queue (page, block, poison). Appends of one queue arrive in cell
       order.
   * - ``read_cmd``
     - head_egress to mem_port
     - valid, ready
     - One DRAM read of a block into the b reserved head slots (slot list in
       cell order). ``ready`` is high while a read ID is free, the
       retirement ring has room, and the quarantine after reset has ended.
   * - ``landing``
     - mem_port to head_egress
     - valid
     - One read beat for its reserved slot, with data, tag and poison (RRESP
       error, page poison, or a beat synthesized after the read deadline).
   * - ``read_retired``
     - mem_port to page_alloc
     - count
     - The number of ``read_cmd`` messages, counted in acceptance order, that
       have completed together with every earlier one. A read is complete
       when all its beats have landed, from R or synthesized after the
       deadline. The count starts at zero after reset, wraps at 2^16 and
       rises by at most one per cycle, in the cycle after the last beat of
       the read lands or later.
   * - ``request``
     - lookahead to replenish
     - valid
     - One event per advance of the delay line: the queue of a real request,
       or the phantom queue (``num_queues`` of the mode) for a refused or idle
       entry, with the delay-line slot written.
   * - ``exit``
     - lookahead to head_egress
     - valid
     - One non-idle entry leaving the delay line (kind, queue).
   * - ``advance``
     - head_egress to lookahead
     - level
     - High when egress can take an exit in this cycle: the output FIFO has
       room for every cell in the egress pipeline and no head miss stalls.
   * - ``depart``
     - head_egress to ingress
     - valid
     - A cell of the queue left the head (per-queue occupancy).
   * - ``head_short``
     - head_egress to tail writer, replenish
     - vector
     - Bit q is set while queue q holds fewer head cells than the head target
       (low-latency mode).
   * - ``flush``, ``flush_detach``, ``flush_quiet``
     - page_alloc to all, each unit to page_alloc
     - level, pulse, level
     - The flush sequencer's state (active, queue), the one-cycle detach
       pulse, and each unit's report that nothing is in flight for the
       flushed queue.
   * - ``cfg``, ``hold``, ``clear``
     - regs to all
     - level, level, pulse
     - The active configuration, the hold that keeps TREADY and
       ``deq_ready_o`` low during a mode change, and the one-cycle clear of
       every per-queue value. The mode settings change one cycle ahead of
       the clear, so a unit may take them one cycle late: the replenisher
       and the memory port keep such a copy, which keeps the fan-out of the
       configuration flops off their paths.

Unit timing
-----------

The fixed delays at the ports follow from these unit delays, which every unit
must meet exactly.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - s_axis handshake to ``commit`` valid
     - 2
   * - ``commit`` valid to the first request that can claim the cell
     - a request accepted in a later cycle sees it (``REQUESTABLE_LAG`` = 3 from the handshake)
   * - request accepted (an advance cycle) to its ``exit``
     - the D-th following advance cycle, D = ``delay_entries`` of the mode
   * - ``exit`` valid to m_axis TVALID, output FIFO empty, TREADY high
     - ``EGRESS_DELAY`` = 4
   * - ``tail_read`` to ``tail_data``
     - ``TAIL_READ_LATENCY`` = 2

A request accepted in cycle t therefore leaves on m_axis in cycle
t + D + 4 while ``advance`` stays high and TREADY is high.

Storage
-------

The table lists every RAM and every flop array of about a thousand bits or
more, as built. Sizes are entries by bits. A RAM has one write port and one
read port. Where a unit needs two reads of one array in a cycle, it keeps
copies that are written together.

.. list-table::
   :header-rows: 1
   :widths: 22 16 18 44

   * - Storage
     - Owner
     - Size
     - Accesses per cycle
   * - Tail cell RAM (data and tag)
     - ingress
     - 4,096 x 1,040
     - 1 write (intake), 1 read (tail reads)
   * - Tail list words (tail, first), three copies
     - ingress
     - 3 x 512 x 24
     - 1 write to all copies (append). 1 read per copy: intake lookup, pop,
       flush detach.
   * - Tail pop-side heads, two copies
     - ingress
     - 2 x 512 x 12
     - 1 write (pop advance). 1 read per copy: pop, flush detach.
   * - Tail links, two copies
     - ingress
     - 2 x 4,096 x 12
     - 1 write to both (append). 1 read per copy: pop, reclaim walk.
   * - Tail slot free FIFO, two banks by entry parity
     - ingress
     - 2 x 2,048 x 12
     - 1 write per bank (a freed and a reclaimed slot together), 1 read in
       all (prefetch refill)
   * - Committed and departed counts, two copies each
     - ingress
     - 4 x 512 x 25
     - 1 write, 1 read per RAM (count update, ``QUEUE_OCCUPANCY`` read)
   * - Block copy buffer
     - tail_writer
     - 128 x 1,040
     - 1 write (tail data), 1 read (W beat or claimed cell)
   * - Append ring data
     - tail_writer
     - 64 x 1,040
     - 1 write (tail data), 1 read (append output)
   * - Acknowledged block counts
     - tail_writer
     - 512 x 23
     - 1 write, 1 read (decision pipeline)
   * - Committed cell counts, three copies
     - tail_writer
     - 3 x 512 x 13
     - 1 write to all copies (commit). 1 read per copy: commit update, pick
       update, transfer size.
   * - Picked cell counts, two copies
     - tail_writer
     - 2 x 512 x 13
     - 1 write to both (pick or failed pick). 1 read per copy: that update,
       transfer size.
   * - Transferred and spent cell counts, two copies
     - tail_writer
     - 2 x 512 x 26
     - 1 write to both (transfer). 1 read per copy: pick update, transfer
       size.
   * - Granted credit, two copies
     - tail_writer
     - 2 x 512 x 13
     - 1 write to both (credit grant). 1 read per copy: that update,
       transfer size.
   * - Per-queue short count, credit-positive bit, unacknowledged count,
       acknowledged and grantless-busy flags, ready bits and the known bits
       of the four counts (flops)
     - tail_writer
     - 512 x 20
     - 1 commit, 1 pick or failed pick, 1 transfer and 1 decision update per
       cycle, all read by the ready logic
   * - Credit decisions
     - tail_writer
     - 512 x 9
     - 1 write (decision), 1 read (oldest entry)
   * - Write records, append ring entries, pending reservations, transfer
       and write jobs (flops)
     - tail_writer
     - 32 x 40, 64 x 44, 8 x 15, 32 x 29, 8 x 21
     - queues in allocation order
   * - Page link RAM (next, poison, first bad block)
     - page_alloc
     - 32,768 x 23
     - 1 write, 1 read, shared by requests, free-list refill and splice.
       The write is registered in front of the RAM.
   * - Chain RAM (head and tail position, page count, full tail page)
     - page_alloc
     - 512 x 62
     - 1 write, 1 read, one request every other cycle
   * - Release queue (page, read tag) (flops)
     - page_alloc
     - 128 x 31
     - 1 push (release), 1 pop (return to the free list)
   * - Delay line (kind, queue)
     - lookahead
     - 4,096 x 12
     - 1 write, 1 read per advance cycle
   * - Commit counts, two copies
     - lookahead
     - 2 x 512 x 25
     - 1 write to both (commit update). 1 read per copy: commit update,
       request lookup.
   * - Claim counts
     - lookahead
     - 512 x 25
     - 1 write (claim), 1 read (request lookup, reused by the claim update)
   * - Last real slot per queue
     - lookahead
     - 512 x 12
     - 1 write (claim), 1 read (exit)
   * - Known and pending flags (flops)
     - lookahead
     - 3 x 512 x 1
     - 1 set and 1 clear each per cycle, all cleared by ``clear``
   * - Next-leader RAM, indexed by delay-line slot
     - replenish
     - 4,096 x 12
     - 1 write (leader link), 1 read (leader pop)
   * - Leader-list tails, two copies
     - replenish
     - 2 x 513 x 12
     - 1 write to both (leader append). 1 read per copy: leader link, pop
       lookup.
   * - Deficits and leader keys (flops)
     - replenish
     - 513 x 14, 513 x 13
     - 1 event, 1 grant and 1 grantless update of the deficits, 1 append and
       1 load of the keys per cycle, all read by the tournament
   * - Tournament stage registers (flops)
     - replenish
     - 175 x 26
     - loaded on a launch
   * - Landing table (slot list per read record)
     - mem_port
     - 32 x 192
     - 1 write (read command), 1 read (R beat or synthesized beat)
   * - Read and write records (flops)
     - mem_port
     - 32 x 26, 32 x 19
     - 1 allocation, 1 beat and 1 deadline update per cycle
   * - Head cell RAM (data, tag, poison), two halves by slot parity
     - head_egress
     - 2 x 2,048 x 1,041
     - per half: 1 write (a landing or a transfer, not both), 1 read
       (egress)
   * - Head links, two banks by slot parity
     - head_egress
     - 2 x 2,048 x 12
     - per bank: 1 write, 1 read, list appends and pops before the slot
       allocator
   * - Head free rings, one per half
     - head_egress
     - 2 x 2,048 x 11
     - 1 write (egress free or reclaim release), 1 read (prefetch refill)
   * - Head list tail words (tail, first, pushed count), two copies
     - head_egress
     - 2 x 512 x 37
     - 1 write to both (append stage). 1 read per copy: pop lookup, append
       or flush detach.
   * - Head list head words (head, popped count), two copies
     - head_egress
     - 2 x 512 x 25
     - 1 write to both (pop advance). 1 read per copy: pop lookup, append
       or flush detach.
   * - Head list non-empty, advanced, below-target and short flags (flops)
     - head_egress
     - 4 x 512 x 1
     - 1 append, 1 pop and 1 detach update per cycle, all read at once for
       ``head_short``
   * - Landed flags (flops)
     - head_egress
     - 4,096 x 1
     - 2 clears (group prefetch), 1 set (landing) per cycle
   * - Output FIFO (flops)
     - head_egress
     - 6 x 1,052
     - 1 push, 1 pop
   * - Counters (flops)
     - regs
     - 24 x 32
     - 1 increment each per cycle

Per-queue values that change once per cell or once per request are flops,
or a pair of counters with one writer each whose difference is the value
(``QUEUE_OCCUPANCY``). RAMs hold only values that change at block rate, or
lists with one update per cycle. Every read-modify-write and every list
forwards the value written in the previous cycle, because a RAM read in the
cycle of a write to the same word returns the old word. Free lists start from
a never-used counter, so no RAM content is assumed after reset.

The tail writer's unwritten count and credit can change in four events of
different queues in one cycle: a commit, a pick or failed pick, a transfer
and a credit grant. Commits and transfers each come in most cycles at line
rate, so a single RAM write port would fall behind. Each value is therefore
split into counters with one writer each, all in cells. The unwritten count
is the committed count less the picked and transferred counts, and the credit
is the granted count less the spent count. A failed pick lowers the picked
count by b. No pick goes in the cycle of a failed append, so the two share a
writer. Counting in cells keeps the counts apart from the block size, which a
mode change sets one cycle ahead of its clear. Each counter writes one cycle
after its event and keeps a copy for each read. A counter reads as zero until
its queue is written after a flush or a clear, which its known bit records.

The ready logic needs, for every queue in every cycle, whether the unwritten
count is zero or a full block, and whether credit is positive. Flops hold the
unwritten count up to one block (the short count) and the credit-positive
bit. A commit or a failed pick only raises the short count, and a credit
grant only sets the bit, so they need no read. A pick reads its queue's
counts and sets the short count from them one cycle later. A transfer takes
its counts from its own size read and adds the commits and failed picks that
came since. The ready bits and the writeback read take a pick or transfer of
the last cycle from its result, so they show the same values as counts kept
in flops would, in the same cycle. The unacknowledged count, the acknowledged
flag and the grantless-busy flag stay in flops.

Pipelines
---------

In the tables below, cycle 0 is the cycle of the first step.

**Ingress.**

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 0
     - s_axis handshake. The beat is registered.
   * - 1
     - Classify the beat. Take a slot from the 4-entry prefetch, write the
       tail cell RAM, read the queue's list word.
   * - 2
     - ``commit`` valid. Link the slot after the list tail.

A tail read enters in cycle 0. In cycle 1 the head of the list is resolved
from the list word, the pop-side head, the link RAM output of a pop of the
same queue one cycle ahead, or a word written in the previous cycle, and the
cell and link RAMs are read. In cycle 2 ``tail_data`` is valid and the
pop-side head advances. The slot free list hands out never-used slots first,
then slots from the banked free FIFO, through a prefetch of four.

**Tail writer.** The writeback and transfer picks each run a two-stage
round-robin find-first over 512 ready bits, in 16 groups of 32. Stage one
finds the first request at or after each group's pointer. Stage two picks the
first group at or after the group pointer, skipping the group picked in the
previous cycle. A writeback pick reads the queue's short count and
credit-positive bit in the third cycle, and in the fourth it is checked
against events of the same queue in the last cycle and goes ahead or is
dropped. A transfer pick reads the counter RAMs in the third cycle, is sized
in the fourth, and in the fifth is checked against picks of the same queue in
the last two cycles and transfers and credit grants in the last one. A
transfer or credit grant of the queue in the third cycle reaches the RAMs a
cycle late, so the size read takes it from the queue state's flops, and a
queue can transfer every two cycles. A dropped writeback pick stays ready
and comes round again. A transfer held back in the fifth cycle by a grant
decision, a same-queue event, a full append ring or a full job queue is read
again in the next cycle in place of the find-first pick, which waits a
cycle. Its queue so tries every three cycles until it goes or its size is
zero, instead of waiting for the find-first to come round.

Credit transfers go in decision order. A credit decision lists its queue in
a FIFO of 512 entries in RAM unless the queue is already listed, in which
case the listed entry moves the added credit too. A queue is listed at most
once, so the FIFO never fills and no decision is left out. The oldest entry
is read in place of the find-first pick whenever no retry is due and no read
of that entry is in the pipeline. The entry stays at the head until one of
its transfers moves every cell it was sized for, or its size is zero, and
also while a decision for its queue came after its counters were read. A
transfer that the free ring entries cut short is read again in the cycle
after it goes. In the lookahead modes the find-first waits while the FIFO
holds a decision, so that cells committed after their grant and grantless
transfers take neither the ring entries nor the read jobs that owed cells
need. A cell present at its grant therefore waits only for the transfers of
older grants and for the reads and ring entries already taken when it was
granted. In low-latency mode the find-first waits only while the oldest
decision lacks ring entries.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Pipeline
     - Stages
   * - Writeback pick
     - ready bits, group stage, select stage, flag read. A pick that goes
       ahead takes a write record and b entries of the copy buffer, lowers
       the unwritten count by b and queues an ``APPEND`` page request. No
       pick goes in the cycle of a failed append, which starts a 16-cycle
       back-off. At most four picked blocks wait for their first pop.
       While a cell read of a credit transfer is outstanding or a credit
       transfer is about to go, none may wait, or one above
       ``HIGH_WATERMARK``, so credit transfers are not queued behind
       writeback. Transfer reads are served in job order, so a count of the
       outstanding cell reads up to the last credit transfer's tells this.
       Grantless transfers, which low-latency mode makes in most cycles, do
       not hold writeback.
   * - Transfer pick
     - ready bits, group stage, select stage, counter read, sizing. The size
       is the credit, limited by the unwritten count and by the append ring's
       free entries less 16 kept for a claimed block. A held-back transfer
       and the oldest credit decision re-enter at the counter read.
   * - Decision
     - select, then decide. Select takes a replayed operation, else a grant
       from the 8-entry grant FIFO, else the head write record's retirement,
       and reads the acknowledged block count and searches the write table
       for a claimable record. Decide consumes a block, claims a record,
       gives credit or retires a record. An operation that finds the
       decision FIFO or the ring full is replayed.
   * - Page requests
     - one output register shared by the 4-entry decision FIFO and the
       4-entry ``APPEND`` FIFO, decisions first unless appends lost the last
       contest. An 8-entry tag FIFO pairs each response with its request.
   * - Tail reads
     - 32 transfer jobs and 8 write jobs, each queue in order, served in the
       order the jobs were queued. Every read pops a cell and frees its slot.
       One read per cycle: issue, tail read register, two cycles in ingress.
       A write pop goes to the record's block in the copy buffer, a
       transfer pop to its append ring entry.
   * - Write records
     - 32 records in flops, in order. Write commands leave in order and skip
       records whose page append failed. Responses are applied in order. The
       head record retires through the decision pipeline and is freed with
       its block in the copy buffer, or after its claim has sent its last
       cell.
   * - Copy buffer
     - 128 entries, reserved b at a time at the pick and freed in the same
       order. A record's block sits at its own base, so its pops, W beats and
       claimed cells address it directly. A block's W beats start once the
       block is complete and its command was taken. A claimed cell's read
       goes ahead of a W beat, and neither reads while the other still holds
       its word in the RAM output.
   * - Head appends
     - 64-entry ring in allocation order. An entry leaves once filled, by
       tail data for a ``CELL`` or by the ``CONSUME`` response for a
       ``BLOCK``, through an output register. The b entries of a claim leave
       once the claimed block is complete in the copy buffer, and read their
       cells from it. Every ``BLOCK`` entry is also queued in an 8-entry
       FIFO, and the oldest one leaves ahead of the ring head once it is
       filled and no older ring entry of its queue is waiting (a registered
       compare over the 64 entries). The ring head waits at a ``BLOCK``
       entry until it has left and then steps over it, so the appends of one
       queue keep their order. While the FIFO is full the ring reports no
       free entry.

**Page allocator.** A request is taken every other cycle. In the cycle after
acceptance the chain is looked up (from the chain RAM or from the write of
the request ahead), a new page is taken if the request needs one, and the
link RAM is read. In the next cycle the chain and link are written and a
drained page is released, and ``page_rsp`` is valid one cycle later, three
cycles after acceptance. The chain word records whether its tail page is
full, so the page take needs no compare with the page size. A link write
reaches the RAM one cycle after it is selected, because the address fans out
to all 260 macros, and a read in either of those cycles takes the written word
from flops. Pages come from a
never-used counter, then from the free list through a 2-entry prefetch. The
allocator takes ``PAGE_LIMIT`` only at a clear, which also empties the list,
and the never-used counter stops at that limit, so every page handed out
lies in the region.

A page released by a ``CONSUME`` or ``CLAIM`` can still have reads of its
blocks pending, so it does not go to the free list at once. It waits in a
128-entry release queue, tagged with the number of ``CONSUME`` requests
accepted up to and including the one that released it. It moves to the
prefetch, or to the list in a cycle with the link RAM write port free, once
``read_retired`` has reached the tag (compared as a 16-bit difference). The
compare is registered, so the page moves one cycle after ``read_retired``
reaches its tag, and no earlier than the second cycle after it became the
head of the queue.
Requests wait while the queue has no room for the release of the request in
the update stage, and while 2^15 counted reads are outstanding.
``FREE_PAGES`` counts pages on the free list only, and pages in the queue
count against ``PAGE_LIMIT``. A claimed block sent as ``CONSUME`` counts a
read that never comes. To let such pages go, the count is brought level with
``read_retired`` whenever the tail writer, head egress and memory port have
reported idle in two consecutive cycles with no request in the allocator.
Under traffic without such a pause, claims sent as ``CONSUME`` delay every
later release, so the tail writer must send claims as ``CLAIM``.

**Lookahead.** A request is classified in its acceptance cycle. The
requestable count of a queue is its commit count less its claim count, and
each count is a RAM with one writer. A single requestable count would take a
commit and a claim of different queues in one cycle, which one write port
cannot do, and both can come in every cycle, so the updates cannot be
deferred either. In the acceptance cycle both counts are read at
``deq_queue_i``, and in the next cycle, the classify stage, the request is
real if they differ. The commit count is a ``pbm_occupancy_counter``, the
module that ingress uses for ``QUEUE_OCCUPANCY``, so the word read holds
every commit up to the cycle before acceptance. The claim count read also
serves the claim, which writes the count plus one in the classify stage. The
claim written in the cycle of the read is forwarded from flops. Known flags,
set by each write and cleared by a detach or ``clear``, make both counts read
zero until their next write.

A request is pending from its claim until it leaves the line, and the
pending flag of each queue is kept in flops, because the quiet report reads
it at the flushed queue in the same cycle. Instead of a pending count, the
claim writes its delay-line slot as the queue's last real slot. An exit
reads that slot at its queue and clears the flag in the next cycle if the
slot is its own and no claim of the queue came since. The line holds fewer
than 4,096 entries, so no other entry in it has that slot. A count split into
claims and exits would need two RAMs read at the exit queue (the exit count
and a copy of the claim count), where the slot needs one. Until the flag
clears, ``flush_quiet`` takes the checked exit into account, so the port
sees no extra cycle.

Each advance cycle moves the write pointer and reads the entry that leaves at
the next advance. The entry is written one cycle later, when the ``request``
event is valid. An exit is valid in the advance cycle in which its entry
leaves.

**Replenisher.** An event updates the deficit and the leader list in its
cycle. A decision launches in the cycle after its period ends, runs through
5 tournament stages (10 compare levels over 513 leaves, two per stage), and
is applied in the cycle its result is valid: the deficit drops by b, the
leader pops, and ``grant`` is valid. The next leader is loaded one cycle
after the pop. Low-latency mode takes its result after 3 stages, at the
64-leaf level.

The deficits and the counts of cells not yet granted stay in flops, because
the ``uncovered`` flags and the tournament leaves read them all at once. A read at the event, the
decision, the commit or the grantless queue is a one-hot AND-OR select
(``pbm_mux``), and each entry loads the OR of its sources, each masked by
one select, with the held value as one more source. The leader lists decode
the event, decision and flush participants in two halves and pass the
decodes on to the deficits. Keep these decodes in a module apart from the
per-entry updates, because a decoded bit is almost never set in random
simulation and ABC then spends a long time on the logic it feeds.

The leader-list tails and links are RAMs, kept off the event path. A leader
is written to its participant's tail one cycle after its event, and linked
from the previous tail, which that write reads back, one cycle later. The
pop's copy of the tails is read at the index that the last tournament stage
takes, one cycle before the pop. Tails and links still in flight at the pop
are taken from the pipeline registers. The pop takes its leader from the
root key and the lap at the launch, because a winner's first leader cannot
change while its decision is in the tree.

**Memory port.** A write command takes the next of 32 write records, in a
ring, and enters a 2-entry AW FIFO, and its beats a 2-entry W FIFO. The
record's ring index is its AWID, and it is free again only after the record
has retired, so no two outstanding writes share an ID. B is registered, and
whether its record was armed (AW and last W beat both taken) is registered
with it from the flags before that cycle, so a B in the cycle of its own last
W beat is a contract violation. A B is matched to record BID if that record
is live, armed and not yet answered, and its BRESP is kept there. The oldest
record retires, one per cycle, once answered or timed out, and is returned as
``write_rsp``. A B for the head record retires it in the cycle after the B.

Each write record is stamped with the later of its AW handshake and last W
beat. Only the head record is timed: stamps rise by at least one cycle from
record to record and one record retires per cycle, so every unanswered
record reaches the head by its own deadline. An assertion checks that no
live, armed, unanswered record is older than the time-out age. A time-out
sets the record's late flag. A later B with that ID is counted late and
clears the flag, and any further one is a contract violation. After the
first time-out ``write_cmd_ready`` stays low, while the records already
taken go on to AW, W and B as before.

A write command is taken no earlier than its second cycle on offer. Each
record keeps its page and block, and a registered compare against every
live record that has no B yet holds a command to a block still being
written. AXI orders nothing between different IDs, so without the hold a
page reused after a claim could see the older data land last. The compare
sees every earlier record, because none can be taken while the command
waits, and the wait costs nothing at b beats per command. A read command takes the lowest free read record, writes its
slot list to the landing table in the next cycle, and enters a 2-entry AR
FIFO. An R beat is
registered as it is taken. In the next cycle it is checked against its record
and its slot is read from the landing table, and ``landing`` is valid two
cycles after the R handshake. Beats missing after the read deadline are
synthesized in cycles without an R beat.

Both trackers stamp their deadlines from one shared time base in
``pbm_mem_port``. It steps in every cycle in which a read record is pending
or a write record is live, and holds otherwise. Every deadline runs only
while its own record is outstanding, so it counts exactly the cycles it
would count on a free-running clock, and an idle port toggles nothing.

A read record is free again in the cycle that the last beat of its read is
checked, and a read command can take it in that same cycle. Its new slot
list is written one cycle later, after the old one has been read for that
beat. At the memory's maximum latency an ID is therefore held for 130
cycles: 1 to ARVALID, 128 to the last beat, and 1 to check it.

Reads retire in the order their commands were accepted. Each accepted read
takes the next position of a 64-entry ring, and its record keeps that
position, so the ID does not wait for retirement. The done flag of a
position is set as the last beat of its read is looked up. The ring head
retires one cycle later at the earliest, one read per cycle, and
``read_retired`` counts the retired reads. No read command is taken while the
ring is full, which happens only when a read far slower than the reads behind
it holds back retirement.

**Head egress.**

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 0
     - ``exit`` valid. Read the queue's list words.
   * - 1
     - Wait stage. Pop the head of the queue's head list. One exit that
       arrives as a stall begins waits in a spare entry and reads the list
       words again in every cycle it waits.
   * - 2
     - Land stage. Check the slot's landed flag, stall while it is clear,
       read the cell RAM half. A landing for the slot in this cycle is taken
       directly instead of the RAM word.
   * - 3
     - Data stage. Select the cell or a placeholder, push the output FIFO,
       free the slot.
   * - 4
     - m_axis TVALID from the 6-entry output FIFO.

``advance`` is registered. It is high while the output FIFO has room for
every entry in the pipeline plus the next exit, and no exit stalls. A
``CELL`` append is written to the head cell RAM in its handshake cycle. A
``BLOCK`` append takes a group of b slots, links it to the queue's head list
and enters the 4-entry read command FIFO in the same cycle. Groups are
assembled from the two per-half prefetches, two slots per cycle. Each half's
prefetch holds its four slots in two lanes, so a ``CELL`` append and the
group fill can both take a slot from one half in the same cycle, and the
slots of a group are in after b/2 cycles (2 for b = 4) whenever the
prefetches hold slots, fewer than the b cycles between grants. A group with
all its slots moves to the ready register at once, and the next assembly
starts.
A link is written in the cycle in which its second slot is fetched, and a
link whose bank is taken by a list append or another link in that cycle is
written later, the ready group's links first. A group is offered only once
its b - 1 links are written. A reservation takes the ready group if there is
one, and the assembled group otherwise. The ready and
assembling groups hold up to 2b slots that no transferred cell can take. The head SRAM has room for them
above the head bound in every mode (4,064 + 32 = 4,096 slots in mode 1).

The head lists keep two words per queue in RAMs, each with one writer. The
append side writes the tail word (tail, first slot, pushed count) and the pop
side writes the head word (head, popped count). Both counts start from zero
with the list, and the count of a list is pushed minus popped while its
non-empty flag is set. Until the first pop that leaves slots behind, the
first slot is the head and the popped count is zero. An advanced flag per
queue in flops records that pop and is cleared by the append that starts a
list, so the head word is read only after it has been written for the list.
A RAM holds no defined value before its first write, and copies of a word
need not agree until then.

The count is kept as this counter pair because a single count would have two
writers, and the pair fits in the columns of the macros that hold the
pointers, so it adds no macro. An empty bit vector alone would leave no count
for ``head_short`` and for the reclaim of a detached list. The non-empty and
advanced flags stay in flops because each has two writers and ``head_short``
reads every non-empty flag at once, together with a below-target flag per
queue. The target changes only while every list is empty, so an empty list
takes its short flag from the target itself.

Each word has one copy for pops and one for appends. The pop copies are read
in the cycle before the wait stage with the queue that will be there. The
queue's flags, and whether the writes of the next cycle are to that queue,
are registered in the same cycle, so a pop selects only between flops and RAM
outputs. The append copies are read in the handshake cycle, and the append
stage writes the new tail word and the link after the old tail in the next
cycle. A detach reads the append copies in its own cycle, in which no append
is taken, and the slot allocator takes the detached list one cycle later. A
RAM read misses the write of its own cycle, so the words written in the
previous cycle are kept in flops and forwarded. A pop takes an append to its
queue in the previous cycle from the append stage, the next pointer of a pop
of the previous cycle from the link RAM output, and a link that the append
stage writes in the cycle of its read from a flop. The short flags of a
cycle's appends and pops are due two cycles later, when the append stage has
the new count.

**Registers.** An APB transfer completes without wait states, except a
``QUEUE_OCCUPANCY`` read. An accepted ``MODE`` or ``PAGE_LIMIT`` write holds
``hold`` for 5 cycles and pulses ``clear`` in the third.

Replenishment
-------------

**Time base.** In lookahead mode the replenisher counts time in ``request``
events, one per advance cycle. Every advance cycle writes one delay-line
entry: a real request, a refused request or an idle entry. Refused and idle
entries are events of the phantom queue, which the ``request`` message names
as ``num_queues`` of the mode and the replenisher maps to participant 512, so
that every mode shares one tree. When egress stops ``advance``, no events
arrive and no decision is made. The delay line advances only while it holds
a real or refused entry or a request is offered, so an idle block makes no
events.

**Deficits and leaders.** The replenisher keeps A(q) - C(q) for each
participant, the requests counted minus the cells granted, in a flop. A
request that finds this deficit at a non-negative multiple of b is a leader:
it is the first request that the next grant of its queue must cover. The
leaders of a participant form a list. The key flop holds the oldest leader's
delay-line slot with a lap bit, the tail RAM the newest slot, and the
next-leader RAM, indexed by slot, links each leader to the next. A grant
pops the oldest leader and the next one is read from the RAM and loaded one
cycle later. An append to an empty list, or to a list whose only leader is
popped in the same cycle, writes the key flop directly, because the link it
would write is the word being read. Bit q of ``uncovered`` is set while the
deficit is positive.

**Keys.** The delay-line slot wraps at 4,096 and the lap bit counts wraps.
The tournament key is the lap bit compared with the current lap, followed by
the inverted slot, so the oldest leader has the largest key. Every leader
lies within one lap of the newest slot, which an assertion checks.

**Decision.** A decision is due after every b-th event. It launches when the
tree is empty, the previous pop has loaded its next leader, and at least one
participant has a key. The launch samples every leaf, and the result names
the winner five cycles later. The grant is applied to the deficit and the
leader list in that cycle, so the next decision sees it. A decision won by
the phantom grants nothing. A participant whose flush has started is left
out of the leaves, and a result naming it is dropped. Among equal keys the
participant at or after the one following the last winner goes first, then
the lower number. A decision takes six or seven cycles, within the 8 and 16
advance cycles of modes 0 and 1.

**Low-latency mode.** In mode 2 the key is the deficit A(q) - C(q), largest
first, and grants lead requests. C(q) counts the cells of grants and of
grantless transfers. A queue is eligible while it has cells not yet granted
and its granted cells not yet requested, C(q) - A(q), are below the head
target (44 cells, ``HEAD_TARGET_MODE2`` in the package). A queue with fewer
than b cells not yet granted is eligible only while A(q) > C(q), so that
grants ahead of the requests always move whole blocks. The winner comes from
the subtree of queues 0 to 63, three stages deep, which fits the four-cycle
loop. The deficits and the counts of cells not yet granted are flops.

**Read tokens.** A low-latency decision launches at least b cycles after the
previous one, and only while the read IDs free by the time its read command
can arrive outnumber the grants not yet settled. The read tracker counts an
ID as free when it is free now or when its ARVALID was shown at least
``READ_DEADLINE - READ_ID_LEAD`` (115) cycles ago, because the memory
returns its last beat within 128 cycles of ARVALID. ``READ_ID_LEAD`` (13) is
the shortest path from a launch to the read command at the tracker: 3
tournament cycles and 10 from the grant. The tracker registers the count
together with a pulse for every read command it takes. A grant is unsettled
from the cycle it is applied until its read command is taken, or until the
tail writer decides it as a credit grant, a claim or a discard
(``grant_settled``). Every decision takes a token, because the replenisher
does not know which queues have blocks in DRAM, and a grant that reads
nothing returns its token four cycles after it is applied.

Each block read holds its token from the launch until its ID is counted
free again, 130 cycles at the memory's maximum latency: 13 to the read
command, 1 to ARVALID, 115 until the ID's age reaches 115, and 1 to register
the count. 32 tokens therefore carry one decision every 4.06 cycles,
0.985 cells per cycle, above the 0.977 that use case 2 drains. A read
command never waits for an ID while the memory keeps its contract.

**Grantless transfers.** A queue with nothing in DRAM, a short head list and
C(q) - A(q) below the head target (``below_target``) may move up to b cells
from the tail without a grant. The tail writer reports each such transfer
with its cell count one cycle later, and the replenisher adds the cells to
C(q) and takes them from the cells not yet granted, as for a grant. No
credit is recorded for it. A grant and a grantless transfer of one queue
must not both pass the test against the head target without seeing each
other, so two checks close the gap between them:

- The tail writer sizes a transfer from ``below_target`` one cycle before
  it goes, and a grantless transfer waits when a grant of its queue was
  applied in the cycle between.
- The replenisher drops a grant whose queue, counting a grantless transfer
  reported in the same cycle, has reached the head target since the launch,
  or whose grantless transfer is about to go (``grantless_next``). Such a
  queue has nothing in DRAM, so the dropped grant would have read nothing.

Bounds and latency
------------------

The fixed delays and the head bounds are specified in the interface
specification. The README derives them from the documents' bounds, states
the tail bound per mode, and gives the low-latency plan.

**Latency cover.** In the lookahead modes the delay line holds L = 208
entries more than ECQF needs, so a request leaves at least L advance cycles
after the instant at which ECQF with no memory latency would have had to
replenish its queue. The path from that instant to a landing that egress
can see must fit in L. The table gives the path as built, counting from the
acceptance of the request that completes a decision period. The RTL column
is derived from the pipeline depths above. The budget column holds
allocations for waits, which are not derived from a worst case.

.. list-table::
   :header-rows: 1
   :widths: 22 48 10 10

   * - Component
     - Steps
     - RTL
     - Budget
   * - Tournament lag
     - ``request`` event, due flag, 5 tree stages to ``grant``
     - 7
     - 0
   * - Routing
     - grant FIFO, select with the acknowledged count read, decide, decision
       FIFO. The budget covers a replayed operation ahead.
     - 3
     - 2
   * - Page lookup
     - request register, accept, lookup, update, response. The budget covers
       an ``APPEND`` request ahead and the every-other-cycle acceptance.
     - 4
     - 4
   * - Head-append wait
     - ring entry filled, output register. The budget covers earlier
       reservations, and earlier ring entries of the same queue, which leave
       one per cycle.
     - 2
     - 40
   * - Reservation
     - ``BLOCK`` accepted, read command FIFO. The budget covers the
       assembly of a group after reservations closer together than one
       assembly, about b/2 cycles.
     - 1
     - 8
   * - AR issue
     - read record taken, AR FIFO to ARVALID. The budget covers a read
       command ahead.
     - 1
     - 2
   * - Memory
     - ARVALID to the last R beat, by the memory controller contract
     - 128
     - 0
   * - Landing
     - R beat registered, landing written and flag set
     - 2
     - 0
   * - Egress
     - the land stage checks the flag two cycles after the exit, so the
       landing may come one cycle after the exit
     - -1
     - 0
   * - Total
     -
     - 147
     - 56

The sum is 203 cycles against L = 208, which leaves 5 cycles unallocated.

The simulation-only checker ``pbm_cover_checker`` in ``pbm_top`` measures the
path of every cell in the lookahead modes. It counts advance cycles as the
delay line does, one for each request event passed to the replenisher,
phantom events included, so a cycle in which egress backpressure holds the
line is not counted. The figure of a cell is the number of advance cycles
after the request event that ended its grant's decision period, up to and
including the cycle in which egress can see the cell. A transferred cell is
visible when head egress accepts its append, and a block cell when its
landing is written.

The checker reads the event count when the replenisher launches a decision
and gives it to the grant that the decision makes. This is exact because
only one decision is in the tournament at a time, which the checker asserts
(``decision_unmatched_a``). A queue's cells are matched to its grants in
order, b cells to a grant. Block cells, and cells present at their grant,
are held to L. A cell committed after its grant cannot be requested before
its commit, so it is held instead to the exit of its own request: it must
be visible no later than one cycle after that exit. The checker finds the
request from ``deq_valid_i``, ``deq_ready_o`` and ``deq_queue_i`` of
``pbm_top``, and matches a queue's requests to its cells in order.

The assertion ``latency_cover_a`` fails the run at the first cell over its
rule and prints that cell's advance cycles from its decision to its grant,
commit, reservation, read command and visibility, with the simulation time
of each step. A passing run prints one summary line with the largest
figure, the cells over L (none) and the least spare to an exit. The checker
stops measuring at a read time-out, a contract violation, or a late
response more than 257 cycles after reset, because the memory has then
broken its contract.

The README gives the largest figure of the use case 1 runs and lists the
runs that fail the assertion. In an earlier measurement of the use case 1
runs, with the checker printing each step, the read command followed its
reservation by one advance cycle, the read command to landing step held up
to the memory's 128 cycles, and the grant to reservation step, which the
path table budgets at 55 cycles for routing, page lookup and the
head-append wait, took up to 96, while the block cells still fitted in L
because the other waits were shorter than their budgets.

**Low-latency path.** In mode 2 the path from a grant to TVALID is longer
than the request-to-cell delay of 136 cycles (D = 132 plus the 4-cycle egress
pipeline), so the head target holds enough granted cells that the grant for a
request is made at least as many cycles before it as the difference. Use case
2 limits the delay to 140 cycles.

.. list-table::
   :header-rows: 1
   :widths: 64 18

   * - Step
     - Cycles
   * - Grant to the read command (decision, page ``CONSUME``, append ring,
       reservation)
     - 10
   * - AR issue
     - 1
   * - Memory, ARVALID to last beat
     - 128
   * - Landing, two cycles after the R handshake
     - 2
   * - Data stage, which takes the landing directly when its cell is due,
       and the output register
     - 2
   * - Total, grant to TVALID
     - 143

The grant must therefore come at least 7 cycles before the request it
covers, which the head target provides. The path holds at the memory's
maximum latency as well, because the read tokens keep every read command
from waiting for an ID. The head target also covers the wait of a decision
for a token and the cells that back-to-back requests take faster than 32
tokens can replace them. The README derives the target from these terms,
and the head bound from the target.

**Copy buffer.** A block holds its b entries in the copy buffer from its
pick until its record is freed. At one write pop per cycle the hold is as
follows, counted from the pick.

.. list-table::
   :header-rows: 1
   :widths: 64 18

   * - Step
     - Cycles
   * - ``APPEND`` request, page lookup and response
     - 4
   * - Pops of the block, one per cycle
     - b
   * - Tail read register and ingress read
     - 3
   * - Beat fetch and W FIFO
     - 3
   * - Burst
     - b
   * - BVALID after the last W beat, by the memory controller contract
     - 64
   * - B registered, response applied, retirement through the decision
       pipeline, record freed
     - 5
   * - Total
     - 2b + 79

Blocks are reserved whole, so at a write rate of r cells per cycle the
buffer holds at most r(2b + 79) + b cells. At the 0.977 cells per cycle of
line rate this is 124 cells in mode 1 (b = 16), 101 in mode 0 and 89 in
mode 2, within the 128 entries. A pick that finds fewer than b free entries
waits and comes round again, and the tail reader meanwhile serves every job
it already holds, so a full copy buffer slows writeback but never stalls the
tail read port. It fills only while writes are held back, by write-acceptance
stalls or by claimed cells, which take the read port ahead of W beats. Both
take from the 2.3% by which the W channel outruns the arrivals, and the
stalls are counted in the tail bound.

**Tail bound.** Every tail read pops its cell and frees its slot, so the
tail holds only cells that no read has taken yet. Writeback keeps no copy in
the tail SRAM, and the bound has these terms.

.. list-table::
   :header-rows: 1

   * - Term
     - Cells
   * - Partial blocks, the larger of Q(b-1) and ``HIGH_WATERMARK``
     - 3,584, 3,840, 3,072 in modes 0, 1, 2
   * - A full block waiting for the writer, plus cells arriving in the
       intake and pick pipelines (6 cycles)
     - b + 6
   * - Cells covered by credit and waiting for their transfer
     - b
   * - Write-acceptance stalls, at most 16 cycles in any 1,024-cycle window
     - 16

The sums are 3,622 cells in mode 0, 3,894 in mode 1 and 3,102 in mode 2.

Flush and mode change
---------------------

A flush runs in ``pbm_flush_seq`` in five steps. First the masks go up and
the sequencer waits 16 cycles, longer than any pick-to-issue pipeline. From
then until the flush ends, ingress drops the queue's cells, the lookahead
refuses its requests, the tail writer masks its ready bits and discards its
grants, and the replenisher leaves it out of the tournament. Second, the sequencer waits
until every unit reports that nothing is in flight for the queue. Third, a
one-cycle ``flush_detach`` pulse clears the queue's counts in every unit and
moves its tail and head lists onto reclaim chains. After a write time-out it
also drops the queue's blocks whose writes were never issued. Fourth, the page allocator
splices the queue's page chain onto the free list with one link write and
refills its prefetch. The quiet report covers the queue's reads, so none of
the chain's pages is still being read. Pages the queue released earlier
belong to no chain and stay in the release queue. Fifth, the flush ends. The tail reclaim walk returns
one slot per cycle. The head reclaim walk returns one slot per cycle, each
only after it has landed. A real request of the flushed queue that leaves the
delay line as a placeholder pops and frees its head slot as it leaves.

A ``MODE`` or ``PAGE_LIMIT`` write that ``pbm_regs`` accepts holds ``hold``
for 5 cycles, which keeps TREADY and ``deq_ready_o`` low, and pulses
``clear`` in the third cycle. ``clear`` resets every per-queue count, credit,
key, leader list, list and free list in every unit, and the page allocator
takes the new page limit in that cycle.

A one-cycle clear cannot rewrite a RAM, so every per-queue value that lives
in RAM is qualified by a flag or a pointer in flops, which the clear resets.
The block is idle when the write is accepted, so no pipeline holds a cell, a
request, a grant or a DRAM transaction that the clear could strand. The
table lists what each unit keeps in RAM and how it becomes consistent.

.. list-table::
   :header-rows: 1

   * - Unit
     - RAM contents
     - After ``clear``
   * - ``pbm_ingress`` occupancy counters
     - committed and departed cells per queue
     - The known flags are cleared. A count whose flag is clear reads zero,
       and its next update writes one.
   * - ``pbm_tail_lists``
     - head and tail words per queue, cell links
     - The non-empty flags are cleared, so the next append of a queue starts
       a new list and rewrites its words.
   * - ``pbm_tail_slots``
     - free-slot FIFO
     - The pointers are cleared and slots are handed out from the never-used
       counter again.
   * - ``pbm_tail_writer``
     - acknowledged blocks per queue
     - The acknowledged flags in the queue state are cleared, and a count is
       read as zero while its flag is clear.
   * - ``pbm_tail_reader``, ``pbm_write_buffer``, ``pbm_append_buffer``
     - block copies, cells on their way to DRAM or the head
     - The job and FIFO pointers are cleared. None holds an entry while the
       block is idle.
   * - ``pbm_page_alloc``
     - chain per queue, page links and poison
     - The live flags are cleared, so the next append of a queue starts a new
       chain. The free list, prefetch and release queue are emptied, pages
       are handed out from the never-used counter again, and each page's link
       word is rewritten when it is allocated, which removes old links and
       poison.
   * - ``pbm_lookahead``
     - delay-line entries, commit and claim counts, last real slot per queue
     - The write slot and fill count are cleared, so no entry leaves before
       D advances have rewritten the line. The known and pending flags are
       cleared, and a last real slot is read only for an entry claimed after
       the clear.
   * - ``pbm_leader_lists``
     - next-leader links
     - The key valid bits and list pointers are in flops and are cleared.
   * - ``pbm_head_egress``, ``pbm_head_slots``, ``pbm_head_lists``
     - cells, slot links, free-slot rings, head and tail words per queue
     - The non-empty flags are cleared, so the next append of a queue starts
       a new list and rewrites its tail word. The landed flags are in flops
       and are set. The ring pointers are cleared and slots come from the
       never-used counters again.
   * - ``pbm_mem_port``
     - none per queue
     - Not cleared. Nothing is outstanding while the block is idle, and the
       page allocator compares read counts as differences, so the retired
       count keeps running.
