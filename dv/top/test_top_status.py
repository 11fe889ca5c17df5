"""Sticky error bits and irq_o, high-water marks across mode changes, and counter wrap."""

import cocotb
from cocotb.triggers import RisingEdge

from pbm_env import (COUNTER_ADDRESS, COUNTERS, REG_ERROR_STATUS, REG_FLUSH, REG_HEAD_HIGH_WATER,
                     REG_HIGH_WATERMARK, REG_IRQ_ENABLE, REG_LAZY_THRESHOLD, REG_MODE, REG_PAGE_LIMIT,
                     REG_TAIL_HIGH_WATER, REG_TAIL_OCCUPANCY, PbmEnv, TestFailure, seed_name)
from pbm_irq import Irq
from pbm_memory import ShimConfig
from pbm_model import (DROP_TAIL_OVERFLOW, EGRESS_DELAY, MODES, PAGE_COUNT, READ_LATENCY_MAX,
                       RESET_QUIET_CYCLES, SLOTS, WRITE_RESPONSE_MAX, WRITE_TIME_LIMIT)
from pbm_regs_map import read_header
from pbm_traffic import Directed, Phases, Uniform

HEADER = read_header()
ERROR_NAMES = ("MODE_REFUSED", "READ", "WRITE", "CONTRACT_VIOLATION", "READ_TIMEOUT",
               "WRITE_TIMEOUT", "LATE_RESPONSE", "PAGES_EXHAUSTED", "HEAD_MISS", "TAIL_OVERFLOW",
               "FLUSH_REFUSED")
ERROR = {name: HEADER[f"PBM_ERROR_{name}"] for name in ERROR_NAMES}
FLUSH_START = HEADER["PBM_FLUSH_START"]
THRESHOLD_MAX = HEADER["PBM_LAZY_THRESHOLD_MASK"]

# irq_o shows a register write from the second cycle after its access cycle
IRQ_LAG = 2
# Cycles an event may take to reach its ERROR_STATUS bit after the ports show it
STATUS_LAG = 2
# Cycles that the irq_o record may trail the testbench's cycle count
SAMPLE_MARGIN = 4
# Cycles a time-out takes past its deadline
TIMEOUT_GRACE = 16
# A write taken before a write time-out may reach AW this long after it
TAKEN_MARGIN = 16
EVENT_LIMIT = 6_000
# Cycles from a PAGE_LIMIT write's access cycle to the cycle in which it applies
LIMIT_LATENCY = 5
COUNTER_MASK = 0xFFFF_FFFF

# Counters that the wrap test's script moves in every run
SCRIPTED_EVENTS = ("CELLS_ACCEPTED", "CELLS_DEPARTED", "DROP_INVALID", "DROP_FLUSHING",
                   "REQUESTS_ACCEPTED", "REFUSED_EMPTY", "REFUSED_INVALID", "REFUSED_FLUSHED",
                   "CONTRACT_VIOLATIONS", "LATE_RESPONSES", "FLUSHES", "MODE_REFUSED",
                   "READ_TIMEOUTS", "WRITE_TIMEOUTS")

# Counters that the environment polls for losses, and that the wrap test leaves at zero
WATCHED = ("DROP_TAIL_OVERFLOW", "DROP_BUFFER_FULL", "HEAD_MISSES")

STRAY_RESPONSES = 3
# The run makes about 100 writes, and no write is taken after this one times out
WRAP_DROPPED_WRITE = 60
EARLY_TRIES = 4
BLOCK_QUEUES = {"write error": 20, "read error": 21, "read time-out": 22, "write time-out": 23}
FLUSHED_QUEUE = 7
MISS_QUEUE = 5
# One more block than there are read IDs, so that the last block has no ID left to read it
MISS_BLOCKS = 33
OVERFLOW_EXTRA = 40
INVALID_QUEUE_MODE2 = 100
EMPTY_QUEUE_MODE2 = 60
FLUSH_QUEUE_MODE2 = 61


def bit_names(bits):
    names = [name for name in ERROR_NAMES if bits & ERROR[name]]
    return "+".join(names) if names else "none"


class Responses:
    """R and B handshakes as (cycle, ID, response), and AR, AW and last W
    handshakes, counted like the irq_o record."""

    def __init__(self, env):
        self.env = env
        self.reads = []
        self.writes = []
        self.read_addresses = []
        self.write_addresses = []
        self.last_beats = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = self.env.sim_cycle() - 1
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.writes.append((cycle, int(dut.m_axi_bid.value), int(dut.m_axi_bresp.value)))
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                self.reads.append((cycle, int(dut.m_axi_rid.value), int(dut.m_axi_rresp.value)))
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.read_addresses.append((cycle, int(dut.m_axi_arid.value)))
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.write_addresses.append((cycle, int(dut.m_axi_awid.value)))
            if (int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value)
                    and int(dut.m_axi_wlast.value)):
                self.last_beats.append(cycle)

    def write_handshake(self, index):
        """Cycle of the later of the AW and last W handshakes of the index-th write (from 1)."""
        if len(self.write_addresses) < index or len(self.last_beats) < index:
            return None
        return max(self.write_addresses[index - 1][0], self.last_beats[index - 1])

    def write_response(self, index):
        """Cycle of the first B with the ID of the index-th write after its handshake."""
        handshake = self.write_handshake(index)
        if handshake is None:
            return None
        burst_id = self.write_addresses[index - 1][1]
        return next((cycle for cycle, ident, _ in self.writes
                     if ident == burst_id and cycle > handshake), None)

    @staticmethod
    def first(records, after, match):
        """Cycle of the first record from cycle after on that matches, in the testbench's count."""
        for cycle, ident, response in records:
            if cycle >= after and match(ident, response):
                return cycle + 1
        return None


