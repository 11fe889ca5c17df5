"""Credit-ahead grants at the top level: blocks granted before their cells arrive, mode 0."""

import cocotb

from pbm_env import COUNTER_ADDRESS, PbmEnv, TestFailure, seed_name
from pbm_model import MODES
from pbm_traffic import LINE_RATE

MODE = 0
# Queues granted a block that is mostly credit: one cell and one request each
CREDIT_QUEUES = range(0, 256)
# Queues whose cells wait in the tail: 7 cells each, requested only in the main phase
WAITING_QUEUES = range(256, 512)
WAITING_CELLS = 7
# Cycles of arrivals to the credit queues after the last waiting cell is requested
EXTRA_CYCLES = 4_000
# Cycles between a cell and the request for it in the setup (REQUESTABLE_LAG is 3)
REQUEST_GAP = 4


class CreditAhead:
    """Setup script, then arrivals to the credit queues and requests to the waiting queues.

    The setup offers one cell to each credit queue and a request for it,
    then WAITING_CELLS cells to each waiting queue, all at the line rate.
    The main phase offers arrivals at the line rate to the credit queues
    only and requests at the line rate to the waiting queues only, until
    every waiting cell has been requested and EXTRA_CYCLES more. The drain
    then requests what is left at the line rate.
    """

    name = "credit-ahead"

    def __init__(self, rng, first_cycle):
        self.rng = rng
        self.start = 0
        self.arrivals = {}
        self.departures = {}
        # Script the setup at the line rate from first_cycle
        cycle = first_cycle
        cells = [(queue, 1) for queue in CREDIT_QUEUES]
        cells += [(queue, WAITING_CELLS) for queue in WAITING_QUEUES]
        request_at = first_cycle
        for queue, count in cells:
            for _ in range(count):
                while rng.random() >= LINE_RATE:
                    cycle += 1
                self.arrivals[cycle] = queue
                if queue in CREDIT_QUEUES:
                    request_at = max(request_at, cycle + REQUEST_GAP)
                    self.departures[request_at] = queue
                    request_at += 1
                cycle += 1
        self.setup_arrivals = len(self.arrivals)
        self.setup_requests = len(self.departures)
        self.main_start = max(cycle, request_at) + 8
        self.credit = list(CREDIT_QUEUES)
        self.left = {queue: WAITING_CELLS for queue in WAITING_QUEUES}
        self.waiting = list(WAITING_QUEUES)
        self.scripted_cells = 0
        self.scripted_requests = 0
        self.main_arrivals = 0
        self.main_requests = 0
        self.last_waiting_request = None
        self.arrivals_end = None
        self.arrivals_by_last_request = None

    def main(self, cycle):
        return cycle >= self.main_start and (self.arrivals_end is None or cycle < self.arrivals_end)

    def arrival(self, cycle):
        queue = self.arrivals.pop(cycle, None)
        if queue is not None:
            self.scripted_cells += 1
            return queue
        if not self.main(cycle) or self.rng.random() >= LINE_RATE:
            return None
        self.main_arrivals += 1
        return self.credit[int(self.rng.random() * len(self.credit))]

    def departure(self, cycle, available):
        queue = self.departures.pop(cycle, None)
        if queue is not None:
            self.scripted_requests += 1
            return queue
        if self.arrivals_end is not None and cycle >= self.arrivals_end:
            # Drain what is left
            if not available.ready or self.rng.random() >= LINE_RATE:
                return None
            return available.ready.choice(self.rng)
        if not self.main(cycle) or not self.waiting or self.rng.random() >= LINE_RATE:
            return None
        # Pick a waiting queue that still has an unrequested, visible cell
        while self.waiting:
            index = int(self.rng.random() * len(self.waiting))
            queue = self.waiting[index]
            if available.count[queue] > 0:
                break
            self.waiting[index] = self.waiting[-1]
            self.waiting.pop()
        else:
            return None
        self.left[queue] -= 1
        if self.left[queue] == 0:
            self.waiting[index] = self.waiting[-1]
            self.waiting.pop()
        self.main_requests += 1
        if not self.waiting:
            self.last_waiting_request = cycle
            self.arrivals_by_last_request = self.main_arrivals
            self.arrivals_end = cycle + EXTRA_CYCLES
        return queue

    def arrivals_done(self, cycle):
        return self.arrivals_end is not None and cycle >= self.arrivals_end


