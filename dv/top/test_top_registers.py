"""Registers through APB at the offsets of the C header, against the specification."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from pbm_env import PbmEnv, TestFailure, seed_name
from pbm_irq import Irq
from pbm_model import REGION_BYTES
from pbm_regs_map import read_header
from pbm_traffic import Phases, Scripted, Uniform

HEADER = read_header()
APB_WORDS = 1024
OCCUPANCY_WAITS = 2
WAIT_LIMIT = 16
LIMIT_LATENCY = 5
MODE_HOLD_CYCLES = 5
CLEAR_CYCLES = 8
FLUSH_LIMIT = 2000

# Event cycles around the setup cycle of a counter read, and the counters they move
COLLISION_OFFSETS = range(-3, 3)
COLLISION_COUNTERS = (("CELLS_ACCEPTED", "cells_accepted"), ("DROP_INVALID", "drop_invalid"),
                      ("REQUESTS_ACCEPTED", "requests_accepted"),
                      ("REFUSED_INVALID", "refused_invalid"))
INVALID_QUEUE_MODE2 = 100
# Cycles an event may take from the ports to its counter
COUNTER_LAG = 2

# Region 421 of 512, so that every DRAM address has high bits set
DRAM_BASE_REGION = 0x1A5

REGISTERS = {name[len("PBM_REG_"):]: value for name, value in HEADER.items()
             if name.startswith("PBM_REG_") and name != "PBM_REG_QUEUE_OCCUPANCY_BASE"
             and not HEADER["PBM_COUNTER_FIRST"] <= value
             < HEADER["PBM_COUNTER_FIRST"] + 4 * HEADER["PBM_COUNTER_NUM"]}
COUNTER_OFFSETS = [HEADER["PBM_COUNTER_FIRST"] + 4 * index
                   for index in range(HEADER["PBM_COUNTER_NUM"])]
OCCUPANCY_BASE = HEADER["PBM_REG_QUEUE_OCCUPANCY_BASE"]
QUEUES_MAX = HEADER["PBM_QUEUES_MAX"]
READ_WRITE = ("LAZY_THRESHOLD", "HIGH_WATERMARK", "DRAM_BASE", "PAGE_LIMIT", "IRQ_ENABLE")
READ_ONLY = ("ID", "STATUS", "FREE_PAGES", "TAIL_OCCUPANCY", "TAIL_HIGH_WATER",
             "HEAD_OCCUPANCY", "HEAD_HIGH_WATER")


async def write_limit(env, apb, value, strobe=0xF):
    """Write PAGE_LIMIT and wait out the clear it starts, with the ready outputs held."""
    env.allow_stall = True
    access = await apb.write(REGISTERS["PAGE_LIMIT"], value, strobe)
    await env.wait_cycles(CLEAR_CYCLES)
    env.allow_stall = False
    env.ready_run = 0
    return access


def mapped(address):
    return (address in REGISTERS.values() or address in COUNTER_OFFSETS
            or OCCUPANCY_BASE <= address < OCCUPANCY_BASE + 4 * QUEUES_MAX)


class Apb:
    """Hand-driven APB transfers that report PSLVERR, wait states and cycles."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut

    async def transfer(self, address, write=False, value=0, strobe=0xF):
        dut = self.dut
        async with self.env.apb_lock:
            await RisingEdge(dut.clk)
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = int(write)
            dut.apb_paddr.value = address
            dut.apb_pwdata.value = value if write else 0
            dut.apb_pstrb.value = strobe if write else 0
            await RisingEdge(dut.clk)
            dut.apb_penable.value = 1
            access = self.env.sim_cycle()
            waits = 0
            while True:
                await RisingEdge(dut.clk)
                if int(dut.apb_pready.value):
                    break
                waits += 1
                if waits > WAIT_LIMIT:
                    raise TestFailure(f"[{self.env.seed}] no PREADY for 0x{address:03x}")
            data = int(dut.apb_prdata.value)
            error = int(dut.apb_pslverr.value)
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = 0
        return data, error, waits, access

    async def read(self, address):
        data, error, waits, _ = await self.transfer(address)
        if error:
            self.env.problem(self.env.cycle, None, f"read of 0x{address:03x} without PSLVERR",
                             "PSLVERR")
        return data

    async def write(self, address, value, strobe=0xF):
        _, error, _, access = await self.transfer(address, True, value, strobe)
        if error:
            self.env.problem(self.env.cycle, None, f"write of 0x{address:03x} without PSLVERR",
                             "PSLVERR")
        return access


