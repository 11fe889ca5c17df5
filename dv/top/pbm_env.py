"""Top-level test environment: clock, reset, ports, model and checks."""

import os
import random
import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Lock, ReadWrite, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from pbm_memory import DramShim, ShimConfig
from pbm_model import MODES, PAGE_COUNT, SLOTS, PbmModel
from pbm_scoreboard import Failure, Scoreboard
from pbm_traffic import Availability

CLOCK_PERIOD_PS = 2500
KEY_BITS = 32
KEY_MASK = (1 << KEY_BITS) - 1

# Register map
REG_ID = 0x000
REG_MODE = 0x004
REG_STATUS = 0x008
REG_LAZY_THRESHOLD = 0x00C
REG_HIGH_WATERMARK = 0x010
REG_DRAM_BASE = 0x018
REG_PAGE_LIMIT = 0x01C
REG_FREE_PAGES = 0x020
REG_ERROR_STATUS = 0x024
REG_IRQ_ENABLE = 0x028
REG_FLUSH = 0x02C
REG_TAIL_OCCUPANCY = 0x030
REG_TAIL_HIGH_WATER = 0x034
REG_HEAD_OCCUPANCY = 0x038
REG_HEAD_HIGH_WATER = 0x03C
REG_QUEUE_OCCUPANCY = 0x800

COUNTERS = (
    "CELLS_ACCEPTED", "CELLS_DEPARTED", "DROP_INVALID", "DROP_FLUSHING", "DROP_TAIL_OVERFLOW",
    "DROP_BUFFER_FULL", "REQUESTS_ACCEPTED", "REFUSED_EMPTY", "REFUSED_INVALID",
    "REFUSED_FLUSHED", "HEAD_MISSES", "POISONED_SENT", "READ_SLVERR", "READ_DECERR",
    "WRITE_SLVERR", "WRITE_DECERR", "CONTRACT_VIOLATIONS", "LATE_RESPONSES", "READ_BURSTS",
    "WRITE_BURSTS", "FLUSHES", "MODE_REFUSED", "READ_TIMEOUTS", "WRITE_TIMEOUTS",
)
COUNTER_BASE = 0x100
COUNTER_ADDRESS = {name: COUNTER_BASE + 4 * index for index, name in enumerate(COUNTERS)}

# Bits of the harness flag vector
FLAG_RESET_N = 1
FLAG_S_READY = 2
FLAG_DEQ_READY = 4
FLAG_M_VALID = 8
FLAG_R_READY = 16
FLAG_B_READY = 32
RESPONSE_READY = FLAG_R_READY | FLAG_B_READY
FIRST_CYCLE_READY = FLAG_S_READY | FLAG_DEQ_READY | RESPONSE_READY
RESET_LOW = FIRST_CYCLE_READY | FLAG_M_VALID

# Cycles allowed after draining for the reclaim walks and the page release queue
SETTLE_CYCLES = 8000

# TREADY must have been high this long before a low deq_ready needs a reason
STALL_GRACE = 32


class TestFailure(AssertionError):
    pass


def seed_name(test, default):
    """Readable seed of a run: the runner's seed name, or the test's default."""
    return f"{test}-{os.environ.get('PBM_SEED_NAME', default)}"


