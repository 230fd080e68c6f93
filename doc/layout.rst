Layout
======

The units are placed and routed one at a time with the OpenROAD flow scripts
on ASAP7, from the same config (``syn/config.mk``) and SDC
(``syn/constraint.sdc``) that synthesis uses. Layout settings sit in
``syn/layout.mk``, which the config includes, and in hooks that the flow
calls (``syn/layout_cts.tcl``, ``syn/layout_repair.tcl`` and
``syn/layout_report.tcl``). None of them changes what synthesis does.

A unit is laid out clean when every net is routed, the router reports no DRC
violation, the worst setup slack at the slow corner (WC) and the worst hold
slack at the fast corner (BC) are not negative, all at the core clock of
1.876 ns. The clock is never relaxed to make a unit pass.

Flow
----

- The flow synthesizes the unit again in its own work folder, with the same
  sources that ``make synth`` uses, then runs floorplan, placement, clock
  tree, global and detailed routing and the final report.
- Timing repair covers both corners. Hold is repaired to a margin of 10 ps,
  because detailed routing adds a little delay after the last repair.
- ``syn/layout_report.tcl`` runs at the end of the final report and writes
  the figures of the table below: setup slack at WC, hold slack at BC, cells
  and area without tap and filler cells, utilization of the core, and the
  number of signal nets with two or more pins and no wire. The router's DRC
  count comes from the route metrics and is checked against the last DRC
  report. Run time is the sum of the flow steps and memory is the peak of
  any step.

Port delays
-----------

The SDC gives every port half a cycle (938 ps maximum) and a minimum delay of
20 ps, against an ideal clock. Once the clock tree is built, the registers of
a unit see the clock 160 to 330 ps late (``lrc_regs``), and a 20 ps minimum
input delay against that would ask for hold buffers on every input path. In
the full design the registers on the other side of a port hang on the same
tree, so ``syn/layout_cts.tcl`` moves the port delays by the insertion delay
just before the flow repairs timing after the clock tree:

.. list-table::
   :header-rows: 1

   * - Delay
     - Moved by
   * - Input, maximum
     - latest clock arrival at a register of the unit
   * - Input, minimum
     - earliest clock arrival
   * - Output, maximum
     - minus the earliest clock arrival
   * - Output, minimum
     - minus the latest clock arrival

Each bound takes the pessimistic end of the range. Compared with the ideal
clock of the SDC, no port path gets more time than half a cycle for setup or
less than the 20 ps for hold, and the unit's own clock skew is charged to
every port path. The later steps of the flow keep these delays. The arrival
range of each run is in ``4_lrc_port_delays.rpt`` of its reports.

The arrivals are read at the slow corner, and the moved delays apply at both
corners. The tree is about 40 % faster at BC. In the ``lrc_regs`` run of
``make pnr`` after global routing, the clock reaches a ``cfg_request``
register after 251.9 ps at WC and 150.4 ps at BC, so the hold check of an
output at BC is charged roughly 140 ps more than the fast tree would give.
The input hold check at BC is wrong the other way: it takes the WC earliest
arrival, which is later than the BC one, and is optimistic by the
difference. One delay per bound cannot carry both corners' values, so neither
direction is corrected yet.

The skew on the pin-sized dies is large (163 ps in ``lrc_regs``), so hold
repair needs many buffers. ``syn/layout_repair.tcl`` lets repair add up to
60 % of the cell count in buffers, after the clock tree and after global
routing, instead of the tool's 20 %.

Floorplan
---------

Every unit has a 512-bit datapath or a wide settings bus, and most of them
have more ports than the edge of a core at 40 % utilization can take. Pins are
placed on M4 and M5, two tracks apart, which gives about 10 pins per micron of
die edge. A unit that would not fit gets a square die sized for its pins with
about 15 % to spare, and a core 1.08 µm inside it. The others keep a core
utilization of 40 %.

.. list-table::
   :header-rows: 1

   * - Unit
     - Ports (bits)
     - Die (µm)
     - Core setting
     - Pin positions
   * - ``lrc_regs``
     - 4,545
     - 129.6 × 129.6
     - fixed
     - about 5,290
   * - ``lrc_order``
     - 3,514
     - 99.36 × 99.36
     - fixed
     - about 4,050
   * - ``lrc_err``
     - 3,462
     - 99.36 × 99.36
     - fixed
     - about 4,050
   * - ``lrc_cfg``
     - 2,477
     - 70.2 × 70.2
     - fixed
     - about 2,860
   * - ``lrc_dl_rx``
     - 3,450
     - from utilization
     - 40 %
     - about 5,800
   * - ``lrc_dl_rx_check`` (block)
     - 1,356
     - 38.34 × 38.34
     - fixed
     - about 1,560

