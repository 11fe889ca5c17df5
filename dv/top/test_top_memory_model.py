"""Loopback checks of the DRAM model with the cocotbext-axi manager."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus, AxiMaster

from pbm_env import CLOCK_PERIOD_PS
from pbm_memory import PUSH_AHEAD, DramShim, ShimConfig
from pbm_model import (CELL_BYTES, MODES, READ_LATENCY_MAX, WRITE_RESPONSE_MAX, WRITE_TIME_LIMIT,
                       dram_address)


async def start(dut, config, seed):
    rng = random.Random(seed)
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
    dut.rst_n.value = 0
    mode = MODES[0]
    shim = DramShim(dut, dut.clk, dut.rst_n, mode, rng, CLOCK_PERIOD_PS, config=config,
                    serial_of=lambda data, user, cycle, address: data & 0xFFFFFFFF)
    master = AxiMaster(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False)
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(140):
        await RisingEdge(dut.clk)
    return rng, mode, shim, master


def block_data(rng, serial, beats):
    return [(rng.getrandbits(960) << 64) | (serial * 64 + beat) for beat in range(beats)]


async def write_blocks(master, rng, mode, count):
    blocks = {}
    for serial in range(count):
        address = dram_address(0, mode, serial // 4, serial % 4)
        words = block_data(rng, serial, mode.block)
        users = [rng.getrandbits(16) for _ in words]
        payload = b"".join(word.to_bytes(CELL_BYTES, "little") for word in words)
        result = await master.write(address, payload, awid=0, wuser=users)
        assert result.resp == 0
        blocks[address] = (payload, users)
    return blocks


@cocotb.test()
async def memory_model_loopback(dut):
    """Blocks come back with their data and user bits, out of order across IDs, within 128 cycles."""
    rng, mode, shim, master = await start(dut, ShimConfig(read_latency="random", stall="max"),
                                          "memory-loopback-oak")
    blocks = await write_blocks(master, rng, mode, 24)
    finish = []

    async def read_one(index, address):
        result = await master.read(address, mode.block_bytes, arid=index % 32)
        assert result.data == blocks[address][0], f"data of block 0x{address:x}"
        assert list(result.user) == blocks[address][1], f"user bits of block 0x{address:x}"
        finish.append(index)

    tasks = []
    for index, address in enumerate(blocks):
        tasks.append(cocotb.start_soon(read_one(index, address)))
        for _ in range(mode.block):
            await RisingEdge(dut.clk)
    for task in tasks:
        await task
    assert finish != sorted(finish), "reads never came back out of order"
    assert not shim.violations, shim.violations
    assert not shim.reads.missed
    dut._log.info(f"loopback: finish order {finish}; {shim.summary()}")


@cocotb.test()
async def memory_model_maximum_latency(dut):
    """At the maximum setting the last beat of every read arrives 128 cycles after ARVALID."""
    rng, mode, shim, master = await start(dut, ShimConfig(read_latency="max"), "memory-max-pine")
    blocks = await write_blocks(master, rng, mode, 4)
    for address in blocks:
        begin = shim.cycle()
        await master.read(address, mode.block_bytes, arid=3)
        took = shim.cycle() - begin
        dut._log.info(f"read of 0x{address:x}: {took} cycles from the call")
        assert READ_LATENCY_MAX <= took <= READ_LATENCY_MAX + 4
    assert not shim.violations, shim.violations


@cocotb.test()
async def memory_model_flags_contract_breaks(dut):
    """The manager-side checks catch a wrong burst length and an unaligned address."""
    rng, mode, shim, master = await start(dut, ShimConfig(), "memory-contract-yew")
    await write_blocks(master, rng, mode, 1)
    address = dram_address(0, mode, 1, 0)
    await master.write(address, bytes(CELL_BYTES * mode.block * 2), awid=0)
    await master.write(address + CELL_BYTES, bytes(CELL_BYTES * mode.block), awid=0)
    texts = [text for _, text in shim.violations]
    dut._log.info(f"violations: {texts}")
    assert any("LEN 15" in text for text in texts)
    assert any("is not a block" in text for text in texts)
    assert PUSH_AHEAD == 2


class WritePorts:
    """AW, last W and B handshakes, counted by the edge that ends their cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.addresses = []
        self.last_beats = []
        self.responses = []
        self.cycle = 0
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.addresses.append((self.cycle, int(dut.m_axi_awid.value)))
            if (int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value)
                    and int(dut.m_axi_wlast.value)):
                self.last_beats.append(self.cycle)
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.responses.append((self.cycle, int(dut.m_axi_bid.value),
                                       int(dut.m_axi_bresp.value)))

    def latencies(self):
        """Cycles from each write's later handshake to the B with its ID, in write order."""
        result = []
        for (aw_cycle, burst_id), last_beat in zip(self.addresses, self.last_beats):
            handshake = max(aw_cycle, last_beat)
            response = next((cycle for cycle, ident, _ in self.responses
                             if ident == burst_id and cycle > handshake), None)
            result.append((burst_id, None if response is None else response - handshake))
        return result


