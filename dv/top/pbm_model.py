"""Transaction-level reference model of the packet buffer manager."""

from collections import deque
from dataclasses import dataclass

CELL_BYTES = 128
CELL_BITS = CELL_BYTES * 8
QUEUE_BITS = 9
TAG_BITS = 16
TAG_MASK = (1 << TAG_BITS) - 1
STATUS_SHIFT = 16

EGRESS_DELAY = 4
REQUESTABLE_LAG = 3

PAGE_BYTES = 64 * 1024
PAGE_COUNT = 32768
REGION_BYTES = 2 * 1024 * 1024 * 1024

MAX_READS_OUTSTANDING = 32
MAX_WRITES_OUTSTANDING = 32
READ_LATENCY_MAX = 128
WRITE_RESPONSE_MAX = 64
# A B with the write's ID in cycles t + 1 to t + 80 after its last handshake is in time
WRITE_TIME_LIMIT = 80
ACCEPTANCE_STALL_RUN = 16
ACCEPTANCE_STALL_WINDOW = 1024
RESET_QUIET_CYCLES = 129
SLOTS = 4096
LATENCY_COVER = 208

# Output status codes
STATUS_OK = 0
STATUS_POISONED = 1
STATUS_EMPTY = 2
STATUS_INVALID = 3
STATUS_FLUSHED = 4

STATUS_NAMES = {
    STATUS_OK: "ok",
    STATUS_POISONED: "poisoned",
    STATUS_EMPTY: "empty",
    STATUS_INVALID: "invalid",
    STATUS_FLUSHED: "flushed",
}

# Drop causes
DROP_INVALID = "invalid"
DROP_FLUSHING = "flushing"
DROP_BUFFER_FULL = "buffer full"
DROP_TAIL_OVERFLOW = "tail overflow"


@dataclass(frozen=True)
class Mode:
    number: int
    queues: int
    block: int
    blocks_per_page: int
    delay_entries: int
    head_bound: int
    tail_bound: int

    @property
    def cell_delay(self):
        return self.delay_entries + EGRESS_DELAY

    @property
    def block_bytes(self):
        return self.block * CELL_BYTES


# The head bounds and the tail bounds are the totals derived in the README,
# "Bounds and delays" (tail: partial blocks, a waiting block and its intake,
# cells covered by credit, and write-acceptance stalls).
MODES = (
    Mode(0, 512, 8, 64, 3800, 3800, 3622),
    Mode(1, 256, 16, 32, 4064, 4064, 3894),
    Mode(2, 64, 4, 128, 132, 3144, 3102),
)


class Cell:
    __slots__ = ("serial", "queue", "tag", "data", "cycle")

    def __init__(self, serial, queue, tag, data, cycle):
        self.serial = serial
        self.queue = queue
        self.tag = tag
        self.data = data
        self.cycle = cycle

    def __repr__(self):
        return f"Cell(serial={self.serial}, queue={self.queue}, tag=0x{self.tag:04x}, cycle={self.cycle})"


class Expected:
    """One expected output transfer, in request order."""

    __slots__ = ("index", "cycle", "queue", "status", "cell", "target", "exit_cycle")

    def __init__(self, index, cycle, queue, status, cell, target):
        self.index = index
        self.cycle = cycle
        self.queue = queue
        self.status = status
        self.cell = cell
        self.target = target
        self.exit_cycle = None

    def __repr__(self):
        return (f"Expected(index={self.index}, request_cycle={self.cycle}, queue={self.queue}, "
                f"status={STATUS_NAMES[self.status]}, cell={self.cell})")