def write_timeout_cycle(handshake):
    """Testbench count of the cycle in which a write whose later handshake was in
    cycle handshake of the port record shows its time-out."""
    return handshake + WRITE_TIME_LIMIT + 1 + 1


def read_timeout_window(address):
    """Testbench counts of the cycles in which the time-out of a read whose AR was
    in cycle address of the port record may show. The specification does not say
    whether its 16 cycles include the one that ends them, so both are taken."""
    shown = address + READ_LATENCY_MAX + TIMEOUT_GRACE + 1 + 1
    return shown - 1, shown


async def write_at(env, address, value):
    """Write a register; return its access cycle."""
    dut = env.dut
    async with env.apb_lock:
        await RisingEdge(dut.clk)
        access, _ = await env.apb_write_phases(address, value)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
    return access


async def wait_for(env, what, done, limit=EVENT_LIMIT):
    end = env.cycle + limit
    while not done():
        if env.cycle > end:
            raise TestFailure(env.failure_text(f"{what} not seen by cycle {end}"))
        await env.wait_cycles(4)


async def sticky_event(env, irq, name, cause, allowed=0, exact=True):
    """Enable one ERROR_STATUS bit alone, cause its event, and check the bit, irq_o
    under every single enable, and the clear. Return ERROR_STATUS after the
    event and the cycle in which irq_o rose.

    cause() returns once the event has taken place, and may return the cycle
    of the event as the testbench counts it (the edge that ends the cycle),
    or the first cycle in which the design can know of it and the cycle in
    which the ports show it. irq_o must then be low up to the first and, when
    exact, rise at most STATUS_LAG cycles after the cycle that follows the
    second.
    allowed names the other bits that the same stimulus may set by the
    specification.
    """
    bit = ERROR[name]
    enabled = await write_at(env, REG_IRQ_ENABLE, bit)
    before = await env.read_register(REG_ERROR_STATUS)
    if before:
        env.problem(env.cycle, None, f"ERROR_STATUS 0 before the {name} event", f"0x{before:03x}")
    start = env.sim_cycle()
    event = await cause()
    first, shown = event if isinstance(event, tuple) else (event, event)
    await env.wait_cycles(4)
    errors = await env.read_register(REG_ERROR_STATUS)
    seen = env.sim_cycle() - SAMPLE_MARGIN
    env.log.info(f"[{env.seed}] {name}: ERROR_STATUS 0x{errors:03x} ({bit_names(errors)}) "
                 f"after the event, cycles {start} to {seen}")
    if not errors & bit or errors & ~(bit | allowed):
        env.problem(env.cycle, None, f"ERROR_STATUS {bit_names(bit)}"
                    + (f", may add {bit_names(allowed)}" if allowed else ""),
                    f"0x{errors:03x} ({bit_names(errors)})")

    # Enabled alone, the bit raises irq_o after the stimulus and holds it. The
    # irq_o record counts a cycle by the edge that starts it, so the event's
    # bit is set in cycle event - 1 and irq_o rises in event + 1.
    early = irq.high_cycles(enabled + IRQ_LAG, start if event is None else first)
    if early:
        env.problem(early[0], None, f"irq_o low before the {name} event with only its bit enabled",
                    f"high in {len(early)} cycles from {early[0]}")
    high = irq.high_cycles(start, seen)
    if not high or irq.levels.get(seen) != 1:
        env.problem(seen, None, f"irq_o high after the {name} event with only its bit enabled",
                    f"high in {len(high)} cycles, {irq.levels.get(seen)} at cycle {seen}")
    elif len(high) != seen - high[0] + 1:
        env.problem(seen, None, f"irq_o held high from cycle {high[0]}", f"high in {len(high)} cycles")
    rise = high[0] if high else None
    env.log.info(f"[{env.seed}] {name}: irq_o rose in cycle {rise}, event in cycles {first} "
                 f"to {shown}")
    if event is not None and exact and not (rise is not None and
                                            first + 1 <= rise <= shown + 1 + STATUS_LAG):
        env.problem(env.cycle, None, f"irq_o rising in cycles {first + 1} to "
                    f"{shown + 1 + STATUS_LAG}, after {name} in cycles {first - 1} to "
                    f"{shown - 1}", f"rose in cycle {rise}")

    # Each other enable on its own follows only its own bit
    for other in ERROR_NAMES:
        access = await write_at(env, REG_IRQ_ENABLE, ERROR[other])
        await env.wait_cycles(IRQ_LAG + SAMPLE_MARGIN)
        want = int(bool(errors & ERROR[other]))
        levels = [irq.levels.get(access + IRQ_LAG + step) for step in range(2)]
        if levels != [want, want]:
            env.problem(env.cycle, None, f"irq_o {want} with only {other} enabled after the {name} "
                        "event", f"{levels} in cycles {access + IRQ_LAG} and {access + IRQ_LAG + 1}")
    again = await env.read_register(REG_ERROR_STATUS)
    if again != errors:
        env.problem(env.cycle, None, f"ERROR_STATUS 0x{errors:03x} still, with no new event",
                    f"0x{again:03x}")

    # Writing ones clears the bits, and irq_o drops in the second cycle after the write
    await write_at(env, REG_IRQ_ENABLE, bit)
    access = await write_at(env, REG_ERROR_STATUS, errors)
    await env.wait_cycles(IRQ_LAG + SAMPLE_MARGIN)
    levels = [irq.levels.get(access + step) for step in range(IRQ_LAG + 2)]
    if levels != [1] * IRQ_LAG + [0, 0]:
        env.problem(env.cycle, None, f"irq_o 1 up to cycle {access + IRQ_LAG - 1} and 0 from "
                    f"{access + IRQ_LAG} after clearing {name}", f"{levels} from cycle {access}")
    cleared = await env.read_register(REG_ERROR_STATUS)
    if cleared:
        env.problem(env.cycle, None, f"ERROR_STATUS 0 after clearing {name}", f"0x{cleared:03x}")
    await write_at(env, REG_IRQ_ENABLE, 0)
    return errors, rise


