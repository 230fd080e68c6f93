Coverage
========

Every unit and top-level testbench is compiled by Verilator with line and user
coverage when ``make test`` runs it, and every test run writes its own data
file into ``build/coverage``. ``make coverage`` merges these files with
``verilator_coverage``, reports line and branch coverage of the RTL per file
and in total, and lists the hits of every cover point of the test plan. It
fails when line or branch coverage of the RTL is below 90 %, or when a cover
point is missing from the data or has no hit in the runs of its own test.

Collection
----------

With ``LRC_COVERAGE=1``, which ``make test`` sets, ``dv/common/runner.py`` adds
``--coverage-line --coverage-user`` to every Verilator build and passes
``+verilator+coverage+file+`` to every simulation. Each run writes
``build/coverage/<folder>_<test>.dat``, so no run overwrites the data of
another. A run that fails moves its file to ``.failed``, and only passing runs
are counted. ``make test`` clears the folder before it starts, so the folder
holds exactly one data file per passing test run.

Each build folder records whether it was compiled with coverage. The top-level
runner rebuilds its shared build when the setting changes, and a unit build is
recompiled because its Verilator options changed. Note that switching between
``make test`` and a plain pytest run in the same build folder therefore costs
a full top-level build. Set ``LRC_COVERAGE=1`` for local runs, or give them
their own ``LRC_TOP_BUILD``, to avoid it.

We measured what coverage costs before turning it on for every test. The
figures are CPU seconds of pytest runs of one test, once with
``LRC_COVERAGE=0`` and once with ``LRC_COVERAGE=1``, on a shared machine. The
top-level build is the CPU time of a run with the build less that of its
test.

.. list-table::
   :header-rows: 1

   * - Step
     - Coverage off
     - Coverage on
   * - Build of the ``lrc_ctrl`` testbench
     - 44.9 s
     - 48.3 s
   * - Run of ``cocotb_ctrl``
     - 3.3 s
     - 2.1 s
   * - Top-level build, with ``lrc_cover`` when on
     - about 518 s
     - about 667 s
   * - Run of ``mmio_sizes_alignments``
     - 70.5 s
     - 68.7 s

The simulations spend their time in the Python testbench, so the counters add
nothing measurable to a run. A unit build grows by about 8 %. The top-level
build with coverage took about 150 CPU seconds more, but on a busier machine,
and the same build took about 490 CPU seconds when the load had halved. It is
made once per run of ``make test``. All of this is far less than running every
test a second time, so coverage is collected by ``make test`` and
``make coverage`` only merges and checks.

Lines and branches
------------------

The report covers the design files of ``rtl/lrc.f``. The RAM simulation models
of ``rtl/sim`` and the testbench files are compiled with coverage too but are
not counted. Data of every instance and every test run is merged, so a line
counts as hit when any instance of its module ran it in any passing test.

Verilator places a line point on each block of procedural code, on each case
item and on each arm of an ``if``. A source line is counted once, and it is hit
when a point whose block contains the line has a count. Continuous assignments
and declarations carry no points, so a file of only ``assign`` statements
shows no points at all.

Verilator 5.052 files the arms of ``if`` statements and of the ``?:`` operator
as branch points, and an ``if`` without ``else`` still has an ``else`` arm.
Case items are filed as line points. The report counts as branches every
``if`` arm, both arms of every ``?:`` and every case item, so a ``case``
without a ``default`` has no branch for the values it leaves out.

Functions are counted where their body is compiled, and a package function is
counted once under its package. A function that only computes a parameter at
elaboration never runs in simulation and shows zero hits.

Note that combinational blocks are also evaluated before reset, from the
random initial state, and those evaluations count. A top-level run that stops
right after elaboration already hits 43 % of the lines and 18 % of the
branches. Taking that share out of every top-level run lowers the total line
figure below by one point and leaves the branch figure unchanged, so the
figures are slightly optimistic.

Cover points
------------

Most cover points of the top-level test plan are SVA ``cover property``
statements in ``dv/top/lrc_cover.sv``. It is bound into ``lrc_top`` with
``bind``, so it sees the ports and, by hierarchical reference, the internal
signals it needs. Verilator counts each match of a cover property in the data
file.

