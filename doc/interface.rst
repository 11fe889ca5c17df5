Interface specification
=======================

Armadale-PBM is a packet buffer manager for one 400 Gb/s port. It holds up to
512 queues of 128-byte cells in external DRAM behind 4,096-cell head and tail
SRAM caches. Cells arrive on an AXI4-Stream port, dequeue requests name a
queue, and each requested cell leaves on a second AXI4-Stream port a fixed
number of cycles after its request was accepted. The block is one clock
domain (``clk_i``, 400 MHz) with one active-low asynchronous reset
(``rst_ni``).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock for every port.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low, released synchronously by the integrator.
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``
     - in, out
     - 1, 1
     - Cell intake handshake.
   * - ``s_axis_tdata_i``
     - in
     - 1024
     - Cell data (128 bytes).
   * - ``s_axis_tdest_i``
     - in
     - 9
     - Queue number.
   * - ``s_axis_tuser_i``
     - in
     - 16
     - Tag, returned with the cell.
   * - ``deq_valid_i``, ``deq_ready_o``
     - in, out
     - 1, 1
     - Dequeue request handshake.
   * - ``deq_queue_i``
     - in
     - 9
     - Requested queue.
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - 1, 1
     - Cell output handshake.
   * - ``m_axis_tdata_o``
     - out
     - 1024
     - Cell data, zero for a placeholder.
   * - ``m_axis_tdest_o``
     - out
     - 9
     - Queue number of the request.
   * - ``m_axis_tuser_o``
     - out
     - 19
     - Status (bits 18 to 16) and tag (bits 15 to 0).
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - AXI4 manager
     - see below
     - DRAM port: ID 5 bits, address 40 bits, data 1024 bits, WUSER and RUSER
       16 bits, AxLEN, AxSIZE, AxBURST. Signals not listed are not used and
       take their AXI defaults at the interconnect.
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i`` (12), ``pwdata_i`` (32), ``pstrb_i`` (4), ``pprot_i`` (3), ``prdata_o`` (32), ``pready_o``, ``pslverr_o``
     - APB4 subordinate
     - as listed
     - Registers.
   * - ``irq_o``
     - out
     - 1
     - Level interrupt: any enabled sticky error bit is set.

Modes
-----

The mode is chosen by the ``MODE`` register and applies to the whole block.
A queue number at or above the mode's queue count is invalid.

.. list-table::
   :header-rows: 1

   * - Mode
     - Policy
     - Queues
     - Block b (cells)
     - Blocks per page
     - Delay-line entries D
     - Request-to-cell delay (cycles)
   * - 0
     - lookahead (ECQF)
     - 512
     - 8
     - 64
     - 3,800
     - 3,804
   * - 1
     - lookahead (ECQF)
     - 256
     - 16
     - 32
     - 4,064
     - 4,068
   * - 2
     - low latency (MDQF)
     - 64
     - 4
     - 128
     - 132
     - 136

In the lookahead modes D = (Q+1)(b-1) + 1 + L with a latency cover L of 208
cycles. The request-to-cell delay is D plus the 4-cycle egress pipeline.

Cell intake
-----------

A cell is accepted in every cycle in which ``s_axis_tvalid_i`` and
``s_axis_tready_o`` are high. ``s_axis_tready_o`` is high in every cycle
outside reset and outside a mode change, so the intake never back-pressures
traffic. An accepted cell is stored, or dropped and counted for one of these
causes:

.. list-table::
   :header-rows: 1

   * - Cause
     - Condition
   * - invalid queue
     - ``s_axis_tdest_i`` is at or above the mode's queue count
   * - flushing queue
     - the queue is being flushed
   * - tail overflow
     - the tail SRAM is full while pages are available (not expected while
       ``LAZY_THRESHOLD`` is at most 4,096)
   * - buffer full
     - the tail SRAM is full and no DRAM page can be allocated

A stored cell accepted in cycle t can be requested by a request accepted in
cycle t + 3 or later. A request accepted earlier does not see it.

