Layout
======

The units are placed and routed one at a time with the OpenROAD flow scripts
on ASAP7, from the same config (``syn/config.mk``) and SDC
(``syn/constraint.sdc``) that synthesis uses. Layout settings sit in
``syn/layout.mk``, which the config includes, and in hooks that the flow
calls (``syn/layout_cts.tcl``, ``syn/layout_repair.tcl`` and
``syn/layout_report.tcl``). None of them changes what synthesis does.

A unit is laid out clean when every net is routed, the router reports no DRC
violation, the worst setup and recovery slack at the slow corner (WC) and the
worst hold and removal slack at the fast corner (BC) are not negative, all at
the core clock of 1.876 ns. The clock is never relaxed to make a unit pass.

Flow
----

- The flow synthesizes the unit again in its own work folder from the whole
  file list of the design, of which slang elaborates the unit alone, then
  runs floorplan, placement, clock tree, global and detailed routing and the
  final report.
- Timing repair covers both corners. Hold is repaired to a margin of 10 ps,
  because detailed routing adds a little delay after the last repair.
- ``syn/layout_report.tcl`` runs at the end of the final report and writes
  the figures of the table below to ``6_lrc_layout.rpt``: setup slack at WC,
  hold slack at BC, recovery slack at WC and removal slack at BC on the
  asynchronous pins of the registers, cells and area without tap and filler
  cells, utilization of the core, and the number of signal nets with two or
  more pins and no wire. It also writes the worst input and output hold path
  at both corners and the worst recovery and removal path, with the clock
  paths expanded, to ``6_lrc_port_paths.rpt``.
- The router's DRC count comes from the route metrics and is checked against
  the last DRC report. Run time is the sum of the flow steps and memory the
  peak of any step, both from the flow's own elapsed-time report
  (``genElapsedTime.py``), blocks included.

Port delays
-----------

The SDC gives every port half a cycle (938 ps maximum) and a minimum delay of
20 ps, against an ideal clock. ``rst_n`` is one of them. It carries the
release of ``lrc_rst_sync``, which is timed for recovery at WC and removal at
BC at every register with an asynchronous reset or set. Once the clock tree is built, the registers of
a unit see the clock 100 ps or more late at WC, and a 20 ps minimum input
delay against the ideal clock would ask for hold buffers on every input path.
In the full design the registers on the other side of a port hang on the same
tree, so every port delay is tied to the clock arrival at a register of the
unit (``set_input_delay`` and ``set_output_delay`` with ``-reference_pin``).
STA adds the arrival at that register's clock pin to the delay at the corner
it checks, so WC paths see the WC tree and BC paths the BC tree.

``syn/layout_cts.tcl`` sets these delays just before each timing repair on
the built tree, after the clock tree step and again after global routing,
and the later steps keep them. ``rst_n`` is tied like every other input, so
repair buffers the reset tree for recovery and removal as well, and a run
whose ``rst_n`` lacks either delay stops there. Inputs refer to the register that the clock
reaches first and outputs to the one it reaches last:

.. list-table::
   :header-rows: 1

   * - Delay
     - Reference register
     - Value
   * - Input, minimum
     - first clock arrival
     - from the SDC (20 ps)
   * - Input, maximum
     - first clock arrival
     - from the SDC, plus the clock skew at WC
   * - Output, minimum
     - last clock arrival
     - from the SDC (20 ps)
   * - Output, maximum
     - last clock arrival
     - from the SDC, plus the clock skew at WC

The port delays therefore relate to the clock tree as follows:

- Hold, at each corner: an input changes no earlier than 20 ps after the
  clock reaches the first register of the unit, and an output no earlier than
  20 ps before the clock reaches the last one, both on that corner's tree.
- Setup, at WC: an input arrives at most 938 ps after the clock reaches the
  last register, and an output must arrive 938 ps before the clock reaches
  the first one. The whole skew of the unit is charged to every port path.
- Setup at BC adds the WC skew, which is larger than the BC skew, so it is
  checked with a little more margin than the tree needs.
- Recovery and removal of ``rst_n`` are checked like the setup and hold of
  any other input.

The tool keeps one reference pin per port and clock edge for both bounds. A
second delay with another reference pin, even with ``-add_delay``, replaces
the first on this OpenROAD, so the skew goes into the maximum delays as a
number. The registers are picked by their earliest arrival over both corners
and their latest over both corners, and the order of arrivals is nearly the
same at WC and BC. Detailed routing still changes the tree after the last
repair, so in the final report the picked registers can be about 10 ps off
the extremes. ``lrc_port_delays.rpt`` in the reports of each
run names the two registers and gives the clock latency at WC, and
``6_lrc_port_paths.rpt`` shows the arrivals that each hold check used. The
arrivals of the ``lrc_cfg`` and ``lrc_err`` runs are given under Results.

Hold repair may add up to 60 % of the cell count in buffers, after the clock
tree and after global routing, instead of the tool's 20 %
(``syn/layout_repair.tcl``). The pin-sized dies spread a small unit's
registers over a wide core, and the skew that results can need more hold
buffers than that.

Floorplan
---------

Every unit has a 512-bit datapath or a wide settings bus, and most of them
have more ports than the edge of a core at 40 % utilization can take. Pins are
placed on M4 and M5, two tracks apart, which gives about 10 pins per micron of
die edge. A unit that would not fit gets a square die sized for its pins with
about 15 % to spare, and a core 1.08 µm inside it. The others keep a core
utilization of 40 %.

The dies of the four small units below are fixed in ``syn/layout.mk``. For
every other unit and block, ``scripts/pnr.sh`` runs the flow's synthesis
first and reads the port bits of the design from ``1_2_yosys.v`` and its
area from ``synth_stat.txt``. Where the ports need more die edge than a core
at 40 % gives (port bits × 1.15 / 40 µm of side against the square root of
the area over 0.40 plus the core margin), the design gets a square die of
that side in whole rows of 0.27 µm (``LRC_DIE_SIDE``), with the core 1.08 µm
inside it. ``die.txt`` in the work folder
gives the port bits, the area, the cell count and the side, or ``-`` where
the utilization sets the die. A design of more than 60,000 cells
(``LRC_PNR_MAX_CELLS``) is not laid out and its row fails, because one run
takes about 0.3 GB per 1,000 cells and a larger one would exhaust a machine
of 24 GB.

A unit with blocks always takes a core at 40 % utilization. The floorplan
step counts the blocks in it, while the die sized for pins comes from the
synthesis area of the unit's own logic, in which the blocks are black boxes.
``lrc_dl_rx`` gets a core of 53,854 µm² (a die of about 237 µm a side), whose
edge takes far more pins than its 3,632 port bits.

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
     - 3,632
     - from utilization
     - 40 %
     - see Results
   * - ``lrc_crc32_lane`` (block)
     - 579
     - 72.7 × 72.7
     - 40 %
     - about 2,970
   * - ``lrc_dl_rx_frame`` (block)
     - 1,903
     - 67.1 × 67.1
     - 40 %
     - about 2,730
   * - ``lrc_tx_posted_data`` (block)
     - 1,565
     - 194.4 × 172.8
     - fixed
     - about 2,000, top and bottom only

- Placement density is 0.50 for every unit. The pin-sized dies leave the
  small units at 10 to 15 % utilization, so their cells sit in the middle of
  the core and the wires to the pins are long.
- SRAM and register-file macros, and the blocks of a two-level unit, are
  placed by the flow's macro placer with a halo of 2 µm on each side
  (``MACRO_PLACE_HALO``). None of the small units has a macro. The SRAM
  macros of ``lrc_tx_posted_data`` are placed by a script of their own, see
  Floorplan of ``lrc_tx_posted_data``.

Large units
-----------

The units above about 50,000 cells (``lrc_rx_tl``, ``lrc_dl_tx``,
``lrc_axi_in``, ``lrc_axi_out``, ``lrc_tx_tl``, ``lrc_tag_tracker`` and
``lrc_dl_rx``) would need 18 GB or more as one flat run, which the machine
cannot give next to other work. They are laid out in two levels, and the
blocks are chosen so that no single run has more than about 30,000 cells:

1. Each submodule listed for the unit in ``LRC_UNIT_BLOCKS`` is laid out as a
   unit of its own, with the same config and SDC, in
   ``build/pnr/<unit>/blocks/<block>``. The flow then writes its abstract: a
   LEF and a timing model for each corner (``generate_abstract``).
2. The unit is synthesized with those submodules as black boxes
   (``SYNTH_BLACKBOXES``), and its own logic is placed and routed with the
   abstracts as macros. They are placed like the SRAM macros, with the same
   halo.

A block keeps its power grid and its wires on M5 and below and brings its
power pins up on M5 (``syn/layout_pdn_block.tcl``), so the unit's M6 straps
can cross it and connect to them. The unit's grid (``syn/layout_pdn_unit.tcl``)
connects the blocks on M5 and M6 and any SRAM or register-file macro on M4
and M5, where the macro has its power pins. The flow's own grid for a unit with
blocks connects every macro on M5 and M6 only, which would leave a memory
macro in the unit's logic unpowered. Inside a block the memory macros connect
to the block's M5 straps in the same way. The unit's core keeps 2.5 µm from
the die edge (``CORE_MARGIN``) for its core ring.

Block clocks
~~~~~~~~~~~~

A block reaches its registers through its own clock tree, whose delay its
timing model gives as ``min_clock_tree_path`` and ``max_clock_tree_path``.
The clock tree step builds one tree for the block clock pins and one for the
unit's own registers, and balances the two on the average register arrival
against the block pin arrival plus that delay. A block's first register can
then see the clock well after the unit's first register, to which the input
delays are tied, and every unit input that goes straight into the block
needs hold buffers at the block's pins.

``syn/layout_cts.tcl`` therefore aligns the block clocks right after the
tree is built, in units with blocks only:

- The first register inside a block is taken to see the clock at the block
  pin arrival plus the block's ``min_clock_tree_path`` at that corner, read
  from its abstract.
- While the latest block's first register still sees the clock more than
  one delay step after the unit's first flip-flop, at both corners, a buffer
  (``BUFx6f``) is put ahead of the subtree that holds that flip-flop and no
  block clock pin. One step is about 10 ps at BC and 19 ps at WC.
- A block whose first register would then see the clock before the unit's
  first flip-flop at either corner gets such buffers at its own clock pin,
  so the input reference stays the first register of the whole unit.

The inserted buffers are named ``lrc_clock_delay_<n>``, and
``lrc_block_clocks.rpt`` lists them and the remaining lag of each block at
each corner. ``lrc_port_delays.rpt`` gives the same lags at each timing
repair. Units without blocks do not take this step, and their flow is the
same as before.

Both grids have so far been run only up to the power grid step, and the flow
has its own connectivity check of that step turned off (KI-105):

- The unit grid on the floorplan of ``lrc_dl_rx`` gives the same grid as the
  flow's own grid for blocks.
- The block grid on the floorplan of ``lrc_tx_posted_data`` puts M4 to M5
  vias on the VDD and VSS pins of all ten of its SRAM macros (32 to 671 for
  each pin). The platform's block grid on the same floorplan puts none there,
  and the step still passes.