Events that only the testbench can see, such as the link model's view of a
replay or of a sequence number wrap, are records instead. A test writes a
record line, the cover point and the cycle, once its own observation shows
that the event happened. ``dv/top/cover_record.py`` takes the path of the
run's data file from the ``+verilator+coverage+file+`` plusarg and writes the
lines beside it, in ``build/coverage/<folder>_<test>.cover``. The file is
emptied when the test starts, so no line of an earlier run is left in it.
``make coverage`` reads a record only beside a counted data file, so the
records of a failing run, whose data file was moved to ``.failed``, never
count.

``dv/coverage/cover_points.tsv`` names every cover point, the test that
provokes it and its source (``property`` or ``record``). ``make coverage``
checks that every cover point named in the test plan is listed there, and
stops when a record line cannot be parsed or names a point that is not a
listed record. It reports for each cover point its hits in all runs and in
the runs of its own test. The runs of a test include those of every traffic
seed and initial state seed, so ``random_traffic_s11`` on initial state seed
23 is a run of ``random_traffic``. A property missing from the data, a point
without hits and a point that its own test does not hit are each a missed
target.

The events below are what each cover point counts. Each threshold in cycles is
below the length of the hold or wait that its test applies.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Cover point
     - Event
   * - ``cp_reset_quiet``
     - Reset released after at least 16 cycles in reset with AWREADY, WREADY,
       ARREADY, PREADY and ``link_tx_valid`` low
   * - ``cp_fc_init``
     - DL_Active entered with allocated credits of P 127/2044, NP 127/16 and
       infinite completion credits
   * - ``cp_reset_link_up``
     - Reset asserted while ``link_up`` is high
   * - ``cp_decerr_read``, ``cp_decerr_write``
     - R or B accepted with DECERR
   * - ``cp_ecam_local``
     - An ECAM access taken by ``lrc_cfg``
   * - ``cp_ecam_type0``, ``cp_ecam_type1``
     - A Type 0 or Type 1 configuration TLP leaving ``lrc_tx_tl``
   * - ``cp_ecam_none``
     - A read answered all-ones without a TLP
   * - ``cp_mwr32``, ``cp_mwr64``
     - An MWr with a 3-DW or 4-DW header leaving ``lrc_tx_tl``
   * - ``cp_first_last_be``
     - A posted MWr of more than one DW with partial first and last byte
       enables
   * - ``cp_split_mps``
     - A posted MWr that continues the previous one, which carried exactly
       MPS
   * - ``cp_split_4k``
     - A posted MWr that continues the previous one at a 4 KB boundary
   * - ``cp_strobe_gap``
     - A W beat accepted whose strobes have a gap
   * - ``cp_raw_same_address``
     - AR accepted at the address of the last AW, after its B
   * - ``cp_hold_aw`` .. ``cp_hold_r``
     - The first handshake on a subordinate channel after it was held for
       2,000 cycles, seen as W waiting without AW for AW, AW accepted without W
       for W, VALID without READY for B and R, and no AR while four B were
       accepted for AR
   * - ``cp_latency_ar``
     - A TLP start on ``link_tx`` within 12 cycles of an AR handshake
   * - ``cp_dma_write``, ``cp_msi``
     - A device write, or a write into the MSI window, leaving ``lrc_order``
       for ``lrc_axi_in``
   * - ``cp_rcb_split``
     - A CplD that ends on a 64-byte boundary short of MPS with more bytes to
       follow
   * - ``cp_read_256``
     - A 256-byte AR on the manager port while MPS is 128 bytes
   * - ``cp_read_slots``
     - Every read slot of ``lrc_axi_in`` in use
   * - ``cp_posted_past_read``
     - B accepted on the manager port while an AR or R has stalled for 16
       cycles
   * - ``cp_strict``
     - A device write held back by strict posted mode
   * - ``cp_ar_after_b``, ``cp_cpl_wait_b``
     - A device read or a completion leaving ``lrc_order`` after it waited 32
       cycles with manager writes open
   * - ``cp_cpl_ro``
     - A relaxed-ordered completion leaving ``lrc_order`` with manager writes
       open
   * - ``cp_ido_completion``
     - With IDO completions enabled, a completion held in ``lrc_tx_tl`` for
       2,000 cycles behind posted writes waiting for credit
   * - ``cp_intx_assert``, ``cp_intx_deassert``
     - ``intx[0]`` rising or falling
   * - ``cp_latency_cpl``
     - RVALID rising within 12 cycles of a packet end on ``link_rx``
   * - ``cp_rate_tx``, ``cp_rate_rx``
     - At least 768 TLP beats into ``lrc_dl_tx``, or W beats on the manager
       port, in a window of 1,024 cycles
   * - ``cp_nak_sent``, ``cp_nak_received``
     - A NAK requested from ``lrc_dl_tx`` or received by ``lrc_dl_rx``
   * - ``cp_contain_message``, ``cp_release_refused``
     - Containment caused by ERR_FATAL, and a refused release, in ``lrc_err``
   * - ``cp_hot_reset_drain``
     - Hot reset requested while the drain runs with outbound requests
       unanswered
   * - ``cp_timeout_storm``
     - The timeout storm trigger of ``lrc_err``
   * - ``cp_aw_deadline``
     - A write deadline report of ``lrc_tag_tracker``
   * - ``cp_ring_full_bad_tlp``
     - A bad, duplicate or nullified TLP verdict while the posted ring has
       less than 256 bytes of room
   * - ``cp_ecc_ram0`` .. ``cp_ecc_ram5``
     - An uncorrectable ECC event of the replay buffer, the replay index, the
       posted ring, the completion ring, the read buffer and the transmit
       posted data
   * - ``cp_cancel_queued``
     - A timed-out request cancelled in ``lrc_tx_tl``
   * - ``cp_three_headers``
     - Three header events in one receive beat
   * - ``cp_two_cpl_per_beat``
     - Two completion lookups in one receive beat
   * - ``cp_np_write_parked``
     - A non-posted write parked while an outbound read has waited 2,000
       cycles to issue
   * - ``cp_late_completion``
     - A completion released for a quarantined tag
   * - ``cp_surprise_down``
     - ``link_up`` falling while neither the disable nor the hot reset request
       is asserted
   * - ``cp_slow_disable``
     - ``link_up`` falling after the disable request was asserted for 2,000
       cycles with the link up
   * - ``cp_slow_retrain``
     - ``link_up`` rising after 2,000 cycles down without a disable or hot
       reset request