class PbmEnv:
    def __init__(self, dut, seed, mode=0, shim=None, progress_every=20000):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = dut._log
        self.model = PbmModel(mode)
        self.shim_config = shim or ShimConfig()
        self.progress_every = progress_every
        self.cells_by_key = {}
        self.key = 0
        self.cycle = 0
        self.traffic = None
        self.available = Availability(MODES[mode].queues)
        self.scoreboard = Scoreboard(self.model, poison_oracle=self.poison_oracle,
                                     poison_payloads=self.poisoned_payloads)
        self.problems = []
        self.stall_cycles = 0
        self.first_stall = None
        self.tready_pattern = None
        self.allow_stall = False
        self.mode_writes_refused = 0
        self.flushes = 0
        self.started = None
        self.sim_started = 0
        self.drops = {}

        # Driven values of the current cycle
        self.s_valid = False
        self.cell = None
        self.deq_valid = False
        self.deq_queue = None
        self.m_ready = True
        self.ready_run = STALL_GRACE
        self.waiting_valid = True
        self.aborted = False
        self.response_ready_low = 0
        self.first_response_ready_low = None
        self.in_reset = False
        self.resets = 0
        self.watch_cycle = None
        self.first_flags = None
        self.flush_at = None
        self.first_loss = {}
        self.watch_resets = 0
        self.page_limit = PAGE_COUNT
        self.page_count = PAGE_COUNT
        self.events = 0
        self.reset_faults = 0
        self.first_reset_fault = None
        self.first_responses = None

    # Bring-up
    async def start(self, reset_cycles=8):
        dut = self.dut
        dut.rst_n.value = 0
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tdest.value = 0
        dut.s_axis_tuser.value = 0
        dut.deq_valid.value = 0
        dut.deq_queue.value = 0
        dut.m_axis_tready.value = 1
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        self.apb_lock = Lock()
        self.apb.log.setLevel("WARNING")
        self.shim = DramShim(dut, dut.clk, dut.rst_n, self.model.mode, self.rng, CLOCK_PERIOD_PS,
                             config=self.shim_config, serial_of=self.serial_of, log=self.log)
        for _ in range(reset_cycles):
            await RisingEdge(dut.clk)
        self.cycle = self.sim_cycle()
        dut.rst_n.value = 1
        self.started = time.time()
        self.sim_started = self.cycle
        cocotb.start_soon(self._port_loop())
        cocotb.start_soon(self._watch_drops())
        await RisingEdge(dut.clk)

    def sim_cycle(self):
        from cocotb.utils import get_sim_time
        return int(get_sim_time("ps")) // CLOCK_PERIOD_PS

    async def reset(self, cycles=8):
        """Pulse reset; the driven valids stay as they are across it.

        Return the first cycle out of reset.
        """
        async with self.apb_lock:
            return await self._reset(cycles)

    async def _reset(self, cycles):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        return self.sim_cycle() + 1

    async def reset_with_access(self, cycles=8, register=REG_MODE, offer=True):
        """Reset in mid-traffic and access every port in the first cycle after it.

        With offer low, only the APB read is made in that cycle, and the
        cell and request ports carry whatever the traffic drives.
        Return (first cycle, flags seen in it, APB read value, APB wait cycles).
        """
        async with self.apb_lock:
            return await self._reset_with_access(cycles, register, offer)

    async def _reset_with_access(self, cycles, register, offer=True):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(cycles - 1):
            await RisingEdge(dut.clk)
        if offer:
            self.force_access()
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        first = self.sim_cycle() + 1
        self.first_flags = None
        self.watch_cycle = first
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = register
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        waits = 0
        while True:
            await RisingEdge(dut.clk)
            if int(dut.apb_pready.value):
                value = int(dut.apb_prdata.value)
                break
            waits += 1
            if waits > 100:
                value = None
                break
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        return first, self.first_flags, value, waits

    async def reset_every_port(self, cycles=8, register=REG_ID):
        """Reset with every input port busy, then access each one in the first cycle after it.

        A cell and a request are offered and an APB read is held in its
        access phase through the reset. The memory pushes an R beat and a B
        that arrive in the first cycle after reset. Return (first cycle,
        flags seen in it, (RVALID, BVALID) seen in it, APB read value, APB
        wait cycles).
        """
        async with self.apb_lock:
            dut = self.dut
            await RisingEdge(dut.clk)
            dut.rst_n.value = 0
            self.force_access()
            dut.apb_psel.value = 1
            dut.apb_penable.value = 1
            dut.apb_pwrite.value = 0
            dut.apb_paddr.value = register
            for _ in range(cycles - 1):
                await RisingEdge(dut.clk)
            await ReadWrite()
            self.shim.inject_first_cycle()
            await RisingEdge(dut.clk)
            dut.rst_n.value = 1
            first = self.sim_cycle() + 1
            self.first_flags = None
            self.first_responses = None
            self.watch_cycle = first
            dut.apb_penable.value = 0
            await RisingEdge(dut.clk)
            dut.apb_penable.value = 1
            waits = 0
            value = None
            while waits <= 100:
                await RisingEdge(dut.clk)
                if int(dut.apb_pready.value):
                    value = int(dut.apb_prdata.value)
                    break
                waits += 1
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
            return first, self.first_flags, self.first_responses, value, waits

    async def set_page_limit(self, limit):
        """Write PAGE_LIMIT while the buffer is drained, which clears the block
        like a mode change, and hold the memory's address check to it."""
        async def apply():
            seen = await self.read_register(REG_PAGE_LIMIT)
            if seen != limit & 0xFFFF:
                raise TestFailure(f"[{self.seed}] PAGE_LIMIT write of {limit} reads back {seen}")
            self.page_limit = limit
            self.shim.configure(self.model.mode, page_limit=min(limit, self.page_count))
        await self._clear_sequence(REG_PAGE_LIMIT, limit, apply)

    async def apb_write_now(self, address, value):
        """Write a register by hand; return the cycle of the access phase that completes it."""
        async with self.apb_lock:
            return await self._apb_write_now(address, value)

    async def _apb_write_now(self, address, value):
        dut = self.dut
        await RisingEdge(dut.clk)
        await self.apb_write_phases(address, value)
        done = self.sim_cycle()
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        return done

    async def apb_write_phases(self, address, value, in_access=None, max_waits=None):
        """Drive the setup and access phases of one APB write, from the current cycle.

        The caller holds apb_lock, starts in the cycle meant for the setup
        phase, and lowers PSEL or starts the next transfer itself. in_access
        is called at the start of the access phase. Return (access cycle,
        wait states); the transfer is left open once max_waits is exceeded.
        """
        dut = self.dut
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 1
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = value
        dut.apb_pstrb.value = 0xF
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        if in_access is not None:
            in_access()
        access = self.sim_cycle()
        waits = 0
        while True:
            await RisingEdge(dut.clk)
            if int(dut.apb_pready.value):
                return access, waits
            waits += 1
            if max_waits is not None and waits > max_waits:
                return access, waits

    async def flush_queue(self, queue, traffic=None, probes=3, timeout=20000):
        """Flush a queue, probe it while the flush runs, and wait for the end.

        The queue must be out of the traffic (reserved in a Directed
        traffic) from the write on. A cell and a request for the queue are
        offered in each of the first probe cycles of the flush, and both
        must be refused. Return (write cycle, end cycle seen).
        """
        write_cycle = await self.apb_write_now(REG_FLUSH, (1 << 31) | queue)
        self.arm_flush(queue, write_cycle + 1)
        if traffic is not None:
            for offset in range(probes):
                traffic.arrivals[write_cycle + 2 + offset] = queue
                traffic.departures[write_cycle + 2 + offset] = queue
        limit = self.cycle + timeout
        while await self.read_register(REG_FLUSH) >> 31:
            if self.cycle > limit:
                raise TestFailure(self.failure_text(f"flush of queue {queue} written in cycle "
                                                    f"{write_cycle} still running at cycle {limit}"))
            await self.wait_cycles(8)
        ended = self.cycle
        self.flushes += 1
        self.model.end_flush(queue)
        return write_cycle, ended

    def arm_flush(self, queue, cycle):
        """Apply a flush start to the model at the start of the given cycle."""
        self.flush_at = (queue, cycle)

    def force_access(self):
        """Offer a cell and a request now if the traffic has none pending."""
        dut = self.dut
        if not self.s_valid:
            self.cell = self.make_cell(0)
            dut.s_axis_tdata.value = self.cell[3]
            dut.s_axis_tdest.value = 0
            dut.s_axis_tuser.value = self.cell[2]
            dut.s_axis_tvalid.value = 1
            self.s_valid = True
        if not self.deq_valid:
            dut.deq_queue.value = 0
            dut.deq_valid.value = 1
            self.deq_queue = 0
            self.deq_valid = True

    def on_reset(self):
        """Forget everything buffered; called for the first cycle seen in reset."""
        self.model.reset()
        self.model.mode = MODES[0]
        self.available.resize(MODES[0].queues)
        self.scoreboard.restart()
        self.shim.configure(MODES[0], 0, PAGE_COUNT)
        self.waiting_valid = True
        self.resets += 1
        self.page_limit = PAGE_COUNT

    # Data of the cells
    def make_cell(self, queue):
        self.key = (self.key + 1) & KEY_MASK
        data = (self.rng.getrandbits(1024 - 48) << 48) | (queue << KEY_BITS) | self.key
        tag = self.rng.getrandbits(16)
        return (self.key, queue, tag, data)

    def serial_of(self, data, user, cycle, address):
        cell = self.cells_by_key.get(data & KEY_MASK)
        if cell is None or cell.data != data:
            self.problem(cycle, None, "DRAM write of a cell that was never stored",
                         f"data key {data & KEY_MASK} at 0x{address:x}")
            return None
        if cell.tag != user:
            self.problem(cycle, cell.queue, f"WUSER of cell {cell.serial}: tag 0x{cell.tag:04x}",
                         f"0x{user:04x}")
        return cell.serial

    def poison_oracle(self, cell):
        return self.shim.is_poisoned(cell)

    def poisoned_payloads(self, cell):
        return self.shim.poisoned_payloads(cell)

    def problem(self, cycle, queue, expected, seen):
        self.scoreboard.fail("environment", cycle, queue, expected, seen, force=True)

    # Per-cycle port driver and monitor
    async def _port_loop(self):
        dut = self.dut
        flags_handle = dut.tb_flags
        edge = RisingEdge(dut.clk)
        model = self.model
        scoreboard = self.scoreboard
        available = self.available
        next_report = self.cycle + self.progress_every
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            flags = int(flags_handle.value)
            if not flags & FLAG_RESET_N:
                if not self.in_reset:
                    self.in_reset = True
                    self.on_reset()
                self.check_quiet_in_reset(cycle, flags)
            else:
                self.in_reset = False
                if self.flush_at is not None and cycle == self.flush_at[1]:
                    self.model.start_flush(self.flush_at[0], cycle)
                    self.available.forget(self.flush_at[0])
                    self.flush_at = None
                if cycle == self.watch_cycle:
                    self.first_flags = flags
                    self.first_responses = (int(dut.m_axi_rvalid.value), int(dut.m_axi_bvalid.value))
                if flags & RESPONSE_READY != RESPONSE_READY:
                    self.response_ready_low += 1
                    if self.first_response_ready_low is None:
                        self.first_response_ready_low = cycle
                if self.s_valid and flags & FLAG_S_READY:
                    self.cell_accepted(cycle)
                if flags & FLAG_DEQ_READY:
                    # Advance cycles as the replenisher counts them
                    if model.in_line or self.deq_valid:
                        self.events += 1
                    if self.deq_valid:
                        model.step(cycle, self.deq_queue)
                        self.deq_valid = False
                    else:
                        model.step(cycle)
                elif self.ready_run >= STALL_GRACE and not self.allow_stall:
                    self.stall_cycles += 1
                    if self.first_stall is None:
                        self.first_stall = cycle
                if flags & FLAG_M_VALID:
                    if self.waiting_valid:
                        scoreboard.output_valid(cycle)
                        self.waiting_valid = False
                    if self.m_ready:
                        scoreboard.output_transfer(cycle, int(dut.m_axis_tdata.value),
                                                   int(dut.m_axis_tdest.value),
                                                   int(dut.m_axis_tuser.value))
                        self.waiting_valid = True
                elif not self.waiting_valid:
                    scoreboard.fail("TVALID dropped", cycle, None, "TVALID held until TREADY",
                                    "TVALID low")
                    self.waiting_valid = True
            self.drive_next(cycle + 1)
            if cycle >= next_report:
                next_report += self.progress_every
                self.report_progress()

    def check_quiet_in_reset(self, cycle, flags):
        """Every ready and valid output is low while reset is asserted."""
        dut = self.dut
        high = [name for name, bit in (("s_axis_tready", FLAG_S_READY), ("deq_ready", FLAG_DEQ_READY),
                                       ("m_axis_tvalid", FLAG_M_VALID), ("rready", FLAG_R_READY),
                                       ("bready", FLAG_B_READY)) if flags & bit]
        for name in ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "apb_pready"):
            if int(getattr(dut, name).value):
                high.append(name)
        if high:
            self.reset_faults += 1
            if self.first_reset_fault is None:
                self.first_reset_fault = (cycle, ", ".join(high))

    def cell_accepted(self, cycle):
        key, queue, tag, data = self.cell
        result = self.model.accept_cell(cycle, queue, tag, data)
        if isinstance(result, str):
            self.drops[result] = self.drops.get(result, 0) + 1
        else:
            self.cells_by_key[key] = result
            if queue < len(self.available.count):
                self.available.stored(cycle, queue)
        self.s_valid = False

    def drive_next(self, cycle):
        dut = self.dut
        traffic = self.traffic
        if not self.s_valid:
            queue = traffic.arrival(cycle) if traffic is not None else None
            if queue is None:
                if self.cell is not None:
                    dut.s_axis_tvalid.value = 0
                    self.cell = None
            else:
                self.cell = self.make_cell(queue)
                dut.s_axis_tdata.value = self.cell[3]
                dut.s_axis_tdest.value = queue
                dut.s_axis_tuser.value = self.cell[2]
                dut.s_axis_tvalid.value = 1
                self.s_valid = True
        if not self.deq_valid:
            queue = None
            if traffic is not None:
                self.available.advance(cycle)
                queue = traffic.departure(cycle, self.available)
            if queue is None:
                if self.deq_queue is not None:
                    dut.deq_valid.value = 0
                    self.deq_queue = None
            else:
                if queue < len(self.available.count) and self.available.count[queue] > 0:
                    self.available.claim(queue)
                dut.deq_queue.value = queue
                dut.deq_valid.value = 1
                self.deq_queue = queue
                self.deq_valid = True
        if self.tready_pattern is not None:
            ready = next(self.tready_pattern)
            if ready != self.m_ready:
                dut.m_axis_tready.value = int(ready)
                self.m_ready = ready
        self.ready_run = self.ready_run + 1 if self.m_ready else 0

    def set_tready(self, pattern):
        """Use an iterator of booleans for TREADY, or None for always high."""
        self.tready_pattern = pattern
        if pattern is None and not self.m_ready:
            self.dut.m_axis_tready.value = 1
            self.m_ready = True

    def report_progress(self):
        elapsed = time.time() - self.started
        cycles = self.cycle - self.sim_started
        sb = self.scoreboard
        self.log.info(
            f"[{self.seed}] cycle {self.cycle}: cells {self.model.counts['cells_stored']}, "
            f"requests {self.model.counts['requests_accepted']}, outputs {sb.outputs}, "
            f"backlog {self.available.backlog}, failures {sb.failure_count}, "
            f"stalls {self.stall_cycles}, AR {self.shim.counts['read_bursts']}, "
            f"AW {self.shim.counts['write_bursts']}, {cycles / max(elapsed, 1e-6):.0f} cycles/s")
        if sb.failure_count > sb.max_failures and not self.aborted:
            self.log.error(f"[{self.seed}] more than {sb.max_failures} failures, stopping the traffic")
            self.aborted = True
            self.traffic = None

    # Running traffic
    async def run(self, traffic, cycles=None, until=None, timeout=None):
        """Drive traffic until it is done or for a number of cycles."""
        self.traffic = traffic
        if hasattr(traffic, "start"):
            traffic.start = self.cycle
        if cycles is not None:
            await self.wait_cycles(cycles)
            return
        limit = self.cycle + (timeout or 10_000_000)
        while not until() and not self.aborted:
            await RisingEdge(self.dut.clk)
            if self.cycle > limit:
                raise TestFailure(self.failure_text(f"traffic did not finish by cycle {limit}"))

    async def wait_cycles(self, cycles):
        target = self.cycle + cycles
        while self.cycle < target:
            await RisingEdge(self.dut.clk)

    async def drain(self, timeout=None):
        """Wait until every cell was requested and every output left."""
        mode = self.model.mode
        limit = self.cycle + (timeout or (4 * mode.cell_delay + 2 * self.available.backlog + 20000))
        while not self.aborted:
            arrivals_done = self.traffic is None or getattr(self.traffic, "arrivals_done",
                                                            lambda c: True)(self.cycle)
            if (arrivals_done and not self.s_valid and not self.deq_valid
                    and self.available.backlog == 0 and self.model.pending_outputs() == 0):
                break
            if self.cycle > limit:
                self.log.error(f"[{self.seed}] drain timed out at cycle {self.cycle}: backlog "
                               f"{self.available.backlog}, outputs pending {self.model.pending_outputs()}")
                break
            await RisingEdge(self.dut.clk)
        self.traffic = None

    # Registers
    async def read_register(self, address):
        async with self.apb_lock:
            value = await self.apb.read(address)
        return int.from_bytes(value, "little") if isinstance(value, (bytes, bytearray)) else int(value)

    async def write_register(self, address, value):
        async with self.apb_lock:
            await self.apb.write(address, value)

    async def _watch_drops(self, period=2000):
        """Poll the loss counters so that a failure report can say when losses began."""
        names = ("DROP_TAIL_OVERFLOW", "DROP_BUFFER_FULL", "HEAD_MISSES")
        last = dict.fromkeys(names, 0)
        previous = self.cycle
        while True:
            await self.wait_cycles(period)
            if self.in_reset or self.resets != self.watch_resets:
                self.watch_resets = self.resets
                last = dict.fromkeys(names, 0)
                previous = self.cycle
                continue
            for name in names:
                value = await self.read_register(COUNTER_ADDRESS[name])
                if value > last[name]:
                    if name not in self.first_loss:
                        self.first_loss[name] = (previous, self.cycle)
                        self.log.warning(f"[{self.seed}] {name} rose to {value} between cycles "
                                         f"{previous} and {self.cycle}")
                    last[name] = value
            previous = self.cycle

    async def wait_idle(self, timeout=20000):
        limit = self.cycle + timeout
        while not await self.read_register(REG_STATUS) & 1:
            if self.cycle > limit:
                raise TestFailure(f"[{self.seed}] STATUS idle not set by cycle {limit}")
            await self.wait_cycles(8)

    async def set_mode(self, mode):
        """Change the mode while the buffer is drained and no traffic is offered."""
        async def apply():
            seen = await self.read_register(REG_MODE) & 3
            if seen != mode:
                raise TestFailure(f"[{self.seed}] MODE write of {mode} reads back {seen}")
            self.model.set_mode(mode)
            self.available.resize(MODES[mode].queues)
            self.shim.configure(MODES[mode])
        await self._clear_sequence(REG_MODE, mode, apply)

    async def _clear_sequence(self, address, value, apply):
        """Write MODE or PAGE_LIMIT with the buffer drained and no traffic
        offered, wait out the clear, and apply the change to the testbench."""
        traffic = self.traffic
        self.traffic = None
        await self.wait_cycles(2)
        await self.wait_idle()
        self.allow_stall = True
        await self.write_register(address, value)
        limit = self.cycle + 1000
        while await self.read_register(REG_STATUS) & 2:
            if self.cycle > limit:
                raise TestFailure(f"[{self.seed}] clear still running at cycle {limit}")
        await apply()
        await self.wait_cycles(4)
        self.allow_stall = False
        self.ready_run = 0
        self.traffic = traffic

    async def read_counters(self):
        values = {}
        for name in COUNTERS:
            values[name] = await self.read_register(COUNTER_ADDRESS[name])
        return values

    def expected_counters(self):
        model = self.model.counts
        shim = self.shim.counts
        sb = self.scoreboard
        return {
            "CELLS_ACCEPTED": model["cells_accepted"],
            "CELLS_DEPARTED": sb.real_outputs,
            "DROP_INVALID": model["drop_invalid"],
            "DROP_FLUSHING": model["drop_flushing"],
            "DROP_TAIL_OVERFLOW": 0,
            "DROP_BUFFER_FULL": model["drop_buffer_full"],
            "REQUESTS_ACCEPTED": model["requests_accepted"],
            "REFUSED_EMPTY": model["refused_empty"],
            "REFUSED_INVALID": model["refused_invalid"],
            "REFUSED_FLUSHED": model["refused_flushed"],
            "HEAD_MISSES": 0,
            "POISONED_SENT": sb.poisoned_outputs,
            "READ_SLVERR": shim["read_slverr"],
            "READ_DECERR": shim["read_decerr"],
            "WRITE_SLVERR": shim["write_slverr"],
            "WRITE_DECERR": shim["write_decerr"],
            "CONTRACT_VIOLATIONS": shim["unknown_ids"],
            "LATE_RESPONSES": shim["late_beats"] + shim["late_b"],
            "READ_BURSTS": shim["read_bursts"],
            "WRITE_BURSTS": shim["write_bursts"],
            "FLUSHES": self.flushes,
            "MODE_REFUSED": self.mode_writes_refused,
            "READ_TIMEOUTS": shim["dropped_bursts"] + shim["short_bursts"] + shim["late_bursts"],
            "WRITE_TIMEOUTS": shim["dropped_b"],
        }

    def check_fixed_delay(self, required=False):
        """Fail on any request-to-cell delay other than the mode's fixed delay."""
        delays = dict(sorted(self.scoreboard.delay_counts.items()))
        expected = self.model.mode.cell_delay
        wrong = {delay: count for delay, count in delays.items() if delay != expected}
        if wrong:
            self.scoreboard.fail("fixed delay", self.cycle, None, f"every delay {expected}",
                                 f"other delays {dict(list(wrong.items())[:8])}", force=True)
        if required and not delays:
            self.problem(self.cycle, None, "outputs with a measured delay", "none")
        return delays

    async def check_end(self, drained=True, counters=True, skip=(), quiet=400):
        """Final checks: outputs, contract, counters, occupancy and high-water marks."""
        await self.wait_cycles(quiet)
        if not self.aborted:
            self.scoreboard.finish(self.cycle)
        report = []
        if counters:
            seen = await self.read_counters()
            expected = self.expected_counters()
            for name in COUNTERS:
                want = expected[name]
                if want is None or name in skip:
                    report.append(f"{name}={seen[name]} (not checked)")
                    continue
                if seen[name] != want & 0xFFFFFFFF:
                    self.problem(self.cycle, None, f"{name} {want}", f"{seen[name]}")
            report.append(", ".join(f"{k} {v}" for k, v in seen.items() if v))
        tail_high = await self.read_register(REG_TAIL_HIGH_WATER)
        head_high = await self.read_register(REG_HEAD_HIGH_WATER)
        self.tail_high = tail_high
        self.head_high = head_high
        head_bound = self.model.mode.head_bound
        tail_bound = self.model.mode.tail_bound
        # A run that fills the tail on purpose, with no page allowed, is held to the SRAM size
        exhausted = self.model.counts["drop_buffer_full"] > 0
        if exhausted:
            tail_bound = SLOTS
        for name, value, bound in (("TAIL_HIGH_WATER", tail_high, tail_bound),
                                   ("HEAD_HIGH_WATER", head_high, head_bound)):
            if value > bound:
                self.problem(self.cycle, None, f"{name} at most {bound}", f"{value}")
        if drained:
            await self.check_drained()
            status = await self.read_register(REG_STATUS)
            if not status & 1:
                self.problem(self.cycle, None, "STATUS idle after draining", f"0x{status:x}")
            for queue in range(self.model.mode.queues):
                value = await self.read_register(REG_QUEUE_OCCUPANCY + 4 * queue)
                if value:
                    self.problem(self.cycle, queue, "QUEUE_OCCUPANCY 0 after draining", f"{value}")
        for cycle, text in self.shim.model_late:
            self.scoreboard.fail("testbench memory model late", cycle, None,
                                 "every read within its deadline", text, force=True)
        for cycle, text in self.shim.violations:
            self.scoreboard.fail("memory contract", cycle, None, "manager keeps the contract", text,
                                 force=True)
        for name, (begin, end) in self.first_loss.items():
            if name == "DROP_BUFFER_FULL" and exhausted:
                continue
            # Put the first loss ahead of the output mismatches that follow from it
            self.scoreboard.failure_count += 1
            self.scoreboard.failures.insert(0, Failure(
                "first loss", end, None, f"{name} 0 (checked every 2,000 cycles)",
                f"first rise between cycles {begin} and {end}"))
        if self.reset_faults:
            cycle, names = self.first_reset_fault
            self.scoreboard.fail("output during reset", cycle, None,
                                 "every ready and valid output low while rst_ni is low",
                                 f"{names} high, in {self.reset_faults} cycles", force=True)
        if self.response_ready_low:
            self.scoreboard.fail("RREADY/BREADY low", self.first_response_ready_low, None,
                                 "RREADY and BREADY high outside reset",
                                 f"low in {self.response_ready_low} cycles", force=True)
        if self.stall_cycles:
            self.scoreboard.fail("deq_ready low", self.first_stall, None,
                                 f"deq_ready high while TREADY was high for {STALL_GRACE} cycles",
                                 f"{self.stall_cycles} low cycles", force=True)
        self.log.info(f"[{self.seed}] outputs {self.scoreboard.outputs}, real "
                      f"{self.scoreboard.real_outputs}, poisoned {self.scoreboard.poisoned_outputs}; "
                      f"{self.scoreboard.delay_summary()}")
        self.log.info(f"[{self.seed}] high water: tail {tail_high} (bound {tail_bound}), "
                      f"head {head_high} (bound {head_bound})")
        self.log.info(f"[{self.seed}] memory: {self.shim.summary()}")
        self.report_latency_cover()
        for line in report:
            self.log.info(f"[{self.seed}] counters: {line}")
        if self.scoreboard.failure_count:
            raise TestFailure(self.failure_text("checks failed"))
        if self.aborted:
            raise TestFailure(self.failure_text("stopped early"))

    async def check_drained(self):
        """Tail and head empty and every page back on the free list, read through APB.

        The reclaim walks return one slot per cycle and released pages wait
        for earlier reads, so the values are polled for a bounded time.
        """
        want = {"TAIL_OCCUPANCY": 0, "HEAD_OCCUPANCY": 0,
                "FREE_PAGES": min(self.page_limit, self.page_count)}
        address = {"TAIL_OCCUPANCY": REG_TAIL_OCCUPANCY, "HEAD_OCCUPANCY": REG_HEAD_OCCUPANCY,
                   "FREE_PAGES": REG_FREE_PAGES}
        start = self.cycle
        while True:
            seen = {name: await self.read_register(address[name]) for name in want}
            if seen == want or self.cycle - start > SETTLE_CYCLES:
                break
            await self.wait_cycles(100)
        for name, value in seen.items():
            if value != want[name]:
                self.problem(self.cycle, None, f"{name} {want[name]} within {SETTLE_CYCLES} cycles "
                             "of draining", f"{value}")
        self.log.info(f"[{self.seed}] after draining: " + ", ".join(f"{k} {v}" for k, v in seen.items())
                      + f", settled in {self.cycle - start} cycles")
        return seen

    def report_latency_cover(self):
        """Read the cover checker's figures, which it prints itself at the end of the run."""
        try:
            checker = self.dut.u_pbm_top.u_cover_checker
            self.latency_cover = int(checker.worst_q.value)
            self.latency_cover_over = int(checker.over_q.value)
        except (AttributeError, ValueError) as error:
            self.problem(self.cycle, None, "the cover checker's figures readable", f"{error!r}")

    def failure_text(self, headline):
        sb = self.scoreboard
        kinds = {}
        for failure in sb.failures:
            kinds.setdefault(failure.kind, []).append(failure)
        summary = ", ".join(f"{kind} {len(group)}" for kind, group in kinds.items())
        lines = [f"[{self.seed}] {headline}: {sb.failure_count} failures ({summary})"]
        lines += [failure.line(self.seed) for failure in sb.failures[:30]]
        # Show the first of every kind that the list above cut off
        shown = set(id(failure) for failure in sb.failures[:30])
        lines += [group[0].line(self.seed) for group in kinds.values() if id(group[0]) not in shown]
        text = "\n".join(lines)
        path = os.environ.get("PBM_FAILURE_LOG")
        if path:
            with open(path, "a") as handle:
                handle.write(text + "\n")
        return text


