"""Use case 5: mode changes while drained, and refused mode writes."""

import dataclasses

import cocotb
from cocotb.triggers import RisingEdge

from pbm_directed import buffer_blocks, directed, start
from pbm_env import (COUNTER_ADDRESS, REG_ERROR_STATUS, REG_FLUSH, REG_FREE_PAGES,
                     REG_HEAD_OCCUPANCY, REG_MODE, REG_QUEUE_OCCUPANCY, REG_STATUS,
                     REG_TAIL_OCCUPANCY, TestFailure)
from pbm_model import MODES, PAGE_COUNT
from pbm_traffic import LINE_RATE, Phases, Scripted, Uniform

# Register fields, from the specification
STATUS_IDLE = 1 << 0
ERROR_MODE_REFUSED = 1 << 0
ERROR_FLUSH_REFUSED = 1 << 10
FLUSH_START = 1 << 31
MODE_HOLD_CYCLES = 5
MAX_QUEUES = 512

# Shortened use case 1: one block per queue of fill, then both directions
PHASE_RUN_CYCLES = 6_000

# Every ordered pair of modes once, starting from the reset mode
ALL_TRANSITIONS = (1, 2, 0, 2, 1, 0)


def phase_fill(mode):
    return int(mode.block * mode.queues / LINE_RATE)


def widest_bounds(env, modes):
    """HEAD_HIGH_WATER and TAIL_HIGH_WATER survive a mode change, so the last
    check takes the largest bounds of the modes that ran."""
    return dataclasses.replace(env.model.mode,
                               head_bound=max(MODES[m].head_bound for m in modes),
                               tail_bound=max(MODES[m].tail_bound for m in modes))


async def read_counter(env, name):
    return await env.read_register(COUNTER_ADDRESS[name])


async def check_drained(env, label):
    """Occupancy, pages and idle read as after reset."""
    await env.wait_idle()
    for name, address, want in (("TAIL_OCCUPANCY", REG_TAIL_OCCUPANCY, 0),
                                ("HEAD_OCCUPANCY", REG_HEAD_OCCUPANCY, 0),
                                ("FREE_PAGES", REG_FREE_PAGES, PAGE_COUNT)):
        value = await env.read_register(address)
        if value != want:
            env.problem(env.cycle, None, f"{label}: {name} {want}", f"{value}")
    for queue in range(env.model.mode.queues):
        value = await env.read_register(REG_QUEUE_OCCUPANCY + 4 * queue)
        if value:
            env.problem(env.cycle, queue, f"{label}: QUEUE_OCCUPANCY 0", f"{value}")


def leftover_state(dut):
    """Queues whose credit, and participants (the phantom included) whose
    deficit, is not zero, read from the units' flops."""
    top = dut.u_pbm_top
    queues = top.u_tail_writer.u_queue_state.g_queue
    deficits = top.u_replenish.deficit_q
    credit = sum(1 for q in range(MAX_QUEUES) if queues[q].credit_q.value.to_signed())
    deficit = sum(1 for q in range(MAX_QUEUES + 1) if deficits[q].value.to_signed())
    return credit, deficit


