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
  delay and clock skew.
- A unit's ``rst_n`` port drives its reset pins as an ideal net, so the
  recovery check of a unit run weighs the reset's input budget and any gate
  on the way, but not the reset tree. Removal is a check at the fast corner
  and is left to layout. On the netlist of the synthesis step of the
  ``lrc_cfg`` layout, where ``rst_n`` drives 750 reset pins and no gate,
  recovery has 950.5 ps to spare.
- In the full design the release of ``lrc_rst_sync`` runs from one gate to
  every reset pin of the design over an unbuffered net, and STA can only
  extrapolate that gate's delay. The full design therefore cuts the release
  at the unit ``rst_n`` pins. The glue is timed alone, with the units as
  black boxes, as far as those pins against its share of the cycle
  (``glue_timing.log``), and every unit from its own ``rst_n`` port.

.. list-table:: Constraints
   :header-rows: 1

   * - Item
     - Value
   * - Clock
     - ``core_clock`` on ``clk``, 1876 ps
   * - Input delay
     - 938 ps maximum, 20 ps minimum, on every input, unless the port has a
       budget of its own below
   * - Output delay
     - 938 ps maximum, 20 ps minimum, on every output, unless the port has a
       budget of its own below
   * - Reset release
     - 938 ps maximum, 20 ps minimum, as an output delay of the glue at each
       unit's ``rst_n`` pin and as the input delay of ``rst_n`` in each unit
   * - False path
     - from ``rst_n`` of ``lrc_top`` alone, which is asynchronous and
       synchronized by ``lrc_rst_sync``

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
the unit runs, and where a unit path runs on into another unit, from the
full design. ``make synth``
still marks a unit whose only failures start or end at a port as ``ports
only``.

.. list-table:: Unit port budgets (maximum delays in ps)
   :header-rows: 1
   :widths: 26 22 22 30

   * - Net
     - Driver, output delay
     - Receiver, input delay
     - Reason
   * - ``rst_n`` (release of ``lrc_rst_sync``)
     - glue of ``lrc_top``, 938
     - every unit, 938
     - one net from the synchronizer to every unit, which layout buffers
       across the die on the glue's side and to every reset pin on the unit's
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
   * - ``posted_ring_read_ready``
     - ``lrc_rx_tl``, 400
     - ``lrc_axi_in``, 1476
     - formed from the write stage of the ring (1448 ps), only registered by
       the reader. The completion ring has no read-ready, because writes never
       take its read cycle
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
   * - ``cpl_release_valid``, ``cpl_release``
     - ``lrc_order``, 938
     - ``lrc_tag_tracker``, 375
     - driven from registers
   * - ``np_sent_valid``, ``np_sent_tag``, ``np_cancel_valid``,
       ``np_cancel_tag``
     - ``lrc_tx_tl``, 938
     - ``lrc_tag_tracker``, 375
     - driven from registers
   * - ``rd_tag_valid``, ``np_tag_valid``, ``rd_take_ready``,
       ``read_ticket_ready``, ``park_expire``
     - ``lrc_tag_tracker``, 1426
     - ``lrc_axi_out``, 450
     - driven from registers, and the take answers in the same cycle
   * - ``cpl_ring_read``
     - ``lrc_tag_tracker``, 888
     - ``lrc_rx_tl``, 988
     - planner walk flags and tag decision in the tracker (about 950 ps), and
       197.7 ps to spare on the whole path into the ring bank reads in the
       full design
   * - ``rd_take_info``, ``rd_take_np``, ``rd_take_phantom``
     - ``lrc_axi_out``, 1176
     - ``lrc_tag_tracker``, 700
     - piece registers and the route select, then the held piece count, the
       room registers and the registered room compare in the tracker
   * - ``rd_next_pieces``
     - ``lrc_axi_out``, 600
     - ``lrc_tag_tracker``, 1276
     - follows the take in ``lrc_axi_out``, only compared with the room and
       registered in the tracker
   * - ``p_valid``, ``p_tlp``
     - ``lrc_axi_out``, 1501
     - ``lrc_tx_tl``, 375
     - send stage registers
   * - ``p_ready``
     - ``lrc_tx_tl``, 1326
     - ``lrc_axi_out``, 550
     - drain register and P queue room in ``lrc_tx_tl`` (429 ps in the full
       design), then the send stage, the next run and the write enables of
       the fill buffer and spare beat in ``lrc_axi_out`` (about 950 ps)
   * - ``tlp_ready``
     - ``lrc_dl_tx``, 700
     - ``lrc_tx_tl``, 1176
     - ring room check and frame stage take (21 levels), 196 ps behind it in
       ``lrc_tx_tl``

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
a unit netlist does not match the glue. A unit without a recovery check from
``rst_n`` is ``FAILED`` too. After the table ``make synth`` prints the glue's
slack from ``lrc_rst_sync`` to the unit ``rst_n`` pins. It fails when any run
failed, when a unit misses the target on a register-to-register path, when
the full design misses it, or when the glue's release misses or gives no
figure.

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

