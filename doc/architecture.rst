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
       tail list. Mode ``SLOT`` reads the given slot (a retained copy).
       With ``free_slot`` the slot returns to the tail free list after the
       read. The tail writer pops only cells whose commit it has seen.
   * - ``tail_data``
     - ingress to tail writer
     - valid
     - The cell read by a ``tail_read`` exactly ``TAIL_READ_LATENCY`` (2)
       cycles earlier, with its queue and slot.
   * - ``tail_free``
     - tail writer to ingress
     - valid
     - Return one slot to the tail free list (a retained copy released by
       its write response). At most one of ``tail_free`` and a
       ``tail_read`` with ``free_slot`` is valid in one cycle.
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
   * - ``page_req``
     - tail writer to page_alloc
     - valid, ready
     - ``APPEND``: allocate the position of the queue's next DRAM block.
       ``CONSUME``: take the queue's oldest block. ``POISON``: mark a page
       poisoned from the given block on.
   * - ``page_rsp``
     - page_alloc to tail writer
     - valid
     - One response per ``APPEND`` or ``CONSUME``, in request order, with the
       page and block. ``ok`` is low when an ``APPEND`` found no page; the
       chain is then unchanged. A ``CONSUME`` response sets ``poison`` when
       the block is at or after the page's first failed block.
   * - ``write_cmd``, ``write_beat``
     - tail writer to mem_port
     - valid, ready
     - One DRAM write of a block (queue, page, block), followed by exactly b
       beats, ``last`` on the b-th.
   * - ``write_rsp``
     - mem_port to tail writer
     - valid
     - One per ``write_cmd``, in order: the BRESP, or ``timeout`` when the
       response never came (writes then stop until reset).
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
       cell order). ``ready`` is high while a read ID is free and the
       quarantine after reset has ended.
   * - ``landing``
     - mem_port to head_egress
     - valid
     - One read beat for its reserved slot, with data, tag and poison (RRESP
       error, page poison, or a beat synthesized after the read deadline).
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
       every per-queue value.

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