async def write_concurrent(dut, master, rng, mode, count):
    """Start count block writes, one ID each, a block time apart; return their tasks."""
    tasks = []
    for serial in range(count):
        address = dram_address(0, mode, 8 + serial // 4, serial % 4)
        words = block_data(rng, serial, mode.block)
        payload = b"".join(word.to_bytes(CELL_BYTES, "little") for word in words)
        tasks.append(cocotb.start_soon(master.write(address, payload, awid=serial,
                                                    wuser=[0] * len(words))))
        for _ in range(mode.block):
            await RisingEdge(dut.clk)
    return tasks


@cocotb.test()
async def memory_model_write_reorder(dut):
    """With write_order reorder every B carries its own write's ID, within 64 cycles
    of the write's later handshake, and later writes often answer first."""
    rng, mode, shim, master = await start(dut, ShimConfig(write_order="reorder"),
                                          "memory-reorder-elm")
    ports = WritePorts(dut)
    tasks = await write_concurrent(dut, master, rng, mode, 24)
    for task in tasks:
        result = await task
        assert result.resp == 0
    latencies = ports.latencies()
    order = [ident for _, ident, _ in ports.responses]
    dut._log.info(f"reorder: B order {order}; latencies {[value for _, value in latencies]}; "
                  f"{shim.summary()}")
    assert len(ports.responses) == 24
    assert all(value is not None and 1 <= value <= WRITE_RESPONSE_MAX for _, value in latencies)
    assert order != sorted(order), "write responses never came back out of order"
    assert shim.counts["reordered_b"] > 0
    assert not shim.violations, shim.violations


@cocotb.test()
async def memory_model_write_faults(dut):
    """A dropped B never comes, a delayed B comes after the write's time-out, the
    stray ID is one that no outstanding or timed-out write holds, and a read of a
    block before the time-out of an earlier write is flagged."""
    rng, mode, shim, master = await start(dut, ShimConfig(drop_b_at=(2,), late_b_at=(4,)),
                                          "memory-write-faults-ash")
    ports = WritePorts(dut)
    tasks = await write_concurrent(dut, master, rng, mode, 6)
    held = {record.id for record in shim.write_ids.values() if record.busy(shim.cycle())}
    stray = shim.free_write_id(shim.cycle())
    dut._log.info(f"write faults: IDs held {sorted(held)}, stray ID {stray}")
    assert stray is not None and stray not in held
    await master.read(dram_address(0, mode, 8, 2), mode.block_bytes, arid=9)
    for _ in range(WRITE_TIME_LIMIT + 40):
        await RisingEdge(dut.clk)
    latencies = dict(ports.latencies())
    dut._log.info(f"write faults: latencies {latencies}; {shim.summary()}")
    assert latencies[1] is None, "the dropped B came"
    assert not tasks[1].done()
    assert latencies[3] is not None and latencies[3] > WRITE_TIME_LIMIT
    assert all(1 <= latencies[index] <= WRITE_RESPONSE_MAX for index in (0, 2, 4, 5))
    assert shim.counts["dropped_b"] == 2 and shim.counts["late_b"] == 1
    assert {1, 3} <= shim.timed_out_ids
    assert shim.free_write_id(shim.cycle()) not in {1, 3}
    texts = [text for _, text in shim.violations]
    dut._log.info(f"write faults: violations {texts}")
    assert len(texts) == 1 and "before the responses up to its write settled" in texts[0]


class ReadTimes:
    """ARVALID rises, AR handshakes and last R beats seen on the bus, counted in clock edges."""

    def __init__(self, dut):
        self.dut = dut
        self.raised = []
        self.arrivals = []
        self.open = {}
        self.finish = {}
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        cycle = 0
        since = None
        while True:
            await edge
            cycle += 1
            if not int(dut.m_axi_arvalid.value):
                since = None
            elif since is None:
                since = cycle
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                index = len(self.arrivals)
                self.raised.append(since)
                since = None
                self.arrivals.append(cycle)
                self.open.setdefault(int(dut.m_axi_arid.value), []).append(index)
            if (int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value)
                    and int(dut.m_axi_rlast.value)):
                self.finish[self.open[int(dut.m_axi_rid.value)].pop(0)] = cycle


def latest_schedule(arrivals, beats):
    """Last-beat cycle of each burst on the latest one-beat-per-cycle schedule that
    meets every deadline, built backwards from the last deadline."""
    ends = [0] * len(arrivals)
    following = None
    for index in sorted(range(len(arrivals)), key=lambda i: arrivals[i], reverse=True):
        deadline = arrivals[index] + READ_LATENCY_MAX
        ends[index] = deadline if following is None else min(deadline, following - beats)
        following = ends[index]
    return ends


