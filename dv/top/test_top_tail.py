"""Tail writer cases at the top level: claimed blocks and write time-outs."""

import cocotb

from pbm_env import (REG_FLUSH, REG_HIGH_WATERMARK, REG_LAZY_THRESHOLD, REG_TAIL_OCCUPANCY,
                     PbmEnv, TailReads, TestFailure, run_case, seed_name)
from pbm_memory import ShimConfig
from pbm_model import MODES
from pbm_traffic import FlushWindow, Pattern, Phases

# Parked partial blocks: 7 cells in each of queues 64 to 511 hold the tail
# at 3,136 cells, above HIGH_WATERMARK (3,072 at reset) and 448 cells below
# Q(b-1), past which every queue with a full block is written, requested or
# not.
PARKED_FIRST = 64
PARKED_CELLS = 7
CHASE_FILL = 3_400
CHASE_RUN = 30_000
# A deep queue is requested only while it holds more cells than this, so its
# requests trail its arrivals and its blocks are read back from DRAM
DEEP_LAG = 256


class Chase(Pattern):
    """Chased queues are requested as soon as their cells arrive, with the tail above HIGH_WATERMARK.

    The fill parks a partial block in every queue from PARKED_FIRST on,
    which is never requested before the drain. A few deep queues, requested
    DEEP_LAG cells behind their arrivals, carry the rest of the traffic. A
    chased queue's requests follow its arrivals by a few cycles and few
    queues hold leaders, so its grants come while its newest block is being
    written, and the block is claimed from its retained tail copies.
    """

    name = "chase"

    def __init__(self, queues, rng, deep=(20, 21, 22, 23), chased=(5, 6), share=0.5,
                 lag=DEEP_LAG, **kwargs):
        super().__init__(queues, rng, **kwargs)
        self.deep = list(deep)
        self.chased = list(chased)
        self.share = share
        self.lag = lag
        self.parked = [q for q in range(PARKED_FIRST, queues) for _ in range(PARKED_CELLS)]

    def pick_arrival(self):
        if self.parked:
            return self.parked.pop()
        group = self.chased if self.rng.random() < self.share else self.deep
        return group[int(self.rng.random() * len(group))]

    def pick_departure(self, available):
        ready = [q for q in self.chased if available.count[q] > 0]
        if not ready:
            ready = [q for q in self.deep if available.count[q] > self.lag]
        if not ready:
            return None
        return ready[int(self.rng.random() * len(ready))]


async def claimed_blocks_at_full_load(dut, name, latency, default_seed, lag=DEEP_LAG):
    reads = TailReads(dut)
    runs = []

    async def setup(env):
        runs.append(env)
        cocotb.start_soon(reads.run())

    def report():
        env = runs[0]
        env.log.info(f"[{env.seed}] {reads.summary(env)}")
        return env, env.shim.claimed_blocks()

    # Report the claims also when the run fails
    try:
        await run_case(dut, seed_name(name, default_seed), 0,
                       lambda queues, rng: Chase(queues, rng, lag=lag), CHASE_RUN,
                       fill=CHASE_FILL,
                       shim=ShimConfig(read_latency="random", write_latency=latency),
                       setup=setup)
    finally:
        if runs:
            env, claimed = report()
    if claimed == 0:
        raise TestFailure(f"[{env.seed}] no written block was claimed; the case was not exercised")


@cocotb.test()
async def dr3_bresp_sweep_during_claimed_transfer(dut):
    """DR-3: write responses at every latency from 2 to 64 cycles while blocks are claimed at 97.7%."""
    await claimed_blocks_at_full_load(dut, "dr3-bresp-sweep", "sweep", "dogwood")


@cocotb.test()
async def dr3_bresp_max_during_claimed_transfer(dut):
    """DR-3: write responses at the 64-cycle limit, so grants reach written blocks first, at 97.7%."""
    await claimed_blocks_at_full_load(dut, "dr3-bresp-max", "max", "dogwood")


