"""Requests back to back for stretches up to the delay line length."""

import cocotb

from pbm_env import TestFailure, run_case, seed_name
from pbm_memory import ShimConfig
from pbm_model import MODES, READ_LATENCY_MAX
from pbm_traffic import LINE_RATE, BackToBack

# Deep enough in mode 2 to send every queue to DRAM, as in use case 2
DEEP_FILL_MODE2 = 8_000

AT_LIMITS = ShimConfig(read_latency="max", write_latency="max", stall="max")


async def back_to_back(dut, name, mode, run_cycles, fill, shim=None):
    stretch = MODES[mode].delay_entries
    patterns = []

    def pattern(queues, rng):
        patterns.append(BackToBack(queues, rng, stretch, measured=run_cycles))
        return patterns[-1]

    def before_end(env):
        traffic = patterns[0]
        shim = env.shim
        reads = shim.counts["read_bursts"]
        rate = traffic.measured_requests / run_cycles
        env.log.info(f"[{env.seed}] {traffic.stretches} stretches of up to {stretch} requests, "
                     f"longest run of consecutive requests {traffic.longest}, requests in "
                     f"{rate:.2%} of cycles, stretches cut short for want of cells "
                     f"{traffic.short_of_cells}")
        env.log.info(f"[{env.seed}] request-to-cell delays: "
                     f"{dict(sorted(env.scoreboard.delay_counts.items()))}")
        env.log.info(f"[{env.seed}] read bursts {reads}, write bursts "
                     f"{shim.counts['write_bursts']}, longest read {shim.read_latency_max} "
                     f"cycles, {shim.reads_at_limit} reads at {READ_LATENCY_MAX} "
                     f"({shim.reads_at_limit / max(reads, 1):.1%})")
        if traffic.longest != stretch:
            env.problem(env.cycle, None, f"runs of up to {stretch} consecutive requests, one "
                        "that long", f"longest {traffic.longest}")
        if rate < LINE_RATE - 0.005:
            env.problem(env.cycle, None, f"requests in {LINE_RATE:.1%} of cycles", f"{rate:.2%}")

    env = await run_case(dut, seed_name(name, "sorrel"), mode, pattern, run_cycles, fill=fill,
                         shim=shim, before_end=before_end)
    env.log.info(f"[{env.seed}] HEAD_HIGH_WATER {env.head_high} (bound "
                 f"{MODES[mode].head_bound}), TAIL_HIGH_WATER {env.tail_high}")
    if env.shim.counts["read_bursts"] == 0:
        raise TestFailure(f"[{env.seed}] no read burst; the DRAM path was not exercised")
    return env


@cocotb.test()
async def back_to_back_mode2_max(dut):
    """Mode 2, deep backlogs, the memory at its latency and stall limits, stretches of 132."""
    await back_to_back(dut, "back-to-back-mode2-max", 2, 60_000, DEEP_FILL_MODE2,
                       shim=AT_LIMITS)


@cocotb.test()
async def back_to_back_mode0(dut):
    """Mode 0, default memory, stretches of up to 3,800 requests."""
    await back_to_back(dut, "back-to-back-mode0", 0, 80_000, 4_000)


@cocotb.test()
async def back_to_back_mode1(dut):
    """Mode 1, default memory, stretches of up to 4,064 requests."""
    await back_to_back(dut, "back-to-back-mode1", 1, 80_000, 4_000)