- The memory part of the unit grid has not been run.

A block is laid out once, with its own default parameters, and its abstract
serves every instance of it in the unit. Only submodules whose instances all
take the defaults and that have no type parameter (which a black box cannot
take) are listed:

.. list-table::
   :header-rows: 1

   * - Unit
     - Blocks
   * - ``lrc_axi_in``
     - ``lrc_axi_in_write``, ``lrc_axi_in_data``, ``lrc_axi_in_read``
   * - ``lrc_dl_tx``
     - ``lrc_dl_tx_lines`` (three instances), ``lrc_dl_tx_buffer``,
       ``lrc_dl_tx_insert``, ``lrc_crc32_lane`` (two instances)
   * - ``lrc_tx_tl``
     - ``lrc_tx_out_fifo``, ``lrc_tx_posted_data``
   * - ``lrc_rx_tl``
     - ``lrc_rx_ecrc`` (three instances), ``lrc_rx_header``,
       ``lrc_rx_posted_ring``, ``lrc_rx_cpl_ring``, ``lrc_rx_store``
   * - ``lrc_tag_tracker``
     - ``lrc_tag_table``, ``lrc_tag_read``, ``lrc_tag_write``
   * - ``lrc_axi_out``
     - ``lrc_axi_out_write_data``, ``lrc_axi_out_ar_match``,
       ``lrc_axi_out_aw_match``, ``lrc_axi_out_park``
   * - ``lrc_dl_rx``
     - ``lrc_crc32_lane`` (three instances), ``lrc_dl_rx_frame``

Slang leaves the parameters of an instance, and the localparams of its
module, on the black box, and the netlist reader of OpenROAD stops at a
parameter list. ``syn/layout_blocks.tcl`` removes them in the unit's
synthesis, which is why a block must take its defaults in every instance.
The block lists of ``lrc_dl_rx``, ``lrc_dl_tx``, ``lrc_tx_tl``,
``lrc_rx_tl``, ``lrc_tag_tracker``, ``lrc_axi_in`` and ``lrc_axi_out``
have been checked against the sizes of their submodules.

``LRC_PNR_DRY_RUN=1`` runs none of the flow's tools. For each unit it prints
the floorplan settings of every block and of the unit and the flow steps that
each of them would make, and it fails unless the unit's config reads exactly
the LEF and the per-corner timing models that the block runs write, and
takes every block as a black box in synthesis. The unit's own synthesis step
needs the abstracts, so the dry run lists it as waiting for them.
With ``LRC_PNR_ONLY`` set to ``lrc_dl_rx``, ``lrc_tx_tl`` or ``lrc_axi_out``,
``LRC_PNR_DRY_RUN=1 make pnr`` passes on this version.

Split of ``lrc_dl_rx``
~~~~~~~~~~~~~~~~~~~~~~

The parts below come from the flow's synthesis step of ``lrc_dl_rx`` run
alone with ``SYNTH_HIERARCHICAL=1`` and ``SYNTH_MINIMUM_KEEP_SIZE=0``, which
keeps every submodule (67,520 cells in all, against 63,056 flat in
``make synth``). The three LCRC lanes alone come to about 42,000 cells, so no
split that keeps them in the unit's own logic stays under 30,000 cells.
The cells and areas were counted before the lanes and the frame stage gained
their abandon input, and the port bits are those of this version.

.. list-table::
   :header-rows: 1

   * - Part
     - Instances
     - Cells, each
     - Area, each (µm²)
     - Ports (bits)
     - Laid out in
   * - ``lrc_crc32_lane``
     - 3
     - 13,975 to 14,043
     - 2,005.7 to 2,014.6
     - 579
     - block
   * - ``lrc_dl_rx_frame``
     - 1
     - 12,120
     - 1,686.6
     - 1,903
     - block
   * - ``lrc_rx_lookup``
     - 1
     - 10,321
     - 1,077.4
     - 732
     - unit
   * - ``lrc_dl_rx_check``
     - 1
     - 1,828
     - 345.1
     - 1,356
     - unit
   * - ``lrc_dl_rx_dllp``
     - 1
     - 1,059
     - 162.6
     - 211
     - unit
   * - own logic of ``lrc_dl_rx``
     - 1
     - 199
     - 19.9
     - 3,632 (unit ports)
     - unit

With both blocks as black boxes the flow's synthesis of the unit gives
9,371 cells and 1,201.1 µm² of its own logic. ``lrc_dl_rx_check`` and
``lrc_dl_rx_dllp`` are small enough to stay in it, which saves two block
runs. Both blocks take a core at 40 % utilization, which leaves them about 2,970
and 2,730 pin positions for 579 and 1,903 port bits. No block's pins
are placed to face the unit's logic.

Split of ``lrc_tx_tl``
~~~~~~~~~~~~~~~~~~~~~~

The same hierarchical synthesis of ``lrc_tx_tl`` gives 72,672 cells. Its
issue stage (``lrc_tx_tl_issue``, 36,334 cells) is too large for one run, and
half of it is the output FIFO, an ``lrc_fifo`` whose type parameter a black
box cannot take. The FIFO therefore sits in a wrapper without a type
parameter (``lrc_tx_out_fifo``), which is a block, and the rest of the issue
stage stays in the unit's own logic. The wrapper is laid out at its default
depth of five beats, which is the depth that the issue stage sets. The
figures below were taken before the wrapper was added, and the wrapper holds
exactly that FIFO instance.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Laid out in
   * - ``lrc_tx_posted_data``
     - 23,598
     - block
   * - ``lrc_tx_out_fifo``
     - 18,023
     - block
   * - rest of ``lrc_tx_tl_issue``
     - 18,311
     - unit
   * - three ``lrc_tx_queue`` instances (type parameter)
     - 4,637
     - unit
   * - own logic of ``lrc_tx_tl``
     - 8,103
     - unit

The unit level thus has about 31,000 cells of its own beside the two blocks.

Floorplan of ``lrc_tx_posted_data``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The posted payload FIFO has two RAM banks by line, each an ``lrc_ram`` of
32 lines of 576 bits in two ``fakeram7_64x256`` and three
``fakeram7_64x25`` macros. Every one of these macros has all its signal
pins on one side, on every M4 track of that stretch (512 pins within
24 µm on the wide macro), and blocks M1 to M4 over its whole area. A block
routes only up to M5, so no horizontal wire can cross a macro.

With the flow's macro placer, a halo of 2 µm and a core at 40 %
utilization, global routing failed with 66,819 overflows. We now place the
macros with ``syn/layout_posted_macros.tcl``:

- Bank 0 is stacked against the left side of the core and mirrored, bank 1
  against the right side, so the pins of both face the channel of about
  110 µm between them, where the logic is placed.
- In each stack the two wide macros sit at the top and the bottom and the
  three narrow ones between them, 2.16 µm apart. Each macro is placed on a
  multiple of 2.16 µm in y, which puts its pins on the M4 tracks and its
  edges on the row grid.
- No row comes within 8 µm of a macro (``MACRO_ROWS_HALO_X``), which leaves
  the pins room to fan out.
- The ports are placed on the top and bottom edges only, because a pin on
  a side covered by a bank could not be reached, and four tracks apart
  instead of two (``PLACE_PINS_ARGS``).

The die is fixed at 194.4 × 172.8 µm in ``syn/layout.mk``, which leaves
about 25 µm above and below each bank. The flow's synthesis gives
9,685 µm² with the macros, 30 % of the core. The script stops the
floorplan unless it finds exactly the two banks of five macros.

The first run with this placement had a die of 172.8 × 151.2 µm (39 %) and
ports two tracks apart. Global routing then had no overflow, with M2 at
32.8 %, M3 at 25.1 %, M4 at 22.6 % and M5 at 5.5 % of their capacity, and
the clock tree step found no setup violation. Hold repair after global
routing added 250 buffers, and the incremental route that follows stopped
after 1 h 54 min with GRT-0232. All of its 309 congested cells lay within
20 µm of the bottom edge between x = 20 and 60 µm, where the pin placer had
put 208 ``write_data`` pins into 20 µm of edge, so the die and the pin
spacing were changed as above. No layout with these settings has finished.

Split of ``lrc_dl_tx``
~~~~~~~~~~~~~~~~~~~~~~

A block run leaves half a cycle on each side of every port, so a path from
an input of a block to one of its outputs has no time at all there. The
blocks of ``lrc_dl_tx`` are cut so that a register inside the block drives
or captures every port. The logic that passes signals from one block to
another within the cycle stays in the unit's own logic, where the unit run
times each such path whole against the block abstracts:

- The frame stage (``lrc_dl_tx_frame``) takes a beat according to the ring
  room, the buffer room, the descriptor room and the replay state, and drives
  the chunk, descriptor and index signals of the same cycle.
- The replay control (``lrc_dl_tx_replay``) forms the ring room, the start
  enable, the index port grant and the replay load and done from the buffer
  pointers and the state of the frame stage and the packer.
- The packer's own logic takes the window and the loaded count and returns
  ``consume`` in the same cycle.

The blocks are:

- ``lrc_dl_tx_lines`` holds an 11-bit slice of every word of the 128-DW
  stream buffer, where a word is a DW with its bad flag (33 bits), so the
  unit has three of them. It aligns fresh chunks to the write position,
  writes the lines that the buffer fills from the replay ring, and forms its
  slice of the packer's window of 16 DWs from the line of the read position
  and the next one. It keeps its own copy of the seven low bits of the read
  position, which makes the same moves as ``read_pos`` in the buffer, so the
  window leaves from registers. An assertion in ``lrc_dl_tx`` compares every
  copy with ``read_pos`` in simulation.
- ``lrc_dl_tx_buffer`` holds the pointers, the write-back and fill of the
  replay ring, and the ring RAM with its ECC. It forms the flags of the lines
  that a chunk appends to from its own write position, with the same compare
  as the line block.
- ``lrc_dl_tx_insert`` holds the two stages in which a packed beat waits for
  its LCRC, the LCRC insertion and the output queue.
- The two LCRC lanes of the packer are ``lrc_crc32_lane`` with its default
  parameters, the same block as in ``lrc_dl_rx``.

The cycle timing of every port of ``lrc_dl_tx`` is the same as with the
stream buffer and the packer whole.

The figures below come from the flow's synthesis step of each block alone,
as ``scripts/pnr.sh`` runs it, timed with OpenSTA at WC against
``syn/constraint.sdc``. The clock is ideal and there are no wires, so the
layout has less time than this. Slack is the worst setup slack in ps of the
paths from the block's inputs to its registers and from its registers to its
outputs. No block has a path from an input to an output.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area (µm²)
     - Ports (bits)
     - Input to register
     - Register to output
   * - ``lrc_dl_tx_lines``
     - 18,090
     - 2,018.4
     - 1,979
     - 428.8
     - 320.1
   * - ``lrc_dl_tx_buffer``, with the ring RAM
     - 16,939
     - 14,545.2
     - 4,723
     - 193.5
     - 163.3
   * - ``lrc_dl_tx_insert``
     - 16,349
     - 2,671.1
     - 1,157
     - 599.9
     - 531.3
   * - ``lrc_crc32_lane``
     - 13,898
     - 2,001.4
     - 579
     - 195.6
     - 837.7

