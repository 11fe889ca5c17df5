"""Output scoreboard for the packet buffer manager."""

from pbm_model import (EGRESS_DELAY, STATUS_NAMES, STATUS_OK, STATUS_POISONED, STATUS_SHIFT,
                       TAG_MASK)


class Failure:
    __slots__ = ("kind", "cycle", "queue", "expected", "seen", "index")

    def __init__(self, kind, cycle, queue, expected, seen, index=None):
        self.kind = kind
        self.cycle = cycle
        self.queue = queue
        self.expected = expected
        self.seen = seen
        self.index = index

    def line(self, seed=""):
        where = f"seed {seed}, " if seed else ""
        index = f", output {self.index}" if self.index is not None else ""
        return (f"{self.kind}: {where}cycle {self.cycle}, queue {self.queue}{index}, "
                f"expected {self.expected}, seen {self.seen}")


class Scoreboard:
    """Checks every m_axis transfer against the model, in request order.

    output_valid() is called for the first cycle in which TVALID is high for
    an output (the cycle after the previous transfer at the earliest), and
    output_transfer() for the cycle of its handshake.
    """

    def __init__(self, model, poison_oracle=None, poison_payloads=None, max_failures=200):
        self.model = model
        self.poison_oracle = poison_oracle
        self.poison_payloads = poison_payloads
        self.max_failures = max_failures
        self.failures = []
        self.failure_count = 0
        self.last_transfer = None
        self.current = None
        self.current_valid = None
        self.outputs = 0
        self.real_outputs = 0
        self.poisoned_outputs = 0
        self.status_counts = dict.fromkeys(STATUS_NAMES, 0)
        self.delay_min = None
        self.delay_max = None
        self.delay_counts = {}
        self.late_outputs = 0

    def fail(self, kind, cycle, queue, expected, seen, index=None, force=False):
        self.failure_count += 1
        if force or len(self.failures) < self.max_failures:
            self.failures.append(Failure(kind, cycle, queue, expected, seen, index))

    def restart(self):
        """Forget the output in progress and the counted outputs after a reset."""
        self.current = None
        self.current_valid = None
        self.last_transfer = None
        self.real_outputs = 0
        self.poisoned_outputs = 0

    def expected_poison(self, cell):
        """True where the specification makes the cell leave poisoned."""
        if self.poison_oracle is None:
            return False
        return self.poison_oracle(cell)

    def output_valid(self, cycle):
        entry = self.model.peek_expected()
        self.current_valid = cycle
        if entry is None:
            self.current = None
            self.fail("extra output", cycle, None, "no output pending", "TVALID high")
            return
        self.current = entry
        if entry.exit_cycle is None:
            self.fail("output too early", cycle, entry.queue,
                      f"not before the {self.model.mode.delay_entries}-th advance cycle after "
                      f"request cycle {entry.cycle}", f"TVALID in cycle {cycle}", entry.index)
            return
        due = entry.exit_cycle + EGRESS_DELAY
        if self.last_transfer is not None and self.last_transfer + 1 > due:
            due = self.last_transfer + 1
        if cycle != due:
            if cycle > due:
                self.late_outputs += 1
            self.fail("output cycle", cycle, entry.queue,
                      f"TVALID in cycle {due} (request {entry.cycle}, exit {entry.exit_cycle})",
                      f"cycle {cycle}", entry.index)

    def output_transfer(self, cycle, data, dest, user):
        if self.current_valid is None:
            self.output_valid(cycle)
        entry = self.model.pop_expected()
        self.outputs += 1
        self.last_transfer = cycle
        status = user >> STATUS_SHIFT
        tag = user & TAG_MASK
        if entry is None:
            self.current = None
            self.current_valid = None
            return
        self.current = None
        valid_cycle = self.current_valid if self.current_valid is not None else cycle
        delay = valid_cycle - entry.cycle
        self.delay_counts[delay] = self.delay_counts.get(delay, 0) + 1
        if self.delay_min is None or delay < self.delay_min:
            self.delay_min = delay
        if self.delay_max is None or delay > self.delay_max:
            self.delay_max = delay
        self.current_valid = None

        if dest != entry.queue:
            self.fail("queue", cycle, entry.queue, f"TDEST {entry.queue}", f"TDEST {dest}", entry.index)
        want = entry.status
        if want == STATUS_OK:
            if self.expected_poison(entry.cell):
                want = STATUS_POISONED
        if status in self.status_counts:
            self.status_counts[status] += 1
        if status != want:
            self.fail("status", cycle, entry.queue, f"{STATUS_NAMES[want]} ({entry.cell})",
                      f"status {status}", entry.index)
            return
        if want == STATUS_OK:
            self.real_outputs += 1
            cell = entry.cell
            if tag != cell.tag:
                self.fail("tag", cycle, entry.queue, f"tag 0x{cell.tag:04x} (cell {cell.serial})",
                          f"tag 0x{tag:04x}", entry.index)
            if data != cell.data:
                self.fail("data", cycle, entry.queue, f"data of cell {cell.serial}",
                          f"data 0x{data & 0xffffffffffffffff:016x}... ", entry.index)
        elif want == STATUS_POISONED:
            self.real_outputs += 1
            self.poisoned_outputs += 1
            cell = entry.cell
            allowed = self.poison_payloads(cell) if self.poison_payloads else ((data, tag),)
            if (data, tag) not in allowed:
                text = " or ".join("zero" if pair == (0, 0) else f"data and tag of cell {cell.serial}"
                                   for pair in allowed)
                self.fail("poisoned payload", cycle, entry.queue, text,
                          f"tag 0x{tag:04x}, data 0x{data & 0xffffffffffffffff:016x}...", entry.index)
        else:
            if data != 0 or tag != 0:
                self.fail("placeholder", cycle, entry.queue, "data and tag zero",
                          f"tag 0x{tag:04x}, data nonzero {data != 0}", entry.index)

    def drained(self):
        return self.model.pending_outputs() == 0

    def finish(self, cycle):
        """Report every output that never left."""
        for entry in self.model.expected:
            self.fail("missing output", cycle, entry.queue, repr(entry), "no transfer", entry.index)

    def delay_summary(self):
        if not self.delay_counts:
            return "no outputs"
        spread = ", ".join(f"{delay}: {count}" for delay, count in sorted(self.delay_counts.items())[:8])
        return f"delay min {self.delay_min}, max {self.delay_max} ({spread})"
