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
- ``syn/blackbox_units.tcl`` turns the units into black boxes for the glue run.
  It is loaded through the flow's canonicalize hook.
- ``syn/timing.tcl`` reads the SS libraries and the netlists, applies the SDC
  and reports worst and total negative slack, the number of failing
  endpoints, and the worst paths. It lists one path per pair of start and end
  signals.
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
     - 938 ps maximum, 20 ps minimum, on every input except ``rst_n``
   * - Output delay
     - 938 ps maximum, 20 ps minimum, on every output
   * - False path
     - from ``rst_n``, which is asynchronous and synchronized by
       ``lrc_rst_sync``

The same SDC is applied to each unit alone. Half a cycle on each side leaves
no time at all for a path that runs from a unit input to a unit output without
a register, so such paths fail in the unit's own run. They are judged in the
full design, where the unit ports are internal nets. A unit whose only
failures are of this kind is marked ``ports only``.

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

The figures below come from ``make synth`` on one version of the sources, at
the slow corner, with the speed script and the flop array limit of the flow
(4,096 bits). The units were brought up to date in three runs with
``LRC_SYNTH_ONLY`` on a shared machine, so the times are wall-clock minutes
under load. Slack is in picoseconds.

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
     - 81,017
     - 23,844.2
     - -308.3
     - -1,531.4
     - 11
     - 663.2
     - 12
     - ports only
   * - ``lrc_dl_tx``
     - 157,688
     - 34,763.8
     - -501.9
     - -21,771.6
     - 359
     - 386.8
     - 24
     - ports only
   * - ``lrc_tx_tl``
     - 70,242
     - 17,312.8
     - -349.2
     - -573,932.8
     - 3,616
     - 639.8
     - 11
     - ports only
   * - ``lrc_rx_tl``
     - 257,629
     - 70,564.3
     - -911.3
     - -368,327.8
     - 1,224
     - 134.9
     - 36
     - ports only
   * - ``lrc_tag_tracker``
     - —
     - —
     - —
     - —
     - —
     - —
     - —
     - not finished
   * - ``lrc_axi_out``
     - 77,032
     - 10,191.1
     - -1,271.0
     - -70,315.9
     - 464
     - -359.3
     - 5
     - missed
   * - ``lrc_dl_rx``
     - 56,154
     - 8,020.9
     - 145.5
     - 0.0
     - 0
     - 913.0
     - 13
     - met
   * - ``lrc_order``
     - 7,080
     - 964.8
     - -798.4
     - -23,035.1
     - 125
     - 801.2
     - 2
     - ports only
   * - ``lrc_err``
     - 5,408
     - 1,001.3
     - -59.7
     - -127.3
     - 4
     - 867.1
     - 2
     - ports only
   * - ``lrc_regs``
     - 14,117
     - 2,133.6
     - 338.2
     - 0.0
     - 0
     - 1,257.0
     - 2
     - met
   * - ``lrc_cfg``
     - 4,969
     - 598.8
     - -294.8
     - -14,834.0
     - 114
     - 1,287.5
     - 1
     - ports only

The ``lrc_tag_tracker`` run had not finished when these notes were written:
coarse synthesis took about 11 minutes and ABC had run for more than 50
minutes on the speed script. An earlier run of the tracker after its storage
rework, on a more heavily loaded machine, was stopped after 98 minutes in ABC.
The tracker therefore has no figure (known issue KI-29).


The worst path of every unit and its worst register-to-register path are
below. ``make synth`` prints the five worst of each kind, one per pair of
start and end signals. Names are the hierarchical register names of the unit,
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
     - -308.3
     - 7
     - ``drain``
     - ``write_ready``
   * - ``lrc_axi_in`` (register)
     - 663.2
     - 19
     - ``u_read.next_dw``
     - ``u_read.next_dw``
   * - ``lrc_dl_tx``
     - -501.9
     - 10
     - ``drain``
     - ``tlp_ready``
   * - ``lrc_dl_tx`` (register)
     - 386.8
     - 28
     - ``u_pack.desc_read``
     - ``u_buffer.loaded``
   * - ``lrc_tx_tl``
     - -349.2
     - 8
     - ``drain``
     - ``cpl_request_ready``
   * - ``lrc_tx_tl`` (register)
     - 639.8
     - 27
     - ``u_issue.last``
     - ``u_issue.u_out.entries``
   * - ``lrc_rx_tl``
     - -911.3
     - 22
     - ``rx_valid``
     - ``cpl_lookup``
   * - ``lrc_rx_tl`` (register)
     - 134.9
     - 27
     - ``write_rollback``
     - ``u_posted_ring.g_bank.u_ram.g_macros.g_row.g_column.g_256x256.u_macro/ce_in``
   * - ``lrc_axi_out``
     - -1,271.0
     - 44
     - ``u_read.gen_beats``
     - ``cfg_request``
   * - ``lrc_axi_out`` (register)
     - -359.3
     - 44
     - ``u_read.gen_beats``
     - ``u_read.tlp``
   * - ``lrc_dl_rx``
     - 145.5
     - 16
     - ``settings``
     - ``u_check.acknak_request``
   * - ``lrc_dl_rx`` (register)
     - 913.0
     - 16
     - ``u_frame.tlp_end``
     - ``u_check.acknak_request``
   * - ``lrc_order``
     - -798.4
     - 18
     - ``arrival``
     - ``arrival_stamp``
   * - ``lrc_order`` (register)
     - 801.2
     - 17
     - ``ido_table``
     - ``ido_table``
   * - ``lrc_err``
     - -59.7
     - 2
     - ``cfg_link_disable``
     - ``link_disable_req``
   * - ``lrc_err`` (register)
     - 867.1
     - 20
     - ``report_q``
     - ``storm_timer``
   * - ``lrc_regs``
     - 338.2
     - 10
     - ``apb_req``
     - ``msi_base``
   * - ``lrc_regs`` (register)
     - 1,257.0
     - 10
     - ``corrected_count``
     - ``corrected_count``
   * - ``lrc_cfg``
     - -294.8
     - 8
     - ``apb_request``
     - ``vsec_request``
   * - ``lrc_cfg`` (register)
     - 1,287.5
     - 9
     - ``cfg_settings``
     - ``mem_limit``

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
   * - ``lrc_tag_tracker``
     - no figure
     - see above
     - Request fields, ring bases, completion records and read tickets in
       register files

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

Every unit except ``lrc_axi_out`` meets the clock on its register-to-register
paths. The other failures in the table start or end at a unit port, where the
SDC leaves half a cycle on each side. Most of them run from ``drain`` to the
ready outputs (``lrc_tx_tl``, ``lrc_axi_in``, ``lrc_dl_tx``), from
``rx_valid`` to ``cpl_lookup`` in ``lrc_rx_tl`` (22 levels), and from
``arrival`` to ``arrival_stamp`` in ``lrc_order`` (18 levels). They are
judged in the full design.

Full design
-----------

The full design is timed only when every unit has a netlist from the same
sources, and the tag tracker has none yet, so there is no full-design row.


Not run
-------

- Placement, routing, the fast corner and hold in ``make synth``. The layout
  notes give them for the units that were laid out (``make pnr``).
