# Memory port unit tests

import os
import random
import zlib
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge
from cocotbext.axi.memory import Memory

# Figures from the specification
CELL_BYTES = 128
PAGE_BYTES = 65536
SPAN_BITS = 31
SLOT_BITS = 12
SLOTS = 4096
MAX_BLOCK_CELLS = 16
READ_IDS = 32
# Reads accepted and not yet retired, at most
RETIRE_RING = 2 * READ_IDS
WRITE_RECORDS = 32
QUARANTINE_CYCLES = 129
READ_DEADLINE = 128
READ_GRACE = 16
WRITE_DEADLINE = 64
WRITE_GRACE = 16
ACCEPT_STALL_LIMIT = 16
BLOCK_CELLS = {0: 8, 1: 16, 2: 4}
PAGE_BLOCKS = {0: 64, 1: 32, 2: 128}
PAGES = 32768
DRAM_BASE_BITS = 9

# Fixed latencies of this implementation: a landing two cycles after its R
# beat, a write response two cycles after its B or one after its time-out
# (and one after the previous response), reports within three cycles
LANDING_LATENCY = 2
RESPONSE_LATENCY = 2
REPORT_LAG = 3

# Last beat taken up to READ_LAST_ALLOWED cycles after ARVALID still lands;
# synthesized beats land no earlier than SYNTH_EARLIEST cycles after it
READ_LAST_ALLOWED = READ_DEADLINE + READ_GRACE
SYNTH_EARLIEST = READ_LAST_ALLOWED + 3
# B taken up to WRITE_LAST_ALLOWED cycles after the later of the AW handshake
# and the last W beat still counts
WRITE_LAST_ALLOWED = WRITE_DEADLINE + WRITE_GRACE

OKAY, SLVERR, DECERR = 0, 2, 3

# Retired reads are counted modulo the width of read_retired_o
READ_SEQ_MODULUS = 1 << 16

EVENT_NAMES = (
    "read_burst",
    "write_burst",
    "read_slverr",
    "read_decerr",
    "write_slverr",
    "write_decerr",
    "contract_violation",
    "late_response",
    "read_timeout",
    "write_timeout",
)


def seed_of(name):
    """Combine the test's own seed name with the run's seed name, if any."""
    run_seed = os.environ.get("PBM_SEED_NAME")
    text = f"{name}-{run_seed}" if run_seed else name
    return text, zlib.crc32(text.encode())


def bit(handle):
    return int(handle.value)


def word(handle):
    return handle.value.to_unsigned()


class CheckError(AssertionError):
    pass


class WriteTxn:
    def __init__(self, serial, queue, page, block, beats):
        self.serial = serial
        self.queue = queue
        self.page = page
        self.block = block
        self.beats = beats
        self.accept_cycle = None
        self.aw_cycle = None
        self.wlast_cycle = None
        self.awid = None
        self.beats_in_cycle = None
        self.b_cycle = None
        self.b_resp = None
        self.timeout_cycle = None
        self.rsp_cycle = None
        self.plan = {}


class ReadTxn:
    def __init__(self, serial, queue, page, block, poison, slots):
        self.serial = serial
        self.queue = queue
        self.page = page
        self.block = block
        self.poison = poison
        self.slots = slots
        self.accept_cycle = None
        self.arid = None
        self.show_cycle = None
        self.ar_cycle = None
        self.done_cycle = None
        self.id_free_cycle = None
        self.retire_cycle = None
        self.plan = {"kind": "normal"}


class ReadRecord:
    """One ARID held by a read, tracked by the rules of the specification."""

    def __init__(self, txn):
        self.txn = txn
        self.state = "active"
        self.landed = 0
        self.closed = False
        self.closed_cycle = None
        self.synth_left = 0


class Bench:
    def __init__(self, dut, seed_name, mode=0):
        self.dut = dut
        self.seed_name, seed = seed_of(seed_name)
        self.rng = random.Random(seed)
        self.mode = mode
        self.b = BLOCK_CELLS[mode]
        self.dram_base = self.rng.randrange(1, 1 << DRAM_BASE_BITS)
        self.cycle = 0
        self.reset_cycle = None
        self.in_reset = True
        self.memory = Memory(size=1 << 40)
        self.tags = {}
        self.expected_events = Counter()
        self.seen_events = Counter()
        self.flush_queue = 0
        self.queue_pool = list(range(8))
        self.slot_cursor = 0
        self.write_serial = 0
        self.read_serial = 0
        self.last_activity = 0
        self.queue_activity = Counter()
        self.check_ready_exact = False
        self.used_positions = set()
        self.log = dut._log
        self.shim = Shim(self)
        self.writer = Writer(self)
        self.reader = Reader(self)
        self.landings = LandingChecker(self)
        self.log.info("seed %s, mode %d, DRAM base 0x%x", self.seed_name, mode, self.dram_base)

    # Helpers
    def fail(self, message):
        raise CheckError(f"cycle {self.cycle}: {message}")

    def quarantine(self, cycle):
        return self.reset_cycle is not None and cycle < self.reset_cycle + QUARANTINE_CYCLES

    def block_address(self, page, block):
        return (self.dram_base << SPAN_BITS) | (page * PAGE_BYTES + block * self.b * CELL_BYTES)

    def cell(self, address):
        data = int.from_bytes(self.memory.read(address, CELL_BYTES), "little")
        return data, self.tags.get(address, 0)

    def preload(self, page, block):
        base = self.block_address(page, block)
        for index in range(self.b):
            address = base + index * CELL_BYTES
            data = self.rng.getrandbits(CELL_BYTES * 8)
            self.memory.write(address, data.to_bytes(CELL_BYTES, "little"))
            self.tags[address] = self.rng.getrandbits(16)

    def take_slots(self):
        slots = []
        for _ in range(MAX_BLOCK_CELLS):
            slots.append(self.slot_cursor)
            self.slot_cursor = (self.slot_cursor + 7) % SLOTS
        return slots

    def new_position(self):
        while True:
            position = (self.rng.randrange(PAGES), self.rng.randrange(PAGE_BLOCKS[self.mode]))
            if position not in self.used_positions:
                self.used_positions.add(position)
                return position

    def random_queue(self):
        return self.rng.choice(self.queue_pool)

    def expect_event(self, name, count=1):
        self.expected_events[name] += count

    def set_flush_queue(self, queue):
        self.flush_queue = queue
        self.dut.flush_queue_i.value = queue
        self.queue_activity[queue] = self.cycle + 1

    def note_activity(self, queue=None):
        self.last_activity = self.cycle
        if queue is not None:
            self.queue_activity[queue] = self.cycle

    # Clock and reset
    async def start(self):
        dut = self.dut
        # Hold reset before the first edge, so that no assertion samples the
        # random state the simulator starts from.
        dut.rst_ni.value = Immediate(0)
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.mode_i.value = self.mode
        dut.dram_base_i.value = self.dram_base
        dut.flush_active_i.value = 1
        dut.flush_queue_i.value = self.flush_queue
        self.shim.idle_inputs()
        self.writer.idle_inputs()
        self.reader.idle_inputs()
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        self.release_reset()

    def release_reset(self):
        # Reset rises in the middle of the current cycle, which is the first
        # cycle after reset.
        self.dut.rst_ni.value = 1
        self.in_reset = False
        self.reset_cycle = self.cycle
        self.log.info("reset released in cycle %d", self.cycle)

    async def apply_reset(self, cycles=4):
        self.dut.rst_ni.value = 0
        self.in_reset = True
        self.shim.on_reset()
        self.writer.on_reset()
        self.reader.on_reset()
        self.landings.on_reset()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            self.check_reset_outputs(self.sample())
        self.release_reset()

    def sample(self):
        dut = self.dut
        return {
            "awvalid": bit(dut.m_axi_awvalid_o),
            "wvalid": bit(dut.m_axi_wvalid_o),
            "bready": bit(dut.m_axi_bready_o),
            "arvalid": bit(dut.m_axi_arvalid_o),
            "rready": bit(dut.m_axi_rready_o),
            "cmd_ready": bit(dut.write_cmd_ready_o),
            "beat_ready": bit(dut.write_beat_ready_o),
            "rsp_valid": bit(dut.write_rsp_valid_o),
            "read_ready": bit(dut.read_cmd_ready_o),
            "landing_valid": bit(dut.landing_valid_o),
            "retired": word(dut.read_retired_o),
            "quiet": bit(dut.flush_quiet_o),
            "idle": bit(dut.idle_o),
            "events": word(dut.events_o),
        }

    # One clock cycle
    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        sample = self.sample()
        self.check_reset_outputs(sample)
        self.shim.drive(sample)
        self.writer.drive(sample)
        self.reader.drive(sample)
        self.writer.check_ready(sample)
        self.reader.check_ready(sample)
        self.shim.observe(sample)
        self.landings.observe(sample)
        self.writer.observe(sample)
        self.reader.observe(sample)
        self.reader.retire()
        self.shim.after_cycle()
        self.count_events(sample)
        self.check_reports(sample)
        if self.cycle % 2000 == 0:
            self.log.info(
                "cycle %d: %d writes answered, %d reads accepted, %d landings",
                self.cycle,
                self.writer.responses,
                self.reader.accepted,
                self.landings.count,
            )

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        if not condition():
            self.fail(f"watchdog: {what} not reached in {limit} cycles")

    def check_reset_outputs(self, sample):
        if self.in_reset:
            for name in ("awvalid", "wvalid", "arvalid", "bready", "rready", "landing_valid", "rsp_valid"):
                if sample[name]:
                    self.fail(f"{name} high during reset")
            if sample["retired"]:
                self.fail(f"read_retired {sample['retired']} during reset")
            return
        since = self.cycle - self.reset_cycle
        if not (sample["bready"] and sample["rready"]):
            self.fail("BREADY or RREADY low outside reset")
        if since < QUARANTINE_CYCLES:
            if sample["awvalid"] or sample["arvalid"]:
                self.fail(f"address issued {since} cycles after reset")
            if sample["cmd_ready"] or sample["read_ready"]:
                self.fail(f"command ready {since} cycles after reset")

    def count_events(self, sample):
        value = sample["events"]
        for index, name in enumerate(EVENT_NAMES):
            if value >> (len(EVENT_NAMES) - 1 - index) & 1:
                self.seen_events[name] += 1

    def check_reports(self, sample):
        if self.in_reset:
            return
        busy_queues = set()
        for txn in self.writer.outstanding():
            if txn.accept_cycle < self.cycle:
                busy_queues.add(txn.queue)
        for txn in self.reader.outstanding():
            if txn.accept_cycle < self.cycle:
                busy_queues.add(txn.queue)
        if busy_queues and sample["idle"]:
            self.fail("idle while a transaction is outstanding")
        # Idle means every read accepted before this cycle shows as retired
        unretired = self.reader.unretired()
        accepted = self.reader.accepted_before(self.cycle)
        if sample["idle"] and sample["retired"] != accepted % READ_SEQ_MODULUS:
            self.fail(f"idle with read_retired {sample['retired']} after {accepted} reads accepted")
        if self.flush_queue in busy_queues and sample["quiet"]:
            self.fail(f"flush quiet while queue {self.flush_queue} has a transaction outstanding")
        settled = self.cycle - self.last_activity > REPORT_LAG
        offering = self.writer.offering() or self.reader.offering()
        if not busy_queues and not unretired and settled and not offering and not sample["idle"]:
            self.fail("not idle with nothing outstanding")
        queue_settled = self.cycle - self.queue_activity[self.flush_queue] > REPORT_LAG
        if self.flush_queue not in busy_queues and queue_settled and not sample["quiet"]:
            self.fail(f"flush not quiet for queue {self.flush_queue} with nothing outstanding")

    async def drain(self, limit=4000):
        def finished():
            return (
                not self.writer.pending
                and self.writer.cmd is None
                and not self.writer.beat_queue
                and self.writer.beat is None
                and not list(self.writer.outstanding())
                and not self.reader.pending
                and self.reader.cmd is None
                and not list(self.reader.outstanding())
                and not self.reader.unretired()
                and self.landings.empty()
                and self.shim.quiet()
            )

        await self.run_until(finished, limit, "drained traffic")
        await self.run(REPORT_LAG + 5)

    def finish(self):
        self.landings.check_empty()
        self.shim.check_pairs()
        for name in EVENT_NAMES:
            if self.seen_events[name] != self.expected_events[name]:
                self.fail(
                    f"event {name}: counted {self.seen_events[name]}, "
                    f"expected {self.expected_events[name]}"
                )
        self.log.info(
            "passed: %d write responses, %d reads, %d landings, events %s",
            self.writer.responses,
            self.reader.accepted,
            self.landings.count,
            dict(sorted(self.seen_events.items())),
        )


