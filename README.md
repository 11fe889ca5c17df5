# Armadale-PBM

Armadale-PBM is a packet buffer manager for one 400 Gb/s port. It holds 512
queues of 128-byte cells in up to 2 GiB of external DRAM behind on-chip head
and tail SRAM caches of 4,096 cells each, so that any queue can be dequeued in
every cell time without a miss. It runs on one 400 MHz clock and targets ASAP7.

## Block diagram

```
 s_axis --> pbm_ingress --> pbm_tail_writer --> pbm_mem_port <==AXI4==> DRAM
 (cells)     tail SRAM       writeback,            |
                             transfers             v landings
 deq -----> pbm_lookahead --> pbm_replenish    pbm_head_egress --> m_axis
 (requests)  delay line       refill choice     head SRAM         (cells)
                              pbm_page_alloc (page chains, free list)
 APB4 <---> pbm_regs (mode, thresholds, counters, status)
```

## Features

- AXI4-Stream cell intake with a 9-bit queue number and a 16-bit tag.
- Dequeue requests as valid plus queue number, and AXI4-Stream cell output
  with ready.
- DRAM behind an AXI4 manager port with 1024-bit data, one burst per block,
  and 32 reads and 32 writes outstanding.
- Three run-time modes: lookahead with 512 queues and b=8, lookahead with 256
  queues and b=16, and low latency with 64 queues and b=4.
- DRAM allocated in 64 KB pages, 32,768 of them.
- APB4 registers for the mode, thresholds, counters and status.

## Running the tests

You need Verilator 5, slang, Yosys with `read_slang`, Python 3.11 and
cocotb 2.1 (`pip install cocotb==2.1.0 cocotbext-axi cocotbext-apb`). From the
repository root, run:

```
make lint elab test
```

`make test` runs `dv/run_tests.py`, which finds every `tests.toml` under `dv/`,
builds each configuration once with Verilator and runs the tests in parallel.
It closes with a line `summary: N passed, M failed`. You can run a subset with
`python3 dv/run_tests.py --filter REGEX` and list the tests with `--list`.

Other targets are `make format` and `make format-check` (Verible) and
`make model` (Murphi models, run outside CI).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|

Figures are added here together with the make target that measured them.

## Known issues

- The units are port lists without logic, so `make lint` and `make elab`
  report their undriven outputs and unused inputs, and no top-level test runs
  yet.
