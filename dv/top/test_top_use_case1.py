"""Use case 1: full-rate buffering with no miss in the lookahead modes."""

import cocotb

from pbm_env import TailReads, run_case, seed_name
from pbm_memory import ShimConfig
from pbm_traffic import FillDrain, HotSpot, Uniform

RUN_CYCLES = 100_000

# Every read on the latest schedule and write acceptance at its stall limit
LATEST_READS = ShimConfig(read_latency="max", stall="max")


async def full_rate(dut, name, mode, pattern, default_seed, shim=None):
    reads = TailReads(dut)
    runs = []

    async def setup(env):
        runs.append(env)
        cocotb.start_soon(reads.run())

    # Log the claims also when the run fails
    try:
        await run_case(dut, seed_name(name, default_seed), mode, pattern, RUN_CYCLES, setup=setup,
                       shim=shim)
    finally:
        if runs:
            runs[0].log.info(f"[{runs[0].seed}] {reads.summary(runs[0])}")


@cocotb.test()
async def uc1_mode0_uniform(dut):
    """Mode 0, uniform arrivals and departures at 97.7% for 100,000 cycles."""
    await full_rate(dut, "uc1-mode0-uniform", 0, Uniform, "aster")


@cocotb.test()
async def uc1_mode0_hot_spot(dut):
    """Mode 0, four hot queues take half of the traffic."""
    await full_rate(dut, "uc1-mode0-hot-spot", 0, HotSpot, "aster")


@cocotb.test()
async def uc1_mode0_fill_drain(dut):
    """Mode 0, every queue filled, then drained one queue at a time."""
    await full_rate(dut, "uc1-mode0-fill-drain", 0, FillDrain, "aster")


@cocotb.test()
async def uc1_mode1_uniform(dut):
    """Mode 1, uniform arrivals and departures at 97.7% for 100,000 cycles."""
    await full_rate(dut, "uc1-mode1-uniform", 1, Uniform, "aster")


@cocotb.test()
async def uc1_mode1_hot_spot(dut):
    """Mode 1, four hot queues take half of the traffic."""
    await full_rate(dut, "uc1-mode1-hot-spot", 1, HotSpot, "aster")


@cocotb.test()
async def uc1_mode1_fill_drain(dut):
    """Mode 1, every queue filled, then drained one queue at a time."""
    await full_rate(dut, "uc1-mode1-fill-drain", 1, FillDrain, "aster")


@cocotb.test()
async def uc1_mode0_uniform_max(dut):
    """Mode 0, uniform traffic, reads on the latest schedule and the longest acceptance stalls."""
    await full_rate(dut, "uc1-mode0-uniform-max", 0, Uniform, "aster", LATEST_READS)


@cocotb.test()
async def uc1_mode0_hot_spot_max(dut):
    """Mode 0, four hot queues, reads on the latest schedule and the longest acceptance stalls."""
    await full_rate(dut, "uc1-mode0-hot-spot-max", 0, HotSpot, "aster", LATEST_READS)


@cocotb.test()
async def uc1_mode0_fill_drain_max(dut):
    """Mode 0, fill then drain, reads on the latest schedule and the longest acceptance stalls."""
    await full_rate(dut, "uc1-mode0-fill-drain-max", 0, FillDrain, "aster", LATEST_READS)


@cocotb.test()
async def uc1_mode1_uniform_max(dut):
    """Mode 1, uniform traffic, reads on the latest schedule and the longest acceptance stalls."""
    await full_rate(dut, "uc1-mode1-uniform-max", 1, Uniform, "aster", LATEST_READS)


@cocotb.test()
async def uc1_mode1_hot_spot_max(dut):
    """Mode 1, four hot queues, reads on the latest schedule and the longest acceptance stalls."""
    await full_rate(dut, "uc1-mode1-hot-spot-max", 1, HotSpot, "aster", LATEST_READS)


@cocotb.test()
async def uc1_mode1_fill_drain_max(dut):
    """Mode 1, fill then drain, reads on the latest schedule and the longest acceptance stalls."""
    await full_rate(dut, "uc1-mode1-fill-drain-max", 1, FillDrain, "aster", LATEST_READS)