Dequeue requests
----------------

A request is accepted in every cycle in which ``deq_valid_i`` and
``deq_ready_o`` are high. ``deq_ready_o`` does not depend on
``deq_valid_i``. It is low during reset, during a mode change, and while the
output cannot take more cells (see Backpressure).

A request for queue q is real when q is valid, q is not being flushed, and q
has a requestable cell: the cells of q stored and visible to it outnumber the
real requests for q accepted before it. Otherwise it is refused, with kind
invalid, flushed or empty in that order of precedence. Every accepted request,
real or refused, produces exactly one output transfer, and output transfers
are in the order the requests were accepted.

A real request for q returns the oldest cell of q that no earlier request
returned. A refused request returns a placeholder.

Output
------

Each output transfer carries:

.. list-table::
   :header-rows: 1

   * - Field
     - Real request
     - Refused request
   * - ``m_axis_tdata_o``
     - cell data
     - zero
   * - ``m_axis_tdest_o``
     - queue
     - requested queue number, as given
   * - ``m_axis_tuser_o[15:0]``
     - the cell's tag
     - zero
   * - ``m_axis_tuser_o[18:16]``
     - 0 (ok) or 1 (poisoned)
     - 2 (empty), 3 (invalid) or 4 (flushed)

A poisoned cell has status 1. Its data and tag are those returned by the
memory, or zero for a beat that never arrived, and must not be used.

Fixed delay
-----------

Time in the block is counted in advance cycles. An advance cycle is a cycle
in which ``deq_ready_o`` is high and the delay line holds an entry or a
request is accepted. A request accepted in cycle t leaves the delay line in
the D-th advance cycle after t, and its output is valid four cycles later, as
soon as the earlier outputs have been transferred. While ``m_axis_tready_i``
stays high and no head miss occurs, every request accepted in cycle t gives
``m_axis_tvalid_o`` with its cell in cycle t + D + 4 exactly.

Backpressure
------------

A small output FIFO absorbs the egress pipeline. When it cannot accept every
cell already in the pipeline, ``deq_ready_o`` drops, and the delay line,
request acceptance and egress reads stop together. While they are stopped,
grants already made still complete and low-latency mode refills each queue
only up to its head target, so a pause of any length causes no head miss and
head occupancy stays within its bound (see Bounds). When ``m_axis_tready_i``
returns, the delay counted in advance cycles is unchanged.

Head miss
---------

If the cell of a real request leaving the delay line is not yet in the head
SRAM, egress stalls until it lands, ``deq_ready_o`` is low meanwhile, and the
head-miss counter counts it. Head misses never occur while the memory keeps
its contract, requests respect the requestable count, and arrivals and
requests each number at most 0.977n + 0.023D in any n consecutive cycles.

Memory controller contract
--------------------------

The DRAM side is an AXI4 subordinate. The block relies on this contract.

.. list-table::
   :header-rows: 1

   * - Rule
     - Value
   * - Burst
     - INCR, AxSIZE 7 (128 bytes), AxLEN b-1, WSTRB all ones
   * - User bits
     - WUSER carries each beat's tag and the memory returns it on RUSER
   * - Read latency
     - the last beat of a burst within 128 cycles of ARVALID, while RREADY is high
   * - Write response
     - BVALID within 64 cycles of the later of the AW handshake and the last
       W beat
   * - Write acceptance
     - AWREADY and WREADY are each low while their valid is high for at most
       16 consecutive cycles and at most 16 cycles in any 1,024-cycle window
   * - Outstanding
     - at most 32 reads and 32 writes
   * - Reordering
     - reads with different IDs may return in any order, beats of one burst
       in order; write responses with different IDs may return in any order
   * - Address
     - ``DRAM_BASE`` x 2 GiB + page x 64 KB + block x b x 128 bytes, with
       page below ``PAGE_LIMIT``

The block holds ``m_axi_rready_o`` and ``m_axi_bready_o`` high outside reset.

