"""Low-latency mode: cells due at t + 136 while transfers and block reads follow their grants."""

import cocotb

from pbm_env import COUNTER_ADDRESS, REG_LAZY_THRESHOLD, PbmEnv, TestFailure, seed_name
from pbm_memory import ShimConfig
from pbm_model import MODES
from pbm_traffic import (LINE_RATE, PACED_SHARE, Band, FillDrain, HotSpot, Pacer, Paced,
                         PacedDrain, Pattern, Phases, Single, Uniform, pause_bursts)

MODE = 2
QUEUES = MODES[MODE].queues

# Reads 2 to 128 cycles, B 1 to 64 cycles, short AWREADY and WREADY stalls
RANDOM_MEMORY = ShimConfig(stall="random")
# Every read at 128 cycles, every B at 64 cycles, the longest acceptance stalls
SLOWEST_MEMORY = ShimConfig(read_latency="max", write_latency="max", stall="max")


async def start(dut, name, default_seed, shim, lazy=None):
    env = PbmEnv(dut, seed_name(name, default_seed), mode=0, shim=shim, progress_every=2_000)
    await env.start()
    await env.set_mode(MODE)
    if lazy is not None:
        await env.write_register(REG_LAZY_THRESHOLD, lazy)
        seen = await env.read_register(REG_LAZY_THRESHOLD)
        if seen != lazy:
            raise TestFailure(f"[{env.seed}] LAZY_THRESHOLD write of {lazy} reads back {seen}")
    env.log.info(f"[{env.seed}] mode {MODE}, traffic from cycle {env.cycle} (cycle "
                 f"{env.cycle - env.sim_started} after reset), LAZY_THRESHOLD "
                 f"{1024 if lazy is None else lazy}")
    return env


async def finish(env, since=None):
    """Drain, check every delay against t + 136, and run the common end checks."""
    await env.drain()
    delays = env.check_fixed_delay(required=True)
    env.log.info(f"[{env.seed}] request-to-cell delays{since or ''}: {delays}")
    shim = env.shim
    misses = await env.read_register(COUNTER_ADDRESS["HEAD_MISSES"])
    env.log.info(f"[{env.seed}] HEAD_MISSES {misses}, read bursts {shim.counts['read_bursts']}, "
                 f"write bursts {shim.counts['write_bursts']}, longest read "
                 f"{shim.read_latency_max} cycles")
    await env.check_end(drained=not env.aborted)


class FillThenUniform(FillDrain):
    """Round-robin arrivals for the fill, uniform ones after it; one queue drained at a time."""

    name = "fill round robin, then uniform"

    def __init__(self, queues, rng, fill_cells, **kwargs):
        super().__init__(queues, rng, **kwargs)
        self.fill_cells = fill_cells
        self.arrivals = 0

    def pick_arrival(self):
        self.arrivals += 1
        if self.arrivals <= self.fill_cells:
            return super().pick_arrival()
        return int(self.rng.random() * self.queues)


class OneQueueDrain(Pattern):
    """Requests for one queue only at the paced line rate, uniform arrivals at rate_in.

    Without rate_in the arrivals are paced at the line rate like the requests.
    """

    name = "one queue drained"

    def __init__(self, queues, rng, queue, rate_in=None):
        super().__init__(queues, rng, rate_in=LINE_RATE if rate_in is None else rate_in)
        self.queue = queue
        self.requests = Pacer(rng)
        self.arrivals = Pacer(rng) if rate_in is None else None

    def arrival(self, cycle):
        if self.arrivals is None:
            return super().arrival(cycle)
        if not self.arrivals.due(cycle):
            return None
        self.arrivals.taken()
        return self.pick_arrival()

    def departure(self, cycle, available):
        if available.count[self.queue] == 0 or not self.requests.due(cycle):
            return None
        self.requests.taken()
        return self.queue


@cocotb.test()
async def mode2_fill_then_drain(dut):
    """Mode 2: 2,500 cells round robin, then uniform arrivals while one queue at a time drains."""
    env = await start(dut, "mode2-fill-then-drain", "birch", RANDOM_MEMORY)
    fill_cells = 2_500
    fill = 2_560
    pattern = Paced(FillThenUniform(QUEUES, env.rng, fill_cells))
    traffic = Phases(pattern, fill, 8_000, drain=False)
    env.log.info(f"[{env.seed}] {fill_cells:,} cells round robin in {fill:,} cycles, then 8,000 "
                 "cycles of uniform arrivals and requests draining one queue at a time, both "
                 "paced at the line rate")
    await env.run(traffic, until=lambda: traffic.arrivals_done(env.cycle), timeout=12_000)
    env.traffic = PacedDrain(env.rng)
    await finish(env)