class Writer:
    """Tail writer side: write commands, their beats, and the responses."""

    def __init__(self, bench):
        self.bench = bench
        self.pending = deque()
        self.beat_queue = deque()
        self.txns = deque()
        self.cmd = None
        self.beat = None
        self.cmd_idle_chance = 0.3
        self.beat_idle_chance = 0.1
        self.min_gap = 0
        self.last_accept = 0
        self.responses = 0
        self.accepted = 0
        self.stop_cycle = None
        self.last_rsp_cycle = None
        self.max_outstanding = 0

    def idle_inputs(self):
        dut = self.bench.dut
        dut.write_cmd_valid_i.value = 0
        dut.write_cmd_queue_i.value = 0
        dut.write_cmd_page_i.value = 0
        dut.write_cmd_block_i.value = 0
        dut.write_beat_valid_i.value = 0
        dut.write_beat_last_i.value = 0
        dut.write_beat_tag_i.value = 0
        dut.write_beat_data_i.value = 0

    def on_reset(self):
        self.pending.clear()
        self.beat_queue.clear()
        self.txns.clear()
        self.cmd = None
        self.beat = None
        self.stop_cycle = None
        self.last_rsp_cycle = None
        self.idle_inputs()

    def add(self, queue, page, block, plan=None):
        bench = self.bench
        beats = [(bench.rng.getrandbits(CELL_BYTES * 8), bench.rng.getrandbits(16)) for _ in range(bench.b)]
        txn = WriteTxn(bench.write_serial, queue, page, block, beats)
        if plan is not None:
            txn.plan = plan
        bench.write_serial += 1
        self.pending.append(txn)
        return txn

    def outstanding(self):
        return (txn for txn in self.txns if txn.rsp_cycle is None)

    def offering(self):
        return self.cmd is not None or self.beat is not None

    def drive(self, sample):
        bench = self.bench
        dut = bench.dut
        if bench.in_reset:
            return
        paced = bench.cycle - self.last_accept >= self.min_gap
        if self.cmd is None and self.pending and paced and bench.rng.random() >= self.cmd_idle_chance:
            self.cmd = self.pending.popleft()
            dut.write_cmd_valid_i.value = 1
            dut.write_cmd_queue_i.value = self.cmd.queue
            dut.write_cmd_page_i.value = self.cmd.page
            dut.write_cmd_block_i.value = self.cmd.block
        if self.beat is None and self.beat_queue and bench.rng.random() >= self.beat_idle_chance:
            self.beat = self.beat_queue.popleft()
            txn, index = self.beat
            data, tag = txn.beats[index]
            dut.write_beat_valid_i.value = 1
            dut.write_beat_last_i.value = int(index == bench.b - 1)
            dut.write_beat_tag_i.value = tag
            dut.write_beat_data_i.value = data
        dut.write_cmd_valid_i.value = int(self.cmd is not None)
        dut.write_beat_valid_i.value = int(self.beat is not None)
        if self.cmd is not None:
            bench.note_activity(self.cmd.queue)
        if self.beat is not None:
            bench.note_activity(self.beat[0].queue)

    def check_ready(self, sample):
        bench = self.bench
        if bench.in_reset or bench.quarantine(bench.cycle):
            return
        if self.stop_cycle is not None and bench.cycle >= self.stop_cycle and sample["cmd_ready"]:
            bench.fail("write command ready after a write time-out")
        count = sum(1 for txn in self.txns if txn.rsp_cycle is None)
        count -= sample["rsp_valid"]
        self.max_outstanding = max(self.max_outstanding, count)
        if count > WRITE_RECORDS:
            bench.fail(f"{count} writes outstanding")
        if not bench.check_ready_exact or self.stop_cycle is not None:
            return
        # A command may wait a cycle on offer, so only a full table is exact
        if sample["cmd_ready"] and count >= WRITE_RECORDS:
            bench.fail(f"write_cmd_ready with {count} writes outstanding")
        waiting = any(txn.beats_in_cycle is None for txn in self.txns)
        if sample["beat_ready"] != int(waiting):
            bench.fail(f"write_beat_ready {sample['beat_ready']} with beats awaited {waiting}")

    def observe(self, sample):
        bench = self.bench
        dut = bench.dut
        if bench.in_reset:
            return
        if self.cmd is not None and sample["cmd_ready"]:
            txn = self.cmd
            txn.accept_cycle = bench.cycle
            self.last_accept = bench.cycle
            self.txns.append(txn)
            self.accepted += 1
            for index in range(bench.b):
                self.beat_queue.append((txn, index))
            bench.shim.expect_write(txn)
            self.cmd = None
        if self.beat is not None and sample["beat_ready"]:
            txn, index = self.beat
            if index == bench.b - 1:
                txn.beats_in_cycle = bench.cycle
            self.beat = None
        if sample["rsp_valid"]:
            self.take_response()

    def take_response(self):
        bench = self.bench
        dut = bench.dut
        timeout = bit(dut.write_rsp_timeout_o)
        resp = word(dut.write_rsp_resp_o)
        pending = [txn for txn in self.txns if txn.rsp_cycle is None]
        if not pending:
            bench.fail("write response with no write outstanding")
        txn = pending[0]
        txn.rsp_cycle = bench.cycle
        self.responses += 1
        bench.note_activity(txn.queue)
        if txn.b_cycle is not None:
            ready = txn.b_cycle + RESPONSE_LATENCY
            want = (0, txn.b_resp)
        elif txn.timeout_cycle is not None:
            ready = txn.timeout_cycle + 1
            want = (1, SLVERR)
        else:
            bench.fail(f"write {txn.serial}: response without a B or a time-out")
        if self.last_rsp_cycle is not None:
            ready = max(ready, self.last_rsp_cycle + 1)
        self.last_rsp_cycle = bench.cycle
        if (timeout, resp) != want:
            bench.fail(f"write {txn.serial}: response {timeout}/{resp}, expected {want[0]}/{want[1]}")
        if bench.cycle != ready:
            bench.fail(f"write {txn.serial}: response at {bench.cycle}, expected {ready}")


