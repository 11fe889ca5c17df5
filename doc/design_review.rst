Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. Each finding below was
worked as a concrete failing case, the plan was fixed, and the last column
names the test or run that covers the fix. A row whose test has not landed
says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Mode 0, uniform traffic at 97.7%: one grant of b cells every b clock
       cycles while idle and refused delay-line entries take no cell, so
       granted minus departed grows past the head SRAM (about 5,100 cells in
       mode 0 and 5,500 in mode 1). A paused egress does the same.
     - missed target, head overflow
     - Time counts advance cycles. Idle and refused entries are requests of a
       phantom queue that takes part in ECQF and whose wins grant nothing.
       D = (Q+1)(b-1) + 1 + L.
     - ``top_dr1_tready_pause_mode0`` and ``_mode1``, ``top_uc1_*``: passing
   * - DR-2
     - Mode 0: 16 read grants then 16 transfer grants. The reads land at 128
       cycles while the transfers run, so 256 head writes are due in 128
       cycles on one write port.
     - missed target
     - Head cell RAM in two halves by slot parity. A transfer takes its slot
       in the half that no landing writes in that cycle, and RREADY stays
       high.
     - ``top_dr2_read_transfer_phases_mode0``: passing.
       ``top_dr2_read_transfer_phases_mode1``: over L, failing (known issue)
   * - DR-3
     - A block is written, granted before its BRESP, and transferred from the
       retained copies. The BRESP arrives during the transfer and frees the
       slots, which are reallocated and read.
     - data corruption
     - Every tail slot is freed at its pop, and a written block stays in
       the copy buffer until its write response. A claim sends the block
       from the copy buffer, and a claimed record frees its block there only
       after the claim has sent its last cell.
     - ``top_dr3_bresp_sweep_during_claimed_transfer``,
       ``top_dr3_bresp_max_during_claimed_transfer``: passing at 97.7% with
       the tail above ``HIGH_WATERMARK`` and 16% to 17% of cells claimed.
       Write-table assertion that a claimed record releases nothing
   * - DR-4
     - A grant pops the leader at slot 700 while the next leader is appended
       by writing next-leader[700]. The 1R1W RAM returns the old value and the
       key is lost.
     - hang
     - Pop and append forward through flops. An append to an emptied list
       writes the key flop.
     - ``replenish_mode0_pop_append``, ``replenish_mode1_pop_append``, ``replenish_mode0_hot``: passing
   * - DR-5
     - A flush of queue 7 in the cycle the find-first picks it for
       writeback: lists and pages are released while the old pick still
       writes page P and frees slot s.
     - data corruption
     - At flush start the queue's ready bits are masked and its grants are
       discarded. Picks count as in flight. The quiet check starts after the
       masks have held for the longest pick-to-issue pipeline.
     - ``top_flush_with_reads_in_flight``, ``top_flush_during_write_burst``, ``top_flush_racing_transfers``, ``top_flush_sweep_writeback_pick``, ``top_flush_sweep_grant_read``, ``top_flush_sweep_grant_transfer``: passing. Murphi runs ``cell_flow_flush`` and ``tail_pipeline_flush``: passing
   * - DR-6
     - Credit of 7 cells and C(q) = 8 survive a switch from mode 0 to mode 1,
       so leaders are misaligned and a request never gets a key. A cell
       accepted in the cycle of the mode write lands in a queue that is
       invalid in the new mode.
     - hang
     - A mode write needs the block idle and no cell or request offered in
       that cycle. An accepted switch holds TREADY and ``deq_ready_o`` low
       while every per-queue value is cleared.
     - ``replenish_mode_switch``, ``top_mode_change_after_credit``, ``top_mode_write_with_offers``, ``top_mode_change_lookahead``, ``top_mode_change_all_transitions_light_mode2``, ``top_mode_change_all_transitions``: passing. ``top_mode_write_refused_while_busy``: no hang, over L, failing (known issue)
   * - DR-7
     - A paused egress keeps granting (same root as DR-1).
     - missed target
     - As DR-1. A reservation also waits while fewer than b head slots are
       free, and an assertion checks that this never happens.
     - ``top_dr1_*``: passing. Head egress assertion that a reservation never waits
   * - DR-8
     - A lost or short read burst stalls egress forever. A response from
       before a reset is matched to a new write.
     - hang, data corruption
     - Read deadline after which missing beats land poisoned. ID, beat-count
       and late-response checks. No AW or AR for 129 cycles after reset. A
       missing write response stops writes with a fatal status.
     - ``mem_port_read_deadline``, ``mem_port_unknown_ids``, ``mem_port_quarantine``, ``mem_port_write_timeout``: passing. ``top_dr8_*`` (dropped, short, long and late read bursts, unknown read and write IDs, a missing write response): passing. ``top_reset_replayed_responses``: passing
   * - DR-9
     - The first low-latency budget omitted the request-to-key step and the
       tournament and popped reservation slots one per cycle: 141 to 144
       cycles against 140.
     - missed target
     - In mode 2 grants precede requests, so the request path is grant to
       output. A prefetched slot group, mode-2 state in flops and landing
       forwarding were planned to give 134 cycles. As built, the egress data
       stage takes a landing that arrives in the cycle its cell is due, the
       path is 143 cycles, and the head target keeps each grant at least 7
       cycles ahead of its request (README, "Low-latency mode").
     - ``top_uc2_mode2_uniform``, ``_hot_spot``, ``top_dr15_hot_queue_mode2``, ``top_dr16_grants_at_max_latency_mode2`` (every delay 136): passing. ``top_uc2_mode2_fill_drain``: written, failing (known issue)
   * - DR-10
     - One commit per cycle plus block events needs 1.16 to 1.71
       read-modify-writes per cycle on one per-queue RAM, and the pending
       count needs 1.95.
     - missed target
     - Per-cell and per-request counters are flops or split counter pairs.
       RAM pipelines hold block-rate state only.
     - ``top_dr10_fill_drain_limits_mode0`` and ``_mode1``: passing
   * - DR-11
     - A 512-key tournament cannot decide every 4 cycles at 400 MHz (about
       1.0 ns per compare level gives 5 stages plus the key update).
     - missed target
     - Mode 2 takes its winner from the 64-queue subtree (3 stages).
     - ``replenish_mode2_mixed``, ``top_uc1_mode2_*``: passing. The full
       513-leaf tree on its own has +826.7 ps of setup slack at the slow
       corner before placement, with its high-fanout nets buffered, on the
       path through the first two comparator levels
       (``make synth SYNTH_TOP=pbm_tournament``). The full design is not
       yet measured.
   * - DR-12
     - Mode 2 at 0.244 writes per cycle with a 132-cycle write lifetime needs
       32.2 writes outstanding.
     - missed target
     - The contract bounds the write response at 64 cycles after the last W
       beat. An ARID is held from AR to the last R beat.
     - ``mem_port_full_rate`` (32 reads and 32 writes outstanding): passing. ``top_dr12_writes_at_max_latency_mode2`` (0.246 write bursts per cycle at the latency and stall limits): passing
   * - DR-13
     - The 200-cycle idle window cannot be met in lookahead mode when counted
       from the last request, because D is over 3,700 cycles.
     - missed target
     - The window starts at the last m_axis transfer, with no input since and
       the tail below the lazy threshold.
     - ``top_power_mode0``, ``_mode1`` and ``_mode2``: passing

