Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least
often: the release order of ``lrc_order``, exclusive ownership of tags in
``lrc_tag_table``, nothing lost, duplicated or reordered in ``lrc_fifo`` and
``lrc_ring``, and the sequence numbers, purges and replays of the replay
control ``lrc_dl_tx_replay``. Each unit is wrapped in a harness under
``dv/formal``. The
harness plays the units around it with free inputs, keeps shadow state written
from the specification and the unit documents, and checks the unit against
it. No RTL file is changed for the proofs.

``make formal`` runs ``scripts/formal.sh``. It runs every task of every
``.sby`` file in ``dv/formal``, up to ``FORMAL_JOBS`` at a time (half the make
jobs by default, because a k-induction task runs two engines), prints a table
of results and fails when a task does not pass, unless
``dv/formal/expected_fail.tsv`` lists it as an expected failure. Every task
has a time-out of 10 minutes. An undecided proof, a time-out, a tool error or
a missing tool fails the target. Work folders are under ``build/formal``.

Sizes
-----

Tables use ``LRC_FORMAL_CONFIG`` or the unit's own parameters. Header field
widths never shrink, so posted numbers stay 12 bits and tags 10 bits.

The ``lrc_tag_table`` harness takes a copy of ``LRC_FORMAL_CONFIG`` with 8
tags and a 1 KB completion ring. The configuration rules of the
specification bind ``lrc_top`` as a whole, not the table, and with the 64
tags of ``LRC_FORMAL_CONFIG`` the ``send_at_timeout`` task did not finish
within its time-out.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Unit
     - Size
     - Harness
   * - ``lrc_fifo``
     - ``DEPTH`` 4 and 5, 8-bit entries
     - random push, pop and flush, one tracked entry
   * - ``lrc_ring``
     - ``BYTES`` 256 (4 lines, 64 DWs), ``HISTORY`` 2
     - appends of 1 to 16 DWs, commits, rollbacks, flush, a consumer that
       releases up to 16 DWs a cycle, line reads, no ECC injection
   * - ``lrc_order``
     - ``LRC_FORMAL_CONFIG`` (2 requester ID entries), queues of 2, 3 AXI
       writes outstanding, 4 requester IDs
     - stands in for ``lrc_rx_tl`` (two arrivals a cycle, either slot alone,
       three class queues filled one cycle after the arrival, a completion at
       the head in that cycle with ``cpl_head_late`` and a stale stamp),
       ``lrc_axi_in`` (in-order retirement) and the read and completion ports
   * - ``lrc_tag_table``
     - 8 tags (6 read and 2 non-posted), 1 KB completion ring
     - stands in for ``lrc_axi_out``, ``lrc_tx_tl``, the receive side and the
       answer engines, completions with a status other than SC, drain and
       link reset as ``lrc_err`` drives them
   * - ``lrc_dl_tx_replay``
     - 4 index entries (3 TLPs unacknowledged), 32-DW ring, TLPs of 8 to 11
       ring DWs, 12-bit sequence numbers
     - stands in for the frame stage (one TLP at a time, nullified TLPs), the
       stream buffer and ring (fill in steps of up to 7 DWs), the packer and
       its descriptor queue, free ACK and NAK numbers, free timer limits,
       free drain, link reset within drain
   * - ``lrc_dl_tx_replay``
     - 2048 index entries, index RAM cut out
     - TLPs that take no ring space, free ACK and NAK numbers, drain and link
       reset

Properties
----------

