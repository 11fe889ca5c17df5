"""Low-latency mode: full-rate buffering, the short fixed delay and the review cases."""

from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge

from pbm_env import COUNTER_ADDRESS, PbmEnv, TestFailure, run_case, seed_name
from pbm_memory import ShimConfig
from pbm_model import MODES, READ_LATENCY_MAX, WRITE_RESPONSE_MAX
from pbm_traffic import LINE_RATE, FillDrain, HotSpot, Pattern, Phases, Uniform

MODE = 2
DELAY_LIMIT = 140
RUN_CYCLES = 100_000

# Enough arrivals before the run to push every queue well into DRAM
DEEP_FILL = 8_000

MAX_LATENCY = ShimConfig(read_latency="max", write_latency="max")
AT_LIMITS = ShimConfig(read_latency="max", write_latency="max", stall="max")
LATEST_READS = ShimConfig(read_latency="max", stall="max")


def check_short_delay(env):
    """Every request-to-cell delay is one value, at most DELAY_LIMIT cycles."""
    delays = env.scoreboard.delay_counts
    env.log.info(f"[{env.seed}] request-to-cell delays: {dict(sorted(delays.items()))}")
    if not delays:
        env.scoreboard.fail("short delay", env.cycle, None, "some cells measured", "none",
                            force=True)
        return
    if len(delays) != 1 or max(delays) > DELAY_LIMIT:
        env.scoreboard.fail("short delay", env.cycle, None,
                            f"one delay of at most {DELAY_LIMIT} cycles",
                            f"{dict(sorted(delays.items())[:8])}", force=True)


def report_memory(env):
    shim = env.shim
    reads = shim.counts["read_bursts"]
    env.log.info(f"[{env.seed}] read bursts {reads}, write bursts "
                 f"{shim.counts['write_bursts']}, longest read {shim.read_latency_max} cycles, "
                 f"{shim.reads_at_limit} reads at {READ_LATENCY_MAX} "
                 f"({shim.reads_at_limit / max(reads, 1):.1%})")


class ReadIdWatch:
    """Times each read ID on the AR and R channels, and the read commands.

    The hold of an ID is the time from one ARVALID with that ID to the next,
    which is the rate the 32 IDs carry once every ID is in use. It splits
    into the memory's part, ARVALID to the last R beat, and the design's
    turnaround, the last R beat to the next ARVALID with the ID. Cycles
    without a free ID are counted from the first ARVALID, after the quiet
    time that follows reset. The spacing of accepted read commands and the
    cycles in which egress refuses an append show how fast reservations
    reach the memory port.
    """

    def __init__(self, env):
        self.env = env
        self.shown = {}
        self.last_beat = {}
        self.hold = Counter()
        self.memory = Counter()
        self.turnaround = Counter()
        self.no_free_id = 0
        self.no_free_run = 0
        self.longest_no_free_run = 0
        self.command_gap = Counter()
        self.last_command = None
        self.append_refused = 0
        self.top = None
        cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.env.dut
        edge = RisingEdge(dut.clk)
        try:
            top = dut.u_pbm_top
            signals = (top.u_mem_port.u_read_tracker.id_available, top.read_cmd_valid, top.read_cmd_ready,
                       top.append_valid, top.append_ready)
            self.top = top
        except AttributeError:
            self.env.problem(self.env.cycle, None, "the read command signals visible",
                             "not found")
            signals = None
        shown_prior = False
        while True:
            await edge
            cycle = self.env.cycle
            arvalid = int(dut.m_axi_arvalid.value)
            if arvalid and not shown_prior:
                self.show(cycle, int(dut.m_axi_arid.value))
            shown_prior = arvalid and not int(dut.m_axi_arready.value)
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and \
                    int(dut.m_axi_rlast.value):
                burst_id = int(dut.m_axi_rid.value)
                self.last_beat[burst_id] = cycle
                if burst_id in self.shown:
                    self.memory[cycle - self.shown[burst_id]] += 1
            if signals is None:
                continue
            free, command_valid, command_ready, append_valid, append_ready = signals
            if not self.shown or int(free.value):
                self.no_free_run = 0
            else:
                self.no_free_id += 1
                self.no_free_run += 1
                self.longest_no_free_run = max(self.longest_no_free_run, self.no_free_run)
            if int(command_valid.value) and int(command_ready.value):
                if self.last_command is not None:
                    self.command_gap[cycle - self.last_command] += 1
                self.last_command = cycle
            if int(append_valid.value) and not int(append_ready.value):
                self.append_refused += 1

    def show(self, cycle, burst_id):
        if burst_id in self.shown:
            self.hold[cycle - self.shown[burst_id]] += 1
        if burst_id in self.last_beat:
            self.turnaround[cycle - self.last_beat.pop(burst_id)] += 1
        self.shown[burst_id] = cycle

    @staticmethod
    def spread(counts, shown=6):
        if not counts:
            return "none"
        common = ", ".join(f"{value}: {number}" for value, number in sorted(counts.items())[:shown])
        return (f"min {min(counts)}, max {max(counts)}, {sum(counts.values())} samples "
                f"({common}{', ...' if len(counts) > shown else ''})")

    def report(self):
        env = self.env
        env.log.info(f"[{env.seed}] read ID hold, ARVALID to the next ARVALID with the same ID: "
                     f"{self.spread(self.hold)}")
        env.log.info(f"[{env.seed}] ARVALID to the last R beat: {self.spread(self.memory)}")
        env.log.info(f"[{env.seed}] last R beat to the next ARVALID with the same ID: "
                     f"{self.spread(self.turnaround)}")
        if self.top is None:
            return
        env.log.info(f"[{env.seed}] cycles without a free read ID after the first ARVALID: "
                     f"{self.no_free_id}, longest run {self.longest_no_free_run}")
        gaps = self.command_gap
        busy = {gap: count for gap, count in gaps.items() if gap <= 2 * MODES[MODE].block}
        mean = sum(gap * count for gap, count in busy.items()) / max(1, sum(busy.values()))
        env.log.info(f"[{env.seed}] cycles between read commands: {self.spread(gaps)}; mean "
                     f"{mean:.2f} over gaps of at most 2b; appends refused by egress in "
                     f"{self.append_refused} cycles")