@cocotb.test()
async def claims_every_queue_chased(dut):
    """Every active queue requested as its cells arrive, tail above HIGH_WATERMARK, at 97.7%."""
    await claimed_blocks_at_full_load(dut, "claims-every-queue-chased", "max", "dogwood", lag=0)


class TimeoutTraffic(Pattern):
    """Queue 9 only receives cells; queue 3 is requested as its cells arrive."""

    name = "write-timeout"

    def pick_arrival(self):
        return 9 if self.rng.random() < 0.85 else 3

    def pick_departure(self, available):
        return 3 if available.count[3] > 0 else None


FLUSH_LIMIT = 5_000


def never_issued(dut, queue):
    """Write records of the queue that were appended but never issued as a write."""
    table = dut.u_pbm_top.u_tail_writer.u_table
    live = int(table.live_q.value)
    appended = int(table.appended_q.value)
    passed = int(table.passed_q.value)
    found = 0
    for record in range(len(table.queue_q)):
        bit = 1 << record
        if live & bit and appended & bit and not passed & bit:
            if int(table.queue_q[record].value) == queue:
                found += 1
    return found


@cocotb.test()
async def write_timeout_then_flush(dut):
    """A missing write response stops writes; a flush then returns the queue's unwritten copies."""
    queue = 9
    stop_at = 40
    # Every write response from stop_at on is dropped, so the first of them times out
    env = PbmEnv(dut, seed_name("write-timeout-flush", "hawthorn"), mode=0,
                 shim=ShimConfig(drop_b_at=tuple(range(stop_at, stop_at + 256))))
    await env.start()
    await env.write_register(REG_LAZY_THRESHOLD, 0)
    await env.write_register(REG_HIGH_WATERMARK, 0)
    phases = Phases(TimeoutTraffic(MODES[0].queues, env.rng), 0, 1_500)
    traffic = FlushWindow(phases, queue)
    env.traffic = traffic
    traffic.start = env.cycle
    env.log.info(f"[{env.seed}] write responses stop from write {stop_at}; queue {queue} is "
                 "flushed once its arrivals end")
    while not traffic.arrivals_done(env.cycle):
        await env.wait_cycles(100)
    await env.wait_cycles(400)

    stranded = never_issued(dut, queue)
    tail_before = await env.read_register(REG_TAIL_OCCUPANCY)
    env.log.info(f"[{env.seed}] cycle {env.cycle}: {env.shim.counts['dropped_b']} writes without "
                 f"a response, {stranded} records of queue {queue} never issued, tail "
                 f"{tail_before}")

    traffic.excluded = True
    write_cycle = await env.apb_write_now(REG_FLUSH, (1 << 31) | queue)
    env.arm_flush(queue, write_cycle + 1)
    traffic.flush_cycle = write_cycle + 1
    while await env.read_register(REG_FLUSH) >> 31:
        await env.wait_cycles(16)
        if env.cycle - write_cycle > FLUSH_LIMIT:
            quiet = int(dut.u_pbm_top.flush_quiet.value)
            raise TestFailure(f"[{env.seed}] flush of queue {queue} still active after "
                              f"{FLUSH_LIMIT} cycles; flush quiet flags 0b{quiet:07b} (ingress, "
                              "tail writer, page alloc, lookahead, replenish, mem port, head egress)")
    env.flushes += 1
    await env.wait_cycles(16)
    env.model.end_flush(queue)
    traffic.excluded = False
    env.log.info(f"[{env.seed}] flush of queue {queue} ended by cycle {env.cycle}")

    await env.drain()
    counters = await env.read_counters()
    env.log.info(f"[{env.seed}] WRITE_TIMEOUTS {counters['WRITE_TIMEOUTS']}")
    await env.check_end(skip=("WRITE_TIMEOUTS",))
    if counters["WRITE_TIMEOUTS"] == 0:
        raise TestFailure(f"[{env.seed}] no write timed out; the case was not exercised")
    if stranded == 0:
        raise TestFailure(f"[{env.seed}] no record of queue {queue} was left unissued; "
                          "the case was not exercised")