@cocotb.test()
async def mode2_threshold_lowered_hot_spot(dut):
    """Mode 2: backlog under half-rate TREADY, then a hot queue and LAZY_THRESHOLD written 0."""
    env = await start(dut, "mode2-threshold-lowered", "birch", RANDOM_MEMORY)
    backlog_cycles = 7_000
    env.set_tready(pause_bursts(env.rng, 0.5))
    env.traffic = Paced(Uniform(QUEUES, env.rng))
    env.log.info(f"[{env.seed}] {backlog_cycles} cycles of uniform traffic at the line rate with "
                 "TREADY high half the time")
    await env.wait_cycles(backlog_cycles)

    # Put 80% of the traffic on one queue with TREADY high
    env.set_tready(None)
    hot = HotSpot(QUEUES, env.rng, hot=1, share=0.8)
    env.traffic = Paced(hot)
    env.log.info(f"[{env.seed}] cycle {env.cycle}: backlog {env.available.backlog}, hot queue "
                 f"{hot.hot[0]} takes 80% of arrivals and requests")
    await env.wait_cycles(1_000)
    env.scoreboard.delay_counts = {}
    await env.wait_cycles(600)

    # Lower the threshold below the tail occupancy
    await env.write_register(REG_LAZY_THRESHOLD, 0)
    env.log.info(f"[{env.seed}] cycle {env.cycle}: LAZY_THRESHOLD written 0, backlog "
                 f"{env.available.backlog}")
    await env.wait_cycles(2_400)
    env.traffic = PacedDrain(env.rng)
    await finish(env, since=" from 1,000 cycles after TREADY stayed high")


async def one_queue_from_dram(dut, name, cells, rate_in=None):
    """Fill one queue with the given cells, mostly written to DRAM, then drain it at the line rate.

    Other queues' cells arrive during the drain in rate_in of the cycles at random, or paced at
    the line rate without it.
    """
    env = await start(dut, name, "birch", SLOWEST_MEMORY, lazy=0)
    queue = env.rng.randrange(QUEUES)
    fill = -(-cells * 1024 // 1000)
    traffic = Phases(Paced(Single(QUEUES, env.rng, queue=queue)), fill, 0, drain=False)
    traffic.start = env.cycle
    env.traffic = traffic
    await env.wait_cycles(fill)
    env.traffic = None
    await env.wait_cycles(300)
    arrivals = f"{rate_in:.0%}" if rate_in is not None else f"{PACED_SHARE:.1%}, paced"
    env.log.info(f"[{env.seed}] cycle {env.cycle}: queue {queue} holds "
                 f"{env.available.count[queue]} requestable cells, write bursts "
                 f"{env.shim.counts['write_bursts']}; draining it alone with arrivals at "
                 f"{arrivals}")

    drain = OneQueueDrain(QUEUES, env.rng, queue, rate_in=rate_in)
    env.traffic = drain
    limit = env.cycle + 3 * cells
    while env.available.count[queue] and not env.aborted:
        if env.cycle > limit:
            raise TestFailure(env.failure_text(f"queue {queue} not drained by cycle {limit}"))
        await env.wait_cycles(16)
    env.log.info(f"[{env.seed}] cycle {env.cycle}: queue {queue} drained, read bursts "
                 f"{env.shim.counts['read_bursts']}")
    env.traffic = PacedDrain(env.rng)
    if env.shim.counts["read_bursts"] < cells // (2 * MODES[MODE].block):
        env.problem(env.cycle, queue, "most of the queue read from DRAM",
                    f"{env.shim.counts['read_bursts']} read bursts")
    await finish(env)


@cocotb.test()
async def mode2_one_queue_from_dram(dut):
    """Mode 2: 1,170 cells of one queue mostly in DRAM, then that queue drained at the line rate."""
    await one_queue_from_dram(dut, "mode2-one-queue-from-dram", 1_170, 0.5)


@cocotb.test()
async def mode2_one_queue_from_dram_long_fill(dut):
    """Mode 2: 2,930 cells of one queue in DRAM, drained while half the cycles bring other cells."""
    await one_queue_from_dram(dut, "mode2-one-queue-long-fill", 2_930, 0.5)


@cocotb.test()
async def mode2_one_queue_from_dram_busy(dut):
    """Mode 2: 2,930 cells of one queue in DRAM, drained while 70% of cycles bring other cells."""
    await one_queue_from_dram(dut, "mode2-one-queue-busy", 2_930, 0.7)


@cocotb.test()
async def mode2_one_queue_from_dram_line_rate(dut):
    """Mode 2: 1,170 cells of one queue in DRAM, drained while other cells arrive at the line rate."""
    await one_queue_from_dram(dut, "mode2-one-queue-line-rate", 1_170)


@cocotb.test()
async def mode2_band_lazy_zero(dut):
    """Mode 2, LAZY_THRESHOLD 0: arrivals and requests at the line rate over queues 43 to 63."""
    env = await start(dut, "mode2-band-lazy-zero", "birch", RANDOM_MEMORY, lazy=0)
    run = 12_000
    traffic = Phases(Band(QUEUES, env.rng, 43, 63), 0, run, drain=False)
    env.log.info(f"[{env.seed}] {run:,} cycles of {traffic.pattern.name}, arrivals and requests "
                 "each in 97.7% of cycles at random")
    await env.run(traffic, until=lambda: traffic.arrivals_done(env.cycle), timeout=run + 10)
    env.traffic = PacedDrain(env.rng)
    await finish(env)