The table below gives every unit, the glue and the linked full design of
this version, at the slow corner, with the speed script and the flop array
limit of the flow (4,096 bits). The slack is in picoseconds, and times are
wall-clock minutes on a shared machine, where the runs shared the cores with
layout runs and the tests. ``LRC_SYNTH_ONLY="lrc_rx_tl lrc_tag_tracker" make
synth`` first synthesized those two units (28 minutes for ``lrc_rx_tl``),
and one ``make synth`` (``LRC_SYNTH_JOBS=3``) in the same work tree then
reused the netlist of ``lrc_rx_tl``, synthesized every other unit and timed
the linked full design. The tag tracker's sources are those of the version
before, and it came out with the same cells, area and slack. The release of
the reset is timed in every run: each unit's recovery checks from its
``rst_n`` port have 950.5 ps or more to spare, and the glue's release reaches
every unit's ``rst_n`` pin with 812.1 ps to spare (``u_rst_sync`` to
``u_axi_in``).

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
     - 83,623
     - 24,771.0
     - 101.5
     - 0.0
     - 0
     - 667.1
     - 9
     - met
   * - ``lrc_dl_tx``
     - 137,952
     - 32,876.3
     - 190.9
     - 0.0
     - 0
     - 286.2
     - 23
     - met
   * - ``lrc_tx_tl``
     - 69,427
     - 17,210.5
     - 31.4
     - 0.0
     - 0
     - 685.9
     - 8
     - met
   * - ``lrc_rx_tl``
     - 295,760
     - 71,234.5
     - 49.5
     - 0.0
     - 0
     - 317.5
     - 28
     - met
   * - ``lrc_tag_tracker``
     - 417,626
     - 58,390.4
     - 35.0
     - 0.0
     - 0
     - 35.0
     - 39
     - met
   * - ``lrc_axi_out``
     - 77,414
     - 11,007.2
     - 118.5
     - 0.0
     - 0
     - 290.3
     - 11
     - met
   * - ``lrc_dl_rx``
     - 62,424
     - 8,713.5
     - 175.2
     - 0.0
     - 0
     - 978.1
     - 14
     - met
   * - ``lrc_order``
     - 5,849
     - 870.4
     - 176.8
     - 0.0
     - 0
     - 598.2
     - 2
     - met
   * - ``lrc_err``
     - 5,672
     - 1,015.7
     - 213.2
     - 0.0
     - 0
     - 925.5
     - 2
     - met
   * - ``lrc_regs``
     - 14,197
     - 2,152.0
     - 63.6
     - 0.0
     - 0
     - 1,108.8
     - 2
     - met
   * - ``lrc_cfg``
     - 5,064
     - 626.8
     - 234.2
     - 0.0
     - 0
     - 1,279.4
     - 1
     - met
   * - full design (``lrc_top``)
     - 1,175,021
     - 228,868.7
     - 35.0
     - 0.0
     - 0
     - 35.0
     - 4
     - met

Every unit meets 1.876 ns with its ports, and so does the full design,
with 35.0 ps to spare and no failing endpoint. Its worst path runs inside the
tag tracker, from the release lookahead's list count (``u_ahead/count``)
into the planner's ``held_pred`` (42 levels). The path from the lookahead's
release tag into ``tag_expired``, which missed by 11.2 ps in the run before,
is gone from the list, and the worst path from ``u_ahead/rel_tag`` now ends
in the busy read flags with 109.6 ps.

