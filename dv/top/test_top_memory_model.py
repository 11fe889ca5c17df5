"""Loopback checks of the DRAM model with the cocotbext-axi manager."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus, AxiMaster

from pbm_env import CLOCK_PERIOD_PS
from pbm_memory import PUSH_AHEAD, DramShim, ShimConfig
from pbm_model import CELL_BYTES, MODES, READ_LATENCY_MAX, dram_address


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
