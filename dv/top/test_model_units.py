"""Unit tests of the reference model, scoreboard, memory shim rules and traffic."""

import random
from collections import deque

import pytest

from pbm_memory import (ContractChecker, PagePoison, ReadBurst, ReadScheduler, StallPattern,
                        check_stall_pattern)
from pbm_model import (DROP_BUFFER_FULL, DROP_INVALID, EGRESS_DELAY, LATENCY_COVER, MODES, READ_LATENCY_MAX, STATUS_EMPTY,
                       STATUS_FLUSHED, STATUS_INVALID, STATUS_OK, STATUS_POISONED, PbmModel,
                       decode_address, dram_address, output_user)
from pbm_scoreboard import Scoreboard
from pbm_traffic import (Availability, Directed, FillDrain, HotSpot, Phases, Subset, Uniform,
                         pause_bursts)


# Model rules
def test_mode_table_matches_delay_formula():
    for mode in MODES[:2]:
        assert mode.delay_entries == (mode.queues + 1) * (mode.block - 1) + 1 + LATENCY_COVER
        assert mode.head_bound == mode.queues * (mode.block - 1) + mode.block + LATENCY_COVER
    assert [m.cell_delay for m in MODES] == [3804, 4068, 136]


def test_requestable_lag():
    model = PbmModel(2)
    model.accept_cell(10, 5, 0x1234, 99)
    assert model.requestable(5, 12) == 0
    assert model.requestable(5, 13) == 1
    entry = model.step(12, 5)
    assert entry.status == STATUS_EMPTY
    entry = model.step(13, 5)
    assert entry.status == STATUS_OK and entry.cell.data == 99


def test_cell_and_request_in_one_cycle():
    model = PbmModel(0)
    model.accept_cell(20, 3, 1, 1)
    entry = model.step(20, 3)
    assert entry.status == STATUS_EMPTY


def test_last_cell_claimed_by_earlier_request():
    model = PbmModel(0)
    model.accept_cell(0, 7, 1, 1)
    assert model.step(5, 7).status == STATUS_OK
    assert model.step(6, 7).status == STATUS_EMPTY


def test_refusal_precedence():
    model = PbmModel(2)
    model.start_flush(70 % 64)
    assert model.step(1, 70).status == STATUS_INVALID
    assert model.step(2, 70 % 64).status == STATUS_FLUSHED
    assert model.step(3, 1).status == STATUS_EMPTY
    assert model.accept_cell(4, 64, 0, 0) == DROP_INVALID
    assert model.counts["refused_invalid"] == 1
    assert model.counts["refused_flushed"] == 1
    assert model.counts["refused_empty"] == 1
    assert model.counts["drop_invalid"] == 1


def test_flush_turns_pending_real_requests_into_placeholders():
    model = PbmModel(2)
    for cycle in range(4):
        model.accept_cell(cycle, 6, cycle, cycle)
    first = model.step(10, 6)
    second = model.step(11, 6)
    model.start_flush(6, 12)
    assert first.status == STATUS_FLUSHED and first.cell is None
    assert second.status == STATUS_FLUSHED
    assert model.accept_cell(12, 6, 0, 0) == "flushing"
    assert model.step(12, 6).status == STATUS_FLUSHED
    model.end_flush(6)
    assert model.step(13, 6).status == STATUS_EMPTY


def test_per_queue_order():
    model = PbmModel(0)
    for index in range(6):
        model.accept_cell(index, index % 2, index, index)
    got = [model.step(10 + k, k % 2).cell.data for k in range(6)]
    assert got == [0, 1, 2, 3, 4, 5]


def test_exit_after_delay_entries_advance_cycles():
    model = PbmModel(2)
    entry = model.step(100, 9)
    cycle = 100
    for _ in range(MODES[2].delay_entries - 1):
        cycle += 1
        model.step(cycle)
    assert entry.exit_cycle is None
    model.step(cycle + 1)
    assert entry.exit_cycle == 100 + MODES[2].delay_entries


def test_exit_skips_cycles_with_deq_ready_low():
    model = PbmModel(2)
    entry = model.step(0, 9)
    cycle = 0
    advances = 0
    while entry.exit_cycle is None:
        cycle += 1
        if cycle % 3 == 0:
            continue
        model.step(cycle)
        advances += 1
    assert advances == MODES[2].delay_entries