async def run_phase(env, mode, rate=LINE_RATE, run_cycles=PHASE_RUN_CYCLES, switch=True):
    """Switch to mode while drained, then run and drain a shortened use case 1."""
    previous = env.model.mode.number
    label = f"mode {previous} to {mode}" if switch else f"mode {mode}"
    if switch:
        await env.wait_idle()
        credit, deficit = leftover_state(env.dut)
        env.log.info(f"[{env.seed}] {label}: before the switch {credit} queues hold credit "
                     f"and {deficit} a deficit")
        await env.set_mode(mode)
        credit, deficit = leftover_state(env.dut)
        if credit or deficit:
            env.problem(env.cycle, None, f"{label}: every credit and deficit cleared",
                        f"{credit} queues with credit, {deficit} with a deficit")
    seen = await env.read_register(REG_MODE)
    if seen != mode:
        raise TestFailure(f"[{env.seed}] {label}: MODE reads {seen}")
    misses_before = await read_counter(env, "HEAD_MISSES")
    overflows_before = await read_counter(env, "DROP_TAIL_OVERFLOW")
    env.scoreboard.delay_counts = {}

    params = MODES[mode]
    fill = phase_fill(params)
    traffic = Phases(Uniform(params.queues, env.rng, rate, rate), fill, run_cycles)
    env.log.info(f"[{env.seed}] {label}: fill {fill} cycles, run {run_cycles} cycles at "
                 f"{rate:.1%}, cycle {env.cycle}")
    await env.run(traffic, until=lambda: traffic.arrivals_done(env.cycle),
                  timeout=fill + run_cycles + 10)
    env.traffic = traffic
    await env.drain()

    # Check order through the scoreboard, and delay, misses and overflows here
    wrong = {d: n for d, n in env.scoreboard.delay_counts.items() if d != params.cell_delay}
    if wrong:
        env.problem(env.cycle, None, f"{label}: every delay {params.cell_delay}",
                    f"other delays {dict(list(wrong.items())[:8])}")
    misses = await read_counter(env, "HEAD_MISSES") - misses_before
    overflows = await read_counter(env, "DROP_TAIL_OVERFLOW") - overflows_before
    if misses or overflows:
        env.problem(env.cycle, None, f"{label}: no head miss and no tail overflow",
                    f"{misses} head misses, {overflows} tail overflows")
    await check_drained(env, label)
    outputs = sum(env.scoreboard.delay_counts.values())
    env.log.info(f"[{env.seed}] {label}: {outputs} outputs, {misses} misses, "
                 f"failures so far {env.scoreboard.failure_count}, cycle {env.cycle}")


async def transitions(dut, name, sequence, mode2_rate=LINE_RATE):
    env = await start(dut, name, "hazel")
    for mode in sequence:
        await run_phase(env, mode, rate=mode2_rate if mode == 2 else LINE_RATE)
    env.model.mode = widest_bounds(env, (0,) + tuple(sequence))
    await env.check_end()


@cocotb.test()
async def mode_change_all_transitions(dut):
    """Modes 0, 1, 2, 0, 2, 1, 0, each followed by a shortened use case 1 run."""
    await transitions(dut, "mode-change-all", ALL_TRANSITIONS)


@cocotb.test()
async def mode_change_lookahead(dut):
    """Modes 0, 1, 0, each followed by a shortened use case 1 run."""
    await transitions(dut, "mode-change-lookahead", (1, 0))


@cocotb.test()
async def mode_change_all_transitions_light_mode2(dut):
    """All six transitions, with mode 2 phases at 30% load."""
    await transitions(dut, "mode-change-all-light", ALL_TRANSITIONS, mode2_rate=0.3)


# Hand-driven APB and port offers, for exact cycles


def offer_cell(env, queue):
    dut = env.dut
    env.cell = env.make_cell(queue)
    dut.s_axis_tdata.value = env.cell[3]
    dut.s_axis_tdest.value = queue
    dut.s_axis_tuser.value = env.cell[2]
    dut.s_axis_tvalid.value = 1
    env.s_valid = True


def offer_request(env, queue):
    dut = env.dut
    dut.deq_queue.value = queue
    dut.deq_valid.value = 1
    env.deq_queue = queue
    env.deq_valid = True


async def apb_writes(env, writes, cell=None, request=None):
    """Back-to-back APB writes, with a cell or a request offered in the access
    cycle of the first one only. Return the access cycle of each write."""
    dut = env.dut

    # Offer in the access cycle of the first write
    def offers():
        if cell is not None:
            offer_cell(env, cell)
        if request is not None:
            offer_request(env, request)

    cycles = []
    async with env.apb_lock:
        await RisingEdge(dut.clk)
        for index, (address, value) in enumerate(writes):
            access, waits = await env.apb_write_phases(address, value,
                                                       in_access=offers if index == 0 else None,
                                                       max_waits=0)
            cycles.append(access)
            if waits:
                raise TestFailure(f"[{env.seed}] write to 0x{address:03x} took a wait state")
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
    return cycles


