"""Arrival and departure patterns for top-level tests."""

from collections import deque

from pbm_model import REQUESTABLE_LAG

LINE_RATE = 0.977


class QueueSet:
    """Set of queue numbers with constant-time random choice."""

    def __init__(self):
        self.items = []
        self.position = {}

    def __len__(self):
        return len(self.items)

    def __contains__(self, item):
        return item in self.position

    def add(self, item):
        if item not in self.position:
            self.position[item] = len(self.items)
            self.items.append(item)

    def discard(self, item):
        index = self.position.pop(item, None)
        if index is None:
            return
        last = self.items.pop()
        if index < len(self.items):
            self.items[index] = last
            self.position[last] = index

    def choice(self, rng):
        return self.items[int(rng.random() * len(self.items))]

    def clear(self):
        self.items.clear()
        self.position.clear()


class Availability:
    """Requestable cells per queue, as the egress scheduler of the test sees them.

    A cell accepted in cycle t becomes requestable for a request accepted in
    t + 3; a request issued by the test claims one cell when it is driven.
    """

    def __init__(self, queues):
        self.count = [0] * queues
        self.ready = QueueSet()
        self.incoming = deque()
        self.backlog = 0

    def reset(self):
        self.count = [0] * len(self.count)
        self.ready.clear()
        self.incoming.clear()
        self.backlog = 0

    def resize(self, queues):
        self.count = [0] * queues
        self.reset()

    def stored(self, cycle, queue):
        self.incoming.append((cycle + REQUESTABLE_LAG, queue))
        self.backlog += 1

    def advance(self, request_cycle):
        """Make visible every cell that a request in request_cycle can see."""
        incoming = self.incoming
        while incoming and incoming[0][0] <= request_cycle:
            _, queue = incoming.popleft()
            self.count[queue] += 1
            self.ready.add(queue)

    def forget(self, queue):
        """Drop every cell of a flushed queue, visible or not."""
        self.backlog -= self.count[queue]
        self.count[queue] = 0
        self.ready.discard(queue)
        kept = deque(item for item in self.incoming if item[1] != queue)
        self.backlog -= len(self.incoming) - len(kept)
        self.incoming = kept

    def claim(self, queue):
        self.count[queue] -= 1
        self.backlog -= 1
        if self.count[queue] == 0:
            self.ready.discard(queue)


class Pattern:
    """Arrival queue choice and departure choice; None means idle."""

    name = "pattern"

    def __init__(self, queues, rng, rate_in=LINE_RATE, rate_out=LINE_RATE):
        self.queues = queues
        self.rng = rng
        self.rate_in = rate_in
        self.rate_out = rate_out

    def arrival(self, cycle):
        if self.rng.random() >= self.rate_in:
            return None
        return self.pick_arrival()

    def departure(self, cycle, available):
        if not available.ready or self.rng.random() >= self.rate_out:
            return None
        return self.pick_departure(available)

    def pick_arrival(self):
        return int(self.rng.random() * self.queues)

    def pick_departure(self, available):
        return available.ready.choice(self.rng)


class Uniform(Pattern):
    name = "uniform"


class HotSpot(Pattern):
    """A few hot queues take a fixed share of arrivals and departures."""

    name = "hot-spot"

    def __init__(self, queues, rng, hot=4, share=0.5, **kwargs):
        super().__init__(queues, rng, **kwargs)
        self.hot = sorted(rng.sample(range(queues), hot))
        self.share = share

    def pick_arrival(self):
        if self.rng.random() < self.share:
            return self.hot[int(self.rng.random() * len(self.hot))]
        return int(self.rng.random() * self.queues)

    def pick_departure(self, available):
        if self.rng.random() < self.share:
            hot = [q for q in self.hot if available.count[q] > 0]
            if hot:
                return hot[int(self.rng.random() * len(hot))]
        return available.ready.choice(self.rng)


