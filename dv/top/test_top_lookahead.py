"""Lookahead corner cases in mode 1."""

import cocotb

from pbm_env import REG_HIGH_WATERMARK, REG_LAZY_THRESHOLD, TestFailure, run_case, seed_name
from pbm_memory import ShimConfig
from pbm_traffic import Single, pause_bursts
from test_top_corners import FirstWrite, requestable_boundary

MODE = 1


@cocotb.test()
async def corner_requestable_boundary_mode1(dut):
    """Requests at, before and just after a queue's requestable boundary, mode 1."""
    await requestable_boundary(dut, "corner-boundary-mode1", MODE)


@cocotb.test()
async def corner_out_of_order_reads_one_queue_mode1(dut):
    """Consecutive blocks of one queue come back from DRAM in reverse order, mode 1."""
    env = await run_case(dut, seed_name("corner-reorder-one-queue-mode1", "fir"), MODE,
                         lambda queues, rng: Single(queues, rng, queue=17), 20_000, fill=4_000,
                         shim=ShimConfig(read_latency="alternate", write_latency="random"))
    reordered = env.shim.counts["reordered_bursts"]
    env.log.info(f"[{env.seed}] read bursts finished out of issue order: {reordered}")
    if reordered == 0:
        raise TestFailure(f"[{env.seed}] no read burst came back out of order")


@cocotb.test()
async def corner_egress_ready_drop_during_refill_mode1(dut):
    """One queue drained at line rate while TREADY drops for short runs, mode 1."""
    await run_case(dut, seed_name("corner-ready-drop-refill-mode1", "fir"), MODE,
                   lambda queues, rng: Single(queues, rng, queue=3), 20_000, fill=4_000,
                   shim=ShimConfig(read_latency="max"),
                   tready=lambda env: pause_bursts(env.rng, 0.1, mean_run=3), fixed_delay=False)


@cocotb.test()
async def corner_first_dram_write_during_transfer_mode1(dut):
    """A queue served by tail-to-head transfers gets its first DRAM write, mode 1."""
    async def low_thresholds(env):
        await env.write_register(REG_LAZY_THRESHOLD, 32)
        await env.write_register(REG_HIGH_WATERMARK, 32)

    env = await run_case(dut, seed_name("corner-first-write-mode1", "hawthorn"), MODE, FirstWrite,
                         20_000, fill=0, setup=low_thresholds)
    env.log.info(f"[{env.seed}] write bursts {env.shim.counts['write_bursts']}, "
                 f"blocks taken without a read {env.shim.claimed_blocks()}")
    if env.shim.counts["write_bursts"] == 0:
        raise TestFailure(f"[{env.seed}] no DRAM write happened; the case was not exercised")