Write responses
---------------

Every outstanding write has its own AWID, from 0 to 31, and an AWID is not
used again while its write is outstanding. A write is outstanding from its AW
handshake until its response has been applied or it has timed out. A B
transfer is matched to the write that holds its BID if it comes after the
cycle of the later of that write's AW handshake and last W beat, and the
write has no response yet. A second B for the same write is a contract
violation and is ignored, so the first response stands. A write to the block
address of an earlier write that has not yet received its response is held
until that response arrives, so two writes to one address are never
outstanding together.

Responses are applied in the order of the writes. A block counts as written,
and its on-chip copy is freed, once its own response and the responses of
every earlier write have arrived. Within the contract every
earlier response is due before the write's own, so this adds no wait beyond
the write's own deadline.

A write's deadline is 64 cycles after the later of its AW handshake and its
last W beat. If that handshake is in cycle t and no B with the write's ID is
transferred in cycles t + 1 to t + 80, the write times out, and the time-out
shows on the ports in cycle t + 81. The write then counts as failed with
SLVERR, which poisons its page from its block on unless the block was
claimed (see Errors and faults). It is counted by ``WRITE_TIMEOUTS`` and
``ERROR_STATUS`` bit 5 only, not as a write error. From the time-out on, no
new write is taken, so no AWID is used again until reset.
Every write already taken is still sent on AW and W, and is matched to its
own response or times out at its own deadline. The cells of a block that is
never sent leave from its on-chip copy with status ok.

Errors and faults
-----------------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
     - Recorded
   * - RRESP SLVERR or DECERR on a beat
     - that cell leaves with status poisoned
     - read error counter by type, sticky bit
   * - BRESP SLVERR or DECERR on a block not yet consumed
     - the page is poisoned from that block on, and every cell later read from
       the page at or after that block leaves poisoned
     - write error counter by type, sticky bit
   * - BRESP error on a block already taken by a transfer
     - no effect on data
     - write error counter by type, sticky bit
   * - R with an ID or beat count that is not outstanding, or B that
       matches no write (see Write responses) and is not the first B for a
       write that has timed out
     - ignored
     - contract violation counter, fatal sticky bit
   * - read burst incomplete 16 cycles after its 128-cycle deadline
     - its missing beats land poisoned, its ID stays reserved until a burst
       with that ID arrives
     - read time-out counter, fatal sticky bit
   * - write response missing 16 cycles after its deadline
     - the block is treated as failed with SLVERR and no new write is taken
       until reset (see Write responses); buffered cells keep leaving from
       SRAM and acknowledged blocks
     - write time-out counter, fatal sticky bit
   * - the first B with the ID of a write that has timed out
     - ignored
     - late response counter, sticky bit
   * - no page can be allocated
     - writeback waits; cells are dropped as buffer full when the tail fills
     - exhaustion status, drop counter
   * - head miss
     - egress stalls until the cell lands
     - head-miss counter

Beats that complete a read burst within the 16 cycles after its deadline are
used as usual, and count neither as late nor as a time-out.

Flush
-----

A flush of queue q is started by writing the ``FLUSH`` register with the
queue number and bit 31 set. Only one flush runs at a time, and a start
written while a flush is active is ignored. From the cycle after the write:

- cells for q are dropped and counted as flushing-queue drops,
- requests for q are refused with status flushed,
- real requests for q already in the delay line leave as flushed
  placeholders at their fixed delay, counted in ``REQUESTS_ACCEPTED`` only,
  and the head slot each of them covered is freed as it leaves.

The flush ends once every activity already started for q has finished (DRAM
writes and reads, transfers, head appends) and no real request for q
remains in the delay line. Then every tail cell, head cell and DRAM page of
q is released, q's occupancy reads zero, the ``FLUSHES`` counter counts, and
``FLUSH`` bit 31 reads zero. Landing data for q that is still in flight lands
in slots that q still owns, so nothing is freed early. Other queues are not
affected: their cells keep their order and their delay. Cells and requests
for q offered before ``FLUSH`` bit 31 reads zero may meet the flush or not.