class Reader:
    """Head egress side: read commands."""

    def __init__(self, bench):
        self.bench = bench
        self.pending = deque()
        self.txns = []
        self.cmd = None
        self.idle_chance = 0.3
        # Reads come at most one per block time, as grants do
        self.min_gap = bench.b
        self.last_accept = -bench.b
        self.accepted = 0
        self.max_outstanding = 0
        # In-order retirement since the last reset
        self.retire_index = 0
        self.retired = 0
        self.retired_total = 0
        self.max_retire_backlog = 0
        self.max_unretired = 0
        self.id_holders = []

    def idle_inputs(self):
        dut = self.bench.dut
        dut.read_cmd_valid_i.value = 0
        dut.read_cmd_queue_i.value = 0
        dut.read_cmd_page_i.value = 0
        dut.read_cmd_block_i.value = 0
        dut.read_cmd_poison_i.value = 0
        dut.read_cmd_slots_i.value = 0

    def on_reset(self):
        self.pending.clear()
        self.txns = []
        self.cmd = None
        self.retire_index = 0
        self.retired = 0
        self.id_holders = []
        self.idle_inputs()

    def add(self, queue, page, block, poison=False, plan=None):
        bench = self.bench
        slots = bench.take_slots()
        txn = ReadTxn(bench.read_serial, queue, page, block, int(poison), slots)
        if plan is not None:
            txn.plan = plan
        bench.read_serial += 1
        self.pending.append(txn)
        return txn

    def outstanding(self):
        return (txn for txn in self.txns if txn.done_cycle is None)

    def offering(self):
        return self.cmd is not None

    def accepted_before(self, cycle):
        return sum(1 for txn in self.txns if txn.accept_cycle < cycle)

    def unretired(self):
        return self.retire_index < len(self.txns)

    def ids_held(self, cycle):
        """IDs taken: a read holds its ID until its record is free, retired or not."""
        self.id_holders = [txn for txn in self.id_holders
                           if txn.id_free_cycle is None or txn.id_free_cycle > cycle]
        return len(self.id_holders)

    def unretired_count(self):
        return len(self.txns) - self.retire_index

    def retire(self):
        """Retire the oldest read once its last beat has landed, one read per cycle.

        A read retires in the cycle its last beat lands at the earliest, and
        the count shows it one cycle later.
        """
        bench = self.bench
        if bench.in_reset:
            return
        backlog = sum(1 for txn in self.txns[self.retire_index :] if txn.done_cycle is not None)
        self.max_retire_backlog = max(self.max_retire_backlog, backlog)
        if not self.unretired():
            return
        head = self.txns[self.retire_index]
        if head.done_cycle is None or head.done_cycle > bench.cycle:
            return
        head.retire_cycle = bench.cycle + 1
        self.retire_index += 1
        self.retired += 1
        self.retired_total += 1
        bench.note_activity()

    def check_retired(self, sample):
        bench = self.bench
        if bench.in_reset:
            return
        want = self.retired % READ_SEQ_MODULUS
        if sample["retired"] != want:
            bench.fail(f"read_retired {sample['retired']}, expected {want}")

    def drive(self, sample):
        bench = self.bench
        dut = bench.dut
        if bench.in_reset:
            return
        paced = bench.cycle - self.last_accept >= self.min_gap
        if self.cmd is None and self.pending and paced and bench.rng.random() >= self.idle_chance:
            self.cmd = self.pending.popleft()
            packed = 0
            for index, slot in enumerate(self.cmd.slots):
                packed |= slot << (index * SLOT_BITS)
            dut.read_cmd_valid_i.value = 1
            dut.read_cmd_queue_i.value = self.cmd.queue
            dut.read_cmd_page_i.value = self.cmd.page
            dut.read_cmd_block_i.value = self.cmd.block
            dut.read_cmd_poison_i.value = self.cmd.poison
            dut.read_cmd_slots_i.value = packed
        dut.read_cmd_valid_i.value = int(self.cmd is not None)
        if self.cmd is not None:
            bench.note_activity(self.cmd.queue)

    def check_ready(self, sample):
        bench = self.bench
        self.check_retired(sample)
        if bench.in_reset or bench.quarantine(bench.cycle):
            return
        held = self.ids_held(bench.cycle)
        unretired = self.unretired_count()
        self.max_outstanding = max(self.max_outstanding, held)
        self.max_unretired = max(self.max_unretired, unretired)
        if held > READ_IDS:
            bench.fail(f"{held} read IDs held")
        if unretired > RETIRE_RING:
            bench.fail(f"{unretired} reads not retired")
        if not bench.check_ready_exact:
            return
        free = READ_IDS - held
        room = unretired < RETIRE_RING
        if sample["read_ready"] != int(free > 0 and room):
            bench.fail(f"read_cmd_ready {sample['read_ready']} with {free} IDs free and "
                       f"{unretired} reads not retired")

    def observe(self, sample):
        bench = self.bench
        if bench.in_reset:
            return
        if self.cmd is not None and sample["read_ready"]:
            txn = self.cmd
            txn.accept_cycle = bench.cycle
            self.last_accept = bench.cycle
            self.txns.append(txn)
            self.id_holders.append(txn)
            self.accepted += 1
            bench.shim.expect_read(txn)
            self.cmd = None


class LandingChecker:
    """Checks every landing against the beats the shim returned."""

    def __init__(self, bench):
        self.bench = bench
        self.real = {}
        self.synth = {}
        self.count = 0
        self.synth_count = 0

    def on_reset(self):
        self.real.clear()
        self.synth.clear()

    def expect_real(self, cycle, slot, data, tag, poison, record, index):
        if cycle in self.real:
            self.bench.fail(f"two landings expected in cycle {cycle}")
        self.real[cycle] = (slot, data, tag, poison, record, index)

    def expect_synth(self, slot, earliest, record):
        if slot in self.synth:
            self.bench.fail(f"slot {slot} already awaits a synthesized beat")
        self.synth[slot] = (earliest, record)

    def empty(self):
        return not self.real and not self.synth

    def check_empty(self):
        if self.real:
            self.bench.fail(f"landings never seen in cycles {sorted(self.real)[:4]}")
        if self.synth:
            self.bench.fail(f"synthesized landings never seen for slots {sorted(self.synth)[:4]}")

    def observe(self, sample):
        bench = self.bench
        dut = bench.dut
        expected = self.real.pop(bench.cycle, None)
        if not sample["landing_valid"]:
            if expected is not None:
                bench.fail(f"no landing for slot {expected[0]}")
            return
        slot = word(dut.landing_slot_o)
        poison = bit(dut.landing_poison_o)
        tag = word(dut.landing_tag_o)
        data = word(dut.landing_data_o)
        self.count += 1
        if expected is not None:
            want_slot, want_data, want_tag, want_poison, record, index = expected
            if (slot, poison, tag) != (want_slot, want_poison, want_tag) or data != want_data:
                bench.fail(
                    f"landing slot {slot} poison {poison} tag {tag:#x}, "
                    f"expected slot {want_slot} poison {want_poison} tag {want_tag:#x}"
                    + (" (data differs)" if data != want_data else "")
                )
            if index == bench.b - 1:
                record.txn.done_cycle = bench.cycle
            bench.note_activity(record.txn.queue)
            return
        entry = self.synth.pop(slot, None)
        if entry is None:
            bench.fail(f"unexpected landing for slot {slot}")
        earliest, record = entry
        if bench.cycle < earliest:
            bench.fail(f"synthesized landing for slot {slot} {earliest - bench.cycle} cycles early")
        if not poison or data != 0 or tag != 0:
            bench.fail(f"synthesized landing for slot {slot} not poisoned and zero")
        self.synth_count += 1
        bench.note_activity(record.txn.queue)
        bench.shim.synth_landed(record)