def test_address_round_trip():
    for mode in MODES:
        address = dram_address(1, mode, 32767, mode.blocks_per_page - 1)
        assert decode_address(address, 1, mode) == (32767, mode.blocks_per_page - 1, 0)
        assert decode_address(address + 128, 1, mode) == (32767, mode.blocks_per_page - 1, 1)
        assert decode_address(address, 0, mode) is None


# An ideal buffer written from the specification, cycle by cycle
class IdealBuffer:
    FIFO_DEPTH = 8

    def __init__(self, mode, fault=None):
        self.mode = MODES[mode]
        self.cells = [deque() for _ in range(512)]
        self.claimed = [0] * 512
        self.line = deque()
        self.pipe = [None, None, None]
        self.fifo = deque()
        self.advances = 0
        self.fault = fault
        self.count = 0

    def deq_ready(self):
        in_pipe = sum(1 for p in self.pipe if p is not None)
        return len(self.fifo) + in_pipe + 1 <= self.FIFO_DEPTH

    def output(self):
        return self.fifo[0] if self.fifo else None

    def clock(self, cycle, cell, request, tready):
        ready = self.deq_ready()
        if self.fifo and tready:
            self.fifo.popleft()
        if self.pipe[2] is not None:
            self.fifo.append(self.pipe[2])
        self.pipe = [None, self.pipe[0], self.pipe[1]]
        if cell is not None:
            queue, tag, data = cell
            if queue < self.mode.queues:
                self.cells[queue].append((cycle, tag, data))
        if ready:
            self.advances += 1
            if request is not None:
                self.line.append((self.advances + self.mode.delay_entries, self.serve(cycle, request)))
            if self.line and self.line[0][0] == self.advances:
                self.pipe[0] = self.line.popleft()[1]
        return ready

    def serve(self, cycle, queue):
        self.count += 1
        if queue >= self.mode.queues:
            return (0, queue, output_user(STATUS_INVALID, 0))
        cells = self.cells[queue]
        if not cells or cells[0][0] > cycle - 3:
            return (0, queue, output_user(STATUS_EMPTY, 0))
        _, tag, data = cells.popleft()
        if self.fault == "tag" and self.count == 50:
            tag ^= 1
        return (data, queue, output_user(STATUS_OK, tag))


def run_ideal(mode=2, cycles=3000, seed="ideal-amber", tready_low=0.0, fault=None,
              delay_shift=0, invalid_share=0.0):
    rng = random.Random(seed)
    model = PbmModel(mode)
    scoreboard = Scoreboard(model)
    dut = IdealBuffer(mode, fault)
    available = Availability(MODES[mode].queues)
    pattern = Uniform(MODES[mode].queues, rng)
    tready_pattern = pause_bursts(rng, tready_low) if tready_low else None
    pending_cell = None
    pending_request = None
    waiting = True
    delayed = deque()
    total = cycles + 4 * MODES[mode].cell_delay
    for cycle in range(total):
        if pending_cell is None and cycle < cycles:
            queue = pattern.arrival(cycle)
            if queue is not None:
                pending_cell = (queue, rng.getrandbits(16), rng.getrandbits(64))
        if pending_request is None and cycle < cycles:
            available.advance(cycle)
            if invalid_share and rng.random() < invalid_share:
                pending_request = MODES[mode].queues + 3
            else:
                queue = pattern.departure(cycle, available)
                if queue is not None:
                    available.claim(queue)
                    pending_request = queue
        tready = next(tready_pattern) if tready_pattern else True
        out = dut.output()
        if delay_shift and out is not None:
            delayed.append(out)
        ready = dut.deq_ready()
        if pending_cell is not None:
            queue, tag, data = pending_cell
            stored = model.accept_cell(cycle, queue, tag, data)
            if not isinstance(stored, str):
                available.stored(cycle, queue)
        if ready:
            model.step(cycle, pending_request)
        if out is not None:
            if waiting:
                scoreboard.output_valid(cycle + delay_shift)
                waiting = False
            if tready:
                scoreboard.output_transfer(cycle + delay_shift, *out)
                waiting = True
        dut.clock(cycle, pending_cell, pending_request if ready else None, tready)
        pending_cell = None
        if ready:
            pending_request = None
    scoreboard.finish(total)
    return scoreboard


def test_ideal_buffer_passes():
    scoreboard = run_ideal()
    assert scoreboard.failure_count == 0, [f.line() for f in scoreboard.failures[:5]]
    assert scoreboard.outputs > 2000
    assert set(scoreboard.delay_counts) == {MODES[2].cell_delay}


