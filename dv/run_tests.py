#!/usr/bin/env python3
"""Armadale-PBM test runner."""

from __future__ import annotations

import argparse
import concurrent.futures
import fcntl
import hashlib
import heapq
import itertools
import json
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import tomllib
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
BUILD_ROOT = ROOT / "build" / "tests"
SECONDS_TABLE = DV / "run_seconds.tsv"
MAX_BUILDS = 2
BUILD_TIMEOUT = 1800
TAIL_LINES = 15

COMMON_KEYS = {"name", "kind", "sources", "top", "defines", "parameters", "timeout", "xfail", "xfail_match",
               "seeds"}
KIND_KEYS = {"sv": set(), "cocotb": {"module", "testcase", "env"}, "pytest": {"module"}}
REQUIRED_KEYS = {"name", "kind", "sources", "top", "timeout"}

# Split the generated C++ into files that compile in parallel, and its largest
# functions so that no one file holds up the build. Finer files cost more in
# all: each one parses the whole model header again, as the precompiled header
# is left out for ccache.
SPLIT_FLAGS = ["--output-split", "20000", "--output-split-cfuncs", "10000"]
VERILATOR_FLAGS = ["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique"] + SPLIT_FLAGS
SV_FLAGS = ["--binary", "--timing"] + VERILATOR_FLAGS
COCOTB_FLAGS = ["--timing"] + VERILATOR_FLAGS

# Outcomes of one run
PASS = "PASS"
XPASS = "XPASS"
XFAIL = "XFAIL"
FAIL = "FAIL"
TIMEOUT = "TIMEOUT"
CRASH = "CRASH"
BUILD_ERROR = "BUILD"
CONFIG_ERROR = "CONFIG"

print_lock = threading.Lock()


def say(message: str) -> None:
    with print_lock:
        print(message, flush=True)


class ConfigError(Exception):
    pass


@dataclass
class Test:
    name: str
    kind: str
    top: str
    timeout: float
    directory: Path
    files: list[str]
    incdirs: list[str]
    defines: dict[str, str]
    parameters: dict[str, object]
    xfail: str | None
    xfail_match: str | None
    seeds: list[str | None]
    module: str | None = None
    testcase: list[str] | None = None
    env: dict[str, str] = field(default_factory=dict)

    def build_key(self) -> str:
        description = {
            "flags": SV_FLAGS if self.kind == "sv" else COCOTB_FLAGS,
            "kind": self.kind,
            "top": self.top,
            "files": self.files,
            "incdirs": self.incdirs,
            "defines": self.defines,
            "parameters": self.parameters,
        }
        text = json.dumps(description, sort_keys=True)
        return hashlib.sha256(text.encode()).hexdigest()[:16]


@dataclass
class Result:
    name: str
    seed: str | None
    kind: str
    outcome: str
    seconds: float
    detail: str = ""
    xfail: str | None = None


def seed_number(text: str) -> int:
    """Map a seed name to a positive 31-bit number, the same on every host."""
    value = int.from_bytes(hashlib.sha256(text.encode()).digest()[:4], "big") & 0x7FFFFFFF
    return value or 1


# Source lists


def read_file_list(path: Path, files: list[str], incdirs: list[str], defines: dict[str, str]) -> None:
    if not path.is_file():
        raise ConfigError(f"file list {path.relative_to(ROOT)} not found")
    for raw in path.read_text().splitlines():
        line = raw.split("//", 1)[0].split("#", 1)[0].strip()
        if line:
            add_source(line, files, incdirs, defines)


def add_source(entry: str, files: list[str], incdirs: list[str], defines: dict[str, str]) -> None:
    if entry.startswith("+incdir+"):
        for directory in entry[len("+incdir+"):].split("+"):
            if directory:
                if not (ROOT / directory).is_dir():
                    raise ConfigError(f"include folder {directory} not found")
                incdirs.append(directory)
    elif entry.startswith("+define+"):
        for definition in entry[len("+define+"):].split("+"):
            if definition:
                name, _, value = definition.partition("=")
                defines[name] = value
    elif entry.startswith("+") or entry.startswith("-"):
        raise ConfigError(f"unsupported source entry {entry!r}")
    elif entry.endswith(".f"):
        read_file_list(ROOT / entry, files, incdirs, defines)
    else:
        if not (ROOT / entry).is_file():
            raise ConfigError(f"source {entry} not found")
        if entry not in files:
            files.append(entry)


