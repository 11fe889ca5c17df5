# Page allocator unit tests

import os
import random
import zlib
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge

# Figures from the specification, for the harness build with 64 pages
PAGES = 64
PAGE_BLOCKS = {0: 64, 1: 32, 2: 128}
APPEND, CONSUME, POISON, CLAIM = 0, 1, 2, 3
OP_NAMES = {APPEND: "APPEND", CONSUME: "CONSUME", POISON: "POISON", CLAIM: "CLAIM"}
READ_SEQ_MODULUS = 1 << 16
RESPONSE_LIMIT = 20
REGION = 2
REGION_ROUNDS = 12
RECYCLE_LIMIT = 12
RECYCLE_REQUESTS = 2000
RECYCLE_HELD = 24
REFILL_LIMIT = 8


def seed_of(name):
    """Combine the test's own seed name with the run's seed name, if any."""
    run_seed = os.environ.get("PBM_SEED_NAME")
    text = f"{name}-{run_seed}" if run_seed else name
    return text, zlib.crc32(text.encode())


class Model:
    """Page chains, released pages waiting for reads, and poison, from the specification."""

    def __init__(self, mode, limit):
        self.page_blocks = PAGE_BLOCKS[mode]
        self.limit = min(limit, PAGES)
        self.chains = {}
        self.waiting = []
        self.free = set(range(self.limit))
        self.poison = {}
        self.reads = 0

    def in_use(self):
        return sum(len(chain["pages"]) for chain in self.chains.values())

    def taken(self):
        return self.in_use() + len(self.waiting)

    def free_pages(self):
        return self.limit - self.taken()

    def append(self, queue):
        """Expected (ok, page or None, block); None for a page the design chooses."""
        chain = self.chains.get(queue)
        if chain is not None and chain["tail_block"] < self.page_blocks:
            block = chain["tail_block"]
            chain["tail_block"] += 1
            return True, chain["pages"][-1], block
        if self.taken() >= self.limit:
            return False, None, None
        return True, None, 0

    def allocated(self, queue, page):
        chain = self.chains.setdefault(queue, {"pages": deque(), "head_block": 0, "tail_block": 0})
        chain["pages"].append(page)
        chain["tail_block"] = 1
        self.free.discard(page)
        self.poison.pop(page, None)

    def take(self, queue, op):
        chain = self.chains[queue]
        page = chain["pages"][0]
        block = chain["head_block"]
        first_bad = self.poison.get(page)
        poisoned = first_bad is not None and block >= first_bad
        if op == CONSUME:
            self.reads += 1
        chain["head_block"] += 1
        drained = len(chain["pages"]) == 1 and chain["head_block"] == chain["tail_block"]
        if chain["head_block"] == self.page_blocks or drained:
            chain["pages"].popleft()
            chain["head_block"] = 0
            self.waiting.append((page, self.reads))
            if not chain["pages"]:
                del self.chains[queue]
        return page, block, poisoned

    def poison_page(self, page, block):
        first_bad = self.poison.get(page)
        self.poison[page] = block if first_bad is None else min(first_bad, block)

    def retire(self, retired):
        """Return released pages whose reads have all retired."""
        kept = []
        for page, tag in self.waiting:
            if retired >= tag:
                self.free.add(page)
            else:
                kept.append((page, tag))
        self.waiting = kept

    def flush(self, queue):
        chain = self.chains.pop(queue, None)
        if chain is not None:
            self.free.update(chain["pages"])