def expect(env, what, want, seen):
    if want != seen:
        env.problem(env.cycle, None, f"{what} 0x{want:x}", f"0x{seen:x}")


async def start(dut, name):
    env = PbmEnv(dut, seed_name(name, "rowan"), mode=0)
    await env.start()
    return env, Apb(env)


@cocotb.test()
async def registers_reset_and_map(dut):
    """Reset values, PSLVERR over the whole space, read-only and read-write fields."""
    env, apb = await start(dut, "registers-map")

    # Reset values at the header's offsets
    for name, address in REGISTERS.items():
        value = await apb.read(address)
        env.log.info(f"[{env.seed}] {name} at 0x{address:03x}: 0x{value:x}")
        expect(env, f"{name} after reset", HEADER[f"PBM_{name}_RESET"], value)
    for address in COUNTER_OFFSETS:
        expect(env, f"counter 0x{address:03x} after reset", 0, await apb.read(address))
    for queue in range(QUEUES_MAX):
        data, error, waits, _ = await apb.transfer(OCCUPANCY_BASE + 4 * queue)
        if data or error or waits != OCCUPANCY_WAITS:
            env.problem(env.cycle, queue, f"QUEUE_OCCUPANCY 0 after {OCCUPANCY_WAITS} waits",
                        f"0x{data:x}, PSLVERR {error}, {waits} waits")
    env.log.info(f"[{env.seed}] {len(REGISTERS)} registers, {len(COUNTER_OFFSETS)} counters "
                 f"and {QUEUES_MAX} queue occupancies read at reset")

    # PSLVERR on every unmapped or unaligned address, reads and writes
    errors = 0
    for word in range(APB_WORDS):
        address = 4 * word
        for offset in (0, 1, 2, 3) if word < 0x200 // 4 or word % 64 == 0 else (0,):
            _, error, _, _ = await apb.transfer(address + offset)
            want = int(offset != 0 or not mapped(address))
            errors += error
            if error != want:
                env.problem(env.cycle, None, f"read of 0x{address + offset:03x}: PSLVERR {want}",
                            f"PSLVERR {error}")
    for address in (0x014, 0x040, 0x0FC, 0x160, 0x7FC, 0x005, 0x00D, 0x02E, 0x802):
        _, error, _, _ = await apb.transfer(address, True, 0xFFFFFFFF)
        if not error:
            env.problem(env.cycle, None, f"write of 0x{address:03x}: PSLVERR", "no PSLVERR")
    env.log.info(f"[{env.seed}] address sweep done, {errors} reads with PSLVERR")

    # The erroring writes had no effect, and writes to read-only registers are ignored
    for name in READ_ONLY:
        await apb.write(REGISTERS[name], 0xFFFFFFFF)
    for address in COUNTER_OFFSETS[:4] + [OCCUPANCY_BASE, OCCUPANCY_BASE + 4 * (QUEUES_MAX - 1)]:
        await apb.write(address, 0xFFFFFFFF)
    for name, address in REGISTERS.items():
        expect(env, f"{name} after ignored writes", HEADER[f"PBM_{name}_RESET"],
               await apb.read(address))
    for address in COUNTER_OFFSETS:
        expect(env, f"counter 0x{address:03x} after ignored writes", 0, await apb.read(address))

    # Read-write fields, whole words and single byte lanes
    for name in READ_WRITE:
        address = REGISTERS[name]
        mask = HEADER[f"PBM_{name}_MASK"]

        async def write(value, strobe=0xF):
            if name == "PAGE_LIMIT":
                await write_limit(env, apb, value, strobe)
            else:
                await apb.write(address, value, strobe)
        for value in (0xFFFFFFFF, 0, 0xA5A5A5A5, 0x5A5A5A5A):
            await write(value)
            expect(env, f"{name} after writing 0x{value:x}", value & mask, await apb.read(address))
        for lane in range(4):
            await write(0)
            await write(0xFFFFFFFF, strobe=1 << lane)
            expect(env, f"{name} after writing lane {lane}", mask & (0xFF << 8 * lane),
                   await apb.read(address))
        await write(HEADER[f"PBM_{name}_RESET"])
    env.log.info(f"[{env.seed}] read-write fields checked: {', '.join(READ_WRITE)}")

    # A page limit of zero left pages exhausted flagged, and nothing else
    await env.wait_cycles(4)
    status_address = REGISTERS["ERROR_STATUS"]
    expect(env, "ERROR_STATUS after the field writes", HEADER["PBM_ERROR_PAGES_EXHAUSTED"],
           await apb.read(status_address))
    await apb.write(status_address, HEADER["PBM_ERROR_MASK"])

    # A page limit above the page count reads back as written
    await write_limit(env, apb, 0xFFFF)
    expect(env, "PAGE_LIMIT", 0xFFFF, await apb.read(REGISTERS["PAGE_LIMIT"]))
    expect(env, "FREE_PAGES with PAGE_LIMIT 0xFFFF", HEADER["PBM_PAGE_LIMIT_MAX"],
           await apb.read(REGISTERS["FREE_PAGES"]))
    status = await apb.read(REGISTERS["STATUS"])
    if status & HEADER["PBM_STATUS_PAGES_EXHAUSTED"]:
        env.problem(env.cycle, None, "pages not exhausted with PAGE_LIMIT 0xFFFF", f"0x{status:x}")
    await write_limit(env, apb, HEADER["PBM_PAGE_LIMIT_RESET"])

    # MODE and FLUSH act only with all four strobes
    await apb.write(REGISTERS["MODE"], 1, strobe=0x1)
    await apb.write(REGISTERS["FLUSH"], HEADER["PBM_FLUSH_START"] | 3, strobe=0x7)
    await apb.write(REGISTERS["FLUSH"], 3)
    await env.wait_cycles(40)
    for name in ("MODE", "FLUSH", "ERROR_STATUS", "STATUS"):
        expect(env, f"{name} after writes that do nothing", HEADER[f"PBM_{name}_RESET"],
               await apb.read(REGISTERS[name]))
    for name in ("MODE_REFUSED", "FLUSHES"):
        expect(env, f"{name} after writes that do nothing", 0,
               await apb.read(HEADER[f"PBM_REG_{name}"]))
    await env.check_end()