The tracker alone meets with 35.0 ps between registers, and its ring read
port ``cpl_ring_read`` has 39.8 ps, from the table's query hit register (21
levels). ``lrc_axi_out`` alone meets with 118.5 ps, from ``park_expire``
into ``rd_next_pieces``, under the split budget of ``p_ready`` (see the unit
port budgets). The block cuts of this version for layout moved registers
inside ``lrc_rx_tl``, ``lrc_tx_tl``, ``lrc_axi_in``, ``lrc_axi_out`` and
``lrc_dl_tx`` without changing the cycle of any unit port. Alone,
``lrc_tx_tl`` has 31.4 ps (36.7 before) and ``lrc_rx_tl`` 49.5 ps (82.5
before), and ``lrc_axi_in`` gained 49.2 ps.

The worst paths that ``timing.log`` lists per submodule of ``lrc_rx_tl`` in
the full design have 317.5 ps or more, from the posted ring's write stage
into its RAM address pins. The completion ring's bank rows are forced to
zero without a read, so the line bits of ``cpl_ring_read`` load only a few
gates and not the read address pins of the 18 register file macros of a
bank.

Earlier versions gave -11.2, -215.9, -340.3, -458.7 and -2,089.8 ps for
the full design. The worst path that ends in each unit is listed per submodule in
``timing.log`` (lines starting ``lrc_module``).

Unit runs
---------

Between the first ``make synth`` of one version in this round (with the
deadline reset of the ticket lists, 1,140,087 cells, full design -458.7 ps)
and the final run above, units were changed and synthesized again alone with
``LRC_SYNTH_ONLY``, each under the SDC of its version. These rows do not come
from one version.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 10 44

   * - Unit
     - Cells
     - WNS (ps)
     - Register WNS (ps)
     - Result
     - Change
   * - ``lrc_tx_tl``, ``lrc_axi_out``
     - 69,417, 83,234
     - 140.9, 78.4
     - 630.9, 430.6
     - met
     - Not changed. The netlists of the run above timed again with the
       moved ``np_tlp`` budget.
   * - ``lrc_rx_tl``, ``lrc_order``
     - 263,496, 5,849
     - -156.4, 176.8
     - -156.4, 598.2
     - missed, met
     - Not changed. The netlists of the run above timed again after the
       budgets of ``cpl_head`` (100 ps), ``np_head_pop`` (50 ps) and
       ``order_idle`` moved into ``lrc_order``, which had 381, 227 and 806 ps
       to spare on them. Every port of ``lrc_rx_tl`` then meets
       (``np_head_pop`` 38.1 ps, ``cpl_head`` 42.7 ps), and its misses are
       the two ring write paths of the run above.
   * - ``lrc_rx_tl``
     - 267,793
     - 85.5
     - 276.5
     - met
     - The completion ring banks are written a cycle late from registers,
       with the writes of the read cycle and the cycle before forwarded to a
       read, and their rows and data no longer follow the write decision.
       Both ring write paths are off the list. The worst register path runs
       from ``write_rollback`` into the posted ring macro address (28
       levels), and the worst port path from the NP queue front to
       ``np_head`` (7 levels). Under the budgets before the move above, the
       same sources missed by 2.3 ps at ``cpl_head`` (8 levels).
   * - ``lrc_rx_tl``
     - 291,139
     - -85.6
     - 262.7
     - missed
     - The receive queue banks are in register files as well.
       Between registers the unit still meets, and its worst path runs from
       ``write_rollback`` into the posted ring macro address (29 levels). The
       only failing endpoint is ``receive_empty`` from ``ram_head`` of the
       completion queue (19 levels), where one inverter drives 22 loads,
       among them the read addresses of the queue macros, and takes 673.7 ps.
   * - ``lrc_rx_tl``
     - 291,139
     - 85.5
     - 262.7
     - met
     - The netlist of the row above timed again after the budget of
       ``receive_empty`` was cut to 100 ps. No unit reads that output, and
       only one gate of the glue follows it. The worst port path is then the
       NP queue front to ``np_head`` (7 levels), and ``receive_empty`` has
       104.4 ps to spare.
   * - ``lrc_dl_tx``
     - 135,851
     - 104.2
     - 321.5
     - met
     - Split into layout blocks: the stream buffer lines, the packer window
       and the LCRC insertion stage are modules of their own. The worst path
       runs from the replay ring's next sequence number to ``replay_empty``
       (19 levels), in a submodule that did not change. Both figures are
       about 70 ps lower than in the run above, which was not traced.