Mode change
-----------

A write to ``MODE`` or ``PAGE_LIMIT`` is accepted only when the block is
idle (no cell buffered, no request in the delay line, no AXI transaction
outstanding, no flush active), no cell or request is taken in the setup
cycle of the write and neither ``s_axis_tvalid_i`` nor ``deq_valid_i`` is
high in its access cycle, and no earlier change is still in progress.
Otherwise, and for a ``MODE`` value out of range (see ``MODE``), the write
is refused: the register is unchanged, ``ERROR_STATUS`` bit 0 (mode
refused) is set and the ``MODE_REFUSED`` counter counts. An accepted
write, also of the current value, holds ``s_axis_tready_o`` and
``deq_ready_o`` low for 5 cycles from the cycle after the write while every
per-queue count, credit, key, leader pointer and page position is cleared.
``STATUS`` bit 1 is high meanwhile, and the new value applies from the first
cycle in which the ready outputs are high again, so a cell or request
offered during the change waits and then meets the new configuration. The
counters and the high-water marks are not cleared. ``MODE`` and
``PAGE_LIMIT`` read the written value from the cycle after the write, and
``FREE_PAGES`` may read the old or the new region's count until the change
ends.

The clear also restarts the page allocator for the region that
``PAGE_LIMIT`` then gives: the free list is emptied and the count of pages
never used returns to zero. New pages are taken in order from page 0, and
a page at or above the limit is never used. After the change and after
every drain, ``FREE_PAGES`` reads the limit, at most 32,768. A limit of 0
leaves the block without DRAM: pages are exhausted, no cell is written
back, and cells are dropped as buffer full once the tail fills, while the
cells in SRAM still leave on request.

To change the mode or the page limit, you stop the traffic, poll ``STATUS``
until its idle bit is set, write the register, and read it back to see
whether the write was accepted.

Idle and power
--------------

The ``STATUS`` idle bit is high when no cell is buffered, no request is in
the delay line, no AXI transaction is outstanding and no flush is active.
With the other conditions met, it is high at the latest from the fifth
cycle after the last m_axis transfer (from the next cycle in low-latency
mode).
Below the lazy-writeback threshold (``LAZY_THRESHOLD``, total tail cells) no
block is written to DRAM, and a queue with nothing in DRAM moves its cells
from the tail SRAM to the head SRAM directly. Once traffic stops, counted
from the last m_axis transfer with no cell or request offered since and the
tail below the threshold, every write response has returned within 200
cycles and from then on no SRAM enable, AXI valid or state register toggles.

Bounds
------

The head and tail SRAMs hold 4,096 cells each. Under the conditions given in
Head miss, and while a DRAM page can be allocated, the occupancies stay
within these bounds, which the testbench checks against the high-water
registers.

.. list-table::
   :header-rows: 1

   * - Mode
     - Head bound (cells)
     - Tail bound (cells)
   * - 0
     - Q(b-1) + b + L = 3,800
     - see the README derivation
   * - 1
     - Q(b-1) + b + L = 4,064
     - see the README derivation
   * - 2
     - Qb(2 + ln Q) extended by the read latency (see the README)
     - see the README derivation

Rules settled by the protocol models
------------------------------------

The Murphi models of the cell flow and of the tail writer's pipeline
(``make model``, described in ``doc/protocol_models.rst``) needed these
rules, which the design follows. Most are internal, and they are listed here
because each one decides what a port can show.

#. A queue that holds credit is never written back, because its credit
   covers its oldest tail cells.
#. A grant is routed on the queue's state including every writeback already
   picked for it: an acknowledged block is read, an unacknowledged one is
   claimed, and only a queue with nothing in DRAM gets credit.
#. The cells of a claimed block enter the head in one run, at the position
   of the claim.
#. A block's poison is fixed when its grant is routed. Write responses are
   applied in the order of the writes, so every error at or before the block
   has arrived by then.