Second review
-------------

A second reading of the plan against the requirements found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-14
     - Mode 0 with deep backlogs: 3,000 covered requests of queue 7 hold
       3,000 head slots. Queue 7 is flushed. Its requests leave as
       placeholders but its slots stay owned until the last one leaves, so
       the other queues' reservations run out of slots, egress stalls, and the
       last request of queue 7 never leaves.
     - hang
     - A real request of a flushed queue that leaves as a placeholder pops and
       frees its head slot. Only the rest of the head list is detached at the
       end of the flush.
     - ``top_dr14_flush_deep_backlog``: passing
   * - DR-15
     - Mode 2: a queue with a deep DRAM backlog and 28 head cells is requested
       every cycle. Its head count stays at 28 until the first request leaves
       about 134 cycles later, so it is not eligible while over 100 requests
       wait, and egress stalls for about 110 cycles.
     - missed target
     - A queue is eligible while its granted cells not yet requested,
       C(q) - A(q), are below the head target. The target includes the
       tournament lag, and the head bound includes the cells awaiting exit.
     - ``top_dr15_hot_queue_mode2``: passing
   * - DR-16
     - Mode 2 at the maximum memory latency: grants every 4 cycles for
       thousands of cycles, while each read ID is held 130 cycles, so 32 IDs
       carry a grant only every 4.06 cycles. The wait before AR grows by 2
       cycles every 32 grants and exceeds the margin.
     - missed target
     - The mode-2 decision timer steps only while a read ID is free (since
       replaced by read tokens, DR-25). The head target is sized for the
       resulting rate. A read ID is free again
       as the last beat of its read is checked, and reads retire in order
       through their own 64-entry ring, so an ID is held for 130 cycles at
       the maximum latency instead of 132.
     - ``replenish_mode2_mixed`` (reference paced by free-ID cycles), ``top_dr16_grants_at_max_latency_mode2``, ``mem_port_read_retirement`` (IDs reused while an older read holds back retirement, until the ring is full): passing
   * - DR-17
     - Mode 1 with 15 tail cells in each of 256 queues: a controller holding
       WREADY low for 300 cycles breaks no rule of the first contract, and 37
       of the 293 cells that arrive meanwhile are dropped.
     - missed target
     - The contract limits AWREADY and WREADY stalls to 16 consecutive
       cycles and 16 cycles in any 1,024-cycle window. The tail bound counts
       them and the testbench memory applies the limit.
     - contract rule in the specification; the testbench memory applies it in every top-level run, and the tail bound in the README counts it. ``top_dr17_write_stalls_full_tail_mode1``: over L, failing (known issue)
   * - DR-18
     - Queue 0's only DRAM block is consumed by a grant, which empties the
       chain and releases page P before the read of that block is issued. The
       next writeback takes P and writes the same address while the read is
       pending, and the read may return the new data with status ok. Found by
       the cell-flow model.
     - data corruption
     - A released page waits in a release queue until every DRAM read
       accepted before its release has retired. Claims, which read nothing,
       are sent to the page allocator as claims and are not counted as reads.
     - ``make -C model counterexamples`` (the release-at-consume rule must
       fail): passing. ``mem_port_read_retirement``: passing