def counter_problems(env, seen, base=None, override=None):
    """Compare counters with the model, the memory's record and the scoreboard, offset by base."""
    want = env.expected_counters()
    want.update(override or {})
    for name in COUNTERS:
        value = ((base or {}).get(name, 0) + want[name]) & COUNTER_MASK
        if seen[name] != value:
            env.problem(env.cycle, None, f"{name} {value}", f"{seen[name]}")


async def after_reset(env, loss=None):
    """Reset the block and check that ERROR_STATUS and IRQ_ENABLE read zero and irq_o is low."""
    env.traffic = None
    await env.reset()
    env.mode_writes_refused = 0
    env.flushes = 0
    env.allow_stall = False
    env.ready_run = 0
    await env.wait_cycles(4)
    if loss is not None:
        env.first_loss.pop(loss, None)
    for address, what in ((REG_ERROR_STATUS, "ERROR_STATUS"), (REG_IRQ_ENABLE, "IRQ_ENABLE")):
        value = await env.read_register(address)
        if value:
            env.problem(env.cycle, None, f"{what} 0 after reset", f"0x{value:03x}")
    if int(env.dut.irq.value):
        env.problem(env.cycle, None, "irq_o low after reset", "high")


async def light_run(env, cycles=1_000):
    """Short uniform traffic, drained, to show that the block runs normally."""
    traffic = Phases(Uniform(env.model.mode.queues, env.rng, rate_in=0.5, rate_out=0.5), 200,
                     cycles)
    await env.run(traffic, until=lambda: traffic.arrivals_done(env.cycle), timeout=cycles + 210)
    env.traffic = traffic
    await env.drain()


async def write_block(env, traffic, queue):
    """Store one block of a queue and wait until its write is acknowledged or dropped."""
    shim = env.shim
    writes = shim.write_count_total
    traffic.add_cells(env.cycle + 4, queue, env.model.mode.block)
    await wait_for(env, f"the write of queue {queue}",
                   lambda: shim.write_count_total > writes and shim.writes_completed
                   == shim.write_count_total and not shim.responses)
    await env.wait_cycles(200)


@cocotb.test()
async def status_irq_each_enable(dut):
    """Each ERROR_STATUS bit but 8 and 9 set by its own event, in mode 0: with only
    that bit enabled irq_o rises, with any other single bit enabled it stays low,
    and writing one clears the bit and drops irq_o. Bits 8 and 9 have their own
    tests. irq_o must rise in the second cycle after a refused MODE or FLUSH
    write and after the cycle in which a PAGE_LIMIT of zero applies, and after
    an R or B handshake at any time before the bit is read."""
    await irq_each_enable(dut, "status-irq-each-enable", exact=False)


@cocotb.test()
async def status_irq_each_enable_cycle(dut):
    """The events of status_irq_each_enable, with irq_o required to rise in the
    second to fourth cycle after the R or B handshake that sets bits 1, 2, 3 and 6,
    and after the cycle in which a read or write time-out shows (bits 4 and 5)."""
    await irq_each_enable(dut, "status-irq-each-enable-cycle", exact=True)


