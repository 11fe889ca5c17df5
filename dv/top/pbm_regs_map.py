"""Register map as the C header and the interface specification give it."""

import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "include" / "pbm_regs.h"
SPEC = ROOT / "doc" / "interface.rst"

DEFINE = re.compile(r"^#define\s+(PBM_\w+)\s+(.+?)\s*(/\*.*)?$")
NUMBER = re.compile(r"\b(0x[0-9A-Fa-f]+|[0-9]+)u\b")
BITS = re.compile(r"Bits? (\d+)(?::(\d+))?")


def read_header(path=HEADER):
    """Return every object-like PBM_ macro of the header as an integer."""
    values = {}
    lines = path.read_text().splitlines()
    index = 0
    while index < len(lines):
        line = lines[index]
        while line.endswith("\\"):
            index += 1
            line = line[:-1] + " " + lines[index].strip()
        index += 1
        match = DEFINE.match(line)
        if not match or "(" in match.group(1):
            continue
        name, text = match.group(1), match.group(2)
        if re.match(r"PBM_\w+\(", line.split(None, 1)[1]):
            continue
        expression = NUMBER.sub(r"\1", text)
        expression = re.sub(r"\b(PBM_\w+)\b", lambda m: str(values[m.group(1)]), expression)
        if not re.fullmatch(r"[0-9xXa-fA-F|<>()\s]+", expression):
            raise ValueError(f"{path.name}: cannot read {name} = {text}")
        values[name] = eval(expression, {"__builtins__": {}})  # digits and operators only
    return values


def list_tables(text, heading):
    """Return the list-tables below a section heading, each a list of rows of cells."""
    lines = text.splitlines()
    start = next(i for i, line in enumerate(lines)
                 if line.strip() == heading and i + 1 < len(lines) and set(lines[i + 1]) == {"-"})
    end = next((i for i in range(start + 2, len(lines))
                if i + 1 < len(lines) and lines[i + 1] and set(lines[i + 1]) == {"-"}
                and len(lines[i + 1]) == len(lines[i])), len(lines))
    tables = []
    rows = None
    for line in lines[start + 2:end]:
        if line.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
        elif rows is not None and line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif rows is not None and line.startswith("     - "):
            rows[-1].append(line[7:].strip())
        elif rows is not None and line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
        elif rows is not None and line and not line.startswith(" "):
            rows = None
    return [table[1:] for table in tables]


def field_mask(description, default=0xFFFFFFFF):
    match = BITS.search(description)
    if not match:
        return default
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) is not None else high
    return ((1 << (high - low + 1)) - 1) << low


def plain(cell):
    return cell.replace("``", "").strip()


def read_spec(path=SPEC):
    """Return the registers, counters and bit fields of the Registers section."""
    text = path.read_text()
    tables = list_tables(text, "Registers")
    registers = {}
    for offset, name, access, reset, description in tables[0]:
        registers[plain(name)] = {
            "offset": plain(offset),
            "access": access,
            "reset": int(reset.replace("_", ""), 0),
            "mask": field_mask(description),
            "description": description,
        }
    status = {int(bit): name for bit, name, _ in tables[1]}
    errors = {int(bit): name for bit, name, _ in tables[2]}
    flush = {bits: (write, read) for bits, write, read in tables[3]}
    counters = {plain(name): int(offset, 16) for offset, name, _ in tables[4]}
    return {"registers": registers, "status": status, "errors": errors, "flush": flush,
            "counters": counters}


def macro_name(field):
    """Header spelling of a field name of the specification."""
    field = re.sub(r"\(.*?\)", "", field).replace("time-out", "timeout")
    words = [word for word in field.upper().split() if word != "ERROR"]
    return "_".join(words)