def test_ideal_buffer_with_backpressure_passes():
    scoreboard = run_ideal(tready_low=0.3, cycles=4000, seed="ideal-backpressure-birch")
    assert scoreboard.failure_count == 0, [f.line() for f in scoreboard.failures[:5]]
    assert scoreboard.delay_max > MODES[2].cell_delay


def test_ideal_buffer_refusals_pass():
    scoreboard = run_ideal(invalid_share=0.05, seed="ideal-refusals-cedar")
    assert scoreboard.failure_count == 0, [f.line() for f in scoreboard.failures[:5]]
    assert scoreboard.status_counts[STATUS_INVALID] > 0


def test_scoreboard_catches_late_output():
    scoreboard = run_ideal(delay_shift=1, seed="ideal-late-dahlia")
    assert any(f.kind == "output cycle" for f in scoreboard.failures)


def test_scoreboard_catches_wrong_tag():
    scoreboard = run_ideal(fault="tag", seed="ideal-tag-elm")
    assert [f.kind for f in scoreboard.failures] == ["tag"]


def test_scoreboard_catches_missing_and_extra():
    model = PbmModel(2)
    scoreboard = Scoreboard(model)
    model.accept_cell(0, 1, 5, 77)
    entry = model.step(3, 1)
    for cycle in range(4, 3 + MODES[2].delay_entries + 1):
        model.step(cycle)
    assert entry.exit_cycle == 3 + MODES[2].delay_entries
    scoreboard.output_transfer(entry.exit_cycle + EGRESS_DELAY, 77, 1, output_user(STATUS_OK, 5))
    assert scoreboard.failure_count == 0
    scoreboard.output_transfer(entry.exit_cycle + EGRESS_DELAY + 1, 0, 1, 0)
    assert scoreboard.failures[-1].kind == "extra output"
    model.step(500, 1)
    scoreboard.finish(600)
    assert scoreboard.failures[-1].kind == "missing output"


def test_scoreboard_poison_oracle():
    model = PbmModel(2)
    scoreboard = Scoreboard(model, poison_oracle=lambda cell: cell.serial == 0)
    model.accept_cell(0, 1, 5, 77)
    model.accept_cell(1, 1, 6, 78)
    model.step(4, 1)
    model.step(5, 1)
    cycle = 5
    while model.expected[-1].exit_cycle is None:
        cycle += 1
        model.step(cycle)
    first, second = model.expected
    scoreboard.output_transfer(first.exit_cycle + 4, 0, 1, output_user(STATUS_POISONED, 0))
    scoreboard.output_transfer(second.exit_cycle + 4, 78, 1, output_user(STATUS_POISONED, 6))
    assert [f.kind for f in scoreboard.failures] == ["status"]


def test_scoreboard_poisoned_payload():
    model = PbmModel(2)
    cells = [model.accept_cell(cycle, 1, 5 + cycle, 77 + cycle) for cycle in range(3)]

    # Cell 0 never arrived, the others came back with an error response
    def payloads(cell):
        return ((0, 0),) if cell.serial == cells[0].serial else ((cell.data, cell.tag),)

    scoreboard = Scoreboard(model, poison_oracle=lambda cell: True, poison_payloads=payloads)
    for cycle in range(4, 7):
        model.step(cycle, 1)
    cycle = 7
    while model.expected[-1].exit_cycle is None:
        cycle += 1
        model.step(cycle)
    first, second, third = model.expected
    scoreboard.output_transfer(first.exit_cycle + 4, 0, 1, output_user(STATUS_POISONED, 0))
    scoreboard.output_transfer(second.exit_cycle + 4, 78, 1, output_user(STATUS_POISONED, 6))
    scoreboard.output_transfer(third.exit_cycle + 4, 0, 1, output_user(STATUS_POISONED, 0))
    assert [f.kind for f in scoreboard.failures] == ["poisoned payload"]
    assert scoreboard.failures[0].index == third.index


def test_tail_room_drops_as_buffer_full():
    model = PbmModel(0)
    model.tail_room = 2
    results = [model.accept_cell(cycle, 4, cycle, cycle) for cycle in range(4)]
    assert results[2:] == [DROP_BUFFER_FULL, DROP_BUFFER_FULL]
    assert model.counts["drop_buffer_full"] == 2 and len(model.queues[4]) == 2
    model.tail_room = None
    assert model.accept_cell(9, 4, 9, 9) is not DROP_BUFFER_FULL


