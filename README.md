# Lulua-RC

Lulua-RC is a PCI Express 5.0 root port for one x8 link at 32 GT/s, written in
SystemVerilog. It moves packets between an AXI4 host interface and a 512-bit
TLP/DLLP link interface on one core clock near 533 MHz on ASAP7.

```
             +-------------------------------------------------------------+
  AXI4 sub   |  lrc_axi_out --> lrc_tx_tl --> lrc_dl_tx ------------------> | link tx
  (CPU, ECAM)|      |   ^            ^   ^        ^  (replay buffer)        |
  <----------|  lrc_tag_tracker      |   |        |                         |
  R, B       |      ^                |   |        | ACK/NAK, FC             |
             |      | completions    |   |        |                         |
  AXI4 mgr   |  lrc_axi_in <-- lrc_order <-- lrc_rx_tl <-- lrc_dl_rx <------ | link rx
  (DMA, MSI) |  (read buffer)        |        (posted and completion rings) |
             |                       v                                      |
  APB ------>|  lrc_regs --> lrc_cfg (config space, INTx)   lrc_err (drain) | INTx, errors
             +-------------------------------------------------------------+
```

## Features

- AXI4 subordinate for MMIO and ECAM with eight address windows, memory, I/O
  and configuration TLPs, splitting at MPS, 4 KB and strobe gaps, and INCR,
  WRAP and FIXED bursts
- 256 outbound tags with 10-bit tag support, a 32 KB completion ring reserved
  before each read issues (infinite completion credits), completion timeout
  with tag quarantine, R and B returned in order per ID
- AXI4 manager for device DMA and MSI with PCI Express ordering (RO and IDO),
  a strict posted mode, and 128 read slots of 256 bytes
- Data link layer with two LCRC lanes on transmit and three on receive, a
  32 KB replay buffer, ACK/NAK, replay timer and REPLAY_NUM, DLLP CRC and flow
  control initialization
- Type 1 configuration space with PCI Express and MSI capabilities and a
  vendor capability for error logging and containment
- Containment on fatal errors (surprise down among them), ERR_FATAL,
  timeout storms, write deadlines and stalled posted credits, with a drain
  that answers every outstanding request
- SECDED on every RAM, with error injection from registers

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `.f` file lists (`rtl/lrc.f` is the whole design, `rtl/sim/sim.f` the RAM macro simulation models) |
| `dv/` | cocotb testbenches: `dv/unit/` per unit, `dv/top/` top level, `dv/env/` link and bus models, `dv/model/` reference model, `dv/formal/` proof harnesses, `dv/gate/` gate-level checks, `dv/coverage/` cover point list and exclusions, `dv/mutants/` mutant table |
| `doc/` | Specification, interface, registers, unit notes, models, test plan and known issues, coverage, formal, synthesis, layout, design review (reStructuredText) |
| `sw/include/` | C register header `lrc_regs.h` |
| `model/` | Murphi models of the replay protocol, the replay pipeline and containment |
| `syn/` | Synthesis and layout setup for the OpenROAD flow on ASAP7, one config and one SDC |
| `scripts/` | Lint, elaboration, coverage, formal, synthesis, layout, gate-level and mutant scripts |

## Running the checks

```
make ci
```

This creates a Python virtual environment in `.venv` (cocotb 2.1,
cocotbext-axi, cocotbext-pcie, pytest), then runs `make lint` (Verilator
`-Wall` and slang on the default and the reduced configuration), `make elab`
(Yosys `read_slang`, no latch, loop, undriven or multiply driven net),
`make test` (unit, environment, formal harness and top-level tests, with line,
branch and cover point data collected), `make coverage` (merges that data and fails
below 90 % of lines or branches, on any cover point of the test plan that its
own test does not hit, and on any check that cannot run), `make formal`
(SymbiYosys proofs of `lrc_fifo`, `lrc_order`, `lrc_ring`, `lrc_tag_table`
and the replay sequencing of `lrc_dl_tx` at reduced sizes) and `make mutants`
(34 one-line RTL faults, each of which must make its test fail). Verilator 5.052, slang, SymbiYosys and Yosys with
`read_slang` must be on `PATH`.

`make model` runs the three Murphi models with rumur, `make synth`
synthesizes the units one by one with the OpenROAD flow scripts (`FLOW_HOME`)
and times each unit and the linked full design with OpenSTA, `make pnr` lays
out the units one at a time from the same config and SDC, and `make gate`
links the unit netlists of `make synth` in Icarus Verilog from unknown state
and runs a reset check and a smoke test with the top-level testbench. None of
them is part of `make ci`. The block is far past 40,000 cells, so it is laid
out unit by unit, and units above about 50,000 cells are meant to go through
the flow's block abstraction (`doc/layout.rst`).

## Results

Measured by `make test` with the top-level tests in `dv/top/test_top_perf.py`,
`test_top_mmio.py`, `test_top_dma.py` and `test_top_contain.py` (one `MEASURE`
line each, collected in `build/measurements.txt`).

| Figure | Result | Target |
| --- | --- | --- |
| AR to first beat of the MRd on the link | 11 cycles | at most 12 |
| Last beat of a completion to first RVALID | 12 cycles | at most 12 |
| Transmit, 256-byte posted writes | 51.2 B per cycle | at least 48 |
| Receive, 256-byte posted writes | 54.1 B per cycle | at least 48 |
| Device reads at MPS 128 | 42.7 B per cycle | reported |
| Device reads at MPS 256 | 51.2 B per cycle | reported |
| Transmit with 1 TLP in 500 corrupted | 81.8 % of clean | at least 70 % |
| Receive with 1 TLP in 500 corrupted | 100.1 % of clean | at least 70 % |
| Detection to link disable request, worst of seven containment triggers | 10 cycles (uncorrectable internal error) | at most 16 |

`make coverage` measures 99.4 % of lines and 98.3 % of branches of the RTL and
hits all 100 cover points of the test plan. `make model` results are in
`doc/models.rst`, proofs in `doc/formal.rst` and coverage figures in
`doc/coverage.rst`. `make synth` results are in `doc/synthesis.rst`: nine units
meet 1.876 ns register to register before placement, the read piece generator
of `lrc_axi_out` misses it by 359 ps, and the `lrc_tag_tracker` run and so the
timing of the full design have not finished. The known issues are
listed in `doc/verification.rst`.