- Placement density is 0.50 for every unit. The pin-sized dies leave the
  small units at 10 to 15 % utilization, so their cells sit in the middle of
  the core and the wires to the pins are long.
- SRAM and register-file macros are placed by the flow's macro placer with a
  halo of 2 µm on each side (``MACRO_PLACE_HALO``). None of the small units
  has a macro.

Large units
-----------

The units above about 50,000 cells (``lrc_rx_tl``, ``lrc_dl_tx``,
``lrc_axi_in``, ``lrc_axi_out``, ``lrc_tx_tl``, ``lrc_tag_tracker`` and
``lrc_dl_rx``) would need 18 GB or more as one flat run, which the machine
cannot give next to other work. They are laid out in two levels:

1. Each submodule listed for the unit in ``LRC_UNIT_BLOCKS`` is laid out as a
   unit of its own, with the same config and SDC, in
   ``build/pnr/<unit>/blocks/<block>``. The flow then writes its abstract: a
   LEF and a timing model for each corner (``generate_abstract``).
2. The unit is synthesized with those submodules as black boxes
   (``SYNTH_BLACKBOXES``), and its own logic is placed and routed with the
   abstracts as macros. They are placed like the SRAM macros, with the same
   halo.

A block is laid out with its own default parameters. Only submodules that are
instantiated once, whose defaults equal what the unit passes, and that have
no type parameter (which a black box cannot take) are listed:

.. list-table::
   :header-rows: 1

   * - Unit
     - Blocks
   * - ``lrc_axi_in``
     - ``lrc_axi_in_write``, ``lrc_axi_in_read``, ``lrc_axi_in_cpl``
   * - ``lrc_dl_tx``
     - ``lrc_dl_tx_buffer``, ``lrc_dl_tx_replay``, ``lrc_dl_tx_frame``
   * - ``lrc_tx_tl``
     - ``lrc_tx_posted_data``, ``lrc_tx_tl_issue``
   * - ``lrc_rx_tl``
     - ``lrc_rx_parse``, ``lrc_rx_header``, ``lrc_rx_store``
   * - ``lrc_tag_tracker``
     - ``lrc_tag_table``, ``lrc_tag_read``, ``lrc_tag_write``
   * - ``lrc_axi_out``
     - ``lrc_axi_out_park``
   * - ``lrc_dl_rx``
     - ``lrc_dl_rx_frame``, ``lrc_dl_rx_check``

This scheme has not been run to the end. ``LRC_PNR_DRY_RUN=1`` runs none of
the flow's tools. For each unit it prints the floorplan settings of every
block and of the unit and the flow steps that each of them would make, and it
fails unless the unit's config reads exactly the LEF and the per-corner
timing models that the block runs write, and takes every block as a black box
in synthesis. The unit's own synthesis step needs the abstracts, so the dry
run lists it as waiting for them.

The smallest block is ``lrc_dl_rx_check`` in ``lrc_dl_rx``, with 1,356 port
bits and about 2,100 generic cells before technology mapping (``lrc_dl_rx_frame``
has 1,902 port bits and about 9,500). It has a die of its own, sized for its
pins like the small units (38.34 × 38.34 µm, about 1,560 pin positions).
``LRC_PNR_ONLY=lrc_dl_rx LRC_PNR_DRY_RUN=1 make pnr`` passes on this version.
Other blocks have no die entry yet and take a core at 40 % utilization, and
no block's pins are placed to face the unit's logic.
``lrc_axi_out_read``, the largest part of ``lrc_axi_out``, takes a type
parameter and stays in the unit's own logic.

Running
-------