def require_reads(env, least):
    reads = env.shim.counts["read_bursts"]
    if reads < least:
        raise TestFailure(f"[{env.seed}] only {reads} read bursts; the DRAM path was not exercised")


# Use case 1 in low-latency mode
async def full_rate(dut, name, pattern, shim=None):
    def before_end(env):
        check_short_delay(env)
        report_memory(env)

    await run_case(dut, seed_name(name, "aster"), MODE, pattern, RUN_CYCLES, shim=shim,
                   before_end=before_end)


@cocotb.test()
async def uc1_mode2_uniform(dut):
    """Mode 2, uniform arrivals and departures at 97.7% for 100,000 cycles."""
    await full_rate(dut, "uc1-mode2-uniform", Uniform)


@cocotb.test()
async def uc1_mode2_hot_spot(dut):
    """Mode 2, four hot queues take half of the traffic."""
    await full_rate(dut, "uc1-mode2-hot-spot", HotSpot)


@cocotb.test()
async def uc1_mode2_fill_drain(dut):
    """Mode 2, every queue filled, then drained one queue at a time."""
    await full_rate(dut, "uc1-mode2-fill-drain", FillDrain)


@cocotb.test()
async def uc1_mode2_uniform_max(dut):
    """Mode 2, uniform traffic, reads on the latest schedule and the longest acceptance stalls."""
    await full_rate(dut, "uc1-mode2-uniform-max", Uniform, LATEST_READS)


@cocotb.test()
async def uc1_mode2_hot_spot_max(dut):
    """Mode 2, four hot queues, reads on the latest schedule and the longest acceptance stalls."""
    await full_rate(dut, "uc1-mode2-hot-spot-max", HotSpot, LATEST_READS)


@cocotb.test()
async def uc1_mode2_fill_drain_max(dut):
    """Mode 2, fill then drain, reads on the latest schedule and the longest acceptance stalls."""
    await full_rate(dut, "uc1-mode2-fill-drain-max", FillDrain, LATEST_READS)


# Use case 2: every cell through DRAM at the longest read latency and the stall limit
async def short_delay(dut, name, pattern):
    watches = []

    async def setup(env):
        watches.append(ReadIdWatch(env))

    def before_end(env):
        check_short_delay(env)
        watches[0].report()

    try:
        env = await run_case(dut, seed_name(name, "birch"), MODE, pattern, 30_000,
                             fill=DEEP_FILL, shim=AT_LIMITS, setup=setup, before_end=before_end)
    finally:
        # Report the reads of a run stopped by its failures as well
        if watches:
            report_memory(watches[0].env)
    require_reads(env, 1_000)


@cocotb.test()
async def uc2_mode2_uniform(dut):
    """Mode 2, deep backlogs, reads at 128 cycles: every delay constant and within 140."""
    await short_delay(dut, "uc2-mode2-uniform", Uniform)


@cocotb.test()
async def uc2_mode2_hot_spot(dut):
    """Mode 2, deep backlogs, four hot queues, reads at 128 cycles."""
    await short_delay(dut, "uc2-mode2-hot-spot", HotSpot)


@cocotb.test()
async def uc2_mode2_fill_drain(dut):
    """Mode 2, deep backlogs drained one queue at a time, reads at 128 cycles."""
    await short_delay(dut, "uc2-mode2-fill-drain", FillDrain)


