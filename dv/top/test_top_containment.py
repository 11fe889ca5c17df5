"""Use case 4: faults and flushes stay contained to the queue or block they hit."""

import cocotb

from pbm_directed import buffer_blocks, directed, start, wait_until
from pbm_env import (COUNTER_ADDRESS, REG_ERROR_STATUS, REG_FLUSH, REG_HIGH_WATERMARK,
                     REG_IRQ_ENABLE, REG_LAZY_THRESHOLD, REG_STATUS, TestFailure, run_case,
                     seed_name)
from pbm_memory import ShimConfig, queue_of
from pbm_model import MODES, PAGE_COUNT, READ_LATENCY_MAX, SLOTS, STATUS_NAMES
from pbm_traffic import FlushWindow, HotSpot, Phases, Single, Subset, Uniform

FLUSHED_QUEUE = 7
EMPTY_QUEUE = 300
MAX_QUEUES = 512
BACKGROUND = (1, 2)
BACKGROUND_LOAD = 0.3
STATUS_PAGES_EXHAUSTED = 1 << 3
ERROR_PAGES_EXHAUSTED = 1 << 7
ERROR_WRITE_TIMEOUT = 1 << 5
ERROR_READ = 1 << 1
ERROR_WRITE = 1 << 2
ERROR_CONTRACT = 1 << 3
ERROR_READ_TIMEOUT = 1 << 4
ERROR_LATE = 1 << 6
ERROR_MASK = 0x7FF

# Path from a grant to ARVALID as built: routing 3, page lookup 4, append 2, reservation 1, AR 1
GRANT_TO_AR = 11

# Cells offered after the page limit is restored, above the reset lazy threshold. They go
# to 64 queues, so that each queue fills whole blocks, since only full blocks are written.
REFILL_CELLS = 2048
REFILL_QUEUES = 64

# Extra offsets after the estimated grant, since the path above is a budget and not measured
SPREAD = 8

# Queue requested while empty in the placeholder case, per mode; mode 2 has only 64 queues
PLACEHOLDER_EMPTY_QUEUE = (200, 200, 60)


def mode_tests(*runs):
    """Register a cocotb test for each run of the decorated body(dut, name, mode).
    A run is (test name, seed name, mode, docstring)."""
    def register(body):
        for test_name, seed, mode, doc in runs:
            globals()[test_name] = cocotb.test(name=test_name)(bind_run(body, seed, mode, doc))
        return body
    return register


def bind_run(body, seed, mode, doc):
    async def run(dut):
        await body(dut, seed, mode)
    run.__doc__ = doc
    return run


def subset_traffic(env, members=BACKGROUND, rate_in=BACKGROUND_LOAD, rate_out=BACKGROUND_LOAD,
                   reserved=()):
    pattern = Subset(env.model.mode.queues, env.rng, members=members, rate_in=rate_in,
                     rate_out=rate_out)
    return directed(env, pattern, reserved)


async def flush_at(env, traffic, queue, effective):
    """Write FLUSH so that it takes effect in the given cycle; return the cycle it took effect."""
    await wait_until(env, effective - 4)
    write_cycle, ended = await env.flush_queue(queue, traffic)
    return write_cycle + 1, ended


async def finish(env, traffic, settle=0):
    """Stop the background, request what is left, drain and run the end checks."""
    traffic.stop_cycle = env.cycle
    traffic.draining = True
    await env.wait_cycles(settle)
    await env.drain()
    await env.check_end()


def requests_in_line(env, queue):
    return sum(1 for entry in env.model.in_line if entry.queue == queue)


def writes_of(env, queue, after):
    return [aw for aw, _, owner, _ in env.shim.write_events if owner == queue and aw >= after]


def reads_of(env, queue, after):
    return [ar for ar, owner, _ in env.shim.read_events if owner == queue and ar >= after]


# Flush under traffic