@cocotb.test()
async def registers_error_status_and_irq(dut):
    """Write-one-to-clear, byte lanes, a bit set while it is cleared, flush refusal, irq_o."""
    env, apb = await start(dut, "registers-errors")
    irq = Irq(env)
    status_address = REGISTERS["ERROR_STATUS"]
    mode_refused = HEADER["PBM_ERROR_MODE_REFUSED"]
    exhausted = HEADER["PBM_ERROR_PAGES_EXHAUSTED"]
    flush_refused = HEADER["PBM_ERROR_FLUSH_REFUSED"]

    # Set three bits: a MODE write of 3, a second flush start, a page limit of 0
    await apb.write(REGISTERS["MODE"], 3)
    env.mode_writes_refused += 1
    await apb.write(REGISTERS["FLUSH"], HEADER["PBM_FLUSH_START"] | 7)
    await apb.write(REGISTERS["FLUSH"], HEADER["PBM_FLUSH_START"] | 8)
    flush = await apb.read(REGISTERS["FLUSH"])
    expect(env, "FLUSH while the flush of queue 7 runs", HEADER["PBM_FLUSH_ACTIVE"] | 7, flush)

    # A page limit written during the flush is refused like a MODE write
    await apb.write(REGISTERS["PAGE_LIMIT"], 0)
    env.mode_writes_refused += 1
    expect(env, "PAGE_LIMIT after a write during the flush", HEADER["PBM_PAGE_LIMIT_RESET"],
           await apb.read(REGISTERS["PAGE_LIMIT"]))
    expect(env, "MODE_REFUSED after a PAGE_LIMIT write during the flush", 2,
           await apb.read(HEADER["PBM_REG_MODE_REFUSED"]))
    limit = env.cycle + FLUSH_LIMIT
    while await apb.read(REGISTERS["FLUSH"]) & HEADER["PBM_FLUSH_ACTIVE"]:
        if env.cycle > limit:
            raise TestFailure(f"[{env.seed}] flush of queue 7 still active at cycle {limit}")
    await write_limit(env, apb, 0)
    status = await apb.read(REGISTERS["STATUS"])
    if not status & HEADER["PBM_STATUS_PAGES_EXHAUSTED"]:
        env.problem(env.cycle, None, "STATUS pages exhausted with PAGE_LIMIT 0", f"0x{status:x}")
    all_three = mode_refused | exhausted | flush_refused
    expect(env, "ERROR_STATUS", all_three, await apb.read(status_address))

    # Writing zero or with no strobes clears nothing
    await apb.write(status_address, 0)
    await apb.write(status_address, 0xFFFFFFFF, strobe=0)
    expect(env, "ERROR_STATUS after writing zero", all_three, await apb.read(status_address))

    # A bit set in the cycle of its clear stays set
    await apb.write(status_address, exhausted)
    expect(env, "ERROR_STATUS after clearing a bit that is set every cycle", all_three,
           await apb.read(status_address))
    await write_limit(env, apb, HEADER["PBM_PAGE_LIMIT_RESET"])
    status = await apb.read(REGISTERS["STATUS"])
    if status & HEADER["PBM_STATUS_PAGES_EXHAUSTED"]:
        env.problem(env.cycle, None, "STATUS pages not exhausted with PAGE_LIMIT restored",
                    f"0x{status:x}")
    await apb.write(status_address, exhausted)
    expect(env, "ERROR_STATUS after clearing pages exhausted", mode_refused | flush_refused,
           await apb.read(status_address))

    # The low byte lane clears bit 0 but not bit 10
    await apb.write(status_address, 0xFFFFFFFF, strobe=0x1)
    expect(env, "ERROR_STATUS after clearing byte 0", flush_refused,
           await apb.read(status_address))
    await apb.write(status_address, 0xFFFFFFFF, strobe=0x2)
    expect(env, "ERROR_STATUS after clearing byte 1", 0, await apb.read(status_address))

    # The flush of queue 7 ended and counted once
    await env.wait_cycles(200)
    expect(env, "FLUSH after the flush", 7, await apb.read(REGISTERS["FLUSH"]))
    expect(env, "FLUSHES", 1, await apb.read(HEADER["PBM_REG_FLUSHES"]))
    env.flushes += 1

    # irq_o follows an enabled bit by one cycle, both ways
    await apb.write(REGISTERS["IRQ_ENABLE"], mode_refused)
    access = await apb.write(REGISTERS["MODE"], 3)
    env.mode_writes_refused += 1
    await irq.check("enabled bit set", access, 0, 1)
    access = await apb.write(status_address, mode_refused)
    await irq.check("enabled bit cleared", access, 1, 0)

    # A bit that is not enabled leaves irq_o low until it is enabled
    await apb.write(REGISTERS["IRQ_ENABLE"], exhausted)
    access = await apb.write(REGISTERS["MODE"], 3)
    env.mode_writes_refused += 1
    await irq.check("bit set but not enabled", access, 0, 0)
    access = await apb.write(REGISTERS["IRQ_ENABLE"], mode_refused)
    await irq.check("enable written over a set bit", access, 0, 1)
    access = await apb.write(REGISTERS["IRQ_ENABLE"], 0)
    await irq.check("enable cleared", access, 1, 0)
    await apb.write(status_address, HEADER["PBM_ERROR_MASK"])
    expect(env, "ERROR_STATUS at the end", 0, await apb.read(status_address))
    await env.check_end()


