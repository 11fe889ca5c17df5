"""Latency cover in the lookahead modes: cells visible within L of their decision."""

import cocotb

from pbm_env import COUNTER_ADDRESS, PbmEnv, seed_name
from pbm_memory import ShimConfig
from pbm_model import LATENCY_COVER, MODES, READ_LATENCY_MAX
from pbm_traffic import HotSpot, Paced, PacedDrain, Phases, Uniform

# Reads end 1 to 12 cycles after ARVALID, or as soon as the burst's beats allow
FAST_MEMORY = ShimConfig(read_latency=range(1, 13), write_latency=range(1, 5))
# Every read at 128 cycles unless the bursts seen need the R channel earlier, every B at
# 64 cycles, the longest acceptance stalls
SLOWEST_MEMORY = ShimConfig(read_latency=READ_LATENCY_MAX, read_reserve=False,
                            write_latency="max", stall="max")


async def start(dut, name, default_seed, mode, shim):
    env = PbmEnv(dut, seed_name(name, default_seed), mode=0, shim=shim, progress_every=2_000)
    await env.start()
    if mode:
        await env.set_mode(mode)
    env.log.info(f"[{env.seed}] mode {mode}, L {LATENCY_COVER}, D {MODES[mode].delay_entries}: "
                 f"traffic from cycle {env.cycle} (cycle {env.cycle - env.sim_started} after "
                 "reset)")
    return env


async def finish(env):
    """Drain at the paced line rate, check every delay and the common end checks."""
    await env.drain()
    delays = env.check_fixed_delay(required=True)
    env.log.info(f"[{env.seed}] request-to-cell delays: {delays}")
    misses = await env.read_register(COUNTER_ADDRESS["HEAD_MISSES"])
    env.log.info(f"[{env.seed}] HEAD_MISSES {misses}, read bursts "
                 f"{env.shim.counts['read_bursts']}, write bursts "
                 f"{env.shim.counts['write_bursts']}")
    await env.check_end(drained=not env.aborted)
    env.log.info(f"[{env.seed}] latency cover {env.latency_cover} (L {LATENCY_COVER})")


async def from_empty(dut, mode):
    env = await start(dut, f"cover-from-empty-mode{mode}", "ember", mode, FAST_MEMORY)
    run = 6_000
    traffic = Phases(Paced(Uniform(MODES[mode].queues, env.rng)), 0, run, drain=False)
    env.log.info(f"[{env.seed}] {run:,} cycles of uniform arrivals and requests, "
                 f"{traffic.pattern.name}, then the drain")
    await env.run(traffic, until=lambda: traffic.arrivals_done(env.cycle), timeout=run + 10)
    env.traffic = PacedDrain(env.rng)
    await finish(env)


@cocotb.test()
async def cover_from_empty_mode0(dut):
    """Mode 0 from an empty buffer: uniform traffic at the line rate, fast memory."""
    await from_empty(dut, 0)


@cocotb.test()
async def cover_from_empty_mode1(dut):
    """Mode 1 from an empty buffer: uniform traffic at the line rate, fast memory."""
    await from_empty(dut, 1)


@cocotb.test()
async def cover_block_path_mode1(dut):
    """Mode 1, slowest memory: a hot queue deep in DRAM, then traffic at half the line rate."""
    mode = 1
    env = await start(dut, "cover-block-path-mode1", "ember", mode, SLOWEST_MEMORY)
    fill = 16_000
    run = 6_000
    hot = HotSpot(MODES[mode].queues, env.rng, hot=1, share=0.5, rate_in=0.5, rate_out=0.5)
    traffic = Phases(hot, fill, run, drain=False)
    env.log.info(f"[{env.seed}] {fill:,} cycles of arrivals at 50%, half for queue {hot.hot[0]}, "
                 f"then {run:,} cycles of arrivals and requests at 50%")
    await env.run(traffic, until=lambda: traffic.arrivals_done(env.cycle), timeout=fill + run + 10)
    env.log.info(f"[{env.seed}] cycle {env.cycle}: backlog {env.available.backlog}, draining at "
                 "the line rate")
    env.traffic = PacedDrain(env.rng)
    await finish(env)