@mode_tests(
    ("flush_hot_queue_mode1", "flush-hot-queue-mode1", 1,
     "Flush a hot queue with reads and requests pending under traffic, mode 1."),
    ("flush_hot_queue_mode2", "flush-hot-queue-mode2", 2,
     "Flush a hot queue with reads and requests pending under traffic, mode 2."),
)
async def flush_hot_queue(dut, name, mode):
    """Flush a hot queue at 60% load with its blocks in DRAM and its requests in the delay line."""
    env = await start(dut, name, "maple", mode=mode)
    pattern = HotSpot(MODES[mode].queues, env.rng, rate_in=FAULT_LOAD, rate_out=FAULT_LOAD)
    queue = pattern.hot[0]
    traffic = FlushWindow(Phases(pattern, 6_000, 12_000), queue)
    env.traffic = traffic
    traffic.start = env.cycle
    await env.wait_cycles(9_000)

    # Take the queue out of the traffic from the write on, as the model flushes it
    traffic.excluded = True
    write_cycle = await env.apb_write_now(REG_FLUSH, (1 << 31) | queue)
    env.arm_flush(queue, write_cycle + 1)
    traffic.flush_cycle = write_cycle + 1
    recent_reads = len(reads_of(env, queue, write_cycle - READ_LATENCY_MAX))
    in_line = requests_in_line(env, queue)
    env.log.info(f"[{env.seed}] mode {mode}: flush of queue {queue} written in cycle {write_cycle}")
    while await env.read_register(REG_FLUSH) >> 31:
        await env.wait_cycles(16)
    ended = env.cycle
    env.flushes += 1
    await env.wait_cycles(16)
    env.model.end_flush(queue)
    traffic.excluded = False
    env.log.info(f"[{env.seed}] mode {mode}: flush of queue {queue} written in cycle {write_cycle}, "
                 f"seen ended by cycle {ended}; {in_line} of its requests in the delay line, "
                 f"{recent_reads} of its reads issued in the {READ_LATENCY_MAX} cycles before")
    while not traffic.arrivals_done(env.cycle):
        await env.wait_cycles(100)
    await env.drain()
    counts = env.model.counts
    env.log.info(f"[{env.seed}] placeholders {counts['flushed_in_line']}, drops "
                 f"{counts['drop_flushing']}, refused {counts['refused_flushed']}")
    await env.check_end()
    if not counts["flushed_in_line"] or not reads_of(env, queue, 0):
        raise TestFailure(f"[{env.seed}] queue {queue} had no request in the delay line or no DRAM "
                          "read; the case was not exercised")


@mode_tests(
    ("flush_during_write_burst", "flush-write-burst", 0,
     "Flush a queue while one of its blocks is on the W channel, with its requests in flight."),
    ("flush_during_write_burst_mode1", "flush-write-burst-mode1", 1,
     "Flush a queue while one of its blocks is on the W channel, with its requests in flight, mode 1."),
    ("flush_during_write_burst_mode2", "flush-write-burst-mode2", 2,
     "Flush a queue while one of its blocks is on the W channel, with its requests in flight, mode 2."),
)
async def flush_write_burst(dut, name, mode):
    env = await start(dut, name, "rowan", mode=mode, lazy=0)
    traffic = subset_traffic(env, BACKGROUND + (FLUSHED_QUEUE, FLUSHED_QUEUE), 0.6, 0.3)
    await env.wait_cycles(3_000)
    first_beat = True
    while True:
        await env.wait_cycles(1)
        if int(dut.m_axi_wvalid.value):
            if first_beat and queue_of(int(dut.m_axi_wdata.value)) == FLUSHED_QUEUE:
                break
            first_beat = bool(int(dut.m_axi_wready.value) and int(dut.m_axi_wlast.value))
    seen = env.cycle
    traffic.reserved.add(FLUSHED_QUEUE)
    pending = requests_in_line(env, FLUSHED_QUEUE)
    write_cycle, ended = await env.flush_queue(FLUSHED_QUEUE, traffic)
    env.log.info(f"[{env.seed}] first W beat of queue {FLUSHED_QUEUE} in cycle {seen}, flush in effect "
                 f"from cycle {write_cycle + 1}, ended by {ended}; {pending} requests in the delay line")
    traffic.reserved.discard(FLUSHED_QUEUE)
    await env.wait_cycles(2_000)
    await finish(env, traffic)
    if pending == 0 or env.model.counts["flushed_in_line"] == 0:
        raise TestFailure(f"[{env.seed}] no request of the flushed queue was in the delay line")


