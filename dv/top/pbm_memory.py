"""DRAM model: cocotbext-axi memory behind a latency, reorder and fault shim."""

import os
from collections import deque
from dataclasses import dataclass, field

from pbm_model import (ACCEPTANCE_STALL_RUN, ACCEPTANCE_STALL_WINDOW, CELL_BYTES,
                       MAX_READS_OUTSTANDING, MAX_WRITES_OUTSTANDING, PAGE_COUNT,
                       READ_LATENCY_MAX, RESET_QUIET_CYCLES, WRITE_RESPONSE_MAX, WRITE_TIME_LIMIT,
                       PagePoison, decode_address, write_timed_out)

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
AXI_ID_COUNT = 32
BURST_INCR = 1
SIZE_CELL = 7
STRB_ALL = (1 << CELL_BYTES) - 1

# Responses are pushed to the channel source two edges before the DUT samples them
PUSH_AHEAD = 2

# Cycles of read reserve kept once bursts queue up, so that reads bunched later still fit.
# The max setting has no floor and keeps a reserve only once the manager's reads have queued.
RESERVE_MIN = 64

# A late burst starts this long after its read time-out, 16 cycles past the deadline
LATE_AFTER_TIMEOUT = 8
TIMEOUT_GRACE = 16

WRITE_ORDERS = ("in order", "reorder")

# A delayed B arrives this long after its write's last handshake, past the time-out
LATE_B_DELAY = WRITE_TIME_LIMIT + 9


@dataclass
class ShimConfig:
    read_latency: object = "random"
    write_latency: object = "random"
    interleave: bool = False
    stall: str = "none"
    read_error_beat_rate: float = 0.0
    read_error_burst_rate: float = 0.0
    write_error_rate: float = 0.0
    drop_burst_at: tuple = ()
    short_burst_at: tuple = ()
    unknown_id_at: tuple = ()
    replay_after_reset: bool = False
    unknown_b_at: tuple = ()
    long_burst_at: tuple = ()
    late_burst_at: tuple = ()
    drop_b_at: tuple = ()
    respond_after_reset: bool = False
    # "in order", or "reorder" for B across IDs in any order; a test list entry may set it
    write_order: str = field(default_factory=lambda: os.environ.get("PBM_WRITE_ORDER", "in order"))
    late_b_at: tuple = ()
    late_b_delay: int = LATE_B_DELAY
    early_b_at: tuple = ()
    # False holds every read to its own target, sending early only where the bursts
    # already seen need it, so bursts bunched later can make the model late
    read_reserve: bool = True
    # Share of reads whose last beat is aimed at the read deadline itself
    read_at_limit: float = 0.0
    # ARREADY pause pattern; each read's deadline counts from its ARVALID
    ar_stall: str = "none"


def queue_of(data):
    """Queue number that the testbench writes into every cell's data."""
    return (data >> 32) & 0x1FF


class WriteRecord:
    """One write burst from its AW to its B, or to its time-out."""

    __slots__ = ("id", "address", "beats", "place", "aw_cycle", "handshake", "index",
                 "generation", "target", "resp", "timed_out", "free_at", "applied")

    def __init__(self, burst_id, address, beats, place, aw_cycle):
        self.id = burst_id
        self.address = address
        self.beats = beats
        self.place = place
        self.aw_cycle = aw_cycle
        self.handshake = None
        self.index = None
        self.generation = 0
        self.target = None
        self.resp = RESP_OKAY
        self.timed_out = False
        self.free_at = None
        self.applied = None

    def busy(self, cycle):
        """True while the write holds its ID in cycle."""
        return self.free_at is None or self.free_at >= cycle


class ReadBurst:
    __slots__ = ("id", "address", "beats", "sent", "arrival", "target", "deadline",
                 "sequence", "resp", "beat_resp", "limit", "eager_finish")

    def __init__(self, burst_id, address, beats, arrival, target, sequence):
        self.id = burst_id
        self.address = address
        self.beats = beats
        self.sent = 0
        self.arrival = arrival
        self.target = target
        self.deadline = arrival + READ_LATENCY_MAX
        self.sequence = sequence
        self.resp = RESP_OKAY
        self.beat_resp = {}
        self.limit = beats
        self.eager_finish = None

    @property
    def remaining(self):
        return self.limit - self.sent

    @property
    def release(self):
        return self.target - self.remaining + 1