# Test discovery


def check_type(name: str, key: str, value: object, kinds: tuple[type, ...], what: str) -> None:
    if not isinstance(value, kinds) or isinstance(value, bool) and bool not in kinds:
        raise ConfigError(f"{name}: {key} must be {what}")


def check_string_list(name: str, key: str, value: object) -> None:
    if not isinstance(value, list) or not all(isinstance(item, str) for item in value):
        raise ConfigError(f"{name}: {key} must be a list of strings")


def parse_xfail(name: str, table: dict) -> tuple[str | None, str | None]:
    """A known failure gives its reason and the text that must be in the message that stops the run."""
    xfail = table.get("xfail")
    match = table.get("xfail_match")
    if xfail is None and match is None:
        return None, None
    if xfail is None or match is None:
        raise ConfigError(f"{name}: xfail and xfail_match must be given together")
    check_type(name, "xfail", xfail, (str,), "a string giving the reason")
    check_type(name, "xfail_match", match, (str,), "a string")
    if not xfail.strip() or not match.strip():
        raise ConfigError(f"{name}: xfail and xfail_match must not be empty")
    return xfail, match


def parse_test(table: dict, directory: Path) -> Test:
    name = table.get("name")
    if not isinstance(name, str) or not re.fullmatch(r"[A-Za-z0-9_.-]+", name):
        raise ConfigError("name must be a string of letters, digits, '_', '.' or '-'")
    kind = table.get("kind")
    if kind == "pytest":
        return parse_pytest(name, table, directory)
    missing = REQUIRED_KEYS - table.keys()
    if missing:
        raise ConfigError(f"{name}: missing {', '.join(sorted(missing))}")
    if kind not in KIND_KEYS:
        raise ConfigError(f"{name}: kind must be 'sv', 'cocotb' or 'pytest'")
    unknown = table.keys() - COMMON_KEYS - KIND_KEYS[kind]
    if unknown:
        raise ConfigError(f"{name}: unknown keys {', '.join(sorted(unknown))}")

    check_string_list(name, "sources", table["sources"])
    check_type(name, "top", table["top"], (str,), "a string")
    check_type(name, "timeout", table["timeout"], (int, float), "a number of seconds")
    if table["timeout"] <= 0:
        raise ConfigError(f"{name}: timeout must be positive")
    defines_list = table.get("defines", [])
    check_string_list(name, "defines", defines_list)
    parameters = table.get("parameters", {})
    check_type(name, "parameters", parameters, (dict,), "a table")
    for key, value in parameters.items():
        check_type(name, f"parameter {key}", value, (int, bool, str), "an integer, boolean or string")
    xfail, xfail_match = parse_xfail(name, table)
    seeds = table.get("seeds")
    if seeds is not None:
        check_string_list(name, "seeds", seeds)
        if not seeds or len(set(seeds)) != len(seeds):
            raise ConfigError(f"{name}: seeds must be a non-empty list of distinct names")
        for seed in seeds:
            if not re.fullmatch(r"[A-Za-z0-9_.-]+", seed):
                raise ConfigError(f"{name}: seed name {seed!r} is not a plain word")

    files: list[str] = []
    incdirs: list[str] = []
    defines: dict[str, str] = {}
    for entry in table["sources"]:
        add_source(entry, files, incdirs, defines)
    for definition in defines_list:
        key, _, value = definition.partition("=")
        defines[key] = value
    if not files:
        raise ConfigError(f"{name}: no source files")

    test = Test(
        name=name,
        kind=kind,
        top=table["top"],
        timeout=float(table["timeout"]),
        directory=directory,
        files=files,
        incdirs=incdirs,
        defines=defines,
        parameters=dict(parameters),
        xfail=xfail,
        xfail_match=xfail_match,
        seeds=list(seeds) if seeds else [None],
    )
    if kind == "cocotb":
        module = table.get("module")
        if not isinstance(module, str):
            raise ConfigError(f"{name}: cocotb tests need a module")
        if not (directory / f"{module}.py").is_file():
            raise ConfigError(f"{name}: module {module}.py not found beside tests.toml")
        test.module = module
        if "testcase" in table:
            check_string_list(name, "testcase", table["testcase"])
            test.testcase = list(table["testcase"])
        env = table.get("env", {})
        check_type(name, "env", env, (dict,), "a table")
        test.env = {str(key): str(value) for key, value in env.items()}
    return test