async def read_pattern(dut, seed, gaps):
    """Read one written block per gap, each gap in cycles after the previous read."""
    rng, mode, shim, master = await start(dut, ShimConfig(read_latency="max"), seed)
    blocks = await write_blocks(master, rng, mode, len(gaps))
    times = ReadTimes(dut)

    async def read_one(index, address):
        result = await master.read(address, mode.block_bytes, arid=index % 32)
        assert result.data == blocks[address][0], f"data of block 0x{address:x}"

    tasks = []
    for index, (address, gap) in enumerate(zip(blocks, gaps)):
        for _ in range(gap):
            await RisingEdge(dut.clk)
        tasks.append(cocotb.start_soon(read_one(index, address)))
    for task in tasks:
        await task
    times.task.cancel()

    # Compare every burst with the latest schedule
    arrivals = times.arrivals
    assert len(arrivals) == len(gaps) == len(times.finish), "a read was not seen on the bus"
    expected = latest_schedule(arrivals, mode.block)
    assert all(end - mode.block + 1 >= arrival + PUSH_AHEAD
               for end, arrival in zip(expected, arrivals)), "no memory can meet these reads"
    latencies = [times.finish[index] - arrivals[index] for index in range(len(arrivals))]
    at_limit = sum(latency == READ_LATENCY_MAX for latency in latencies)
    spacing = [later - earlier for earlier, later in zip(arrivals, arrivals[1:])]
    dut._log.info(f"{seed}: {len(arrivals)} reads, AR spacing {min(spacing)} to {max(spacing)} "
                  f"cycles, last beat {min(latencies)} to {max(latencies)} cycles after ARVALID, "
                  f"{at_limit} at exactly {READ_LATENCY_MAX} ({at_limit / len(latencies):.0%})")
    assert max(latencies) <= READ_LATENCY_MAX, f"last beats at {latencies}"
    assert not shim.violations, shim.violations
    assert not shim.reads.missed
    differ = [(index, times.finish[index], expected[index]) for index in range(len(arrivals))
              if times.finish[index] != expected[index]]
    return at_limit, len(latencies), min(spacing), differ


@cocotb.test()
async def memory_model_latest_spaced(dut):
    """Reads spaced at least b cycles apart, up to 16 outstanding: every last beat at exactly 128."""
    rng = random.Random("memory-latest-spaced-hazel")
    gaps = [rng.randint(8, 14) for _ in range(48)]
    at_limit, reads, closest, differ = await read_pattern(dut, "memory-latest-spaced-hazel", gaps)
    assert closest >= 8, f"reads came {closest} cycles apart, closer than b"
    assert at_limit == reads, f"{at_limit} of {reads} reads at {READ_LATENCY_MAX}"
    assert not differ, f"(read, last beat, latest schedule) differ: {differ[:8]}"


@cocotb.test()
async def memory_model_latest_bunched(dut):
    """Reads bunched closer than b cycles: every last beat within 128 cycles."""
    rng = random.Random("memory-latest-bunched-larch")
    gaps = [1] * 12 + [rng.randint(10, 16) for _ in range(16)] + [40] + [1] * 6
    _, _, _, differ = await read_pattern(dut, "memory-latest-bunched-larch", gaps)
    dut._log.info(f"{len(differ)} reads ahead of the latest schedule, which a bunch allows")


@cocotb.test()
async def memory_model_arready_stalls(dut):
    """Reads held by ARREADY still end within 128 cycles of their ARVALID at the max setting."""
    seed = "memory-ar-stalls-rowan"
    rng, mode, shim, master = await start(dut, ShimConfig(read_latency="max", ar_stall="max"),
                                          seed)
    blocks = await write_blocks(master, rng, mode, 80)
    times = ReadTimes(dut)

    async def read_one(index, address):
        result = await master.read(address, mode.block_bytes, arid=index % 32)
        assert result.data == blocks[address][0], f"data of block 0x{address:x}"

    # Start a read every 16 cycles, which spans more than one stall period
    tasks = []
    for index, address in enumerate(blocks):
        tasks.append(cocotb.start_soon(read_one(index, address)))
        for _ in range(16):
            await RisingEdge(dut.clk)
    for task in tasks:
        await task
    times.task.cancel()

    # Count every latency from ARVALID
    count = len(times.arrivals)
    assert count == len(blocks) == len(times.finish), "a read was not seen on the bus"
    latencies = [times.finish[index] - times.raised[index] for index in range(count)]
    held = [index for index in range(count) if times.arrivals[index] > times.raised[index]]
    waits = [times.arrivals[index] - times.raised[index] for index in held]
    dut._log.info(f"{seed}: {count} reads, {len(held)} held by ARREADY for {waits} cycles, last "
                  f"beat {min(latencies)} to {max(latencies)} cycles after ARVALID; "
                  f"{shim.summary()}")
    assert held, "no read was held by ARREADY"
    assert max(latencies) <= READ_LATENCY_MAX, f"last beats at {latencies}"
    assert not shim.violations, shim.violations
    assert not shim.reads.missed