class HotAfterRoundRobin(Pattern):
    """Deep backlogs, a pause, one request per queue, then one queue at line rate.

    Queue 0 gets a backlog several times deeper than the others. After the
    fill the traffic pauses so that every head reaches its target. Then each
    queue is requested once, in consecutive cycles, and queue 0 is requested
    at line rate until it is empty. Arrivals stop with the fill.
    """

    name = "hot-after-round-robin"

    def __init__(self, queues, rng, fill, pause, hot_share=0.2, **kwargs):
        super().__init__(queues, rng, **kwargs)
        self.fill = fill
        self.pause = pause
        self.hot_share = hot_share
        self.start = None
        self.hot_start = None

    def elapsed(self, cycle):
        if self.start is None:
            self.start = cycle
        return cycle - self.start

    def arrival(self, cycle):
        if self.elapsed(cycle) >= self.fill or self.rng.random() >= self.rate_in:
            return None
        if self.rng.random() < self.hot_share:
            return 0
        return int(self.rng.random() * self.queues)

    def departure(self, cycle, available):
        offset = self.elapsed(cycle) - self.fill - self.pause
        if offset < 0:
            return None
        if offset < self.queues:
            return offset if available.count[offset] > 0 else None
        if available.count[0] > 0:
            if self.hot_start is None:
                self.hot_start = cycle
            return 0 if self.rng.random() < self.rate_out else None
        if available.ready and self.rng.random() < self.rate_out:
            return available.ready.choice(self.rng)
        return None

    def arrivals_done(self, cycle):
        return self.elapsed(cycle) >= self.fill + self.pause + self.queues


@cocotb.test()
async def dr15_hot_queue_mode2(dut):
    """DR-15: every head at target, one request per queue, then queue 0 drained at 97.7%."""
    env = PbmEnv(dut, seed_name("dr15-hot-after-round-robin", "cedar"), mode=0, shim=MAX_LATENCY)
    await env.start()
    await env.set_mode(MODE)
    pattern = HotAfterRoundRobin(MODES[MODE].queues, env.rng, fill=DEEP_FILL, pause=2_000)
    env.log.info(f"[{env.seed}] fill {DEEP_FILL} cycles with a fifth of the cells for queue 0, "
                 f"pause 2,000 cycles, one request per queue, then queue 0 at line rate")
    await env.run(pattern, until=lambda: pattern.arrivals_done(env.cycle), timeout=20_000)
    depth = env.available.count[0]
    env.log.info(f"[{env.seed}] queue 0 holds {depth} requestable cells when its run begins")
    await env.drain()
    check_short_delay(env)
    report_memory(env)
    require_reads(env, 500)
    if depth < 500:
        raise TestFailure(f"[{env.seed}] queue 0 held only {depth} cells; the case was not "
                          "exercised")
    await env.check_end()


@cocotb.test()
async def dr16_grants_at_max_latency_mode2(dut):
    """DR-16: deep backlogs, reads at 128 cycles, a grant every 4 cycles for thousands of cycles."""
    watches = []

    async def setup(env):
        watches.append(ReadIdWatch(env))

    def before_end(env):
        check_short_delay(env)
        report_memory(env)
        watches[0].report()

    env = await run_case(dut, seed_name("dr16-grants-at-max-latency", "cedar"), MODE, Uniform,
                         20_000, fill=DEEP_FILL, shim=MAX_LATENCY, setup=setup,
                         before_end=before_end)
    require_reads(env, 4_000)


@cocotb.test()
async def dr12_writes_at_max_latency_mode2(dut):
    """DR-12: arrivals only at 97.7%, the memory at its latency and stall limits, then both ways."""
    env = PbmEnv(dut, seed_name("dr12-writes-at-max-latency", "cedar"), mode=0, shim=AT_LIMITS)
    await env.start()
    await env.set_mode(MODE)
    fill = 16_000
    traffic = Phases(Uniform(MODES[MODE].queues, env.rng), fill, 10_000)
    env.log.info(f"[{env.seed}] arrivals only for {fill} cycles, write responses at "
                 f"{WRITE_RESPONSE_MAX} cycles and the longest acceptance stalls, then both "
                 "directions for 10,000 cycles")
    traffic.start = env.cycle
    env.traffic = traffic
    await env.wait_cycles(fill // 2)
    first_cycle, first_writes = env.cycle, env.shim.counts["write_bursts"]
    await env.wait_cycles(fill // 2)
    rate = (env.shim.counts["write_bursts"] - first_writes) / (env.cycle - first_cycle)
    needed = LINE_RATE / MODES[MODE].block
    env.log.info(f"[{env.seed}] write bursts per cycle over the second half of the fill: "
                 f"{rate:.4f} (arrivals need {needed:.4f})")
    if rate < 0.99 * needed:
        env.problem(env.cycle, None, f"at least {0.99 * needed:.4f} write bursts per cycle",
                    f"{rate:.4f}")
    await env.run(traffic, until=lambda: traffic.arrivals_done(env.cycle), timeout=fill + 20_000)
    env.traffic = traffic
    await env.drain()
    check_short_delay(env)
    report_memory(env)
    drops = await env.read_register(COUNTER_ADDRESS["DROP_BUFFER_FULL"])
    env.log.info(f"[{env.seed}] buffer-full drops {drops}")
    await env.check_end()