def parse_pytest(name: str, table: dict, directory: Path) -> Test:
    """Python tests of the testbench itself: no HDL build, pytest decides."""
    unknown = table.keys() - {"name", "kind", "module", "timeout", "xfail", "xfail_match"}
    if unknown:
        raise ConfigError(f"{name}: unknown keys {', '.join(sorted(unknown))}")
    module = table.get("module")
    if not isinstance(module, str) or not (directory / f"{module}.py").is_file():
        raise ConfigError(f"{name}: pytest tests need a module beside tests.toml")
    check_type(name, "timeout", table.get("timeout"), (int, float), "a number of seconds")
    xfail, xfail_match = parse_xfail(name, table)
    return Test(name=name, kind="pytest", top="", timeout=float(table["timeout"]), directory=directory,
                files=[], incdirs=[], defines={}, parameters={}, xfail=xfail, xfail_match=xfail_match,
                seeds=[None], module=module)


def discover() -> tuple[list[Test], list[Result]]:
    tests: list[Test] = []
    errors: list[Result] = []
    names: set[str] = set()
    for path in sorted(DV.rglob("tests.toml")):
        where = path.relative_to(ROOT)
        try:
            with path.open("rb") as handle:
                document = tomllib.load(handle)
        except (OSError, tomllib.TOMLDecodeError) as error:
            errors.append(Result(str(where), None, "-", CONFIG_ERROR, 0.0, str(error)))
            continue
        tables = document.get("test", [])
        if set(document.keys()) - {"test"} or not isinstance(tables, list):
            errors.append(Result(str(where), None, "-", CONFIG_ERROR, 0.0, "only [[test]] tables are allowed"))
            continue
        for index, table in enumerate(tables):
            try:
                test = parse_test(table, path.parent)
                if test.name in names:
                    raise ConfigError(f"{test.name}: name used twice")
            except ConfigError as error:
                label = table.get("name") if isinstance(table.get("name"), str) else f"{where}[{index}]"
                errors.append(Result(label, None, str(table.get("kind", "-")), CONFIG_ERROR, 0.0, f"{where}: {error}"))
                continue
            names.add(test.name)
            tests.append(test)
    return tests, errors


# Processes