async def wait_for(env, condition, limit, what):
    """Wait until condition holds, reporting progress; fail at limit."""
    while not condition():
        if env.cycle > limit or env.aborted:
            raise TestFailure(env.failure_text(f"{what} not reached by cycle {env.cycle}"))
        await env.wait_cycles(1)


@cocotb.test()
async def credit_ahead_mode0(dut):
    """Blocks granted mostly on credit to 256 queues while 256 others are drained from the tail."""
    mode = MODES[MODE]
    env = PbmEnv(dut, seed_name("credit-ahead-mode0", "hazel"), mode=MODE, progress_every=2_000)
    await env.start()
    seed = env.seed
    traffic = CreditAhead(env.rng, env.cycle + 10)
    waiting_cells = len(WAITING_QUEUES) * WAITING_CELLS
    env.log.info(f"[{seed}] mode {MODE}, D {mode.delay_entries}, request-to-cell delay "
                 f"{mode.cell_delay}: setup of {traffic.setup_arrivals} cells and "
                 f"{traffic.setup_requests} requests, main phase from cycle {traffic.main_start}")
    env.traffic = traffic

    # Run the setup and check it in the cycle before the first main-phase arrival
    await wait_for(env, lambda: env.cycle >= traffic.main_start - 1, traffic.main_start + 100,
                   "main phase")
    env.log.info(f"[{seed}] cycle {env.cycle}: setup done, {traffic.scripted_cells} cells and "
                 f"{traffic.scripted_requests} requests offered, refused empty "
                 f"{env.model.counts['refused_empty']}")
    if (traffic.scripted_cells != traffic.setup_arrivals
            or traffic.scripted_requests != traffic.setup_requests
            or env.model.counts["refused_empty"] or env.model.counts["cells_stored"] != traffic.setup_arrivals):
        raise TestFailure(env.failure_text(
            f"setup not offered as scripted: cells {traffic.scripted_cells} of "
            f"{traffic.setup_arrivals}, requests {traffic.scripted_requests} of "
            f"{traffic.setup_requests}, stored {env.model.counts['cells_stored']}, refused empty "
            f"{env.model.counts['refused_empty']}"))

    # Run the main phase until every waiting cell is requested
    await wait_for(env, lambda: traffic.last_waiting_request is not None,
                   traffic.main_start + 4 * waiting_cells, "last waiting request")
    window = traffic.last_waiting_request - traffic.main_start + 1
    demand = (traffic.arrivals_by_last_request + traffic.main_requests) / window
    env.log.info(f"[{seed}] cycle {env.cycle}: every waiting cell requested, {traffic.main_requests} "
                 f"requests and {traffic.arrivals_by_last_request} credit-queue arrivals in "
                 f"{window} cycles, {demand:.2f} arrivals and requests per cycle")
    if traffic.main_requests != waiting_cells:
        raise TestFailure(env.failure_text(f"{waiting_cells} waiting cells requested in the main "
                                           f"phase, seen {traffic.main_requests}"))
    # Check that both directions ran at the line rate while the waiting cells were requested
    for what, count in (("requests", traffic.main_requests),
                        ("arrivals", traffic.arrivals_by_last_request)):
        if count / window < LINE_RATE - 0.01:
            raise TestFailure(env.failure_text(f"main-phase {what} in {LINE_RATE:.1%} of cycles, "
                                               f"seen {count / window:.2%}"))

    # Run the extra arrivals, then drain
    await wait_for(env, lambda: traffic.arrivals_done(env.cycle), traffic.arrivals_end + 10,
                   "end of arrivals")
    env.log.info(f"[{seed}] cycle {env.cycle}: arrivals end, {traffic.main_arrivals} credit-queue "
                 f"arrivals in the main phase, backlog {env.available.backlog}; draining")
    await env.drain()

    # Check every delay against the fixed delay, then the common end checks
    delays = env.check_fixed_delay(required=True)
    env.log.info(f"[{seed}] request-to-cell delays: {delays}")
    head_misses = await env.read_register(COUNTER_ADDRESS["HEAD_MISSES"])
    env.log.info(f"[{seed}] HEAD_MISSES {head_misses}")
    await env.check_end(drained=not env.aborted)
    env.log.info(f"[{seed}] HEAD_HIGH_WATER {env.head_high} (bound {mode.head_bound}), "
                 f"TAIL_HIGH_WATER {env.tail_high} (bound {mode.tail_bound})")
