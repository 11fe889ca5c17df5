"""PAGE_LIMIT writes and the DRAM region."""

import cocotb

from pbm_directed import buffer_blocks, directed, start
from pbm_env import COUNTER_ADDRESS, REG_ERROR_STATUS, REG_FREE_PAGES, REG_PAGE_LIMIT
from pbm_model import MODES, PAGE_COUNT

ERROR_MODE_REFUSED = 1 << 0
CLEAR_CYCLES = 8
QUEUES = range(40, 52)
REGION_QUEUES = range(40, 64)
REQUEST_SPACING = 300
REGION = 8
SECOND_REGION = 16
REFUSED_REGION = 24


async def read_limit_state(env):
    return {"PAGE_LIMIT": await env.read_register(REG_PAGE_LIMIT),
            "FREE_PAGES": await env.read_register(REG_FREE_PAGES),
            "MODE_REFUSED": await env.read_register(COUNTER_ADDRESS["MODE_REFUSED"])}


def expect_state(env, label, want, seen):
    env.log.info(f"[{env.seed}] {label}: {seen}")
    if seen != want:
        env.problem(env.cycle, None, f"{label}: {want}", f"{seen}")


async def expect_refused_flag(env, label):
    errors = await env.read_register(REG_ERROR_STATUS)
    if not errors & ERROR_MODE_REFUSED:
        env.problem(env.cycle, None, f"{label}: ERROR_STATUS bit 0 set", f"0x{errors:x}")
    await env.write_register(REG_ERROR_STATUS, ERROR_MODE_REFUSED)


@cocotb.test()
async def page_limit_refused_while_busy(dut):
    """A PAGE_LIMIT write with cells buffered or during a clear is refused and counted."""
    env = await start(dut, "page-limit-busy", "juniper", lazy=0)
    traffic = directed(env)
    block = MODES[0].block

    # Buffer a block on each queue, then write a limit
    await buffer_blocks(env, traffic, QUEUES, 200)
    taken = PAGE_COUNT - await env.read_register(REG_FREE_PAGES)
    await env.apb_write_now(REG_PAGE_LIMIT, REGION)
    env.mode_writes_refused += 1
    expect_state(env, "after a write with cells buffered",
                 {"PAGE_LIMIT": PAGE_COUNT, "FREE_PAGES": PAGE_COUNT - taken, "MODE_REFUSED": 1},
                 await read_limit_state(env))
    await expect_refused_flag(env, "write with cells buffered")

    # Drain, then take a region of 8 pages
    traffic.draining = True
    await env.drain()
    await env.check_drained()
    traffic.draining = False
    await env.set_page_limit(REGION)
    expect_state(env, "after a write while idle",
                 {"PAGE_LIMIT": REGION, "FREE_PAGES": REGION, "MODE_REFUSED": 1},
                 await read_limit_state(env))

    # Write twice in a row; the second lands in the clear of the first
    env.allow_stall = True
    await env.apb_write_now(REG_PAGE_LIMIT, SECOND_REGION)
    await env.apb_write_now(REG_PAGE_LIMIT, REFUSED_REGION)
    await env.wait_cycles(CLEAR_CYCLES)
    env.allow_stall = False
    env.ready_run = 0
    env.mode_writes_refused += 1
    env.page_limit = SECOND_REGION
    env.shim.configure(env.model.mode, page_limit=SECOND_REGION)
    expect_state(env, "after a write during the clear",
                 {"PAGE_LIMIT": SECOND_REGION, "FREE_PAGES": SECOND_REGION, "MODE_REFUSED": 2},
                 await read_limit_state(env))
    await expect_refused_flag(env, "write during the clear")

    # Write 24 blocks into the 16-page region, each on a page of its own, and
    # request them far enough apart that the waiting blocks take the pages
    # that return. The shim refuses any page past the region.
    env.traffic = traffic
    written_before = env.shim.counts["write_bursts"]
    cycle = env.cycle + 10
    for queue in REGION_QUEUES:
        cycle = traffic.add_cells(cycle, queue, block)
    cycle += 200
    for queue in REGION_QUEUES:
        traffic.add_requests(cycle, queue, block)
        cycle += REQUEST_SPACING
    await env.drain()
    await env.check_drained()
    written = env.shim.counts["write_bursts"] - written_before
    env.log.info(f"[{env.seed}] {written} blocks written through a {SECOND_REGION}-page region")
    if written != len(REGION_QUEUES):
        env.problem(env.cycle, None, f"{len(REGION_QUEUES)} blocks written", f"{written}")
    await env.set_page_limit(PAGE_COUNT)
    await env.check_end()