def fill_cycles(mode, blocks_per_queue=4):
    """Cycles of line-rate arrivals that give every queue a few blocks on average."""
    return int(blocks_per_queue * mode.block * mode.queues / 0.977)


class TailReads:
    """Counts the tail reads of retained copies, which only claims make."""

    def __init__(self, dut):
        self.dut = dut
        self.slot_reads = 0

    async def run(self):
        top = self.dut.u_pbm_top
        valid = top.tail_read_valid
        request = top.tail_read
        mode_bit = len(request) - 1
        while True:
            await RisingEdge(self.dut.clk)
            if int(valid.value) and (int(request.value) >> mode_bit) & 1:
                self.slot_reads += 1

    def summary(self, env):
        """Claimed and re-read shares of the cells stored so far."""
        cells = max(env.model.counts["cells_stored"], 1)
        claimed = env.shim.claimed_blocks()
        return (f"blocks written {env.shim.counts['write_bursts']}, claimed {claimed}: "
                f"{claimed * env.model.mode.block / cells:.2%} of {cells} cells; tail re-reads "
                f"{self.slot_reads} ({self.slot_reads / cells:.2%} of cells)")


async def run_case(dut, seed, mode, pattern, run_cycles, fill=None, shim=None, tready=None,
                   fixed_delay=True, counters=True, setup=None, skip=(), before_end=None):
    """Reset, choose the mode, fill, run both directions, drain and check."""
    from pbm_traffic import Phases

    env = PbmEnv(dut, seed, mode=0, shim=shim)
    await env.start()
    if mode:
        await env.set_mode(mode)
    if setup is not None:
        await setup(env)
    mode_params = MODES[mode]
    if fill is None:
        fill = fill_cycles(mode_params)
    traffic = Phases(pattern(mode_params.queues, env.rng), fill, run_cycles)
    env.log.info(f"[{seed}] mode {mode}, {traffic.pattern.name}: fill {fill} cycles, run "
                 f"{run_cycles} cycles, D {mode_params.delay_entries}")
    if tready is not None:
        env.set_tready(tready(env))
    await env.run(traffic, until=lambda: traffic.arrivals_done(env.cycle),
                  timeout=fill + run_cycles + 10)
    env.traffic = traffic
    await env.drain()
    env.set_tready(None)
    if fixed_delay:
        env.check_fixed_delay()
    if before_end is not None and not env.aborted:
        before_end(env)
    await env.check_end(drained=not env.aborted, counters=counters, skip=skip)
    return env