The records below are written by the link and random tests.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Cover point
     - Event
   * - ``cp_nak_during_replay``
     - A NAK reaching the root port after its replay started and before the
       newest TLP of that replay left
   * - ``cp_bad_replay_copy``
     - A device replay copy sent with a bad LCRC and NAKed by the root port
   * - ``cp_lcrc_second_of_beat``, ``cp_lcrc_first_of_beat``
     - A device TLP with a bad LCRC, second or first of two TLPs ending in one
       beat, NAKed by the root port
   * - ``cp_lcrc_after_straddle``, ``cp_lcrc_three_headers``
     - The same for the TLP after one that straddled into the beat, and for
       the middle one of three headers in a beat
   * - ``cp_reject_second_of_beat``, ``cp_reject_first_of_beat``
     - A root port TLP ending second or first of two in a beat, rejected by
       the link model
   * - ``cp_outstanding_limit``
     - The root port stalled with exactly 2,047 TLPs unacknowledged
   * - ``cp_seq_wrap_open``
     - The root port stalled with its unacknowledged TLPs spanning sequence
       numbers 4095 and 0
   * - ``cp_rx_seq_wrap``
     - More than 4,096 device TLPs sent and every one acknowledged
   * - ``cp_surprise_down_contained``
     - After a surprise down, Surprise Down in ERR_STATUS and FIRST_ERR,
       containment active with CAUSE_FATAL, and ``err_fatal`` high
   * - ``cp_release_refused_link_up``
     - A release refused, with containment still active, before the LTSSM
       reached Disabled
   * - ``cp_first_cycle_pin`` .. ``cp_first_cycle_release``
     - An AXI read and an APB read presented in the first cycle after the
       reset ended, both answered as the reference model expects
   * - ``cp_log_kept``
     - An error logged before an in-band reset still in ERR_STATUS after it
   * - ``cp_rand_raw``
     - An MMIO read of the bytes that its thread has just written, returning
       them
   * - ``cp_rand_r_order``, ``cp_rand_ar_order``, ``cp_rand_msi_order``,
       ``cp_rand_intx_order``
     - R of a completion, AR of a device read, an MSI write or an INTx change
       checked after the B of an earlier device write that it must follow
   * - ``cp_rand_ido``
     - With IDO, such a check passed while a device write of another
       requester ahead of it had no B yet
   * - ``cp_rand_ido_replaced``
     - With IDO, such a check passed for a requester that had a device write
       ahead of it and whose entry in the requester ID table had been
       replaced, by the rule of the ``lrc_order`` unit notes, before the TLP
       arrived
   * - ``cp_rand_cpl_ro``
     - R of a relaxed-ordered completion presented before the B of a device
       write that arrived ahead of the completion
   * - ``cp_rand_cpl_split``
     - An MMIO read answered as expected by completions split at a 64-byte
       boundary
   * - ``cp_rand_cpl_behind_mmio``
     - A completion to a device read reaching the device after every MMIO
       write whose B came before the read's AR
   * - ``cp_rand_strict``
     - In strict mode, a device write that arrived before the B of the
       previous one and was issued after it
   * - ``cp_rand_ten_bit``
     - An MMIO read answered as expected with Tag[9:8] = 01b on its MRd
   * - ``cp_rand_cpl_ur``, ``cp_rand_timeout``, ``cp_rand_cpl_poisoned``
     - An MMIO read answered SLVERR with all-ones data for an MRd completed
       UR, never completed or completed poisoned
   * - ``cp_rand_late_cpl``
     - A completion sent after its read was answered at the timeout
   * - ``cp_rand_poisoned_write``, ``cp_rand_ur_write``
     - A poisoned device write, or a device write into the bridge window,
       sent, and POISONED or UNSUPPORTED in ERR_STATUS at the end of the run
   * - ``cp_rand_ur_read``
     - A device read in the bridge window answered by exactly one UR
       completion from the root port
   * - ``cp_rand_replay_in``
     - A device TLP replayed to the root port
   * - ``cp_rand_replay_out``
     - A root port TLP accepted by the link model after it had refused that
       sequence number
   * - ``cp_rand_reset_pin``, ``cp_rand_hot_reset``
     - Reset pin or hot reset with subordinate requests outstanding, with the
       checks after the link returned met