class ReadScheduler:
    """Picks one read beat per sample edge.

    Each burst aims at its own target cycle for the last beat. Beats of one
    ID leave in order. A burst is sent early only when waiting would make an
    earliest-deadline-first schedule miss a deadline less the margin.

    With latest set, the oldest burst starts only when waiting one more
    edge would cost a deadline less the margin. Besides the bursts held,
    that counts a read on a free ID whose AR comes in the next cycle, as
    long as sending from now on could still meet it. One AR comes per cycle,
    so a run of back-to-back ARs is met whenever each of its reads could be
    met from the edge before its AR. With a margin of zero, spread-out reads
    keep their last beat at the deadline while the channel has room for one
    more burst.
    """

    def __init__(self, interleave=False, rng=None, margin=0, latest=False):
        self.interleave = interleave
        self.rng = rng
        self.margin = margin
        self.latest = latest
        self.bursts = []
        self.current = None
        self.missed = []

    def __len__(self):
        return len(self.bursts)

    def add(self, burst):
        self.bursts.append(burst)

    def clear(self):
        self.bursts = []
        self.current = None

    def _candidates(self):
        seen = set()
        result = []
        for burst in sorted(self.bursts, key=lambda b: b.sequence):
            if burst.id not in seen:
                seen.add(burst.id)
                if burst.remaining > 0:
                    result.append(burst)
        return result

    def _feasible(self, start, exclude=None):
        """True when every burst but exclude can finish by its deadline less the margin from start on."""
        # Keep a reserve only once bursts queue up, so a lone burst still goes at its target
        margin = self.margin if len(self.bursts) > 1 else 0
        total = 0
        for burst in sorted(self.bursts, key=lambda b: (b.deadline, b.sequence)):
            if burst is exclude:
                continue
            total += burst.remaining
            if start + total - 1 > burst.deadline - margin:
                return False
        return True

    def _meets(self, sample, start, coming):
        """True when the bursts held, sent one after another in deadline order from
        start on, meet their deadlines, and so does a read whose AR comes in the
        cycle after this sample edge, if coming is set."""
        free = start
        beats = 0
        for burst in sorted(self.bursts, key=lambda b: (b.deadline, b.sequence)):
            free += burst.remaining
            beats = burst.beats
            if free - 1 > burst.deadline - self.margin:
                return False
        if coming:
            release = sample + 1
            free = max(free, release) + beats
            if free - 1 > release - PUSH_AHEAD + READ_LATENCY_MAX - self.margin:
                return False
        return True

    def must_start(self, sample):
        """True when the latest schedule has to start a burst at this sample edge."""
        if not self._meets(sample, sample + 1, False):
            return True
        if len(self.bursts) >= MAX_READS_OUTSTANDING:
            return False
        return self._meets(sample, sample, True) and not self._meets(sample, sample + 1, True)

    def pick(self, sample):
        """Return (burst, beat index) for this sample edge, or None."""
        if not self.bursts:
            return None
        burst = None
        if self.current is not None and not self.interleave:
            burst = self.current
        elif self.latest and not self.interleave:
            candidates = self._candidates()
            if candidates and self.must_start(sample):
                burst = min(candidates, key=lambda b: (b.deadline, b.sequence))
        else:
            candidates = self._candidates()
            if not candidates:
                return None
            urgent = min(candidates, key=lambda b: (b.deadline, b.sequence))
            released = sorted((b for b in candidates if b.release <= sample),
                              key=lambda b: (b.deadline, b.sequence))
            if self.interleave:
                if not self._feasible(sample + 1):
                    burst = urgent
                elif released:
                    burst = self.rng.choice(released) if self.rng is not None else released[0]
            else:
                # A whole burst goes out at once, so check the others after it
                for choice in released:
                    end = sample + choice.remaining
                    if end - 1 <= choice.deadline and self._feasible(end, exclude=choice):
                        burst = choice
                        break
                if burst is None and not self._feasible(sample + 1):
                    burst = urgent
        if burst is None:
            return None
        index = burst.sent
        burst.sent += 1
        if burst.sent >= burst.limit:
            self.bursts.remove(burst)
            self.current = None
            if sample > burst.deadline:
                self.missed.append(burst)
        else:
            self.current = burst
        return burst, index