async def expect_refused(env, label, mode_before, refused_before):
    env.mode_writes_refused += 1
    mode = await env.read_register(REG_MODE)
    errors = await env.read_register(REG_ERROR_STATUS)
    refused = await read_counter(env, "MODE_REFUSED")
    env.log.info(f"[{env.seed}] {label}: MODE {mode}, ERROR_STATUS 0x{errors:03x}, "
                 f"MODE_REFUSED {refused}")
    if mode != mode_before:
        env.problem(env.cycle, None, f"{label}: MODE still {mode_before}", f"{mode}")
    if not errors & ERROR_MODE_REFUSED:
        env.problem(env.cycle, None, f"{label}: ERROR_STATUS bit 0 set", f"0x{errors:x}")
    if refused != refused_before + 1:
        env.problem(env.cycle, None, f"{label}: MODE_REFUSED {refused_before + 1}", f"{refused}")
    await env.write_register(REG_ERROR_STATUS, ERROR_MODE_REFUSED)
    errors = await env.read_register(REG_ERROR_STATUS)
    if errors & ERROR_MODE_REFUSED:
        env.problem(env.cycle, None, f"{label}: ERROR_STATUS bit 0 cleared by writing one",
                    f"0x{errors:x}")
    return refused


async def drain_script(env, arrivals, departures):
    script = Scripted(arrivals, departures)
    await env.run(script, until=lambda: script.arrivals_done(env.cycle), timeout=script.end + 10)
    env.traffic = Phases(Uniform(env.model.mode.queues, env.rng), 0, 0)
    await env.drain()


@cocotb.test()
async def mode_write_refused_while_busy(dut):
    """MODE writes under traffic, with cells buffered, of 3, and during a change."""
    env = await start(dut, "mode-write-busy", "hazel")
    refused = 0

    # Write under traffic
    traffic = Phases(Uniform(512, env.rng), 2_000, 4_000)
    await env.run(traffic, cycles=3_000)
    await env.write_register(REG_MODE, 1)
    refused = await expect_refused(env, "write under traffic", 0, refused)

    # Write with cells buffered and nothing offered
    env.traffic = None
    await env.wait_cycles(8)
    status = await env.read_register(REG_STATUS)
    if status & STATUS_IDLE:
        env.problem(env.cycle, None, "STATUS idle low with cells buffered", f"0x{status:x}")
    await env.write_register(REG_MODE, 2)
    refused = await expect_refused(env, "write with cells buffered", 0, refused)
    env.traffic = traffic
    while not traffic.arrivals_done(env.cycle):
        await RisingEdge(dut.clk)
    await env.drain()
    await env.wait_idle()

    # Write of a mode that does not exist
    await env.write_register(REG_MODE, 3)
    refused = await expect_refused(env, "write of 3", 0, refused)

    # Second MODE write and a flush start while a change holds
    env.allow_stall = True
    cycles = await apb_writes(env, ((REG_MODE, 0), (REG_MODE, 2), (REG_FLUSH, FLUSH_START | 3)))
    env.log.info(f"[{env.seed}] MODE writes of 0 and 2 and a flush start in cycles {cycles}")
    refused = await expect_refused(env, "write during a mode change", 0, refused)
    errors = await env.read_register(REG_ERROR_STATUS)
    flush_state = await env.read_register(REG_FLUSH)
    if not errors & ERROR_FLUSH_REFUSED or flush_state & FLUSH_START:
        env.problem(env.cycle, None, "flush start during a mode change refused",
                    f"ERROR_STATUS 0x{errors:x}, FLUSH 0x{flush_state:x}")
    await env.write_register(REG_ERROR_STATUS, ERROR_FLUSH_REFUSED)
    await env.wait_cycles(8)
    env.allow_stall = False
    env.ready_run = 0

    # Traffic still flows in mode 0 after all of it
    await run_phase(env, 0, run_cycles=3_000, switch=False)
    await env.check_end()