.. list-table::
   :header-rows: 1

   * - Command
     - What runs
   * - ``make pnr``
     - Every unit, one at a time, with four cores. Prints the table below and
       fails unless every unit is laid out clean.
   * - ``LRC_PNR_ONLY="lrc_cfg lrc_err" make pnr``
     - Only the named units. The table still covers every unit and reports
       the others from their last run.
   * - ``LRC_PNR_KEEP=1 make pnr``
     - Resumes each run after its last finished step, for a change that
       touches only later steps of the flow.
   * - ``LRC_PNR_TIMEOUT=14400 make pnr``
     - A limit of four hours per unit (three hours by default).
   * - ``LRC_PNR_CORES=8 make pnr``
     - Eight cores per run.
   * - ``LRC_PNR_ONLY=lrc_dl_rx LRC_PNR_DRY_RUN=1 make pnr``
     - No layout. Prints the settings and flow steps of the unit and its
       blocks and checks the abstract files between them.

Work folders are ``build/pnr/<unit>``, with ``pnr.log`` and ``result.txt``.
A run that stops or reaches its time limit is ``FAILED``, and so is a run
with a missing report or a figure that does not parse, or whose DRC count
differs between the route metrics and the DRC report.

Results
-------

The table is the one that ``make pnr`` prints, from runs on the sources of
this version. Slack is in picoseconds at 1.876 ns. WNS and TNS are setup at
WC, hold is the worst hold slack at BC, and the two register columns are the
same checks for register-to-register paths alone. Run time is the sum of the
flow steps on a shared machine with four cores per run. Units that were not
laid out show as ``FAILED (not run)`` in the printed table and are left out
here.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (µm²)
     - Util. (%)
     - WNS
     - TNS
     - Hold
     - Reg. WNS
     - Reg. hold
     - Unrouted
     - DRC
     - Time (min)
     - Memory (GB)
     - Result
   * - ``lrc_regs``
     - 39,207
     - 3,961.6
     - 24.4
     - 0.0
     - 0.0
     - -117.9
     - 345.9
     - 20.1
     - 0
     - 0
     - 93
     - 12.6
     - FAILED (hold at BC, ports only)
   * - ``lrc_cfg``
     - 6,879
     - 702.9
     - 15.2
     - 0.0
     - 0.0
     - -8.3
     - 811.7
     - 30.2
     - 0
     - 0
     - 11
     - 3.8
     - FAILED (hold at BC, ports only)
   * - ``lrc_err``
     - 13,679
     - 1,606.3
     - 17.0
     - 0.0
     - 0.0
     - -45.3
     - 563.8
     - 37.1
     - 0
     - 0
     - 27
     - 6.6
     - FAILED (hold at BC, ports only)

"Ports only" means that every failing path starts or ends at a unit port
and that the register-to-register paths meet both checks, as in the
synthesis notes. No unit is laid out clean yet, so ``make pnr`` fails.

``lrc_cfg`` routes with no DRC violation, meets setup at WC on every path
(worst slack 128.3 ps) and meets hold between registers. Its one failure is
hold at BC on the ``cfg_settings`` outputs, which leave from registers
(-8.3 ps on bit 1892), with clock arrivals of 75.0 to 159.8 ps at WC. In the
run before this version, on earlier sources, setup failed on the path from
``apb_request`` to ``vsec_request`` (-303.1 ps) and hold on the path from
``vsec_rdata`` to ``apb_answer`` and ``ecam_answer`` (-12.5 ps).

``lrc_err`` also routes clean, meets setup at WC on every path (worst slack
33.0 ps) and meets hold between registers. Its one failure is hold at BC on
the ``err_interrupt`` output from the ``root_command`` register (-45.3 ps),
with clock arrivals of 140.7 to 277.5 ps at WC. In the run before this
version, on earlier sources, setup failed on port-to-port paths (-219.7 ps)
and hold at -61.1 ps.

Runs
----

- ``lrc_regs``, with the utilization of 40 % that synthesis had before the
  layout settings: stopped at pin placement. The 4,545 port bits need 436 µm
  of die edge and the core gave 300 µm. This led to the pin-sized dies.
- ``lrc_regs``, pin-sized die, port delays from the ideal clock: stopped in
  the clock tree step. Hold repair reached the tool's buffer limit after
  4,487 buffers with -44.9 ps left, on paths from the ``cfg_settings`` inputs
  to the ``settings`` registers (20 ps input delay against 164 to 327 ps of
  clock insertion delay).
- ``lrc_regs``, pin-sized die, port delays moved: stopped by hand during hold
  repair, when the move was found to add the new delays beside the old ones
  instead of replacing them. Setup repair after the clock tree had reached
  -57.3 ps on the APB write paths and did not improve further.
