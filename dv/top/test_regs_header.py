"""The C register header against the register tables of the specification."""

import re
import shutil
import subprocess

import pytest

from pbm_regs_map import HEADER, macro_name, read_header, read_spec

SPECIAL = ("Counters", "QUEUE_OCCUPANCY[q]")


@pytest.fixture(scope="module")
def header():
    return read_header()


@pytest.fixture(scope="module")
def spec():
    return read_spec()


def test_header_compiles(tmp_path):
    compiler = shutil.which("gcc") or shutil.which("cc")
    assert compiler, "no C compiler on PATH"
    source = tmp_path / "use.c"
    source.write_text(
        f'#include "{HEADER}"\n'
        "unsigned occupancy_address(unsigned q) { return PBM_REG_QUEUE_OCCUPANCY(q); }\n"
        "unsigned fatal(void) { return PBM_ERROR_FATAL_MASK; }\n")
    result = subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror",
                             "-fsyntax-only", str(source)], capture_output=True, text=True)
    assert result.returncode == 0, result.stderr


def test_register_offsets_resets_and_fields(header, spec):
    registers = spec["registers"]
    assert len(registers) > len(SPECIAL)
    for name, entry in registers.items():
        if name in SPECIAL:
            continue
        print(f"{name}: offset {entry['offset']}, reset 0x{entry['reset']:x}, "
              f"mask 0x{entry['mask']:x}")
        assert header.get(f"PBM_REG_{name}") == int(entry["offset"], 16), name
        assert header.get(f"PBM_{name}_RESET") == entry["reset"], name
        if entry["mask"] != 0xFFFFFFFF:
            assert header.get(f"PBM_{name}_MASK") == entry["mask"], name


def test_queue_occupancy(header, spec):
    entry = spec["registers"]["QUEUE_OCCUPANCY[q]"]
    base, step = re.fullmatch(r"(0x[0-9A-F]+) \+ (\d+)q", entry["offset"]).groups()
    last = int(re.search(r"for q from 0 to (\d+)", entry["description"]).group(1))
    assert header["PBM_REG_QUEUE_OCCUPANCY_BASE"] == int(base, 16)
    assert int(step) == 4
    assert header["PBM_QUEUES_MAX"] == last + 1
    assert header["PBM_QUEUE_OCCUPANCY_RESET"] == entry["reset"]
    assert header["PBM_QUEUE_OCCUPANCY_MASK"] == entry["mask"]


def test_counters(header, spec):
    counters = spec["counters"]
    first, last = (int(text, 16) for text in
                   spec["registers"]["Counters"]["offset"].split(" to "))
    assert header["PBM_COUNTER_NUM"] == len(counters)
    assert header["PBM_COUNTER_FIRST"] == first
    assert sorted(counters.values()) == list(range(first, last + 4, 4))
    for name, offset in counters.items():
        assert header.get(f"PBM_REG_{name}") == offset, name


def test_no_register_outside_the_specification(header, spec):
    known = {f"PBM_REG_{name}" for name in spec["registers"]} | \
        {f"PBM_REG_{name}" for name in spec["counters"]} | {"PBM_REG_QUEUE_OCCUPANCY_BASE"}
    extra = sorted(name for name in header if name.startswith("PBM_REG_") and name not in known)
    assert not extra


def test_status_fields(header, spec):
    mask = 0
    for bit, name in spec["status"].items():
        assert header.get(f"PBM_STATUS_{macro_name(name)}") == 1 << bit, name
        mask |= 1 << bit
    assert header["PBM_STATUS_MASK"] == mask


def test_error_fields(header, spec):
    mask = 0
    fatal = 0
    for bit, name in spec["errors"].items():
        assert header.get(f"PBM_ERROR_{macro_name(name)}") == 1 << bit, name
        mask |= 1 << bit
        if "(fatal)" in name:
            fatal |= 1 << bit
    assert header["PBM_ERROR_MASK"] == mask
    assert header["PBM_ERROR_STATUS_MASK"] == mask
    assert header["PBM_ERROR_FATAL_MASK"] == fatal
    assert header["PBM_IRQ_ENABLE_MASK"] == spec["registers"]["IRQ_ENABLE"]["mask"] == mask


def test_flush_fields(header, spec):
    fields = spec["flush"]
    assert set(fields) == {"31", "8:0"}
    assert header["PBM_FLUSH_START"] == header["PBM_FLUSH_ACTIVE"] == 1 << 31
    assert header["PBM_FLUSH_QUEUE_MASK"] == 0x1FF
