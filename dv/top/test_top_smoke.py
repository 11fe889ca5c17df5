"""Short end-to-end runs of the buffer manager."""

import cocotb

from pbm_env import run_case
from pbm_memory import ShimConfig
from pbm_traffic import Uniform, pause_bursts


@cocotb.test()
async def smoke_mode2_uniform(dut):
    """Mode 2, uniform traffic at line rate for a short run."""
    await run_case(dut, "smoke-mode2-uniform-basil", 2, Uniform, 6000, fill=600)


@cocotb.test()
async def smoke_mode0_backpressure(dut):
    """Mode 0, uniform traffic with random output backpressure."""
    await run_case(dut, "smoke-mode0-backpressure-clover", 0, Uniform, 8000, fill=2000,
                   shim=ShimConfig(read_latency="random", write_latency="random"),
                   tready=lambda env: pause_bursts(env.rng, 0.2), fixed_delay=False)


@cocotb.test()
async def smoke_mode0_uniform(dut):
    """Mode 0, uniform traffic at line rate for a short run."""
    await run_case(dut, "smoke-mode0-uniform-basil", 0, Uniform, 8000, fill=2000)