class Bench:
    def __init__(self, dut, name, mode=0, limit=PAGES):
        self.dut = dut
        self.seed, seed = seed_of(name)
        self.rng = random.Random(seed)
        self.mode = mode
        self.model = Model(mode, limit)
        self.limit = limit
        self.retired = 0
        self.failures = []
        self.log = dut._log

    def fail(self, text):
        self.failures.append(text)
        self.log.error(f"[{self.seed}] {text}")

    async def start(self):
        dut = self.dut
        # Hold reset before the first edge, so that no assertion samples the
        # random state the simulator starts from.
        dut.rst_ni.value = Immediate(0)
        dut.flush_start_i.value = Immediate(0)
        cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
        dut.mode_i.value = self.mode
        dut.page_limit_i.value = self.limit
        dut.clear_i.value = 0
        dut.req_valid_i.value = 0
        dut.req_op_i.value = 0
        dut.req_queue_i.value = 0
        dut.req_page_i.value = 0
        dut.req_block_i.value = 0
        dut.read_retired_i.value = 0
        dut.units_idle_i.value = 0
        dut.flush_start_i.value = 0
        dut.flush_queue_i.value = 0
        dut.flush_quiet_i.value = 1
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for _ in range(2):
            await RisingEdge(dut.clk_i)
        await self.clear(self.limit)
        self.log.info(f"[{self.seed}] mode {self.mode}, {PAGES} pages, limit {self.limit}")

    async def clear(self, limit):
        """Pulse the clear with a new page limit, which the allocator takes only then."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.page_limit_i.value = limit
        dut.clear_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.clear_i.value = 0
        self.limit = limit
        self.model = Model(self.mode, limit)
        for _ in range(2):
            await RisingEdge(dut.clk_i)

    async def request(self, op, queue, page=0, block=0):
        """Send one request and return its response fields, or None for POISON."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.req_valid_i.value = 1
        dut.req_op_i.value = op
        dut.req_queue_i.value = queue
        dut.req_page_i.value = page
        dut.req_block_i.value = block
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.req_ready_o.value):
                break
        await FallingEdge(dut.clk_i)
        dut.req_valid_i.value = 0
        if op == POISON:
            return None
        for _ in range(RESPONSE_LIMIT):
            if int(dut.rsp_valid_o.value):
                return (int(dut.rsp_op_o.value), int(dut.rsp_ok_o.value), int(dut.rsp_page_o.value),
                        int(dut.rsp_block_o.value), int(dut.rsp_poison_o.value))
            await FallingEdge(dut.clk_i)
        self.fail(f"{OP_NAMES[op]} of queue {queue}: no response within {RESPONSE_LIMIT} cycles")
        return None

    async def append(self, queue):
        rsp = await self.request(APPEND, queue)
        return self.check_append(queue, rsp)

    def check_append(self, queue, rsp):
        ok, page, block = self.model.append(queue)
        if rsp is None:
            return None
        op, got_ok, got_page, got_block, _ = rsp
        if op != APPEND or got_ok != int(ok):
            self.fail(f"APPEND queue {queue}: ok {int(ok)}, seen op {op} ok {got_ok}")
            return None
        if not ok:
            return None
        if page is None:
            if got_page in self.model.chains_pages() or got_page not in self.model.free:
                self.fail(f"APPEND queue {queue}: new page {got_page} is not free")
            if got_block != 0:
                self.fail(f"APPEND queue {queue}: new page starts at block {got_block}")
            self.model.allocated(queue, got_page)
            return got_page, got_block
        if (got_page, got_block) != (page, block):
            self.fail(f"APPEND queue {queue}: page {page} block {block}, seen {got_page} {got_block}")
        return got_page, got_block

    async def take(self, queue, op=CONSUME):
        rsp = await self.request(op, queue)
        self.check_take(queue, op, rsp)

    def check_take(self, queue, op, rsp):
        page, block, poisoned = self.model.take(queue, op)
        if rsp is None:
            return
        got_op, ok, got_page, got_block, got_poison = rsp
        if (got_op, ok, got_page, got_block, got_poison) != (op, 1, page, block, int(poisoned)):
            self.fail(f"{OP_NAMES[op]} queue {queue}: page {page} block {block} poison "
                      f"{int(poisoned)}, seen op {got_op} ok {ok} page {got_page} block "
                      f"{got_block} poison {got_poison}")

    async def offer_back_to_back(self, requests):
        """Offer each request in the cycle after the one ahead is taken, and check every response."""
        dut = self.dut
        responses = deque()
        expected = sum(1 for request in requests if request[0] != POISON)
        monitor = cocotb.start_soon(self.collect_responses(responses, expected))
        for op, queue, page, block in requests:
            await FallingEdge(dut.clk_i)
            dut.req_valid_i.value = 1
            dut.req_op_i.value = op
            dut.req_queue_i.value = queue
            dut.req_page_i.value = page
            dut.req_block_i.value = block
            while True:
                await RisingEdge(dut.clk_i)
                if int(dut.req_ready_o.value):
                    break
        await FallingEdge(dut.clk_i)
        dut.req_valid_i.value = 0
        for _ in range(RESPONSE_LIMIT):
            if len(responses) == expected:
                break
            await FallingEdge(dut.clk_i)
        monitor.cancel()
        self.log.info(f"[{self.seed}] {len(requests)} requests back to back, "
                      f"{len(responses)} responses")
        for op, queue, page, block in requests:
            if op == POISON:
                self.model.poison_page(page, block)
                continue
            if not responses:
                self.fail(f"{OP_NAMES[op]} of queue {queue}: no response")
                return
            rsp = responses.popleft()
            if op == APPEND:
                self.check_append(queue, rsp)
            else:
                self.check_take(queue, op, rsp)
                self.model.retire(self.retired)

    async def collect_responses(self, responses, count):
        dut = self.dut
        while len(responses) < count:
            await FallingEdge(dut.clk_i)
            if int(dut.rsp_valid_o.value):
                responses.append((int(dut.rsp_op_o.value), int(dut.rsp_ok_o.value),
                                  int(dut.rsp_page_o.value), int(dut.rsp_block_o.value),
                                  int(dut.rsp_poison_o.value)))

    async def retire_reads(self, count):
        """Retire reads one per cycle, as the memory port does."""
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)
            self.retired += 1
            self.dut.read_retired_i.value = self.retired % READ_SEQ_MODULUS
        self.model.retire(self.retired)

    async def check_free(self, when):
        for _ in range(8):
            await RisingEdge(self.dut.clk_i)
        self.model.retire(self.retired)
        want = self.model.free_pages()
        seen = int(self.dut.free_pages_o.value)
        if seen != want:
            self.fail(f"FREE_PAGES {when}: {want}, seen {seen}")
        self.log.info(f"[{self.seed}] {when}: FREE_PAGES {seen}")

    def finish(self):
        if self.failures:
            raise AssertionError(f"[{self.seed}] {len(self.failures)} failures, first: "
                                 f"{self.failures[0]}")


