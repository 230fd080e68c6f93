Synthesis
=========

The design is synthesized with the OpenROAD flow scripts on the ASAP7
platform and timed with OpenSTA on the synthesized netlist, before placement,
at the slow (WC) corner. The target is the core clock of 1.876 ns
(``core_clock``, 1876 ps), and it is never relaxed to make a path pass.

The full design is too large for one synthesis run, so ``make synth`` builds
it bottom-up. Every unit is synthesized alone, with the default configuration
that ``lrc_top`` passes down, from one config (``syn/config.mk``) and one SDC
(``syn/constraint.sdc``). The glue of ``lrc_top`` (the reset synchronizer and
the merge of the AXI responses) is synthesized with the eleven units as black
boxes. OpenSTA then links the glue and the unit netlists into the full design,
so that paths between units are timed as in a flat netlist.

Flow
----

- Yosys reads the sources with the slang frontend and maps them to the RVT
  cells of the SS corner. The SRAM macros of the platform are black boxes.
- ABC runs the flow's speed script with the clock period as its delay target.
- ``lrc_tag_tracker`` is synthesized with its hierarchy kept
  (``SYNTH_HIERARCHICAL``, set for that unit alone in ``syn/config.mk``).
  Submodules above the platform's minimum size (1,000 NAND2 equivalents)
  keep their boundaries and ABC maps each of them on its own. Paths through
  the boundaries are timed as in a flat netlist but not optimized across
  them.
- ``syn/blackbox_units.tcl`` turns the units into black boxes for the glue run.
  It is loaded through the flow's canonicalize hook.
- ``syn/timing.tcl`` reads the SS libraries and the netlists, applies the SDC
  and reports worst and total negative slack, the number of failing
  endpoints, and the worst paths. It lists one path per pair of start and end
  signals. For a netlist with kept hierarchy, ``timing.log`` also lists the
  worst register-to-register paths that end in each top-level submodule
  (lines starting ``lrc_module``).
- The clock is ideal and there is no wire load, so the figures leave out wire
  delay and clock skew. Recovery and removal checks are off, because the reset
  nets are not buffered before placement. Only data pins are timed. For the
  same reason, paths from the reset synchronizer to data pins of the full
  design are left to layout, as those from ``rst_n`` are in a unit's own run.

.. list-table:: Constraints
   :header-rows: 1

   * - Item
     - Value
   * - Clock
     - ``core_clock`` on ``clk``, 1876 ps
   * - Input delay
     - 938 ps maximum, 20 ps minimum, on every input except ``rst_n``, unless
       the port has a budget of its own below
   * - Output delay
     - 938 ps maximum, 20 ps minimum, on every output, unless the port has a
       budget of its own below
   * - False path
     - from ``rst_n``, which is asynchronous and synchronized by
       ``lrc_rst_sync``

The same SDC is applied to each unit alone, and layout will read it unit by
unit. Half a cycle on each side leaves no time for a path that runs from a
unit input to a unit output without a register, and little for a deep path
that starts or ends at a port. The units therefore register the drain at
their inputs (and ``lrc_dl_tx``, ``lrc_dl_rx`` and ``lrc_rx_tl`` their
settings), ``lrc_dl_rx`` sends the completion lookups from a register, and
``lrc_cfg`` sends the vendor capability request from one.

A net between two units that still cannot be split half and half gets its own
budget. The SDC picks the design by the name that ``current_design`` returns
and gives each such port a maximum delay, with its reason in a comment. The
driver's output delay and the receiver's input delay on one net add up to at
most 1876 ps. Every minimum delay stays at 20 ps. ``lrc_top`` keeps the
defaults, because its unit ports are internal nets. The splits were taken from
the unit runs, because the full design has no timing yet. ``make synth``
still marks a unit whose only failures start or end at a port as ``ports
only``.