#. The write response of a claimed block frees nothing and records no
   poison, even when it reports an error.
#. A page leaves its chain when its last block is consumed or the chain
   drains, and returns to the free list only after every earlier DRAM read
   has delivered its last beat.
#. Write responses of a queue being flushed are still processed. Only new
   picks and grants are masked.
#. A flushed queue is quiet only when no grant of it waits anywhere.
#. A real request of a flushed queue that leaves as a placeholder frees its
   head slot once that slot has landed.
#. The masks of a flush hold at least as long as the pick-to-write pipeline
   before the quiet check starts.


Reset
-----

``rst_ni`` resets every control register of the block. While it is low,
``s_axis_tready_o``, ``deq_ready_o``, ``pready_o``, ``m_axis_tvalid_o`` and
every AXI valid and ready output are low. In the first cycle after it rises,
the intake, the request port and the APB port accept a transfer, and the
registers read their reset values (``STATUS`` reads 0x1, idle). The APB
requester and the AXI subordinate are expected to be reset with the block,
so no APB transfer starts its setup phase while ``rst_ni`` is low. For 129
cycles after reset the block issues no AW or AR, holds BREADY and RREADY
high, and counts any response as late.

Registers
---------

The registers sit on the APB4 port. Every register is 32 bits wide at a
word-aligned offset, and bits not listed read as zero. A transfer completes
with no wait state, except a ``QUEUE_OCCUPANCY`` read, which holds
``pready_o`` low for two cycles. An access to an unmapped or unaligned address
completes with ``pslverr_o`` high and has no effect. A write to a read-only
register is ignored. ``pprot_i`` is ignored. The C header
``include/pbm_regs.h`` gives the same offsets, reset values and fields.

A read returns the value the register held at the start of the setup cycle
of the transfer. An event in the setup or access cycle is therefore not yet
included, which is the rule behind the collisions listed below for counters.
An event reaches its counter up to two cycles after the ports show it, so a
read includes every event shown at least three cycles before its setup
cycle, and may or may not include one shown in the two cycles just before
it.
A write takes effect at the end of its access cycle. Byte lanes with a low
``pstrb_i`` bit are left unchanged in the read-write registers and clear
nothing in ``ERROR_STATUS``. A write to ``MODE`` or ``FLUSH`` acts only when
all four strobes are high, and is ignored otherwise.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x5042_4D01
     - Block identifier.
   * - 0x004
     - ``MODE``
     - RW
     - 0
     - Bits 1:0 select the mode (0, 1 or 2). A written value above 2, all
       32 bits, is refused. See Mode change.
   * - 0x008
     - ``STATUS``
     - RO
     - 0x1
     - Block status, fields below.
   * - 0x00C
     - ``LAZY_THRESHOLD``
     - RW
     - 1024
     - Bits 12:0. Total tail cells at or above which full blocks are written
       to DRAM. A value above 4,096 stops writeback.
   * - 0x010
     - ``HIGH_WATERMARK``
     - RW
     - 3072
     - Bits 12:0. A queue with uncovered requests and nothing in DRAM is
       also written back while the tail holds more cells than both this
       value and Q(b-1) (3,584 in mode 0, 3,840 in mode 1, 192 in mode 2).
       A value of 4,096 or more keeps such a queue from being written back.
   * - 0x018
     - ``DRAM_BASE``
     - RW
     - 0
     - Bits 8:0. Base of the DRAM region in units of 2 GiB (address bits
       39 to 31).
   * - 0x01C
     - ``PAGE_LIMIT``
     - RW
     - 32768
     - Bits 15:0. Size of the DRAM region in pages. The block uses pages
       0 to ``PAGE_LIMIT`` - 1. A value above 32,768 reads back as written
       and acts as 32,768. Written as a mode change, see Mode change.
   * - 0x020
     - ``FREE_PAGES``
     - RO
     - 32768
     - Bits 15:0. Pages of the region neither on a queue's chain nor
       waiting for the reads of their blocks.
   * - 0x024
     - ``ERROR_STATUS``
     - W1C
     - 0
     - Sticky error bits, fields below. Writing 1 clears a bit.
   * - 0x028
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Bits 10:0, one enable per ``ERROR_STATUS`` bit.
   * - 0x02C
     - ``FLUSH``
     - RW
     - 0
     - Flush command and state, fields below.
   * - 0x030
     - ``TAIL_OCCUPANCY``
     - RO
     - 0
     - Bits 12:0. Tail SRAM slots in use.
   * - 0x034
     - ``TAIL_HIGH_WATER``
     - RO
     - 0
     - Bits 12:0. Highest ``TAIL_OCCUPANCY`` since reset.
   * - 0x038
     - ``HEAD_OCCUPANCY``
     - RO
     - 0
     - Bits 12:0. Head SRAM slots in use: cells, slots reserved for a DRAM
       read, and slots of a flushed queue not yet returned to the free lists.
   * - 0x03C
     - ``HEAD_HIGH_WATER``
     - RO
     - 0
     - Bits 12:0. Highest ``HEAD_OCCUPANCY`` since reset. A mode change does
       not clear it.
   * - 0x100 to 0x15C
     - Counters
     - RO
     - 0
     - Event counters, listed below.
   * - 0x800 + 4q
     - ``QUEUE_OCCUPANCY[q]``
     - RO
     - 0
     - Bits 24:0. Cells of queue q held in the block, for q from 0 to 511.