class FillDrain(Pattern):
    """Arrivals in turn over every queue; departures empty one queue at a time."""

    name = "fill-drain"

    def __init__(self, queues, rng, **kwargs):
        super().__init__(queues, rng, **kwargs)
        self.next_arrival = 0
        self.draining = 0

    def pick_arrival(self):
        queue = self.next_arrival
        self.next_arrival = (queue + 1) % self.queues
        return queue

    def pick_departure(self, available):
        if available.count[self.draining] == 0:
            for step in range(1, self.queues + 1):
                queue = (self.draining + step) % self.queues
                if available.count[queue] > 0:
                    self.draining = queue
                    break
        return self.draining


class Single(Pattern):
    """Every cell and request on one queue."""

    name = "single"

    def __init__(self, queues, rng, queue=0, **kwargs):
        super().__init__(queues, rng, **kwargs)
        self.queue = queue

    def pick_arrival(self):
        return self.queue

    def pick_departure(self, available):
        return self.queue if available.count[self.queue] > 0 else None


class Phases:
    """Fill with arrivals only, run both directions, then drain."""

    def __init__(self, pattern, fill, run, drain=True):
        self.pattern = pattern
        self.fill_end = fill
        self.run_end = fill + run
        self.drain = drain
        self.start = 0

    def arrival(self, cycle):
        if cycle - self.start >= self.run_end:
            return None
        return self.pattern.arrival(cycle)

    def departure(self, cycle, available):
        elapsed = cycle - self.start
        if elapsed < self.fill_end:
            return None
        if elapsed < self.run_end:
            return self.pattern.departure(cycle, available)
        if not self.drain:
            return None
        queue = self.pattern.departure(cycle, available)
        if queue is None and available.ready:
            # Drain what the pattern leaves behind
            queue = available.ready.choice(self.pattern.rng)
        return queue

    def arrivals_done(self, cycle):
        return cycle - self.start >= self.run_end


def pause_bursts(rng, low_share, mean_run=8):
    """TREADY pattern: random low runs taking about low_share of cycles."""
    while True:
        run = 1 + int(rng.expovariate(1.0 / mean_run))
        high = 1 + int(rng.expovariate(low_share / (mean_run * (1 - low_share))))
        for _ in range(high):
            yield True
        for _ in range(run):
            yield False


