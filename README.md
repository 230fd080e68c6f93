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
out unit by unit, and units above about 50,000 cells go through the flow's
block abstraction (`doc/layout.rst`).

## Results

Every figure below was measured by `make test` in one run of `.ci/run` on a
clean clone (CI=true, empty HOME, the machine's eight cores shared with a
synthesis and up to five layout runs), from the `MEASURE` lines that the named
top-level tests write to `build/measurements.txt`.

| Figure | Result | Target | Test |
| --- | --- | --- | --- |
| ARVALID to first beat of the MRd on the link, worst of an idle port, a read after an answered one and a read behind one with data owed | 12 cycles | at most 12 | `latency_ar_to_tlp` (`test_top_mmio.py`) |
| Last beat of a completion to first RVALID, worst over reads of 4 to 256 bytes, every ring offset, both ID orders, whole or split completions | 12 cycles | at most 12 | `latency_cpl_to_r`, `latency_cpl_to_r_split` (`test_top_dma.py`) |
| Transmit, 256-byte posted writes | 51.2 B per cycle | at least 48 | `throughput_transmit` (`test_top_perf.py`) |
| Receive, 256-byte posted writes | 54.1 B per cycle | at least 48 | `throughput_receive` |
| 4 KB CPU read on R after an aligned and after a 60-byte read | 64.0 and 64.0 B per cycle | at least 48 | `r_rate_after_aligned_completion`, `r_rate_after_unaligned_completion` |
| Three 4 KB CPU reads with interleaved 64-byte completions | 64.0 B per cycle | at least 48 | `r_rate_interleaved_completions` |
| Idle R cycles in a 4 KB read answered by back-to-back 64-byte completions | 0 | 0 | `r_back_to_back_releases_aligned`, `_unaligned` |
| One-DW reads on 64 IDs whose completions arrive two per link beat, R beats per cycle with RREADY high | 0.93 (KI-89) | 1 | `release_back_to_back_s95`, `_s96` (`test_top_release.py`) |
| Device reads of 512 bytes with the host answering every read 1 us late, at MPS 128 and 256 | 42.7 and 51.2 B per cycle, with at most 128 reads (every read slot) outstanding at the host | reported | `throughput_dma_read` |
| Transmit with 1 TLP in 500 corrupted | 81.8 % of clean | at least 70 % | `error_recovery` |
| Receive with 1 TLP in 500 corrupted | 100.1 % of clean | at least 70 % | `error_recovery` |
| TLPs lost, duplicated, reordered or made up in that run, each direction (4,800 sent) | 0 | 0 | `error_recovery` |
| Detection to link disable request, worst of seven containment triggers | 10 (uncorrectable internal error) cycles | at most 16 | `trigger_latency_*` (`test_top_contain.py`) |
| Detection to link disable request, timeout storm with 40 answers held on R | -5 cycles (before the timeout is due) | at most 16 | `trigger_latency_storm_queued` |
| Worst read answer past the programmed timeout in four mixed timeout storms | -1 cycle | at most 64 | `timeout_storm_s61` to `s64` (`test_top_timeout.py`) |
| Worst read answer past the timeout behind a younger 4 KB burst, with and without containment, and behind interleaved 4 KB reads | -2 cycles | at most 64 | `younger_burst_*`, `timeout_storm_interleaved_*` |
| Worst read answer past the timeout in six random answer stress runs (reads racing their expiry, held completions, RREADY stalls, containment) | -1 cycle | at most 64 | `answer_stress_s101` to `s106` (`test_top_answer.py`) |
| Worst read answer past the timeout, fifteen back-to-back 16-beat FIXED reads and reads that start with a one-beat piece, to a device that never answers | -2 cycles | at most 64 | `fixed_reads_dead_device`, `one_beat_piece_reads_dead_device` (`test_top_fixed.py`) |
| Worst write answer past the timeout, less the cycles in which the host held its W data back, in the write deadline, posted credit and parked write tests | 9 cycles | at most 64 | `trigger_latency_write_deadline`, `dr15_*`, `write_deadline_*`, `parked_np_write_tags_quarantined` |
| 4 KB writes with WSTRB 0x5555... (1,024 one-DW MWrs) and 256 beats of 16 bytes at the smallest timeout (1,024 cycles), healthy device | B OKAY, no containment | B OKAY, no containment | `sparse_write_64_beats_smallest_timeout`, `sparse_write_256_beats_smallest_timeout` (`test_top_sparse.py`) |
| Write answer past the timeout when the device stops posted credits between the MWrs of a sparse 4 KB write, after 199 and after 899 MWrs | 272 and 1,103 cycles (KI-126) | at most 64 | `sparse_write_credits_stop`, `_late` |
| Link up to DL_Active, root port and a device that waits for InitFC2 | 20 and 21 cycles | reported | `fc_init2_link_up_to_dl_active` (`test_top_link.py`) |
| RTL lines and branches covered | 99.4 % and 97.7 %, 101 of 101 cover points | at least 90 % each, every cover point | `make coverage` |
| Mutants | 33 of 34 caught, mutant 3 waived (KI-19) | every one caught, at most two waived | `make mutants` |
| `make test` (455 tests and 5 expected failures) | 31.6 minutes on eight cores shared with synthesis and up to five layout runs | | `.ci/run` |
| `.ci/run` (`make ci`) | 51.8 minutes on eight cores shared with synthesis and up to five layout runs (18.2 minutes for the version before, beside a synthesis and a gate-level run) | aim of 30 minutes | `.ci/run` |
| `.ci/run` (`make ci`) on two cores, an earlier version with 286 tests | 55.9 minutes (lint and elaboration 1.5, `make test` 31.7, formal 2.0, `make mutants` 20.5) | aim of 30 minutes | `.ci/run` under `taskset -c 0,1` |

