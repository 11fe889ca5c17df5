"""Directed top-level cases for the counterexamples of the protocol models."""

import cocotb

from pbm_env import REG_HIGH_WATERMARK, REG_LAZY_THRESHOLD, PbmEnv, TestFailure, seed_name
from pbm_memory import WRITE_RESPONSE_MAX, ShimConfig
from pbm_model import MODES, PAGE_BYTES
from pbm_traffic import Directed, Subset

QUEUE = 5
BLOCK = MODES[0].block
PAGES = 8
# A queue with uncovered requests and nothing in DRAM is held back from
# writeback below Q(b-1), so the requests that claim its block come after
# the writeback pick
REQUEST_AFTER_PICK = 8


async def start(dut, name, shim=None, lazy=0):
    env = PbmEnv(dut, seed_name(name, "tansy"), mode=0, shim=shim)
    await env.start()
    await env.write_register(REG_LAZY_THRESHOLD, lazy)
    await env.write_register(REG_HIGH_WATERMARK, lazy)
    return env


async def wait_until(env, cycle):
    while env.cycle < cycle:
        await env.wait_cycles(1)


async def finish(env, traffic):
    traffic.stop_cycle = env.cycle
    traffic.draining = True
    await env.drain()
    await env.check_end()


def reads_and_claims(env, queue):
    """Blocks of a queue written, read back, and taken without a read."""
    written = [address for _, _, owner, address in env.shim.write_events if owner == queue]
    read = [address for _, owner, address in env.shim.read_events if owner == queue]
    return len(written), len(read), len(written) - len(read)


@cocotb.test()
async def writeback_under_credit(dut):
    """A grant leaves 7 cells of credit, then 15 more cells arrive: the credited cells leave first."""
    env = await start(dut, "writeback-under-credit")
    pattern = Subset(MODES[0].queues, env.rng, members=(1, 2, 3, 4), rate_in=0.5, rate_out=0.5)
    traffic = Directed(pattern, reserved=(QUEUE,))
    env.traffic = traffic
    await env.wait_cycles(500)
    begin = env.cycle + 10
    # One episode per gap between the request and the burst, to meet the credit at each stage
    for episode, gap in enumerate(range(4, 30, 2)):
        base = begin + 300 * episode
        traffic.add_cells(base, QUEUE)
        traffic.add_requests(base + 5, QUEUE)
        traffic.add_cells(base + 5 + gap, QUEUE, 2 * BLOCK - 1)
        traffic.add_requests(base + 5 + gap + 2 * BLOCK + 3, QUEUE, 2 * BLOCK - 1)
    await wait_until(env, begin + 300 * 13 + 100)
    written, read, claimed = reads_and_claims(env, QUEUE)
    env.log.info(f"[{env.seed}] queue {QUEUE}: {written} blocks written, {read} read, {claimed} claimed")
    await finish(env, traffic)


@cocotb.test()
async def page_reused_while_read_pending(dut):
    """A page released by a consumed block is handed out again while the block's read is held 128 cycles."""
    env = await start(dut, "page-reuse-read-pending",
                      shim=ShimConfig(read_latency="max", write_latency="random"))
    # The build has PBM_NUM_PAGES at 8, so pages are reused once each has been handed out
    env.page_count = PAGES
    env.shim.configure(env.model.mode, page_limit=PAGES)
    traffic = Directed(rng=env.rng)
    env.traffic = traffic

    # Use every page once
    cycle = env.cycle + 10
    for queue in range(10, 18):
        cycle = traffic.add_cells(cycle, queue, BLOCK)
    cycle += 2 * WRITE_RESPONSE_MAX + 20
    for queue in range(10, 18):
        cycle = traffic.add_requests(cycle, queue, BLOCK)
    await wait_until(env, cycle + 400)

    # One block of queue 3, acknowledged, then its read, more cells and four fresh chains
    cycle = traffic.add_cells(env.cycle + 10, 3, BLOCK)
    await wait_until(env, cycle + 2 * WRITE_RESPONSE_MAX + 20)
    request = env.cycle + 10
    traffic.add_requests(request, 3, BLOCK)
    cycle = traffic.add_cells(request + BLOCK, 3, BLOCK)
    for queue in range(20, 24):
        cycle = traffic.add_cells(cycle, queue, BLOCK)
    await wait_until(env, cycle + 400)
    reads = [(ar, address // PAGE_BYTES) for ar, owner, address in env.shim.read_events
             if owner == 3 and ar >= request]
    writes = [(aw, owner, address // PAGE_BYTES) for aw, _, owner, address in env.shim.write_events
              if aw >= request]
    env.log.info(f"[{env.seed}] queue 3 read (cycle, page) {reads}; writes after the request "
                 f"(cycle, queue, page) {writes}")
    if not reads:
        raise TestFailure(f"[{env.seed}] the block of queue 3 was not read from DRAM")
    traffic.draining = True
    await env.drain()
    await env.check_end()


@cocotb.test()
async def claimed_transfer_bresp_offsets(dut):
    """DR-3: one block claimed per episode, its write response released one cycle later in each."""
    # Every cycle from the earliest response to well after the claim, then coarser steps
    latencies = list(range(2, 34)) + list(range(36, WRITE_RESPONSE_MAX + 1, 4))
    env = await start(dut, "claimed-transfer-offsets", shim=ShimConfig(write_latency=latencies))
    traffic = Directed(rng=env.rng)
    env.traffic = traffic
    begin = env.cycle + 10
    for episode in range(len(latencies)):
        base = begin + 200 * episode
        traffic.add_cells(base, QUEUE, BLOCK)
        traffic.add_requests(base + BLOCK + REQUEST_AFTER_PICK, QUEUE, BLOCK)
    await wait_until(env, begin + 200 * len(latencies) + 200)
    written, read, claimed = reads_and_claims(env, QUEUE)
    env.log.info(f"[{env.seed}] {written} blocks written, {read} read, {claimed} claimed")
    await finish(env, traffic)
    if not claimed:
        raise TestFailure(f"[{env.seed}] no block was claimed; the case was not exercised")


@cocotb.test()
async def second_grant_bresp_offsets(dut):
    """Two blocks and two grants 8 cycles apart; the second block's response moves one cycle per episode."""
    offsets = list(range(2, WRITE_RESPONSE_MAX + 1, 3))
    latencies = [latency for offset in offsets for latency in (2, offset)]
    env = await start(dut, "second-grant-offsets", shim=ShimConfig(write_latency=latencies))
    traffic = Directed(rng=env.rng)
    env.traffic = traffic
    begin = env.cycle + 10
    for episode in range(len(offsets)):
        base = begin + 250 * episode
        traffic.add_cells(base, QUEUE, 2 * BLOCK)
        traffic.add_requests(base + 2 * BLOCK + 3, QUEUE, 2 * BLOCK)
    await wait_until(env, begin + 250 * len(offsets) + 200)
    written, read, claimed = reads_and_claims(env, QUEUE)
    env.log.info(f"[{env.seed}] {written} blocks written, {read} read, {claimed} claimed")
    await finish(env, traffic)