The full design was also timed with OpenSTA on the netlists of that first
run, with those of ``lrc_tag_tracker`` (417,642 cells, see Tag tracker
below) and ``lrc_rx_tl`` (291,139 cells) from their own runs in their place.
This mixes versions of the sources, so it is no ``make synth`` result. It
misses 1.876 ns by 336.2 ps, and every failing path runs from the answer
planner of the tracker through ``cpl_ring_read`` into the read row register
and read enables of the completion ring banks. The other two groups of that
run meet, and so do the paths through ``outbound_answered`` (900.1 ps),
``np_tag_valid`` (184.6 ps) and ``tag_expired`` (1,349.3 ps).

Worst paths
-----------

The worst path of every design and its worst register-to-register path in the
final ``make synth`` run above. Names are hierarchical register names with
bit indices dropped.

.. list-table:: Worst path and worst register-to-register path of each design
   :header-rows: 1
   :widths: 18 10 8 32 32

   * - Design
     - Slack (ps)
     - Levels
     - Start
     - End
   * - ``lrc_axi_in``
     - 52.3
     - 9
     - ``posted_ring_read_ready``
     - ``u_write.read_job_count``
   * - ``lrc_axi_in`` (register)
     - 513.6
     - 22
     - ``u_read.next_dw``
     - ``u_read.next_dw``
   * - ``lrc_dl_tx``
     - 88.2
     - 15
     - ``u_buffer.read_pos``
     - ``replay_empty``
   * - ``lrc_dl_tx`` (register)
     - 347.1
     - 29
     - ``u_buffer.loaded``
     - ``u_buffer.read_pos``
   * - ``lrc_tx_tl``
     - 36.7
     - 20
     - ``cpl_request``
     - ``qualified``
   * - ``lrc_tx_tl`` (register)
     - 669.7
     - 24
     - ``u_issue.stage``
     - ``u_issue.u_out.u_fifo.entries``
   * - ``lrc_rx_tl``
     - 82.5
     - 7
     - ``u_store.u_np_queue.front_read``
     - ``np_head_stamp``
   * - ``lrc_rx_tl`` (register)
     - 227.1
     - 28
     - ``write_rollback``
     - ``u_posted_ring.g_lines.g_bank.u_ram.g_macros.g_row.g_column.g_256x256.u_macro/addr_in``
   * - ``lrc_tag_tracker``
     - 35.0
     - 42
     - ``u_ahead/count``
     - ``u_read.u_order/held_pred``
   * - ``lrc_tag_tracker`` (register)
     - 35.0
     - 42
     - ``u_ahead/count``
     - ``u_read.u_order/held_pred``
   * - ``lrc_axi_out``
     - 106.3
     - 11
     - ``park_expire`` (port)
     - ``rd_take_valid`` (port)
   * - ``lrc_axi_out`` (register)
     - 379.4
     - 29
     - ``u_write.emit_remaining``
     - ``u_write.run_data``
   * - ``lrc_dl_rx``
     - 175.2
     - 3
     - ``u_dllp.dl_state``
     - ``dllp_request``
   * - ``lrc_dl_rx`` (register)
     - 978.1
     - 18
     - ``u_frame.stream``
     - ``u_lookup.cpl_lookup``
   * - ``lrc_order``
     - 176.8
     - 20
     - ``np_head_stamp``
     - ``np_head_pop``
   * - ``lrc_order`` (register)
     - 598.2
     - 25
     - ``arrival_q``
     - ``ido_table``
   * - ``lrc_err``
     - 213.2
     - 2
     - ``root_status``
     - ``err_interrupt``
   * - ``lrc_err`` (register)
     - 925.5
     - 18
     - ``report_q``
     - ``storm_timer``
   * - ``lrc_regs``
     - 63.6
     - 2
     - ``settings``
     - ``settings``
   * - ``lrc_regs`` (register)
     - 1,108.8
     - 13
     - ``offset``
     - ``corrected_count``
   * - ``lrc_cfg``
     - 234.2
     - 2
     - ``root_control``
     - ``err_control``
   * - ``lrc_cfg`` (register)
     - 1,279.4
     - 8
     - ``cfg_settings``
     - ``io_limit_upper``
   * - full design
     - 35.0
     - 42
     - ``u_tag_tracker/u_ahead/count``
     - ``u_tag_tracker/u_read.u_order/held_pred``
   * - full design (register)
     - 35.0
     - 42
     - ``u_tag_tracker/u_ahead/count``
     - ``u_tag_tracker/u_read.u_order/held_pred``