The expected failures are KI-11, the two back-to-back release tests of
KI-89 and the two sparse write tests of KI-126. `make formal` passes in the same run. The two-core run used the two
cores that `taskset` left it while other builds ran on the other six. Models
compile through ccache, which `.ci/run` installs when it is missing (KI-86),
and `doc/verification.rst` gives the run time per step. `make model` results
are in `doc/models.rst`, proofs in `doc/formal.rst` and coverage figures in
`doc/coverage.rst`.

## Timing and layout

`make synth` of this version synthesized all eleven units and the glue and
timed the linked full design (1.18 million cells) at the slow corner, with
the release of the synchronized reset timed at every unit's `rst_n` port and
in the glue. Every unit meets 1.876 ns alone with its ports and its recovery
checks, and so does the full design, with 35.0 ps to spare and no failing
endpoint. The worst path runs inside `lrc_tag_tracker`, from its release
lookahead into the answer planner (42 levels). The glue's release reaches
every unit's `rst_n` with 812.1 ps to spare. Port budgets between units
moved only where the full design showed the room, each with its reason in
the SDC. The figures are in `doc/synthesis.rst`. Synthesis has no wires and
an ideal clock, and most of the design is not laid out yet.

`make pnr` lays out the block unit by unit, and a unit of more than about
50,000 cells in two levels: its largest submodules are laid out first as
blocks, each from the same config and SDC, and the unit's own logic is then
placed and routed around their abstracts. Each design takes a die sized for
its port bits where a core at 40 % utilization has too little edge, and a
design of more than 60,000 cells is refused after its synthesis, because
one run takes about 0.3 GB per 1,000 cells. Every block of a unit is laid out
even when one before it fails, and the table that `make pnr` prints has a
row for every unit and every block. The results are in `doc/layout.rst`.

`make pnr` does not pass (KI-2). `lrc_regs`, `lrc_cfg`, `lrc_err` and
`lrc_order` are laid out clean on this version at 1.876 ns: every net routed,
no router DRC violation, no negative setup or recovery slack at WC and no
negative hold or removal slack at BC, with the port delays, `rst_n` among
them, tied to each corner's clock tree. Of the blocks of the seven large
units, both blocks of `lrc_dl_rx`, `lrc_rx_ecrc`, `lrc_dl_tx_insert` and
`lrc_axi_out_park` are laid out clean on this version, and `lrc_tx_out_fifo`
on unchanged sources in an earlier run. No unit level of a large unit has
been routed: that of `lrc_dl_rx` now passes the clock tree step, and its
global routing had overflow left when it was stopped (KI-84),
`lrc_tx_posted_data` and `lrc_dl_tx_buffer` fail (KI-2, KI-112), the blocks
of `lrc_rx_tl` and `lrc_tag_tracker` include some above the limit of one
run, and the other blocks have not been run. The large units hold about
1.16 million cells, more than a day of machine time for one pass.

`make gate` was last run on the netlists of the version before the block
cuts of this one, which change the RTL of `lrc_rx_tl`, `lrc_tx_tl`,
`lrc_axi_in`, `lrc_axi_out` and `lrc_dl_tx`. That run (1,187,280 cells)
passed its reset check, with every control output known after reset in
cycle 217, and failed its smoke test: `s_axi_rvalid` went unknown in cycle
1,541, in the first MMIO read after the enumeration (KI-129). The cause is
not yet traced, and `make gate` has not been run on this version. The runs
are described in `doc/layout.rst`.

## Release

This version is not release 1.0. In the way are the layout of the units
not yet laid out (KI-2, KI-84, KI-105, KI-112), the idle R cycles between
one-beat reads whose completions arrive back to back (KI-89), completion
copies from a faulty device that no reservation covers (KI-123), and sparse
writes to a device that stops its posted credits, which are answered later
than the timeout plus 64 cycles (KI-126), and the unknown RVALID of the
gate-level smoke test (KI-129). The known issues are listed in
`doc/verification.rst`, each with its kind. The only one that can return wrong
data to the host is KI-11, a completion that a device sends twice for a tag
that was since reused, which PCI Express gives a root port no means to tell
apart. No known issue is a hang.