class Shim:
    """AXI subordinate with latency, reordering and faults over a sparse memory."""

    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        # Acceptance stalls, within the contract's limits
        self.aw_stall_chance = 0.1
        self.w_stall_chance = 0.1
        self.ar_stall_chance = 0.1
        self.hold = False
        # Write responses
        self.b_latency = (1, WRITE_DEADLINE - 4)
        self.b_error_chance = 0.0
        self.b_reorder = True
        self.b_with_wlast = 0
        # Read data
        self.r_latency = (2, 40)
        self.r_gap_chance = 0.1
        self.r_error_chance = 0.0
        self.reorder = True
        self.reset_state()

    def reset_state(self):
        self.write_order = deque()
        self.w_beat_index = 0
        self.b_pending = []
        self.late_owed = set()
        self.b_out_of_order = 0
        self.block_waits = []
        self.b_extra = []
        self.b_current = None
        self.read_order = deque()
        self.bursts = {}
        self.records = {}
        self.r_current = None
        self.r_extra = []
        self.ar_show = None
        self.stall = {"aw": 0, "w": 0, "ar": 0}
        self.ready = {"aw": 0, "w": 0, "ar": 0}
        self.write_stop_cycle = None
        self.timeouts = []
        self.w_handshakes = []
        self.w_before_aw = 0

    def on_reset(self):
        self.reset_state()
        self.idle_inputs()

    def idle_inputs(self):
        dut = self.bench.dut
        dut.m_axi_awready_i.value = 0
        dut.m_axi_wready_i.value = 0
        dut.m_axi_arready_i.value = 0
        dut.m_axi_bvalid_i.value = 0
        dut.m_axi_bid_i.value = 0
        dut.m_axi_bresp_i.value = 0
        dut.m_axi_rvalid_i.value = 0
        dut.m_axi_rid_i.value = 0
        dut.m_axi_rdata_i.value = 0
        dut.m_axi_rresp_i.value = 0
        dut.m_axi_rlast_i.value = 0
        dut.m_axi_ruser_i.value = 0

    def quiet(self):
        return (
            not self.b_pending
            and not self.b_extra
            and self.b_current is None
            and self.r_current is None
            and not self.r_extra
            and not any(burst["beats"] for burst in self.bursts.values())
        )

    # Expectations from the command side
    def expect_write(self, txn):
        self.write_order.append(txn)

    def expect_read(self, txn):
        self.read_order.append(txn)

    # Injected traffic
    def inject_r(self, rid, beats, start):
        """Queue a burst of (data, tag, resp, last) beats that no read asked for."""
        self.r_extra.append({"id": rid, "beats": deque(beats), "start": start})

    def inject_b(self, bid, resp, start):
        self.b_extra.append({"id": bid, "resp": resp, "start": start})

    def random_beats(self, count, last_index):
        return [
            (self.rng.getrandbits(CELL_BYTES * 8), self.rng.getrandbits(16), OKAY, int(index == last_index))
            for index in range(count)
        ]

    # Drive inputs for this cycle
    def drive(self, sample):
        bench = self.bench
        dut = bench.dut
        if bench.in_reset:
            return
        for channel in ("aw", "w", "ar"):
            chance = getattr(self, f"{channel}_stall_chance")
            stall = self.rng.random() < chance and self.stall[channel] < ACCEPT_STALL_LIMIT
            self.ready[channel] = int(not stall and not self.hold)
        dut.m_axi_awready_i.value = self.ready["aw"]
        dut.m_axi_wready_i.value = self.ready["w"]
        dut.m_axi_arready_i.value = self.ready["ar"]
        if sample["arvalid"] and self.ar_show is None:
            self.ar_show = bench.cycle
        if self.hold:
            if self.b_current is None:
                dut.m_axi_bvalid_i.value = 0
            if self.r_current is None:
                dut.m_axi_rvalid_i.value = 0
            return
        self.drive_b()
        self.drive_r()

    def drive_b(self):
        bench = self.bench
        dut = bench.dut
        if self.b_current is None:
            self.b_current = self.pick_b()
        if self.b_current is None:
            dut.m_axi_bvalid_i.value = 0
            return
        dut.m_axi_bvalid_i.value = 1
        dut.m_axi_bid_i.value = self.b_current["id"]
        dut.m_axi_bresp_i.value = self.b_current["resp"]

    def pick_b(self):
        bench = self.bench
        now = bench.cycle
        for extra in self.b_extra:
            if extra["start"] <= now:
                self.b_extra.remove(extra)
                return extra
        # A B in the cycle of its own last W beat, which the contract forbids
        wlast_txn = next((item for item in self.write_order if item.wlast_cycle is None), None)
        wlast_now = (
            self.b_with_wlast
            and wlast_txn is not None
            and wlast_txn.aw_cycle is not None
            and self.ready["w"]
            and bit(bench.dut.m_axi_wvalid_o)
            and self.w_beat_index == bench.b - 1
        )
        if wlast_now:
            self.b_with_wlast -= 1
            return {"id": wlast_txn.awid, "resp": OKAY, "start": now}
        ready = [entry for entry in self.b_pending if entry["due"] <= now]
        if not ready:
            return None
        urgent = [entry for entry in ready if entry["deadline"] - now < 8]
        if urgent:
            entry = min(urgent, key=lambda item: item["deadline"])
        elif self.b_reorder:
            entry = self.rng.choice(ready)
        else:
            entry = min(ready, key=lambda item: item["due"])
        self.b_pending.remove(entry)
        return entry

    def drive_r(self):
        bench = self.bench
        dut = bench.dut
        if self.r_current is None:
            self.r_current = self.pick_beat()
        if self.r_current is None:
            dut.m_axi_rvalid_i.value = 0
            return
        rid, data, tag, resp, last = self.r_current
        dut.m_axi_rvalid_i.value = 1
        dut.m_axi_rid_i.value = rid
        dut.m_axi_rdata_i.value = data
        dut.m_axi_rresp_i.value = resp
        dut.m_axi_rlast_i.value = last
        dut.m_axi_ruser_i.value = tag

    def pick_beat(self):
        now = self.bench.cycle
        for extra in self.r_extra:
            if extra["start"] <= now and extra["beats"]:
                data, tag, resp, last = extra["beats"].popleft()
                if not extra["beats"]:
                    self.r_extra.remove(extra)
                return (extra["id"], data, tag, resp, last)
        ready = [burst for burst in self.bursts.values() if burst["beats"] and burst["next"] <= now]
        if not ready:
            return None

        def slack(burst):
            return burst["txn"].show_cycle + READ_DEADLINE - now - len(burst["beats"])

        urgent = [burst for burst in ready if slack(burst) < 8]
        if urgent:
            burst = min(urgent, key=slack)
        elif self.reorder:
            burst = self.rng.choice(ready)
        else:
            burst = min(ready, key=lambda item: item["txn"].show_cycle)
        data, tag, resp, last = burst["beats"].popleft()
        gap = 1
        if burst["pace"] is not None:
            gap = burst["pace"]
        elif self.rng.random() < self.r_gap_chance:
            gap += self.rng.randint(1, 3)
        burst["next"] = now + gap
        return (burst["id"], data, tag, resp, last)

    # Handshakes at the end of this cycle
    def observe(self, sample):
        bench = self.bench
        if bench.in_reset:
            return
        self.expire_reads()
        if sample["awvalid"] and self.ready["aw"]:
            self.take_aw()
        if sample["wvalid"] and self.ready["w"]:
            self.take_w()
        if sample["arvalid"] and self.ready["ar"]:
            self.take_ar()
        for channel, valid_name in (("aw", "awvalid"), ("w", "wvalid"), ("ar", "arvalid")):
            waiting = sample[valid_name] and not self.ready[channel]
            self.stall[channel] = self.stall[channel] + 1 if waiting else 0
        if self.b_current is not None and sample["bready"]:
            bench.note_activity()
            self.take_b(self.b_current)
            self.b_current = None
        if self.r_current is not None and sample["rready"]:
            bench.note_activity()
            self.take_r(self.r_current)
            self.r_current = None

    def after_cycle(self):
        self.expire_writes()

    # Write side
    def take_aw(self):
        bench = self.bench
        dut = bench.dut
        bench.note_activity()
        txn = next((item for item in self.write_order if item.aw_cycle is None), None)
        if txn is None:
            bench.fail("AW with no write command outstanding")
        fields = (
            word(dut.m_axi_awaddr_o),
            word(dut.m_axi_awlen_o),
            word(dut.m_axi_awsize_o),
            word(dut.m_axi_awburst_o),
        )
        want = (bench.block_address(txn.page, txn.block), bench.b - 1, 7, 1)
        if fields != want:
            bench.fail(f"AW {fields}, expected {want}")
        for earlier in self.write_order:
            if earlier is txn:
                break
            same = (earlier.page, earlier.block) == (txn.page, txn.block)
            answered = (earlier.b_cycle is not None and earlier.b_cycle < bench.cycle) or earlier.timeout_cycle is not None
            if same and not answered:
                bench.fail(f"AW of write {txn.serial} while write {earlier.serial} to its block has no response")
        if any(earlier is not txn and (earlier.page, earlier.block) == (txn.page, txn.block) for earlier in self.write_order):
            self.block_waits.append(txn)
        awid = word(dut.m_axi_awid_o)
        holder = self.id_holder(awid)
        if holder is not None:
            bench.fail(f"AWID {awid} of write {txn.serial} is still held by write {holder.serial}")
        txn.awid = awid
        txn.aw_cycle = bench.cycle
        bench.expect_event("write_burst")
        self.write_complete(txn)

    def take_w(self):
        bench = self.bench
        dut = bench.dut
        bench.note_activity()
        txn = next((item for item in self.write_order if item.wlast_cycle is None), None)
        if txn is None:
            bench.fail("W beat with no write command outstanding")
        index = self.w_beat_index
        data = word(dut.m_axi_wdata_o)
        tag = word(dut.m_axi_wuser_o)
        strobe = word(dut.m_axi_wstrb_o)
        last = bit(dut.m_axi_wlast_o)
        want_data, want_tag = txn.beats[index]
        if data != want_data or tag != want_tag:
            bench.fail(f"write {txn.serial} beat {index}: data or tag differs")
        if strobe != (1 << CELL_BYTES) - 1:
            bench.fail("WSTRB not all ones")
        if last != int(index == bench.b - 1):
            bench.fail(f"write {txn.serial} beat {index}: WLAST {last}")
        self.w_handshakes.append(bench.cycle)
        if index == 0 and txn.aw_cycle is None:
            self.w_before_aw += 1
        self.w_beat_index += 1
        if last:
            self.w_beat_index = 0
            txn.wlast_cycle = bench.cycle
            self.write_complete(txn)

    def write_complete(self, txn):
        bench = self.bench
        if txn.aw_cycle is None or txn.wlast_cycle is None:
            return
        base = bench.block_address(txn.page, txn.block)
        for index, (data, tag) in enumerate(txn.beats):
            bench.memory.write(base + index * CELL_BYTES, data.to_bytes(CELL_BYTES, "little"))
            bench.tags[base + index * CELL_BYTES] = tag
        armed = max(txn.aw_cycle, txn.wlast_cycle)
        if txn.plan.get("drop"):
            return
        resp = OKAY
        if self.rng.random() < self.b_error_chance:
            resp = self.rng.choice((SLVERR, DECERR))
        resp = txn.plan.get("resp", resp)
        latency = txn.plan.get("latency", self.rng.randint(*self.b_latency))
        entry = {"id": txn.awid, "resp": resp, "due": armed + latency, "deadline": armed + WRITE_DEADLINE}
        self.b_pending.append(entry)

    def id_holder(self, awid):
        """The outstanding write that holds an AWID: issued, neither applied nor timed out."""
        for txn in self.write_order:
            if txn.awid == awid and txn.rsp_cycle is None and txn.timeout_cycle is None:
                return txn
        return None

    def take_b(self, entry):
        bench = self.bench
        now = bench.cycle
        if bench.quarantine(now):
            bench.expect_event("late_response")
            return
        bid = entry["id"]
        holder = self.id_holder(bid)
        armed = (
            holder is not None
            and holder.b_cycle is None
            and holder.wlast_cycle is not None
            and max(holder.aw_cycle, holder.wlast_cycle) < now
        )
        if armed:
            oldest = next(txn for txn in self.write_order if txn.b_cycle is None and txn.timeout_cycle is None)
            if holder is not oldest:
                self.b_out_of_order += 1
            holder.b_cycle = now
            holder.b_resp = entry["resp"]
            if entry["resp"] == SLVERR:
                bench.expect_event("write_slverr")
            if entry["resp"] == DECERR:
                bench.expect_event("write_decerr")
            return
        if holder is None and bid in self.late_owed:
            self.late_owed.discard(bid)
            bench.expect_event("late_response")
            return
        bench.expect_event("contract_violation")

    def expire_writes(self):
        """Time out every write whose B is past its own deadline."""
        bench = self.bench
        if bench.in_reset:
            return
        for txn in self.write_order:
            if txn.aw_cycle is None or txn.wlast_cycle is None:
                continue
            if txn.b_cycle is not None or txn.timeout_cycle is not None:
                continue
            armed = max(txn.aw_cycle, txn.wlast_cycle)
            if bench.cycle < armed + WRITE_LAST_ALLOWED:
                continue
            txn.timeout_cycle = bench.cycle + 1
            self.timeouts.append(txn)
            self.late_owed.add(txn.awid)
            bench.expect_event("write_timeout")
            if self.write_stop_cycle is None:
                self.write_stop_cycle = bench.cycle + 1
                bench.writer.stop_cycle = bench.cycle + 2
                bench.log.info("write %d timed out, new writes stop", txn.serial)
            else:
                bench.log.info("write %d timed out", txn.serial)

    def check_pairs(self):
        """Every write issued on either channel completes on both."""
        for txn in self.write_order:
            if (txn.aw_cycle is None) != (txn.wlast_cycle is None):
                self.bench.fail(f"write {txn.serial}: AW at {txn.aw_cycle}, last W at {txn.wlast_cycle}")
        if self.w_beat_index:
            self.bench.fail(f"W burst left after {self.w_beat_index} beats")

    # Read side
    def take_ar(self):
        bench = self.bench
        dut = bench.dut
        bench.note_activity()
        if not self.read_order:
            bench.fail("AR with no read command outstanding")
        txn = self.read_order.popleft()
        arid = word(dut.m_axi_arid_o)
        fields = (
            word(dut.m_axi_araddr_o),
            word(dut.m_axi_arlen_o),
            word(dut.m_axi_arsize_o),
            word(dut.m_axi_arburst_o),
        )
        want = (bench.block_address(txn.page, txn.block), bench.b - 1, 7, 1)
        if fields != want:
            bench.fail(f"AR {fields}, expected {want}")
        if arid in self.records:
            bench.fail(f"ARID {arid} reused while outstanding")
        txn.arid = arid
        txn.show_cycle = self.ar_show
        txn.ar_cycle = bench.cycle
        self.ar_show = None
        bench.expect_event("read_burst")
        self.records[arid] = ReadRecord(txn)
        self.bursts[arid] = self.plan_burst(txn)

    def plan_burst(self, txn):
        bench = self.bench
        plan = txn.plan
        kind = plan.get("kind", "normal")
        base = bench.block_address(txn.page, txn.block)
        beats = []
        for index in range(bench.b):
            data, tag = bench.cell(base + index * CELL_BYTES)
            resp = OKAY
            if self.rng.random() < self.r_error_chance:
                resp = self.rng.choice((SLVERR, DECERR))
            beats.append([data, tag, resp, int(index == bench.b - 1)])
        start = txn.ar_cycle + self.rng.randint(*self.r_latency)
        pace = None
        if kind == "drop":
            beats = []
        elif kind == "short":
            beats = beats[: plan["beats"]]
            beats[-1][3] = 0
        elif kind == "early_last":
            beats = beats[: plan["beats"]]
            beats[-1][3] = 1
        elif kind == "no_last":
            beats[-1][3] = 0
        elif kind == "extra":
            beats.append([self.rng.getrandbits(CELL_BYTES * 8), 0x5A5A, OKAY, 1])
            pace = 1
        elif kind == "timed":
            start = txn.show_cycle + plan["last_at"] - (len(beats) - 1)
            pace = 1
        elif kind == "late":
            start = txn.show_cycle + plan["delay"]
            pace = 1
        return {
            "id": txn.arid,
            "txn": txn,
            "beats": deque(tuple(beat) for beat in beats),
            "next": start,
            "pace": pace,
        }

    def take_r(self, beat):
        bench = self.bench
        now = bench.cycle
        rid, data, tag, resp, last = beat
        if bench.quarantine(now):
            bench.expect_event("late_response")
            return
        record = self.records.get(rid)
        if record is None:
            bench.expect_event("contract_violation")
            return
        final = record.landed == bench.b - 1
        if record.state == "active":
            if last == int(final):
                txn = record.txn
                poison = int(txn.poison or resp in (SLVERR, DECERR))
                bench.landings.expect_real(
                    now + LANDING_LATENCY, txn.slots[record.landed], data, tag, poison, record, record.landed
                )
                if resp == SLVERR:
                    bench.expect_event("read_slverr")
                if resp == DECERR:
                    bench.expect_event("read_decerr")
                record.landed += 1
                if final:
                    # Offered again as its last beat is looked up
                    self.release(rid, now + 1)
            else:
                bench.expect_event("contract_violation")
                record.state = "broken"
                self.close(record, last)
        elif record.state == "broken":
            bench.expect_event("contract_violation")
            self.close(record, last)
        elif record.state == "expired":
            bench.expect_event("late_response")
            self.close(record, last)
        elif record.state == "held":
            bench.expect_event("late_response")
            if last:
                self.release(rid, now + 2)

    def close(self, record, last):
        if last and not record.closed:
            record.closed = True
            record.closed_cycle = self.bench.cycle

    def release(self, rid, free_cycle):
        record = self.records.pop(rid, None)
        if record is not None:
            record.txn.id_free_cycle = free_cycle
        self.bursts.pop(rid, None)

    def expire_reads(self):
        """Expire reads whose last beat was not taken in time."""
        bench = self.bench
        now = bench.cycle
        for record in list(self.records.values()):
            if record.state not in ("active", "broken"):
                continue
            if now <= record.txn.show_cycle + READ_LAST_ALLOWED:
                continue
            record.state = "expired"
            bench.expect_event("read_timeout")
            record.synth_left = bench.b - record.landed
            for index in range(record.landed, bench.b):
                earliest = record.txn.show_cycle + SYNTH_EARLIEST
                bench.landings.expect_synth(record.txn.slots[index], earliest, record)

    def synth_landed(self, record):
        bench = self.bench
        record.synth_left -= 1
        if record.synth_left:
            return
        record.txn.done_cycle = bench.cycle
        if record.closed and record.closed_cycle <= bench.cycle - 2:
            # The ID was freed as the last synthesized beat was looked up, a
            # cycle before it lands.
            self.release(record.txn.arid, bench.cycle)
        elif record.closed:
            # RLAST came too late for that lookup, so the record was held
            # and is freed as RLAST is checked.
            self.release(record.txn.arid, record.closed_cycle + 2)
        else:
            record.state = "held"


