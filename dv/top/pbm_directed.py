"""Directed test setup."""

from pbm_env import REG_HIGH_WATERMARK, REG_LAZY_THRESHOLD, PbmEnv, seed_name
from pbm_traffic import Directed


async def start(dut, name, default_seed, mode=0, shim=None, lazy=None):
    """Reset in mode 0 and switch to mode. With lazy given, LAZY_THRESHOLD and
    HIGH_WATERMARK are both set to it."""
    env = PbmEnv(dut, seed_name(name, default_seed), mode=0, shim=shim)
    await env.start()
    if mode:
        await env.set_mode(mode)
    if lazy is not None:
        await env.write_register(REG_LAZY_THRESHOLD, lazy)
        await env.write_register(REG_HIGH_WATERMARK, lazy)
    return env


def directed(env, background=None, reserved=()):
    """Scripted cells and requests over an optional background, offered from now on."""
    traffic = Directed(background, reserved=reserved, rng=env.rng)
    env.traffic = traffic
    return traffic


async def wait_until(env, cycle):
    while env.cycle < cycle:
        await env.wait_cycles(1)


async def buffer_blocks(env, traffic, queues, settle):
    """Offer one block to each queue back to back, and wait settle cycles past the last cell."""
    block = env.model.mode.block
    cycle = env.cycle + 10
    for queue in queues:
        cycle = traffic.add_cells(cycle, queue, block)
    await wait_until(env, cycle + settle)