Paths that were fixed
---------------------

The register-to-register paths that missed the clock in earlier runs, and
what became of them:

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
   * - ``lrc_rx_tl`` completion ring write decision into the write row and
       address of its banks
     - -167.4 ps, 27 levels (``LRC_SYNTH_ONLY=lrc_rx_tl make synth``)
     - not among the five worst register paths (register WNS of the unit
       +276.5 ps in the same target)
     - Bank writes a cycle late from registers, rows and data from the line
       at the write position, last two writes forwarded to a read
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
     - not among the failing paths (register WNS of the unit +520.7 ps)
     - AR through its own decode stage, next piece worked out a cycle ahead
   * - Tag table query hit through the planner's ring lines and
       ``cpl_ring_read`` into the completion ring read row and enables
     - -232.4 ps, 24 levels (``make synth``, full design)
     - 227.1 ps or more (``make synth``, full design)
     - Bank rows forced to zero without a read, so the port bits no longer
       drive the macro read address pins
   * - ``lrc_tag_tracker`` answer planner and release into the tag table
     - no figure (run not finished)
     - +35.0 ps register to register (``make synth``, unit and full design)
     - Hierarchy kept in synthesis, multi-bit tag fields in register files,
       the release lookahead, and the offer and release changes of Tag
       tracker below
   * - ``lrc_tag_tracker`` release lookahead (``u_ahead/rel_tag``) into
       ``tag_expired``
     - -11.1 ps, 41 levels (``LRC_SYNTH_ONLY=lrc_tag_tracker make synth``);
       -11.2 ps in the full design
     - +440.4 ps, 31 levels (``LRC_SYNTH_ONLY=lrc_tag_tracker make synth``);
       the worst path from ``u_ahead/rel_tag`` in the full design has
       109.6 ps (``make synth``)
     - A tag sent after its timeout checks its own free event instead of
       the free events picked by the sent tag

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

Tag tracker
-----------

We synthesized the tracker of this version alone twice
(``LRC_SYNTH_ONLY=lrc_tag_tracker make synth``, 15 and 16 minutes). After
the per-read reservation of ring space and records, it has these changes:

- ``lrc_axi_out`` gives the pieces that its next cycle's piece must reserve
  (``rd_next_pieces``). The tag table compares them with the rooms after the
  take and release of the cycle and registers the result, so
  ``rd_tag_valid`` is an AND of the free FIFO valid, that flop and a link
  reset flop. No path runs from ``rd_take_info`` or ``rd_next_pieces`` to
  ``rd_tag_valid``.
- The rooms for that compare are worked out without the piece count,
  because only a take that ends its read can be followed by a first piece.
- The tag offers take the link reset from a flop of their own, set at
  reset, and not through the buffer tree of ``drain_q``.
- A tag sent after its timeout checks its own free event. The update of
  ``tag_expired`` used to pick the free events by the sent tag, a select over
  every tag behind the release decision. The quarantine count compares the
  sent tag with the finish slots for the same reason.
- The take information and ``rd_next_pieces`` have budgets of their own, and
  ``cpl_ring_read`` moves 50 ps from ``lrc_rx_tl`` to the tracker (see the
  unit port budgets above).

In ``make synth`` of this version, with the answer planner's changes for
one-beat pieces and unwritten links as well, the tracker meets with 35.0 ps
between registers and 39.8 ps at ``cpl_ring_read`` (see Results). Before the planner change, the
netlist of the second run alone, timed again with ``syn/timing.tcl`` under
the SDC of this version, met 1.876 ns on every path with 35.0 ps to spare
and no failing endpoint (417,618 cells, 58,388.2 µm²). Its worst path runs
between registers, from the lookahead's list count (``u_ahead/count``) into
the planner's ``held_pred`` (42 levels). ``make synth`` itself timed it under
the half-cycle budget that ``cpl_ring_read`` had before, and reported a miss
of 11.3 ps at that port alone, from the planner's ``req_slot`` (20
levels). The first run, without the link reset flop of the offers, met with 33.2 ps between registers and missed by
7.0 ps from ``drain_q`` to ``rd_tag_valid`` (7 levels). In that run
``cpl_ring_read`` had 2.0 ps under its half-cycle budget. The planner did not
change between the runs. ``make synth`` of this version then synthesized
``lrc_axi_out`` with ``rd_next_pieces``, the spare beat and the release of
one-run chunks, under its new budgets (see Results).