# Tests


async def setup(dut, seed_name, mode=0):
    bench = Bench(dut, seed_name, mode)
    await bench.start()
    await bench.run(QUARANTINE_CYCLES + 2)
    return bench


def add_preloaded_reads(bench, count, poison_chance=0.0):
    txns = []
    for _ in range(count):
        page, block = bench.new_position()
        bench.preload(page, block)
        txns.append(bench.reader.add(bench.random_queue(), page, block, bench.rng.random() < poison_chance))
    return txns


async def round_trip(dut, mode, seed_name):
    bench = await setup(dut, seed_name, mode)
    positions = [bench.new_position() for _ in range(24)]
    for page, block in positions:
        bench.writer.add(bench.random_queue(), page, block)
    add_preloaded_reads(bench, 12)
    bench.set_flush_queue(bench.random_queue())
    await bench.drain()
    bench.log.info("writes answered, reading the blocks back")
    bench.rng.shuffle(positions)
    for page, block in positions:
        bench.reader.add(bench.random_queue(), page, block)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def data_tags_and_slots_mode0(dut):
    """Blocks of 8 written through W and read back land with their data, tags and slots."""
    await round_trip(dut, 0, "tern-mode0")


@cocotb.test()
async def data_tags_and_slots_mode1(dut):
    """Blocks of 16 written through W and read back land with their data, tags and slots."""
    await round_trip(dut, 1, "tern-mode1")