@cocotb.test()
async def registers_occupancy(dut):
    """Per-queue and total occupancy while cells wait, and reads under traffic."""
    env, apb = await start(dut, "registers-occupancy")
    cells = {9: 3, 511: 1, 0: 2}

    # Cells without requests stay in the tail
    arrivals = {}
    cycle = 10
    for queue, count in cells.items():
        for _ in range(count):
            arrivals[cycle] = queue
            cycle += 3
    script = Scripted(arrivals, {})
    await env.run(script, until=lambda: script.arrivals_done(env.cycle), timeout=script.end + 10)
    await env.wait_cycles(20)
    for queue in (0, 1, 9, 10, 255, 511):
        data, error, waits, _ = await apb.transfer(OCCUPANCY_BASE + 4 * queue)
        want = cells.get(queue, 0)
        if data != want or error or waits != OCCUPANCY_WAITS:
            env.problem(env.cycle, queue, f"QUEUE_OCCUPANCY {want}",
                        f"{data}, PSLVERR {error}, {waits} waits")
    total = sum(cells.values())
    expect(env, "TAIL_OCCUPANCY", total, await apb.read(REGISTERS["TAIL_OCCUPANCY"]))
    expect(env, "TAIL_HIGH_WATER", total, await apb.read(REGISTERS["TAIL_HIGH_WATER"]))
    status = await apb.read(REGISTERS["STATUS"])
    if status & HEADER["PBM_STATUS_IDLE"]:
        env.problem(env.cycle, None, "STATUS not idle with cells buffered", f"0x{status:x}")

    # Request them, then read occupancies of random queues under traffic
    traffic = Phases(Uniform(QUEUES_MAX, env.rng), 1_000, 4_000)
    env.traffic = traffic
    traffic.start = env.cycle
    reads = 0
    while not traffic.arrivals_done(env.cycle):
        queue = env.rng.randrange(QUEUES_MAX)
        _, error, waits, _ = await apb.transfer(OCCUPANCY_BASE + 4 * queue)
        reads += 1
        if error or waits != OCCUPANCY_WAITS:
            env.problem(env.cycle, queue, "QUEUE_OCCUPANCY read with two waits",
                        f"PSLVERR {error}, {waits} waits")
    env.log.info(f"[{env.seed}] {reads} occupancy reads under traffic")
    await env.drain()
    expect(env, "TAIL_HIGH_WATER at least the first cells", 1,
           int(await apb.read(REGISTERS["TAIL_HIGH_WATER"]) >= total))
    await env.check_end()