Each slice of the lines repeats the append compare and the selects of the
others, so the three come to 54,270 cells. With the blocks as black boxes,
the flow's synthesis of the unit gives 24,869 cells and 6,242.4 µm² of its
own logic, of which the replay index RAM takes 3,350 µm². In the unit's own
logic alone, with paths through the blocks left out, the worst setup slack
is 268.2 ps on ``replay_empty`` and 269.6 ps on ``tlp_ready``.

``LRC_SYNTH_ONLY=lrc_dl_tx make synth`` of this version synthesizes the unit
flat. It gives 137,952 cells and meets 1.876 ns, with 190.9 ps to spare on the
worst path (``replay_empty``, 15 levels) and 286.2 ps on the worst
register-to-register path.

``LRC_PNR_ONLY=lrc_dl_tx LRC_PNR_DRY_RUN=1 make pnr`` passes with these
blocks. Of them, ``lrc_dl_tx_insert`` is laid out clean and
``lrc_dl_tx_buffer`` fails setup at the write data of its ring RAM (see the
runs below and KI-112). ``lrc_dl_tx_lines`` and the unit level have not
been laid out.

Split of ``lrc_rx_tl``
~~~~~~~~~~~~~~~~~~~~~~

A block is laid out under the default budgets of the SDC, half a cycle on
every port, because the SDC picks its unit budgets by the design's name. The
unit's own ports keep the budgets of ``lrc_rx_tl``. The first block list
(``lrc_rx_parse``, ``lrc_rx_header``, ``lrc_rx_store``) broke that rule in
three places:

- The decode stage in ``lrc_rx_parse`` runs from ``rx_stream`` through the
  beat split into its stage registers and into the first stage of the three
  ECRC lanes. The unit gives ``rx_stream`` all but 375 ps of the cycle, a
  block only half of it. With the three lanes the block came to 59,741 cells
  after layout, and every failing path of its run started or ended at a port.
  Timed under the block budgets in the netlist below, the worst paths run
  from ``rx_stream`` into the lanes' first fold stage (``stage1_group``,
  32 levels, -479.2 ps) and their ``awaiting_head``, ``stage1_empty``,
  ``stage1_tail`` and ``stage1_first`` registers (-339.9 to -160.7 ps).
- The check stage in ``lrc_rx_header`` took the allocated credits from the
  store's registers through a block input and ran them through the credit
  checks into the ring plans (25 levels, -190.7 ps in synthesis under the
  block budgets).
- ``lrc_rx_store`` passed ``drain``, ``settings`` and the ECRC results
  straight from its inputs to ``cpl_request_valid``, ``cpl_request`` and the
  EP bit of ``cpl_head``, and formed ``store_empty`` from the queue counts
  (18 levels, -223.2 ps in synthesis).

The sources were cut again as below. The cycle timing of every port of
``lrc_rx_tl`` is the same as before.

- Each ECRC lane is an ``lrc_rx_ecrc``, a ``lrc_crc32_lane`` in ECRC mode
  with its residue compare and no parameter, so one block serves all three.
  The lanes still take the beat from the decode logic in the cycle it
  arrives.
- The decode stage register moved into ``lrc_rx_header``, which keeps its
  own copies of the unit's drain and settings registers. ``lrc_rx_parse`` is
  the beat split alone and stays in the unit's own logic, where the stream
  keeps its budget.
- The check stage keeps a copy of the allocated credit counters. It updates
  them from sums that the store forms from its own registers, and from the
  pops and returns of the cycle, which pass one adder or select on the way.
  An assertion compares the two copies in every cycle.
- ``lrc_rx_store`` registers drain, settings, the ECRC results and the
  posted ring's free pointer itself, as the unit does, and compares queue
  pointers for ``store_empty`` instead of adding the counts.
- Each ring sits in a wrapper with its own write stage (``lrc_rx_append``)
  and free pointer register, ``lrc_rx_posted_ring`` and ``lrc_rx_cpl_ring``.
  The read-ready of ``lrc_ring`` follows the write stage through about
  thirty levels and the read request of the same cycle. The posted wrapper
  works out the bank writes of the next cycle from the commit stage
  decisions and registers them, and the unit selects the bank of the read,
  so ``posted_ring_read_ready`` leaves from a register and one select. This
  rests on the commit stage never letting through an append that the ring
  refuses, and an assertion compares the result with the ring's own ready in
  every cycle.

The sizes come from the flow's synthesis step of ``lrc_rx_tl`` run alone
with ``SYNTH_HIERARCHICAL=1`` and ``SYNTH_MINIMUM_KEEP_SIZE=0`` (313,401
cells in all), on the sources before the credit copy and the store changes
of the list above. The port slack is the worst path from or to a port of the
part in that netlist, timed with OpenSTA under the default budgets.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Ports (bits)
     - Port slack (ps)
     - Laid out in
   * - ``lrc_rx_ecrc``, three instances
     - 14,247 to 14,379
     - 536
     - 215.9 (``in_first``)
     - block
   * - ``lrc_rx_header``
     - 16,500
     - 4,953
     - -190.7 (``np_data_alloc``), since mended
     - block
   * - ``lrc_rx_posted_ring``
     - 45,407
     - 1,190
     - 499.4
     - block
   * - ``lrc_rx_cpl_ring``
     - 56,690
     - 1,695
     - 347.9
     - block
   * - ``lrc_rx_store``
     - 136,378
     - 4,493
     - -223.2 (``store_empty``), since mended
     - block
   * - ``lrc_rx_parse`` without its lanes
     - 9,685
     - 1,041
     - none, unit logic
     - unit
   * - own logic of ``lrc_rx_tl``
     - 5,868
     - 5,905 (unit ports)
     - none, unit logic
     - unit

The unit level keeps about 15,600 cells. Under the unit's own budgets the
path from ``rx_stream`` into the first fold stage of a lane has 83.8 ps to
spare in that netlist, and it now crosses into a block at the lane inputs,
so it is the path to watch at the unit level. Three blocks are still larger than
a run of about 35,000 cells can be on this machine:

- ``lrc_rx_store`` holds five header queues and the data credit FIFO. The
  UR/CA queue alone has 46,783 cells, because each of its banks (64 rows of
  63 bits with SECDED) falls under the flop limit of ``lrc_regfile``
  (4,096 bits) and is built from 20,989 cells of flops and read select. The
  message queue has 19,772 cells in flops the same way, the completion
  queue 20,206, the NP queue 18,335, the posted queue 15,710 and the data
  credit FIFO 8,269.