def run_logged(command: list[str], cwd: Path, log: Path, timeout: float, env: dict[str, str] | None = None) -> int | None:
    """Run a command into a log file; return its exit code, or None on a time-out."""
    with log.open("w") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(
            command,
            cwd=cwd,
            env=env,
            stdin=subprocess.DEVNULL,
            stdout=handle,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def log_tail(log: Path) -> str:
    try:
        lines = log.read_text(errors="replace").splitlines()
    except OSError:
        return ""
    return "\n".join("    " + line for line in lines[-TAIL_LINES:])


class FileLock:
    """Hold an exclusive lock so that two runners never share a folder at once."""

    def __init__(self, path: Path):
        self.path = path

    def __enter__(self) -> FileLock:
        self.path.parent.mkdir(parents=True, exist_ok=True)
        self.handle = self.path.open("w")
        fcntl.flock(self.handle, fcntl.LOCK_EX)
        return self

    def __exit__(self, *exc: object) -> None:
        fcntl.flock(self.handle, fcntl.LOCK_UN)
        self.handle.close()


class Slots:
    """Grant at most count slots at once, the heaviest waiter first.

    When PBM_RUN_SLOTS names a folder, a slot is also one of the lock files
    there, one per core, so that every runner of a CI job draws from one pool.
    """

    def __init__(self, count: int):
        self.count = count
        self.held = 0
        self.condition = threading.Condition()
        self.waiting: list[tuple[float, int]] = []
        self.order = itertools.count()
        folder = os.environ.get("PBM_RUN_SLOTS")
        self.files: list[Path] = []
        self.open: dict[Path, object] = {}
        if folder:
            Path(folder).mkdir(parents=True, exist_ok=True)
            self.files = [Path(folder) / f"{index}.lock" for index in range(os.cpu_count() or 1)]

    def _take(self) -> Path | None:
        if self.held >= self.count:
            return None
        if not self.files:
            self.held += 1
            return ROOT
        for path in self.files:
            if path in self.open:
                continue
            handle = path.open("w")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                handle.close()
                continue
            self.open[path] = handle
            self.held += 1
            return path
        return None

    def acquire(self, weight: float) -> Path:
        with self.condition:
            ticket = (-weight, next(self.order))
            heapq.heappush(self.waiting, ticket)
            while True:
                if self.waiting[0] == ticket:
                    slot = self._take()
                    if slot is not None:
                        heapq.heappop(self.waiting)
                        self.condition.notify_all()
                        return slot
                # Other runners free their lock files unseen, so look again now and then
                self.condition.wait(timeout=random.uniform(0.5, 1.5) if self.files else None)

    def release(self, slot: Path) -> None:
        with self.condition:
            handle = self.open.pop(slot, None)
            if handle is not None:
                fcntl.flock(handle, fcntl.LOCK_UN)
                handle.close()
            self.held -= 1

            # A shared slot goes to whichever runner looks first, so that a
            # runner with many runs waiting does not keep it from the others
            if not self.files:
                self.condition.notify_all()


# Builds


def parameter_text(value: object) -> str:
    if isinstance(value, bool):
        return "1" if value else "0"
    if isinstance(value, int):
        return str(value)
    return '"' + str(value) + '"'


@dataclass
class BuildState:
    lock: threading.Lock = field(default_factory=threading.Lock)
    done: bool = False
    ok: bool = False
    detail: str = ""


class Builds:
    def __init__(self, build_jobs: int, build_timeout: float, slots: Slots | None = None):
        self.build_jobs = build_jobs
        self.build_timeout = build_timeout
        self.lock = threading.Lock()
        self.states: dict[str, BuildState] = {}
        self.slots = Slots(MAX_BUILDS)
        self.run_slots = slots or Slots(MAX_BUILDS)

    def get(self, test: Test, weight: float = 0.0) -> tuple[bool, str, Path]:
        """Build the test's design once per runner; the heaviest waiting build goes first."""
        key = test.build_key()
        directory = BUILD_ROOT / key
        with self.lock:
            state = self.states.setdefault(key, BuildState())
        with state.lock:
            if not state.done:
                # Wait for another runner's build of this design before taking a slot
                with FileLock(directory / ".lock"):
                    build_slot = self.slots.acquire(weight)
                    run_slot = self.run_slots.acquire(float("inf"))
                    try:
                        say(f"build  {key} {test.kind} {test.top} (for {test.name})")
                        start = time.monotonic()
                        state.ok, state.detail = self.build(test, directory)
                        result = "done" if state.ok else "FAILED"
                        say(f"build  {key} {result} {time.monotonic() - start:.1f}s")
                    finally:
                        self.run_slots.release(run_slot)
                        self.slots.release(build_slot)
                state.done = True
        return state.ok, state.detail, directory

    def build(self, test: Test, directory: Path) -> tuple[bool, str]:
        directory.mkdir(parents=True, exist_ok=True)
        (directory / "config.json").write_text(
            json.dumps(
                {
                    "kind": test.kind,
                    "top": test.top,
                    "files": test.files,
                    "incdirs": test.incdirs,
                    "defines": test.defines,
                    "parameters": test.parameters,
                },
                indent=2,
                sort_keys=True,
            )
        )
        log = directory / "build.log"
        if test.kind == "sv":
            command = ["verilator"] + SV_FLAGS
            command += ["--top-module", test.top, "-Mdir", str(directory / "obj"), "-o", "sim"]
            command += ["--build-jobs", str(self.build_jobs)]
            command += [f"+incdir+{ROOT / path}" for path in test.incdirs]
            command += [f"-D{name}={value}" if value else f"-D{name}" for name, value in test.defines.items()]
            command += [f"-G{name}={parameter_text(value)}" for name, value in test.parameters.items()]
            command += [str(ROOT / path) for path in test.files]
        else:
            spec = {
                "step": "build",
                "top": test.top,
                "files": [str(ROOT / path) for path in test.files],
                "incdirs": [str(ROOT / path) for path in test.incdirs],
                "defines": test.defines,
                "parameters": {name: parameter_text(value) for name, value in test.parameters.items()},
                "build_dir": str(directory / "cocotb"),
                "build_jobs": self.build_jobs,
            }
            spec_file = directory / "cocotb_build.json"
            spec_file.write_text(json.dumps(spec, indent=2))
            command = [sys.executable, str(Path(__file__).resolve()), "--cocotb-step", str(spec_file)]
        try:
            status = run_logged(command, directory, log, self.build_timeout)
        except OSError as error:
            return False, f"cannot start {command[0]}: {error}"
        if status is None:
            return False, f"build timed out after {self.build_timeout:.0f}s, log {log.relative_to(ROOT)}"
        if status != 0:
            return False, f"build failed (exit {status}), log {log.relative_to(ROOT)}\n{log_tail(log)}"
        return True, ""


def share_objects() -> bool:
    """Let every build, the mutants' included, compile through one ccache."""
    if not shutil.which("ccache"):
        return False
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")

    # Compile without Verilator's precompiled header. GCC writes it
    # differently on every build, so ccache would miss on every file
    # that includes it.
    if "VK_PCH_I_FAST=" not in os.environ.get("MAKEFLAGS", ""):
        os.environ["MAKEFLAGS"] = (os.environ.get("MAKEFLAGS", "") + " VK_PCH_I_FAST= VK_PCH_I_SLOW=").strip()
    return True


# Runs

# Verilator prints a failed assertion with the simulation time ahead of %Error
HDL_ERROR = re.compile(r"(\[[^]]*\] )?%Error")


def sv_verdict(log: Path, status: int) -> tuple[bool, str]:
    lines = log.read_text(errors="replace").splitlines()[1:]
    for line in lines:
        if HDL_ERROR.match(line) or "FAIL" in line:
            return False, line.strip()
    if status != 0:
        return False, f"exit code {status}"
    if not any("PASS" in line for line in lines):
        return False, "no PASS line printed"
    return True, ""


def read_results(results: Path) -> tuple[list[str], list[str]]:
    """Return the testcases that ran in a JUnit results file, and each failure with its message."""
    ran: list[str] = []
    failed: list[str] = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        if case.find("skipped") is not None:
            continue
        ran.append(case.get("name", "?"))
        for problem in case.findall("failure") + case.findall("error"):
            failed.append(f"failed: {case.get('name', '?')}: {problem.get('message', '')}")
    return ran, failed


def pytest_verdict(log: Path, results: Path, status: int) -> tuple[bool, str]:
    text = log.read_text(errors="replace")
    if status == 0 and re.search(r"\b[1-9][0-9]* passed\b", text):
        return True, ""
    try:
        failed = read_results(results)[1]
    except (OSError, ElementTree.ParseError):
        failed = []
    return False, "\n".join(failed) or f"pytest exit code {status}"


def cocotb_verdict(log: Path, results: Path, status: int, testcase: list[str] | None) -> tuple[bool, str]:
    for line in log.read_text(errors="replace").splitlines():
        if HDL_ERROR.match(line):
            return False, line.strip()
    if not results.is_file():
        return False, f"no results file (exit {status})"
    try:
        ran, failed = read_results(results)
    except ElementTree.ParseError as error:
        return False, f"unreadable results file: {error}"
    if failed:
        return False, "\n".join(failed)
    if status != 0:
        return False, f"simulator exit code {status}"
    if not ran:
        return False, "no testcase ran"
    if testcase:
        absent = [name for name in testcase if not any(case.endswith(name) for case in ran)]
        if absent:
            return False, "did not run: " + ", ".join(absent)
    return True, ""


def run_once(test: Test, seed: str | None, builds: Builds, slots: Slots, weight: float) -> Result:
    label = f"{test.name} {seed}" if seed else test.name
    start = time.monotonic()
    stop = ""

    try:
        ok, detail, build_dir = (True, "", ROOT) if test.kind == "pytest" else builds.get(test, weight)
        if not ok:
            outcome, message = BUILD_ERROR, detail
        else:
            slot = slots.acquire(weight)
            try:
                say(f"start  {label}")
                start = time.monotonic()
                outcome, message, stop = execute(test, seed, build_dir)
            finally:
                slots.release(slot)
    except Exception as error:  # a runner fault fails the run instead of stopping the others
        outcome, message = CRASH, f"runner error: {error!r}"
    seconds = time.monotonic() - start

    # Accept a known failure only if its own message stopped the run
    if test.xfail and outcome == PASS:
        outcome = XPASS
    elif test.xfail and outcome == FAIL and test.xfail_match in stop:
        outcome = XFAIL
    elif test.xfail:
        message = f"not the known failure ({test.xfail_match!r}): {message}"
    say(f"end    {label} {outcome} {seconds:.1f}s" + (f": {message.splitlines()[0]}" if message else ""))
    if outcome not in (PASS, XPASS, XFAIL) and "\n" in message:
        say(message.split("\n", 1)[1])
    return Result(test.name, seed, test.kind, outcome, seconds, message, test.xfail)


def execute(test: Test, seed: str | None, build_dir: Path) -> tuple[str, str, str]:
    """Run once; return the outcome, a note with the log, and the message that stopped a failed run."""
    number = seed_number(seed if seed else test.name)
    run_dir = BUILD_ROOT / "runs" / test.name / (seed or "default")
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{number}"]
    env = dict(os.environ)
    if seed:
        plusargs.append(f"+seed_name={seed}")
        env["PBM_SEED_NAME"] = seed
    log = run_dir / "run.log"
    results = run_dir / "results.xml"

    with FileLock(run_dir.parent / f".{run_dir.name}.lock"):
        run_dir.mkdir(parents=True, exist_ok=True)
        results.unlink(missing_ok=True)
        if test.kind == "sv":
            command = [str(build_dir / "obj" / "sim")] + plusargs
        elif test.kind == "pytest":
            command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", f"--junitxml={results}",
                       str(test.directory / f"{test.module}.py")]
        else:
            spec = {
                "step": "test",
                "top": test.top,
                "module": test.module,
                "testcase": test.testcase,
                "seed": number,
                "plusargs": plusargs,
                "env": {**test.env, **({"PBM_SEED_NAME": seed} if seed else {})},
                "build_dir": str(build_dir / "cocotb"),
                "test_dir": str(run_dir),
                "results": str(results),
                "python_path": [str(test.directory), str(DV)],
            }
            spec_file = run_dir / "cocotb_test.json"
            spec_file.write_text(json.dumps(spec, indent=2))
            command = [sys.executable, str(Path(__file__).resolve()), "--cocotb-step", str(spec_file)]
        try:
            status = run_logged(command, run_dir, log, test.timeout, env)
        except OSError as error:
            return CRASH, f"cannot start the simulation: {error}", ""
        where = f"log {log.relative_to(ROOT)}"
        if status is None:
            return TIMEOUT, f"timed out after {test.timeout:.0f}s, {where}", ""
        if test.kind == "sv":
            passed, reason = sv_verdict(log, status)
        elif test.kind == "pytest":
            passed, reason = pytest_verdict(log, results, status)
        else:
            passed, reason = cocotb_verdict(log, results, status, test.testcase)
        if passed:
            return PASS, "", ""
        outcome = CRASH if status < 0 else FAIL
        return outcome, f"{reason.splitlines()[0]}, {where}\n{log_tail(log)}", reason