@cocotb.test()
async def mode_write_with_offers(dut):
    """A cell, a request or both offered in the access cycle of a MODE write."""
    env = await start(dut, "mode-write-offers", "hazel")
    refused = 0
    cells = 0

    # Queue 300 is valid in mode 0 only, so a stored cell shows the old mode
    for label, cell, request in (("cell offered", 300, None),
                                 ("request offered", None, 300),
                                 ("cell and request offered", 300, 300)):
        await env.wait_idle()
        access = await apb_writes(env, ((REG_MODE, 1),), cell=cell, request=request)
        env.log.info(f"[{env.seed}] {label}: MODE write in cycle {access[0]}")
        refused = await expect_refused(env, label, 0, refused)
        await env.wait_cycles(8)
        cells += cell is not None
        await drain_script(env, {}, {5: 300})

    stored = env.model.counts["cells_stored"]
    if stored != cells:
        env.problem(env.cycle, None, f"{cells} cells stored in queue 300 under mode 0",
                    f"{stored}")

    # Offers in the cycle after an accepted write wait out the change and
    # then meet the new mode
    await env.wait_idle()
    env.allow_stall = True
    access = (await apb_writes(env, ((REG_MODE, 1),)))[0]
    offer_cell(env, 300)
    offer_request(env, 300)
    env.model.set_mode(1)
    env.available.resize(MODES[1].queues)
    env.shim.configure(MODES[1])
    waited = 0
    while env.s_valid or env.deq_valid:
        await RisingEdge(dut.clk)
        waited += 1
        if waited > 100:
            raise TestFailure(f"[{env.seed}] offers not taken 100 cycles after the MODE write")
    env.log.info(f"[{env.seed}] MODE write in cycle {access}, offers taken {waited} cycles later")
    if waited < MODE_HOLD_CYCLES:
        env.problem(env.cycle, None, f"offers held for {MODE_HOLD_CYCLES} cycles",
                    f"taken after {waited}")
    await env.wait_cycles(8)
    env.allow_stall = False
    env.ready_run = 0
    drops = env.model.counts["drop_invalid"]
    if drops != 1:
        env.problem(env.cycle, None, "the cell for queue 300 dropped as invalid in mode 1",
                    f"{drops} invalid drops")
    await drain_script(env, {3: 5}, {12: 5})
    await env.check_end()


def credit_queue_state(dut, queue):
    top = dut.u_pbm_top
    credit = top.u_tail_writer.u_queue_state.g_queue[queue].credit_q.value.to_signed()
    deficit = top.u_replenish.deficit_q[queue].value.to_signed()
    return credit, deficit


@cocotb.test()
async def mode_change_after_credit(dut):
    """A switch from mode 0 to 1 while a queue holds credit and a negative deficit."""
    env = await start(dut, "mode-change-credit", "hazel")

    # One cell and one request: the grant gives b cells of credit and one is used
    queue = 5
    await drain_script(env, {10: queue}, {20: queue})
    await env.wait_idle()
    credit, deficit = credit_queue_state(dut, queue)
    env.log.info(f"[{env.seed}] queue {queue} after the run: credit {credit}, deficit {deficit}")
    if credit <= 0 or deficit >= 0:
        raise TestFailure(f"[{env.seed}] the run left no credit behind (credit {credit}, "
                          f"deficit {deficit}), so the case is not exercised")

    await env.set_mode(1)
    credit, deficit = credit_queue_state(dut, queue)
    if credit or deficit:
        env.problem(env.cycle, queue, "credit and deficit cleared by the mode change",
                    f"credit {credit}, deficit {deficit}")

    # The queue and its neighbours run at line rate in the new mode
    await run_phase(env, 1, switch=False)
    env.model.mode = widest_bounds(env, (0, 1))
    await env.check_end()


@cocotb.test()
async def mode_write_refused_with_cells_in_dram(dut):
    """A MODE write while every buffered cell sits in DRAM is refused."""
    env = await start(dut, "mode-write-dram", "hazel", lazy=0)
    traffic = directed(env)
    block = MODES[0].block

    # Write one block of each of 12 queues to DRAM, with no request for them
    await buffer_blocks(env, traffic, range(40, 52), 400)
    tail = await env.read_register(REG_TAIL_OCCUPANCY)
    free = await env.read_register(REG_FREE_PAGES)
    status = await env.read_register(REG_STATUS)
    env.log.info(f"[{env.seed}] blocks in DRAM: TAIL_OCCUPANCY {tail}, FREE_PAGES {free}, "
                 f"STATUS 0x{status:x}, {env.shim.counts['write_bursts']} blocks written")
    if free == PAGE_COUNT:
        env.problem(env.cycle, None, "pages in use with the blocks in DRAM", f"FREE_PAGES {free}")
    if status & STATUS_IDLE:
        env.problem(env.cycle, None, "STATUS idle low with cells in DRAM", f"0x{status:x}")

    # The write must leave the mode and the cells alone
    await env.write_register(REG_MODE, 1)
    await expect_refused(env, "write with cells in DRAM", 0, 0)
    cycle = env.cycle + 10
    for queue in range(40, 52):
        cycle = traffic.add_requests(cycle, queue, block)
    traffic.draining = True
    await env.drain()
    await env.check_end()