- ``lrc_rx_cpl_ring`` has 44,746 cells in ``lrc_ring``, of which 25,956 are
  its register file banks (``lrc_ring_pairs``, whose default of 512 lines is
  the completion ring's), and 11,899 in its write stage.
- ``lrc_rx_posted_ring`` has 33,356 cells in ``lrc_ring`` with its RAM
  banks and 11,912 in its write stage.

The two write stages rotate the same beat by the same shifts. One packing
block for both rings, with the decision registers left beside each ring,
would bring the posted ring to about 33,500 cells. The completion ring would
still need ``lrc_ring_pairs`` as a block of its own, and the store a cut
into its queues. Neither has been made. ``LRC_PNR_ONLY=lrc_rx_tl make pnr``
would start the store as one run of about 136,000 cells, which this machine
cannot hold.

We laid out ``lrc_rx_ecrc`` alone, with the flow steps that
``scripts/pnr.sh`` runs for a block (synthesis, die from the pins,
``generate_abstract``) and three cores, in
``build/pnr/lrc_rx_tl/blocks/lrc_rx_ecrc``. It is clean:

.. list-table::
   :header-rows: 1

   * - Figure
     - ``lrc_rx_ecrc``
   * - Cells, area
     - 14,433, 2,022.8 µm² (40.3 % of a core from utilization)
   * - Setup at WC
     - met, 67.7 ps (``in_first`` to ``stage1_group``)
   * - Hold at BC
     - met, 23.2 ps (the removal check at ``out_valid``)
   * - Register to register
     - 598.7 ps setup, 50.2 ps hold
   * - Recovery, removal
     - 878.6 ps, 23.2 ps
   * - Unrouted nets, DRC
     - 0, 0
   * - Clock arrival, WC skew
     - 66.6 to 129.5 ps, 16.4 ps
   * - Run time, memory
     - 54 minutes, 5.4 GB

No other block of ``lrc_rx_tl`` and not its unit level has been laid out
from these sources. ``lrc_rx_header`` was not laid out after its credit
copy, and the sizes above are from the sources before it.

Split of ``lrc_tag_tracker``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flow's synthesis step of ``lrc_tag_tracker`` with
``SYNTH_MINIMUM_KEEP_SIZE=0`` keeps every submodule and gives 425,256 cells
(58,800 µm², sixteen register-file macros, all in the tag table). The cells
of a part include its submodules, and its ports are those of its module in
that netlist. Each part was then timed alone in OpenSTA on the same netlist,
linked as the top design under ``syn/constraint.sdc``. The SDC names none of
these modules, so every port gets the default half cycle, as in a block run.
The table gives the worst input-to-output path and the worst other port path
(input to register or register to output), as slack in picoseconds before
placement, with its logic levels.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 25 25

   * - Part
     - Cells
     - Ports in / out (bits)
     - Input to output
     - Other port paths
   * - ``lrc_tag_table``
     - 138,971
     - 2,904 / 524
     - -878.9, 21, ``cpl_release_tag`` to ``complete_valid``
     - -567.8, 35, ``cpl_release_tag`` to ``room_fits``
   * - ``lrc_tag_table_query``, with the two ring base tables in flops
     - 37,874
     - 609 / 41
     - -368.7, 11, ``b_query_tag`` to ``b_complete``
     - +504.5 in, +658.4 out
   * - ``lrc_tag_table_release``, with four tables in flops
     - 35,655
     - 2,404 / 196
     - +1.9, 9, ``settings`` to ``retry_left``
     - +524.2 in, +182.3 out
   * - ``lrc_tag_table_decide`` (no clock)
     - 12,113
     - 3,776 / 286
     - every path
     - -
   * - ``lrc_tag_table_free``, with its FIFO
     - 11,766
     - 260 / 18
     - -369.2, 8, ``to_free`` to ``collect_tag``
     - +248.1 in
   * - ``lrc_tag_table_finish``
     - 8,385
     - 843 / 774
     - -653.8, 15, ``b_timeout_tag`` to ``expire_now``
     - -
   * - ``lrc_tag_table_lookup``
     - 5,296
     - 3,361 / 9
     - +24.2, 7, ``settings`` to ``cpl_match``
     - +494.4 in, +303.8 out
   * - ``lrc_tag_table_records``
     - 1,999
     - 788 / 22
     - -457.5, 11, ``life`` to ``pop``
     - +72.9 in, +58.2 out
   * - own logic of ``lrc_tag_table``
     - 25,883
     - -
     - -
     - -
   * - ``lrc_tag_read``
     - 239,984
     - 1,749 / 583
     - -879.9, 21, ``drain`` to ``query_tag``
     - -471.3 in, -75.3 out
   * - ``lrc_tag_order`` (read slots)
     - 204,961
     - 714 / 2,025
     - -756.7, 18, ``retire_slot`` to ``offer_valid``
     - -431.6 in, -23.1 out
   * - ``lrc_id_order`` of the read slots
     - 59,908
     - 378 / 3,541
     - -652.5, 15, ``in_id`` to ``in_linked``
     - +183.4 in
   * - ``lrc_tag_order_fields`` (two tables in flops)
     - 41,330
     - 154 / 110
     - -21.4, 1, ``pick_id`` to ``offer_ticket``
     - +579.1 in
   * - ``lrc_tag_order_expiry``
     - 20,963
     - 4,386 / 92
     - -569.1, 12, ``busy_piece`` to ``walk_act``
     - -284.6 in
   * - ``lrc_tag_order_first``
     - 9,912
     - 267 / 17
     - -684.4, 15, ``next_slot`` to ``next_first``
     - +212.2 in
   * - ``lrc_tag_order_fit``
     - 5,083
     - 2,226 / 64
     - -166.4, 4, ``oldest_open`` to ``fit``
     - +197.4 in
   * - own logic of ``lrc_tag_order``
     - 67,765
     - -
     - -
     - -
   * - ``lrc_tag_read_out``, with its queues
     - 23,321
     - 1,115 / 544
     - -297.8, 6, ``ring_data`` to ``ring_fail``
     - +455.5 in
   * - ``lrc_tag_order_reads`` of the planner
     - 9,202
     - 1,793 / 27
     - none
     - +471.6 in, +848.9 out
   * - ``lrc_tag_read_plan``
     - 2,456
     - 360 / 140
     - -814.2, 19, ``offer_ticket`` to ``plan``
     - +54.8 in, -42.0 out
   * - ``lrc_tag_write``
     - 27,780
     - 154 / 51
     - none
     - +73.1 in, 19 levels from ``drain``
   * - ``lrc_tag_ahead``
     - 18,137
     - 649 / 457
     - -447.3, 10, ``cpl_release`` to ``next_load``
     - +409.3 in, +259.9 out

The write engine was timed with the registers of its BREADY answer ends
moved inside it, and the other parts as in the present sources.

The block list (``lrc_tag_table``, ``lrc_tag_read``, ``lrc_tag_write``) does
not fit the flow. ``lrc_tag_table`` and ``lrc_tag_read`` have about four and
seven times the cells that one run can take (0.33 GB per 1,000 cells, so
46 GB and 79 GB), and ``make pnr`` refuses them after their synthesis. Both
also have port paths without a register that miss their half cycles by about
880 ps, so neither could meet timing as a block even if it routed.

Most other parts cannot be blocks as they stand either. They have
input-to-output paths because the tracker decides a release, a take or a
pick in one cycle across several modules, and ``lrc_tag_order`` and the read
slots' ``lrc_id_order`` are each above the limit on their own logic. A split
that reaches about 35,000 cells per run needs the tag flags and their readers
(decide, finish, free, records and the own logic of the table, about 60,000
cells) and the read slot logic cut at registered stage boundaries. That is a
change of the tracker's pipeline and has not been made.
``lrc_tag_order_reads`` meets the rules but has two instances with different
parameters, so it cannot be a block.

A smaller split was tried: ``lrc_tag_write`` with the registers of its
BREADY answer ends and its own drain register inside it, and two blocks
taken out of the table, ``lrc_tag_table_query`` (with the ``b_complete``
flag read) and ``lrc_tag_table_release`` (with the retry count compare moved
to the table). Its unit tests, proofs and top-level tests passed, but
``LRC_SYNTH_ONLY=lrc_tag_tracker make synth`` of it missed 1.876 ns by
60.4 ps, on 384 endpoints from ``read_ticket`` into the read slots
(``u_read.u_order/previous``, 20 levels), and its worst register path fell
from 35.0 to 12.2 ps. The unit level would still have held about 324,000
cells. The sources were therefore left as they were, and the tracker has not
been laid out.

Congestion of ``lrc_tag_table``
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The block run of ``lrc_tag_table`` would need about 46 GB, so we did not run
it again here, and no congestion report of it exists. What follows is read
from its netlist and has not been measured. Of its 138,971 cells, about
70,300 are the six tag tables that ``lrc_regfile`` builds from flops because
each has 4,096 bits or fewer (ring bases 2 x 256 x 13, release and
cancel lengths 2 x 256 x 6, progress 256 x 9, status 256 x 3). Each is read
by a 256-to-1 select per bit. The tag flags (ten vectors of 256 bits and a
seven-bit lower address per tag) are read by tag number in the decision, the
lookups, the finish slots, the records and the query, so every flag flop
drives several select trees in other modules. A block routes on M2 to M5
only, and at 40 % utilization the tag tables and the flag selects spread
over the whole core, which is the pattern that stopped
``lrc_tx_posted_data`` in global routing (66,819 overflows, M2 and M3 about
54 % used).

The two largest groups of flop tables could be blocks of their own
(``lrc_tag_table_query`` and ``lrc_tag_table_release``), each about a quarter
of the table's size. The tables could also go
into register-file macros, as the request fields and the records already do,
but ``lrc_regfile`` picks flops for every table of 4,096 bits or fewer, and
it is shared with units outside the tracker. A macro also gives its data
218 ps after the clock (the library of ``fakeregfile_128x64``), later than a
flop, and the ring bases feed ``cpl_ring_read``, which has 39.8 ps to spare
in ``make synth``.

Split of ``lrc_axi_in``
~~~~~~~~~~~~~~~~~~~~~~~

The flow's synthesis step of ``lrc_axi_in`` run alone with
``SYNTH_HIERARCHICAL=1`` and ``SYNTH_MINIMUM_KEEP_SIZE=0`` gives 91,598 cells
(83,754 flat in ``make synth``). It was run before the split below, with the
write stage whole. The cells of a part include its submodules.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Ports (bits)
   * - ``lrc_axi_in_write`` before the split
     - 62,340
     - 1,681
   * - of which the B header log (``lrc_fifo``, 32 entries of 128 bits)
     - 21,397
     - 269
   * - of which the ring line queue (``lrc_fifo``, 4 lines)
     - 10,610
     - 1,036
   * - ``lrc_axi_in_read``, with the read buffer and its ECC
     - 27,324
     - 1,599
   * - ``lrc_axi_in_cpl``
     - 1,329
     - 582
   * - own logic of ``lrc_axi_in``
     - 605
     - 5,412 (unit ports)

OpenSTA with the project SDC on the blocks of the hierarchical netlist above,
as they were before these changes, found paths from an input to an output in
all three. Each gets no time under the half-cycle budgets at both ends, and
the register-to-register paths met:

.. list-table::
   :header-rows: 1

   * - Block
     - Worst slack (ps)
     - Path
     - Endpoints failing
   * - ``lrc_axi_in_write``
     - -307.1
     - ``drain`` to ``uncorrectable``
     - 6
   * - ``lrc_axi_in_read``
     - -246.8
     - ``drain`` to ``read_ready``
     - 3
   * - ``lrc_axi_in_cpl``
     - -450.4
     - ``piece`` to ``piece_pop``
     - 129

The write stage is cut between the AW stage and the W formation.
``lrc_axi_in_write`` keeps acceptance, the job queue, the AW register, the B
header log and retirement, and ``lrc_axi_in_data`` takes the ring reads, the
ring line queue and the W formation. The completion stage stays in the
unit's own logic, because its pop follows ``piece_valid`` and
``dma_cpl_ready`` in the same cycle and it is small. The port changes that
keep every block free of input-to-output paths are listed in the
``lrc_axi_in`` notes (Layout blocks). The ports of the unit behave as before.

The flow's synthesis step of each block of this version, run alone as a
block run starts, gives the sizes below. The write block is a little above
the aim of 30,000 cells for one run, and the B header log alone is about two
thirds of it. OpenSTA with the project SDC on those netlists, at the slow
corner before layout, finds no path from an input to an output and no
failing path in any of them.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area (µm²)
     - Ports (bits)
     - Worst slack (ps)
     - Worst path
   * - ``lrc_axi_in_write``
     - 32,756
     - 4,450.2
     - 651
     - 403.4
     - job queue head to ``job_first_be``
   * - ``lrc_axi_in_data``
     - 25,563
     - 3,350.2
     - 1,205
     - 281.6
     - read job queue to ``posted_ring_read``
   * - ``lrc_axi_in_read``, with eight SRAM and four register-file macros
     - 25,237
     - 16,939.7
     - 1,602
     - 388.4
     - R tracking queue to ``r_bank``

The unit level keeps the completion stage and the unit's own logic beside
the blocks, 1,934 cells in the hierarchical run above. Its synthesis with
the blocks as black boxes needs their abstracts and has not been run.

``posted_ring_read_ready`` has 563.2 ps to spare in the data block under the
block's default input budget, which leaves 25.2 ps under the unit's budget
for that input (1,476 ps). This is the path that missed by 38.2 ps in the
unit's synthesis before the ring reader's job queue was rewritten
(``lrc_axi_in`` notes, Synthesis). Layout adds wire delay and clock skew to
it, so it is the path to watch at the unit level.

Split of ``lrc_axi_out``
~~~~~~~~~~~~~~~~~~~~~~~~

The flow's synthesis step of ``lrc_axi_out`` run alone with
``SYNTH_HIERARCHICAL=1`` and ``SYNTH_MINIMUM_KEEP_SIZE=0`` gave 107,953 cells
before the split, against 91,766 flat in ``make synth``. The write path, not
the read path, holds most of them:

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Ports (bits)
   * - own logic of ``lrc_axi_out_write`` and its done queue
     - 48,281
     - 3,982
   * - AW decode, with its window match and request register
     - 11,080
     - 3,170
   * - ``lrc_axi_out_ticket``
     - 3,772
     - 157
   * - AR decode, with its window match and request register
     - 12,152
     - 3,170
   * - TLP queue of ``lrc_axi_out_read``
     - 6,234
     - 1,439
   * - own logic of ``lrc_axi_out_read`` and its two piece modules
     - 3,413
     - 3,906
   * - ``lrc_axi_out_park`` with its queue
     - 11,217
     - 3,114
   * - own logic of ``lrc_axi_out``
     - 11,804
     - 5,432 (unit ports)

The port bits count whole structs, so the ``settings`` and ``s_axi_req``
ports of a part count in full although it reads a few fields. The window
match takes 7,930 cells in each decode.

Every block is laid out with the SDC defaults at its ports, half a cycle each
way, because the SDC picks the unit budgets by the design's name. A block
therefore must have no path from an input to an output, every input must
reach a register within half a cycle, and every output must leave a register
within half a cycle. Neither ``lrc_axi_out_read`` nor ``lrc_axi_out_write``
can be a block whole. Both take the bus struct as a type parameter, the tag
offers of the read path run to the takes in the same cycle, and ``p_ready``
runs through the emitter into the fill buffer enables in about 950 ps. We cut
them at their registers instead, and the cycle timing of every port of
``lrc_axi_out`` is the same as before:

- ``lrc_axi_out_write_data`` holds the data registers of the posted path: the
  fill buffer, the spare beat, the 64 emitter DWs and the send stage beat,
  with the select of 16 DWs out of 64. Their enables and the select come from
  ``lrc_axi_out_write``, which keeps the strobes, the run-end table and all
  control. The ``p_ready`` path stays in the unit's logic with its own budget,
  and only its fanout into the wide registers is in the block.
- ``lrc_axi_out_ar_match`` and ``lrc_axi_out_aw_match`` hold the request
  register, the waiting copy of an AR, the window match, the burst rules, the
  match register and the translation adder behind it (``lrc_axi_out_match``
  with the settings of each channel). The route compares the translated page
  with the bus numbers of ``settings``, which would be a path from an input to
  an output, so it stays in ``lrc_axi_out_decode`` in the unit's logic.
- ``lrc_axi_out_park`` keeps its queue and TLP register. Its tag take
  follows the tag offer, ``park_expire`` and the drain in the same cycle, so
  the take is now decided in ``lrc_axi_out``. The block reads only
  ``ten_bit_tag_enable`` of the settings.

The issue stage of the read path, with the tag handshakes, stays in the
unit's logic, together with the write control, the write tickets, the route
of both decodes, the NP arbiter and the re-issue store.

The same hierarchical synthesis after the split gave the match stages and
the park below. The send stage of ``lrc_axi_out_write_data`` first took 16
separate selects of one DW out of 64, and the block came to 39,901 cells.
It now rotates the 64 DWs by the start DW in one shared rotator, and the
flow's synthesis step of the block alone gives the figure below.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Ports (bits)
     - Laid out in
   * - ``lrc_axi_out_write_data``
     - 28,062
     - 1,054
     - block
   * - ``lrc_axi_out_ar_match``
     - 11,957
     - 2,517
     - block
   * - ``lrc_axi_out_aw_match``
     - 11,078
     - 2,414
     - block
   * - ``lrc_axi_out_park``, with its queue
     - 11,182
     - 1,010
     - block
   * - everything else, counted by module
     - 36,969
     - 5,432 (unit ports)
     - unit

The last row counts the TLP queue of the read path with its payload
registers, which are only ever written with zeros (6,234 cells in all). A
flat synthesis can drop those registers, but the unit level has not yet been
synthesized with the four blocks as black boxes, so its own cell count is
not known.

Running
-------

.. list-table::
   :header-rows: 1

   * - Command
     - What runs
   * - ``make pnr``
     - Every unit, one at a time, with every core of the machine. Prints the table below and
       fails unless every unit is laid out clean.
   * - ``LRC_PNR_ONLY="lrc_cfg lrc_err" make pnr``
     - Only the named units. The table still covers every unit and reports
       the others from their last run.
   * - ``LRC_PNR_KEEP=1 make pnr``
     - Resumes each run after its last finished step, for a change that
       touches only later steps of the flow.
   * - ``LRC_PNR_TIMEOUT=14400 make pnr``
     - A limit of four hours per run of the flow (a block or the unit level), which is the default.
   * - ``LRC_PNR_CORES=4 make pnr``
     - Four cores per run.
   * - ``LRC_PNR_ONLY=lrc_dl_rx LRC_PNR_DRY_RUN=1 make pnr``
     - No layout. Prints the settings and flow steps of the unit and its
       blocks and checks the abstract files between them.
   * - ``LRC_PNR_TABLE=1 make pnr``
     - No layout. Prints the table from the last run of each unit.

Work folders are ``build/pnr/<unit>``, with ``pnr.log`` and ``result.txt``.
A run that stops or reaches its time limit is ``FAILED``, and so is a run
with a missing report or a figure that does not parse, a run whose port
delays were not tied to the clock tree, and a run whose DRC count differs
between the route metrics and the DRC report. A design with a ``rst_n`` port
and no recovery or removal path has no figure and fails. A block without a
reset input reports ``reset_port none`` and passes without them. A name in
``LRC_PNR_ONLY`` that is not a unit stops ``make pnr``.

A two-level unit is followed in the table by a row for each block that
``syn/layout.mk`` lists for it, whether or not the unit was run, read from
``build/pnr/<unit>/blocks/<block>``, with its own ``pnr.log``. Every block
of a unit is laid out even when one before it failed, and the unit level
runs only once all of them are routed. Otherwise the unit's row is
``FAILED (not run, a block was not routed)``. A block that was not started is
``FAILED (not run)``. The unit's row counts each block instance as one cell
with the area of the block's die, and its run time and memory include the
block runs.

Results
-------

The table is the one that ``make pnr`` prints. Slack is in picoseconds at
1.876 ns. WNS and TNS are setup at WC, hold is the worst hold slack at BC,
and the two register columns are the same checks for register-to-register
paths alone. Recovery is the worst recovery slack at WC and removal the worst
removal slack at BC, at the reset and set pins of the registers, and both
also count in the WNS and hold columns. Run time is the sum of the flow steps
on a machine shared by up to five layout runs, a synthesis and the tests,
with three cores per run, which made the times two to three times those of
an idle machine.

Every row is of this version. The four small units were laid out by
``LRC_PNR_ONLY="lrc_cfg lrc_err lrc_order lrc_regs" make pnr`` and the
blocks of ``lrc_dl_rx`` by ``LRC_PNR_ONLY=lrc_dl_rx make pnr``, before the
die sizing of ``scripts/pnr.sh``, which gives none of them another die. The
small units came out with the same cells, area and slack as in their runs
on earlier sources. The other block rows were laid out one block at a time
with the flow steps and die sizing of ``scripts/pnr.sh`` in the work folder
of their unit, and ``LRC_PNR_TABLE=1 make pnr`` printed them all from one
tree. Units and blocks that have no figures are left out here, and their
status is below the table.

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
     - Recovery
     - Removal
     - Unrouted
     - DRC
     - Time (min)
     - Memory (GB)
     - Result
   * - ``lrc_regs``
     - 21,062
     - 2,639.4
     - 16.3
     - 0.0
     - 0.0
     - 12.9
     - 340.2
     - 16.6
     - 391.6
     - 43.9
     - 0
     - 0
     - 62
     - 9.4
     - met
   * - ``lrc_cfg``
     - 6,318
     - 661.7
     - 14.3
     - 0.0
     - 0.0
     - 16.6
     - 892.4
     - 26.8
     - 558.2
     - 16.6
     - 0
     - 0
     - 18
     - 3.7
     - met
   * - ``lrc_err``
     - 11,147
     - 1,414.5
     - 15.0
     - 0.0
     - 0.0
     - 11.4
     - 597.7
     - 35.8
     - 479.1
     - 29.9
     - 0
     - 0
     - 58
     - 6.1
     - met
   * - ``lrc_order``
     - 8,005
     - 1,043.8
     - 11.0
     - 0.0
     - 0.0
     - 8.1
     - 158.7
     - 43.2
     - 493.9
     - 8.4
     - 0
     - 0
     - 34
     - 5.9
     - met
   * - ``lrc_dl_rx_frame`` (block of ``lrc_dl_rx``)
     - 14,002
     - 1,870.6
     - 44.4
     - 0.0
     - 0.0
     - 13.0
     - 523.9
     - 20.7
     - 562.8
     - 23.0
     - 0
     - 0
     - 64
     - 4.9
     - met
   * - ``lrc_crc32_lane`` (block of ``lrc_dl_rx``)
     - 14,202
     - 2,032.0
     - 40.8
     - 0.0
     - 0.0
     - 22.9
     - 601.4
     - 49.3
     - 869.4
     - 22.9
     - 0
     - 0
     - 38
     - 5.3
     - met
   * - ``lrc_dl_tx_insert`` (block of ``lrc_dl_tx``)
     - 17,271
     - 2,854.7
     - 42.9
     - 0.0
     - 0.0
     - 14.4
     - 1,026.1
     - 26.7
     - 827.9
     - 22.4
     - 0
     - 0
     - 53
     - 6.7
     - met
   * - ``lrc_rx_ecrc`` (block of ``lrc_rx_tl``)
     - 14,433
     - 2,022.8
     - 40.3
     - 0.0
     - 0.0
     - 23.2
     - 598.7
     - 50.2
     - 878.6
     - 23.2
     - 0
     - 0
     - 54
     - 5.4
     - met
   * - ``lrc_axi_out_ar_match`` (block of ``lrc_axi_out``)
     - 16,786
     - 2,307.3
     - 46.5
     - -186.3
     - -2,441.2
     - 6.7
     - 277.6
     - 43.2
     - 509.4
     - 16.6
     - 0
     - 0
     - 82
     - 5.3
     - FAILED (setup at WC, ports only)
   * - ``lrc_axi_out_aw_match`` (block of ``lrc_axi_out``)
     - 15,308
     - 2,119.8
     - 46.5
     - -372.4
     - -3,014.1
     - 12.0
     - 285.7
     - 44.0
     - 453.1
     - 27.1
     - 0
     - 0
     - 80
     - 6.2
     - FAILED (setup at WC, ports only)
   * - ``lrc_axi_out_park`` (block of ``lrc_axi_out``)
     - 10,441
     - 1,501.2
     - 41.0
     - 0.0
     - 0.0
     - 25.1
     - 672.8
     - 44.0
     - 839.8
     - 25.1
     - 0
     - 0
     - 31
     - 4.0
     - met

"Ports only" means that every failing path starts or ends at a unit port
and that the register-to-register paths meet setup and hold, as in the
synthesis notes. ``make pnr`` fails while any unit is not laid out clean.

The two match blocks of ``lrc_axi_out`` route clean and meet hold, and fail
setup at WC only on their ``matched_page`` outputs (-372.4 ps for AW and
-186.3 ps for AR, TNS -3,014.1 and -2,441.2 ps). The address translation
runs from the match register through its adder to the port (about 1.3 ns
after the clock in the AW run), and the block's output budget of half a
cycle leaves it too little time. The cut must move behind a register that
holds the translated page, or the translation must move into the unit's own
logic, which has not been done.

The units and blocks without a row stand as follows on this version:

.. list-table::
   :header-rows: 1

   * - Unit or block
     - Status
   * - ``lrc_dl_rx`` (unit level)
     - Stops in the clock tree step without the block clock alignment
       (DPL-0036). With it (Block clocks), ``LRC_PNR_KEEP=1
       LRC_PNR_ONLY=lrc_dl_rx make pnr`` on the routed blocks passed the
       clock tree step, and its global routing still had overflow after 22
       of 30 extra iterations when the run was stopped (KI-84).
   * - ``lrc_tx_out_fifo``
     - Not run on this version. Its sources have not changed since its clean
       run (18,810 cells, setup met at WC with 212.2 ps, hold 24.3 ps at BC,
       no DRC).
   * - ``lrc_tx_posted_data``
     - Global routing stopped with GRT-0232 in the incremental route after
       hold repair (Floorplan of ``lrc_tx_posted_data``). The ports four
       tracks apart have not been run.
   * - ``lrc_tx_tl`` (unit level)
     - Not run, its posted data block is not routed.
   * - ``lrc_dl_tx_buffer``
     - Setup at WC -155.2 ps on 391 endpoints after the clock tree (KI-112),
       stopped in global routing.
   * - ``lrc_dl_tx_lines``
     - Stopped in detailed routing (931 violations in its second
       optimization iteration). After global routing its worst setup slack
       was 0.4 ps.
   * - ``lrc_crc32_lane`` of ``lrc_dl_tx``, ``lrc_dl_tx`` (unit level)
     - Not run. The lane is the block that is clean in ``lrc_dl_rx``.
   * - ``lrc_rx_header``, ``lrc_rx_posted_ring``, ``lrc_rx_cpl_ring``,
       ``lrc_rx_tl`` (unit level)
     - Not run (16,500, 45,407 and 56,690 cells in the hierarchical
       synthesis).
   * - ``lrc_rx_store``
     - Not run, 136,378 cells, above the limit of one run.
   * - ``lrc_tag_table``, ``lrc_tag_read``
     - Not run, 138,971 and 239,984 cells, above the limit of one run.
   * - ``lrc_tag_write``, ``lrc_tag_tracker`` (unit level)
     - Not run.
   * - ``lrc_axi_in_write``
     - Stopped in detailed routing when the machine ran out of memory beside
       four other runs and the tests (10.7 GB at the time).
   * - ``lrc_axi_in_data``, ``lrc_axi_in_read``, ``lrc_axi_in`` (unit level)
     - Not run.
   * - ``lrc_axi_out_write_data``, ``lrc_axi_out`` (unit level)
     - Not run.

The runs of the four small units on this version gave the same cells, area,
slack and routing figures as their runs on earlier sources, and differ only
in run time and memory. The paths and trees below were read from the earlier
runs.

``lrc_regs`` routes with no DRC violation and meets all four checks. Its
worst setup path at WC, from the ``apb_req`` input to the ``cfg_request``
register, has 163.2 ps to spare. Its worst hold path at BC, from the
``cfg_settings`` input to its ``settings`` register, has 12.9 ps, and the
same path at WC 9.6 ps. The reset tree drives 3,510 reset and set pins, and
at WC the release reaches the last of them (the set pin of ``msi_base[26]``)
460.6 ps after the port, with 391.6 ps left for recovery. Removal at BC has
43.9 ps at ``settings[112]``. Hold repair added 914 buffers for 275 endpoints
after the clock tree (WC skew 81.7 ps) and none after global routing (WC
skew 62.5 ps), so the unit has 21,062 cells. The input reference
(``window_target[401]``) sees the clock after 118.2 ps at BC and 212.9 ps
at WC in the final report. On an idle machine the run took 32 minutes and 9.7 GB with four
cores. The run before it, with ``rst_n`` false-pathed and six cores, had
21,229 cells, 158.3 ps of setup slack and 9.3 ps of hold slack. The
``cfg_request`` outputs, which failed hold at BC by 117.9 ps with the fixed
port delays of an earlier run, pass in both.

``lrc_cfg`` routes with no DRC violation and meets all four checks. Its
worst setup path at WC, from the ``root_control`` register to the
``err_control`` output, has 163.0 ps to spare. The worst hold slack at BC is
the removal check at ``msi_request[84]`` (16.6 ps), and the worst hold path
of data, from the ``err_interrupt`` input to ``interrupt_seen``, has 21.3 ps.
The reset tree is the input buffer of ``rst_n`` and the buffers that
placement put on its 750 loads. At WC it reaches the last reset pin
(``cfg_settings[1839]``) 373.5 ps after the port, which leaves 558.2 ps for
recovery. Timing repair found no violation after the clock tree or after
global routing, so no buffer was added for hold, recovery or removal. After
global routing the reference registers were ``msi_request[63]`` for inputs
(123.8 ps at WC and 59.5 ps at BC in the final report) and
``cfg_settings[1910]`` for outputs, with a WC skew of 26.2 ps. The run took
18 minutes and 4.0 GB on an idle machine. The run before it, with ``rst_n`` false-pathed, had
6,300 cells, 170.6 ps of setup slack and 16.8 ps of hold slack.

``lrc_err`` also routes with no DRC violation and meets all four checks.
Its worst setup path at WC, from the ``quarantine_count`` input to the
state register, has 85.2 ps to spare, and its worst hold path at BC, from
the ``report`` input to its register, 11.4 ps. Hold repair after the clock
tree added 2,457 buffers for 1,212 endpoints, nearly all on input paths
into registers that the clock reaches later than the input reference
register (a WC skew of 55.9 ps after the clock tree and 36.9 ps after global
routing), and 4 more after global routing. One of them sits at the
``rst_n`` input, ahead of the reset tree of 1,614 pins. At WC the release
reaches the last reset pin (``storm_window[14]``) 450.5 ps after the port,
with 479.1 ps left for recovery, and removal at BC has 29.9 ps at
``report_q[946]``. The input reference (``report_q[904]``) sees the clock
after 96.0 ps at BC and 174.5 ps at WC in the final report. The run took
21 minutes and 6.3 GB on an idle machine. The run before it, with ``rst_n`` false-pathed, had
10,858 cells, 92.7 ps of setup slack and 16.7 ps of hold slack.

``lrc_order`` routes with no DRC violation and meets all four checks, with
the port budgets of this version of the SDC. Its worst setup path at WC,
from ``arrival_q`` to the ``arrival_stamp`` output, has 18.3 ps to spare,
and its worst hold path at BC, from the ``posted_head`` input to the
``write_request`` register, 8.1 ps. Register-to-register paths have
158.7 ps for setup and 43.2 ps for hold. Hold repair after the clock tree
added 579 buffers for 349 endpoints (WC skew 55.2 ps) and after global
routing 117 for 83 endpoints (WC skew 81.4 ps). Four of them sit at the
``rst_n`` input, ahead of the reset tree of 335 pins. Setup repair after
global routing left ``cpl_head_pop`` at -17.9 ps on the parasitics of global
routing, and on the routed parasitics of the final report every path
meets. At WC the release reaches
the last reset pin (``ido_table[63]``) 385.8 ps after the port, with
493.9 ps left for recovery. Removal at BC has 8.4 ps at ``ido_table[230]``,
whose clock arrives 64.2 ps after that of the input reference
(``ido_table[62]``, 71.3 ps at BC). The unit grew from 5,849 cells in
synthesis to 8,005, and the run took 18 minutes with 6.1 GB. The run before
it, with ``rst_n`` false-pathed and the port budgets of an earlier SDC, had
8,451 cells, 15.7 ps of setup slack and 28.3 ps of hold slack.

The ``lrc_dl_rx_frame`` block routes with no DRC violation and meets all
four checks. Its worst setup path at WC, from the ``link_rx_valid`` input to
``open_q[9]``, has 306.8 ps to spare, and its worst hold path at BC, from
``link_rx[331]`` to ``lane_data[305]``, 13.0 ps. Hold repair added 675
buffers for 486 endpoints after the clock tree (WC skew 40.4 ps) and 2 after
global routing (WC skew 32.7 ps). One of them sits at the ``rst_n`` input,
ahead of the reset tree of the 491 registers with a reset. At WC the release
reaches the last of them (``tlp_end[89]``) 367.9 ps after the port, with
562.8 ps left for recovery, and removal at BC has 23.0 ps at
``stream_valid``. The block came out at 14,002 cells on a die of
67.1 × 67.1 µm, in 21 minutes with 5.1 GB on an idle machine.

The ``lrc_crc32_lane`` block also routes with no DRC violation and meets all
four checks. Its worst setup path at WC runs from the ``in_seq`` input to the
first fold stage (``stage1_group[43]``) with 23.5 ps to spare, against the
input budget of half a cycle plus the WC skew (15.0 ps). In the unit
``in_seq`` comes from a register in ``lrc_dl_rx_frame``, and the unit level
times that path again through the block's timing model. The worst hold slack
at BC is the removal check at ``out_valid`` (22.9 ps), and the worst hold
path of data, from ``in_last`` to ``stage1_last``, has 34.7 ps. Only five
registers take the reset, and recovery at WC has 869.4 ps. Hold repair added
one buffer after the clock tree and none after global routing. The block came
out at 14,202 cells on a die of 72.7 × 72.7 µm, in 17 minutes with 5.6 GB on an idle machine,
and its abstract serves all three lanes of the unit.

Clock tree of ``lrc_dl_rx``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit level of ``lrc_dl_rx`` has stopped in the clock tree step in two
runs, both times when detailed placement could not place hold buffers
(DPL-0036). The earlier run, on earlier sources, left 32 buffers unplaced.
We read the database that it left (``4_1_error.odb``) again in OpenROAD with
the unit's SDC and the block abstracts:

- The step built one tree for the four block clock pins and one for the
  1,042 registers of the unit, and put four delay buffers ahead of the
  registers' tree to balance the two.
- The block pins were still reached late. At BC the clock reached
  ``u_frame/clk`` after 304.9 ps, through two buffers that drive long wires
  (117.5 and 82.0 ps), and the first register of the unit after 252.3 ps.
- The ``link_rx`` inputs go straight into the frame block. With a minimum
  delay of 20 ps after that first register they may change at 272.3 ps,
  while the block's timing model asks them to hold until 391.4 ps at BC.
  Hold repair found 558 endpoints of this kind (worst -116.3 ps), and the
  buffers it added crowd the block pins.
- The clock tree step alone, run again on the same placement with buffers
  at most 20 µm apart (``CTS_BUF_DISTANCE=20``) as a trial, cut the WC skew
  of the unit's registers to 63.4 ps, but the worst hold slack at the
  ``link_rx`` pins grew to -171.5 ps and detailed placement failed again.

The run of this version, with both blocks laid out again and the flow as
before the block clock alignment, built the same two trees (4 block pins,
1,042 registers) with 3 delay buffers. The macro tree reached the four block
pins through two levels over a sink region of 140 by 169 µm, with an average
wire of 366 µm to each pin. The input reference was ``u_dllp.event_q[57]``
(245.6 ps at BC), the latest register saw the clock after 540.9 ps at WC,
and the WC skew over all clock pins was 246.6 ps. Hold repair found 1,147
endpoints in violation (worst -122.1 ps), added 3,279 buffers and still left
-4.0 ps at ``u_frame/link_rx_valid``. Detailed placement then could not
place one of them (DPL-0036). Setup repair left -26.0 ps on the
``rx_stream`` outputs at that point.

We then ran the clock tree step alone on the placement of that run with the
block clock alignment, as a trial outside ``make pnr``:

- The alignment put 3 delay buffers ahead of the registers' subtree and 6 at
  the lane clock pins. It stopped at WC, where the worst block lag fell
  within one step. The block pins hang on long wires, whose delay is the
  same at both corners, while the registers' subtree is mostly cells, which
  are about twice as fast at BC, so at BC the blocks still lag.
- With the input reference at ``u_dllp.event_q[57]`` (275.3 ps at BC), the
  first register of the frame block saw the clock 17.7 ps later at WC and
  49.3 ps later at BC, and those of the lanes -0.9 to 27.7 ps later at WC
  and 21.1 to 53.1 ps later at BC.
- Hold repair found 1,020 endpoints in violation (TNS -8,677.8 ps against
  -24,451.3 ps without the alignment), added 1,921 buffers and reached
  +2.8 ps at ``u_frame/link_rx_valid``, short of the 10 ps margin.
- Detailed placement placed every cell, so the step passed. Setup repair
  left -27.3 ps on the ``rx_stream`` outputs, which the repair after global
  routing takes up again.

An earlier trial put the buffers for the lanes at the block origin instead
of at the clock pin and gave nearly the same figures (1,974 hold buffers,
+1.7 ps). The rest of the flow after the trial had not finished when these
notes were written, so the unit has no routed result.

The worst hold path before repair (-124.2 ps) runs from an input to
``settings_q[37]`` in the unit's own logic, whose clock arrives late in the
registers' subtree. The alignment does not change the skew inside that
subtree.

Runs
----

All runs below used the RTL of this version unless said otherwise.

- ``lrc_cfg`` with the reset release timed (``LRC_PNR_ONLY=lrc_cfg make
  pnr``): finished, in the table.
- ``lrc_cfg``, port delays tied to the clock tree after the clock tree step
  and after global routing, with ``rst_n`` false-pathed, on earlier sources:
  finished (6,300 cells, 43 minutes, 3.8 GB).
- ``lrc_cfg``, port delays tied to the clock tree after the clock tree step
  only: finished (6,300 cells, hold 16.9 ps at BC, setup met at WC, no DRC,
  12 minutes). It wrote the port delay report under an earlier name, so
  ``make pnr`` cannot print it, and the runs above replace it.
- ``lrc_err`` with the reset release timed (``LRC_PNR_ONLY=lrc_err make
  pnr``): finished, in the table.
- ``lrc_err``, port delays tied to the clock tree after the clock tree step
  and after global routing, with ``rst_n`` false-pathed, twice on earlier
  sources (the second ``LRC_PNR_ONLY="lrc_err lrc_regs" make pnr``, stopped
  once ``lrc_err`` had finished so that ``lrc_regs`` could run on more
  cores). Both finished with the same figures.
- ``lrc_regs`` with the reset release timed (``LRC_PNR_ONLY=lrc_regs make
  pnr``): finished, in the table.
- ``lrc_regs`` with the port delays tied to the clock tree and ``rst_n``
  false-pathed, twice, the second time with six cores
  (``LRC_PNR_CORES=6 LRC_PNR_ONLY=lrc_regs make pnr``): both finished with
  the same figures. Hold repair added 1,070 buffers for 281 endpoints after
  the clock tree (WC skew 87.0 ps) and 8 after global routing (WC skew
  50.1 ps). The clock arrivals spanned 141.5 ps (earliest at BC) to
  278.8 ps (latest at WC) after global routing, the kind of range that the
  fixed moves of the earlier run had charged as skew.
- ``lrc_regs``, with the port delays moved by fixed numbers (the earliest
  arrival over both corners and the latest over both corners, applied at
  both corners): finished. It routes with no DRC violation and meets setup
  at WC on every path (worst slack 0.3 ps). Hold fails at BC only on the
  ``cfg_request`` outputs (-117.9 ps on bit 37), because the output delay
  charged the WC latest arrival of 342.2 ps where the BC tree reaches the
  worst register after 122.2 ps. Cells 39,207, area 3,961.6 µm², 93 minutes,
  12.6 GB.
- ``lrc_cfg`` and ``lrc_err`` with the same fixed moves: finished. Both
  routed clean, met setup at WC and failed hold at BC only at output ports
  (``lrc_cfg`` -8.3 ps on ``cfg_settings``, ``lrc_err`` -45.3 ps on
  ``err_interrupt``).
- Earlier ``lrc_regs`` runs, on earlier sources: one stopped at pin
  placement with the 40 % utilization of synthesis (4,545 port bits need
  436 µm of die edge, the core gave 300 µm), which led to the pin-sized
  dies. One with port delays from the ideal clock stopped in the clock tree
  step, when hold repair reached the tool's buffer limit after 4,487 buffers
  with -44.9 ps left. Two more were stopped by hand, one when the move was
  found to add the new delays beside the old ones, one to give the machine
  to the smaller units.
- ``lrc_order`` with the reset release timed (``LRC_PNR_ONLY=lrc_order make
  pnr``): finished, in the table.
- ``lrc_order``, port delays tied to the clock tree after the clock tree
  step and after global routing, with ``rst_n`` false-pathed and earlier
  port budgets: finished (8,451 cells, 67 minutes, 6.2 GB).
- ``lrc_order`` on earlier sources, with the fixed moves: stopped in global
  routing. After the clock tree step its worst setup slack was -906.0 ps, on
  the port path from ``arrival`` to ``arrival_stamp`` (-798.4 ps in
  synthesis). The sources now register ``arrival`` first.
- ``lrc_dl_rx`` with the reset release timed (``LRC_PNR_ONLY=lrc_dl_rx
  LRC_PNR_CORES=4 make pnr``): both blocks finished, in the table. The run
  was stopped in the unit's synthesis, so the unit level has no result.
- ``lrc_dl_rx``, two-level with ``lrc_dl_rx_frame`` and ``lrc_dl_rx_check``
  as blocks: did not finish and left no figures, and its work folder was not
  kept. With the three LCRC lanes in its own logic the unit level would have
  had about 55,000 cells (split above), and its netlist would have carried
  the parameter list of the frame's black box, which OpenROAD does not read.
- ``lrc_dl_rx`` on this version with the flow before the block clock
  alignment (``LRC_PNR_ONLY=lrc_dl_rx LRC_PNR_CORES=3 make pnr``): both
  blocks routed with the cells and slack of the table (the LCRC lane in 37
  minutes, the frame block in 64 on a loaded machine). The unit level
  stopped in the clock tree step (DPL-0036, one hold buffer not placed), see
  Clock tree of ``lrc_dl_rx``.
- ``lrc_dl_rx``, two-level with ``lrc_crc32_lane`` and ``lrc_dl_rx_frame`` as
  blocks (``LRC_PNR_ONLY=lrc_dl_rx make pnr``), three times on earlier
  sources with ``rst_n`` false-pathed. Each run laid out both blocks again,
  and they finished every time (23 and 28 minutes in the last one).
  The unit level failed three times: twice in the power grid step
  (PDN-0006 with the blocks routed up to M7, PDN-0351 with the flow's grids
  for blocks), and once in the clock tree step with the blocks' own grid on
  M5 and a core margin of 2.5 µm (see Clock tree of ``lrc_dl_rx``).

- ``lrc_tx_tl`` (``LRC_PNR_ONLY=lrc_tx_tl LRC_PNR_CORES=4 make pnr``), with
  the port delays tied to the first and last clock pin of any register:
  ``lrc_tx_out_fifo`` finished clean, in the table (26 minutes, 6.5 GB).
  ``lrc_tx_posted_data`` stopped in the clock tree step (DPL-0036, two hold
  buffers not placed). Its earliest and latest clock pins were those of
  SRAM macros (288.5 and 562.8 ps at WC, skew 274.4 ps), so every output
  hold check asked for the insertion of the latest macro, and 514 hold
  buffers left -176.4 ps on ``write_ready`` with 2,965 endpoints in
  violation. The port delays have since been tied to flip-flops only
  (``syn/layout_cts.tcl``), because the registers across a port in the
  full design are flip-flops. The units laid out before have no macros and
  pick the same pins as before.
- ``lrc_tx_tl`` again with the flip-flop references. A first try matched no
  macro, because it looked up the instances by their escaped names, and
  stopped the same way. The second ran:
  ``lrc_tx_out_fifo`` finished with the figures in the table, and
  ``lrc_tx_posted_data`` passed the clock tree step (references at 256.4 and
  457.2 ps, 1,373 hold buffers, hold met within the 10 ps margin) but
  failed global routing with congestion (GRT-0116, 66,819 overflows, M2 and
  M3 about 54 % used) on a die at 40 % utilization with routing up to M5.
  After the clock tree its worst setup path was -591.7 ps on
  ``write_ready``, which follows the ``read`` input through a few gates
  and gets no time under the half-cycle default on both ports.
- ``lrc_axi_out`` on earlier sources, with ``lrc_axi_out_park`` as its only
  block: the block stopped in pin placement on a core at 40 % utilization.
  It had 3,114 port bits, most of them the whole ``settings`` port. That
  block also had paths from its tag offer and expiry inputs to its take
  outputs, which the split above removes.
- ``lrc_axi_out_park`` of this version, alone with three cores: finished,
  in the table. Its 1,010 port bits fit the core at 40 % utilization. Setup
  at WC has 225.9 ps to spare on the worst port path, and hold at BC 25.1 ps,
  the removal check of the queue count. The clock reached the registers
  between 103.5 ps (earliest over both corners) and 199.3 ps (latest), with
  a WC skew of 23.7 ps.

- ``lrc_axi_in`` (blocks ``lrc_axi_in_write``, ``lrc_axi_in_data`` and
  ``lrc_axi_in_read``): not laid out. Only the flow's synthesis step of each
  block and the hierarchical synthesis of the unit were run (Split of
  ``lrc_axi_in``).
- ``lrc_tx_posted_data`` alone, with the read registered inside the FIFO
  and the banks placed against the sides of a die of 172.8 × 151.2 µm
  (flow targets of the block run, three cores): global routing had no
  overflow and the clock tree step no setup violation (WC skew 124.2 ps,
  2,034 hold buffers), but the incremental route after the hold repair of
  global routing stopped with GRT-0232 near the ``write_data`` pins (see
  Floorplan of ``lrc_tx_posted_data``).
- ``lrc_dl_tx`` blocks, one at a time with three cores, laid out the way
  ``scripts/pnr.sh`` lays out a block. ``lrc_dl_tx_insert`` finished clean
  (53 minutes, 6.7 GB), with 142.6 ps of setup slack at WC on a port path
  and a WC skew of 31.8 ps. ``lrc_dl_tx_buffer`` took a die of 193.95 µm
  from the 40 % utilization, and the flow's macro placer needed 22 minutes
  for its eight ring RAM macros. After the clock tree its worst setup path
  at WC was -155.2 ps, with 391 endpoints in violation, all of them write
  data pins of the ring RAM macros. The path runs from a ``slot_data``
  input through the write-back line select and the SECDED encoder (about
  870 ps with the wires), and the input delay already holds half a cycle
  plus the block's skew of 149.7 ps. The clock tree also left the macro
  clock pins slow, four macros on one buffer with slews up to 697 ps. The
  run was stopped in global routing, and hold after the clock tree was
  -3.1 ps on a macro data pin.

In the ``lrc_regs`` runs on earlier sources, setup failed on the APB write
paths, from ``apb_req`` to the bridge registers (``msi_base``,
``window_base``, ``window_limit``, ``window_target``): -174.6 ps after
detailed placement, on about 1,500 endpoints, where synthesis had 338.2 ps
to spare. The RTL now registers the APB request and decodes bridge register
accesses from that register one cycle later (``lrc_regs`` notes, APB
sequence). In ``LRC_SYNTH_ONLY=lrc_regs make synth`` of this version, the
worst input path into a register runs from ``ecc`` to a CORRECTED count
(530.5 ps to spare), the worst APB input path ends at ``cfg_request``
(557.4 ps), and the decode paths from the request register have 1,113.7 ps
to spare.

- ``lrc_tag_tracker``, the flow's synthesis step alone with
  ``SYNTH_MINIMUM_KEEP_SIZE=0``: 425,256 cells in 20 minutes and 1.3 GB, on
  the sources with the write engine's answer ends registered. The port paths
  of its parts were timed from that netlist (Split of ``lrc_tag_tracker``).
  ``LRC_PNR_ONLY=lrc_tag_tracker LRC_PNR_DRY_RUN=1 make pnr`` passes with the
  present blocks.

Not run: the two-level runs of the large units other than ``lrc_dl_rx``, and
any layout of the present ``lrc_tag_tracker`` blocks or of ``lrc_tag_table``.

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
  one MSI. The checks are those of the top-level tests. From the end of
  reset the test also samples the control outputs and the link requests on
  every cycle and fails in the first cycle in which one of them is unknown,
  because the bus monitors and the link driver take an unknown valid, ready
  or request as low, and a read waiting on an unknown RVALID would run to
  its watchdog.

The netlist run differs from the RTL run in these points, and in no other:

- The testbench top is the Yosys copy of ``lrc_tb_top.sv`` described above,
  because Icarus does not read the package types. Verilator reads the
  original.
- Every register and macro word starts unknown. Verilator starts them at
  random values (``--x-initial unique``), which hides a value read before it
  is written, so only the netlist run can show one.
- The cells are simulated with zero delay, and the macros use the same
  models in ``rtl/sim`` as the RTL run.
- AXI leaves the RDATA and WDATA bytes outside the lanes of a transfer
  undefined, and data registers without reset keep them unknown on the
  netlist. The test takes such bytes as zero and fails on an unknown byte in
  a lane that the transfer uses, or in any lane of a read longer than one
  beat. On the RTL these bytes are known and the check never acts.
- ``reset_known`` requires an unknown output before reset on Icarus only.

The link comes up with ``UPDATEFC_PERIOD`` at its default and the device
model that leaves FC_INIT2 only on the root port's InitFC2 set, as in the
top-level tests, so the link bring-up is the same in both runs.

``LRC_GATE_UNIT=lrc_regs make gate`` checks one unit netlist alone. Every
input is held at zero, the test first shows that outputs are unknown before
reset, and then that every output bit is known after 16 cycles of reset.
Payload fields from registers without reset, each next to a valid of its own,
are exempt. ``dv/gate/cocotb_gate_unit.py`` lists them by field, so the W
and AR payloads of ``m_axi_req`` are exempt but their valid and ready bits
are checked, and the check names the unknown bit ranges of every output.
``python dv/gate/gate_runner.py --rtl`` runs the tests of ``cocotb_gate.py``
on the RTL in Verilator, to check the tests themselves.

A missing netlist stops ``make gate`` with the list of the missing files.
A run that does not finish within ``LRC_GATE_TIMEOUT`` seconds (24 hours by
default) fails.

Gate-level runs
~~~~~~~~~~~~~~~

We ran ``make gate`` on the netlists of the ``make synth`` runs below, each
with the RTL and the ``dv/top`` testbench of its own version. The ``dv/gate``
tests were those of this version, except that in the oldest run the control
watch failed the test only at its end. The cells linked are the sum of the
``make synth`` counts of the unit netlists and the glue.

.. list-table::
   :header-rows: 1

   * - Netlists
     - Cells linked
     - ``reset_known``
     - ``smoke``
   * - Version with the spare ring line, the sparse write pause and the
       answer planner's one-beat pieces (the present one)
     - 1,187,280
     - passed in 217 cycles
     - failed in cycle 1,541, unknown ``s_axi_rvalid`` in the first MMIO
       read (KI-129), before and after the planner's link change
   * - Version with the configuration rules, the reservation per read and
       the gated completion ring rows
     - 1,178,303
     - passed in 217 cycles
     - passed in 1,740 cycles
   * - Version with the ``deadline`` reset of the ticket lists and the
       record bypass change, the tag tracker synthesized again
     - 1,140,152
     - passed in 217 cycles
     - passed in 1,740 cycles
   * - Version with the ``deadline`` reset of the ticket lists
     - 1,140,087
     - passed in 217 cycles
     - passed in 1,740 cycles
   * - Version before the completion lookahead from ``lrc_rx_tl`` to the tag
       tracker (``cpl_ahead``)
     - 1,108,558
     - passed in 217 cycles
     - failed in cycle 296, unknown ``s_axi_rvalid``

``python dv/gate/gate_runner.py --rtl`` passed both tests on the RTL in
Verilator, ``reset_known`` in 217 cycles and ``smoke`` in 1,740 cycles.

In the present version the link came up in cycle 104, the registers were
set by cycle 284 and the enumeration matched by cycle 1,452, as before. The
MMIO write was answered, and ``s_axi_rvalid`` went unknown during the read
that follows it (KI-129). The answer planner then stopped asking the tag
table for links that were never written, and the tag tracker was
synthesized again (``LRC_SYNTH_ONLY="lrc_tag_tracker lrc_top" make synth``).
``make gate`` on those netlists failed in the same cycle on the same output.

The two passing ``smoke`` runs went alike. The link came up in cycle 104 and
the registers were set by cycle 284. The enumeration through ECAM matched the
device model by cycle 1,452, the MMIO write and read of 64 bytes were checked
by cycle 1,558, and the DMA write and the MSI by cycle 1,640. No R or W beat
had unknown bytes in the lanes outside its transfer, so that exemption never
acted. The control outputs were known on every cycle.

Each unit netlist of the version with the ``deadline`` reset and the record
bypass change also passed the reset check alone
(``LRC_GATE_UNIT=<unit> make gate``), see the table below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Output bits unknown before reset
     - Output bits known after reset
   * - ``lrc_axi_in``
     - 83,754
     - 1,497 of 1,696
     - 314, the rest exempt payload
   * - ``lrc_dl_tx``
     - 163,997
     - 548 of 699
     - 164, the rest exempt payload
   * - ``lrc_tx_tl``
     - 69,417
     - 896 of 915
     - 180, the rest exempt payload
   * - ``lrc_rx_tl``
     - 263,496
     - 2,994 of 3,154
     - 877, the rest exempt payload
   * - ``lrc_tag_tracker``
     - 382,702
     - 1,033 of 1,057
     - 524, the rest exempt payload
   * - ``lrc_axi_out``
     - 83,234
     - 1,087 of 1,878
     - 957, the rest exempt payload
   * - ``lrc_dl_rx``
     - 62,838
     - 836 of 985
     - all
   * - ``lrc_order``
     - 5,849
     - 685 of 688
     - 42, the rest exempt payload
   * - ``lrc_err``
     - 5,553
     - 41 of 44
     - all
   * - ``lrc_regs``
     - 14,210
     - 1,980 of 2,334
     - all
   * - ``lrc_cfg``
     - 5,089
     - 491 of 2,327
     - all

The AR address and length of ``lrc_axi_in`` are now unknown after reset,
because the AR queue holds them in registers without reset. They are exempt
like the W payload, and ``ar_valid`` is checked.

Unknown values on the earlier netlists
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Two sources of unknown values stopped ``smoke`` on the netlists of the
version before the completion lookahead. Both read storage that was never
written, under a control bit that makes the RTL ignore the value, and in
both the synthesized gates let the unknown value through in simulation. By
reasoning neither affects silicon, because the RTL result is the same for
any value of the storage.

The first was the ``expired`` register of slot 0 in the read ticket list of
the tag tracker (``u_read.u_order.u_list``, ``lrc_id_order``). It was
unknown from reset while ``live[0]`` was low, because ``deadline`` had no
reset. When the first ECAM read took slot 0 in cycle 288, the unknown value
passed into the expiry walk, the timeout report and the quarantine flags,
and ``s_axi_rvalid`` went unknown in cycle 296. The gates of the ``expired``
cone were not traced. Both ticket lists now reset ``deadline``, and the run
on the netlists with that reset passed.

With ``expired`` of both ticket lists forced low on the same netlists, as an
experiment and not as a pass, the first two ECAM reads returned known data
(``0x56781234`` for the ID register), and ``link_disable_req`` went unknown
in cycle 366, during the third ECAM read. Waveforms of the unit boundaries,
``lrc_err`` and the tag tracker from cycle 308, and then of the arrival
records of the tag table (``u_table.u_records``, ``lrc_tag_table_records``)
for cycles 334 to 339, traced it to those records:

- The records sit in a register file of 1,024 rows, and the head row of the
  next cycle is read on every cycle, also while the list is empty and the
  row was never written. The RTL ignores that row then, because ``pop``
  needs a record in the list.
- In cycle 336 the completion of the second ECAM read was pushed into the
  empty list. The bypass select of the next cycle compares the tail with the
  head pointer plus ``pop``. In the gates of that compare the empty list
  does not mask the unknown row, so the select went unknown at the end of
  that cycle.
- From cycle 337 ``pop``, the head pointer and the completion ring free
  pointer (``cpl_ring_free_ptr``) were unknown. ``lrc_rx_tl`` checks every
  arrival against that pointer, so the arrival of the third completion was
  unknown in cycle 361. Then the error report of ``lrc_rx_tl``, the release
  from ``lrc_order`` and the quarantine count of the tag table went
  unknown. The error report and the quarantine count feed the containment
  trigger of ``lrc_err``, and its drain state went unknown, which
  ``link_disable_req`` shows.

The first record, pushed in cycle 309 at head 0, did not go unknown, and the
netlists of the version with the ``deadline`` reset passed with the same
RTL of the records, so the effect depends on the gates that synthesis
chooses and on the pointer values. The records now select the bypass
register while the list is empty, reset the select high and load the
register only with pushed records, so the head record is known from reset on
whatever the gates. By reasoning the outputs of ``lrc_tag_table_records``
are the same as before in every cycle, because the select differs only while
the list is empty, and ``pop`` is low then. The unit tests of
``dv/unit/outbound``, the two tag table proofs and the top-level tests pass
with the change, and so does ``make gate`` with the tag tracker synthesized
again.

Cost of the full design
~~~~~~~~~~~~~~~~~~~~~~~

The figures are from the passing ``make gate`` run on the netlists with the
``deadline`` reset, on a shared machine with eight cores.

.. list-table::
   :header-rows: 1

   * - Step
     - Figure
   * - Compile (``iverilog``)
     - 118 s
   * - Load of ``sim.vvp`` before the first test
     - about 67 s
   * - Simulation
     - 2.2 to 2.7 cycles per second
   * - ``reset_known``
     - 217 cycles in 80 s
   * - ``smoke``
     - 1,740 cycles in 657 s
   * - Whole run
     - 15 min 22 s, largest resident size 12.2 GB (the compile)