# cocotb steps, run in a child process so that a crash or time-out is contained


def cocotb_step(spec_file: Path) -> int:
    spec = json.loads(spec_file.read_text())
    import cocotb_tools.runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = spec.get("build_jobs", 2)
    runner = cocotb_runner.get_runner("verilator")
    if spec["step"] == "build":
        runner.build(
            sources=spec["files"],
            includes=spec["incdirs"],
            defines=spec["defines"],
            parameters=spec["parameters"],
            build_args=COCOTB_FLAGS,
            hdl_toplevel=spec["top"],
            build_dir=spec["build_dir"],
        )
        return 0
    for path in reversed(spec["python_path"]):
        sys.path.insert(0, path)
    runner.test(
        test_module=spec["module"],
        hdl_toplevel=spec["top"],
        hdl_toplevel_lang="verilog",
        testcase=spec["testcase"],
        seed=spec["seed"],
        plusargs=spec["plusargs"],
        extra_env=spec["env"],
        build_dir=spec["build_dir"],
        test_dir=spec["test_dir"],
        results_xml=spec["results"],
    )
    return 0


# Order


def run_label(name: str, seed: str | None) -> str:
    return f"{name} {seed or '-'}"


def read_seconds(path: Path) -> dict[str, float]:
    """Seconds of each run from a table written by write_seconds."""
    seconds: dict[str, float] = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, seed, value = line.split("\t")
                seconds[run_label(name, None if seed == "-" else seed)] = float(value)
    return seconds