async def in_cycle(env, cycle):
    """Wait for the middle of a cycle, so that what is driven now is sampled at its end."""
    while True:
        await FallingEdge(env.dut.clk)
        now = env.sim_cycle()
        if now >= cycle:
            break
    if now != cycle or env.cycle != cycle - 1:
        raise TestFailure(f"[{env.seed}] cycle {cycle} wanted, in cycle {now} "
                          f"(testbench cycle {env.cycle + 1})")


async def offer_both(env, cycle, queue):
    """Offer one cell and one request for queue in the given cycle only."""
    dut = env.dut
    await in_cycle(env, cycle)
    env.cell = env.make_cell(queue)
    dut.s_axis_tdata.value = env.cell[3]
    dut.s_axis_tdest.value = queue
    dut.s_axis_tuser.value = env.cell[2]
    dut.s_axis_tvalid.value = 1
    env.s_valid = True
    dut.deq_queue.value = queue
    dut.deq_valid.value = 1
    env.deq_queue = queue
    env.deq_valid = True


async def transfer_in(env, address, setup, value=None):
    """APB read, or write of value, whose setup phase is the given cycle.

    Return (read data, wait states).
    """
    dut = env.dut
    await in_cycle(env, setup)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = int(value is not None)
    dut.apb_paddr.value = address
    dut.apb_pwdata.value = value or 0
    dut.apb_pstrb.value = 0 if value is None else 0xF
    await in_cycle(env, setup + 1)
    dut.apb_penable.value = 1
    waits = 0
    while True:
        await ReadOnly()
        if int(dut.apb_pready.value):
            data = int(dut.apb_prdata.value)
            break
        waits += 1
        if waits > WAIT_LIMIT:
            raise TestFailure(f"[{env.seed}] no PREADY for 0x{address:03x}")
        await FallingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    return data, waits