class StallPattern:
    """Ready pause pattern inside the write-acceptance rule of the contract.

    One run of at most 16 paused cycles opens each period of at least 1,040
    cycles, so no 1,024-cycle window holds more than one run. The random kind
    pauses about 0.4% of cycles and the frequent kind about 1%.
    """

    def __init__(self, kind, rng):
        self.kind = kind
        self.rng = rng

    def __iter__(self):
        period_min = ACCEPTANCE_STALL_WINDOW + ACCEPTANCE_STALL_RUN
        while True:
            if self.kind == "max":
                run, period = ACCEPTANCE_STALL_RUN, period_min
            elif self.kind == "frequent":
                run = self.rng.randint(ACCEPTANCE_STALL_RUN // 2, ACCEPTANCE_STALL_RUN)
                period = self.rng.randint(period_min, period_min + 256)
            else:
                run = self.rng.randint(1, ACCEPTANCE_STALL_RUN)
                period = self.rng.randint(period_min, 3 * period_min)
            for _ in range(run):
                yield True
            for _ in range(period - run):
                yield False


def check_stall_pattern(pauses):
    """Return the first rule broken by a sequence of pause flags, or None."""
    run = 0
    window = deque()
    in_window = 0
    for index, paused in enumerate(pauses):
        run = run + 1 if paused else 0
        if run > ACCEPTANCE_STALL_RUN:
            return f"run of {run} at {index}"
        window.append(paused)
        in_window += paused
        if len(window) > ACCEPTANCE_STALL_WINDOW:
            in_window -= window.popleft()
        if in_window > ACCEPTANCE_STALL_RUN:
            return f"{in_window} paused cycles in the window ending at {index}"
    return None


class ContractChecker:
    """Manager-side rules of the memory controller contract."""

    def __init__(self, mode, dram_base=0, page_limit=PAGE_COUNT):
        self.mode = mode
        self.dram_base = dram_base
        self.page_limit = page_limit
        self.violations = []
        self.reset_release = None

    def violation(self, cycle, text):
        self.violations.append((cycle, text))

    def check_address(self, cycle, channel, burst_id, address, length, size, burst):
        block = self.mode.block
        if length != block - 1:
            self.violation(cycle, f"{channel} id {burst_id}: LEN {length}, expected {block - 1}")
        if size != SIZE_CELL:
            self.violation(cycle, f"{channel} id {burst_id}: SIZE {size}, expected {SIZE_CELL}")
        if burst != BURST_INCR:
            self.violation(cycle, f"{channel} id {burst_id}: BURST {burst}, expected INCR")
        place = decode_address(address, self.dram_base, self.mode)
        if place is None or place[2] != 0:
            self.violation(cycle, f"{channel} id {burst_id}: address 0x{address:x} is not a block")
        elif place[0] >= self.page_limit:
            self.violation(cycle, f"{channel} id {burst_id}: page {place[0]} at or above the limit")
        if self.reset_release is not None and cycle - self.reset_release < RESET_QUIET_CYCLES:
            self.violation(cycle, f"{channel} {cycle - self.reset_release} cycles after reset")
        return place


class DramShim:
    """AXI4 subordinate with the contract's latency, reordering and faults."""

    def __init__(self, dut, clock, reset, mode, rng, period, config=None, serial_of=None,
                 log=None, dram_base=0, page_limit=PAGE_COUNT):
        import cocotb
        from cocotbext.axi import AxiBus
        from cocotbext.axi.axi_channels import (AxiARSink, AxiAWSink, AxiBMonitor, AxiBSource,
                                                AxiBTransaction, AxiRMonitor, AxiRSource,
                                                AxiRTransaction, AxiWSink)
        from cocotbext.axi.memory import Memory

        self.dut = dut
        self.clock = clock
        self.reset = reset
        self.rng = rng
        self.period = period
        self.config = config or ShimConfig()
        self.serial_of = serial_of
        self.log = log
        self.RTransaction = AxiRTransaction
        self.BTransaction = AxiBTransaction

        import logging
        logging.getLogger(f"cocotb.{dut._name}.m_axi").setLevel(logging.WARNING)
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.aw_sink = AxiAWSink(bus.write.aw, clock, reset, reset_active_level=False)
        self.w_sink = AxiWSink(bus.write.w, clock, reset, reset_active_level=False)
        self.ar_sink = AxiARSink(bus.read.ar, clock, reset, reset_active_level=False)
        unreset = self.config.replay_after_reset or self.config.respond_after_reset
        response_reset = None if unreset else reset
        self.r_source = AxiRSource(bus.read.r, clock, response_reset, reset_active_level=False)
        self.b_source = AxiBSource(bus.write.b, clock, response_reset, reset_active_level=False)
        self.monitors = ()
        if self.config.replay_after_reset:
            # Count the responses that land in the quiet window after reset
            self.monitors = (("late_beats", AxiRMonitor(bus.read.r, clock)),
                             ("late_b", AxiBMonitor(bus.write.b, clock)))
        if self.config.stall != "none":
            self.aw_sink.set_pause_generator(iter(StallPattern(self.config.stall, rng)))
            self.w_sink.set_pause_generator(iter(StallPattern(self.config.stall, rng)))
        self.ar_waits = deque()
        self.ar_paused = 0
        if self.config.ar_stall != "none":
            self.ar_sink.set_pause_generator(iter(StallPattern(self.config.ar_stall, rng)))
            cocotb.start_soon(self._watch_ar(dut.m_axi_arvalid, dut.m_axi_arready))

        self.memory = Memory(size=2 ** 40)
        self.user = {}
        self.serial_at = {}
        self.poisoned = set()
        self.page_poison = PagePoison()
        self.checker = ContractChecker(mode, dram_base, page_limit)
        self.mode = mode
        self.latest = self.config.read_latency == "max"
        self.reserve = self.config.read_reserve and not self.latest
        self.reads = ReadScheduler(self.config.interleave, rng,
                                   margin=RESERVE_MIN if self.reserve else 0, latest=self.latest)
        self.read_ids = {}
        self.read_sequence = 0
        self.write_addresses = deque()
        self.write_beats = deque()
        self.clear_writes()
        self.stray_b = []
        self.write_count_total = 0
        self.writes_completed = 0
        self.write_latency_step = 0
        self.read_count_total = 0
        self.dropped_ids = set()
        self.model_late = []
        trace_path = os.environ.get("PBM_AR_TRACE")
        self.trace = open(trace_path, "w") if trace_path else None
        self.written_blocks = set()
        self.read_latency_max = 0
        self.reads_at_limit = 0
        self.eager_free = 0
        self.eager_queueing = 0
        self.read_excess = 0
        self.read_excess_cycle = None
        self.finished_sequence = -1
        self.in_reset = True
        self.unwritten_reads = 0
        self.readable = {}
        self.write_events = []
        self.read_events = []
        self.late_bursts = []
        self.extra_beats = deque()
        self.never_arrived = set()
        self.new_counts()
        self.task = cocotb.start_soon(self._run())

    def new_counts(self):
        self.counts = dict.fromkeys(
            ("read_bursts", "write_bursts", "read_beats", "read_slverr", "read_decerr",
             "read_error_bursts", "write_slverr", "write_decerr", "dropped_bursts",
             "short_bursts", "unknown_ids", "late_beats", "late_bursts", "late_b",
             "reordered_bursts", "write_beats", "dropped_b", "long_bursts", "delayed_b",
             "reordered_b", "early_b", "early_b_missed"), 0)

    def configure(self, mode, dram_base=None, page_limit=None):
        self.mode = mode
        self.checker.mode = mode
        if self.reserve:
            self.reads.margin = max(self.reads.margin, RESERVE_MIN)
        if dram_base is not None:
            self.checker.dram_base = dram_base
        if page_limit is not None:
            self.checker.page_limit = page_limit

    def cycle(self):
        from cocotb.utils import get_sim_time
        return int(get_sim_time("ps")) // self.period

    def is_poisoned(self, cell):
        return cell.serial in self.poisoned

    def poisoned_payloads(self, cell):
        """(data, tag) pairs a poisoned cell may carry: as the memory returned it, or
        zero for a beat that never arrived."""
        returned = (cell.data, cell.tag)
        if cell.serial in self.never_arrived:
            return ((0, 0),)
        return (returned,)

    @property
    def violations(self):
        return self.checker.violations

    # Read latency choice
    def read_target(self, arrival, beats, handshake=None):
        low = (arrival if handshake is None else handshake) + PUSH_AHEAD + beats - 1
        high = arrival + READ_LATENCY_MAX
        if self.config.read_at_limit and self.rng.random() < self.config.read_at_limit:
            return high
        setting = self.config.read_latency
        if setting == "max":
            return high
        if setting == "min":
            return low
        if setting == "alternate":
            return high if self.read_count_total % 2 == 0 else low
        if isinstance(setting, range):
            return max(low, min(high, arrival + self.rng.choice(setting)))
        if isinstance(setting, int):
            return max(low, min(high, arrival + setting))
        return self.rng.randint(low, high)

    def write_target(self, handshake):
        low = handshake + PUSH_AHEAD
        high = handshake + WRITE_RESPONSE_MAX
        setting = self.config.write_latency
        if setting == "max":
            return high
        if setting == "min":
            return low
        if setting == "sweep":
            self.write_latency_step += 1
            return low + self.write_latency_step % (high - low + 1)
        if isinstance(setting, range):
            return max(low, min(high, handshake + self.rng.choice(setting)))
        if isinstance(setting, int):
            return max(low, min(high, handshake + setting))
        if isinstance(setting, (list, tuple)):
            # One latency per write in issue order, the last repeated
            index = min(self.writes_completed - 1, len(setting) - 1)
            return max(low, min(high, handshake + setting[index]))
        return self.rng.randint(low, high)

    def error_resp(self):
        return RESP_SLVERR if self.rng.random() < 0.5 else RESP_DECERR

    async def _watch_ar(self, valid, ready):
        """Record how long each AR waited for ARREADY, in handshake order."""
        from cocotb.triggers import RisingEdge
        edge = RisingEdge(self.clock)
        since = None
        while True:
            await edge
            if not int(self.reset.value):
                since = None
                self.ar_waits.clear()
                continue
            if not int(valid.value):
                since = None
                continue
            now = self.cycle()
            if since is None:
                since = now
            if int(ready.value):
                self.ar_waits.append(now - since)
                since = None
            else:
                self.ar_paused += 1

    # Address channel intake
    def on_read(self, now, ar):
        burst_id = int(ar.arid)
        address = int(ar.araddr)
        length = int(ar.arlen)
        self.counts["read_bursts"] += 1
        self.read_count_total += 1
        place = self.checker.check_address(now, "AR", burst_id, address, length,
                                           int(ar.arsize), int(ar.arburst))
        if len(self.reads) >= MAX_READS_OUTSTANDING:
            self.checker.violation(now, f"AR id {burst_id}: more than {MAX_READS_OUTSTANDING} reads")
        beats = length + 1
        stored = self.memory.read(address, CELL_BYTES) if address in self.serial_at else None
        if stored is not None:
            self.read_events.append((now, queue_of(int.from_bytes(stored, "little")), address))
        if self.trace is not None:
            self.trace.write(f"{now} {beats}\n")
        # A read held by ARREADY keeps the deadline of its ARVALID
        arrival = now - self.ar_waits.popleft() if self.ar_waits else now
        eager_finish = self.note_read_demand(now, beats, arrival)
        burst = ReadBurst(burst_id, address, beats, arrival,
                          self.read_target(arrival, beats, handshake=now), self.read_sequence)
        burst.eager_finish = eager_finish
        self.read_sequence += 1
        poisoned_page = False
        self.check_read_written(now, burst_id, address)
        if place is not None:
            poisoned_page = self.page_poison.read(place[0], place[1])
            if not self.readable.get(address, False):
                self.checker.violation(now, f"AR id {burst_id}: block at 0x{address:x} read again "
                                       "without a write since its last read")
            self.readable[address] = False
        if self.rng.random() < self.config.read_error_burst_rate:
            burst.resp = self.error_resp()
            self.counts["read_error_bursts"] += 1
        for beat in range(beats):
            if self.config.read_error_beat_rate and self.rng.random() < self.config.read_error_beat_rate:
                burst.beat_resp[beat] = self.error_resp()
        dropped = self.read_count_total in self.config.drop_burst_at
        late = self.read_count_total in self.config.late_burst_at
        short = self.read_count_total in self.config.short_burst_at
        if self.read_count_total in self.config.long_burst_at:
            self.counts["long_bursts"] += 1
            burst.limit = beats + 1
        if short:
            burst.limit = beats - 1
            self.counts["short_bursts"] += 1
        for beat in range(beats):
            beat_address = address + beat * CELL_BYTES
            if beat_address not in self.serial_at:
                self.unwritten_reads += 1
                self.checker.violation(now, f"AR id {burst_id}: beat at 0x{beat_address:x} never written")
                continue
            error = burst.resp or burst.beat_resp.get(beat, RESP_OKAY)
            if poisoned_page or error or dropped or late or beat >= burst.limit:
                self.poisoned.add(self.serial_at[beat_address])
            if dropped or late or beat >= burst.limit:
                self.never_arrived.add(self.serial_at[beat_address])
        if dropped:
            self.counts["dropped_bursts"] += 1
            self.dropped_ids.add(burst_id)
            return
        if late:
            self.counts["late_bursts"] += 1
            self.dropped_ids.add(burst_id)
            burst.target = burst.deadline + TIMEOUT_GRACE + LATE_AFTER_TIMEOUT
            self.late_bursts.append(burst)
            return
        self.reads.add(burst)

    def note_read_demand(self, now, beats, arrival=None):
        """Track how late even a memory that sends at once would be.

        Deadlines follow arrival order, so sending every burst as soon as
        possible in arrival order is the best any memory can do.
        """
        start = max(self.eager_free, now + PUSH_AHEAD)
        self.eager_free = start + beats
        # Grow the scheduler's reserve with the worst queueing the manager has caused so far
        self.eager_queueing = max(self.eager_queueing, start - now - PUSH_AHEAD)
        # Keep the max setting on the latest schedule until reads queue in an eager memory,
        # and from then on keep that queueing plus two bursts in reserve. Reads that once
        # came faster than the R channel can do so again, and a schedule that holds every
        # read to its deadline has no time left to catch up on them.
        if self.latest:
            self.reads.margin = self.eager_queueing + 2 * beats if self.eager_queueing else 0
        elif self.reserve:
            self.reads.margin = max(self.reads.margin, self.eager_queueing + 2 * beats)
        excess = start + beats - 1 - ((now if arrival is None else arrival) + READ_LATENCY_MAX)
        if excess > self.read_excess:
            self.read_excess = excess
            self.read_excess_cycle = now
        return start + beats - 1

    def on_write_address(self, now, aw):
        burst_id = int(aw.awid)
        address = int(aw.awaddr)
        self.counts["write_bursts"] += 1
        self.write_count_total += 1
        place = self.checker.check_address(now, "AW", burst_id, address, int(aw.awlen),
                                           int(aw.awsize), int(aw.awburst))
        holder = self.write_ids.get(burst_id)
        if holder is not None and holder.busy(now):
            self.checker.violation(now, f"AW id {burst_id} to 0x{address:x} while the write of "
                                   f"0x{holder.address:x} from cycle {holder.aw_cycle} holds the ID")
        for burst in self.reads.bursts:
            if burst.address == address:
                self.checker.violation(now, f"AW to 0x{address:x} while read id {burst.id} of that "
                                       "block is still returning beats")
        for other in self.write_ids.values():
            if other.address == address and other.busy(now):
                self.checker.violation(now, f"AW to 0x{address:x} while the write id {other.id} of "
                                       f"that block from cycle {other.aw_cycle} has no response yet")
        outstanding = sum(1 for record in self.write_ids.values() if record.busy(now))
        if outstanding >= MAX_WRITES_OUTSTANDING:
            self.checker.violation(now, f"more than {MAX_WRITES_OUTSTANDING} writes outstanding")
        record = WriteRecord(burst_id, address, int(aw.awlen) + 1, place, now)
        self.write_ids[burst_id] = record
        self.write_addresses.append(record)
        if self.write_count_total in self.config.early_b_at:
            self.early_b.append(record)

    def on_write_beat(self, now, w):
        data = int(w.wdata)
        strb = int(w.wstrb)
        if strb != STRB_ALL:
            self.checker.violation(now, f"WSTRB 0x{strb:x} is not all ones")
        self.write_burst.append((data, int(w.wuser)))
        self.counts["write_beats"] += 1
        if int(w.wlast):
            self.write_beats.append((now, self.write_burst))
            self.write_burst = []

    def complete_writes(self, now):
        while self.write_addresses and self.write_beats:
            record = self.write_addresses.popleft()
            last_beat, burst = self.write_beats.popleft()
            address = record.address
            self.writes_completed += 1
            record.index = self.writes_completed
            record.handshake = max(record.aw_cycle, last_beat)
            if len(burst) != record.beats:
                self.checker.violation(last_beat, f"write at 0x{address:x}: {len(burst)} beats, "
                                       f"LEN gave {record.beats}")
            for index, (data, user) in enumerate(burst):
                beat_address = address + index * CELL_BYTES
                self.memory.write(beat_address, data.to_bytes(CELL_BYTES, "little"))
                self.user[beat_address] = user
                if self.serial_of is not None:
                    self.serial_at[beat_address] = self.serial_of(data, user, now, beat_address)
            place = record.place
            if place is not None:
                record.generation = self.page_poison.written(place[0], place[1])
                self.written_blocks.add((place[0], record.generation, place[1]))
            self.readable[address] = True
            self.block_writes[address] = record
            if burst:
                self.write_events.append((record.aw_cycle, last_beat, queue_of(burst[0][0]), address))
            self.schedule_response(now, record)

    def schedule_response(self, now, record):
        """Choose the B cycle of a completed write, or none, and its fate."""
        index = record.index
        handshake = record.handshake
        if index in self.config.drop_b_at:
            self.counts["dropped_b"] += 1
        elif index in self.config.late_b_at:
            record.target = self.next_free_cycle(max(handshake + self.config.late_b_delay,
                                                     now + PUSH_AHEAD))
            self.counts["delayed_b"] += 1
        else:
            if self.rng.random() < self.config.write_error_rate:
                record.resp = self.error_resp()
            record.target = self.response_cycle(now, record)
        record.timed_out = write_timed_out(handshake, record.target)
        if record.timed_out:
            if index not in self.config.drop_b_at:
                self.counts["dropped_b"] += 1
            self.timed_out_ids.add(record.id)
            record.free_at = handshake + WRITE_TIME_LIMIT
        if (record.resp or record.timed_out) and record.place is not None:
            self.page_poison.write_failed(record.place[0], record.generation, record.place[1])

        # Responses are applied in write order, so a block is written once every earlier write is settled
        settled = record.free_at if record.timed_out else record.target
        if self.applied_until is None or settled > self.applied_until:
            self.applied_until = settled
        record.applied = self.applied_until
        if record.target is not None:
            self.responses.append(record)
            self.responses.sort(key=lambda pending: pending.target)

    def response_cycle(self, now, record):
        """B cycle of a write that the memory answers within the contract."""
        low = max(record.handshake + PUSH_AHEAD, now + PUSH_AHEAD)
        high = record.handshake + WRITE_RESPONSE_MAX
        if self.config.write_order not in WRITE_ORDERS:
            raise ValueError(f"write order {self.config.write_order!r} is not one of {WRITE_ORDERS}")
        if self.config.write_order == "reorder":
            # Each write at its own latency, one B per cycle, so later writes often answer first
            taken = {pending.target for pending in self.responses}
            free = [cycle for cycle in range(low, high + 1) if cycle not in taken]
            target = self.rng.choice(free) if free else self.next_free_cycle(high + 1)
        else:
            target = max(self.write_target(record.handshake), low)
            if self.last_in_order is not None:
                target = max(target, self.last_in_order + 1)
            target = self.next_free_cycle(target)
            self.last_in_order = target
        if target > high:
            self.checker.violation(now, "write responses queued past the 64-cycle bound")
        return target

    def next_free_cycle(self, cycle):
        """The first cycle from cycle on in which no other B is due."""
        taken = {pending.target for pending in self.responses}
        while cycle in taken:
            cycle += 1
        return cycle

    def check_read_written(self, now, burst_id, address):
        """A block is read only after its write and every earlier one are settled."""
        record = self.block_writes.get(address)
        if record is not None and record.applied is not None and now <= record.applied:
            self.checker.violation(now, f"AR id {burst_id} to 0x{address:x} in cycle {now}, before "
                                   f"the responses up to its write settled in cycle {record.applied}")

    def free_write_id(self, cycle):
        """An ID that no outstanding or timed-out write holds in cycle, or None."""
        for burst_id in range(AXI_ID_COUNT - 1, -1, -1):
            holder = self.write_ids.get(burst_id)
            if burst_id in self.timed_out_ids or (holder is not None and holder.busy(cycle)):
                continue
            return burst_id
        return None

    # Per-cycle response driving
    async def _run(self):
        from cocotb.triggers import FallingEdge, First, ReadWrite, RisingEdge
        edge = RisingEdge(self.clock)
        while True:
            await edge
            await ReadWrite()
            now = self.cycle()
            if not int(self.reset.value):
                if not self.in_reset:
                    self.enter_reset()
                continue
            if self.in_reset:
                self.leave_reset(now)
            self.step(now)
            release = self.checker.reset_release
            if (not self.reads and not self.responses and not self.write_addresses
                    and (not self.monitors or release is None or now - release > 2 * RESET_QUIET_CYCLES)
                    and not self.write_beats and self.ar_sink.empty() and self.aw_sink.empty()
                    and self.w_sink.empty() and not self.config.unknown_id_at
                    and not self.config.unknown_b_at and not self.late_bursts
                    and not self.early_b):
                await First(self.ar_sink.active_event.wait(), self.aw_sink.active_event.wait(),
                            self.w_sink.active_event.wait(), FallingEdge(self.reset))
                await ReadWrite()
                if int(self.reset.value):
                    self.step(self.cycle())

    def step(self, now, respond=True):
        for key, monitor in self.monitors:
            while not monitor.empty():
                monitor.recv_nowait()
                release = self.checker.reset_release
                if release is not None and now - release < RESET_QUIET_CYCLES:
                    self.counts[key] += 1
        while not self.ar_sink.empty():
            self.on_read(now, self.ar_sink.recv_nowait())
        while not self.aw_sink.empty():
            self.on_write_address(now, self.aw_sink.recv_nowait())
        while not self.w_sink.empty():
            self.on_write_beat(now, self.w_sink.recv_nowait())
        self.complete_writes(now)
        if not respond:
            return
        sample = now + PUSH_AHEAD
        picked = self.reads.pick(sample)
        if picked is not None:
            self.send_beat(*picked)
        elif self.late_bursts and self.late_bursts[0].target <= sample:
            self.send_late_beat(self.late_bursts[0])
        elif self.config.unknown_id_at and self.pending_unknown(sample):
            self.send_unknown(sample)
        b_sent = False
        if self.responses and self.responses[0].target <= sample:
            b_sent = True
            self.send_response(self.responses.pop(0), sample)
        if self.early_b and not b_sent:
            b_sent = self.send_early(self.early_b.pop(0), sample)
        due = [c for c in self.config.unknown_b_at if c <= sample]
        stray = self.free_write_id(sample) if due and not b_sent else None
        if stray is not None:
            self.config.unknown_b_at = tuple(c for c in self.config.unknown_b_at if c > sample)
            self.send_stray(stray, sample)
        for burst in self.reads.missed:
            if burst.eager_finish is not None and burst.eager_finish > burst.deadline:
                self.checker.violation(now, f"read id {burst.id} from cycle {burst.arrival}: "
                                       "read demand above one beat per cycle, no memory meets "
                                       "its deadline")
            else:
                self.model_late.append((now, f"read id {burst.id} from cycle {burst.arrival} "
                                        "left after its deadline by the memory model's choice"))
        self.reads.missed.clear()

    def send_stray(self, burst_id, sample):
        """Push a B with an ID that no write holds; record its cycle, ID and the writes held then."""
        held = sum(1 for record in self.write_ids.values() if record.busy(sample))
        self.stray_b.append((sample, burst_id, held))
        self.counts["unknown_ids"] += 1
        self.b_source.send_nowait(self.BTransaction(bid=burst_id, bresp=RESP_OKAY))

    def send_early(self, record, sample):
        """Push a B with the ID of a write whose last W beat is still to come, if it is."""
        remaining = 0
        if record in self.write_addresses:
            remaining = record.beats
            if self.write_addresses[0] is record:
                remaining -= len(self.write_burst)
        if remaining <= PUSH_AHEAD:
            self.counts["early_b_missed"] += 1
            return False
        self.counts["early_b"] += 1
        self.counts["unknown_ids"] += 1
        self.b_source.send_nowait(self.BTransaction(bid=record.id, bresp=RESP_OKAY))
        return True

    def send_response(self, record, sample):
        """Push the B of one write; a B after the write's time-out goes as OKAY and counts late."""
        if record.timed_out:
            self.counts["late_b"] += 1
            self.b_source.send_nowait(self.BTransaction(bid=record.id, bresp=RESP_OKAY))
            return
        record.free_at = record.target
        if record.resp == RESP_SLVERR:
            self.counts["write_slverr"] += 1
        elif record.resp == RESP_DECERR:
            self.counts["write_decerr"] += 1
        if record.index < self.answered_index:
            self.counts["reordered_b"] += 1
        self.answered_index = max(self.answered_index, record.index)
        self.b_source.send_nowait(self.BTransaction(bid=record.id, bresp=record.resp))

    def pending_unknown(self, sample):
        due = [c for c in self.config.unknown_id_at if c <= sample]
        if due:
            self.config.unknown_id_at = tuple(c for c in self.config.unknown_id_at if c > sample)
            return True
        return False

    def send_unknown(self, sample):
        busy = {burst.id for burst in self.reads.bursts} | self.dropped_ids
        for burst_id in range(AXI_ID_COUNT - 1, -1, -1):
            if burst_id not in busy:
                break
        self.counts["unknown_ids"] += 1
        self.r_source.send_nowait(self.RTransaction(rid=burst_id, rdata=0, rlast=1, rresp=0, ruser=0))

    def send_late_beat(self, burst):
        """One beat of a burst that arrives after its read time-out, to be ignored."""
        address = burst.address + burst.sent * CELL_BYTES
        data = int.from_bytes(self.memory.read(address, CELL_BYTES), "little")
        burst.sent += 1
        last = 1 if burst.sent == burst.beats else 0
        self.counts["late_beats"] += 1
        if last:
            self.late_bursts.remove(burst)
            self.dropped_ids.discard(burst.id)
        self.r_source.send_nowait(self.RTransaction(rid=burst.id, rdata=data, rlast=last, rresp=RESP_OKAY,
                                                    ruser=self.user.get(address, 0)))

    def inject_first_cycle(self):
        """Push an R beat and a B that reach the manager in the first cycle after reset."""
        self.counts["late_beats"] += 1
        self.counts["late_b"] += 1
        self.r_source.send_nowait(self.RTransaction(rid=AXI_ID_COUNT - 1, rdata=0, rlast=1,
                                                    rresp=RESP_OKAY, ruser=0))
        self.b_source.send_nowait(self.BTransaction(bid=0, bresp=RESP_OKAY))

    def inject_b(self, foreign):
        """Push one B that no write waits for: with an ID that no outstanding or
        timed-out write holds it breaks the contract, and with ID 0 in the quiet
        window after reset it is late. Return the ID."""
        if foreign:
            sample = self.cycle() + PUSH_AHEAD
            burst_id = self.free_write_id(sample)
            if burst_id is None:
                raise RuntimeError("every write ID is held, so no stray B can be sent")
            self.send_stray(burst_id, sample)
            return burst_id
        self.counts["late_b"] += 1
        self.b_source.send_nowait(self.BTransaction(bid=0, bresp=RESP_OKAY))
        return 0

    def send_beat(self, burst, index):
        address = burst.address + index * CELL_BYTES
        data = int.from_bytes(self.memory.read(address, CELL_BYTES), "little")
        resp = burst.resp or burst.beat_resp.get(index, RESP_OKAY)
        if index >= burst.beats:
            # An extra beat after RLAST, for a read that is no longer outstanding
            resp = RESP_OKAY
            self.counts["unknown_ids"] += 1
        if resp == RESP_SLVERR:
            self.counts["read_slverr"] += 1
        elif resp == RESP_DECERR:
            self.counts["read_decerr"] += 1
        self.counts["read_beats"] += 1
        last = 1 if index >= burst.beats - 1 else 0
        if burst.sent == burst.limit:
            latency = self.cycle() + PUSH_AHEAD - burst.arrival
            self.read_latency_max = max(self.read_latency_max, latency)
            self.reads_at_limit += latency == READ_LATENCY_MAX
        if last:
            if burst.sequence < self.finished_sequence:
                self.counts["reordered_bursts"] += 1
            self.finished_sequence = max(self.finished_sequence, burst.sequence)
        self.r_source.send_nowait(self.RTransaction(rid=burst.id, rdata=data, rlast=last, rresp=resp,
                                                    ruser=self.user.get(address, 0)))

    # Reset
    def enter_reset(self):
        self.in_reset = True
        # Discard requests sampled in the edge that entered reset
        for sink in (self.ar_sink, self.aw_sink, self.w_sink):
            while not sink.empty():
                sink.recv_nowait()
        if self.config.replay_after_reset:
            # Keep driving what was in flight so it lands in the first cycles after reset
            for burst in list(self.reads.bursts):
                while burst.sent < burst.limit:
                    index = burst.sent
                    burst.sent += 1
                    self.send_beat(burst, index)
            for record in self.responses:
                self.b_source.send_nowait(self.BTransaction(bid=record.id, bresp=RESP_OKAY))
        else:
            self.r_source.clear()
            self.b_source.clear()
        self.reads.clear()
        self.late_bursts = []
        self.write_addresses.clear()
        self.write_beats.clear()
        self.clear_writes()
        self.new_counts()

    def clear_writes(self):
        """Forget every write in flight, as at reset."""
        self.write_burst = []
        self.responses = []
        self.write_ids = {}
        self.timed_out_ids = set()
        self.block_writes = {}
        self.applied_until = None
        self.last_in_order = None
        self.answered_index = 0
        self.early_b = []

    def leave_reset(self, now):
        # The reset is released just after the edge seen here, so the first cycle out of reset is the next one
        self.in_reset = False
        self.checker.reset_release = now + 1

    def claimed_blocks(self):
        """Blocks written to DRAM that never came back by a read."""
        return len(self.written_blocks - self.page_poison.read_blocks)

    def summary(self):
        counts = ", ".join(f"{key} {value}" for key, value in self.counts.items() if value)
        text = (f"{counts}; longest read {self.read_latency_max} cycles from AR to the last beat, "
                f"{self.reads_at_limit} reads at exactly {READ_LATENCY_MAX}")
        if self.ar_paused:
            text += f"; ARREADY low in {self.ar_paused} cycles with ARVALID high"
        if self.read_excess:
            text += (f"; read demand exceeded one beat per cycle by {self.read_excess} beats "
                     f"(ARs up to cycle {self.read_excess_cycle})")
        if self.latest:
            text += (f"; reads queued up to {self.eager_queueing} cycles in an eager memory, "
                     f"{self.reads.margin} cycles kept in reserve")
        return text