def test_directed_traffic_keeps_reserved_queues_out():
    rng = random.Random("directed-sage")
    traffic = Directed(Subset(512, rng, members=(1, 7), rate_in=1.0, rate_out=1.0), reserved=(7,))
    traffic.add_cells(100, 7, 3)
    traffic.add_requests(105, 7)
    available = Availability(512)
    arrivals = [traffic.arrival(cycle) for cycle in range(95, 110)]
    assert arrivals[5:8] == [7, 7, 7]
    assert all(queue in (None, 1) for index, queue in enumerate(arrivals) if not 5 <= index < 8)
    assert traffic.departure(105, available) == 7
    assert not traffic.arrivals_done(110)
    traffic.stop_cycle = 110
    assert traffic.arrivals_done(110) and traffic.arrival(111) is None


# Memory shim rules
def drive_scheduler(bursts, interleave=False, seed="scheduler-fern"):
    scheduler = ReadScheduler(interleave, random.Random(seed))
    pending = sorted(bursts, key=lambda b: b.arrival)
    beats = []
    sample = 0
    while pending or len(scheduler):
        while pending and pending[0].arrival + 2 <= sample:
            scheduler.add(pending.pop(0))
        picked = scheduler.pick(sample)
        if picked is not None:
            beats.append((sample, picked[0], picked[1]))
        sample += 1
    return scheduler, beats


def test_read_scheduler_at_maximum_latency():
    bursts = [ReadBurst(k % 32, 0, 8, 8 * k, 8 * k + READ_LATENCY_MAX, k) for k in range(40)]
    scheduler, beats = drive_scheduler(bursts)
    last = {b.sequence: s for s, b, i in beats if i == b.beats - 1}
    assert all(last[b.sequence] == b.arrival + READ_LATENCY_MAX for b in bursts)
    assert not scheduler.missed


@pytest.mark.parametrize("interleave", [False, True])
def test_read_scheduler_random_meets_deadlines_and_reorders(interleave):
    rng = random.Random("scheduler-random-gorse")
    bursts = []
    arrival = 0
    for k in range(300):
        arrival += rng.choice([4, 8, 12, 16])
        target = rng.randint(arrival + 2 + 7, arrival + READ_LATENCY_MAX)
        bursts.append(ReadBurst(k % 32, 0x1000 * k, 8, arrival, target, k))
    scheduler, beats = drive_scheduler(bursts, interleave)
    assert not scheduler.missed
    order = {}
    for sample, burst, index in beats:
        assert sample <= burst.deadline
        assert index == order.get(burst.sequence, 0)
        order[burst.sequence] = index + 1
    finish = [b.sequence for s, b, i in beats if i == b.beats - 1]
    assert finish != sorted(finish)
    by_id = {}
    for sequence in finish:
        burst_id = bursts[sequence].id
        assert sequence > by_id.get(burst_id, -1)
        by_id[burst_id] = sequence
    if interleave:
        switches = sum(1 for a, b in zip(beats, beats[1:])
                       if a[1] is not b[1] and a[2] != a[1].beats - 1)
        assert switches > 0


def latest_first_start(bursts):
    """Edge at which the oldest burst held must start, packing the bursts backwards
    from the latest deadline."""
    end = None
    start = None
    for burst in sorted(bursts, key=lambda b: (b.deadline, b.sequence), reverse=True):
        end = burst.deadline if end is None else min(burst.deadline, end)
        start = end - burst.remaining + 1
        end = start - 1
    return start


def latest_must_start(bursts, sample, beats):
    """Whether the max setting starts a burst at this sample edge, by backward packing:
    when the bursts held leave it no later edge, or when a read whose AR comes in the
    next cycle could be met now but not from the next edge."""
    if latest_first_start(bursts) <= sample:
        return True
    if len(bursts) >= 32:
        return False
    coming = ReadBurst(0, 0, beats, sample - 1, sample - 1 + READ_LATENCY_MAX, 1 << 30)
    return latest_first_start(list(bursts) + [coming]) == sample