``STATUS`` fields:

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 0
     - idle
     - No cell buffered, no request in the delay line, no AXI transaction
       outstanding and no flush active (see Idle and power).
   * - 1
     - mode change
     - A mode change is in progress.
   * - 2
     - flush active
     - A flush has been started and has not ended (``FLUSH`` bit 31).
   * - 3
     - pages exhausted
     - No DRAM page can be allocated.

``STATUS`` bit 3 follows an accepted ``PAGE_LIMIT`` write from the fifth
cycle after its access cycle, the last cycle of the mode change, because
the page allocator takes the limit at the clear. ``ERROR_STATUS`` bit 7 is
set in that cycle.

``ERROR_STATUS`` fields. An event sets its bit up to two cycles after the
ports show it, as it reaches its counter, and a bit set in the cycle of a
write that clears it stays set. A head miss shows on the ports in the cycle
in which its cell is due on ``m_axis``. The fatal bits
report a memory controller that broke its contract, after which you should
reset the block.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - mode refused
     - a ``MODE`` or ``PAGE_LIMIT`` write is refused
   * - 1
     - read error
     - a read beat returns RRESP SLVERR or DECERR
   * - 2
     - write error
     - a write response returns BRESP SLVERR or DECERR
   * - 3
     - contract violation (fatal)
     - an R arrives with an ID or beat count that is not outstanding, or a B
       matches no write and is not late (see Write responses)
   * - 4
     - read time-out (fatal)
     - a read burst is incomplete 16 cycles after its deadline
   * - 5
     - write time-out (fatal)
     - a write response is missing 16 cycles after its deadline
   * - 6
     - late response
     - a response arrives in the 129 cycles after reset, for a read that
       has timed out, or as the first B with the ID of a write that has
       timed out
   * - 7
     - pages exhausted
     - no DRAM page can be allocated
   * - 8
     - head miss
     - a real request's cell is not in the head SRAM when it leaves the delay
       line
   * - 9
     - tail overflow
     - a cell is dropped because the tail SRAM is full while pages are free
   * - 10
     - flush refused
     - a flush start is written while a flush is active or a mode change is
       in progress

``irq_o`` is high one cycle after any bit is set in both ``ERROR_STATUS`` and
``IRQ_ENABLE``, and low one cycle after no such bit remains.

``FLUSH`` fields. A write with bit 31 set starts a flush of the queue in
bits 8:0 (see Flush). A write with bit 31 low does nothing. A flush of a
queue at or above the mode's queue count starts and ends like any other,
with nothing to release.

