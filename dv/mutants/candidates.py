#!/usr/bin/env python3
"""List mutable RTL lines, or apply one operator to one line."""

import csv
import re
import sys

CONTROL = re.compile(
    r"valid|ready|state|count|credit|grant|busy|full|empty|pointer|head|tail|last|"
    r"pending|active|stall|advance|quiet|idle|flush|hold|clear|enable|_en\b|pick|claim")
SKIP = re.compile(
    r"^\s*(//|`|input\b|output\b|logic\b|typedef\b|localparam\b|parameter\b|import\b|module\b|"
    r"end|begin|case|default|\)|\.|[A-Za-z_][A-Za-z_0-9]*\s*:\s*assert|[A-Za-z_]+\s+u_)")

ASSERTIONS = re.compile(r"^\s*// Assertions\s*$")


def load_operators(path):
    operators = []
    for line in open(path):
        if line.startswith("#") or not line.strip():
            continue
        name, pattern, replacement = (line.rstrip("\n").split("\t") + [""])[:3]
        operators.append((name, re.compile(pattern), replacement))
    return operators


def code_part(line):
    return line.split("//", 1)[0]


def drawn_lines(table):
    """Lines that a row of the table already mutates where it now stands."""
    taken = set()
    for row in csv.DictReader(open(table), delimiter="\t"):
        try:
            lines = open(row["file"]).read().split("\n")
        except FileNotFoundError:
            continue
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1] == row["old"]:
            taken.add((row["file"], number))
    return taken


def main():
    if sys.argv[1] == "--apply":
        operators = {name: (pattern, replacement) for name, pattern, replacement in load_operators(sys.argv[2])}
        path, number, name = sys.argv[3], int(sys.argv[4]), sys.argv[5]
        line = open(path).read().split("\n")[number - 1]
        pattern, replacement = operators[name]
        code = code_part(line)
        mutated = pattern.sub(replacement, code, count=1) + line[len(code):]
        print(f"{line}\t{mutated}")
        return
    arguments = sys.argv[1:]
    taken = set()
    if arguments[0] == "--skip":
        taken = drawn_lines(arguments[1])
        arguments = arguments[2:]
    operators = load_operators(arguments[0])
    for path in arguments[1:]:
        # Skip simulation-only checkers, and the assertion section that ends every module, whose
        # helper signals feed assertions only
        if path.endswith("_checker.sv"):
            continue
        in_assertion = False
        for number, line in enumerate(open(path), start=1):
            if ASSERTIONS.match(line):
                break
            code = code_part(line)
            if "PBM_ASSERT" in code or "PBM_COVER" in code or "assert property" in code:
                in_assertion = not code.rstrip().endswith(";") and not code.rstrip().endswith(")")
                continue
            if in_assertion:
                in_assertion = not code.rstrip().endswith(";")
                continue
            if SKIP.match(code) or not code.strip() or (path, number) in taken:
                continue
            usable = [name for name, pattern, _ in operators if pattern.search(code)]
            if not usable:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            print(f"{kind}\t{path}\t{number}\t{','.join(usable)}")


if __name__ == "__main__":
    main()
