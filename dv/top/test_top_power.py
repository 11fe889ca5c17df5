"""Use case 3: burst ratio at light load, and a quiet design once traffic stops."""

import ctypes

import cocotb
from cocotb.handle import _NonIndexableValueObjectBase
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from pbm_env import CLOCK_PERIOD_PS, COUNTER_ADDRESS, PbmEnv, TestFailure, seed_name
from pbm_model import MODES
from pbm_traffic import Pattern, Phases

LIGHT_LOAD = 0.3
LIGHT_QUEUES = 64
RUN_CYCLES = 20_000
BURSTS_PER_CELL_LIMIT = 1 / 20
QUIET_START = 200
QUIET_CYCLES = 1_000

# Handle classes that name a scope rather than a value
SCOPE_KINDS = ("HierarchyObject", "HierarchyArrayObject")

# Storage array of the RAM wrapper
RAM_WORDS = ".memory_q"

# VPI property and value format numbers (IEEE 1800 vpi_user.h)
VPI_SIZE = 4
VPI_RAW_TWO_STATE = 17


class VpiArrayValue(ctypes.Structure):
    _fields_ = [("format", ctypes.c_uint32), ("flags", ctypes.c_uint32), ("values", ctypes.c_void_p)]


class VpiErrorInfo(ctypes.Structure):
    _fields_ = [("state", ctypes.c_int32), ("level", ctypes.c_int32), ("message", ctypes.c_char_p),
                ("product", ctypes.c_char_p), ("code", ctypes.c_char_p), ("file", ctypes.c_char_p),
                ("line", ctypes.c_int32)]


class LightLoad(Pattern):
    """Arrivals over the first queues, each kept below b cells not yet requested.

    An arrival for a queue that already has b - 1 such cells goes to another
    queue that has room. Departures are offered more often than arrivals, so
    the request rate follows the arrival rate.
    """

    name = "light-load"

    def __init__(self, queues, rng, block, used=LIGHT_QUEUES, rate=LIGHT_LOAD):
        super().__init__(queues, rng, rate_in=rate, rate_out=min(1.0, 2 * rate))
        self.used = min(used, queues)
        self.limit = block - 1
        self.waiting = [0] * self.used

    def pick_arrival(self):
        queue = int(self.rng.random() * self.used)
        if self.waiting[queue] >= self.limit:
            open_queues = [q for q in range(self.used) if self.waiting[q] < self.limit]
            if not open_queues:
                return None
            queue = open_queues[int(self.rng.random() * len(open_queues))]
        self.waiting[queue] += 1
        return queue

    def pick_departure(self, available):
        queue = available.ready.choice(self.rng)
        self.waiting[queue] -= 1
        return queue