- ``lrc_regs``, resumed after placement with the move fixed: stopped by hand
  early in setup repair after the clock tree, to give the machine to the
  smaller units first.
- ``lrc_regs`` on this version, with the APB request registered: finished,
  in the table. It routes with no DRC violation and meets setup at WC on
  every path (worst slack 0.3 ps). Hold fails at BC only on the
  ``cfg_request`` outputs (-117.9 ps on bit 37). Those paths had 92 ps of
  setup slack at WC after global routing and needed about 100 ps more delay
  at BC, so hold repair could not close them. In the final report the clock
  reaches the worst register after 122.2 ps at BC, while the output delay
  charges the WC latest arrival of 342.2 ps (see Port delays).
- ``lrc_cfg`` and ``lrc_err`` on earlier sources: finished.
- ``lrc_cfg`` and ``lrc_err`` on this version: finished, in the table.
- ``lrc_order`` and ``lrc_dl_rx`` on this version: not started, because the
  time set aside for layout ran out after ``lrc_err``.
- ``lrc_order``: started after ``lrc_err`` and still in global routing when
  these notes were written. After the clock tree step its worst setup slack
  was -906.0 ps, on the port path from ``arrival`` to ``arrival_stamp``
  (-798.4 ps in synthesis), and its worst hold slack -44.0 ps.

In both ``lrc_regs`` runs that were placed, setup fails on the APB write
paths, from ``apb_req`` to the bridge registers (``msi_base``, ``window_base``,
``window_limit``, ``window_target``): -174.6 ps after detailed placement. The
input arrives half a cycle late, and the address decode and the write
enables then fan out to the registers spread over the core, with about
1.08 ns of logic, buffers and wire. About 1,500 endpoints fail. In
synthesis, without wires, the same path had 338.2 ps to spare. Because ``apb_req`` is an input of the full
design too, this was a real failure.

The RTL now registers the APB request and decodes bridge register accesses
from that register one cycle later (``lrc_regs`` notes, APB sequence), and
the byte merge of a write no longer reads the link status inputs. In
``LRC_SYNTH_ONLY=lrc_regs make synth`` of this version, the worst input path
into a register runs from ``ecc`` to a CORRECTED count (530.5 ps to spare),
the worst APB input path ends at ``cfg_request`` (557.4 ps), and the decode
paths from the request register have 1,113.7 ps to spare. The unit has
14,210 cells and 2,153.4 µm² there.

Not run: ``lrc_dl_rx``, the two-level runs of
the large units, and a look at the clock trees of the pin-sized dies, whose
skew drives most of the hold buffers.

Gate-level check
----------------

``make gate`` links the unit netlists of ``make synth``
(``build/syn/<unit>/results/asap7/<unit>/base/1_2_yosys.v``) and the netlist
of the ``lrc_top`` glue into the full design, and simulates it in Icarus
Verilog with the ASAP7 cell models of the flow (the RVT files and
``empty.v``). The SRAM and register-file macros use the project's own models
in ``rtl/sim``. Every register and every macro word starts unknown, as Icarus
leaves it. Specify blocks are ignored, which is the Icarus default, so the
check is functional with zero delays.

The testbench is the one of ``dv/top``: ``lrc_tb_top.sv`` with the same
Python environment and reference model. Icarus does not read the package
types of ``lrc_tb_top.sv``, so Yosys writes the wrapper out again as plain
Verilog with ``lrc_top`` as a black box, which puts every struct field where
slang packs it. ``dv/gate/cocotb_gate.py`` has two tests:

- ``reset_known`` first shows that the outputs are unknown before reset. It
  then holds reset and checks, on each of 200 cycles after reset, that the
  control outputs are known: the valid and ready outputs of both AXI ports,
  ``apb_pready``, ``apb_pslverr``, ``intx``, the three error outputs,
  ``link_tx_valid`` and the three link requests. The other outputs are
  payloads qualified by one of these.
- ``smoke`` brings the link up, enumerates the endpoint through ECAM and
  compares the result with the cocotbext-pcie root complex, writes and reads
  64 bytes of MMIO, and has the device send one DMA write of 128 bytes and
  one MSI. The checks are those of the top-level tests.

Two details of ``smoke`` matter on the netlist:

- It programs ``UPDATEFC_PERIOD`` to 256 cycles before the link comes up.
  The root port can reach DL_Active without sending an InitFC2 set (KI-57),
  so the device leaves FC_INIT2 only on the first periodic UpdateFC. With the
  default period of 4,096 cycles the test takes 5,808 cycles, and with 256 it
  takes 1,967.
