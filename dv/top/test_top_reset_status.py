"""STATUS in the first cycle after reset."""

import cocotb

from pbm_env import REG_STATUS, PbmEnv, seed_name
from pbm_model import MODES
from pbm_traffic import Directed, Phases, Uniform

STATUS_RESET = 0x1
LOAD = 0.5
TRAFFIC_CYCLES = 3_000
RESET_CYCLES = (1, 3, 8)


async def status_in_first_cycle(env, what, length, offer=False):
    """Reset, read STATUS with its setup phase in the first cycle with rst_ni high,
    and check the reset value with no wait state."""
    first, _, value, waits = await env.reset_with_access(cycles=length, register=REG_STATUS,
                                                         offer=offer)
    env.log.info(f"[{env.seed}] {what}: reset of {length} cycles, first cycle {first}, STATUS "
                 f"read 0x{value or 0:x} after {waits} wait cycles")
    if value != STATUS_RESET or waits:
        env.problem(first, None, f"STATUS 0x{STATUS_RESET:x} read with its setup phase in the "
                    f"first cycle after reset, no wait state ({what})",
                    f"0x{value if value is not None else 0:x} after {waits} wait cycles")
    if not offer:
        # Check that the block stays idle once the first cycle has passed
        later = await env.read_register(REG_STATUS)
        if later != STATUS_RESET:
            env.problem(env.cycle, None, f"STATUS 0x{STATUS_RESET:x} after reset with no traffic "
                        f"({what})", f"0x{later:x}")


async def light_traffic(env, cycles=TRAFFIC_CYCLES):
    """Run uniform traffic at half the line rate, then hold both ports quiet."""
    queues = env.model.mode.queues
    traffic = Phases(Uniform(queues, env.rng, rate_in=LOAD, rate_out=LOAD), cycles // 3, cycles,
                     drain=False)
    traffic.start = env.cycle
    env.traffic = traffic
    await env.wait_cycles(cycles)
    env.traffic = None
    await env.wait_cycles(4)
    env.log.info(f"[{env.seed}] cycle {env.cycle}: {env.model.buffered()} cells buffered, "
                 f"{env.shim.counts['write_bursts']} writes and {env.shim.counts['read_bursts']} "
                 "reads so far")


async def finish(env):
    """Drain whatever the first cycle brought, run mode 0 traffic and check the end."""
    env.traffic = Directed(rng=env.rng)
    env.traffic.draining = True
    await env.drain()
    after = Phases(Uniform(MODES[0].queues, env.rng, rate_in=LOAD, rate_out=LOAD), 500, 2_000)
    await env.run(after, until=lambda: after.arrivals_done(env.cycle), timeout=10_000)
    env.traffic = after
    await env.drain()
    await env.check_end()


@cocotb.test()
async def status_after_reset_mode0(dut):
    """Mode 0: STATUS read in the first cycle after resets with and without traffic before."""
    env = PbmEnv(dut, seed_name("status-after-reset-mode0", "alder"), mode=0)
    await env.start()
    length = env.rng.choice(RESET_CYCLES)
    await env.wait_cycles(200)
    await status_in_first_cycle(env, "no traffic since the first reset", length)

    await light_traffic(env)
    await status_in_first_cycle(env, "mode 0 traffic before reset", 1)

    await light_traffic(env)
    env.traffic = Phases(Uniform(MODES[0].queues, env.rng, rate_in=LOAD, rate_out=LOAD), 0, 100,
                         drain=False)
    env.traffic.start = env.cycle
    await status_in_first_cycle(env, "a cell and a request offered across reset", 8, offer=True)
    await finish(env)


async def status_after_mode(dut, mode, default_seed):
    env = PbmEnv(dut, seed_name(f"status-after-reset-mode{mode}", default_seed), mode=0)
    await env.start()
    await env.set_mode(mode)
    await status_in_first_cycle(env, f"mode {mode} written, no traffic", 2)

    await env.set_mode(mode)
    await light_traffic(env)
    await status_in_first_cycle(env, f"mode {mode} traffic before reset", 3)
    await finish(env)


@cocotb.test()
async def status_after_reset_mode1(dut):
    """Mode 1: STATUS read in the first cycle after reset, idle and after traffic."""
    await status_after_mode(dut, 1, "alder")


@cocotb.test()
async def status_after_reset_mode2(dut):
    """Mode 2: STATUS read in the first cycle after reset, idle and after traffic."""
    await status_after_mode(dut, 2, "alder")
