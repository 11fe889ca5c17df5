"""Latency cover in the lookahead modes: cells visible within L of their decision."""

import cocotb

from pbm_env import COUNTER_ADDRESS, REG_LAZY_THRESHOLD, PbmEnv, TestFailure, seed_name
from pbm_memory import ShimConfig
from pbm_model import LATENCY_COVER, MODES, READ_LATENCY_MAX, WRITE_RESPONSE_MAX
from pbm_traffic import HotSpot, Paced, PacedDrain, Phases, Uniform

# Reads end 1 to 12 cycles after ARVALID, or as soon as the burst's beats allow
FAST_MEMORY = ShimConfig(read_latency=range(1, 13), write_latency=range(1, 5))
# Every read at 128 cycles unless the bursts seen need the R channel earlier, every B at
# 64 cycles, the longest acceptance stalls
SLOWEST_MEMORY = ShimConfig(read_latency=READ_LATENCY_MAX, read_reserve=False,
                            write_latency="max", stall="max")
# Reads 2 to 128 cycles from ARVALID with a fifth at 128, beats of different IDs interleaved,
# B 1 to 64 cycles, AWREADY, WREADY and ARREADY each low in about 1% of cycles
RANDOM_MEMORY = ShimConfig(read_latency=range(2, READ_LATENCY_MAX + 1), read_at_limit=0.2,
                           read_reserve=False, write_latency=range(1, WRITE_RESPONSE_MAX + 1),
                           interleave=True, stall="frequent", ar_stall="frequent")


async def start(dut, name, default_seed, mode, shim, lazy=None):
    env = PbmEnv(dut, seed_name(name, default_seed), mode=0, shim=shim, progress_every=2_000)
    await env.start()
    if mode:
        await env.set_mode(mode)
    if lazy is not None:
        await env.write_register(REG_LAZY_THRESHOLD, lazy)
        seen = await env.read_register(REG_LAZY_THRESHOLD)
        if seen != lazy:
            raise TestFailure(f"[{env.seed}] LAZY_THRESHOLD write of {lazy} reads back {seen}")
    env.log.info(f"[{env.seed}] mode {mode}, L {LATENCY_COVER}, D {MODES[mode].delay_entries}: "
                 f"traffic from cycle {env.cycle} (cycle {env.cycle - env.sim_started} after "
                 "reset)" + ("" if lazy is None else f", LAZY_THRESHOLD {lazy}"))
    return env


async def finish(env, fixed_delay=True):
    """Drain at the paced line rate, check every delay and the common end checks."""
    await env.drain()
    if fixed_delay:
        delays = env.check_fixed_delay(required=True)
        env.log.info(f"[{env.seed}] request-to-cell delays: {delays}")
    else:
        env.log.info(f"[{env.seed}] {env.scoreboard.delay_summary()}, output cycles checked "
                     "against the model's advance cycles")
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


def output_pause(rng):
    """TREADY high at random in 60% of cycles, then in a half, a third and none, then always."""
    for _ in range(5_068):
        yield rng.random() < 0.6
    for index in range(600):
        yield index % 2 == 0
    for index in range(600):
        yield index % 3 == 0
    for _ in range(500):
        yield False
    while True:
        yield True


@cocotb.test()
async def cover_output_pause_mode1(dut):
    """Mode 1, random memory: arrivals go on through an output pause, LAZY_THRESHOLD 0."""
    mode = 1
    env = await start(dut, "cover-output-pause-mode1", "hazel", mode, RANDOM_MEMORY, lazy=0)
    fill = 3_000
    paused = 5_068 + 600 + 600 + 500
    run = paused + 3_000
    traffic = Phases(Paced(Uniform(MODES[mode].queues, env.rng)), fill, run, drain=False)
    traffic.start = env.cycle
    env.traffic = traffic
    env.log.info(f"[{env.seed}] {fill:,} cycles of uniform arrivals, {traffic.pattern.name}")
    await env.wait_cycles(fill)

    # Slow the output while cells and requests go on
    env.set_tready(output_pause(env.rng))
    env.log.info(f"[{env.seed}] cycle {env.cycle}: backlog {env.available.backlog}; arrivals and "
                 "requests with TREADY high in 60% of cycles for 5,068 cycles, every other cycle "
                 "for 600, one in three for 600, then low for 500")
    for cycles, text in ((5_068, "every other cycle"), (600, "one cycle in three"),
                         (600, "low"), (500, "high")):
        await env.wait_cycles(cycles)
        env.log.info(f"[{env.seed}] cycle {env.cycle}: backlog {env.available.backlog}, outputs "
                     f"{env.scoreboard.outputs}; TREADY now {text}")

    # Keep the line rate with TREADY high, then drain
    await env.wait_cycles(run - paused)
    env.set_tready(None)
    env.log.info(f"[{env.seed}] cycle {env.cycle}: backlog {env.available.backlog}, draining at "
                 "the line rate")
    env.traffic = PacedDrain(env.rng)
    await finish(env, fixed_delay=False)