.. list-table:: Paths of the second run
   :header-rows: 1
   :widths: 36 14 12 38

   * - Path
     - Before (ps)
     - Slack (ps)
     - Levels and start
   * - register to register, worst
     - -11.1
     - 35.0
     - 42, ``u_ahead/count`` to ``u_read.u_order/held_pred``
   * - ``u_ahead/rel_tag`` to ``u_table/tag_expired``
     - -11.1
     - 440.4
     - 31
   * - to ``rd_tag_valid``
     - -955.7 (from ``rd_take_info``)
     - 289.9
     - 2, from the free FIFO valid
   * - to ``np_tag_valid``
     - -
     - 334.6
     - 2, from the link reset flop of the offers
   * - ``rd_take_info`` to the room registers
     - -33.3
     - 193.5
     - 21, into ``room_dw``
   * - ``rd_next_pieces`` to ``room_fits``
     - -
     - 96.1
     - 12
   * - ``rd_take_valid``, worst
     - -
     - 98.7
     - 16, into the free FIFO valid
   * - ``rd_take_np``, worst
     - -
     - 117.9
     - 18, into the cancel length register file
   * - ``np_cancel_tag`` to ``quarantine_count``
     - -48.3
     - 365.0
     - 29
   * - to ``cpl_ring_read``
     - -
     - 38.7
     - 20, from ``u_read.u_plan/req_slot``

Before the per-read reservation, the tracker was synthesized alone
(``LRC_SYNTH_ONLY=lrc_tag_tracker make synth``, 15 minutes) with these
changes to its table reads and ring read:

- the expiry walk reads its slot's piece counts and its tag's owned bit
  into registers, a cycle ahead and with the changes of that cycle applied,
  and has its own timeout port into the tag table,
- the planner reads its slot the same way, and its own timeouts reach the
  table through a register,
- the ends that follow RREADY and BREADY (data consumed, the B of a parked
  write) reach the table through registers,
- the table decides every finish slot and the quarantine count without the
  release of the cycle, which only selects at the end,
- a direct load reads its ticket fields from a second copy of their register
  file, which the resolved slot reads in every cycle,
- a tag take enables the per-tag flags from the registered pool heads, and
  the lookahead reads a per-tag first-tag mark,
- the planner holds the ring lines of both halves of its current tag, works
  the lines of a new tag out as carries on the base line, and gives the ring
  read enable as one AND with the walk flags last, which the walk forms
  without its ``walk_planner`` compares on the planner's own piece.

It meets 1.876 ns register to register (+31.8 ps) and misses it by 56.6 ps
at its ports, on 58 endpoints (TNS -587.5 ps), with 417,854 cells. The ring
read port ``cpl_ring_read`` meets by 2.5 ps, which OpenSTA reported on the
netlist of that run. The worst port path, ``outbound_busy`` to
``outbound_answered``, and the NP offer after the registered drain then
took the room that the full design showed on the other side (see the SDC),
and the run under those budgets (the final ``make synth`` in Results) misses
by 17.4 ps at the ports, from ``cpl_release`` into the planner's read flags.
The runs on the way, each from one version of the sources, gave these
figures:

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Sources
     - Register WNS (ps)
     - WNS (ps)
     - Failing endpoints
     - Cells
   * - before these changes (first ``make synth`` of this round)
     - -458.6
     - -458.6
     - 3,785
     - 382,637
   * - the first, second and last items
     - -62.9
     - -220.3
     - 888
     - 393,857
   * - all but the second copy of the ticket fields
     - -79.2
     - -181.2
     - 166
     - 397,198
   * - all but the last item
     - +27.6
     - -181.3
     - 70
     - 417,642
   * - all but the ring read enable of the last item
     - +22.4
     - -218.2
     - 51
     - 417,193
   * - all
     - +31.8
     - -56.6
     - 58
     - 417,854

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Path
     - Slack (ps)
     - Levels and route
   * - ``outbound_busy`` to ``outbound_answered``
     - -56.6
     - 2, the busy flag of lrc_axi_out through to the drain status
   * - ``drain`` (registered) to ``np_tag_valid``
     - -38.0
     - 7, the registered link reset into the non-posted tag offer
   * - ``cpl_release`` to ``u_read.u_busy_reads/read_taken``
     - -17.4
     - 31, the release header into the planner's slot reads
   * - ``cpl_release`` to ``u_table/tag_expired``
     - -14.2
     - 34, the release header through the release decision into the finish
       events
   * - ``u_read.u_order/u_expiry/walk_index`` to ``cpl_ring_read``
     - +2.5
     - 23, the walk's index compared with the planner's piece into the walk
       flags and the ring read enable
   * - ``u_ahead/rel_tag`` to ``u_read.u_busy_reads/read_taken``
     - +31.8
     - 35, the worst register path, the release decision into the planner's
       slot reads
   * - ``u_ahead/count`` to ``u_read.u_order/held_pred``
     - +41.0
     - 41, the lookahead head resolved into its registers (-239.5 before
       the per-tag first-tag mark)