class Alternating(Pattern):
    """Departures alternate between deep queues (DRAM reads) and fresh queues (transfers).

    The lower half of the queues is filled deep first. During a read phase
    requests go to the deep half while cells arrive for the fresh half; during
    a transfer phase requests go to the fresh half while the deep half is
    refilled.
    """

    name = "alternating"

    def __init__(self, queues, rng, period=128, **kwargs):
        super().__init__(queues, rng, **kwargs)
        self.half = queues // 2
        self.period = period
        self.start = None

    def reading(self, cycle):
        if self.start is None:
            self.start = cycle
        return ((cycle - self.start) // self.period) % 2 == 0

    def arrival(self, cycle):
        if self.rng.random() >= self.rate_in:
            return None
        offset = self.half if self.start is not None and self.reading(cycle) else 0
        return offset + int(self.rng.random() * self.half)

    def departure(self, cycle, available):
        if self.rng.random() >= self.rate_out:
            return None
        low = 0 if self.reading(cycle) else self.half
        for _ in range(8):
            queue = low + int(self.rng.random() * self.half)
            if available.count[queue] > 0:
                return queue
        for queue in available.ready.items:
            if low <= queue < low + self.half:
                return queue
        return None


class Scripted:
    """Cells and requests at given cycles, counted from the start of the run."""

    name = "scripted"

    def __init__(self, arrivals, departures):
        self.arrivals = arrivals
        self.departures = departures
        self.start = 0
        self.end = max(list(arrivals) + list(departures)) + 1

    def arrival(self, cycle):
        return self.arrivals.get(cycle - self.start)

    def departure(self, cycle, available):
        return self.departures.get(cycle - self.start)

    def arrivals_done(self, cycle):
        return cycle - self.start >= self.end


class FlushWindow:
    """Keeps one queue out of the traffic around its flush.

    Once the flush starts, a cell and a request for the queue are offered
    every tenth cycle for a while; both must be refused. The queue rejoins
    the traffic once the flush has ended.
    """

    def __init__(self, phases, queue, probes=100):
        self.phases = phases
        self.queue = queue
        self.probes = probes
        self.excluded = False
        self.flush_cycle = None

    @property
    def start(self):
        return self.phases.start

    @start.setter
    def start(self, value):
        self.phases.start = value

    def probing(self, cycle):
        return (self.flush_cycle is not None and 5 <= cycle - self.flush_cycle < self.probes
                and (cycle - self.flush_cycle) % 10 == 0)

    def arrival(self, cycle):
        if self.probing(cycle):
            return self.queue
        queue = self.phases.arrival(cycle)
        return None if self.excluded and queue == self.queue else queue

    def departure(self, cycle, available):
        if self.probing(cycle):
            return self.queue
        queue = self.phases.departure(cycle, available)
        return None if self.excluded and queue == self.queue else queue

    def arrivals_done(self, cycle):
        return self.phases.arrivals_done(cycle)


class Subset(Pattern):
    """Uniform traffic over a few queues only."""

    name = "subset"

    def __init__(self, queues, rng, members=(1, 2), **kwargs):
        super().__init__(queues, rng, **kwargs)
        self.members = list(members)

    def pick_arrival(self):
        return self.members[int(self.rng.random() * len(self.members))]

    def departure(self, cycle, available):
        if self.rng.random() >= self.rate_out:
            return None
        ready = [queue for queue in self.members if available.count[queue] > 0]
        return ready[int(self.rng.random() * len(ready))] if ready else None


class Directed:
    """Cells and requests at given absolute cycles, over an optional background pattern.

    A scripted cell or request takes its cycle; the background fills the
    other cycles and never touches the scripted queues. Arrivals end at
    stop_cycle or, without one, when the script is empty.
    """

    name = "directed"

    def __init__(self, background=None, reserved=(), rng=None):
        self.background = background
        self.reserved = set(reserved)
        self.rng = rng or (background.rng if background is not None else None)
        self.arrivals = {}
        self.departures = {}
        self.start = 0
        self.stop_cycle = None
        self.draining = False

    def add_cells(self, cycle, queue, count=1, spacing=1):
        for index in range(count):
            self.arrivals[cycle + index * spacing] = queue
        return cycle + count * spacing

    def add_requests(self, cycle, queue, count=1, spacing=1):
        for index in range(count):
            self.departures[cycle + index * spacing] = queue
        return cycle + count * spacing

    def arrival(self, cycle):
        queue = self.arrivals.pop(cycle, None)
        if queue is not None or self.background is None:
            return queue
        if self.stop_cycle is not None and cycle >= self.stop_cycle:
            return None
        queue = self.background.arrival(cycle)
        return None if queue in self.reserved else queue

    def departure(self, cycle, available):
        queue = self.departures.pop(cycle, None)
        if queue is not None:
            return queue
        if self.draining:
            # Request whatever is left, the scripted queues included
            return available.ready.choice(self.rng) if available.ready else None
        if self.background is None:
            return None
        queue = self.background.departure(cycle, available)
        return None if queue in self.reserved else queue

    def arrivals_done(self, cycle):
        # Entries of cycles in which the port was busy or held are skipped
        if any(at >= cycle for at in self.arrivals) or any(at >= cycle for at in self.departures):
            return False
        return self.background is None or (self.stop_cycle is not None and cycle >= self.stop_cycle)


class BackToBack(Pattern):
    """Requests in every cycle for stretches of up to a given length, idle between.

    Half of the stretches are full length and the others at least a quarter of
    it. After each stretch the requests pause for at least one cycle, and until
    their share of the cycles since the start is back at rate_out. Arrivals
    are uniform at rate_in. The figures cover the first `measured` cycles from
    the first request.
    """

    name = "back-to-back"

    def __init__(self, queues, rng, stretch, measured=None, **kwargs):
        super().__init__(queues, rng, **kwargs)
        self.stretch = stretch
        self.measured = measured
        self.first = None
        self.requests = 0
        self.left = 0
        self.resting = False
        self.run_end = None
        self.run_length = 0
        self.longest = 0
        self.stretches = 0
        self.short_of_cells = 0
        self.measured_requests = 0

    def departure(self, cycle, available):
        if self.first is None:
            self.first = cycle
        counted = self.measured is None or cycle - self.first < self.measured
        if self.left == 0:
            # Rest at least one cycle, and until the average is back at rate_out
            if self.resting or self.requests > self.rate_out * (cycle - self.first):
                self.resting = False
                return None
            if self.rng.random() < 0.5:
                self.left = self.stretch
            else:
                self.left = self.rng.randint(self.stretch // 4, self.stretch)
            self.stretches += counted
        if not available.ready:
            self.short_of_cells += counted
            self.left = 0
            return None
        self.left -= 1
        self.resting = self.left == 0
        self.requests += 1
        if counted:
            self.measured_requests += 1
            self.run_length = self.run_length + 1 if self.run_end == cycle - 1 else 1
            self.run_end = cycle
            self.longest = max(self.longest, self.run_length)
        return self.pick_departure(available)


# Offers in 1,000 of every 1,024 cycles on average, at most PACED_LEAD ahead
PACED_SHARE = 1000 / 1024
PACED_LEAD = 2
PACED_DRAW = 0.99


class Pacer:
    """Count of offers held to a share of the cycles since the first one.

    An offer is made with probability PACED_DRAW while the count stays within
    PACED_LEAD of the share, so the long-run rate is the share itself and a
    port that fell behind catches up in short bursts.
    """

    def __init__(self, rng, share=PACED_SHARE, lead=PACED_LEAD):
        self.rng = rng
        self.share = share
        self.lead = lead
        self.first = None
        self.count = 0

    def due(self, cycle):
        if self.first is None:
            self.first = cycle
        allowance = self.share * (cycle - self.first + 1) + self.lead
        return self.count + 1 <= allowance and self.rng.random() < PACED_DRAW

    def taken(self):
        self.count += 1


class Paced(Pattern):
    """Another pattern's queue choices, offered at the paced line rate in both directions."""

    def __init__(self, pattern, share=PACED_SHARE):
        super().__init__(pattern.queues, pattern.rng)
        self.pattern = pattern
        self.name = f"{pattern.name}, paced at {share:.1%}"
        self.arrivals = Pacer(pattern.rng, share)
        self.departures = Pacer(pattern.rng, share)

    def arrival(self, cycle):
        if not self.arrivals.due(cycle):
            return None
        self.arrivals.taken()
        return self.pattern.pick_arrival()

    def departure(self, cycle, available):
        if not available.ready or not self.departures.due(cycle):
            return None
        queue = self.pattern.pick_departure(available)
        if queue is not None:
            self.departures.taken()
        return queue


class Band(Pattern):
    """Uniform traffic over the queues first to last, requests to requestable ones only."""

    name = "band"

    def __init__(self, queues, rng, first, last, **kwargs):
        super().__init__(queues, rng, **kwargs)
        self.members = list(range(first, last + 1))
        self.name = f"queues {first} to {last}"

    def pick_arrival(self):
        return self.members[int(self.rng.random() * len(self.members))]

    def pick_departure(self, available):
        ready = [queue for queue in self.members if available.count[queue] > 0]
        return ready[int(self.rng.random() * len(ready))] if ready else None


class PacedDrain:
    """No arrivals, and requests for any requestable queue at the paced line rate."""

    name = "paced drain"

    def __init__(self, rng):
        self.rng = rng
        self.requests = Pacer(rng)

    def arrival(self, cycle):
        return None

    def departure(self, cycle, available):
        if not available.ready or not self.requests.due(cycle):
            return None
        self.requests.taken()
        return available.ready.choice(self.rng)

    def arrivals_done(self, cycle):
        return True