@mode_tests(
    ("flush_racing_transfers", "flush-racing-transfers", 0,
     "Flush a queue below the lazy threshold, where its cells reach the head by transfers only."),
    ("flush_racing_transfers_mode1", "flush-racing-transfers-mode1", 1,
     "Flush a queue served by transfers only, mode 1."),
    ("flush_racing_transfers_mode2", "flush-racing-transfers-mode2", 2,
     "Flush a queue served by transfers only, mode 2."),
)
async def flush_transfers(dut, name, mode):
    env = await start(dut, name, "rowan", mode=mode)
    traffic = subset_traffic(env, BACKGROUND + (FLUSHED_QUEUE,), 0.4, 0.38)
    results = []
    for delay in (1_500, 1_013):
        await env.wait_cycles(delay)
        traffic.reserved.add(FLUSHED_QUEUE)
        pending = requests_in_line(env, FLUSHED_QUEUE)
        buffered = len(env.model.queues[FLUSHED_QUEUE])
        write_cycle, ended = await env.flush_queue(FLUSHED_QUEUE, traffic)
        results.append((write_cycle + 1, ended, pending, buffered))
        traffic.reserved.discard(FLUSHED_QUEUE)
    for effective, ended, pending, buffered in results:
        env.log.info(f"[{env.seed}] flush in effect from cycle {effective}, ended by {ended}: {pending} "
                     f"requests in the delay line, {buffered} cells not yet requested")
    writes = env.shim.counts["write_bursts"]
    await finish(env, traffic)
    if writes:
        raise TestFailure(f"[{env.seed}] {writes} DRAM writes below the lazy threshold; the flushes "
                          "did not race transfers only")


@mode_tests(
    ("flush_sweep_writeback_pick", "flush-sweep-writeback", 0,
     "Flush a queue in every cycle from its b-th cell to its AW, one episode per cycle."),
    ("flush_sweep_writeback_pick_mode1", "flush-sweep-writeback-mode1", 1,
     "Flush a queue in every cycle from its b-th cell to its AW, mode 1."),
)
async def writeback_pick_sweep(dut, name, mode):
    env = await start(dut, name, "rowan", mode=mode, lazy=0)
    traffic = subset_traffic(env, reserved=(FLUSHED_QUEUE,))
    block = MODES[mode].block
    await env.wait_cycles(500)

    # Calibrate: the cycle of the AW after b cells in a row
    start_cycle = env.cycle + 20
    traffic.add_cells(start_cycle, FLUSHED_QUEUE, block)
    await wait_until(env, start_cycle + 300)
    aws = writes_of(env, FLUSHED_QUEUE, start_cycle)
    if len(aws) != 1:
        raise TestFailure(f"[{env.seed}] calibration: {len(aws)} writes of queue {FLUSHED_QUEUE}")
    to_aw = aws[0] - start_cycle
    await env.flush_queue(FLUSHED_QUEUE, traffic)
    env.log.info(f"[{env.seed}] b cells from cycle {start_cycle}: AW after {to_aw} cycles")

    outcome = {}
    for offset in range(block - 1, to_aw + 3):
        start_cycle = env.cycle + 40
        traffic.add_cells(start_cycle, FLUSHED_QUEUE, block)
        effective, ended = await flush_at(env, traffic, FLUSHED_QUEUE, start_cycle + offset)
        await env.wait_cycles(100)
        written = writes_of(env, FLUSHED_QUEUE, start_cycle)
        outcome[effective - start_cycle] = (len(written), ended - effective)
    env.log.info(f"[{env.seed}] offset from the first cell: (writes, cycles to the end seen) "
                 f"{outcome}")
    await finish(env, traffic)
    if not any(writes for writes, _ in outcome.values()) or all(writes for writes, _ in outcome.values()):
        raise TestFailure(f"[{env.seed}] the sweep did not cross the writeback pick: {outcome}")


