"""Top-level cases for the design-review findings."""

import cocotb

from pbm_env import (REG_HEAD_OCCUPANCY, REG_HIGH_WATERMARK, REG_LAZY_THRESHOLD, PbmEnv,
                     fill_cycles, run_case, seed_name)
from pbm_memory import ShimConfig
from pbm_model import MODES
from pbm_traffic import Alternating, Directed, FillDrain, Pattern, Single, Uniform

PAUSE_START = 20_000
PAUSE_CYCLES = 5_000


def pause_window(start, length):
    """TREADY high, then low for length cycles, then high again."""
    def make(env):
        def pattern():
            for _ in range(start):
                yield True
            for _ in range(length):
                yield False
            while True:
                yield True
        return pattern()
    return make


async def watch_pause(env, start, length, samples):
    """Read HEAD_OCCUPANCY inside the pause, after in-flight reads have landed."""
    await env.wait_cycles(start + 400)
    samples.append(await env.read_register(REG_HEAD_OCCUPANCY))
    await env.wait_cycles(length - 500)
    samples.append(await env.read_register(REG_HEAD_OCCUPANCY))


async def tready_pause(dut, name, mode, default_seed):
    samples = []
    start = fill_cycles(MODES[mode]) + PAUSE_START

    async def setup(env):
        cocotb.start_soon(watch_pause(env, start, PAUSE_CYCLES, samples))

    def growth(env):
        env.log.info(f"[{env.seed}] head occupancy in the pause: {samples}")
        if len(samples) != 2:
            env.problem(env.cycle, None, "two head occupancy samples in the pause", f"{samples}")
        elif samples[1] > samples[0]:
            env.problem(env.cycle, None, f"no head growth in the pause from {samples[0]}",
                        f"{samples[1]}")

    await run_case(dut, seed_name(name, default_seed), mode, Uniform, 40_000,
                   tready=pause_window(start, PAUSE_CYCLES), fixed_delay=False, setup=setup,
                   before_end=growth)


@cocotb.test()
async def dr1_tready_pause_mode0(dut):
    """DR-1: TREADY low for 5,000 cycles in mid-traffic, mode 0."""
    await tready_pause(dut, "dr1-tready-pause-mode0", 0, "beech")


@cocotb.test()
async def dr1_tready_pause_mode1(dut):
    """DR-1: TREADY low for 5,000 cycles in mid-traffic, mode 1."""
    await tready_pause(dut, "dr1-tready-pause-mode1", 1, "beech")


@cocotb.test()
async def dr2_read_transfer_phases_mode0(dut):
    """DR-2: 16 read grants then 16 transfer grants, memory at maximum latency, mode 0."""
    await run_case(dut, seed_name("dr2-phases-mode0", "cedar"), 0,
                   lambda queues, rng: Alternating(queues, rng, period=16 * MODES[0].block), 30_000,
                   fill=int(4 * MODES[0].block * MODES[0].queues / 2 / 0.977),
                   shim=ShimConfig(read_latency="max", write_latency="max"))


@cocotb.test()
async def dr2_read_transfer_phases_mode1(dut):
    """DR-2: alternating read-heavy and transfer-heavy phases at maximum latency, mode 1."""
    await run_case(dut, seed_name("dr2-phases-mode1", "cedar"), 1,
                   lambda queues, rng: Alternating(queues, rng, period=16 * MODES[1].block), 30_000,
                   fill=int(4 * MODES[1].block * MODES[1].queues / 2 / 0.977),
                   shim=ShimConfig(read_latency="max", write_latency="max"))


async def eager_writeback(env):
    await env.write_register(REG_LAZY_THRESHOLD, 0)
    await env.write_register(REG_HIGH_WATERMARK, 0)


async def bresp_during_transfer(dut, name, latency, default_seed, rate=None):
    def pattern(queues, rng):
        if rate is None:
            return Single(queues, rng, queue=5)
        return Single(queues, rng, queue=5, rate_in=rate, rate_out=rate)

    env = await run_case(dut, seed_name(name, default_seed), 0, pattern, 30_000, fill=200,
                         shim=ShimConfig(read_latency="random", write_latency=latency),
                         setup=eager_writeback)
    claimed = env.shim.claimed_blocks()
    env.log.info(f"[{env.seed}] blocks written {env.shim.counts['write_bursts']}, "
                 f"taken by transfers before or without a read {claimed}")
    if claimed == 0:
        raise AssertionError(f"[{env.seed}] no written block was taken by a transfer; "
                             "the case was not exercised")