Figures are from the ``make formal`` step of one ``.ci/run`` on a clean clone,
with ``FORMAL_JOBS=4`` on 8 cores while a layout ran beside it. The task
times below add up to 4 minutes 22 seconds. Times are wall times of each task
while up to four ran side by side, and they shrink on an idle
machine. Unbounded means proved for every reachable state, by k-induction or
PDR. A bounded check covers every input sequence of the stated number of
steps from reset, and step 0 is the reset cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 50 22 14

   * - Unit
     - Property
     - Proof
     - Time
   * - ``lrc_fifo``
     - ``count``, ``out_valid`` and ``in_ready`` match the number of entries.
       The tracked entry leaves with its data after exactly the entries
       pushed before it. With ``out_ready`` held high it leaves within
       ``DEPTH`` cycles.
     - unbounded, PDR
     - 2 s and 5 s
   * - ``lrc_ring``
     - ``wr_ptr``, ``committed_ptr`` and ``overflow`` follow the rules of the
       unit document (rollback, then append, then commit, and appends dropped
       from the first one past ``free_ptr`` until the next commit or
       rollback). The write pointer never passes ``free_ptr`` by more than
       one ring, and the free, committed and write pointers stay in order.
       The cycle after a flush nothing is written, committed or held.
     - unbounded, 1-induction
     - 14 s
   * - ``lrc_ring``
     - A read returns every committed DW of its line 2 cycles after
       acceptance, with the tracked DW exactly once and at its position.
     - bounded, 5 steps
     - 20 s
   * - ``lrc_ring`` (two-line reads)
     - The same for the completion ring organization, whose read returns a
       line and the next one: every committed DW of both lines 2 cycles after
       the read, the tracked DW exactly once and at its position.
     - bounded, 5 steps
     - 24 s
   * - ``lrc_order``
     - A device read or a stamped completion leaves only after every posted
       entry it must follow has retired (all earlier ones, or with IDO the
       earlier ones of the same ID). An MSI write and an INTx message leave
       only after every earlier posted entry has retired.
     - unbounded, 1-induction
     - 40 s
   * - ``lrc_order``
     - Posted writes, reads and completions reach their ports in queue order,
       each exactly once, and are held until taken. ``intx_valid`` pulses
       once per delivered INTx with its code.
     - unbounded, 1-induction
     - (same run)
   * - ``lrc_order``
     - A head whose rule holds leaves in that cycle: a plain write when the
       port is free, MSI and INTx once everything earlier retired, and a read
       or completion without IDO once its posted entries retired.
     - unbounded, 1-induction
     - (same run)
   * - ``lrc_tag_table``
     - An offered read tag or non-posted tag is free and from its own pool.
       ``quarantine_count`` equals the number of tags held after a timeout of
       a sent request, and ``tag_expired`` marks exactly the tags that timed
       out before they were sent. A free read tag is offered within 4 cycles
       and a free non-posted tag within 2, counted again from a link reset.
       The cycle after a link reset no tag is allocated, expired or
       quarantined and no ring space is reserved.
     - bounded, 12 steps
     - 31 s
   * - ``lrc_dl_tx_replay``
     - NEXT_TRANSMIT_SEQ counts good TLPs modulo 4096 and holds while a TLP
       is in the frame stage. At most 3 TLPs are unacknowledged. ACKD_SEQ
       moves only on an ACK or NAK for an unacknowledged number, and once
       its purge is done the free position is exactly the end of that TLP,
       also in and after a drain that ends without a link reset.
       A purge reads the index entry written by the TLP it names. Any other
       number is reported as ``ERR_DL_PROTOCOL`` in the next cycle and
       changes nothing. A replay starts at the oldest unacknowledged TLP and
       the walker queues every TLP of the ring up to the write position once,
       in order, with its number, length and nullified flag. An ACK during
       a replay does not shorten it, and a NAK during a replay requests the
       next one, which starts after the new ACKD_SEQ. REPLAY_NUM counts
       replays begun without progress, is cleared by an ACK or NAK that frees
       a TLP, and on a rollover from 3 to 0 ``retrain_request`` and
       ``ERR_REPLAY_ROLLOVER`` pulse in the next cycle.
     - unbounded, 1-induction
     - 73 s
   * - ``lrc_dl_tx_replay``
     - With 2048 index entries, never more than 2047 TLPs are
       unacknowledged, counted by a free 12-bit counter in the harness, and
       the unit's outstanding count equals it.
     - unbounded, 1-induction
     - 13 s

The proofs of ``lrc_order``, ``lrc_ring``, ``lrc_tag_table`` and
``lrc_dl_tx_replay`` state every property as one expression and assert their
conjunction on the present state, so that the invariants in the harness serve
as induction hypotheses for the others. The invariants tie the unit's registers (posted counters, requester ID
table, tag flags, free tag FIFO) to the shadow state by hierarchical reference.
The harnesses count outstanding posted entries and never number them, which
keeps the shadow state free of 12-bit arithmetic.

Replay control
--------------