async def grant_sweep(env, traffic, offsets, dram, phase=None):
    """One episode per offset: a request of the flushed queue, then a flush offset cycles later.

    The block is otherwise idle, so the replenisher's decision period is
    fixed by its count of advance cycles. A refused request to an empty
    queue starts each episode, and the real request follows at the same
    point of the period every time. Return the outcome per offset and the
    phase used.
    """
    block = env.model.mode.block
    outcome = {}
    for offset in offsets:
        while env.model.in_line:
            await env.wait_cycles(16)
        primer = env.cycle + 20
        traffic.add_requests(primer, EMPTY_QUEUE)
        # Give the queue one acknowledged block, or one cell for a transfer
        traffic.add_cells(primer, FLUSHED_QUEUE, block if dram else 1)
        request = primer + 200
        events = env.events
        if phase is None:
            phase = (events + request - primer) % block
        request += (phase - (events + request - primer)) % block
        traffic.add_requests(request, FLUSHED_QUEUE)
        if offset is None:
            await wait_until(env, request + 300)
            reads = reads_of(env, FLUSHED_QUEUE, request)
            await env.flush_queue(FLUSHED_QUEUE, traffic)
            outcome["calibration"] = reads[0] - request if reads else None
            continue
        effective, ended = await flush_at(env, traffic, FLUSHED_QUEUE, request + offset)
        reads = reads_of(env, FLUSHED_QUEUE, request)
        outcome[effective - request] = (f"AR at {reads[0] - request}" if reads else "no read",
                                        ended - effective)
    return outcome, phase


async def calibrate_grant(dut, name, mode):
    """Start with eager writeback, and measure the cycles from the request to
    its AR, and to its grant by the architecture's path."""
    env = await start(dut, name, "rowan", mode=mode, lazy=0)
    traffic = directed(env)
    calibration, phase = await grant_sweep(env, traffic, [None], dram=True)
    to_ar = calibration["calibration"]
    if to_ar is None:
        raise TestFailure(f"[{env.seed}] calibration: the request of queue {FLUSHED_QUEUE} read nothing")
    return env, traffic, to_ar, to_ar - GRANT_TO_AR, phase


@mode_tests(
    ("flush_sweep_grant_read", "flush-sweep-grant-read", 0,
     "Flush a queue with a block in DRAM in each cycle from 4 before to 12 after its estimated grant."),
    ("flush_sweep_grant_read_mode1", "flush-sweep-grant-read-mode1", 1,
     "Flush a queue with a block in DRAM in each cycle around its estimated grant, mode 1."),
)
async def grant_read_sweep(dut, name, mode):
    env, traffic, to_ar, grant, phase = await calibrate_grant(dut, name, mode)
    outcome, _ = await grant_sweep(env, traffic, range(grant - 4, grant + 5 + SPREAD), dram=True,
                                   phase=phase)
    env.log.info(f"[{env.seed}] request to AR {to_ar} cycles, grant taken {grant} cycles after the "
                 f"request; offset from the request: (read, cycles to the end seen) {outcome}")
    await finish(env, traffic)
    kinds = {read != "no read" for read, _ in outcome.values()}
    if kinds != {True, False}:
        raise TestFailure(f"[{env.seed}] the sweep did not cross the grant: {outcome}")


@mode_tests(
    ("flush_sweep_grant_transfer", "flush-sweep-grant-transfer", 0,
     "Flush a queue served by transfers at each cycle offset around its grant and transfer."),
    ("flush_sweep_grant_transfer_mode1", "flush-sweep-grant-transfer-mode1", 1,
     "Flush a queue served by transfers at each cycle offset around its grant and transfer, mode 1."),
)
async def grant_transfer_sweep(dut, name, mode):
    env, traffic, to_ar, grant, phase = await calibrate_grant(dut, name, mode)
    await env.write_register(REG_LAZY_THRESHOLD, SLOTS - 1)
    await env.write_register(REG_HIGH_WATERMARK, SLOTS - 1)
    outcome, _ = await grant_sweep(env, traffic, range(grant - 4, grant + 9 + SPREAD), dram=False,
                                   phase=phase)
    env.log.info(f"[{env.seed}] grant taken {grant} cycles after the request; offset from the "
                 f"request: (read, cycles to the end seen) {outcome}")
    await finish(env, traffic)


# Memory errors

@mode_tests(
    ("write_errors_around_claims", "write-errors-claims", 0,
     "Write errors on blocks before they are read and after they are claimed, one queue at 30%."),
    ("write_errors_around_claims_mode2", "write-errors-claims-mode2", 2,
     "Write errors on blocks before they are read and after they are claimed, mode 2."),
)
async def write_errors_claims(dut, name, mode):
    async def eager(env):
        await env.write_register(REG_LAZY_THRESHOLD, 0)
        await env.write_register(REG_HIGH_WATERMARK, 0)

    env = await run_case(dut, seed_name(name, "rowan"), mode,
                         lambda queues, rng: Single(queues, rng, queue=5, rate_in=0.3, rate_out=0.3),
                         15_000, fill=200, setup=eager, fixed_delay=False,
                         shim=ShimConfig(write_latency="sweep", write_error_rate=0.15))
    poison = env.shim.page_poison
    failed = {(page, generation, block) for (page, generation), blocks in poison.failed.items()
              for block in blocks}
    read = len(failed & poison.read_blocks)
    claimed = len(failed - poison.read_blocks)
    env.log.info(f"[{env.seed}] failed writes {len(failed)}: {read} read back, {claimed} claimed; "
                 f"poisoned outputs {env.scoreboard.poisoned_outputs}")
    if not read or not claimed:
        raise TestFailure(f"[{env.seed}] need write errors on read and on claimed blocks: "
                          f"{read} read, {claimed} claimed")