.. list-table:: Unit port budgets (maximum delays in ps)
   :header-rows: 1
   :widths: 26 22 22 30

   * - Net
     - Driver, output delay
     - Receiver, input delay
     - Reason
   * - ``settings``
     - ``lrc_regs``, 1250
     - every other unit, 626
     - driven from registers and changed only by software, but one register
       drives 108 outputs before buffering
   * - ``cfg_request`` to ``apb_request``
     - ``lrc_regs``, 1501
     - ``lrc_cfg``, 375
     - driven from a register
   * - ``vsec_request``
     - ``lrc_cfg``, 1501
     - ``lrc_err``, 375
     - driven from a register
   * - ``vsec_rdata``, ``err_interrupt``
     - ``lrc_err``, 1501
     - ``lrc_cfg``, 375
     - driven from registers
   * - ``err_control``
     - ``lrc_cfg``, 1501
     - ``lrc_err``, 375
     - driven from registers
   * - ``rx_valid``, ``rx_stream``, ``rx_verdict``
     - ``lrc_dl_rx``, 1501
     - ``lrc_rx_tl``, 375
     - check stage registers of ``lrc_dl_rx``
   * - ``cpl_lookup``
     - ``lrc_dl_rx``, 1501
     - ``lrc_tag_tracker``, 375
     - lookup register of ``lrc_dl_rx``
   * - ``dl_state``, ``dllp_request``, ``acknak_received``,
       ``tx_credit_limit``
     - ``lrc_dl_rx``, 1501
     - ``lrc_dl_tx``, ``lrc_tx_tl``, ``lrc_cfg``, ``lrc_regs``, 375
     - output registers of ``lrc_dl_rx``
   * - ``msi_request``
     - ``lrc_cfg``, 1501
     - ``lrc_axi_in``, 375
     - driven from a register
   * - ``read_buffer_read``
     - ``lrc_tx_tl``, 1501
     - ``lrc_axi_in``, 375
     - issue stage registers
   * - ``dma_cpl_valid``, ``dma_cpl``
     - ``lrc_axi_in``, 1501
     - ``lrc_tx_tl``, 375
     - driven from registers
   * - ``cpl_request_valid``
     - ``lrc_rx_tl``, 1501
     - ``lrc_tx_tl``, 375
     - head valid of the reject queue
   * - ``cpl_match``
     - ``lrc_tag_tracker``, 876
     - ``lrc_rx_tl``, 1000
     - lookup register, register file read and compares in the tracker,
       714 ps to the check stage registers of ``lrc_rx_tl``
   * - ``posted_ring_read_ready``, ``cpl_ring_read_ready``
     - ``lrc_rx_tl``, 400
     - ``lrc_axi_in``, ``lrc_tag_tracker``, 1476
     - formed from the write stage of the ring (1448 ps), only registered by
       the reader
   * - ``receive_empty``
     - ``lrc_rx_tl``, 290
     - ``lrc_err`` (``drain_status``), 938
     - not read by ``lrc_err``, and ``order_idle`` runs on to it (641 ps)
   * - ``posted_head_valid``, ``posted_head``
     - ``lrc_rx_tl``, 1040
     - ``lrc_order``, 836
     - queue head (826 ps), popped in the same cycle (536 ps in
       ``lrc_order``)
   * - ``np_head_valid``, ``np_head``, ``np_head_stamp``
     - ``lrc_rx_tl``, 1426
     - ``lrc_order``, 450
     - queue head (365 ps), popped in the same cycle
   * - ``cpl_head_valid``, ``cpl_head``, ``cpl_head_stamp``
     - ``lrc_rx_tl``, 1376
     - ``lrc_order``, 500
     - queue head (460 ps), popped in the same cycle
   * - ``posted_head_pop``
     - ``lrc_order``, 489
     - ``lrc_rx_tl``, 1387
     - 479 ps from the pop to the queue registers
   * - ``write_ready``
     - ``lrc_axi_in``, 1176
     - ``lrc_order``, 700
     - at most 663 ps in ``lrc_axi_in``, runs on to ``posted_head_pop``
   * - ``np_head_pop``, ``cpl_head_pop``
     - ``lrc_order``, 376
     - ``lrc_rx_tl``, 1500
     - up to 293 ps from the pop to the queue registers
   * - ``arrival``
     - ``lrc_rx_tl``, 250
     - ``lrc_order``, 1626
     - 1433 ps from the ring room check to the arrivals, only registered by
       ``lrc_order``
   * - ``arrival_stamp``
     - ``lrc_order``, 1026
     - ``lrc_rx_tl``, 850
     - formed from the arrival register and the requester ID table (733 ps),
       written into the completion queue front and through the ECC encoder of
       its delayed RAM write
   * - ``cpl_head_late``
     - ``lrc_rx_tl``, 1501
     - ``lrc_order``, 375
     - compare of completion queue registers