async def status_after_write(env, address, value, offset):
    """Write a register, then read STATUS with its setup phase offset cycles after
    the write's access cycle. Return STATUS."""
    async with env.apb_lock:
        await env.wait_cycles(4)
        access = env.cycle + 8
        await transfer_in(env, address, access - 1, value)
        status, _ = await transfer_in(env, REGISTERS["STATUS"], access + offset)
    return access, status


@cocotb.test()
async def registers_counter_read_collision(dut):
    """Counter reads with the counted event before, in and after the setup and access cycles."""
    env, apb = await start(dut, "registers-collision")
    await env.set_mode(2)
    queue = INVALID_QUEUE_MODE2
    checked = 0
    for name, key in COLLISION_COUNTERS:
        address = HEADER[f"PBM_REG_{name}"]
        for offset in COLLISION_OFFSETS:
            async with env.apb_lock:
                await env.wait_cycles(4)
                before = env.model.counts[key]
                setup = env.cycle + 8
                event = setup + offset
                cocotb.start_soon(offer_both(env, event, queue))
                value, waits = await transfer_in(env, address, setup)

            # Include events up to the counter lag before the setup cycle
            if event < setup - COUNTER_LAG:
                wants = (before + 1,)
            elif event < setup:
                wants = (before, before + 1)
            else:
                wants = (before,)
            checked += 1
            if value not in wants or waits:
                expected = " or ".join(str(want) for want in wants)
                env.problem(env.cycle, queue, f"{name} {expected} with its event in cycle {event} and "
                            f"the setup phase in cycle {setup}, no wait state",
                            f"{value}, {waits} waits")
            await env.wait_cycles(8)
            after = await apb.read(address)
            if after != env.model.counts[key]:
                env.problem(env.cycle, queue, f"{name} {env.model.counts[key]} after the event",
                            f"{after}")
    env.log.info(f"[{env.seed}] {checked} counter reads around their events")
    await env.wait_cycles(2 * env.model.mode.cell_delay)
    await env.check_end()