FAULT_LOAD = 0.6


def light_uniform(queues, rng):
    return Uniform(queues, rng, rate_in=FAULT_LOAD, rate_out=FAULT_LOAD)


async def fault_run(dut, name, mode, config, fill=6_000, enabled=None):
    """A light uniform run against a faulty memory, with irq_o enabled for the given error bits
    when they are given."""
    async def prepare(env):
        if enabled is not None:
            await env.write_register(REG_IRQ_ENABLE, enabled)
        # Grantless transfers hold up to the head target of every mode 2 queue, which keeps
        # the tail below the reset threshold at this load, so mode 2 writes back eagerly.
        if mode == 2:
            await env.write_register(REG_LAZY_THRESHOLD, 0)

    return await run_case(dut, seed_name(name, "rowan"), mode, light_uniform, 10_000, fill=fill,
                          shim=config, fixed_delay=False, setup=prepare)


async def contract_fault(dut, name, config, counter, want):
    env = await fault_run(dut, name, 0, config, fill=4_000)
    seen = await env.read_register(COUNTER_ADDRESS[counter])
    env.log.info(f"[{env.seed}] {counter} {seen}; memory {env.shim.summary()}")
    if seen != want:
        raise TestFailure(f"[{env.seed}] {counter} {want}, seen {seen}")
    return env


async def check_sticky_bits(env, enabled):
    """ERROR_STATUS from the memory's own record of what it sent, irq_o through the
    enable, and both cleared by writing ones."""
    counts = env.shim.counts
    events = ((ERROR_READ, counts["read_slverr"] + counts["read_decerr"]),
              (ERROR_WRITE, counts["write_slverr"] + counts["write_decerr"]),
              (ERROR_CONTRACT, counts["unknown_ids"]),
              (ERROR_READ_TIMEOUT, counts["dropped_bursts"] + counts["short_bursts"]
               + counts["late_bursts"]),
              (ERROR_WRITE_TIMEOUT, counts["dropped_b"]),
              (ERROR_LATE, counts["late_beats"] + counts["late_b"]))
    want = sum(bit for bit, count in events if count)
    want_irq = int(bool(want & enabled))
    errors = await env.read_register(REG_ERROR_STATUS)
    irq = int(env.dut.irq.value)
    await env.write_register(REG_ERROR_STATUS, ERROR_MASK)
    await env.wait_cycles(4)
    cleared = await env.read_register(REG_ERROR_STATUS)
    irq_cleared = int(env.dut.irq.value)
    env.log.info(f"[{env.seed}] ERROR_STATUS 0x{errors:03x} with irq_o {irq}, then 0x{cleared:03x} "
                 f"with irq_o {irq_cleared} after clearing")
    if (errors, irq, cleared, irq_cleared) != (want, want_irq, 0, 0):
        raise TestFailure(f"[{env.seed}] ERROR_STATUS 0x{want:03x} with irq_o {want_irq}, then 0 "
                          f"with irq_o 0, seen 0x{errors:03x} with irq_o {irq}, then "
                          f"0x{cleared:03x} with irq_o {irq_cleared}")