Exclusions
----------

``dv/coverage/exclusions.tsv`` lists the source ranges left out of the figures,
one row each with its reason. A row names its first line by a piece of text
that must occur on exactly one line of the file, so rows follow the code as it
moves. We exclude only code that cannot run in a simulation of the shipped
configuration, such as functions evaluated at elaboration. Code that is merely
hard to reach is never excluded. It gets a test or stays a miss. A row that
cannot be parsed, that matches no line or more than one, or that no longer
matches a coverage point stops the run.

Running
-------

``make coverage`` reads ``build/coverage`` as left by ``make test``. It writes
the merged data, an lcov file for ``genhtml`` and the sources annotated by
``verilator_coverage`` into ``build/coverage_report``. Its exit status is 1
when a target is missed and 2 when the check cannot run, for example with no
data, a missing tool or file, an unparsed exclusion or record, or a crash.
``make ci`` runs ``make coverage`` as it is, so both statuses fail CI.

Results
-------

The figures below were measured by ``make coverage`` on the data of one
``make ci`` run on a clean clone, with the exclusions of this version. 314
runs were counted, and the five runs that are expected failures
(``cocotb_outbound_known``, the two ``release_back_to_back`` tests and the
two ``sparse_write_credits_stop`` tests) were set aside with their records.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Target
   * - Line coverage of the RTL
     - 99.4 % (3,683 of 3,707 lines)
     - at least 90 %
   * - Branch coverage of the RTL
     - 97.7 % (2,309 of 2,364 branches)
     - at least 90 %
   * - Cover points of the test plan hit by their own test
     - 101 of 101 (60 cover properties, 41 records)
     - all

Twenty-three rows of ``dv/coverage/exclusions.tsv`` take out 159 source
lines, all of them constant functions of the CRC and SECDED modules and
the configuration rules and size functions of ``lrc_pkg`` and
``lrc_outbound_pkg``. Every file is at or
above 90 % of its lines except ``lrc_secded_line.sv`` (4 of 6). The files
below 90 % of their branches are ``lrc_secded_line.sv`` (12 of 14),
``lrc_tag_order_reads.sv`` (11 of 18) and ``lrc_transmit_pkg.sv`` (1 of 2).
``cp_rand_ido`` is hit 149 times, 78 of them in ``random_traffic`` itself,
and ``cp_rand_ido_replaced`` 233 times, 105 of them in ``random_traffic``.