.. list-table::
   :header-rows: 1

   * - Bits
     - Write
     - Read
   * - 31
     - 1 starts a flush
     - 1 while the flush runs
   * - 8:0
     - queue to flush
     - queue of the last flush started

A start written while a flush runs or a mode change is in progress is
ignored and sets ``ERROR_STATUS`` bit 10.

The head target of low-latency mode (44 cells, see the README) has no
register. It covers the MDQF deficit, the scheduling and read paths, the
wait for a read token and back-to-back requests. The mode-2 head bound is
derived for that value, and a larger target could fill the head SRAM.

The counters are 32 bits wide, count one per event and wrap to zero. None
of them saturates. Only a reset clears them, and a mode change does not.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x100
     - ``CELLS_ACCEPTED``
     - cells accepted on s_axis, stored or dropped
   * - 0x104
     - ``CELLS_DEPARTED``
     - cells sent on m_axis with status ok or poisoned
   * - 0x108
     - ``DROP_INVALID``
     - cells dropped for an invalid queue
   * - 0x10C
     - ``DROP_FLUSHING``
     - cells dropped for a queue being flushed
   * - 0x110
     - ``DROP_TAIL_OVERFLOW``
     - cells dropped as tail overflow
   * - 0x114
     - ``DROP_BUFFER_FULL``
     - cells dropped as buffer full
   * - 0x118
     - ``REQUESTS_ACCEPTED``
     - requests accepted, real or refused
   * - 0x11C
     - ``REFUSED_EMPTY``
     - requests refused as empty
   * - 0x120
     - ``REFUSED_INVALID``
     - requests refused as invalid
   * - 0x124
     - ``REFUSED_FLUSHED``
     - requests refused as flushed
   * - 0x128
     - ``HEAD_MISSES``
     - head misses
   * - 0x12C
     - ``POISONED_SENT``
     - cells sent on m_axis with status poisoned
   * - 0x130
     - ``READ_SLVERR``
     - read beats with RRESP SLVERR
   * - 0x134
     - ``READ_DECERR``
     - read beats with RRESP DECERR
   * - 0x138
     - ``WRITE_SLVERR``
     - write responses with BRESP SLVERR
   * - 0x13C
     - ``WRITE_DECERR``
     - write responses with BRESP DECERR
   * - 0x140
     - ``CONTRACT_VIOLATIONS``
     - R or B transfers that break the contract (``ERROR_STATUS`` bit 3)
   * - 0x144
     - ``LATE_RESPONSES``
     - late R beats and late B transfers, one count each (``ERROR_STATUS``
       bit 6)
   * - 0x148
     - ``READ_BURSTS``
     - read bursts issued on AR
   * - 0x14C
     - ``WRITE_BURSTS``
     - write bursts issued on AW
   * - 0x150
     - ``FLUSHES``
     - flushes ended
   * - 0x154
     - ``MODE_REFUSED``
     - refused ``MODE`` and ``PAGE_LIMIT`` writes
   * - 0x158
     - ``READ_TIMEOUTS``
     - read bursts incomplete 16 cycles after their deadline
   * - 0x15C
     - ``WRITE_TIMEOUTS``
     - write responses missing 16 cycles after their deadline

A ``QUEUE_OCCUPANCY`` read takes the queue from its address in the setup
cycle and returns the count two cycles after the first access cycle. A queue
at or above the mode's queue count reads zero.

Collisions
----------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - a cell for q and a request for q in the same cycle
     - the request does not see that cell
   * - a request for q in the cycle q's last visible cell is claimed by an earlier request
     - refused as empty
   * - a counter read by APB in the cycle it increments
     - returns the value before the increment
   * - a write-one-to-clear of a sticky bit in the cycle it is set again
     - the bit stays set
   * - ``m_axis_tready_i`` low while a DRAM block lands
     - the landing completes, RREADY stays high