@mode_tests(
    ("memory_errors_mode1", "memory-errors-mode1", 1,
     "Poisoned cells from read, write and missing-beat faults carry the memory's data, mode 1."),
    ("memory_errors_mode2", "memory-errors-mode2", 2,
     "Poisoned cells from read, write and missing-beat faults carry the memory's data, mode 2."),
)
async def memory_errors(dut, name, mode):
    """Read and write errors, a dropped and a short burst, in one run of the given mode."""
    config = ShimConfig(read_error_beat_rate=0.01, read_error_burst_rate=0.005,
                        write_error_rate=0.02, drop_burst_at=(40,), short_burst_at=(60,))
    env = await fault_run(dut, name, mode, config, enabled=ERROR_READ)
    counts = env.shim.counts
    zero = sum(1 for serial in env.shim.never_arrived if serial in env.shim.poisoned)
    env.log.info(f"[{env.seed}] poisoned outputs {env.scoreboard.poisoned_outputs}, of them "
                 f"{zero} cells whose beat never arrived; memory {env.shim.summary()}")
    exercised = (env.scoreboard.poisoned_outputs, counts["read_slverr"] + counts["read_decerr"],
                 counts["write_slverr"] + counts["write_decerr"], zero)
    if not all(exercised):
        raise TestFailure(f"[{env.seed}] poisoned outputs, read errors, write errors and missing "
                          f"beats all seen, got {exercised}; the case was not exercised")
    await check_sticky_bits(env, ERROR_READ)


@mode_tests(
    ("contract_faults_mode1", "contract-faults-mode1", 1,
     "DR-8 contract violations are ignored and counted, mode 1."),
    ("contract_faults_mode2", "contract-faults-mode2", 2,
     "DR-8 contract violations are ignored and counted, mode 2."),
)
async def contract_faults(dut, name, mode):
    """Unknown R and B IDs, a beat after RLAST and a burst after its time-out, in one run."""
    config = ShimConfig(unknown_id_at=(8_000,), unknown_b_at=(8_500,), long_burst_at=(5,),
                        late_burst_at=(10,))
    env = await fault_run(dut, name, mode, config, enabled=ERROR_CONTRACT)
    counts = env.shim.counts
    env.log.info(f"[{env.seed}] memory {env.shim.summary()}")
    sent = (counts["unknown_ids"], counts["late_bursts"], counts["late_beats"])
    if sent != (3, 1, MODES[mode].block):
        raise TestFailure(f"[{env.seed}] 3 transfers outside the outstanding set and one late "
                          f"burst of {MODES[mode].block} beats sent, got {sent}")
    await check_sticky_bits(env, ERROR_CONTRACT)


@cocotb.test()
async def dr8_unknown_write_response(dut):
    """DR-8: B transfers with an ID that no write uses are ignored and counted."""
    await contract_fault(dut, "dr8-unknown-b", ShimConfig(unknown_b_at=(7_000, 9_001, 11_500)),
                         "CONTRACT_VIOLATIONS", 3)


@cocotb.test()
async def dr8_long_read_burst(dut):
    """DR-8: a read burst with one beat after RLAST; the extra beat is ignored and counted."""
    await contract_fault(dut, "dr8-long-burst", ShimConfig(long_burst_at=(30, 200)),
                         "CONTRACT_VIOLATIONS", 2)


@cocotb.test()
async def dr8_late_read_burst(dut):
    """DR-8: a read burst that arrives after its time-out lands poisoned, and its beats count as late."""
    env = await contract_fault(dut, "dr8-late-burst", ShimConfig(late_burst_at=(50,)),
                               "READ_TIMEOUTS", 1)
    if env.shim.counts["late_beats"] != MODES[0].block:
        raise TestFailure(f"[{env.seed}] the late burst was not sent: {env.shim.summary()}")


@cocotb.test()
async def dr8_missing_write_response(dut):
    """DR-8: a write response that never comes stops writes, and buffered cells still leave."""
    env = await start(dut, "dr8-missing-b", "rowan", shim=ShimConfig(drop_b_at=(1,)), lazy=0)
    traffic = directed(env)
    block = MODES[0].block
    begin = env.cycle + 10
    traffic.add_cells(begin, 5, block)
    await wait_until(env, begin + 300)
    timeouts = await env.read_register(COUNTER_ADDRESS["WRITE_TIMEOUTS"])
    errors = await env.read_register(REG_ERROR_STATUS)
    writes = env.shim.counts["write_bursts"]
    env.log.info(f"[{env.seed}] WRITE_TIMEOUTS {timeouts}, ERROR_STATUS 0x{errors:x}, writes {writes}")
    if timeouts != 1 or not errors & ERROR_WRITE_TIMEOUT:
        env.problem(env.cycle, 5, "WRITE_TIMEOUTS 1 and ERROR_STATUS bit 5 within 300 cycles of "
                    "the write", f"WRITE_TIMEOUTS {timeouts}, ERROR_STATUS 0x{errors:x}")

    # Writes stay stopped, cells keep leaving from the tail
    later = env.cycle + 10
    traffic.add_cells(later, 6, block)
    traffic.add_cells(later + block, 5, block)
    await wait_until(env, later + 400)
    if env.shim.counts["write_bursts"] != writes:
        env.problem(env.cycle, None, "no AW after the write time-out",
                    f"{env.shim.counts['write_bursts'] - writes} more")
    traffic.add_requests(env.cycle + 10, 5, 2 * block)
    traffic.add_requests(env.cycle + 10 + 2 * block, 6, block)
    await env.drain()
    statuses = {STATUS_NAMES[status]: count for status, count in env.scoreboard.status_counts.items()
                if count}
    env.log.info(f"[{env.seed}] output statuses {statuses}")
    await env.check_end()