def drive_latest(arrivals, beats):
    """Run the max setting's schedule over ARs at the given cycles, checking each
    edge against the backward packing; return the last-beat latency of every read."""
    scheduler = ReadScheduler(latest=True)
    bursts = [ReadBurst(k % 32, 0, beats, arrival, arrival + READ_LATENCY_MAX, k)
              for k, arrival in enumerate(arrivals)]
    pending = deque(bursts)
    latency = {}
    sample = 0
    while pending or len(scheduler):
        while pending and pending[0].arrival + 2 <= sample:
            scheduler.add(pending.popleft())
        idle = scheduler.current is None and len(scheduler) > 0
        due = latest_must_start(scheduler.bursts, sample, beats) if idle else None
        picked = scheduler.pick(sample)
        if idle:
            assert (picked is not None) == due, f"edge {sample}"
        if picked is not None and picked[1] == beats - 1:
            latency[picked[0].sequence] = sample - picked[0].arrival
        sample += 1
    assert not scheduler.missed
    return [latency[burst.sequence] for burst in bursts]


def outstanding_reads(arrivals, latencies, cycle):
    return sum(1 for arrival, latency in zip(arrivals, latencies)
               if arrival <= cycle < arrival + latency)


@pytest.mark.parametrize("beats", [4, 8, 16])
def test_latest_reads_back_to_back(beats):
    count = READ_LATENCY_MAX // beats
    arrivals = list(range(100, 100 + count))
    latencies = drive_latest(arrivals, beats)
    assert latencies[-1] == READ_LATENCY_MAX
    # Each earlier read ends one burst before the next, as the channel allows
    for index in range(count - 1):
        assert arrivals[index] + latencies[index] == arrivals[index + 1] + latencies[index + 1] - beats


@pytest.mark.parametrize("beats, gaps", [(4, (5, 9)), (8, (9, 14)), (16, (20, 28))])
def test_latest_reads_spread_out(beats, gaps):
    rng = random.Random(f"latest-spread-{beats}-aster")
    arrivals = [0]
    for _ in range(300):
        arrivals.append(arrivals[-1] + rng.randint(*gaps))
    latencies = drive_latest(arrivals, beats)
    assert latencies == [READ_LATENCY_MAX] * len(arrivals)
    assert max(outstanding_reads(arrivals, latencies, cycle) for cycle in arrivals) <= 32


def test_latest_reads_bunch_after_spread_out_stretch():
    """Mode 2 reads spread out for a long stretch, then one AR per cycle on every free ID."""
    rng = random.Random("latest-bunch-juniper")
    beats = 4
    arrivals = [0]
    while arrivals[-1] < 1500:
        arrivals.append(arrivals[-1] + rng.randint(5, 7))
    spread = len(arrivals)
    # Count the reads still held at the deadline when the bunch starts
    first = arrivals[-1] + 1
    held = sum(1 for arrival in arrivals if first < arrival + READ_LATENCY_MAX)
    arrivals += [first + index for index in range(32 - held)]
    latencies = drive_latest(arrivals, beats)
    assert 32 - held >= 8
    assert max(outstanding_reads(arrivals, latencies, cycle) for cycle in arrivals) <= 32
    assert all(latency == READ_LATENCY_MAX for arrival, latency in zip(arrivals, latencies)
               if arrival + latency < first)
    assert latencies[-1] == READ_LATENCY_MAX
    assert min(latencies[spread:]) < READ_LATENCY_MAX


def test_latest_reads_keep_the_margin():
    scheduler = ReadScheduler(latest=True, margin=20)
    bursts = [ReadBurst(k % 32, 0, 8, 12 * k, 12 * k + READ_LATENCY_MAX, k) for k in range(50)]
    pending = deque(bursts)
    last = {}
    sample = 0
    while pending or len(scheduler):
        while pending and pending[0].arrival + 2 <= sample:
            scheduler.add(pending.popleft())
        picked = scheduler.pick(sample)
        if picked is not None and picked[1] == 7:
            last[picked[0].sequence] = sample - picked[0].arrival
        sample += 1
    assert sorted(set(last.values())) == [READ_LATENCY_MAX - 20]


@pytest.mark.parametrize("kind", ["max", "random", "frequent"])
def test_stall_pattern_keeps_acceptance_rule(kind):
    pattern = iter(StallPattern(kind, random.Random("stall-hazel")))
    flags = [next(pattern) for _ in range(50000)]
    assert check_stall_pattern(flags) is None
    assert sum(flags) > 0


def test_stall_rule_checker_rejects_breaks():
    assert check_stall_pattern([True] * 17) is not None
    assert check_stall_pattern(([True] * 10 + [False] * 500) * 2) is not None