@cocotb.test()
async def data_tags_and_slots_mode2(dut):
    """Blocks of 4 written through W and read back land with their data, tags and slots."""
    await round_trip(dut, 2, "tern-mode2")


@cocotb.test()
async def reads_out_of_order(dut):
    """Bursts of different IDs return interleaved and in any order."""
    bench = await setup(dut, "kestrel-reorder", 0)
    bench.shim.r_latency = (2, 60)
    bench.shim.r_gap_chance = 0.3
    bench.reader.idle_chance = 0.05
    add_preloaded_reads(bench, 160)
    for _ in range(6):
        bench.set_flush_queue(bench.random_queue())
        await bench.run(150)
    await bench.drain()
    bench.finish()
    if bench.reader.max_outstanding < 8:
        bench.fail(f"only {bench.reader.max_outstanding} reads were outstanding at once")


@cocotb.test()
async def read_response_errors(dut):
    """RRESP errors poison their own beat, and a poisoned command every beat."""
    bench = await setup(dut, "heron-rresp", 2)
    bench.shim.r_error_chance = 0.25
    add_preloaded_reads(bench, 120, poison_chance=0.2)
    await bench.drain()
    bench.finish()
    if not (bench.seen_events["read_slverr"] and bench.seen_events["read_decerr"]):
        bench.fail("no RRESP error of each type was returned")


@cocotb.test()
async def write_response_errors(dut):
    """BRESP errors reach the tail writer in order and are counted by type."""
    bench = await setup(dut, "plover-bresp", 0)
    bench.shim.b_error_chance = 0.3
    bench.writer.cmd_idle_chance = 0.0
    bench.writer.beat_idle_chance = 0.0
    for _ in range(60):
        page, block = bench.new_position()
        bench.writer.add(bench.random_queue(), page, block)

    # Hold AWREADY low as long as the contract allows, so W runs ahead of AW
    bench.shim.aw_stall_chance = 1.0
    await bench.run(120)
    bench.shim.aw_stall_chance = 0.3
    await bench.drain()
    bench.finish()
    if not (bench.seen_events["write_slverr"] and bench.seen_events["write_decerr"]):
        bench.fail("no BRESP error of each type was returned")
    bench.log.info("%d bursts started on W before their AW", bench.shim.w_before_aw)
    if not bench.shim.w_before_aw:
        bench.fail("no burst started on W before its AW")


@cocotb.test()
async def read_deadline_dropped_burst(dut):
    """A dropped burst lands poisoned after the deadline and holds its ID until a late burst ends."""
    bench = await setup(dut, "osprey-dropped", 2)
    bench.check_ready_exact = True
    bench.shim.ar_stall_chance = 0.0
    dropped = []
    for index in range(24):
        txns = add_preloaded_reads(bench, 1)
        if index in (3, 9, 15):
            txns[0].plan = {"kind": "drop"}
            dropped.append(txns[0])
    await bench.drain()
    if any(txn.arid is None for txn in dropped):
        bench.fail("a dropped read was never issued")
    held = sorted(txn.arid for txn in dropped)
    bench.log.info("IDs %s held after their bursts were dropped", held)

    # Fill every free ID, then check that the held ones are still taken
    bench.shim.r_latency = (40, 44)
    bench.shim.r_gap_chance = 0.0
    bench.shim.reorder = False
    bench.reader.min_gap = 1
    bench.reader.idle_chance = 0.0
    add_preloaded_reads(bench, READ_IDS)
    await bench.run(40)
    if bench.reader.max_outstanding != READ_IDS:
        bench.fail(f"{bench.reader.max_outstanding} IDs held at most, expected {READ_IDS}")
    await bench.drain()

    # Revive one held ID with a late burst; its beats are dropped and the ID freed
    revived = dropped[0].arid
    bench.shim.inject_r(revived, bench.shim.random_beats(bench.b, bench.b - 1), bench.cycle + 2)
    await bench.drain()
    if revived in bench.shim.records:
        bench.fail(f"ID {revived} still held after its late burst")
    add_preloaded_reads(bench, READ_IDS)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def read_deadline_short_burst(dut):
    """Short bursts, early and missing RLAST, and extra beats are ignored and completed poisoned."""
    bench = await setup(dut, "avocet-short", 0)
    for index in range(40):
        txn = add_preloaded_reads(bench, 1)[0]
        choice = index % 5
        if choice == 1:
            txn.plan = {"kind": "short", "beats": bench.rng.randint(1, bench.b - 1)}
        elif choice == 2:
            txn.plan = {"kind": "early_last", "beats": bench.rng.randint(1, bench.b - 1)}
        elif choice == 3:
            txn.plan = {"kind": "no_last"}
        elif choice == 4:
            txn.plan = {"kind": "extra"}
    await bench.drain()
    bench.finish()
    if not bench.seen_events["read_timeout"] or not bench.seen_events["contract_violation"]:
        bench.fail("the faulty bursts raised no time-out or violation")