Running
-------

.. list-table::
   :header-rows: 1

   * - Command
     - What runs
   * - ``make synth``
     - Eleven unit runs and the glue run, two at a time, then the timing of
       the full design. Prints a table of cells, area and slack per unit and
       for the full design, and the worst paths.
   * - ``LRC_SYNTH_JOBS=4 make synth``
     - The same, four runs at a time.
   * - ``LRC_SYNTH_ONLY="lrc_rx_tl lrc_order" make synth``
     - Brings only the named designs up to date. The table still covers every
       design and reports the others from their last run.
   * - ``LRC_SYNTH_TIMEOUT=10800 make synth``
     - The same as ``make synth``, with a limit of three hours per run (two
       hours by default).

Work folders are ``build/syn/<design>``, with ``synth.log``, ``timing.log``
and ``result.txt`` in each. A run that fails or reaches its time limit is
reported as ``FAILED``, and so is the full design when a unit is missing or
a unit netlist does not match the glue. ``make synth`` fails when any run
failed, when a unit misses the target on a register-to-register path, or when
the full design misses it.

Each unit is synthesized from the files that its own hierarchy uses, which
slang lists (``--depfile-trim``) before the run, so the flow reuses a unit's
netlist until one of those files changes. The glue reads every file. The flow
refuses any memory of more than 4,096 bits that is left in flops, so larger
storage goes through ``lrc_ram`` (SRAM macros) or ``lrc_regfile`` (register
file macros).

Why the units are run separately
--------------------------------

A flat run of ``lrc_top`` hands ABC one module of 782,009 generic gates, and
the speed script did not finish in 90 minutes. Synthesizing the units
separately lets several of them run at a time and keeps each ABC problem to
one unit. ABC is slowest on wide flop tables read through multiplexers, which
is why the transmit header queues, the read piece queue and the tag tracker's
request fields and read tickets were moved into register files.

Results
-------

The figures below are at the slow corner, with the speed script and the flop
array limit of the flow (4,096 bits), and the slack is in picoseconds. The
units of this round (``lrc_axi_in``, ``lrc_dl_tx``, ``lrc_tx_tl``,
``lrc_rx_tl``, ``lrc_dl_rx``, ``lrc_order``, ``lrc_err``, ``lrc_regs`` and
``lrc_cfg``) were synthesized with ``LRC_SYNTH_ONLY`` and timed alone with
``syn/timing.tcl`` under the unit port budgets. The times are wall-clock
minutes on a shared machine. The ``lrc_rx_tl`` run stopped after its netlist,
in the flow step that reads the SDC, on an earlier version of the SDC, and its
netlist was then timed with ``syn/timing.tcl``. ``lrc_tag_tracker``,
``lrc_axi_out``, ``lrc_tx_tl`` and ``lrc_order`` were then run again with
``LRC_SYNTH_ONLY`` from one later version of the sources, with the rework of
the tracker storage, the answer engine and the read path of ``lrc_axi_out``
merged, and the final SDC. The same-ID hand-over of the read pick in
``lrc_tag_order`` came after that run and is not in the tracker's figures.
The ``lrc_tag_tracker`` storage rework alone, before the answer engine
changes were merged, reached -337.1 ps register to register (49 levels,
``u_read.req_slot`` to ``u_table.u_release.query_released``).