@cocotb.test()
async def registers_status_timing(dut):
    """STATUS bits 1, 2 and 3 in the cycles the specification gives after MODE, FLUSH and PAGE_LIMIT writes."""
    env, apb = await start(dut, "registers-status-timing")
    mode_change = HEADER["PBM_STATUS_MODE_CHANGE"]
    flush_active = HEADER["PBM_STATUS_FLUSH_ACTIVE"]
    exhausted = HEADER["PBM_STATUS_PAGES_EXHAUSTED"]
    idle = HEADER["PBM_STATUS_IDLE"]

    # A MODE write of the current mode holds bit 1 for 5 cycles from the next one
    env.allow_stall = True
    for offset in range(1, MODE_HOLD_CYCLES + 2):
        access, status = await status_after_write(env, REGISTERS["MODE"], 0, offset)
        want = offset <= MODE_HOLD_CYCLES
        if bool(status & mode_change) != want:
            env.problem(env.cycle, None, f"STATUS mode change {int(want)} read {offset} cycles "
                        f"after the MODE write in cycle {access}", f"STATUS 0x{status:x}")
        await env.wait_cycles(8)
    env.allow_stall = False
    env.ready_run = 0

    # A flush start shows in bit 2, and clears idle, from the next cycle
    queue = 9
    access, status = await status_after_write(env, REGISTERS["FLUSH"],
                                              HEADER["PBM_FLUSH_START"] | queue, 1)
    env.arm_flush(queue, access + 1)
    if not status & flush_active or status & idle:
        env.problem(env.cycle, queue, f"STATUS flush active and not idle in cycle {access + 1}",
                    f"STATUS 0x{status:x}")
    while await apb.read(REGISTERS["FLUSH"]) >> 31:
        await env.wait_cycles(8)
    env.flushes += 1
    env.model.end_flush(queue)
    status = await apb.read(REGISTERS["STATUS"])
    if status & flush_active or not status & idle:
        env.problem(env.cycle, queue, "STATUS idle and no flush after the flush", f"0x{status:x}")

    # Bit 3 follows an accepted PAGE_LIMIT write from the fifth cycle after the access
    # cycle, both ways; each write runs a mode change
    env.allow_stall = True
    for limit, before, after in ((0, 0, exhausted), (HEADER["PBM_PAGE_LIMIT_RESET"], exhausted, 0)):
        for offset, want in ((LIMIT_LATENCY - 1, before), (LIMIT_LATENCY, after)):
            access, status = await status_after_write(env, REGISTERS["PAGE_LIMIT"], limit, offset)
            if status & exhausted != want:
                env.problem(env.cycle, None, f"STATUS pages exhausted {int(bool(want))} read "
                            f"{offset} cycles after PAGE_LIMIT {limit} in cycle {access}",
                            f"STATUS 0x{status:x}")
    await env.wait_cycles(8)
    env.allow_stall = False
    env.ready_run = 0
    await apb.write(REGISTERS["ERROR_STATUS"], HEADER["PBM_ERROR_MASK"])
    expect(env, "ERROR_STATUS at the end", 0, await apb.read(REGISTERS["ERROR_STATUS"]))
    await env.check_end()


@cocotb.test()
async def registers_dram_base(dut):
    """DRAM_BASE places every AW and AR in its 2 GiB region, and cells come back intact."""
    env, apb = await start(dut, "registers-dram-base")
    await apb.write(REGISTERS["DRAM_BASE"], DRAM_BASE_REGION)
    env.shim.configure(env.model.mode, dram_base=DRAM_BASE_REGION)
    await apb.write(REGISTERS["LAZY_THRESHOLD"], 0)
    await apb.write(REGISTERS["HIGH_WATERMARK"], 0)

    # Sixteen queues, so that blocks fill and are written back
    traffic = Phases(Uniform(16, env.rng, rate_in=0.5, rate_out=0.5), 2_000, 4_000)
    await env.run(traffic, until=lambda: traffic.arrivals_done(env.cycle), timeout=6_010)
    env.traffic = traffic
    await env.drain()
    counts = env.shim.counts
    regions = {address // REGION_BYTES for _, _, _, address in env.shim.write_events}
    regions |= {address // REGION_BYTES for _, _, address in env.shim.read_events}
    env.log.info(f"[{env.seed}] {counts['write_bursts']} writes and {counts['read_bursts']} reads, "
                 f"regions {sorted(regions)}")
    if not counts["write_bursts"] or not counts["read_bursts"]:
        env.problem(env.cycle, None, "blocks written to and read from DRAM",
                    f"{counts['write_bursts']} writes, {counts['read_bursts']} reads")
    if regions - {DRAM_BASE_REGION}:
        env.problem(env.cycle, None, f"every address in region {DRAM_BASE_REGION}",
                    f"regions {sorted(regions)}")
    await env.check_end()
