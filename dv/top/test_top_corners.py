"""Top-level corner cases, random memory timing, backpressure and reset."""

import cocotb

from pbm_env import (REG_HIGH_WATERMARK, REG_LAZY_THRESHOLD, REG_MODE, PbmEnv, TestFailure,
                     run_case, seed_name)
from pbm_memory import ShimConfig
from pbm_model import MODES
from pbm_traffic import Pattern, Phases, Scripted, Single, Uniform, pause_bursts


@cocotb.test()
async def corner_out_of_order_reads_one_queue(dut):
    """Consecutive blocks of one queue come back from DRAM in reverse order."""
    env = await run_case(dut, seed_name("corner-reorder-one-queue", "fir"), 0,
                         lambda queues, rng: Single(queues, rng, queue=17), 20_000, fill=4_000,
                         shim=ShimConfig(read_latency="alternate", write_latency="random"))
    reordered = env.shim.counts["reordered_bursts"]
    env.log.info(f"[{env.seed}] read bursts finished out of issue order: {reordered}")
    if reordered == 0:
        raise TestFailure(f"[{env.seed}] no read burst came back out of order")


@cocotb.test()
async def corner_egress_ready_drop_during_refill(dut):
    """One queue drained at line rate while TREADY drops for short runs."""
    await run_case(dut, seed_name("corner-ready-drop-refill", "fir"), 0,
                   lambda queues, rng: Single(queues, rng, queue=3), 20_000, fill=4_000,
                   shim=ShimConfig(read_latency="max"),
                   tready=lambda env: pause_bursts(env.rng, 0.1, mean_run=3), fixed_delay=False)


def boundary_script(queues, spacing=12):
    """Cells and requests that meet a queue's requestable boundary exactly.

    Per queue: a request in the cycle of its cell and two cycles later (both
    refused as empty), one three cycles later (real), and one in the next
    cycle after the last cell was claimed (refused as empty). Every other
    queue also gets a second cell so that back-to-back requests are both real.
    """
    arrivals = {}
    departures = {}
    for queue in range(queues):
        base = 10 + spacing * queue
        arrivals[base] = queue
        departures[base] = queue
        departures[base + 2] = queue
        departures[base + 3] = queue
        departures[base + 4] = queue
        if queue % 2:
            arrivals[base + 1] = queue
            departures[base + 5] = queue
    return Scripted(arrivals, departures)


async def requestable_boundary(dut, name, mode):
    env = PbmEnv(dut, seed_name(name, "ginkgo"), mode=0)
    await env.start()
    if mode:
        await env.set_mode(mode)
    script = boundary_script(min(MODES[mode].queues, 64))
    await env.run(script, until=lambda: script.arrivals_done(env.cycle), timeout=script.end + 10)
    env.traffic = script
    await env.drain()
    counts = env.model.counts
    env.log.info(f"[{env.seed}] real {counts['requests_real']}, refused empty {counts['refused_empty']}")
    await env.check_end()


@cocotb.test()
async def corner_requestable_boundary_mode0(dut):
    """Requests at, before and just after a queue's requestable boundary, mode 0."""
    await requestable_boundary(dut, "corner-boundary-mode0", 0)


@cocotb.test()
async def corner_requestable_boundary_mode2(dut):
    """Requests at, before and just after a queue's requestable boundary, mode 2."""
    await requestable_boundary(dut, "corner-boundary-mode2", 2)


class FirstWrite(Pattern):
    """One queue at a time: light traffic served by transfers, then a burst that forces writeback."""

    name = "first-write"

    def __init__(self, queues, rng, light=300, burst=96, **kwargs):
        super().__init__(queues, rng, **kwargs)
        self.light = light
        self.burst = burst
        self.start = None

    def current(self, cycle):
        if self.start is None:
            self.start = cycle
        epoch, offset = divmod(cycle - self.start, self.light + self.burst)
        return (7 * epoch + 1) % self.queues, offset < self.light

    def arrival(self, cycle):
        queue, light = self.current(cycle)
        if light and self.rng.random() >= 0.5:
            return None
        return queue

    def departure(self, cycle, available):
        queue, light = self.current(cycle)
        if not light and self.rng.random() >= 0.5:
            return None
        return queue if available.count[queue] > 0 else None


@cocotb.test()
async def corner_first_dram_write_during_transfer(dut):
    """A queue served by tail-to-head transfers gets its first DRAM write."""
    async def low_thresholds(env):
        await env.write_register(REG_LAZY_THRESHOLD, 16)
        await env.write_register(REG_HIGH_WATERMARK, 16)

    env = await run_case(dut, seed_name("corner-first-write", "hawthorn"), 0, FirstWrite, 20_000,
                         fill=0, setup=low_thresholds)
    env.log.info(f"[{env.seed}] write bursts {env.shim.counts['write_bursts']}, "
                 f"blocks taken without a read {env.shim.claimed_blocks()}")
    if env.shim.counts["write_bursts"] == 0:
        raise TestFailure(f"[{env.seed}] no DRAM write happened; the case was not exercised")