def chains_pages(model):
    return {page for chain in model.chains.values() for page in chain["pages"]}


Model.chains_pages = chains_pages


@cocotb.test()
async def chains_consume_and_release(dut):
    """Appends and consumes on several queues; pages return only after their reads retire."""
    bench = Bench(dut, "chains-release")
    await bench.start()
    rng = bench.rng
    queues = [3, 77, 200, 511]
    blocks = PAGE_BLOCKS[0]
    for _ in range(3 * blocks):
        await bench.append(rng.choice(queues))
    await bench.check_free("after appends")
    for queue in queues:
        count = 0
        while queue in bench.model.chains and count < blocks + 4:
            await bench.take(queue, CONSUME if rng.random() < 0.7 else CLAIM)
            count += 1
    await bench.check_free("after consumes, reads outstanding")
    await bench.retire_reads(bench.model.reads)
    await bench.check_free("after every read retired")
    bench.finish()


@cocotb.test()
async def claims_release_without_reads(dut):
    """A page emptied by claims alone waits for no read."""
    bench = Bench(dut, "claims-release")
    await bench.start()
    for _ in range(PAGE_BLOCKS[0] + 2):
        await bench.append(9)
    for _ in range(PAGE_BLOCKS[0] + 2):
        await bench.take(9, CLAIM)
    await bench.check_free("after claims")
    bench.finish()


@cocotb.test()
async def poison_from_block(dut):
    """A poisoned page marks every block from the first bad one, and an earlier bad block wins."""
    bench = Bench(dut, "poison")
    await bench.start()
    placed = [await bench.append(12) for _ in range(10)]
    page = placed[0][0]
    await bench.request(POISON, 12, page, 6)
    bench.model.poison_page(page, 6)
    await bench.request(POISON, 12, page, 4)
    bench.model.poison_page(page, 4)
    for _ in range(10):
        await bench.take(12)
    await bench.retire_reads(bench.model.reads)
    await bench.append(12)
    await bench.take(12)
    await bench.check_free("after poison")
    bench.finish()


@cocotb.test()
async def page_limit_exhaustion_and_recovery(dut):
    """With a limit of 3 pages the fourth chain is refused, and appends resume once a page returns."""
    bench = Bench(dut, "page-limit", limit=3)
    await bench.start()
    for queue in (1, 2, 3, 4):
        await bench.append(queue)
    await RisingEdge(dut.clk_i)
    if not int(dut.exhausted_o.value):
        bench.fail("exhausted low with every page of the limit taken")
    await bench.take(1)
    await bench.append(4)
    await bench.retire_reads(bench.model.reads)
    await bench.append(4)
    await bench.check_free("after recovery")
    bench.finish()


@cocotb.test()
async def page_region_taken_at_clear(dut):
    """A new limit applies only from a clear, and then every page handed out lies below it."""
    bench = Bench(dut, "page-region")
    await bench.start()

    # Lower the limit without a clear; the old region still applies
    for queue in (5, 6, 7, 8):
        await bench.append(queue)
    await FallingEdge(dut.clk_i)
    dut.page_limit_i.value = REGION
    for queue in (9, 10):
        await bench.append(queue)
    await bench.check_free("after a limit written without a clear")

    # Clear with the new limit
    await bench.clear(REGION)
    await bench.check_free("after the clear")
    for queue in (1, 2, 3):
        await bench.append(queue)
    await RisingEdge(dut.clk_i)
    if not int(dut.exhausted_o.value):
        bench.fail(f"exhausted low with both pages of a {REGION}-page region taken")

    # Recycle the two pages through claims; each new page must be one of them
    queue = 1
    for step in range(REGION_ROUNDS):
        await bench.take(queue, CLAIM)
        await bench.check_free(f"round {step}, page returned")
        queue = 20 + step
        placed = await bench.append(queue)
        if placed is not None and placed[0] >= REGION:
            bench.fail(f"APPEND queue {queue}: page {placed[0]} outside the region")
    await bench.check_free("after recycling")
    bench.finish()