# Page exhaustion

@cocotb.test()
async def page_limit_exhaustion_and_recovery(dut):
    """With 8 pages, writeback waits for pages, and resumes as consumed blocks free them."""
    env = await start(dut, "page-limit-recovery", "rowan", lazy=0)
    await env.set_page_limit(8)
    traffic = directed(env)
    block = MODES[0].block
    queues = list(range(100, 112))
    await buffer_blocks(env, traffic, queues, 400)
    status = await env.read_register(REG_STATUS)
    errors = await env.read_register(REG_ERROR_STATUS)
    written = env.shim.counts["write_bursts"]
    env.log.info(f"[{env.seed}] 12 blocks on 8 pages: {written} written, STATUS 0x{status:x}, "
                 f"ERROR_STATUS 0x{errors:x}")
    if written != 8 or not status & STATUS_PAGES_EXHAUSTED or not errors & ERROR_PAGES_EXHAUSTED:
        env.problem(env.cycle, None, "8 blocks written, STATUS bit 3 and ERROR_STATUS bit 7 set",
                    f"{written} written, STATUS 0x{status:x}, ERROR_STATUS 0x{errors:x}")

    # Consume the first eight blocks so that their pages return
    cycle = env.cycle + 10
    for queue in queues[:8]:
        cycle = traffic.add_requests(cycle, queue, block)
    await wait_until(env, cycle + 1_000)
    status = await env.read_register(REG_STATUS)
    written = env.shim.counts["write_bursts"]
    env.log.info(f"[{env.seed}] after consuming 8 blocks: {written} written, STATUS 0x{status:x}")
    if written != 12 or status & STATUS_PAGES_EXHAUSTED:
        env.problem(env.cycle, None, "the 4 waiting blocks written and STATUS bit 3 clear once pages "
                    "return", f"{written} written, STATUS 0x{status:x}")
    cycle = env.cycle + 10
    for queue in queues[8:]:
        cycle = traffic.add_requests(cycle, queue, block)
    await env.drain()
    await env.check_drained()
    await env.set_page_limit(PAGE_COUNT)
    await env.check_end()