async def random_memory(dut, name, mode, default_seed):
    await run_case(dut, seed_name(name, default_seed), mode, Uniform, 30_000,
                   shim=ShimConfig(read_latency="random", write_latency="random", interleave=True,
                                   stall="random"),
                   tready=lambda env: pause_bursts(env.rng, 0.05), fixed_delay=False)


@cocotb.test()
async def random_memory_mode0(dut):
    """Random read and write latency, reordering, interleaving and stalls, mode 0."""
    await random_memory(dut, "random-memory-mode0", 0, "ivy")


@cocotb.test()
async def random_memory_mode1(dut):
    """Random read and write latency, reordering, interleaving and stalls, mode 1."""
    await random_memory(dut, "random-memory-mode1", 1, "ivy")


@cocotb.test()
async def random_memory_mode2(dut):
    """Random read and write latency, reordering, interleaving and stalls, mode 2."""
    await random_memory(dut, "random-memory-mode2", 2, "ivy")


async def backpressure(dut, name, mode, default_seed):
    await run_case(dut, seed_name(name, default_seed), mode, Uniform, 30_000,
                   tready=lambda env: pause_bursts(env.rng, 0.3, mean_run=12), fixed_delay=False)


@cocotb.test()
async def backpressure_mode0(dut):
    """Output TREADY low in random runs for 30% of cycles, mode 0."""
    await backpressure(dut, "backpressure-mode0", 0, "juniper")


@cocotb.test()
async def backpressure_mode1(dut):
    """Output TREADY low in random runs for 30% of cycles, mode 1."""
    await backpressure(dut, "backpressure-mode1", 1, "juniper")


@cocotb.test()
async def backpressure_mode2(dut):
    """Output TREADY low in random runs for 30% of cycles, mode 2."""
    await backpressure(dut, "backpressure-mode2", 2, "juniper")


REG_ID = 0x000
ID_VALUE = 0x5042_4D01


async def reset_in_traffic(dut, name, mode, shim=None):
    env = PbmEnv(dut, seed_name(name, "kauri"), mode=0, shim=shim)
    await env.start()
    if mode:
        await env.set_mode(mode)
    before = Phases(Uniform(MODES[mode].queues, env.rng), 3_000, 12_000)
    env.traffic = before
    before.start = env.cycle
    await env.wait_cycles(10_000)
    # Read MODE after a run in another mode, otherwise the identifier
    register, want = (REG_MODE, 0) if mode else (REG_ID, ID_VALUE)
    first, flags, value, waits = await env.reset_with_access(register=register)
    env.log.info(f"[{env.seed}] reset released, first cycle {first}: flags 0x{flags or 0:02x}, "
                 f"register 0x{register:03x} read {value} after {waits} wait cycles")
    if flags is None or flags & 0x36 != 0x36:
        env.problem(first, None, "s_axis_tready, deq_ready, RREADY and BREADY high in the first "
                    "cycle after reset", f"flags 0x{flags or 0:02x} (bit 1 TREADY, 2 deq_ready, "
                    "4 RREADY, 5 BREADY)")
    if value != want or waits > 0:
        env.problem(first, None, f"register 0x{register:03x} reads its reset value 0x{want:x} "
                    "with no wait state", f"value {value}, {waits} wait cycles")
    after = Phases(Uniform(MODES[0].queues, env.rng), 2_000, 10_000)
    await env.run(after, until=lambda: after.arrivals_done(env.cycle), timeout=20_000)
    env.traffic = after
    await env.drain()
    await env.check_end()
    return env


@cocotb.test()
async def reset_mid_traffic_mode0(dut):
    """Reset in mid-traffic, then a cell, a request and an APB read in the first cycle."""
    await reset_in_traffic(dut, "reset-mid-traffic-mode0", 0)


@cocotb.test()
async def reset_mid_traffic_mode2(dut):
    """Reset in mode 2 in mid-traffic; the mode returns to 0 and the ports accept at once."""
    await reset_in_traffic(dut, "reset-mid-traffic-mode2", 2)


@cocotb.test()
async def reset_replayed_responses(dut):
    """The memory is not reset and replays its responses in the first cycles after reset."""
    env = await reset_in_traffic(dut, "reset-replayed-responses", 0,
                                 shim=ShimConfig(read_latency="max", write_latency="max",
                                                 replay_after_reset=True))
    env.log.info(f"[{env.seed}] replayed: {env.shim.summary()}")


async def initial_state(dut, mode):
    await run_case(dut, seed_name(f"random-initial-state-mode{mode}", "linden"), mode, Uniform,
                   8_000, fill=1_000, tready=lambda env: pause_bursts(env.rng, 0.05),
                   fixed_delay=False)


@cocotb.test()
async def random_initial_state_mode0(dut):
    """Short mode 0 run; the runner starts each seed from its own random initial state."""
    await initial_state(dut, 0)


@cocotb.test()
async def random_initial_state_mode1(dut):
    """Short mode 1 run; the runner starts each seed from its own random initial state."""
    await initial_state(dut, 1)


@cocotb.test()
async def random_initial_state_mode2(dut):
    """Short mode 2 run; the runner starts each seed from its own random initial state."""
    await initial_state(dut, 2)
