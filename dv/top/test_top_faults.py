"""Memory errors and broken memory-contract responses at the top level."""

import cocotb

from pbm_env import TestFailure, run_case, seed_name
from pbm_memory import ShimConfig
from pbm_traffic import Uniform

# Below the write path's sustained rate, so that these cases stay apart from tail overflow
FAULT_LOAD = 0.6


def light_uniform(queues, rng):
    return Uniform(queues, rng, rate_in=FAULT_LOAD, rate_out=FAULT_LOAD)


async def faulty_memory(dut, name, config, run=20_000, default_seed="maple"):
    env = await run_case(dut, seed_name(name, default_seed), 0, light_uniform, run, fill=6_000,
                         shim=config, fixed_delay=False)
    env.log.info(f"[{env.seed}] poisoned outputs {env.scoreboard.poisoned_outputs}; "
                 f"memory {env.shim.summary()}")
    return env


@cocotb.test()
async def memory_read_errors(dut):
    """SLVERR and DECERR on single read beats and on whole read bursts."""
    env = await faulty_memory(dut, "memory-read-errors",
                              ShimConfig(read_error_beat_rate=0.01, read_error_burst_rate=0.01))
    if env.scoreboard.poisoned_outputs == 0:
        raise TestFailure(f"[{env.seed}] no poisoned cell left; the case was not exercised")


@cocotb.test()
async def memory_write_errors(dut):
    """SLVERR and DECERR on write responses, which come back in any order across
    IDs, poison the rest of the page."""
    env = await faulty_memory(dut, "memory-write-errors",
                              ShimConfig(write_error_rate=0.03, write_order="reorder"))
    counts = env.shim.counts
    if not counts["write_slverr"] + counts["write_decerr"] or not counts["reordered_b"]:
        raise TestFailure(f"[{env.seed}] write errors and responses out of write order both "
                          f"seen, got {env.shim.summary()}; the case was not exercised")


@cocotb.test()
async def memory_write_reorder(dut):
    """Write responses in any order across IDs, each at its own latency within the
    contract, under traffic in mode 0: every queue keeps its order, no cell is
    lost and every cell leaves ok."""
    env = await faulty_memory(dut, "memory-write-reorder", ShimConfig(write_order="reorder"))
    if not env.shim.counts["reordered_b"]:
        raise TestFailure(f"[{env.seed}] no write response came back ahead of an earlier "
                          "write's; the case was not exercised")


@cocotb.test()
async def dr8_dropped_read_burst(dut):
    """DR-8: two read bursts never return; their beats land poisoned after the deadline."""
    await faulty_memory(dut, "dr8-dropped-burst", ShimConfig(drop_burst_at=(40, 400)))


@cocotb.test()
async def dr8_short_read_burst(dut):
    """DR-8: a read burst stops one beat short."""
    await faulty_memory(dut, "dr8-short-burst", ShimConfig(short_burst_at=(60,)))


@cocotb.test()
async def dr8_unknown_read_id(dut):
    """DR-8: read beats with an ID that is not outstanding are ignored and counted."""
    await faulty_memory(dut, "dr8-unknown-id", ShimConfig(unknown_id_at=(9_000, 9_500, 12_000)))


@cocotb.test()
async def flush_with_reads_in_flight(dut):
    """Flush a deep queue under traffic: its pending requests leave as placeholders, others stay intact."""
    from pbm_env import REG_FLUSH, PbmEnv
    from pbm_model import MODES
    from pbm_traffic import FlushWindow, Phases

    env = PbmEnv(dut, seed_name("flush-reads-in-flight", "maple"), mode=0)
    await env.start()
    queue = 77
    phases = Phases(light_uniform(MODES[0].queues, env.rng), 6_000, 24_000)
    traffic = FlushWindow(phases, queue)
    env.traffic = traffic
    traffic.start = env.cycle
    await env.wait_cycles(14_000)
    traffic.excluded = True
    write_cycle = await env.apb_write_now(REG_FLUSH, (1 << 31) | queue)
    env.arm_flush(queue, write_cycle + 1)
    traffic.flush_cycle = write_cycle + 1
    pending = sum(1 for entry in env.model.in_line if entry.queue == queue)
    while await env.read_register(REG_FLUSH) >> 31:
        await env.wait_cycles(16)
    ended = env.cycle
    env.flushes += 1
    await env.wait_cycles(16)
    env.model.end_flush(queue)
    traffic.excluded = False
    env.log.info(f"[{env.seed}] flush of queue {queue} written in cycle {write_cycle}, seen ended by "
                 f"cycle {ended}; {pending} requests of the queue were in the delay line")
    while not traffic.arrivals_done(env.cycle):
        await env.wait_cycles(100)
    await env.drain()
    counts = env.model.counts
    env.log.info(f"[{env.seed}] placeholders {counts['flushed_in_line']}, drops {counts['drop_flushing']}, "
                 f"refused {counts['refused_flushed']}")
    await env.check_end()
    if counts["flushed_in_line"] == 0:
        raise TestFailure(f"[{env.seed}] no request of the flushed queue was in the delay line")