@mode_tests(
    ("page_exhaustion_buffer_full", "page-exhaustion-buffer-full", 0,
     "With no page allowed the tail fills, later cells drop as buffer full, the buffered cells "
     "leave from SRAM, and writeback resumes once every page is allowed again."),
    ("page_exhaustion_buffer_full_mode1", "page-exhaustion-buffer-full-mode1", 1,
     "Page exhaustion with buffer-full drops and recovery, mode 1."),
)
async def page_exhaustion(dut, name, mode):
    env = await start(dut, name, "rowan", mode=mode)
    await env.set_page_limit(0)
    traffic = directed(env)
    queues = MODES[mode].queues
    extra = 40
    env.model.tail_room = SLOTS
    begin = env.cycle + 10
    for index in range(SLOTS + extra):
        traffic.arrivals[begin + index] = (index * 37) % queues
    end = begin + SLOTS + extra
    await wait_until(env, end + 50)
    status = await env.read_register(REG_STATUS)
    errors = await env.read_register(REG_ERROR_STATUS)
    full = await env.read_register(COUNTER_ADDRESS["DROP_BUFFER_FULL"])
    overflow = await env.read_register(COUNTER_ADDRESS["DROP_TAIL_OVERFLOW"])
    env.log.info(f"[{env.seed}] {SLOTS + extra} cells with no page: DROP_BUFFER_FULL {full}, "
                 f"DROP_TAIL_OVERFLOW {overflow}, STATUS 0x{status:x}, ERROR_STATUS 0x{errors:x}")
    if not status & STATUS_PAGES_EXHAUSTED or not errors & ERROR_PAGES_EXHAUSTED:
        env.problem(env.cycle, None, "STATUS bit 3 and ERROR_STATUS bit 7 set with no page allowed",
                    f"STATUS 0x{status:x}, ERROR_STATUS 0x{errors:x}")
    env.model.tail_room = None

    # Drain from SRAM, since a new limit is taken only while the block is idle
    traffic.draining = True
    await env.drain()
    await env.check_drained()
    traffic.draining = False
    env.traffic = traffic

    # Allow every page again; the exhaustion must clear and writeback start
    await env.set_page_limit(PAGE_COUNT)
    status = await env.read_register(REG_STATUS)
    if status & STATUS_PAGES_EXHAUSTED:
        env.problem(env.cycle, None, "STATUS bit 3 clear with every page allowed",
                    f"STATUS 0x{status:x}")
    begin = env.cycle + 10
    for index in range(REFILL_CELLS):
        traffic.arrivals[begin + index] = (index * 37) % REFILL_QUEUES
    await wait_until(env, begin + REFILL_CELLS + 2_000)
    env.log.info(f"[{env.seed}] pages allowed again: {REFILL_CELLS} cells, "
                 f"writes {env.shim.counts['write_bursts']}")
    if not env.shim.counts["write_bursts"]:
        env.problem(env.cycle, None, f"writeback of {REFILL_CELLS} cells with every page allowed",
                    "no writes")
    traffic.draining = True
    await env.drain()
    await env.check_end()


# Placeholders

@mode_tests(
    ("placeholders_at_fixed_delay", "placeholders", 1,
     "Requests to empty, invalid and flushing queues in mode 1 leave as placeholders at the fixed delay."),
    ("placeholders_at_fixed_delay_mode0", "placeholders-mode0", 0,
     "Requests to empty and flushing queues in mode 0 leave as placeholders at the fixed delay."),
    ("placeholders_at_fixed_delay_mode2", "placeholders-mode2", 2,
     "Requests to empty, invalid and flushing queues in mode 2 leave as placeholders at the fixed delay."),
)
async def placeholders(dut, name, mode_number):
    env = await start(dut, name, "rowan", mode=mode_number)
    mode = MODES[mode_number]
    empty_queue = PLACEHOLDER_EMPTY_QUEUE[mode_number]
    traffic = subset_traffic(env, (3, 4, 5, FLUSHED_QUEUE), 0.5, 0.45)
    begin = env.cycle + 20

    # Mode 0 has no invalid queue number, since every 9-bit number names a queue
    invalid = mode.queues < MAX_QUEUES
    for step in range(40):
        cycle = begin + 25 * step
        if invalid:
            traffic.add_requests(cycle, mode.queues + step * 6)
        traffic.add_requests(cycle + 5, empty_queue)
        traffic.add_cells(cycle + 7, MAX_QUEUES - 1 - step)
    await wait_until(env, begin + 1_200)
    traffic.reserved.add(FLUSHED_QUEUE)
    await env.flush_queue(FLUSHED_QUEUE, traffic, probes=3)
    traffic.reserved.discard(FLUSHED_QUEUE)
    await env.wait_cycles(500)
    traffic.stop_cycle = env.cycle
    traffic.draining = True
    await env.drain()
    counts = env.model.counts
    delays = env.scoreboard.delay_counts
    env.log.info(f"[{env.seed}] refused: empty {counts['refused_empty']}, invalid "
                 f"{counts['refused_invalid']}, flushed {counts['refused_flushed']}, flushed in line "
                 f"{counts['flushed_in_line']}; delays {delays}")
    wrong = {delay: number for delay, number in delays.items() if delay != mode.cell_delay}
    if wrong:
        env.problem(env.cycle, None, f"every output {mode.cell_delay} cycles after its request",
                    f"{wrong}")
    kinds = ("refused_empty", "refused_invalid", "refused_flushed", "flushed_in_line")
    for kind in kinds if invalid else kinds[:1] + kinds[2:]:
        if not counts[kind]:
            env.problem(env.cycle, None, f"some {kind.replace('_', ' ')} requests", "none")
    await env.check_end()