class PbmModel:
    """Per-queue FIFOs, requestability, output order and fixed-delay timing.

    Feed events in cycle order. For every cycle in which deq_ready is high,
    call step() once, passing the queue of the request accepted in that cycle
    (or None); cells accepted in the same cycle may be given before or after.
    """

    def __init__(self, mode=0):
        self.mode = MODES[mode]
        self.serial = 0
        self.reset()

    def reset(self):
        self.queues = [deque() for _ in range(max(m.queues for m in MODES))]
        self.flushing = set()
        self.expected = deque()
        self.in_line = deque()
        self.request_index = 0
        self.advance_count = 0
        self.tail_room = None
        self.tail_full_cause = DROP_BUFFER_FULL
        self.counts = dict.fromkeys(
            ("cells_accepted", "cells_stored", "drop_invalid", "drop_flushing",
             "drop_buffer_full", "drop_tail_overflow", "requests_accepted", "requests_real", "refused_empty", "refused_invalid",
             "refused_flushed", "flushed_in_line"), 0)
        self.stored_per_queue = [0] * len(self.queues)

    def set_mode(self, mode):
        """Apply a mode change; it is only accepted while the buffer is drained."""
        if self.buffered() or self.in_line:
            raise ValueError("mode change with cells or requests outstanding")
        self.mode = MODES[mode]

    def buffered(self):
        return sum(len(q) for q in self.queues)

    # Flush bookkeeping
    def start_flush(self, queue, cycle=None):
        """Start a flush that takes effect in cycle (the cycle after the FLUSH write).

        Its stored cells are discarded, and its real requests still in the
        delay line leave as flushed placeholders.
        """
        self.flushing.add(queue)
        self.queues[queue].clear()
        for entry in self.in_line:
            if entry.queue == queue and entry.status == STATUS_OK:
                entry.status = STATUS_FLUSHED
                entry.cell = None
                self.counts["flushed_in_line"] += 1

    def end_flush(self, queue):
        self.flushing.discard(queue)

    # Intake
    def accept_cell(self, cycle, queue, tag, data):
        """Record a cell accepted on s_axis; return the stored Cell or a drop cause."""
        self.counts["cells_accepted"] += 1
        if queue >= self.mode.queues:
            self.counts["drop_invalid"] += 1
            return DROP_INVALID
        if queue in self.flushing:
            self.counts["drop_flushing"] += 1
            return DROP_FLUSHING
        if self.tail_room is not None:
            # Only set while nothing leaves the tail, with no page or no writeback allowed
            if self.tail_room == 0:
                cause = self.tail_full_cause
                self.counts["drop_" + cause.replace(" ", "_")] += 1
                return cause
            self.tail_room -= 1
        cell = Cell(self.serial, queue, tag & TAG_MASK, data, cycle)
        self.serial += 1
        self.queues[queue].append(cell)
        self.counts["cells_stored"] += 1
        self.stored_per_queue[queue] += 1
        return cell

    def requestable(self, queue, cycle):
        """Cells of queue that a request accepted in cycle would find."""
        if queue >= self.mode.queues or queue in self.flushing:
            return 0
        cells = self.queues[queue]
        count = len(cells)
        limit = cycle - REQUESTABLE_LAG
        index = count - 1
        while index >= 0 and cells[index].cycle > limit:
            index -= 1
        return index + 1

    def classify(self, queue, cycle):
        if queue >= self.mode.queues:
            return STATUS_INVALID
        if queue in self.flushing:
            return STATUS_FLUSHED
        if self.requestable(queue, cycle) == 0:
            return STATUS_EMPTY
        return STATUS_OK

    # Requests and the delay line
    def step(self, cycle, request_queue=None):
        """Account one cycle with deq_ready high; return the new Expected if any."""
        self.advance_count += 1
        entry = None
        if request_queue is not None:
            entry = self._accept_request(cycle, request_queue)
        line = self.in_line
        while line and line[0].target <= self.advance_count:
            line.popleft().exit_cycle = cycle
        return entry

    def _accept_request(self, cycle, queue):
        status = self.classify(queue, cycle)
        cell = None
        self.counts["requests_accepted"] += 1
        if status == STATUS_OK:
            cell = self.queues[queue].popleft()
            self.counts["requests_real"] += 1
        elif status == STATUS_EMPTY:
            self.counts["refused_empty"] += 1
        elif status == STATUS_INVALID:
            self.counts["refused_invalid"] += 1
        else:
            self.counts["refused_flushed"] += 1
        entry = Expected(self.request_index, cycle, queue, status, cell,
                         self.advance_count + self.mode.delay_entries)
        self.request_index += 1
        self.expected.append(entry)
        self.in_line.append(entry)
        return entry

    def pending_outputs(self):
        return len(self.expected)

    def pop_expected(self):
        return self.expected.popleft() if self.expected else None

    def peek_expected(self):
        return self.expected[0] if self.expected else None


def dram_address(dram_base, mode, page, block):
    """Byte address of one block, from the memory controller contract."""
    return dram_base * REGION_BYTES + page * PAGE_BYTES + block * mode.block_bytes


def decode_address(address, dram_base, mode):
    """Return (page, block, beat) of a byte address, or None when out of the region."""
    offset = address - dram_base * REGION_BYTES
    if offset < 0 or offset >= REGION_BYTES or offset % CELL_BYTES:
        return None
    page, within = divmod(offset, PAGE_BYTES)
    block, beat_bytes = divmod(within, mode.block_bytes)
    if block >= mode.blocks_per_page:
        return None
    return page, block, beat_bytes // CELL_BYTES


def write_timed_out(handshake, response):
    """True when a write whose later handshake was in cycle handshake has no B
    in time; response is the cycle of its B, or None when none comes."""
    return response is None or response > handshake + WRITE_TIME_LIMIT


class PagePoison:
    """Which DRAM reads must come back poisoned after failed writes.

    A write fails with an error BRESP or a time-out. A block read back leaves
    poisoned when it failed itself, or when an earlier block of the same page
    failed and was read back too. A failed block that was claimed (never read
    back) poisons nothing.
    """

    def __init__(self):
        self.generation = {}
        self.failed = {}
        self.read_blocks = set()

    def written(self, page, block):
        """Record a block written; a write of block 0 starts a new use of the page."""
        if block == 0:
            self.generation[page] = self.generation.get(page, 0) + 1
        return self.generation.get(page, 0)

    def write_failed(self, page, generation, block):
        self.failed.setdefault((page, generation), set()).add(block)

    def read(self, page, block):
        """Record a block read; return True when the page is poisoned at this block."""
        generation = self.generation.get(page, 0)
        self.read_blocks.add((page, generation, block))
        for failed in self.failed.get((page, generation), ()):
            if failed <= block and (page, generation, failed) in self.read_blocks:
                return True
        return False


def output_user(status, tag):
    return (status << STATUS_SHIFT) | (tag & TAG_MASK)