async def irq_each_enable(dut, name, exact):
    env = PbmEnv(dut, seed_name(name, "juniper"), mode=0, shim=ShimConfig())
    await env.start()
    irq = Irq(env)
    responses = Responses(env)
    shim = env.shim
    config = shim.config

    # A B in the quiet window after reset is late
    async def late_response():
        start = env.sim_cycle()
        shim.inject_b(foreign=False)
        await env.wait_cycles(20)
        if env.sim_cycle() - shim.checker.reset_release >= RESET_QUIET_CYCLES:
            raise TestFailure(f"[{env.seed}] the B left the quiet window after reset")
        return Responses.first(responses.writes, start, lambda ident, response: True)
    await sticky_event(env, irq, "LATE_RESPONSE", late_response, exact=exact)

    # A write takes effect at the end of its access cycle
    async def mode_refused():
        access = await write_at(env, REG_MODE, 3)
        env.mode_writes_refused += 1
        return access + 1
    await sticky_event(env, irq, "MODE_REFUSED", mode_refused)

    # A second flush start while the first runs
    async def flush_refused():
        await write_at(env, REG_FLUSH, FLUSH_START | FLUSHED_QUEUE)
        access = await write_at(env, REG_FLUSH, FLUSH_START | (FLUSHED_QUEUE + 1))
        while await env.read_register(REG_FLUSH) >> 31:
            await env.wait_cycles(8)
        env.flushes += 1
        flush = await env.read_register(REG_FLUSH)
        if flush != FLUSHED_QUEUE:
            env.problem(env.cycle, None, f"FLUSH {FLUSHED_QUEUE} after the refused start",
                        f"0x{flush:x}")
        return access + 1
    await sticky_event(env, irq, "FLUSH_REFUSED", flush_refused)

    # Bit 7 is set in the fifth cycle after the access cycle of an accepted PAGE_LIMIT write
    async def pages_exhausted():
        env.allow_stall = True
        access = await write_at(env, REG_PAGE_LIMIT, 0)
        await env.wait_cycles(LIMIT_LATENCY + 4)
        env.allow_stall = False
        env.ready_run = 0
        env.page_limit = 0
        shim.configure(env.model.mode, page_limit=0)
        await env.set_page_limit(PAGE_COUNT)
        return access + LIMIT_LATENCY + 1
    await sticky_event(env, irq, "PAGES_EXHAUSTED", pages_exhausted)

    async def contract_violation():
        start = env.sim_cycle()
        stray = shim.inject_b(foreign=True)
        await env.wait_cycles(20)
        return Responses.first(responses.writes, start, lambda ident, response: ident == stray)
    await sticky_event(env, irq, "CONTRACT_VIOLATION", contract_violation, exact=exact)

    # Blocks to DRAM from here on, one queue per event
    await env.write_register(REG_LAZY_THRESHOLD, 0)
    await env.write_register(REG_HIGH_WATERMARK, 0)
    traffic = Directed(rng=env.rng)
    env.traffic = traffic

    async def write_error():
        start = env.sim_cycle()
        config.write_error_rate = 1.0
        await write_block(env, traffic, BLOCK_QUEUES["write error"])
        config.write_error_rate = 0.0
        return Responses.first(responses.writes, start, lambda ident, response: response)
    await sticky_event(env, irq, "WRITE", write_error, exact=exact)

    async def read_error():
        queue = BLOCK_QUEUES["read error"]
        await write_block(env, traffic, queue)
        config.read_error_burst_rate = 1.0
        reads = shim.read_count_total
        traffic.add_requests(env.cycle + 4, queue, env.model.mode.block)
        await wait_for(env, "the read of the block", lambda: shim.read_count_total > reads)
        await env.wait_cycles(READ_LATENCY_MAX + 8)
        config.read_error_burst_rate = 0.0
        return Responses.first(responses.reads, 0, lambda ident, response: response)
    await sticky_event(env, irq, "READ", read_error, exact=exact)

    # The read that is dropped is the next AR on the ports
    async def read_timeout():
        queue = BLOCK_QUEUES["read time-out"]
        await write_block(env, traffic, queue)
        config.drop_burst_at = (shim.read_count_total + 1,)
        index = len(responses.read_addresses)
        traffic.add_requests(env.cycle + 4, queue, env.model.mode.block)
        await wait_for(env, "the dropped read", lambda: shim.counts["dropped_bursts"])
        await env.wait_cycles(READ_LATENCY_MAX + TIMEOUT_GRACE + 16)
        if len(responses.read_addresses) <= index:
            raise TestFailure(env.failure_text("the AR of the dropped read not seen"))
        return read_timeout_window(responses.read_addresses[index][0])
    await sticky_event(env, irq, "READ_TIMEOUT", read_timeout, exact=exact)

    # The last event, since no write is issued after a write time-out until reset
    async def write_timeout():
        index = shim.writes_completed + 1
        config.drop_b_at = (index,)
        await write_block(env, traffic, BLOCK_QUEUES["write time-out"])
        await env.wait_cycles(WRITE_RESPONSE_MAX + TIMEOUT_GRACE + 16)
        if not shim.counts["dropped_b"]:
            raise TestFailure(f"[{env.seed}] the write response was not held back")
        handshake = responses.write_handshake(index)
        if handshake is None:
            raise TestFailure(env.failure_text(f"the AW and W of write {index} not seen"))
        return write_timeout_cycle(handshake)
    await sticky_event(env, irq, "WRITE_TIMEOUT", write_timeout, exact=exact)

    traffic.draining = True
    await env.drain()
    await env.check_end()


@cocotb.test()
async def status_head_miss(dut):
    """ERROR_STATUS bit 8 and irq_o from a head miss, in mode 0. The memory drops
    the first 32 reads of a queue with 33 blocks in DRAM, so their IDs stay
    reserved and the last block is never read. Bit 4 is set by the time-outs
    first, and irq_o, with bit 8 alone enabled, stays low until the missed
    request leaves the delay line. The block is then reset, since the stalled
    egress waits for a read that cannot start."""
    await head_miss_case(dut, "status-head-miss", exact=False)


@cocotb.test()
async def status_head_miss_cycle(dut):
    """The head miss of status_head_miss, with irq_o required to rise in the
    cycles from the one after the missed request leaves the delay line to the
    fourth after its cell is due on m_axis."""
    await head_miss_case(dut, "status-head-miss-cycle", exact=True)


async def head_miss_case(dut, name, exact):
    env = PbmEnv(dut, seed_name(name, "juniper"), mode=0, shim=ShimConfig())
    await env.start()
    irq = Irq(env)
    shim = env.shim
    mode = env.model.mode
    await env.write_register(REG_LAZY_THRESHOLD, 0)
    await env.write_register(REG_HIGH_WATERMARK, 0)
    traffic = Directed(rng=env.rng)
    env.traffic = traffic
    cells = MISS_BLOCKS * mode.block
    traffic.add_cells(env.cycle + 4, MISS_QUEUE, cells)
    await wait_for(env, f"{MISS_BLOCKS} writes", lambda: shim.writes_completed >= MISS_BLOCKS
                   and not shim.responses)
    await env.wait_cycles(200)
    env.log.info(f"[{env.seed}] {cells} cells of queue {MISS_QUEUE} in {shim.writes_completed} "
                 "blocks in DRAM")

    async def head_miss():
        first = shim.read_count_total + 1
        shim.config.drop_burst_at = tuple(range(first, first + MISS_BLOCKS - 1))
        env.allow_stall = True
        traffic.add_requests(env.cycle + 4, MISS_QUEUE, cells)
        limit = env.cycle + mode.cell_delay + cells + EVENT_LIMIT
        while not await env.read_register(COUNTER_ADDRESS["HEAD_MISSES"]):
            if env.cycle > limit:
                raise TestFailure(env.failure_text(f"no head miss by cycle {limit}"))
            await env.wait_cycles(32)
        env.log.info(f"[{env.seed}] head miss by cycle {env.cycle}: {shim.counts['dropped_bursts']} "
                     f"reads dropped, {shim.read_count_total - first + 1} issued, "
                     f"{env.scoreboard.outputs} outputs, {env.scoreboard.poisoned_outputs} poisoned")

        # The missed request is the oldest output not sent, and the model gives its exit cycle
        missed = env.model.peek_expected()
        if missed is None or missed.exit_cycle is None:
            raise TestFailure(env.failure_text("no request waits after the head miss"))
        env.log.info(f"[{env.seed}] missed request {missed.index} of queue {missed.queue}, accepted "
                     f"in cycle {missed.cycle}, left the delay line in cycle {missed.exit_cycle}")
        return missed.exit_cycle, missed.exit_cycle + EGRESS_DELAY
    await sticky_event(env, irq, "HEAD_MISS", head_miss, allowed=ERROR["READ_TIMEOUT"],
                       exact=exact)
    misses = await env.read_register(COUNTER_ADDRESS["HEAD_MISSES"])
    if misses != 1:
        env.problem(env.cycle, MISS_QUEUE, "HEAD_MISSES 1, the egress stalled on the first miss",
                    f"{misses}")

    # Reset, then a short run must pass
    await after_reset(env, loss="HEAD_MISSES")
    shim.config.drop_burst_at = ()
    await light_run(env)
    await env.check_end()