@cocotb.test()
async def read_deadline_boundary(dut):
    """A last beat 144 cycles after ARVALID lands; one cycle later it is synthesized."""
    bench = await setup(dut, "curlew-boundary", 0)
    bench.shim.ar_stall_chance = 0.0
    for last_at in (READ_LAST_ALLOWED - 1, READ_LAST_ALLOWED, READ_LAST_ALLOWED + 1, READ_DEADLINE):
        before = bench.landings.synth_count
        add_preloaded_reads(bench, 1)[0].plan = {"kind": "timed", "last_at": last_at}
        await bench.drain()
        synthesized = bench.landings.synth_count - before
        expected = int(last_at > READ_LAST_ALLOWED)
        bench.log.info("last beat %d cycles after ARVALID: %d beats synthesized", last_at, synthesized)
        if synthesized != expected:
            bench.fail(f"last beat at +{last_at}: {synthesized} beats synthesized, expected {expected}")
    bench.finish()


@cocotb.test()
async def read_retirement_order(dut):
    """Reads retire in acceptance order, so a slow or dropped read holds back the count.

    The IDs of the reads behind it are reused as their last beats land, until
    the retirement ring is full.
    """
    bench = await setup(dut, "dotterel-retire", 2)
    bench.check_ready_exact = True
    bench.shim.ar_stall_chance = 0.0
    bench.shim.r_latency = (2, 12)
    bench.shim.r_gap_chance = 0.0
    bench.shim.reorder = False
    bench.reader.min_gap = 1
    bench.reader.idle_chance = 0.0

    # A slow read ahead of enough quick ones to fill the retirement ring. The
    # quick ones fill R in order, one beat per cycle, before the slow burst,
    # and their IDs are taken again while they wait to retire.
    slow = add_preloaded_reads(bench, 1)[0]
    slow.plan = {"kind": "late", "delay": READ_LAST_ALLOWED - 2 * bench.b}
    quick = add_preloaded_reads(bench, RETIRE_RING + 8)
    await bench.drain()
    backlog = bench.reader.max_retire_backlog
    unretired = bench.reader.max_unretired
    bench.log.info("%d reads landed while the slow read was outstanding, %d reads not retired "
                   "at most", backlog, unretired)
    if backlog < READ_IDS:
        bench.fail(f"only {backlog} reads waited behind the slow read")
    if unretired != RETIRE_RING:
        bench.fail(f"at most {unretired} reads not retired, expected the ring's {RETIRE_RING}")
    if any(txn.retire_cycle <= slow.retire_cycle for txn in quick):
        bench.fail("a quick read retired before the slow read ahead of it")

    # A dropped read holds retirement until its beats are synthesized
    dropped = add_preloaded_reads(bench, 1)[0]
    dropped.plan = {"kind": "drop"}
    later = add_preloaded_reads(bench, 20)
    await bench.drain()
    if dropped.retire_cycle <= dropped.show_cycle + READ_LAST_ALLOWED:
        bench.fail(f"dropped read retired {dropped.retire_cycle - dropped.show_cycle} cycles after ARVALID")
    waited = sum(1 for txn in later if txn.done_cycle < dropped.done_cycle)
    bench.log.info("%d reads landed while the dropped read was outstanding", waited)
    if waited == 0 or any(txn.retire_cycle <= dropped.retire_cycle for txn in later):
        bench.fail("the reads behind the dropped read did not wait for it")
    if bench.reader.retired_total != len(quick) + len(later) + 2:
        bench.fail(f"{bench.reader.retired_total} reads retired")
    bench.finish()


@cocotb.test()
async def unknown_ids_and_stray_responses(dut):
    """R with an ID not outstanding and B with a wrong ID or no write are ignored."""
    bench = await setup(dut, "dunlin-unknown", 2)
    add_preloaded_reads(bench, 40)
    for _ in range(12):
        page, block = bench.new_position()
        bench.writer.add(bench.random_queue(), page, block)
    for round_index in range(12):
        await bench.run(25)
        busy = set(bench.shim.records) | {txn.arid for txn in bench.shim.read_order if txn.arid is not None}
        unknown = [rid for rid in range(READ_IDS) if rid not in busy]
        rid = bench.rng.choice(unknown)
        count = bench.rng.randint(1, bench.b + 1)
        bench.shim.inject_r(rid, bench.shim.random_beats(count, count - 1), bench.cycle + 1)
        if round_index % 3 == 0:
            held = {txn.awid for txn in bench.writer.txns if txn.rsp_cycle is None and txn.awid is not None}
            free = [bid for bid in range(WRITE_RECORDS) if bid not in held]
            bench.shim.inject_b(bench.rng.choice(free), OKAY, bench.cycle + 1)
    await bench.drain()
    for _ in range(3):
        bench.shim.inject_b(0, OKAY, bench.cycle + 1)
        await bench.run(10)
    await bench.drain()
    bench.finish()
    if bench.seen_events["contract_violation"] < 12:
        bench.fail("too few violations counted")


@cocotb.test()
async def quarantine_after_reset(dut):
    """Responses replayed after a reset are counted late and dropped; traffic then resumes."""
    bench = await setup(dut, "whimbrel-quarantine", 0)
    bench.shim.r_latency = (60, 100)
    bench.shim.b_latency = (40, WRITE_DEADLINE)
    add_preloaded_reads(bench, 20)
    for _ in range(10):
        page, block = bench.new_position()
        bench.writer.add(bench.random_queue(), page, block)
    await bench.run(70)
    live_ids = sorted(bench.shim.records)
    if not live_ids:
        bench.fail("no read outstanding at the reset")
    bench.log.info("resetting with IDs %s outstanding", live_ids)
    bench.shim.hold = True
    await bench.run(4)
    await bench.apply_reset()
    bench.shim.hold = False

    # Replay the old responses during the quarantine
    start = bench.cycle + 2
    for offset, rid in enumerate(live_ids[:6]):
        bench.shim.inject_r(rid, bench.shim.random_beats(bench.b, bench.b - 1), start + offset * 12)
    for offset in range(4):
        bench.shim.inject_b(0, OKAY, start + 3 + offset * 20)
    bench.shim.inject_b(0, SLVERR, bench.reset_cycle + QUARANTINE_CYCLES - 1)
    bench.shim.inject_r(live_ids[0], bench.shim.random_beats(1, 0), bench.reset_cycle + QUARANTINE_CYCLES - 1)
    await bench.run(QUARANTINE_CYCLES + 2)
    late = bench.seen_events["late_response"]
    bench.log.info("%d late responses counted in the quarantine", late)
    if late == 0:
        bench.fail("no late response counted")

    # A response just after the quarantine is a contract violation
    bench.shim.inject_r(live_ids[0], bench.shim.random_beats(1, 0), bench.cycle + 1)
    bench.shim.inject_b(0, OKAY, bench.cycle + 1)
    await bench.run(10)

    # Normal traffic afterwards
    for _ in range(10):
        page, block = bench.new_position()
        bench.writer.add(bench.random_queue(), page, block)
    add_preloaded_reads(bench, 20)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def full_rate_outstanding(dut):
    """32 reads and 32 writes outstanding, with W and R at one beat per cycle."""
    bench = await setup(dut, "sanderling-full", 2)
    bench.check_ready_exact = True
    shim = bench.shim
    shim.aw_stall_chance = shim.w_stall_chance = shim.ar_stall_chance = 0.0
    shim.r_gap_chance = 0.0
    shim.reorder = False
    shim.r_latency = (20, 24)
    shim.b_latency = (WRITE_DEADLINE, WRITE_DEADLINE)
    bench.writer.cmd_idle_chance = 0.0
    bench.writer.beat_idle_chance = 0.0
    bench.reader.idle_chance = 0.0
    bench.reader.min_gap = 1
    for _ in range(48):
        page, block = bench.new_position()
        bench.writer.add(bench.random_queue(), page, block)
    add_preloaded_reads(bench, 40)
    await bench.drain()
    bench.finish()
    if bench.writer.max_outstanding != WRITE_RECORDS:
        bench.fail(f"at most {bench.writer.max_outstanding} writes outstanding")
    if bench.reader.max_outstanding != READ_IDS:
        bench.fail(f"at most {bench.reader.max_outstanding} reads outstanding")
    if bench.expected_events["read_timeout"]:
        bench.fail("the shim missed its read deadline in this scenario")
    w_span = shim.w_handshakes[-1] - shim.w_handshakes[0] + 1
    if w_span != len(shim.w_handshakes):
        bench.fail(f"{len(shim.w_handshakes)} W beats over {w_span} cycles")
    bench.log.info("W carried %d beats in %d cycles", len(shim.w_handshakes), w_span)