The replay harness keeps one record per TLP in the ring (number, start,
length, nullified) and feeds the walker the framing DW of the record it
expects next, so the ring data itself is not modelled. Its invariants tie
the unit's purge state (ACKD_SEQ, the pending purge, the index lookups in
flight and the last finished purge) to the records, require every index RAM
entry in use to hold a valid codeword of the entry its TLP wrote, and tie the
walker position and lookups to the records of the running replay. With TLPs
of 4 to 7 ring DWs (up to 8 records) the induction step gave no answer within
10 minutes with bitwuzla and 5 minutes with yices, so the proof uses TLPs of 8
to 11 ring DWs and at most 4 records. The Verilator run of the harness uses 4
to 7 DWs.

Drain is free in this harness. It rises at any time and ends either with a
one-cycle link reset or without one, and the free position and the last
finished purge are compared in every cycle, during drain too. A drain that
cuts off a TLP in the frame stage takes its record out of the shadow ring and
moves the write position back to its start, as the stream buffer of the unit
does.

The proof of the 2047 limit instantiates the unit with the product's 2048
index entries and cuts the index RAM out with ``cutpoint``, so its data is
free. Only the sequence and purge logic is checked there.

Simulation of the harnesses
---------------------------

Every property is also written as a concurrent SVA assertion.
``dv/formal/test_formal_harness.py`` builds each harness in Verilator with
``--assert`` and runs it for 100,000 or 200,000 cycles of random inputs with a
fixed seed, so both forms run in simulation. The harness constrains its inputs
by construction, so random input bits are always legal. A run passes only if
no assertion fails and its main check was made at least once. ``make test``
collects the file with the other tests.

Send at timeout
---------------

The ``ownership`` task of ``lrc_tag_table.sby`` never sends a tag in the
cycle its timeout is decided. The ``send_at_timeout`` task allows it, and
checks to 8 steps that such a tag is quarantined and counted, and that
``tag_expired`` stays low for it. The task passed in 38 s under
``scripts/formal.sh``, and ``dv/formal/expected_fail.tsv`` lists no task.

Left out
--------

- Drain and ``link_reset`` are free in the harness of ``lrc_tag_table``,
  shaped as ``lrc_err`` drives them (drain rises at any time and ends only
  with a one-cycle link reset). In the ``lrc_dl_tx_replay`` harness drain may
  also end without a link reset. ``lrc_ring`` has no drain
  input, and its ``flush`` is ``drain.link_reset`` at every instance and is
  free in its harness. Drain and link reset are held low in the harness of
  ``lrc_order``, and ``lrc_fifo`` has only ``flush``.
- ``lrc_dl_tx_replay`` runs without ECC injection and with no uncorrectable
  ring DW, so the walker fault and the nullified replay after an index error
  are not proved. The replay timer is free (its limit is drawn every cycle),
  so its own rules are not proved, only how its expiry counts. The stream
  buffer, the packer and the frame stage are abstract, and their own
  assertions and unit tests cover them.
- ``lrc_ring`` runs without ECC injection. Its data check is bounded to 5
  steps, enough for an append, its commit and one read, because the 512-bit
  lines through the SECDED RAM wrapper make the sixth step take minutes.
  Rollback into an earlier line and lines held back by the previous lap are
  therefore covered only by the Verilator run of the harness and the unit
  test. Commits end at the write pointer of the same or the previous cycle.
- ``lrc_order`` leaves out the progress of reads and completions with IDO,
  which may wait longer because a table miss falls back to the overall
  number, and of entries older than 2,046 posted arrivals, whose stamps may
  alias. Both only delay a release.
- ``lrc_tag_table`` sees completions with a non-SC status only, so ring
  reservation, arrival records, CRS re-issue and completion checks are not
  covered. Request lengths are 1 to 4 DWs, so the reservation limit never
  holds an offer back. Its bound is 12 steps, because k-induction and PDR did
  not close within 5 minutes, and on a loaded machine step 11 alone takes a
  minute and a half and step 12 did not finish in 5 minutes. A
  counterexample of this task shows as ERROR, not FAIL, because the witness
  conversion of the ``abc bmc3`` engine fails on this harness. The log names
  the failing step, and the target fails either way.
- The expiry walk's timeout port of ``lrc_tag_table`` is held idle in its
  harness. It enters the same per-tag timeout term as the planner's port,
  which is free, so only a walk timeout in the same cycle as another finish
  of the same tag is left out.
- ``lrc_tag_tracker`` above the table (ticket slots, read planner, write
  answers) is not in a proof.
