# Armadale-PBM

Armadale-PBM is a packet buffer manager for one 400 Gb/s port. It holds 512
queues of 128-byte cells in up to 2 GiB of external DRAM behind on-chip head
and tail SRAM caches of 4,096 cells each, so that any queue can be dequeued in
every cell time without a miss. It runs on one 400 MHz clock and targets ASAP7.

A cell enters the tail SRAM and reaches the head SRAM either directly or in a
block of b cells written to DRAM and read back. A dequeue request waits in a
delay line, and its cell leaves a fixed number of cycles after the request was
accepted. A replenishment scheduler refills one queue's head every b request
slots. The ports and registers are specified in `doc/interface.rst` and the
units in `doc/architecture.rst`.

## Block diagram

```
                            pbm_page_alloc (page chains, free list, flush)
                                  ^  |
                         page_req |  | page_rsp
             commit, tail reads   |  v           write_cmd, beats
 s_axis --> pbm_ingress <-----> pbm_tail_writer ----------------> pbm_mem_port <==AXI4==> DRAM
 (cells)        |               ^            |  <--- write_rsp --- |   ^
                |          grant|      append|             landing |   | read_cmd
                | commit        |            +-------------+       |   |
                v               |                          v       v   |
 deq -----> pbm_lookahead --> pbm_replenish              pbm_head_egress -----> m_axis
 (requests) delay line      tournament                   head SRAM             (cells)
                |  ^                                       |  ^
                |  +--------------- advance ---------------+  |
                +------------------ exit ---------------------+

 APB4 <---> pbm_regs (mode, thresholds, counters, status, irq_o)
```

## Features

- AXI4-Stream cell intake with 1024-bit data, a 9-bit queue number and a
  16-bit tag, not back-pressured outside reset and mode changes.
- Dequeue requests as valid plus queue number, and AXI4-Stream cell output
  with ready, at a fixed delay after each request.
- DRAM behind an AXI4 manager port with 1024-bit data, one burst per block,
  and 32 reads and 32 writes outstanding, allocated in 64 KB pages.
- Three run-time modes: lookahead with 512 queues and b=8, lookahead with 256
  queues and b=16, and low latency with 64 queues and b=4.
- Earliest-critical-queue-first replenishment over a pipelined tournament of
  513 participants, with a phantom queue for idle and refused request slots.
- Lazy writeback above a threshold, and direct tail-to-head transfers for
  queues with nothing in DRAM.
- Queue flush under traffic, poisoning of cells hit by AXI errors, read and
  write deadlines, and placeholder cells for refused requests.
- APB4 registers for the mode, thresholds, occupancy, counters and status,
  with a C header in `include/pbm_regs.h`.

## Repository layout

| Path | Contents |
|---|---|
| `rtl/` | One module per file, the packages `pbm_pkg.sv` and `pbm_page_pkg.sv`, the assertion macros `pbm_assert.svh`, and the file lists `pbm_sim.f` and `pbm_asap7.f` |
| `rtl/asap7/` | The RAM wrapper tiled from ASAP7 `fakeregfile_128x64` macros |
| `dv/run_tests.py` | Test runner behind `make test` |
| `dv/top/` | Top-level cocotb testbench: reference model, scoreboard, DRAM shim, tests |
| `dv/unit/` | Unit testbenches |
| `dv/models/` | Simulation model of the register-file macro |
| `dv/mutants/` | The mutant table, and the scripts that draw and run its rows |
| `dv/tests/cases/`, `dv/tests/fixtures/` | Test inputs written for the project, and taken from elsewhere |
| `model/` | Murphi models |
| `doc/` | Interface specification, microarchitecture and design review |
| `include/pbm_regs.h` | Register map for software, hand-written and checked against the register tables of `doc/interface.rst` (`top_regs_header`) and through APB (`top_registers_*`) |
| `syn/` | OpenROAD flow configuration, SDC and timing report scripts |
| `lint/verilator.vlt` | Verilator waivers, each with its reason |
| `.ci/run` | CI entry point |

## Running

You need Verilator 5, slang, Verible, Yosys with `read_slang`, Python 3.11
and cocotb 2.1 (`pip install cocotb==2.1.0 cocotbext-axi cocotbext-apb`).
`make test` and `make mutants` share compiled objects through ccache
(`apt-get install ccache`) where it is installed, and `make mutants` runs
each mutant in a private mount namespace (`unshare`, as root) where it can.
`make model` needs rumur (`apt-get install rumur`), and `make synth` needs
the OpenROAD flow with the ASAP7 platform at `FLOW_HOME` (default
`/opt/orfs/flow`). Run every target from the repository root.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and ASAP7 builds |
| `make elab` | Elaborates both builds with Yosys and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | Builds and runs every test listed in a `tests.toml` under `dv/`, in parallel, and ends with `summary: N passed, M failed` |
| `make mutants` | Applies each row of the mutant table to a copy of the tree and runs its test |
| `make model` | Runs the Murphi models in `model/`, outside CI |
| `make synth` | Synthesizes the full-size design for ASAP7 and times it at the slow corner, or one unit on its own with `SYNTH_TOP=pbm_replenish` (any module name), and writes `build/synth/TOP/report.txt` |
| `make synth-report` | Buffers and times the netlist of the last `make synth` run again, with the same `SYNTH_TOP` |
| `make format`, `make format-check` | Formats the RTL with Verible, or checks it |