@cocotb.test()
async def write_response_timeout(dut):
    """A missing B times out its write and stops new writes; every write taken still completes."""
    bench = await setup(dut, "godwit-timeout", 0)
    bench.writer.cmd_idle_chance = 0.0
    bench.writer.min_gap = bench.b
    txns = []
    for index in range(30):
        page, block = bench.new_position()
        plan = {"drop": True} if index == 4 else None
        txns.append(bench.writer.add(bench.random_queue(), page, block, plan))
    dropped = txns[4]

    # Stall AW shortly before the deadline, so that the stop finds addresses waiting
    await bench.run_until(
        lambda: dropped.wlast_cycle is not None and dropped.aw_cycle is not None, 600, "the dropped write"
    )
    armed = max(dropped.wlast_cycle, dropped.aw_cycle)
    await bench.run(armed + WRITE_LAST_ALLOWED - 40 - bench.cycle)
    bench.shim.aw_stall_chance = 1.0
    await bench.run_until(lambda: bench.writer.stop_cycle is not None, 100, "the write time-out")
    bench.shim.aw_stall_chance = 0.1
    bench.writer.pending.clear()
    await bench.run(3)
    page, block = bench.new_position()
    bench.writer.add(bench.random_queue(), page, block)

    # The first B with the timed-out ID is late, a second one breaks the contract
    bench.log.info("sending two B with the timed-out AWID %d", dropped.awid)
    bench.shim.inject_b(dropped.awid, OKAY, bench.cycle + 20)
    bench.shim.inject_b(dropped.awid, OKAY, bench.cycle + 30)
    await bench.run(200)
    if bench.writer.pending or bench.writer.cmd is None:
        bench.fail("the command offered after the time-out was not held off")
    bench.writer.cmd = None
    bench.writer.idle_inputs()
    await bench.drain()

    taken = list(bench.writer.txns)
    sent_after = [txn for txn in taken if txn.aw_cycle is not None and txn.aw_cycle > dropped.timeout_cycle]
    unsent = [txn for txn in taken if txn.aw_cycle is None or txn.wlast_cycle is None]
    unanswered = [txn for txn in taken if txn.b_cycle is None and txn is not dropped]
    bench.log.info(
        "%d writes taken, %d sent on AW after the time-out, %d unsent, %d unanswered",
        len(taken),
        len(sent_after),
        len(unsent),
        len(unanswered),
    )
    if bench.shim.timeouts != [dropped]:
        bench.fail(f"writes timed out: {[txn.serial for txn in bench.shim.timeouts]}, expected {dropped.serial}")
    if unsent or unanswered:
        bench.fail("a write taken before the time-out was not sent or not matched to its B")
    if not sent_after:
        bench.fail("no write taken before the time-out was left to send after it")
    bench.finish()
    if bench.seen_events["late_response"] != 1 or bench.seen_events["contract_violation"] != 1:
        bench.fail("the two B with the timed-out AWID were not counted late and violating")


@cocotb.test()
async def write_timeouts_per_write(dut):
    """Each write times out at its own deadline, also after the first time-out, and a B at the deadline counts."""
    bench = await setup(dut, "curlew-deadlines", 2)
    bench.writer.cmd_idle_chance = 0.0
    bench.writer.min_gap = 3
    bench.shim.b_latency = (1, 20)
    plans = {
        3: {"latency": WRITE_LAST_ALLOWED},
        5: {"drop": True},
        6: {"drop": True},
        9: {"latency": WRITE_LAST_ALLOWED + 1},
        12: {"latency": WRITE_LAST_ALLOWED},
        14: {"drop": True},
        15: {"latency": WRITE_LAST_ALLOWED + 1, "resp": DECERR},
    }
    txns = []
    for index in range(24):
        page, block = bench.new_position()
        txns.append(bench.writer.add(bench.random_queue(), page, block, plans.get(index)))
    await bench.run_until(lambda: bench.writer.stop_cycle is not None, 1000, "the first write time-out")
    bench.writer.pending.clear()
    await bench.drain()

    taken = list(bench.writer.txns)
    expected = [
        txn
        for index, txn in enumerate(txns)
        if txn in taken and (plans.get(index, {}).get("drop") or plans.get(index, {}).get("latency") == WRITE_LAST_ALLOWED + 1)
    ]
    in_time = [txn for index, txn in enumerate(txns) if txn in taken and plans.get(index, {}).get("latency") == WRITE_LAST_ALLOWED]
    bench.log.info(
        "%d writes taken, timed out: %s, answered at the deadline: %s",
        len(taken),
        [txn.serial for txn in bench.shim.timeouts],
        [txn.serial for txn in in_time if txn.b_cycle is not None],
    )
    if bench.shim.timeouts != expected:
        bench.fail(f"writes timed out: {[txn.serial for txn in bench.shim.timeouts]}, expected {[txn.serial for txn in expected]}")
    if len(expected) < 2:
        bench.fail("fewer than two writes were taken before the first time-out")
    if not any(txn.b_cycle == max(txn.aw_cycle, txn.wlast_cycle) + WRITE_LAST_ALLOWED for txn in in_time):
        bench.fail("no B was taken exactly at the last cycle of its deadline")
    bench.finish()


@cocotb.test()
async def write_responses_out_of_order(dut):
    """B returns in any order across AWIDs; a B in the cycle of its own last W beat is a violation."""
    bench = await setup(dut, "avocet-reorder", 0)
    bench.shim.b_latency = (1, WRITE_DEADLINE - 4)
    bench.shim.b_error_chance = 0.2
    bench.shim.b_with_wlast = 3
    bench.writer.cmd_idle_chance = 0.05
    bench.writer.beat_idle_chance = 0.0
    for _ in range(120):
        page, block = bench.new_position()
        bench.writer.add(bench.random_queue(), page, block)
    await bench.drain(6000)
    bench.finish()
    ids = Counter(txn.awid for txn in bench.writer.txns)
    bench.log.info(
        "%d B out of order, %d AWIDs used, at most %d writes outstanding",
        bench.shim.b_out_of_order,
        len(ids),
        bench.writer.max_outstanding,
    )
    if bench.shim.b_out_of_order < 20:
        bench.fail("too few responses returned out of order")
    if bench.shim.b_with_wlast:
        bench.fail("the B planned with a last W beat were not all sent")
    if bench.seen_events["contract_violation"] != 3:
        bench.fail("a B in the cycle of its last W beat was not counted as a violation")
    if bench.shim.timeouts:
        bench.fail("a write timed out with every B inside its deadline")


@cocotb.test()
async def write_same_block_held(dut):
    """A write to the block of an earlier write with no B yet is held until that B."""
    bench = await setup(dut, "shoveler-block", 0)
    bench.writer.cmd_idle_chance = 0.0
    bench.shim.b_latency = (1, 10)
    pairs = []
    for index in range(4):
        page, block = bench.new_position()
        first = bench.writer.add(bench.random_queue(), page, block, {"latency": 40 + 5 * index})
        for _ in range(index):
            other_page, other_block = bench.new_position()
            bench.writer.add(bench.random_queue(), other_page, other_block)
        second = bench.writer.add(bench.random_queue(), page, block)
        pairs.append((first, second))
    await bench.drain()
    for first, second in pairs:
        bench.log.info(
            "write %d answered at %s, write %d to its block sent on AW at %s",
            first.serial,
            first.b_cycle,
            second.serial,
            second.aw_cycle,
        )
        if second.aw_cycle is None:
            bench.fail(f"write {second.serial} to a busy block was never sent")
    if len(bench.shim.block_waits) != len(pairs):
        bench.fail(f"{len(bench.shim.block_waits)} repeated blocks sent, expected {len(pairs)}")
    bench.finish()


@cocotb.test()
async def mixed_traffic(dut):
    """Reads and writes of many queues together, with errors, stalls and reordering."""
    bench = await setup(dut, "redshank-mixed", 1)
    bench.shim.r_error_chance = 0.05
    bench.shim.b_error_chance = 0.1
    for round_index in range(6):
        positions = [bench.new_position() for _ in range(10)]
        for page, block in positions:
            bench.writer.add(bench.random_queue(), page, block)
        add_preloaded_reads(bench, 8, poison_chance=0.1)
        bench.set_flush_queue(bench.random_queue())
        await bench.run(300)
        for page, block in positions[:5]:
            bench.reader.add(bench.random_queue(), page, block)
        bench.log.info("round %d issued", round_index)
    await bench.drain(8000)
    bench.finish()