@cocotb.test()
async def flush_splices_chain(dut):
    """A flush returns the queue's whole chain to the free list, and the pages are used again."""
    bench = Bench(dut, "flush-splice")
    await bench.start()
    for _ in range(2 * PAGE_BLOCKS[0] + 5):
        await bench.append(40)
    for _ in range(6):
        await bench.append(41)
    await bench.check_free("before the flush")
    await FallingEdge(dut.clk_i)
    dut.flush_queue_i.value = 40
    dut.flush_start_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.flush_start_i.value = 0
    for _ in range(200):
        await FallingEdge(dut.clk_i)
        if int(dut.flush_done_o.value):
            break
    else:
        bench.fail("flush not done within 200 cycles")
    bench.model.flush(40)
    await bench.check_free("after the flush")
    for _ in range(PAGE_BLOCKS[0] + 1):
        await bench.append(42)
    for _ in range(6):
        await bench.take(41)
    await bench.retire_reads(bench.model.reads)
    await bench.check_free("after reuse")
    bench.finish()


@cocotb.test()
async def back_to_back_requests(dut):
    """Requests taken every other cycle read link words that the request just ahead wrote."""
    bench = Bench(dut, "back-to-back")
    await bench.start()
    blocks = PAGE_BLOCKS[0]

    # Link a new page in the request right before the one that leaves the old page
    queue = 30
    requests = [(APPEND, queue, 0, 0)] * blocks + [(CONSUME, queue, 0, 0)] * (blocks - 1)
    requests += [(APPEND, queue, 0, 0), (CONSUME, queue, 0, 0), (CONSUME, queue, 0, 0)]
    await bench.offer_back_to_back(requests)

    # Poison the head block and take it in the next request
    for _ in range(4):
        await bench.append(queue)
    page = bench.model.chains[queue]["pages"][0]
    block = bench.model.chains[queue]["head_block"]
    await bench.offer_back_to_back([(POISON, queue, page, block), (CONSUME, queue, 0, 0)])

    await bench.retire_reads(bench.model.reads)
    await bench.check_free("after the back-to-back requests")
    bench.finish()


@cocotb.test()
async def back_to_back_recycling(dut):
    """Claims return pages at once, so back-to-back requests recycle and refill the free list."""
    bench = Bench(dut, "back-to-back-recycling", mode=1, limit=RECYCLE_LIMIT)
    await bench.start()
    rng = bench.rng
    queues = [31, 32, 33]
    held = {queue: 0 for queue in queues}
    requests = []
    for _ in range(RECYCLE_REQUESTS):
        queue = rng.choice(queues)
        if held[queue] == 0 or (held[queue] < RECYCLE_HELD and rng.random() < 0.5):
            requests.append((APPEND, queue, 0, 0))
            held[queue] += 1
        else:
            requests.append((CLAIM, queue, 0, 0))
            held[queue] -= 1
    await bench.offer_back_to_back(requests)
    await bench.check_free("after the mixed requests")
    bench.finish()


@cocotb.test()
async def refill_after_recycle(dut):
    """A page returned to the list is popped by a refill in the next cycle, with its link just written."""
    bench = Bench(dut, "refill-after-recycle", mode=1, limit=REFILL_LIMIT)
    await bench.start()

    # Use up the never-used pages, one chain each
    queues = list(range(1, REFILL_LIMIT + 1))
    for queue in queues:
        await bench.append(queue)

    # Return four pages, which fill the prefetch and leave two on the list
    for queue in queues[:4]:
        await bench.take(queue, CLAIM)
    await bench.check_free("after four claims")

    # A claim releases a page, a poison holds the link RAM write port for a
    # cycle, and an append takes a page from the full prefetch, so the page
    # goes to the list in the cycle of the take and a refill pops it next.
    page = bench.model.chains[queues[5]]["pages"][0]
    await bench.offer_back_to_back([(CLAIM, queues[4], 0, 0), (POISON, queues[5], page, 0),
                                    (APPEND, 40, 0, 0)])

    # Take every free page, which walks the list through the refilled link
    for queue in range(41, 41 + REFILL_LIMIT):
        await bench.append(queue)
    await bench.check_free("after the list is used up")
    bench.finish()