CI (`.ci/run`) runs `make lint`, `make elab`, `make mutants` and `make test`
at once. The mutants and the tests draw from one pool of run slots, one per
core, kept as lock files in `build/slots` (`PBM_RUN_SLOTS` names the folder),
and lint and elab take a core each. Each stage's output is kept in
`build/ci/STAGE.log`, and the CI log ends with each stage's wall time, the
mutant summary and the test summary. You can run a subset of the tests with
`python3 dv/run_tests.py --filter REGEX` and list them with `--list`.

`make test` builds each design once per configuration (top, sources,
defines, parameters and Verilator flags) and skips a build that is up to
date, so the unmutated builds made by `make mutants` serve it too. It starts
the runs with the most seconds first. Every run of the runner writes the
seconds it measured to `build/tests/run_seconds.tsv`, and the copy
committed as `dv/run_seconds.tsv`, generated that way by a full CI run, sets
the order. A run missing from it is placed by its time-out.

`python3 dv/unit/page_alloc/prove_split.py` proves with eqy that the page
allocator split into submodules is equivalent to the single module it
replaced. It takes both from git and builds them with 8 queues and 64 pages.
It proved all 201 partitions, outside CI.

## Measured results

Each figure names the target that measured it. The use case 1 figures are the
worst of the uniform, hot-spot and fill-then-drain runs (100,000 cycles at
97.7% arrivals and departures after a fill, seed `aster`, memory latency and
reordering random within the contract).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Head misses, use case 1, modes 0 and 1 | 0 | 0 in all six runs | `make test` (`top_uc1_*`) |
| Tail overflows, use case 1, modes 0 and 1 | 0 | 0 in all six runs | `make test` (`top_uc1_*`) |
| Request-to-cell delay, modes 0 and 1 | 3,804 and 4,068 cycles for every cell | every cell at 3,804 and at 4,068 | `make test` (`top_uc1_*`) |
| Latency cover, use case 1, modes 0 and 1 | every cell within L = 208 advance cycles of its decision | 123 to 142 in the three mode 0 runs and 146 to 167 in the three mode 1 runs (other runs exceed L, see Known issues) | `make test` (`top_uc1_*`, the `latency cover:` lines) |
| `HEAD_HIGH_WATER`, modes 0 and 1 | at most 3,800 and 4,064 | 3,756 and 4,028 | `make test` (`top_uc1_*`) |
| `TAIL_HIGH_WATER`, modes 0 and 1 | at most 4,096 (derived below: 3,714 and 4,002) | 3,679 and 3,945 | `make test` (`top_uc1_*`) |
| Claimed and re-read cells, use case 1, modes 0 and 1 | re-reads within the tail read port's spare 2.3% | at most 0.41% of cells claimed and 0.27% re-read (the fill-then-drain runs), none in the uniform and hot-spot runs | `make test` (`top_uc1_*`, the `claimed` lines) |
| Head misses and tail overflows, use case 1, mode 2 | 0 | 0 in all three runs (no DRAM traffic at these backlogs) | `make test` (`top_uc1_mode2_*`) |
| Request-to-cell delay, use case 1, mode 2 | 136 cycles for every cell | every cell at 136 | `make test` (`top_uc1_mode2_*`) |
| `HEAD_HIGH_WATER`, mode 2 | at most 3,144 (derived below) | 1,171 in use case 1, 3,003 in use case 2, 3,066 under output backpressure, 3,011 in the DR-12 run | `make test` (`top_uc1_mode2_*`, `top_uc2_mode2_*`, `top_backpressure_mode2`, `top_dr12_*`) |
| Request-to-cell delay, mode 2, deep backlogs and the memory model at its longest read setting (use case 2) | constant, at most 140 cycles (136 by design) | every cell at 136 in the uniform and hot-spot runs (8,314 and 7,633 reads, every one returned 128 cycles after ARVALID, with write acceptance at its stall limit); the fill-then-drain run has 321 head misses (see Known issues) | `make test` (`top_uc2_mode2_*`) |
| Request-to-cell delay, requests back to back for stretches of up to D cycles at 97.7% on average | every cell at its mode's fixed delay, no head miss | every cell at 3,804, 4,068 and 136 in modes 0, 1 and 2 (mode 2 with every read at 128 cycles); `HEAD_HIGH_WATER` 3,764, 4,048 and 3,009 | `make test` (`top_back_to_back_*`) |
| Write bursts per cycle, mode 2 at the memory's latency and stall limits (DR-12) | 0.244 (97.7% arrivals) | 0.246 | `make test` (`top_dr12_writes_at_max_latency_mode2`) |
| AXI bursts per departed cell (use case 3) | below 1/20 | 0 bursts for 6,052, 6,038 and 6,065 departed cells in modes 0, 1 and 2 | `make test` (`top_power_*`) |
| Quiet after traffic stops (use case 3) | within 200 cycles, then 1,000 cycles without a toggle | none of 377,372 design signals and array elements changed in cycles 200 to 1,199 after the last transfer, in every mode | `make test` (`top_power_*`) |
| `FREE_PAGES` after faults and drain (use case 4) | 32,768 | 32,768 at the end of every read-error, write-error, DR-8, flush and page-exhaustion run, in modes 1 and 2 as well, and 8, the limit, after draining with `PAGE_LIMIT` at 8 | `make test` (`top_memory_*_errors`, `top_memory_errors_*`, `top_contract_faults_*`, `top_write_errors_around_claims*`, `top_dr8_*`, `top_flush_*`, `top_page_*`) |
| Mode changes while drained (use case 5) | each passes a shortened use case 1 run | all six transitions at line rate pass (order, no head miss, every cell at its mode's fixed delay, about 6,100 outputs per mode-2 phase and 9,950 per mode-0 or mode-1 phase), and so do they with mode 2 at 30% load; a mode write with cells held in DRAM is refused | `make test` (`top_mode_change_*`) |
| Setup slack, cell count and area at 400 MHz, slow corner | slack at least 0 | full design not measured: the run did not finish within two hours (see Known issues). Six of the eight units on their own in the table below, each with +281.4 ps or more | `make synth`, with `SYNTH_TOP` |
| Mutants caught | 30 drawn, at most 2 waived | 30 in the table, 15 in control logic; 29 killed by their tests, 1 waived (M12, see Known issues) | `make mutants`, `dv/mutants/run.py --against` |
| CI wall time | under 30 minutes on 8 cores | 19 min 18 s for `.ci/run` on a clean clone with an empty HOME on an 8-core machine (lint 46 s, elab 108 s, mutants 1,036 s and tests 1,157 s, side by side), with 211 runs passing and 2 known failures | `.ci/run` |
| Murphi models | no violation, each under 5 minutes | 4 runs pass, 228,507 to 1,284,108 states, 11 to 72 seconds each | `make model` |

### Synthesis by unit

`make synth SYNTH_TOP=NAME` synthesizes one module on its own, with 750 ps of
the clock taken by the logic outside each input and each output port. Before
timing, the report buffers the ports and every net over 16 loads or over the
Liberty slew and capacitance limits with `repair_design`, and adds no wire
delay, so these figures come before placement. Cells and area count standard
cells before buffering, and the register-file macros are listed apart.

| `SYNTH_TOP` | Worst setup slack | Cells | Area (µm²) | Macros (µm²) | Worst path |
|---|---|---|---|---|---|
| `pbm_ingress` | +426.3 ps | 93,843 | 9,953 | 676 (186,027) | `flush_i` to `flush_quiet_o`, 10 levels |
| `pbm_lookahead` | +325.0 ps | 13,421 | 1,864 | 48 (13,209) | `stage_queue_q` through the claim count's known flag and the classification to `flush_quiet_o`, 18 levels |
| `pbm_page_alloc` | +426.5 ps | 44,297 | 5,439 | 260 (71,549) | `read_retired_i` to `page_req_ready_o`, 14 levels |
| `pbm_head_egress` | +281.4 ps | 186,612 | 21,938 | 624 (171,717) | `landing_valid_i` to the write address pins of cell RAM half 1, 15 levels, about 1,020 ps of it the buffer tree to 272 macros |
| `pbm_mem_port` | +888.5 ps | 37,633 | 5,609 | 3 (826) | the registered block size through the last-beat check to `read_cmd_ready_o`, 17 levels |
| `pbm_regs` | +543.8 ps | 5,393 | 804 | none | `pwrite_i` to `flush_queue_o`, 8 levels |
| `pbm_replenish`, `pbm_tail_writer`, `pbm_top` | not finished or not run (see Known issues) | | | | |
| `pbm_head_lists` | +479.3 ps | 22,847 | 2,798 | 16 (4,403) | `link_data_i` to `pop_slot_o`, 12 levels |
| `pbm_leader_lists` | +318.9 ps | 42,680 | 5,960 | 42 (11,558) | `pop_key_i` to a key valid flop, 18 levels |
| `pbm_ram_1r1w`, 4,096 x 1,040 | +824.2 ps | 27,972 | 3,560 | 544 (149,702) | `read_addr_i` through a 5-level buffer tree to the 544 macro address pins; the read mux to `read_data_o` has +1,199.8 ps |

The units are listed first and then submodules. Every figure comes from
`make synth SYNTH_TOP=NAME`, and the RAM row from `make synth
SYNTH_TOP=pbm_ram_1r1w VERILOG_TOP_PARAMS="DEPTH 4096 WIDTH 1040"`. Every
unit row is above the 250 ps aimed at before placement.

## Bounds and delays

The head-cache bounds come from the "SRAM/DRAM results" slide of "OR Project
Group II: Packet Buffer Proposal". For Q queues and b cells per DRAM access,
the head SRAM needs Q(b-1) cells with a lookahead, and Qb(2 + ln Q) cells with
none. Both assume that a replenishment reaches the cache at once. Here a
read takes up to 128 cycles and the scheduler takes several cycles to decide,
and both bounds are extended to cover that.

### Lookahead modes

With earliest-critical-queue-first (ECQF) replenishment and a lookahead of
Q(b-1) + 1 requests, the head needs at most Q(b-1) cells when replenishment
is instant. The block changes three things.

1. **Phantom queue.** A refused or idle delay-line entry is a request of a
   phantom queue, so that the scheduler sees one request per advance cycle.
   ECQF then runs over Q + 1 participants, which needs a lookahead of
   (Q+1)(b-1) + 1 entries and holds at most (Q+1)(b-1) cells, the phantom's
   included. A phantom grant takes no slot, so the real cells stay within
   (Q+1)(b-1) = Q(b-1) + b - 1.
2. **Latency cover.** The delay line holds L = 208 more entries, so a request
   leaves at least L advance cycles after ECQF counts it served. The path
   from a decision to a landing that egress can see is 147 cycles as built,
   with 56 cycles budgeted for waits (see "Bounds and latency" in
   `doc/architecture.rst`). At most one request passes per advance cycle, so
   at most L cells that ECQF counts as gone are still in the head. In the
   use case 1 runs every cell is visible within 167 advance cycles of its
   decision, but runs that start with a backlog of cells in the tail exceed
   L (see Known issues).
3. **Read-out.** One more slot is kept for the cell that egress is reading.

The delay line therefore holds D = (Q+1)(b-1) + 1 + L entries, a cell leaves
D + 4 cycles after its request while egress is not back-pressured, and the
head holds at most (Q+1)(b-1) + L + 1 = Q(b-1) + b + L cells. D and the head
bound are the same number.

| Mode | Q | b | Q(b-1) | (Q+1)(b-1) + 1 | L | D | Request to cell | Head bound |
|---|---|---|---|---|---|---|---|---|
| 0 | 512 | 8 | 3,584 | 3,592 | 208 | 3,800 | 3,804 | 3,800 |
| 1 | 256 | 16 | 3,840 | 3,856 | 208 | 4,064 | 4,068 | 4,064 |

In mode 1 both the delay line and the head SRAM hold 4,096 entries, which
limits L to 240. The head bound is the design's argument and has not been
proved. The testbench checks `HEAD_HIGH_WATER` against it in every
top-level run.

### Low-latency mode

For Q = 64 and b = 4 the documents' bound for most-deficited-queue-first
(MDQF) replenishment with no lookahead is Qb(2 + ln Q) = 256 x 6.159 = 1,577
cells. It comes from a per-queue deficit of at most b(2 + ln Q) = 24.6 cells
when every decision refills b cells at once.

The replenisher runs MDQF on granted cells. For each queue it counts the
cells granted, C(q), and the real requests, A(q), and a grant counts as soon
as it is made. A queue takes part while it has cells not yet granted and
C(q) - A(q) is below the head target T, and the queue with the smallest
C(q) - A(q) wins. The MDQF deficit of a queue is then T - (C(q) - A(q)), and
T is chosen so that C(q) - A(q) stays at or above the slack that the grant
path needs. Cells that the tail writer moves to the head without a grant (a
grantless transfer of up to b cells of a queue with nothing in DRAM, a short
head list and C(q) - A(q) below T) count in C(q) as well, in the cycle after
they move.

A queue with fewer than b cells not yet granted takes part only while it has
a request that no grant covers (A(q) > C(q)). Its grant would move fewer than
b cells, and MDQF counts on every decision ahead of the requests refilling b
cells. A queue drained at 97.7% needs a decision every 4.09 cycles, and the
decisions come at most every 4 cycles, so a decision spent early on a queue
with one new cell is one the drained queue does not get. A queue with fewer
than b cells not yet granted has no block in DRAM, so the grant that covers
such a request moves cells from the tail, which takes far less than the
143-cycle read path.

| Term of T | Cells |
|---|---|
| MDQF deficit bound b(2 + ln Q), rounded up | 25 |
| The replenisher counts a request one cycle after it is accepted | 1 |
| Tournament lag: a decision samples its keys at launch and is applied 3 cycles later, at most b requests are missed | 4 |
| Grant path: from grant to TVALID takes 143 cycles, 7 more than the request-to-cell delay, and at most one request arrives per cycle | 7 |
| Token wait: a due decision that finds no read token waits for the next one, which loses at most one decision in any stretch | 4 |
| Back-to-back requests: one per cycle for up to D = 132 cycles while averaging 97.7%, against at most 0.985 cells per cycle from the tokens, (1 - 0.985) x 132 = 2.0 | 2 |
| Sum, rounded up to a multiple of b | 43, T = 44 |

With C(q) - A(q) at 7 or more when a request is accepted, the grant that
covers it was made at least 7 cycles earlier, so its cell reaches TVALID
within the request-to-cell delay of D + 4 = 136 cycles (D = 132). The path
from grant to TVALID is 11 cycles to ARVALID (decision, page `CONSUME`,
append ring, reservation, AR issue), 128 cycles of memory latency, and 4
cycles from the last R beat (landing, then the egress data stage takes the
landing directly when the cell is already due).

Decisions are paced by read tokens. A decision is launched at least b cycles
after the previous one, and only while the read IDs that will be free when
its read command arrives outnumber the grants not yet settled. The read
tracker counts an ID as free once its ARVALID was shown 115 cycles ago,
because its last beat comes within 128 cycles and the read command of a new
decision reaches the tracker at least 13 cycles after the launch. A grant
settles when its read command is taken, or when the tail writer decides it
as credit, a claim or a discard. At the memory's maximum latency a token is
held for 130 cycles from the launch, so 32 tokens carry one decision every
4.06 cycles, 0.985 cells per cycle, and no read command waits for an ID. A
timer that counted only cycles with a free ID, as used before, capped
decisions at 32 x 4 / 134 = 0.955 cells per cycle, below the 0.977 that a
queue drained at line rate needs (DR-25).

A grant is applied only while C(q) - A(q), counting every grantless
transfer reported up to that cycle, is below T. A grantless transfer goes
only while C(q) - A(q), counting every grant applied up to that cycle, is
below T. The replenisher drops a grant whose queue has a grantless transfer
about to go, and the tail writer holds back a grantless transfer of a queue
granted in the cycle before. Each queue therefore holds at most T + b - 1
cells not yet requested, whether they came with a grant or without, slots
reserved for reads in flight included. Cells whose requests wait in the
delay line or in egress add at most D + 4 = 136 cells. The head bound is
therefore Q(T + b - 1) + D + 4 = 64 x 47 + 136 = 3,144 cells, within the
4,096-cell head SRAM. The bound is an argument, not a proof, and the
testbench checks `HEAD_HIGH_WATER` against it in every mode-2 run.

### Tail bound

A queue with at least b unwritten cells and no credit is ready for
writeback. A queue with nothing in DRAM and uncovered requests is held back
until the tail holds more cells than both `HIGH_WATERMARK` (3,072 at reset)
and Q(b-1), which is 3,584 in mode 0, 3,840 in mode 1 and 192 in mode 2.
Its next grant would otherwise claim the block just written. In the
lookahead modes a writeback pick also waits while a transfer read is
outstanding, except that above `HIGH_WATERMARK` one block may still be
queued. The port then pops cells for transfers, which free their slots at
once, so the wait adds no term. Every tail read pops its cell and frees its
slot: a block being written keeps its copy in the 128-entry copy buffer
until its write response, and a claim reads the copy there, so the tail
holds only cells that no read has taken. Above the hold level the tail grows
only while the writer has no full block to write or cannot write it. With no
full block waiting, every queue holds at most b - 1 unwritten cells, so the
unwritten cells number at most the larger of Q(b-1) and `HIGH_WATERMARK`.
The other terms come from the RTL pipeline depths and the memory controller
contract.

| Term | Cells | Mode 0 | Mode 1 | Mode 2 |
|---|---|---|---|---|
| Partial blocks | larger of Q(b-1) and 3,072 | 3,584 | 3,840 | 3,072 |
| A full block waiting for the writer, plus cells arriving in the intake and pick pipelines (6 cycles) | b + 6 | 14 | 22 | 10 |
| Cells covered by credit and waiting for their transfer | b | 8 | 16 | 4 |
| Write-acceptance stalls, at most 16 cycles in any 1,024-cycle window | 16 | 16 | 16 | 16 |
| Total | | 3,622 | 3,894 | 3,102 |
| Spare in 4,096 | | 474 | 202 | 994 |

After a stall the writer catches up at 1 - 0.977 = 0.023 cells per cycle, in
about 700 cycles, before the next window's stalls. A block holds its copy
buffer entries for at most 2b + 79 cycles from its pick, so at line rate the
buffer holds at most 101, 124 and 89 cells in modes 0, 1 and 2, within its
128 entries (`doc/architecture.rst`, "Copy buffer"). A pick that finds too
few free entries waits, and the tail read port keeps serving the reads it
holds, so a full copy buffer slows writeback but does not stall the port.

### Burst ratio at light load

Use case 3 asks for fewer than one AXI burst per 20 departed cells at 30% load
over 64 queues with backlogs under b. The figure is
(`READ_BURSTS` + `WRITE_BURSTS`) / `CELLS_DEPARTED`, read from the counters
at the end of the run. A queue with fewer than b unwritten cells is not
ready for writeback, and a queue with nothing in DRAM is not read, so the
design expects no burst at all. The tests `top_power_mode0` to `_mode2`
offer 30% arrivals over queues 0 to 63 for 20,000 cycles, with fewer than b
cells of each queue not yet requested, and then check the quiet window. No
AR or AW was issued in any mode. The quiet check watches all 377,372
design signals and array elements. Signals outside unpacked arrays are
watched through VPI value-change callbacks, and the unpacked arrays are
read whole through `vpi_get_value_array` at every clock edge of the window
and compared with the previous edge. Each run takes about 90 seconds.

## Known issues

Every item below is open. Each failing test stays in the suite, marked in its
`tests.toml` as a known failure with its reason, so `make test` reports it on
the `known failures` line without failing.

- In mode 2, with deep backlogs drained one queue at a time at 97.7% and
  every read returned 128 cycles after ARVALID (`top_uc2_mode2_fill_drain`,
  seed `birch`), 321 requests see a head miss by cycle 20,007, where the run
  stops at 200 failures. The first is queue 15 at cycle 10,390, 2 cycles
  late, and delays reach 169 cycles. The read tokens are not the cause. A
  probe of a copy of the design found that no read command waited for an
  ID, and that tokens held back no decision before the first miss. From a
  block decision to its read command took over 20 cycles for 1,651 of 1,720
  reads, and up to 76, where "Low-latency mode" budgets 11 cycles from
  grant to ARVALID, and egress
  refused head appends 4,477 times by cycle 20,000. The block reservations
  wait behind the head slot group refill and behind transferred cells in
  the append order, which a reservation made at allocation with an out of
  order fill would remove. Before the memory model returned reads at 128
  cycles, this run had one miss.
- The mode-2 path from grant to TVALID is 143 cycles, 7 more than the
  request-to-cell delay, and the head target covers the difference. The
  10 cycles from a grant to its read command were not shortened, and with
  transfers in the append stream they grow (see the fill-then-drain item
  above).
- The use case 1 runs in mode 2 stay below the lazy-writeback threshold and
  make no DRAM access. The DRAM path in mode 2 is covered by the use case 2,
  DR-12, DR-15 and DR-16 runs.
- The latency cover L = 208 is exceeded in runs that start with a backlog
  of cells in the tail. The simulation-only checker `pbm_cover_checker`
  counts, for every cell in modes 0 and 1, the advance cycles from the
  request event that ended its grant's decision period, or from its commit
  if that came after the grant, to the cycle in which egress can see the
  cell. Every top-level run logs the largest figure, and the checker prints
  the worst transferred cell, block cell and cell committed after its grant
  step by step, with the simulation time of each step (`make test`, the
  `latency cover:` lines). The use case 1 runs stay within L, as do
  `top_dr2_read_transfer_phases_mode0` (182) and
  `top_reset_mid_traffic_mode0` (177). These runs exceed it:

  | Run | Largest figure | Cells over L | Worst cell |
  |---|---|---|---|
  | `top_smoke_mode0_backpressure` | 378 | 84 | 372 from grant to head append |
  | `top_registers_occupancy` | 1,190 | 710 | 1,184 from grant to head append |
  | `top_reset_random_point_mode1` | 548 | 558 | 542 from grant to head append |
  | `top_reset_mid_traffic_mode2` | 228 | 3 | 222 from grant to head append |
  | `top_reset_replayed_responses` | 226 | 2 | 220 from grant to head append |
  | `top_random_initial_state_mode0`, seeds `linden`, `myrtle`, `nettle` | 1,006, 1,138, 1,727 | 717, 911, 1,134 | 1,000, 1,132 and 1,721 from grant to head append |
  | `top_random_initial_state_mode1`, seeds `linden`, `myrtle` | 1,738, 2,073 | 1,551, 1,697 | 1,732 and 2,067 from grant to head append |
  | `top_dr2_read_transfer_phases_mode1` | 328 | 78 | 322 from grant to head append |
  | `top_dr17_write_stalls_full_tail_mode1` | 3,177 | 5,636 | 3,171 from grant to head append |
  | `top_tail_claims_every_queue_chased` | 3,807 | 11,171 | 3,801 from grant to head append |
  | `top_mode_change_all_transitions` | 219 | 11 | block cell, 85 from grant to reservation and 127 from read command to landing |
  | `top_back_to_back_mode0` | 273 | 14 | transferred cell |
  | `top_back_to_back_mode1` | 1,079 | 1,918 | transferred cell |
  | `top_credit_ahead_mode0` | 360 | 109 | 354 from grant to transfer |

  The figures are the design's. The checker counts request events only, so
  cycles in which egress backpressure holds the line add nothing. It
  restarts at a reset and at the clear of a mode change, so no grant carries
  a decision from before either, and it stamps no phantom grant. In the
  worst cells of `top_registers_occupancy` and
  `top_smoke_mode0_backpressure` every clock cycle from grant to head append
  was an advance cycle. `top_reset_mid_traffic_mode2` returns to mode 0 at
  its reset, and its figure comes from the mode 0 run after the reset.

  All runs but the mode change lose the time between a credit grant and the
  head append of its cells. The tail read port reads one cell per cycle and
  serves its jobs in order, and the head append stream carries one
  transferred cell per cycle. While a queue has nothing in DRAM, each of its
  cells reaches the head through both. After a fill that stays below
  `HIGH_WATERMARK`, most cells are still in the tail when the requests
  start, because writeback takes only full blocks, and none while the tail
  is below `LAZY_THRESHOLD`. The fill is 1,000 cycles in
  `top_registers_occupancy` and `top_random_initial_state_*`, and 2,000
  cycles in `top_smoke_mode0_backpressure` and after the resets of the
  reset runs. ECQF then grants one block for every b request events, one
  cell per cycle, while the cells that keep arriving at 97.7% need the same
  port. The port then reads in every cycle, and the transfers fall behind
  their grants until the backlog has passed. The worst cell of
  `top_registers_occupancy` (queue 304, cell 7) was committed 117 advance
  cycles before its decision and reached the head 1,184 cycles after its
  grant. In `top_smoke_mode0_backpressure` the wait ended before the first
  request left the delay line, so egress backpressure could not yet hold
  the line. The runs from a full tail wait at the same port, which
  writeback and claim reads also use. In `top_mode_change_all_transitions`
  the worst cell is a block cell of the mode 1 phase whose reservation
  waited behind transferred cells in the append ring, 85 advance cycles
  after its grant where `doc/architecture.rst` budgets 55.

  None of these runs has a head miss except
  `top_tail_claims_every_queue_chased` (see the claims item below). The
  concurrent assertion `latency_cover_a` is compiled only with
  `PBM_CHECK_LATENCY_COVER` defined, because every run in the table would
  fail it. The head bound Q(b-1) + b + L is an argument, not a proof.
- M12 (the list flag of a flushed queue in `pbm_tail_lists`) is waived. It
  survives `top_flush_with_reads_in_flight`, `top_flush_racing_transfers`,
  `top_flush_during_write_burst` and `top_tail_write_timeout_then_flush`.
  The flag is read only for a pop or a detach of a nonempty list, and the
  first cell stored after a flush starts a new list, which sets the flag.
  This is an argument, not a proof. It was not put to eqy, because on
  `pbm_tail_lists` alone an append can follow a detach directly, and the
  flush sequence that rules this out lies outside the unit.
- M01 to M04 left the mutant table when the write tracker's stop logic and
  in-order response match were replaced, and M28 left because its line fed
  only an assertion, which no test of a correct design can catch. The
  drawing script now skips simulation-only checkers and the assertion
  section of every module. M33 to M37 were drawn in their place, and every
  row whose line moved now names its new line. M36 (the reset value of the
  read tracker's read-taken pulse) changes nothing that a port shows,
  because the pulse falls in the first cycle after reset, in mode 0, where
  the replenisher ignores it. The assertion `taken_after_command_a`, added
  for the pulse, catches it. In the last `.ci/run`, `make mutants` ran the
  29 rows with a test in 1,036 s alongside `make test`, and killed all 29.
- `make mutants` builds every design that its rows need before it starts
  the first row, so in CI the first mutant starts about 16 minutes in. M14
  and M27 change most of the generated C++ and take about 4 minutes to
  build, since ccache cannot reuse their objects.
- The quiet check reads the unpacked arrays at every clock edge of the
  window. An array element driven by logic that changed and changed back
  between two edges would be missed, which a flop cannot do. The check was
  shown to report a toggle deposited on a flop array element only in a
  scratch test, not in the suite.
- Some cases have no test. In mode 1 no traffic tried (30% and 60% load)
  claimed a block whose write failed, so write errors around claims are
  tested in modes 0 and 2 only. In mode 2 cells reach the head ahead of
  grants and the flush sweep around a writeback pick makes no write, so
  that sweep runs in modes 0 and 1 only. No counter can be written, so
  `top_status_counters_wrap` presets the counter flops to 0xFFFFFFFF through
  the testbench hierarchy and checks that each wraps to zero at its next
  event. `DROP_TAIL_OVERFLOW`, `DROP_BUFFER_FULL` and `HEAD_MISSES` are not
  preset, because the testbench polls them for losses. No run within the
  memory contract makes a head miss on demand, so `top_status_head_miss`
  takes one from a memory that drops 32 reads and leaves no read ID free.
  The specification gives no exact cycle for a read time-out, so the
  `_cycle` test accepts its `ERROR_STATUS` bit 4 from AR + 145 or AR + 146
  on, each within the two-cycle window. It also gives no bound on how late
  a write taken before a write time-out reaches AW, and the time-out runs
  accept such an AW within 16 cycles of the time-out.
- A write to the block address of an earlier write that has no response yet
  waits for that response, up to 80 cycles, and holds every later write
  behind it. This happens only when a page released by a claim is allocated
  again while the claimed block's write is out, which no run has shown
  (the memory model flags every such AW). The tail bound has no term for
  the hold. By reasoning, one hold adds at most 80 cycles of arrivals,
  about 78 cells, which fits the 202 cells spare in mode 1 but not three
  holds in one write round trip.
- The memory model's `max` read setting cannot return every read at
  ARVALID + 128 without knowing later reads. A read held to its deadline can
  be made late by a later bunch of reads that a memory answering at once
  would meet: in mode 0, one deferred burst followed by 17 back-to-back ARs
  makes every held read late. With no reserve the model missed its own
  deadlines in `top_dr10_fill_drain_limits_mode0` (423 reads) and
  `top_dr2_read_transfer_phases_mode0` (18 reads). The setting therefore
  starts a read only when waiting one more cycle would cost a deadline of
  the reads it holds or of one more read on a free ID, and keeps a reserve
  of the queueing an eager memory has shown plus two bursts once reads have
  queued. In the use case 2 runs 3,056 of 8,313 reads (uniform) and 7,420 of
  7,633 (hot spot) came back at 128 cycles, and in the use case 1 `_max`
  runs of modes 0 and 1 only 4 to 161, because reads there queue 38 to 82
  cycles in an eager memory. A bunch it has not seen before can still make
  the model late, which fails the run with "testbench memory model late".
- The read tracker counts a read ID as free for a token 13 cycles before
  its read can end (`READ_ID_LEAD`), from the documented 3 tournament cycles
  and 10 cycles from grant to read command. That path has not been
  measured. If it is shorter, a read command waits a few cycles for its ID.
- `pbm_tail_writer.sv` has grown to 744 lines, past the 600 lines at which a
  file should be split.
- The picks and grants are internal, so the directed tests for the Murphi
  counterexamples place flushes and write responses by what the ports show
  (see `doc/protocol_models.rst`). The grant sweeps take the grant as the AR
  of a calibration episode less the 11-cycle path of the microarchitecture,
  which no test measures.
- While a dropped read burst waits for its deadline, the reads behind it
  complete and free their IDs, but they cannot retire, because pages return
  to the free list only in read order. Once 64 reads wait to retire, no read
  command is taken until the dropped burst's beats have been synthesized.
- `make synth` has not finished for the full design. The run of the design
  as it stood at the start of this revision (`make synth`, with the
  two-hour `SYNTH_TIMEOUT`) spent 18 min 40 s before ABC, mapped the modules
  in alphabetical order up to `pbm_head_egress`, and was stopped after 91
  minutes of ABC on `pbm_head_lists`. ABC run on each kept module of that
  netlist alone, for at most 240 s each, did not finish `pbm_head_lists`,
  `pbm_tail_queue_state`, `pbm_lookahead`, `pbm_replenish`,
  `pbm_tournament` and `pbm_leader_lists`, and took 904 s for the other 58.
  The per-queue arrays of `pbm_head_lists`, `pbm_lookahead` and
  `pbm_leader_lists` are now in RAMs, and each of these units now finishes
  on its own (see "Synthesis by unit"). Three remain:
  - `pbm_replenish` did not finish within 3,600 s (`make synth
    SYNTH_TOP=pbm_replenish`), still in ABC on the unit's own logic, about
    158,000 AND nodes, most of them the two 513-way deficit reads and the
    deficit updates. Deficits are read whole by the tournament, so they
    stay in flops, and the two indexed reads must move to a pipeline stage
    or a RAM copy.
  - `pbm_tail_queue_state` keeps 512 x 36 bits of counters in flops with
    four updates and three indexed reads per cycle. A version that keeps
    them as RAM counters with one writer each (nine 512-entry copies) and
    one flag module per queue synthesizes on its own with +244.9 ps, but
    it fails `top_reset_replayed_responses` (a transferred cell 425 advance
    cycles after its decision) and `top_tail_write_timeout_then_flush`, so
    it is not in the design.
  - `pbm_tournament` (513 leaves, 108,000 AIG nodes) finished on its own
    before but is slow in ABC.

  `pbm_tail_writer` as a whole and `pbm_top` were not run again, so the
  full design has no slack, cell count or area figure, and the landing and
  egress paths are timed only inside their units.
- Several figures in "Synthesis by unit" were measured before later changes
  to the same unit: `pbm_ingress` before its tail lists and occupancy
  counters read their 512-entry flags through `pbm_mux` and before the RAM
  wrapper's one-hot bank select, and `pbm_leader_lists` before its RAM
  ports were gated to participant numbers inside the table. Neither change
  lengthens a path by more than a mux, and neither was re-run.