.. list-table::
   :header-rows: 1

   * - Design
     - Cells
     - Area (µm²)
     - WNS (ps)
     - TNS (ps)
     - Failing endpoints
     - Register WNS (ps)
     - Time (min)
     - Result
   * - ``lrc_axi_in``
     - 81,040
     - 23,832.6
     - 37.2
     - 0.0
     - 0
     - 776.5
     - 12
     - met
   * - ``lrc_dl_tx``
     - 161,641
     - 35,073.8
     - 2.0
     - 0.0
     - 0
     - 280.5
     - 30
     - met
   * - ``lrc_tx_tl``
     - 70,317
     - 17,268.3
     - -147.7
     - -147.7
     - 1
     - 646.9
     - 13
     - missed at a port
   * - ``lrc_rx_tl``
     - 258,472
     - 70,792.3
     - 7.0
     - 0.0
     - 0
     - 150.2
     - 43
     - met
   * - ``lrc_tag_tracker``
     - 320,551
     - 47,517.2
     - -1,481.7
     - -5,273,861.9
     - 14,525
     - -548.3
     - 20
     - missed
   * - ``lrc_axi_out``
     - 79,126
     - 10,555.9
     - -354.3
     - -1,021.8
     - 5
     - 467.0
     - 4
     - ports only
   * - ``lrc_dl_rx``
     - 63,056
     - 8,765.1
     - 180.8
     - 0.0
     - 0
     - 980.9
     - 10
     - met
   * - ``lrc_order``
     - 6,440
     - 903.0
     - -601.4
     - -148,176.1
     - 271
     - 853.9
     - 1
     - missed at a port
   * - ``lrc_err``
     - 5,553
     - 1,012.7
     - 214.8
     - 0.0
     - 0
     - 883.7
     - 1
     - met
   * - ``lrc_regs``
     - 14,117
     - 2,133.6
     - 63.6
     - 0.0
     - 0
     - 1,257.0
     - 3
     - met
   * - ``lrc_cfg``
     - 5,089
     - 629.0
     - 230.6
     - 0.0
     - 0
     - 1,274.5
     - 1
     - met

Seven of the nine units of this round meet 1.876 ns alone, port paths
included. ``lrc_tx_tl`` misses on one endpoint, from ``p_tlp`` of
``lrc_axi_out`` through the qualification of a posted head that enters an empty
queue (20 levels, 1086 ps after the port). The split of that net needs the
time at which ``lrc_axi_out`` drives ``p_tlp``, which its own run has to
give. ``lrc_order`` misses only on the arrival paths described below, and
meets the clock by 14.8 ps without them.

The ``lrc_tag_tracker`` row comes from a later run of that unit alone
(``LRC_SYNTH_ONLY=lrc_tag_tracker make synth``) on the sources with the
reworked tag table, so it is not from the same version as the other rows.
With its hierarchy kept the run took 17 to 33 minutes in three runs on a
shared machine: coarse synthesis about 4 minutes, then ABC submodule by
submodule, longest on ``lrc_tag_order`` and ``lrc_tag_table``. Flat runs had
not finished ABC in 50 and 98 minutes.

The tracker misses the clock on register-to-register paths (known issue
KI-29). Its worst paths end at the 256-to-1 selections of the tag table on
``r_query_tag`` (``complete_q``, ``split_q``, the released flag, the status
and ring base register files). The answer planner of ``lrc_tag_read`` forms
that tag in the same cycle, from its own request slot (-337.1 ps, 49 levels)
or from the release through ``complete_valid``. The table's part of these
paths was shortened in two runs of ``LRC_SYNTH_ONLY=lrc_tag_tracker make
synth``:

.. list-table::
   :header-rows: 1

   * - Run
     - Register WNS (ps)
     - Worst register path
   * - reworked table
     - -1,040.8
     - release through the planner's timeout port into the quarantine count
       (59 levels), which added a population count over 256 tags
   * - quarantine count from the two timeout slots
     - -577.4
     - release through the planner into the released flag of the queried tag
       (56 levels)
   * - release decisions formed per tag and picked by the release tag
     - -337.1
     - planner request slot through the queried tag into the released flag
       (49 levels)

Paths that start and end inside the answer engine, where the paths of known
issue KI-45 lie, meet the clock in the last run. The worst ones that end in
``lrc_tag_read`` or ``lrc_tag_order`` are listed per submodule in
``timing.log``. They start at ``u_read.req_slot`` and end at the ticket
bypass (+121.5 ps, 38 levels), the queried tag (+132.4 ps), the bypass valid
flag (+133.5 ps) and the ticket register file read (+164.2 ps).