class PowerEnv(PbmEnv):
    """Top-level environment whose register reads wait while a quiet window is watched."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.hold_registers = False

    async def read_register(self, address):
        while self.hold_registers:
            await RisingEdge(self.dut.clk)
        return await super().read_register(address)


def design_signals(scope):
    """Every value object below scope: ports, nets and flops, but no constant.

    Returns the signals outside unpacked arrays, and the one-dimensional
    arrays, those of a multidimensional array included, whose elements are
    values. The words of a RAM wrapper are left out. A word changes only in a
    cycle with the write enable high, and the quiet check requires every
    enable low.
    """
    signals = []
    arrays = []
    pending = [scope]
    while pending:
        handle = pending.pop()
        kind = type(handle).__name__
        if kind == "ArrayObject" and handle._path.endswith(RAM_WORDS):
            continue
        if kind in SCOPE_KINDS:
            pending.extend(handle)
        elif kind == "ArrayObject":
            if type(handle[handle.range.left]).__name__ == "ArrayObject":
                pending.extend(handle)
            elif not handle[handle.range.left].is_const:
                arrays.append(handle)
        elif isinstance(handle, _NonIndexableValueObjectBase) and not handle.is_const:
            signals.append(handle)
    return signals, arrays


class ArrayReader:
    """Read unpacked arrays whole, each through one vpi_get_value_array call.

    A value-change callback on each of several hundred thousand array
    elements makes the simulator compare all of them after every
    evaluation, so the arrays are sampled at each clock edge instead.
    """

    def __init__(self, arrays):
        try:
            vpi = ctypes.CDLL(None)
            vpi.vpi_handle_by_name.restype = ctypes.c_void_p
            vpi.vpi_handle_by_name.argtypes = [ctypes.c_char_p, ctypes.c_void_p]
            vpi.vpi_get.argtypes = [ctypes.c_int32, ctypes.c_void_p]
            vpi.vpi_get_value_array.argtypes = [ctypes.c_void_p, ctypes.POINTER(VpiArrayValue),
                                                ctypes.POINTER(ctypes.c_int32), ctypes.c_uint32]
            vpi.vpi_chk_error.argtypes = [ctypes.POINTER(VpiErrorInfo)]
        except AttributeError as error:
            raise TestFailure(f"the simulator has no VPI array access: {error}") from error
        self.vpi = vpi
        self.error = VpiErrorInfo()
        self.arrays = []
        for array in arrays:
            handle = vpi.vpi_handle_by_name(array._path.encode(), None)
            if not handle:
                raise TestFailure(f"no VPI handle for {array._path}")
            if vpi.vpi_get(VPI_SIZE, handle) != len(array):
                raise TestFailure(f"VPI gives {array._path} {vpi.vpi_get(VPI_SIZE, handle)} elements, "
                                  f"cocotb {len(array)}")
            width = len(array[array.range.left].value)
            self.arrays.append((array, handle, (ctypes.c_int32 * 1)(array.range.left), (width + 7) // 8))

    def sample(self):
        """The bytes of every array, elements from the left index, little-endian."""
        words = []
        for array, handle, first, element_bytes in self.arrays:
            value = VpiArrayValue(VPI_RAW_TWO_STATE, 0, None)
            self.vpi.vpi_get_value_array(handle, ctypes.byref(value), first, len(array))
            if self.vpi.vpi_chk_error(ctypes.byref(self.error)) or not value.values:
                message = self.error.message.decode() if self.error.message else "no values"
                raise TestFailure(f"cannot read {array._path} through VPI: {message}")
            words.append(ctypes.string_at(value.values, element_bytes * len(array)))
        return words

    def check(self, words):
        """Compare the first and last element of each array with its cocotb value."""
        for (array, _, _, element_bytes), data in zip(self.arrays, words):
            for position, index in ((0, array.range.left), (len(array) - 1, array.range.right)):
                chunk = data[position * element_bytes:(position + 1) * element_bytes]
                if int.from_bytes(chunk, "little") != int(array[index].value):
                    raise TestFailure(f"VPI array read of {array._path}[{index}] disagrees with cocotb")

    def changed(self, before, after):
        """Paths of the elements that differ between two samples."""
        paths = []
        for (array, _, _, element_bytes), old, new in zip(self.arrays, before, after):
            if old == new:
                continue
            for position, index in enumerate(array.range):
                span = slice(position * element_bytes, (position + 1) * element_bytes)
                if old[span] != new[span]:
                    paths.append(f"{array._path}[{index}]")
        return paths


def sim_cycle():
    return int(get_sim_time("ps")) // CLOCK_PERIOD_PS


async def first_change(signal, changes, report):
    """Record and report the cycle of the first change of signal.

    Each watcher fires once, because every callback dropped costs a search
    through all of them.
    """
    await signal.value_change
    changes[signal._path] = sim_cycle()
    report(signal._path)


async def stop_watchers(watchers, chunk=1000):
    """Cancel the watchers a chunk per time step.

    The simulator finds a callback to drop by a search from the oldest one,
    and clears dropped ones at its next evaluation, so cancelling the oldest
    chunk each step keeps every search short.
    """
    for start in range(0, len(watchers), chunk):
        for watcher in watchers[start:start + chunk]:
            watcher.cancel()
        await Timer(1, "step")


async def watch_arrays(clock, reader, window_end, changes, report):
    """Sample every array at each clock edge up to window_end and record each change."""
    before = reader.sample()
    reader.check(before)
    while True:
        await clock.value_change
        await ReadOnly()
        if sim_cycle() >= window_end:
            return
        after = reader.sample()
        if after != before:
            for path in reader.changed(before, after):
                if path not in changes:
                    changes[path] = sim_cycle()
                    report(path)
        before = after


def ram_enables(signals):
    """The read and write enables of every RAM wrapper instance."""
    paths = {signal._path for signal in signals}
    enables = []
    for signal in signals:
        scope, _, leaf = signal._path.rpartition(".")
        if leaf in ("write_en_i", "read_en_i") and f"{scope}.read_data_o" in paths:
            enables.append(signal)
    return enables


async def light_load_then_quiet(dut, name, mode, default_seed):
    seed = seed_name(name, default_seed)
    env = PowerEnv(dut, seed, mode=0)
    await env.start()
    if mode:
        await env.set_mode(mode)
    mode_params = MODES[mode]

    # Every clk_i port is the clock net itself
    signals, arrays = design_signals(dut.u_pbm_top)
    signals = [signal for signal in signals if not signal._path.endswith(".clk_i")]
    reader = ArrayReader(arrays)
    enables = ram_enables(signals)
    watched = len(signals) + sum(len(array) for array in arrays)
    env.log.info(f"[{seed}] watching {watched} design signals, {len(enables)} RAM enables, "
                 f"{watched - len(signals)} of them in {len(arrays)} arrays read at each clock edge")
    if not enables:
        raise TestFailure(f"[{seed}] no RAM enable found below u_pbm_top")

    # Light load
    pattern = LightLoad(mode_params.queues, env.rng, mode_params.block)
    traffic = Phases(pattern, 0, RUN_CYCLES)
    env.log.info(f"[{seed}] mode {mode}: {LIGHT_LOAD:.0%} load over {pattern.used} queues, "
                 f"fewer than {mode_params.block} cells waiting per queue, {RUN_CYCLES} cycles")
    await env.run(traffic, until=lambda: traffic.arrivals_done(env.cycle), timeout=RUN_CYCLES + 10)
    env.traffic = traffic
    await env.drain()
    env.hold_registers = True
    last = env.scoreboard.last_transfer
    if last is None:
        raise TestFailure(f"[{seed}] no cell left the buffer")

    # Quiet window
    window_start = last + QUIET_START
    window_end = window_start + QUIET_CYCLES
    env.log.info(f"[{seed}] last m_axis transfer in cycle {last}; quiet window in cycles "
                 f"{window_start} to {window_end - 1}")
    while sim_cycle() < window_start:
        await RisingEdge(dut.clk)
    enabled = [signal._path for signal in enables if int(signal.value)]
    changes = {}
    def report(path):
        env.log.error(f"[{seed}] {path} changed in cycle {sim_cycle()}, "
                      f"{sim_cycle() - last} cycles after the last transfer")

    watchers = [cocotb.start_soon(first_change(signal, changes, report)) for signal in signals]
    array_watcher = cocotb.start_soon(watch_arrays(dut.clk, reader, window_end, changes, report))
    while sim_cycle() < window_end:
        await RisingEdge(dut.clk)
        if sim_cycle() % 250 == 0:
            env.log.info(f"[{seed}] cycle {sim_cycle()}: {len(changes)} signals changed")
    await array_watcher
    await stop_watchers(watchers)
    env.hold_registers = False

    changed = sorted((cycle, path) for path, cycle in changes.items())
    env.log.info(f"[{seed}] {len(changed)} of {watched} signals changed in the window")
    if enabled:
        env.problem(window_start, None, "every RAM enable low in the quiet window",
                    f"high: {', '.join(enabled[:8])}")
    if changed:
        env.problem(window_start, None,
                    f"no change in cycles {QUIET_START} to {QUIET_START + QUIET_CYCLES - 1} after "
                    "the last transfer", f"{len(changed)} signals changed, first {changed[0][1]}")

    # Burst ratio
    departed = await env.read_register(COUNTER_ADDRESS["CELLS_DEPARTED"])
    reads = await env.read_register(COUNTER_ADDRESS["READ_BURSTS"])
    writes = await env.read_register(COUNTER_ADDRESS["WRITE_BURSTS"])
    ratio = (reads + writes) / max(departed, 1)
    env.log.info(f"[{seed}] bursts {reads} read and {writes} write for {departed} departed cells, "
                 f"{ratio:.4f} per cell (limit {BURSTS_PER_CELL_LIMIT:.4f})")
    if departed == 0 or ratio >= BURSTS_PER_CELL_LIMIT:
        env.problem(env.cycle, None, f"fewer than {BURSTS_PER_CELL_LIMIT:.4f} bursts per departed "
                    "cell", f"{reads + writes} bursts for {departed} cells")
    await env.check_end()


@cocotb.test()
async def power_mode0(dut):
    """Use case 3 in mode 0: burst ratio at 30% load, then a quiet window after the last transfer."""
    await light_load_then_quiet(dut, "power-mode0", 0, "sorrel")


@cocotb.test()
async def power_mode1(dut):
    """Use case 3 in mode 1: burst ratio at 30% load, then a quiet window after the last transfer."""
    await light_load_then_quiet(dut, "power-mode1", 1, "sorrel")


@cocotb.test()
async def power_mode2(dut):
    """Use case 3 in mode 2: burst ratio at 30% load, then a quiet window after the last transfer."""
    await light_load_then_quiet(dut, "power-mode2", 2, "sorrel")