@cocotb.test()
async def status_tail_overflow(dut):
    """ERROR_STATUS bit 9 and irq_o from tail overflow, in mode 0. With both
    writeback thresholds above the tail size nothing is written to DRAM and no
    request is made, so the tail fills with every page free, and the cells after
    the 4,096th drop as tail overflow. irq_o, with bit 9 alone enabled, stays
    low until the first of them is accepted. The stored cells then leave intact."""
    await tail_overflow_case(dut, "status-tail-overflow", exact=False)


@cocotb.test()
async def status_tail_overflow_cycle(dut):
    """The tail overflow of status_tail_overflow, with irq_o required to rise in
    the second to fourth cycle after the first dropped cell is accepted."""
    await tail_overflow_case(dut, "status-tail-overflow-cycle", exact=True)


async def tail_overflow_case(dut, name, exact):
    env = PbmEnv(dut, seed_name(name, "juniper"), mode=0, shim=ShimConfig())
    await env.start()
    irq = Irq(env)
    await env.write_register(REG_LAZY_THRESHOLD, THRESHOLD_MAX)
    await env.write_register(REG_HIGH_WATERMARK, THRESHOLD_MAX)
    traffic = Directed(rng=env.rng)
    env.traffic = traffic
    queues = env.model.mode.queues
    env.model.tail_room = SLOTS
    env.model.tail_full_cause = DROP_TAIL_OVERFLOW

    async def tail_overflow():
        begin = env.cycle + 10
        for index in range(SLOTS + OVERFLOW_EXTRA):
            traffic.arrivals[begin + index] = (index * 37) % queues
        await wait_for(env, "the cells", lambda: not traffic.arrivals, SLOTS + 2 * OVERFLOW_EXTRA)
        await env.wait_cycles(20)
        return begin + SLOTS
    await sticky_event(env, irq, "TAIL_OVERFLOW", tail_overflow, exact=exact)
    env.model.tail_room = None

    dropped = env.model.counts["drop_tail_overflow"]
    values = {name: await env.read_register(address) for name, address in
              (("DROP_TAIL_OVERFLOW", COUNTER_ADDRESS["DROP_TAIL_OVERFLOW"]),
               ("TAIL_OCCUPANCY", REG_TAIL_OCCUPANCY), ("TAIL_HIGH_WATER", REG_TAIL_HIGH_WATER))}
    env.log.info(f"[{env.seed}] {SLOTS + OVERFLOW_EXTRA} cells, {dropped} over the tail: "
                 + ", ".join(f"{name} {value}" for name, value in values.items()))
    for name, want in (("DROP_TAIL_OVERFLOW", OVERFLOW_EXTRA), ("TAIL_OCCUPANCY", SLOTS),
                       ("TAIL_HIGH_WATER", SLOTS)):
        if values[name] != want or (name == "DROP_TAIL_OVERFLOW" and dropped != want):
            env.problem(env.cycle, None, f"{name} {want}", f"{values[name]} (model {dropped})")

    # The stored cells leave intact, and every counter agrees
    traffic.draining = True
    await env.drain()
    await env.wait_cycles(20)
    counter_problems(env, await env.read_counters(),
                     override={"DROP_TAIL_OVERFLOW": env.model.counts["drop_tail_overflow"]})

    # Reset clears the high-water mark above the mode's tail bound, then a short run must pass
    await after_reset(env, loss="DROP_TAIL_OVERFLOW")
    await light_run(env)
    await env.check_end()


@cocotb.test()
async def status_high_water_across_mode_change(dut):
    """HEAD_HIGH_WATER and TAIL_HIGH_WATER keep their values across drained
    changes of MODE (0 to 2 and back) and a PAGE_LIMIT write, and a later run
    with fewer cells leaves them unchanged."""
    env = PbmEnv(dut, seed_name("status-high-water-mode-change", "juniper"), mode=0)
    await env.start()
    traffic = Phases(Uniform(MODES[0].queues, env.rng, rate_in=0.9, rate_out=0.9), 1_500, 1_500)
    await env.run(traffic, until=lambda: traffic.arrivals_done(env.cycle), timeout=3_010)
    env.traffic = traffic
    await env.drain()
    head = await env.read_register(REG_HEAD_HIGH_WATER)
    tail = await env.read_register(REG_TAIL_HIGH_WATER)
    env.log.info(f"[{env.seed}] mode 0 run: HEAD_HIGH_WATER {head}, TAIL_HIGH_WATER {tail}")
    few = MODES[2].block
    if head <= few or tail <= few:
        raise TestFailure(f"[{env.seed}] high-water marks above {few} after the mode 0 run, "
                          f"seen head {head}, tail {tail}; the case was not exercised")

    async def check(when):
        seen = (await env.read_register(REG_HEAD_HIGH_WATER),
                await env.read_register(REG_TAIL_HIGH_WATER))
        env.log.info(f"[{env.seed}] {when}: HEAD_HIGH_WATER {seen[0]}, TAIL_HIGH_WATER {seen[1]}")
        if seen != (head, tail):
            env.problem(env.cycle, None, f"HEAD_HIGH_WATER {head} and TAIL_HIGH_WATER {tail} {when}",
                        f"{seen[0]} and {seen[1]}")

    await env.set_mode(2)
    await check("after the change to mode 2")

    # One block of one queue in mode 2 stays below both marks
    script = Directed(rng=env.rng)
    env.traffic = script
    begin = env.cycle + 10
    script.add_cells(begin, 3, few)
    script.add_requests(begin + few + 10, 3, few)
    await env.drain()
    await check("after a mode 2 run of one block")
    await env.set_page_limit(PAGE_COUNT)
    await check("after a PAGE_LIMIT write")
    await env.set_mode(0)
    await check("after the change back to mode 0")
    await env.check_end()


