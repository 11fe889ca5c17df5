"""Counter reads in the cycle the counter increments."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from pbm_env import COUNTER_ADDRESS, COUNTERS, REG_LAZY_THRESHOLD, PbmEnv, seed_name
from pbm_memory import ShimConfig
from pbm_model import MODES
from pbm_traffic import Directed

MODE = 1
INVALID_QUEUE = 300
POISON_QUEUE = 21

# Each stream of back-to-back reads lasts this many cycles after its first
# setup cycle, and its event is placed EVENT_LEAD cycles after the start.
STREAM_READS = 32
EVENT_LEAD = 8
TRIALS = 4

# A poisoned cell leaves at the fixed delay after its request, which the
# stream starts this many cycles ahead of.
DEPARTURE_LEAD = 16
REQUEST_SPACING = 200
WRITEBACK_CYCLES = 1000


async def read_stream(env, name, phase, place_event=None):
    """Read one counter back to back from cycle phase of the stream on, and
    sample the counter's own register in every cycle.

    place_event, if given, is called with the testbench cycle at the start.
    Return the register value of every cycle and (setup cycle, value) of
    every read.
    """
    dut = env.dut
    counter = dut.u_pbm_top.u_regs.counters_q[COUNTERS.index(name)]
    held = []
    reads = []
    async with env.apb_lock:
        await RisingEdge(dut.clk)
        if place_event is not None:
            place_event(env.cycle)
        for cycle in range(phase + 2 * STREAM_READS):
            if cycle:
                await RisingEdge(dut.clk)
            step = cycle - phase
            access = step >= 0 and step % 2 == 1
            dut.apb_psel.value = int(step >= 0)
            dut.apb_penable.value = int(access)
            dut.apb_pwrite.value = 0
            dut.apb_paddr.value = COUNTER_ADDRESS[name]
            await ReadOnly()
            held.append(int(counter.value))
            if access:
                if not int(dut.apb_pready.value):
                    env.problem(env.cycle, None, f"{name} read without wait states",
                                "PREADY low in the access cycle")
                reads.append((cycle - 1, int(dut.apb_prdata.value)))
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
    return held, reads


def check_stream(env, name, before, held, reads):
    """Check every read against the value held at the start of its setup
    cycle, and return whether the increment fell in a setup or an access
    cycle, or None if it was not seen."""
    steps = [cycle for cycle in range(len(held) - 1) if held[cycle + 1] != held[cycle]]
    if held[0] != before or held[-1] != before + 1 or len(steps) != 1:
        env.problem(env.cycle, None, f"{name} steps once from {before} to {before + 1} in the stream",
                    f"register values {sorted(set(held))}, steps in cycles {steps}")
        return None
    increment = steps[0]

    # A read returns the value held at the start of its setup cycle
    for setup, value in reads:
        want = before + 1 if setup > increment else before
        if value != want:
            env.problem(env.cycle, None, f"{name} read with setup cycle {setup} while it increments "
                        f"in cycle {increment}: {want}", f"{value}")

    # Find the read that meets the increment, and the read after it
    meeting = [index for index, (setup, _) in enumerate(reads) if setup in (increment, increment - 1)]
    if not meeting or meeting[0] + 1 >= len(reads):
        env.problem(env.cycle, None, f"{name} increments during a read of the stream, with a read after",
                    f"increment in cycle {increment}, reads from cycle {reads[0][0]} to {reads[-1][0]}")
        return None
    index = meeting[0]
    kind = "setup" if reads[index][0] == increment else "access"
    env.log.info(f"[{env.seed}] {name} increments in the {kind} cycle of a read: read {reads[index][1]}, "
                 f"next read {reads[index + 1][1]}, before {before}")
    return kind


async def run_trials(env, name, expected, trial):
    """Repeat a trial with the stream shifted by one cycle each time until the
    increment has met both a setup and an access cycle."""
    seen = set()
    for number in range(TRIALS):
        before = expected()
        held, reads = await trial(number % 2)
        kind = check_stream(env, name, before, held, reads)
        if kind is not None:
            seen.add(kind)
        if seen == {"setup", "access"}:
            return
        await env.wait_cycles(EVENT_LEAD)
    env.problem(env.cycle, None, f"{name} increments in both a setup and an access cycle within "
                f"{TRIALS} trials", f"{sorted(seen)}")


@cocotb.test()
async def counter_reads_in_the_increment_cycle(dut):
    """DROP_INVALID, REFUSED_INVALID and POISONED_SENT read in the setup and the
    access cycle in which they increment return the old value, and the next read
    the new one."""
    env = PbmEnv(dut, seed_name("counter-collisions", "thistle"), mode=0,
                 shim=ShimConfig(read_error_burst_rate=1.0))
    await env.start()
    await env.set_mode(MODE)
    traffic = Directed(rng=env.rng)
    env.traffic = traffic
    counts = env.model.counts

    # Drops of cells for an invalid queue
    async def drop_trial(phase):
        return await read_stream(env, "DROP_INVALID", phase,
                                 lambda cycle: traffic.add_cells(cycle + EVENT_LEAD, INVALID_QUEUE))
    await run_trials(env, "DROP_INVALID", lambda: counts["drop_invalid"], drop_trial)

    # Requests refused as invalid
    async def refused_trial(phase):
        return await read_stream(env, "REFUSED_INVALID", phase,
                                 lambda cycle: traffic.add_requests(cycle + EVENT_LEAD, INVALID_QUEUE))
    await run_trials(env, "REFUSED_INVALID", lambda: counts["refused_invalid"], refused_trial)

    # Write one block back; every read burst returns SLVERR, so its cells leave poisoned
    await env.write_register(REG_LAZY_THRESHOLD, 0)
    block = MODES[MODE].block
    traffic.add_cells(env.cycle + 10, POISON_QUEUE, block)
    await env.wait_cycles(WRITEBACK_CYCLES)
    written = env.shim.counts["write_bursts"]
    env.log.info(f"[{env.seed}] block of queue {POISON_QUEUE} written back: {written} write bursts")
    if not written:
        env.problem(env.cycle, POISON_QUEUE, "the block written to DRAM", "no write burst")
    first_request = env.cycle + 10
    traffic.add_requests(first_request, POISON_QUEUE, TRIALS, spacing=REQUEST_SPACING)
    departures = iter(range(TRIALS))

    async def poison_trial(phase):
        index = next(departures)
        leave = first_request + index * REQUEST_SPACING + MODES[MODE].cell_delay
        await env.wait_cycles(leave - DEPARTURE_LEAD - env.cycle)
        return await read_stream(env, "POISONED_SENT", phase)
    await run_trials(env, "POISONED_SENT", lambda: env.scoreboard.poisoned_outputs, poison_trial)

    traffic.draining = True
    await env.drain()
    await env.check_end()