The worst path of every unit and its worst register-to-register path are
below, for ``lrc_axi_out`` from the previous round. ``make
synth`` prints the five worst of each kind, one per pair of start and end
signals. Names are the hierarchical register names of the unit,
with bit indices dropped.

.. list-table:: Worst path and worst register-to-register path of each unit
   :header-rows: 1
   :widths: 18 10 8 32 32

   * - Unit
     - Slack (ps)
     - Levels
     - Start
     - End
   * - ``lrc_axi_in``
     - 37.2
     - 7
     - ``msi_request``
     - ``write_ready``
   * - ``lrc_axi_in`` (register)
     - 776.5
     - 19
     - ``u_read.u_track.read_index``
     - ``u_read.g_bank.u_ram.g_macros.g_row.g_column.g_256x256.u_macro/addr_in``
   * - ``lrc_dl_tx``
     - 2.0
     - 19
     - ``u_frame.header_4dw``
     - ``tlp_ready``
   * - ``lrc_dl_tx`` (register)
     - 280.5
     - 29
     - ``u_pack.desc_read``
     - ``u_buffer.loaded``
   * - ``lrc_tx_tl``
     - -147.7
     - 20
     - ``p_tlp``
     - ``qualified``
   * - ``lrc_tx_tl`` (register)
     - 646.9
     - 23
     - ``drain_q``
     - ``u_issue.u_out.entries``
   * - ``lrc_rx_tl``
     - 7.0
     - 13
     - ``order_idle``
     - ``receive_empty``
   * - ``lrc_rx_tl`` (register)
     - 150.2
     - 28
     - ``write_rollback``
     - ``u_cpl_ring.g_bank.u_ram.g_macros.g_row.g_column.g_256x256.u_macro/addr_in``
   * - ``lrc_tag_tracker``
     - -1,481.7
     - 35
     - ``cpl_release``
     - ``cpl_ring_read``
   * - ``lrc_tag_tracker`` (register)
     - -548.3
     - 55
     - ``u_read.u_order.walk_slot``
     - ``u_table.u_release.query_released``
   * - ``lrc_axi_out``
     - -354.3
     - 9
     - ``s_axi_req`` (AR length)
     - ``ar_ready``
   * - ``lrc_axi_out`` (register)
     - 467.0
     - 30
     - ``u_write.emit_remaining``
     - ``u_write.run_last_be``
   * - ``lrc_dl_rx``
     - 180.8
     - 3
     - ``u_dllp.dl_state``
     - ``dllp_request``
   * - ``lrc_dl_rx`` (register)
     - 980.9
     - 16
     - ``u_check.next_rcv_seq_q``
     - ``u_check.ack_timer_q``
   * - ``lrc_order``
     - -601.4
     - 19
     - ``arrival``
     - ``ido_table``
   * - ``lrc_order`` (register)
     - 853.9
     - 18
     - ``ido_table``
     - ``ido_table``
   * - ``lrc_err``
     - 214.8
     - 2
     - ``root_command``
     - ``err_interrupt``
   * - ``lrc_err`` (register)
     - 883.7
     - 19
     - ``report_q``
     - ``storm_count``
   * - ``lrc_regs``
     - 63.6
     - 2
     - ``settings``
     - ``settings``
   * - ``lrc_regs`` (register)
     - 1,257.0
     - 10
     - ``corrected_count``
     - ``corrected_count``
   * - ``lrc_cfg``
     - 230.6
     - 2
     - ``device_control``
     - ``err_control``
   * - ``lrc_cfg`` (register)
     - 1,274.5
     - 8
     - ``cfg_settings``
     - ``io_limit_upper``

Paths that were fixed
---------------------

The register-to-register paths that missed the clock before this round, and
what they are now:

.. list-table::
   :header-rows: 1

   * - Path
     - Before
     - Now
     - Change
   * - ``lrc_rx_tl`` ring append, parsed segments to the ring macros
     - -874.6 ps, 53 levels
     - +134.9 ps, 27 levels
     - Four registered stages (decode, check, commit, ring write), barrel
       rotators instead of per-DW muxes, and the room check against a
       registered free pointer
   * - ``lrc_tx_tl`` Cpl queue head through credits and grant to the output
       queue
     - -271.2 ps, 57 levels (area script); -313.3 ps, 45 levels (speed script)
     - +639.8 ps, 27 levels
     - Heads qualified a cycle ahead, queues in register files behind a flop
       head
   * - ``lrc_axi_out`` write emitter
     - -165.7 ps, 45 levels
     - not among the failing paths
     - Two stages: run-end table, then run search and send
   * - ``lrc_axi_out`` read piece generator
     - -339.0 ps, 46 levels
     - -359.3 ps, 44 levels
     - Not changed (known issue KI-1)
   * - ``lrc_tag_tracker`` answer planner and release into the tag table
     - no figure (run not finished)
     - -337.1 ps, 49 levels
     - Hierarchy kept in synthesis, multi-bit tag fields in register files
       with the arrived DWs and status updated a cycle after the release,
       quarantine count from the timeout slots, release decisions per tag.
       Still missed (KI-29)

``lrc_rx_tl`` maps to 257,629 cells, down from 270,760. Its ten largest
contributors, counted in generic gates before ABC with the hierarchy kept,
are the three ECRC lanes of ``u_parse`` (38,205), the unit's own logic (24,607,
was 32,686 before the packing muxes gave way to rotators), ``u_store``
(15,617), the two banks of each ring with their SECDED (12,112 each), the two
``lrc_ring`` instances (10,130 each), the new check stage ``u_header``
(9,630), ``u_parse`` itself (8,342) and the three header queues (7,798, 7,672
and 7,446). None of them is waste. Each ring bank carries its own SECDED
decoders although a ring reads one bank per cycle (about 2,900 generic gates
per ring), and the stage registers carry the raw header beside the decoded
one for the error log. Both could be shared, which was not done.

Paths at unit ports
-------------------

The port paths that failed in the units' own runs before this round, and what
became of them:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Path
     - Now
   * - ``drain`` to the ready outputs of ``lrc_tx_tl`` and ``lrc_axi_in``,
       to ``u_buffer.loaded`` of ``lrc_dl_tx`` (25 levels) and to the ring
       read-ready signals of ``lrc_rx_tl`` (19 to 21 levels)
     - ``drain`` is registered at every unit input
   * - ``lrc_dl_tx`` ``settings`` to ``u_replay.timer_count`` (26 levels)
     - ``settings`` is registered at the unit input
   * - ``lrc_rx_tl`` ``rx_valid`` to ``cpl_lookup`` (22 levels)
     - the lookups leave a register in ``lrc_dl_rx`` instead
   * - ``lrc_err`` ``cfg_link_disable`` to ``link_disable_req``
     - ``cfg_link_disable`` is registered at the unit input
   * - ``lrc_cfg`` ``apb_request`` to ``vsec_request``
     - ``vsec_request`` is registered
   * - ``lrc_order`` ``arrival`` to ``arrival_stamp`` (18 levels)
     - budgeted, and still missed (see below)

The arrivals of a beat leave the commit stage of ``lrc_rx_tl`` only after the
ring room check, 1497 ps after the clock, and their stamps must come back from
``lrc_order`` in the same cycle, where they take 121 ps to the queue
registers. That leaves ``lrc_order`` 174 ps, and its stamp lookup takes 670 ps
and the update of its requester ID table and posted count 951 ps, so the path
misses the clock in the full design as well as in the unit runs. The budgets put the miss into the run of
``lrc_order``. Closing it needs the arrivals to be known before the ring room
check, or the stamps of the segments to be formed ahead of their slots.

Full design
-----------

The full design is timed only when every unit has a netlist from the same
sources. The tag tracker netlist comes from newer sources than the others,
so there is no full-design row.


Not run
-------

- Placement, routing, the fast corner and hold in ``make synth``. The layout
  notes give them for the units that were laid out (``make pnr``).