@cocotb.test()
async def status_counters_wrap(dut):
    """Counters are 32 bits wide and wrap to zero, in mode 2. The specification
    gives no counter write, so as a test shortcut the counter flops are preset to
    0xFFFFFFFF through the hierarchy; the first event of each counter then wraps
    it to zero. Every counter is then compared with the model's count less one,
    or with the preset where the run has no such event. The three loss counters
    that the environment polls stay at zero. A read is dropped and another
    comes after its time-out, and the response of a late write is dropped, after
    which the cells leave from SRAM."""
    # Write responses well inside their bound, so that a B pushed between them stays on time
    config = ShimConfig(read_error_beat_rate=0.02, write_error_rate=0.05, drop_burst_at=(3,),
                        late_burst_at=(6,), write_latency=WRITE_RESPONSE_MAX // 2,
                        drop_b_at=(WRAP_DROPPED_WRITE,))
    env = PbmEnv(dut, seed_name("status-counters-wrap", "juniper"), mode=0, shim=config)
    await env.start()
    await env.set_mode(2)
    await env.write_register(REG_LAZY_THRESHOLD, 0)
    await env.write_register(REG_HIGH_WATERMARK, 0)
    try:
        flops = env.dut.u_pbm_top.u_regs.counters_q
    except AttributeError as error:
        raise TestFailure(f"[{env.seed}] counter flops not reachable: {error!r}")

    # Preset every counter but the watched ones, and read the presets back
    await env.wait_cycles(8)
    want = env.expected_counters()
    base = {}
    await RisingEdge(env.dut.clk)
    for index, name in enumerate(COUNTERS):
        if name not in WATCHED:
            flops[index].value = COUNTER_MASK
            base[name] = (COUNTER_MASK - want[name]) & COUNTER_MASK
    await env.wait_cycles(4)
    counter_problems(env, await env.read_counters(), base)
    env.log.info(f"[{env.seed}] {len(base)} counters preset to 0x{COUNTER_MASK:x}")

    # One cell and one request take the first two counters through zero
    script = Directed(rng=env.rng)
    env.traffic = script
    script.add_cells(env.cycle + 4, 1)
    script.add_requests(env.cycle + 10, 1)
    await env.wait_cycles(20)
    for name in ("CELLS_ACCEPTED", "REQUESTS_ACCEPTED"):
        value = await env.read_register(COUNTER_ADDRESS[name])
        env.log.info(f"[{env.seed}] {name} after one event: 0x{value:x}")
        if value:
            env.problem(env.cycle, None, f"{name} 0 after one event from 0x{COUNTER_MASK:x}",
                        f"0x{value:x}")

    # Traffic with every kind of event the run can make without a reset
    pattern = Phases(Uniform(16, env.rng, rate_in=0.5, rate_out=0.5), 1_500, 1_500)
    traffic = Directed(pattern, reserved=(EMPTY_QUEUE_MODE2, FLUSH_QUEUE_MODE2), rng=env.rng)
    pattern.start = env.cycle
    traffic.stop_cycle = env.cycle + 3_000
    env.traffic = traffic
    for step in range(3):
        cycle = env.cycle + 500 + 200 * step
        traffic.add_cells(cycle, INVALID_QUEUE_MODE2)
        traffic.add_requests(cycle + 1, INVALID_QUEUE_MODE2)
        traffic.add_requests(cycle + 2, EMPTY_QUEUE_MODE2)
    await env.wait_cycles(1_200)
    for _ in range(2):
        await write_at(env, REG_MODE, 3)
        env.mode_writes_refused += 1
        await env.flush_queue(FLUSH_QUEUE_MODE2, traffic)
        env.shim.inject_b(foreign=True)
        await env.wait_cycles(100)
    while not traffic.arrivals_done(env.cycle):
        await env.wait_cycles(100)
    traffic.draining = True
    await env.drain()
    await env.wait_cycles(20)

    seen = await env.read_counters()
    counter_problems(env, seen, base)
    wrapped = [name for name in base if env.expected_counters()[name]]
    env.log.info(f"[{env.seed}] wrapped through zero: {', '.join(wrapped)}")
    env.log.info(f"[{env.seed}] held at the preset: "
                 f"{', '.join(name for name in base if name not in wrapped)}")
    missing = [name for name in SCRIPTED_EVENTS if name not in wrapped]
    if missing:
        env.problem(env.cycle, None, "an event of every scripted kind", f"none for {missing}")
    await env.check_end(counters=False)