@cocotb.test()
async def dr3_bresp_sweep_light_load(dut):
    """DR-3: write-response sweep on one queue at 30% load, where grants follow writes closely."""
    await bresp_during_transfer(dut, "dr3-bresp-light", "sweep", "dogwood", rate=0.3)


async def fill_drain_at_limits(dut, name, mode, default_seed):
    env = await run_case(dut, seed_name(name, default_seed), mode, FillDrain, 60_000,
                         shim=ShimConfig(read_latency="max", write_latency="max", stall="max"))
    beats = env.shim.counts["write_beats"]
    env.log.info(f"[{env.seed}] W beats {beats} over {env.cycle} cycles "
                 f"({beats / max(env.cycle, 1):.3f} per cycle)")


@cocotb.test()
async def dr10_fill_drain_limits_mode0(dut):
    """DR-10/DR-12: fill-then-drain with the memory at its latency and stall limits, mode 0."""
    await fill_drain_at_limits(dut, "dr10-fill-drain-mode0", 0, "elm")


@cocotb.test()
async def dr10_fill_drain_limits_mode1(dut):
    """DR-10/DR-12: fill-then-drain with the memory at its latency and stall limits, mode 1."""
    await fill_drain_at_limits(dut, "dr10-fill-drain-mode1", 1, "elm")


@cocotb.test()
async def dr14_flush_deep_backlog(dut):
    """DR-14: 3,000 requests of queue 7, one of each of 300 other queues, one more of queue 7, then a flush of queue 7."""
    await flush_deep_backlog(dut, "dr14-flush-deep-backlog", 0)


@cocotb.test()
async def dr14_flush_deep_backlog_mode1(dut):
    """DR-14 in mode 1: 3,000 requests of queue 7 among one of each of 248 other queues, then a flush of queue 7."""
    await flush_deep_backlog(dut, "dr14-flush-deep-backlog-mode1", 1)


async def flush_deep_backlog(dut, name, mode):
    env = PbmEnv(dut, seed_name(name, "fennel"), mode=0)
    await env.start()
    if mode:
        await env.set_mode(mode)
    deep, others, requests = 7, list(range(8, min(308, MODES[mode].queues))), 3_000
    traffic = Directed(rng=env.rng)
    env.traffic = traffic
    cycle = traffic.add_cells(env.cycle + 10, deep, requests + 1)
    for queue in others:
        cycle = traffic.add_cells(cycle, queue)
    cycle = traffic.add_requests(cycle + 10, deep, requests)
    for queue in others:
        cycle = traffic.add_requests(cycle, queue)
    cycle = traffic.add_requests(cycle, deep)
    while env.cycle < cycle + 2:
        await env.wait_cycles(10)
    pending = sum(1 for entry in env.model.in_line if entry.queue == deep)
    head = await env.read_register(REG_HEAD_OCCUPANCY)
    env.log.info(f"[{env.seed}] {pending} requests of queue {deep} in the delay line, head occupancy "
                 f"{head}; flushing queue {deep}")
    write_cycle, ended = await env.flush_queue(deep, traffic,
                                               timeout=2 * MODES[mode].cell_delay + 2 * requests)
    env.log.info(f"[{env.seed}] flush written in cycle {write_cycle}, seen ended by cycle {ended}")
    await env.drain()
    await env.check_end()


class Prefill(Pattern):
    """Round-robin arrivals giving every queue the same count, then uniform traffic."""

    name = "prefill"

    def __init__(self, queues, rng, per_queue, **kwargs):
        super().__init__(queues, rng, **kwargs)
        self.left = per_queue * queues
        self.next_queue = 0

    def pick_arrival(self):
        if not self.left:
            return super().pick_arrival()
        self.left -= 1
        queue = self.next_queue
        self.next_queue = (queue + 1) % self.queues
        return queue


@cocotb.test()
async def dr17_write_stalls_full_tail_mode1(dut):
    """DR-17: mode 1, 15 tail cells in each of 256 queues, WREADY and AWREADY held low 16 cycles in every window."""
    mode = MODES[1]
    per_queue = mode.block - 1
    fill = int(per_queue * mode.queues / 0.977) + 100
    env = await run_case(dut, seed_name("dr17-write-stalls-mode1", "fennel"), 1,
                         lambda queues, rng: Prefill(queues, rng, per_queue), 12_000, fill=fill,
                         shim=ShimConfig(read_latency="random", write_latency="max", stall="max"))
    env.log.info(f"[{env.seed}] TAIL_HIGH_WATER {env.tail_high} against the bound {mode.tail_bound}")
