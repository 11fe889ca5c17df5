"""Reset at random points in mid-traffic, with every port busy across it."""

import cocotb

from pbm_env import FIRST_CYCLE_READY, REG_ID, REG_MODE, PbmEnv, seed_name
from pbm_memory import ShimConfig
from pbm_model import MODES
from pbm_traffic import Directed, Phases, Uniform

ID_VALUE = 0x5042_4D01


async def reset_at_random_point(dut, mode):
    env = PbmEnv(dut, seed_name(f"reset-random-point-mode{mode}", "sorrel"), mode=0,
                 shim=ShimConfig(respond_after_reset=True))
    await env.start()
    if mode:
        await env.set_mode(mode)
    queues = MODES[mode].queues
    before = Phases(Uniform(queues, env.rng), 2_000, 30_000)
    env.traffic = before
    before.start = env.cycle
    point = env.rng.randint(2_500, 9_000)
    length = env.rng.randint(3, 12)
    await env.wait_cycles(point)
    env.log.info(f"[{env.seed}] mode {mode}: reset of {length} cycles at cycle {env.cycle}, "
                 f"{point} cycles into the traffic, {env.model.buffered()} cells buffered")
    first, flags, responses, value, waits = await env.reset_every_port(cycles=length, register=REG_ID)
    env.log.info(f"[{env.seed}] first cycle {first}: flags 0x{flags or 0:02x}, RVALID and BVALID "
                 f"{responses}, ID read 0x{value or 0:08x} after {waits} wait cycles")
    if flags is None or flags & FIRST_CYCLE_READY != FIRST_CYCLE_READY:
        env.problem(first, None, "s_axis_tready, deq_ready, RREADY and BREADY high in the first "
                    "cycle after reset", f"flags 0x{flags or 0:02x} (bit 1 TREADY, 2 deq_ready, "
                    "4 RREADY, 5 BREADY)")
    if responses != (1, 1):
        env.problem(first, None, "an R beat and a B offered in the first cycle after reset",
                    f"RVALID and BVALID {responses}")
    if value != ID_VALUE or waits:
        env.problem(first, None, f"ID reads 0x{ID_VALUE:08x} with no wait state",
                    f"value {value}, {waits} wait cycles")
    seen_mode = await env.read_register(REG_MODE)
    if seen_mode != 0:
        env.problem(env.cycle, None, "MODE 0 after reset", f"{seen_mode}")

    # Mode 0 after reset: drain what the first cycle brought, then go back to the mode under test
    env.traffic = Directed(rng=env.rng)
    env.traffic.draining = True
    await env.drain()
    if mode:
        await env.set_mode(mode)
    after = Phases(Uniform(queues, env.rng), 2_000, 10_000)
    await env.run(after, until=lambda: after.arrivals_done(env.cycle), timeout=20_000)
    env.traffic = after
    await env.drain()
    await env.check_end()


@cocotb.test()
async def reset_random_point_mode0(dut):
    """Mode 0: reset at a random point, every port accessed in the first cycle after it."""
    await reset_at_random_point(dut, 0)


@cocotb.test()
async def reset_random_point_mode1(dut):
    """Mode 1: reset at a random point, every port accessed in the first cycle after it."""
    await reset_at_random_point(dut, 1)


@cocotb.test()
async def reset_random_point_mode2(dut):
    """Mode 2: reset at a random point, every port accessed in the first cycle after it."""
    await reset_at_random_point(dut, 2)