async def write_timeout_under_traffic(dut, name, mode, late=False):
    """One write response dropped, or sent after the write's time-out when late,
    while cells arrive and leave on 16 queues. The design times out that write
    at its own deadline, takes no new write from then on, gives every accepted
    AW its W beats, and matches every other B to its own write by ID. Each cell
    leaves poisoned exactly when its block was read back and it or an earlier
    block of its page failed. The late runs take the responses in any order
    across IDs."""
    order = "reorder" if late else "in order"
    env = PbmEnv(dut, seed_name(name, "juniper"), mode=0, shim=ShimConfig(write_order=order))
    await env.start()
    responses = Responses(env)
    if mode:
        await env.set_mode(mode)
    await env.write_register(REG_LAZY_THRESHOLD, 0)
    await env.write_register(REG_HIGH_WATERMARK, 0)
    shim = env.shim
    traffic = Phases(Uniform(16, env.rng, rate_in=0.5, rate_out=0.5), 1_500, 1_500)
    env.traffic = traffic
    traffic.start = env.cycle
    await env.wait_cycles(1_200)

    # Fault the next write, and find its handshake on the ports
    index = shim.writes_completed + 1
    if late:
        shim.config.late_b_at = (index,)
    else:
        shim.config.drop_b_at = (index,)
    await wait_for(env, "the faulted write response", lambda: shim.counts["dropped_b"])
    await env.wait_cycles(8)
    handshake = responses.write_handshake(index)
    if handshake is None:
        raise TestFailure(env.failure_text(f"the AW and W of write {index} not seen"))
    timeout = write_timeout_cycle(handshake)

    # WRITE_TIMEOUTS reads 1 from the third cycle after the time-out shows
    await env.wait_cycles(max(0, timeout + STATUS_LAG + 1 - env.sim_cycle()))
    counted = await env.read_register(COUNTER_ADDRESS["WRITE_TIMEOUTS"])
    env.log.info(f"[{env.seed}] write {index} (ID {responses.write_addresses[index - 1][1]}) "
                 f"handshake in cycle {handshake + 1}, time-out due in cycle {timeout}, "
                 f"WRITE_TIMEOUTS {counted} by cycle {env.sim_cycle()}")
    if counted != 1:
        env.problem(env.cycle, None, f"WRITE_TIMEOUTS 1 from cycle {timeout + STATUS_LAG + 1}",
                    f"{counted} in cycle {env.sim_cycle()}")
    while not traffic.arrivals_done(env.cycle):
        await env.wait_cycles(100)
    await env.drain()

    # Only writes taken before the time-out may still start
    last_taken = timeout + TAKEN_MARGIN
    later = sum(1 for cycle, _ in responses.write_addresses if cycle + 1 > last_taken)
    errors = await env.read_register(REG_ERROR_STATUS)
    env.log.info(f"[{env.seed}] {later} AW after cycle {last_taken}, "
                 f"{len(shim.write_addresses)} AW without their W beats, ERROR_STATUS "
                 f"0x{errors:03x} ({bit_names(errors)})")
    if later:
        env.problem(env.cycle, None, "no AW after the write time-out", f"{later} more")
    if shim.write_addresses:
        env.problem(env.cycle, None, "the W beats of every accepted AW",
                    f"{len(shim.write_addresses)} AW without them")
    want = ERROR["WRITE_TIMEOUT"] | (ERROR["LATE_RESPONSE"] if late else 0)
    if errors != want:
        env.problem(env.cycle, None, f"ERROR_STATUS 0x{want:03x} ({bit_names(want)})",
                    f"0x{errors:03x} ({bit_names(errors)})")
    response = responses.write_response(index)
    if late and (response is None or response <= handshake + WRITE_TIME_LIMIT):
        env.problem(env.cycle, None, f"the delayed B after cycle {timeout}",
                    f"B in cycle {response}")

    # Report the poison the memory record gives, which the scoreboard held each cell to
    poisoned = env.scoreboard.poisoned_outputs
    failed = sum(len(blocks) for blocks in shim.page_poison.failed.values())
    env.log.info(f"[{env.seed}] failed writes {failed}, poisoned outputs {poisoned}, late "
                 f"responses {shim.counts['late_b']}, contract violations {shim.counts['unknown_ids']}")
    await env.check_end()


@cocotb.test()
async def status_write_timeout_under_traffic(dut):
    """A write time-out under traffic in mode 2."""
    await write_timeout_under_traffic(dut, "status-write-timeout-traffic", 2)


@cocotb.test()
async def status_write_timeout_under_traffic_mode0(dut):
    """A write time-out under traffic in mode 0."""
    await write_timeout_under_traffic(dut, "status-write-timeout-traffic-mode0", 0)


@cocotb.test()
async def status_write_late_response_under_traffic(dut):
    """A write response sent 89 cycles after its write, under traffic in mode 2
    with responses in any order: one write time-out, exactly one late response
    and no contract violation."""
    await write_timeout_under_traffic(dut, "status-write-late-response", 2, late=True)


@cocotb.test()
async def status_write_late_response_under_traffic_mode0(dut):
    """The late write response of status_write_late_response_under_traffic, in mode 0."""
    await write_timeout_under_traffic(dut, "status-write-late-response-mode0", 0, late=True)