- AXI leaves the RDATA and WDATA bytes outside the lanes of a transfer
  undefined, and data registers without reset keep them unknown on the
  netlist. The test takes such bytes as zero and fails on an unknown byte in
  a lane that the transfer uses, or in any lane of a read longer than one
  beat.

``LRC_GATE_UNIT=lrc_regs make gate`` checks one unit netlist alone. Every
input is held at zero, the test first shows that outputs are unknown before
reset, and then that every output bit is known after 16 cycles of reset.
Payload fields from registers without reset, each next to a valid of its own,
are exempt. ``dv/gate/cocotb_gate_unit.py`` lists them by field, so the W
channel of ``m_axi_req`` is exempt but its valid and ready bits are checked,
and the check names the unknown bit ranges of every output.
``python dv/gate/gate_runner.py --rtl`` runs the tests of ``cocotb_gate.py``
on the RTL in Verilator, to check the tests themselves.

A missing netlist stops ``make gate`` with the list of the missing files.
A run that does not finish within ``LRC_GATE_TIMEOUT`` seconds (24 hours by
default) fails.

Gate-level runs
~~~~~~~~~~~~~~~

Every netlist below comes from the ``make synth`` run of one version given in
the synthesis notes (1,073,847 cells in all), which came before the unit
changes listed there under Unit runs.

.. list-table::
   :header-rows: 1

   * - Command
     - Design
     - Result
   * - ``make gate``
     - full design
     - ``reset_known`` passed. ``smoke`` failed in cycle 540 at the first
       ECAM read, whose RDATA is unknown in the four lanes it uses (KI-58)
   * - ``LRC_GATE_UNIT=<unit> make gate``
     - each of the eleven units alone
     - passed, see the table below
   * - ``python dv/gate/gate_runner.py --rtl``
     - RTL in Verilator
     - both tests passed, ``reset_known`` in 217 cycles and ``smoke`` in
       1,967 cycles

In the full design the first ECAM read is written into line 0 of the
completion ring in cycle 534 and read in cycle 536. Column 0 of the macro
returns the ID bytes, and columns 1 to 3, which hold the unused DWs of the
line and check bits that depend on them, return unknown data, so the decoded
word is unknown.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Output bits unknown before reset
     - Output bits known after reset
   * - ``lrc_axi_in``
     - 81,040
     - 1,502 of 1,696
     - 381, the rest exempt payload
   * - ``lrc_dl_tx``
     - 162,024
     - 547 of 698
     - 163, the rest exempt payload
   * - ``lrc_tx_tl``
     - 70,317
     - 896 of 915
     - 180, the rest exempt payload
   * - ``lrc_rx_tl``
     - 258,472
     - 2,044 of 2,204
     - 439, the rest exempt payload
   * - ``lrc_tag_tracker``
     - 328,546
     - 1,032 of 1,056
     - 524, the rest exempt payload
   * - ``lrc_axi_out``
     - 79,126
     - 1,087 of 1,878
     - 957, the rest exempt payload
   * - ``lrc_dl_rx``
     - 63,056
     - 836 of 985
     - all
   * - ``lrc_order``
     - 6,440
     - 659 of 688
     - 42, the rest exempt payload
   * - ``lrc_err``
     - 5,553
     - 41 of 44
     - all
   * - ``lrc_regs``
     - 14,160
     - 1,980 of 2,334
     - all
   * - ``lrc_cfg``
     - 5,089
     - 491 of 2,327
     - all

Cost of the full design
~~~~~~~~~~~~~~~~~~~~~~~

The figures are from ``make gate`` on a shared machine with eight cores.

.. list-table::
   :header-rows: 1

   * - Step
     - Figure
   * - Compile (``iverilog``)
     - 155 s, 11.4 GB peak
   * - Load of the 1.0 GB ``sim.vvp``
     - about 100 s
   * - Simulation
     - 4.2 GB, about 1.9 cycles per second
   * - ``reset_known``
     - 217 cycles in 114 s
   * - Whole run up to the failure in ``smoke``
     - 10 min 53 s

At 1.9 cycles per second a passing ``smoke`` of 1,967 cycles would take about
17 minutes, so a whole run should take about 25 minutes. This is an estimate,
because the run stopped at cycle 540 of ``smoke``.