The expiry walk, the planner's decision of the walked piece, the direct load
and the ring read port are no longer on any failing path. Before the last
item the ring read port missed by 181.3 ps, from the planner's piece through
its tag decision (23 levels) and from the tag's registered ring fields
through the line arithmetic (-135.6 ps, 19 levels). Holding the lines of the
current tag and reducing the arithmetic to carries took the fields path to
-7.6 ps. The enable written as one AND, with the walk flags formed without
``walk_planner``, took the piece path to +2.5 ps, so the port has little
margin. The full design was not timed with that version.

Cells by module, each without its submodules (417,854 in all):

.. list-table::
   :header-rows: 1
   :widths: 50 15

   * - Module
     - Cells
   * - ``lrc_tag_ahead`` (release lookahead)
     - 18,871
   * - ``lrc_tag_order`` (read slots, pick, lookahead slot, direct load)
     - 69,371
   * - ``lrc_id_order`` of the read slots
     - 53,640
   * - read slot ticket fields and their second copy (two ``lrc_regfile``,
       flops)
     - 20,390 each
   * - ``lrc_tag_order_expiry`` and its slot reads (``lrc_tag_order_reads``)
     - 14,217 and 6,442
   * - ``lrc_tag_order_first``
     - 9,882
   * - ``lrc_tag_order_fit``
     - 5,130
   * - planner slot reads (``lrc_tag_order_reads``)
     - 9,207
   * - ``lrc_tag_read_out`` and its flight queue
     - 12,148 and 10,980
   * - ``lrc_tag_read_plan``
     - 2,490
   * - ``lrc_tag_table``
     - 26,222
   * - ring bases (two ``lrc_regfile``, flops)
     - 18,106 and 18,104
   * - ``lrc_tag_table_decide`` (release and lookahead verdicts)
     - 11,727
   * - ``lrc_tag_table_finish``
     - 8,837
   * - ``lrc_tag_table_free`` and its FIFO
     - 727 and 11,002
   * - ``lrc_tag_table_lookup`` and its three register files
     - 5,087 and 3 x 112
   * - ``lrc_tag_table_records`` and its register file
     - 1,703 and 246
   * - ``lrc_tag_table_release`` and its three register files
     - 6,184, 8,519, 12,519 and 8,519
   * - request fields of the read engine (``lrc_regfile``)
     - 112
   * - ``lrc_tag_write`` and its ``lrc_id_order``
     - 9,056 and 17,287
   * - ``lrc_tag_tracker`` itself
     - 447

``lrc_tag_table`` takes its release ready from a flop that rises a cycle
after reset ends. With ``rst_n`` itself in the ready, a path from ``rst_n``
under its input delay of 938 ps ran through the release take into the tag
flags and missed by 419.4 ps.

The registered reads of the walk and the planner cost about 15,600 cells,
most of them in the 64-to-1 selects of each candidate slot, the finish slots
decided ahead of the release about 3,000, and the second copy of the ticket
fields 20,390.

Not run
-------

- Placement, routing, the fast corner, hold and removal in ``make synth``.
  The layout notes give them for the units that were laid out
  (``make pnr``).