@cocotb.test()
async def status_write_deadline_edge(dut):
    """Single writes in mode 0 whose B comes 80 cycles after the later of their AW
    and last W handshakes are in time, and one whose B comes 81 cycles after
    times out and counts as a late response. The B at 80 is outside the memory
    contract's 64 cycles, which the design does not check."""
    env = PbmEnv(dut, seed_name("status-write-deadline-edge", "juniper"), mode=0,
                 shim=ShimConfig())
    await env.start()
    responses = Responses(env)
    shim = env.shim
    await env.write_register(REG_LAZY_THRESHOLD, 0)
    await env.write_register(REG_HIGH_WATERMARK, 0)
    traffic = Directed(rng=env.rng)
    env.traffic = traffic

    # Send each B at the chosen distance, and read the counters after it
    for step, (delay, timeouts, late) in enumerate(((WRITE_TIME_LIMIT, 0, 0),
                                                   (WRITE_TIME_LIMIT, 0, 0),
                                                   (WRITE_TIME_LIMIT + 1, 1, 1))):
        index = shim.writes_completed + 1
        shim.config.late_b_at = (index,)
        shim.config.late_b_delay = delay
        await write_block(env, traffic, 30 + step)
        handshake = responses.write_handshake(index)
        response = responses.write_response(index)
        seen = (await env.read_register(COUNTER_ADDRESS["WRITE_TIMEOUTS"]),
                await env.read_register(COUNTER_ADDRESS["LATE_RESPONSES"]),
                await env.read_register(COUNTER_ADDRESS["CONTRACT_VIOLATIONS"]))
        distance = None if handshake is None or response is None else response - handshake
        env.log.info(f"[{env.seed}] write {index}: B {distance} cycles after its handshake; "
                     f"WRITE_TIMEOUTS, LATE_RESPONSES, CONTRACT_VIOLATIONS {seen}")
        if distance != delay:
            env.problem(env.cycle, None, f"B {delay} cycles after the handshake", f"{distance}")
        if seen != (timeouts, late, 0):
            env.problem(env.cycle, None, f"WRITE_TIMEOUTS, LATE_RESPONSES, CONTRACT_VIOLATIONS "
                        f"{(timeouts, late, 0)} after a B at {delay} cycles", f"{seen}")

    # Cells of the timed-out block were read back or claimed, and every one must leave
    traffic.add_requests(env.cycle + 4, 30, env.model.mode.block)
    traffic.add_requests(env.cycle + 4 + env.model.mode.block, 31, env.model.mode.block)
    traffic.add_requests(env.cycle + 4 + 2 * env.model.mode.block, 32, env.model.mode.block)
    traffic.draining = True
    await env.drain()
    await env.check_end()


@cocotb.test()
async def status_stray_write_response(dut):
    """B transfers with an ID that no outstanding or timed-out write holds, sent
    while writes are outstanding under traffic in mode 0, and one B with the ID
    of a write before its last W beat. Each is counted in CONTRACT_VIOLATIONS,
    the first raises irq_o with bit 3 alone enabled in the second to fourth
    cycle after its handshake, no other ERROR_STATUS bit is set, and every cell
    leaves intact."""
    env = PbmEnv(dut, seed_name("status-stray-write-response", "juniper"), mode=0,
                 shim=ShimConfig(write_order="reorder"))
    await env.start()
    irq = Irq(env)
    responses = Responses(env)
    shim = env.shim
    await env.write_register(REG_LAZY_THRESHOLD, 0)
    await env.write_register(REG_HIGH_WATERMARK, 0)
    enabled = await write_at(env, REG_IRQ_ENABLE, ERROR["CONTRACT_VIOLATION"])
    traffic = Phases(Uniform(16, env.rng, rate_in=0.6, rate_out=0.6), 1_500, 3_000)
    env.traffic = traffic
    traffic.start = env.cycle

    # Send each stray B while a write is outstanding
    for _ in range(STRAY_RESPONSES):
        await env.wait_cycles(800)
        await wait_for(env, "an outstanding write", lambda: any(
            record.busy(env.sim_cycle() + 8) for record in shim.write_ids.values()))
        shim.config.unknown_b_at = (env.sim_cycle() + 2,)
        await wait_for(env, "the stray B", lambda: not shim.config.unknown_b_at)

    # A B with the ID of a write whose last W beat is still to come
    for _ in range(EARLY_TRIES):
        if shim.counts["early_b"]:
            break
        shim.config.early_b_at = (shim.write_count_total + 1,)
        await wait_for(env, "the early B", lambda: not shim.early_b
                       and shim.write_count_total >= shim.config.early_b_at[0])
    while not traffic.arrivals_done(env.cycle):
        await env.wait_cycles(100)
    await env.drain()

    # The first stray B on the ports, and irq_o around it
    strays = shim.stray_b
    env.log.info(f"[{env.seed}] stray B (cycle, ID, writes held): {strays}")
    if len(strays) != STRAY_RESPONSES or not all(held for _, _, held in strays):
        env.problem(env.cycle, None, f"{STRAY_RESPONSES} stray B, each while writes are "
                    "outstanding", f"{strays}")
    env.log.info(f"[{env.seed}] early B sent {shim.counts['early_b']}, not sent because the W "
                 f"beats were too far on {shim.counts['early_b_missed']}")
    if shim.counts["early_b"] != 1:
        env.problem(env.cycle, None, "1 B before its write's last W beat",
                    f"{shim.counts['early_b']}")
    first = None
    if strays:
        first = Responses.first(responses.writes, strays[0][0] - 4,
                                lambda ident, response: ident == strays[0][1])
    rise = irq.high_cycles(enabled + 2, env.sim_cycle() - 4)
    rise = rise[0] if rise else None
    env.log.info(f"[{env.seed}] first stray B in cycle {first}, irq_o rose in cycle {rise}")
    if first is None or rise is None or not first + 1 <= rise <= first + 1 + STATUS_LAG:
        env.problem(env.cycle, None, f"irq_o rising in cycles {first and first + 1} to "
                    f"{first and first + 1 + STATUS_LAG}", f"rose in cycle {rise}")
    errors = await env.read_register(REG_ERROR_STATUS)
    if errors != ERROR["CONTRACT_VIOLATION"]:
        env.problem(env.cycle, None, "ERROR_STATUS with bit 3 alone",
                    f"0x{errors:03x} ({bit_names(errors)})")
    env.log.info(f"[{env.seed}] write responses out of write order {shim.counts['reordered_b']}")
    await env.check_end()