def write_seconds(results: list[Result], path: Path) -> None:
    """Merge the seconds of this runner's runs into the table at path."""
    seconds = read_seconds(path)
    for result in results:
        if result.outcome not in (BUILD_ERROR, CONFIG_ERROR):
            seconds[run_label(result.name, result.seed)] = result.seconds
    lines = ["# Seconds each run took, written by dv/run_tests.py to build/tests/run_seconds.tsv.",
             f"# A copy at {SECONDS_TABLE.relative_to(ROOT)} sets the order in which the runs start,",
             "# the most seconds first, and a run missing there is placed by its time-out."]
    for label, value in sorted(seconds.items()):
        name, seed = label.split(" ")
        lines.append(f"{name}\t{seed}\t{value:.0f}")
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(lines) + "\n")


# Report


def report(results: list[Result]) -> int:
    results = sorted(results, key=lambda result: (result.name, result.seed or ""))
    name_width = max([len("test")] + [len(result.name) for result in results])
    seed_width = max([len("seed")] + [len(result.seed or "-") for result in results])
    print()
    print(f"{'test':<{name_width}}  {'seed':<{seed_width}}  {'kind':<6}  {'result':<7}  {'seconds':>8}  note")
    for result in results:
        note = result.detail.splitlines()[0] if result.detail else ""
        if result.xfail:
            note = f"xfail: {result.xfail}" + (f"; {note}" if note else "")
        print(
            f"{result.name:<{name_width}}  {result.seed or '-':<{seed_width}}  {result.kind:<6}  "
            f"{result.outcome:<7}  {result.seconds:>8.1f}  {note}"
        )

    passed = [result for result in results if result.outcome == PASS]
    known = [result for result in results if result.outcome == XFAIL]
    failed = [result for result in results if result.outcome not in (PASS, XFAIL)]
    unexpected = [result for result in results if result.outcome == XPASS]

    def names(group: list[Result]) -> str:
        return ", ".join(f"{result.name}" + (f" ({result.seed})" if result.seed else "") for result in group)

    print()
    if failed:
        print(f"failures: {names(failed)}")
    if unexpected:
        print(f"unexpected passes: {len(unexpected)}: {names(unexpected)}")
    print(f"known failures: {len(known)}" + (f": {names(known)}" if known else ""))
    if not results:
        print("no test ran")
    print(f"summary: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed or not results else 0


def main() -> int:
    parser = argparse.ArgumentParser(description="Build and run every test listed in dv/**/tests.toml.")
    parser.add_argument("--filter", metavar="REGEX", help="run only tests whose name matches REGEX")
    parser.add_argument("-j", type=int, default=os.cpu_count() or 1, metavar="N", help="runs at once")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--build-timeout", type=float, default=BUILD_TIMEOUT, metavar="SECONDS")
    parser.add_argument("--cocotb-step", type=Path, help=argparse.SUPPRESS)
    args = parser.parse_args()

    if args.cocotb_step:
        return cocotb_step(args.cocotb_step)

    tests, errors = discover()
    if args.filter:
        pattern = re.compile(args.filter)
        tests = [test for test in tests if pattern.search(test.name)]
        errors = [error for error in errors if pattern.search(error.name)]

    if args.list:
        for test in tests:
            seeds = ",".join(seed for seed in test.seeds if seed) or "-"
            xfail = f"  xfail: {test.xfail} (stopped by {test.xfail_match!r})" if test.xfail else ""
            print(f"{test.name}  {test.kind}  {test.top}  seeds {seeds}{xfail}")
        for error in errors:
            print(f"{error.name}  CONFIG ERROR  {error.detail}")
        return 1 if errors else 0

    for error in errors:
        say(f"config {error.name}: {error.detail}")

    jobs = max(1, args.j)
    cores = os.cpu_count() or 1
    slots = Slots(jobs)
    builds = Builds(build_jobs=max(1, cores // MAX_BUILDS), build_timeout=args.build_timeout, slots=slots)
    share_objects()

    # Start the longest runs first, by measured seconds or else by time-out
    measured = read_seconds(SECONDS_TABLE)
    runs = [(test, seed, measured.get(run_label(test.name, seed), test.timeout))
            for test in tests for seed in test.seeds]
    runs.sort(key=lambda run: -run[2])
    shared = f", slots shared through {os.environ['PBM_RUN_SLOTS']}" if slots.files else ""
    say(f"running {len(runs)} runs of {len(tests)} tests, {jobs} at once{shared}")

    start = time.monotonic()
    results: list[Result] = list(errors)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(runs))) as pool:
        futures = [pool.submit(run_once, test, seed, builds, slots, weight) for test, seed, weight in runs]
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())
    write_seconds(results, BUILD_ROOT / SECONDS_TABLE.name)
    status = report(results)
    print(f"wall time: {time.monotonic() - start:.0f}s")
    return status


if __name__ == "__main__":
    sys.exit(main())