Implementation
--------------

The cases below were found while the design was built and tested.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-19
     - Mode 0 with eager writeback: from the 40th write on no write response
       comes, and the memory port stops writes after the time-out. Queue 9's
       next block is appended and its write command is shown but never taken.
       The command stays valid, so the memory port never reports queue 9
       quiet, and a flush of queue 9 never ends. A block appended after the
       stop lets the flush end, but its retained tail slots stay held until
       reset, and ``TAIL_OCCUPANCY`` never returns to zero.
     - hang, tail slot leak
     - The write table withdraws a shown command when the time-out response
       arrives, since the memory port takes none after it. Every tail slot
       is freed at its pop, so no slot waits for the write. At the flush
       detach, the queue's unissued and unclaimed records are dropped. Each
       keeps its block in the copy buffer until reset and no longer counts
       against idle.
     - ``top_tail_write_timeout_then_flush``: passing
   * - DR-20
     - Mode 0 with the lazy threshold at 0: one block of each of 12 queues is
       written to DRAM and no request follows. The tail is empty and no AXI
       transaction is outstanding, so ``STATUS`` reports idle and a ``MODE``
       write is accepted. The clear then drops the 96 cells held in DRAM.
     - data loss
     - The page allocator reports idle only while no page is in use or
       waiting for release, so cells in DRAM keep the block busy.
     - ``top_mode_write_refused_with_cells_in_dram``
   * - DR-21
     - Mode 0, a reset in mid-traffic and 2,000 cycles of refill: most grants
       give credit while writeback runs above the lazy threshold. The tail
       read port serves writeback and transfers in one ordered job queue and
       is busy in 96% to 98% of cycles, the append ring fills with transfer
       cells waiting for their reads, and a picked transfer that finds no
       room is dropped and picked again much later. Queue 329 is granted at
       cycle 15,632 and its transfer starts at 17,108, and its requests miss.
       Mode 1 misses the same way with alternating read and transfer phases
       at the maximum memory latency, after a fill from random state, and with
       15 tail cells in each of 256 queues and write stalls at the contract
       limit.
     - head miss
     - A writeback pick waits while a transfer or claim read is outstanding
       or a transfer is being sized, so transfers find no writeback queued
       ahead of them. Writeback has only to keep pace with arrivals over
       time. Above ``HIGH_WATERMARK`` one picked block may still wait for the
       port, so writeback never stops there.
     - ``top_reset_mid_traffic_mode0``, ``top_reset_replayed_responses``,
       ``top_reset_random_point_mode0``,
       ``top_dr2_read_transfer_phases_mode0``: passing.
       ``top_reset_mid_traffic_mode2``,
       ``top_dr2_read_transfer_phases_mode1``,
       ``top_random_initial_state_mode1`` (seed ``myrtle``),
       ``top_dr17_write_stalls_full_tail_mode1``: no head miss before they
       stop, over L, failing (known issue)
   * - DR-22
     - ``PAGE_LIMIT`` is 8 on a DRAM of 8 pages. The allocator keeps at most
       8 pages in use but takes new page numbers from a never-used counter
       that runs to 32,768, so after a few pages are recycled its AWs name
       pages 8 to 13, outside the memory. After draining, ``FREE_PAGES``
       reads 32,768. Found by a top-level test.
     - data corruption
     - ``PAGE_LIMIT`` is the size of the region, from page 0 up to the
       limit. It is written as a mode change, accepted only while idle, and
       the clear restarts the allocator with an empty free list and the
       never-used counter stopping at the limit.
     - ``top_page_limit_exhaustion_and_recovery``,
       ``top_page_limit_refused_while_busy``, ``top_registers_*``,
       ``page_alloc_limit_and_flush``: passing
   * - DR-23
     - Mode 2, deep backlogs drained one queue at a time at 97.7%: each
       queue drained earlier gets a new cell every 64 cycles, is below the
       head target, and has the smallest C(q) - A(q), so MDQF grants it
       first. Such a grant moves one cell, and 15% of the decisions went to
       these queues. The queue being drained needs a decision every 4.09
       cycles and decisions come at most every 4, so it fell behind and six
       requests missed.
     - head miss
     - A queue with fewer than b cells not yet granted is eligible only
       while one of its requests is not covered by a grant. Its cells are in
       the tail, so the transfer that covers the request is short.
     - ``replenish_mode2_mixed`` (reference with the same rule): passing.
       ``top_uc2_mode2_fill_drain``: one head miss left, failing (known
       issue)
   * - DR-24
     - Mode 0 at 97.7%: 7 cells parked in each of queues 64 to 511 hold the
       tail at 3,136 cells, above ``HIGH_WATERMARK``, and every active queue
       is requested as soon as its cells arrive. Above the watermark a queue
       with nothing in DRAM and uncovered requests is written, and its next
       grant claims the block and reads it from the tail again. 14.4% of
       cells are claimed and 6.0% re-read, the tail read port has no cycle
       to spare, 655 cells are dropped by tail overflow and 44 requests
       miss.
     - tail overflow, head miss
     - Such a queue is held back until the tail holds more cells than both
       ``HIGH_WATERMARK`` and Q(b-1). The partial-block term of the tail
       bound is already the larger of the two, so the bound is unchanged.
     - ``top_tail_claims_every_queue_chased``: passing, 1.99% of cells
       claimed, claims sent from the copy buffer (DR-33), no cell dropped
       and no miss.
       ``top_dr3_bresp_*_during_claimed_transfer``,
       ``top_claimed_transfer_bresp_offsets``, ``top_uc1_*``: passing
   * - DR-25
     - Use case 2 fill-then-drain with every read's last beat at ARVALID +
       128: a read ID is held 130 cycles, and each mode-2 decision needs b
       cycles with a free ID, so 32N >= (130 + 4)k over N cycles and k
       decisions. That caps decisions at 0.955 cells per cycle against
       0.977 requested, and the drained queue falls behind without limit.
       The memory model hid this by returning most reads at 64 cycles.
     - head miss
     - Read tokens replace the decision timer. A decision needs the read
       IDs free by the time its read arrives to outnumber the grants not yet
       settled, and decisions stay b cycles apart, which carries 0.985 cells
       per cycle. Grantless transfers count as grants, so the mode-2 head
       bound covers every cell, and the head target gains terms for the
       token wait and for back-to-back requests (T = 44, bound 3,144). The
       memory model's ``max`` setting returns reads on the latest schedule.
     - ``replenish_mode2_tokens``, ``top_uc2_mode2_uniform``, ``_hot_spot``,
       ``top_back_to_back_mode2_max``, ``top_dr12_*``, ``top_dr15_*``,
       ``top_dr16_*``: passing, with reads at 128 cycles wherever the R
       channel schedule allows. ``top_uc2_mode2_fill_drain``: 239 to 315
       head misses by cycle 20,007, failing (known issue)
   * - DR-26
     - Every write used AWID 0, so a lost write response was matched to a
       later write and was found only when writes paused (cycle 2,724 for a
       response dropped at cycle 1,300), and the cells of every block
       written after it left with a status the testbench could not predict.
     - late fatal status, wrong cell status
     - Each outstanding write has its own AWID, the ring index of its
       record. Responses are matched by ID in any order and applied in
       write order, and each write times out at its own deadline. After a
       time-out no new write is taken, and writes already taken are sent and
       answered by ID. The specification gives the response window, late
       and second responses, and the cells that leave poisoned.
     - ``mem_port_write_timeout``, ``mem_port_write_ids``,
       ``top_status_write_timeout_under_traffic`` and ``_mode0``,
       ``top_status_write_late_response_under_traffic`` and ``_mode0``,
       ``top_status_write_deadline_edge``,
       ``top_status_stray_write_response``, ``top_memory_write_reorder``,
       ``top_dr8_missing_write_response``: passing
   * - DR-27
     - With one AWID per write, a page released by the claim that drains
       its chain can be allocated again while the claimed block's write
       still waits for its B. The new owner's write to the same block has
       another ID, AXI orders nothing between IDs, and the memory may commit
       the old data last, so the new owner's cells leave with the old
       queue's data and status ok.
     - data corruption
     - A write to the block address of an earlier write that has no B yet
       is held until that B arrives. The memory model flags an AW to a
       block whose earlier write has no response in every top-level run.
     - ``mem_port_write_ids`` (a block written twice with the first B held
       back), and the memory model check in
       every top-level run: passing, and no run has made such an AW
   * - DR-28
     - Mode 2, a write response dropped under traffic (seed ``sorrel``): the
       tail reader popped a block into the write buffer just before the
       time-out, and its command was never issued. Its beats wait for a
       command that never comes, so ``STATUS`` never shows idle after the
       buffer drains, and no mode change is accepted until reset.
     - hang (idle)
     - Once writes have stopped, no W beat is sent for a block whose command
       was not taken. The block's cells are sent from the copy buffer by
       claims.
     - ``top_status_write_timeout_under_traffic`` (seeds ``juniper``,
       ``sorrel``, ``quince``) and ``_mode0``: passing
   * - DR-29
     - Mode 2 fill-then-drain, with the append ring split into two lanes so
       that transfers pass reservations. Grant k's ``BLOCK`` entry waits
       for its page ``CONSUME``, grant k+1 claims the next block, and its
       cells are linked ahead of block k, so the queue's requests take block
       k+1's cells first.
     - data corruption
     - One append ring in allocation order. Each queue's head list is
       linked in that order, so a queue's cells cannot pass each other.
     - ``top_uc1_mode0_hot_spot``, per-queue order in every top-level run:
       passing. ``top_uc2_mode2_fill_drain``: order kept, head misses,
       failing (known issue)
   * - DR-30
     - Two tail read lanes, one for writeback and one for transfers. A
       write job of queue q waits in its lane and a grant claims its record,
       so the claim reads cells the write has not popped yet. A credit
       transfer waits while the writeback lane pops q's older cells.
     - data corruption
     - One tail read port with one pop order per queue. A queue's write and
       transfer jobs are served in the order they were queued.
     - ``top_claimed_transfer_bresp_offsets``,
       ``top_writeback_under_credit``: passing
   * - DR-31
     - Mode 1 with the tail cell RAM split into halves by slot parity.
       Steering queue starts fills one half while the other has 200 slots
       free, with 3,850 cells stored against a bound of 3,894.
     - tail overflow
     - One pool of tail slots, so a cell's slot does not depend on its
       position in its queue.
     - ``top_dr17_write_stalls_full_tail_mode1``: no overflow, over L
       (known issue)
   * - DR-32
     - Mode 0: 256 queues each get one cell and one request, so each is
       granted a block of mostly credit, and 256 others hold 7 cells each.
       Arrivals then go to the first set and requests to the second at
       97.7%, and transfers owe about 1.83 cells per cycle for about 1,830
       cycles through one tail read port served in job order.
     - cover failure, head miss
     - Tail reads served by deadline: cells present at their grant, oldest
       grant first, then cells committed after their grant in request
       order, then writeback and grantless transfers, which yield between
       pops. Not built (known issue).
     - ``top_credit_ahead_mode0``: no head miss, over L, failing (known
       issue)
   * - DR-33
     - Mode 0 at 97.7% with queues chased above ``HIGH_WATERMARK``
       (``top_tail_claims_every_queue_chased``): 9.7% of cells are claimed
       and 5.1% read from the tail twice, once for the write and once for
       the claim, while the tail read port has 2.3% of its cycles to spare.
     - tail overflow, head miss
     - Each written block stays in a 128-entry copy buffer from its pops to
       its write response. A claim sends the block from the copy buffer, and
       every tail slot is freed at its pop.
     - ``top_tail_claims_every_queue_chased``: passing, 0 tail re-reads,
       latency cover at most 137