def test_contract_checker():
    mode = MODES[0]
    checker = ContractChecker(mode, dram_base=1, page_limit=100)
    checker.reset_release = 0
    good = dram_address(1, mode, 5, 3)
    checker.check_address(200, "AR", 0, good, 7, 7, 1)
    assert checker.violations == []
    checker.check_address(200, "AR", 0, good, 15, 7, 1)
    checker.check_address(200, "AR", 0, good, 7, 6, 1)
    checker.check_address(200, "AR", 0, good, 7, 7, 2)
    checker.check_address(200, "AR", 0, good + 128, 7, 7, 1)
    checker.check_address(200, "AR", 0, dram_address(1, mode, 100, 0), 7, 7, 1)
    checker.check_address(100, "AW", 0, good, 7, 7, 1)
    assert len(checker.violations) == 6


def test_page_poison_rules():
    poison = PagePoison()
    for block in range(4):
        poison.written(9, block)
    poison.write_failed(9, 1, 1)
    assert poison.read(9, 0) is False
    assert poison.read(9, 1) is True
    assert poison.read(9, 3) is True
    # A failed block taken by a transfer poisons nothing
    for block in range(4):
        poison.written(10, block)
    poison.write_failed(10, 1, 1)
    assert poison.read(10, 2) is False
    # A new chain on the page starts clean
    poison.written(9, 0)
    assert poison.read(9, 3) is False


# Traffic
def test_availability_matches_model():
    rng = random.Random("availability-iris")
    model = PbmModel(2)
    available = Availability(64)
    for cycle in range(2000):
        if rng.random() < 0.9:
            queue = rng.randrange(64)
            model.accept_cell(cycle, queue, 0, cycle)
            available.stored(cycle, queue)
        available.advance(cycle + 1)
        for queue in range(64):
            assert available.count[queue] == model.requestable(queue, cycle + 1)
        if available.ready and rng.random() < 0.9:
            queue = available.ready.choice(rng)
            available.claim(queue)
            assert model.step(cycle + 1, queue).status == STATUS_OK


def test_patterns_pick_only_available_queues():
    rng = random.Random("patterns-juniper")
    for cls in (Uniform, HotSpot, FillDrain):
        pattern = cls(64, rng)
        phases = Phases(pattern, 100, 1000)
        available = Availability(64)
        for cycle in range(1200):
            queue = phases.arrival(cycle)
            if queue is not None:
                available.stored(cycle, queue)
            available.advance(cycle)
            queue = phases.departure(cycle, available)
            if queue is not None:
                assert available.count[queue] > 0
                available.claim(queue)
        assert phases.arrivals_done(1100)


def test_fill_drain_empties_one_queue_at_a_time():
    rng = random.Random("fill-drain-kale")
    pattern = FillDrain(8, rng, rate_in=1.0, rate_out=1.0)
    available = Availability(8)
    for cycle in range(64):
        available.stored(cycle, pattern.pick_arrival())
    available.advance(100)
    served = [pattern.departure(100, available) for _ in range(1)]
    sequence = []
    for _ in range(64):
        queue = pattern.departure(100, available)
        available.claim(queue)
        sequence.append(queue)
    assert served[0] == 0
    assert sequence == sorted(sequence)


def test_pause_bursts_share():
    pattern = pause_bursts(random.Random("pause-laurel"), 0.25)
    flags = [next(pattern) for _ in range(200000)]
    assert 0.2 < 1 - sum(flags) / len(flags) < 0.3


def test_read_scheduler_margin_keeps_lone_bursts_at_the_limit():
    bursts = [ReadBurst(k % 32, 0, 16, 300 * k, 300 * k + READ_LATENCY_MAX, k) for k in range(10)]
    pairs = [ReadBurst((k + 10) % 32, 0, 16, 5000 + 200 * (k // 2) + k % 2,
                       5000 + 200 * (k // 2) + k % 2 + READ_LATENCY_MAX, 10 + k) for k in range(10)]
    scheduler = ReadScheduler(False, random.Random("margin-olive"), margin=64)
    pending = bursts + pairs
    last = {}
    sample = 0
    while pending or len(scheduler):
        while pending and pending[0].arrival + 2 <= sample:
            scheduler.add(pending.pop(0))
        picked = scheduler.pick(sample)
        if picked is not None and picked[1] == 15:
            last[picked[0].sequence] = sample
        sample += 1
    assert all(last[b.sequence] - b.arrival == READ_LATENCY_MAX for b in bursts)
    assert all(last[b.sequence] - b.arrival <= READ_LATENCY_MAX for b in pairs)
    assert not scheduler.missed
