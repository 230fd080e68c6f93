lrc_tx_tl
=========

lrc_tx_tl is the transmit transaction layer. It keeps one queue per credit
class, posted (P), non-posted (NP) and completion (Cpl), gates each queue head
on the device's credits, holds NP and Cpl entries behind the posted writes that
were queued before them, and picks one TLP at a time for lrc_dl_tx. CPU
requests come from lrc_axi_out, UR and CA completions from lrc_rx_tl, and DMA
read completions from lrc_axi_in, whose data stays in the read buffer until the
completion is sent.

Source files are listed in ``rtl/transmit/transmit.f``:

- ``lrc_tx_tl.sv``: queues, ordering stamps, credits, arbitration, progress timer.
- ``lrc_tx_tl_issue.sv``: beat issue, payload reads, realignment, output queue.
- ``lrc_tx_out_fifo.sv``: the output queue, an ``lrc_fifo`` of beats behind ports without a type parameter, so that the layout can take it as a block.
- ``lrc_tx_queue.sv``: class queue with the head in flops and the rest in ``lrc_regfile``, also used by lrc_axi_in.
- ``lrc_tx_posted_data.sv``: the 4 KB posted payload FIFO (two ``lrc_ram`` banks).
- ``lrc_transmit_pkg.sv``: types shared with lrc_axi_in.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - port
     - dir
     - description
   * - ``clk``, ``rst_n``
     - in
     - core clock, asynchronous active-low reset
   * - ``settings``
     - in
     - reads ``relaxed_ordering_enable``, ``cpl_timeout_cycles`` and ``ecc_inject[RAM_TX_POSTED]``
   * - ``drain``
     - in
     - ``drain`` or ``link_reset`` discards every queue and accepts and drops all input; ``link_reset`` also clears the consumed credits
   * - ``p_valid``, ``p_ready``, ``p_tlp``
     - in/out
     - posted TLPs from lrc_axi_out, header with the first beat, payload from DW 0
   * - ``np_valid``, ``np_ready``, ``np_tlp``
     - in/out
     - non-posted TLPs, one beat each, at most one payload DW
   * - ``cpl_request_valid``, ``cpl_request_ready``, ``cpl_request``
     - in/out
     - header-only UR and CA completions from lrc_rx_tl
   * - ``dma_cpl_valid``, ``dma_cpl_ready``, ``dma_cpl``
     - in/out
     - DMA read completion from lrc_axi_in (``dma_cpl_t``: header, read-buffer line, first DW, slot release flag)
   * - ``read_buffer_read``
     - out
     - read of one read-buffer line (``line_read_t``), registered, always accepted
   * - ``read_buffer_data``
     - in
     - line data two cycles after the read (``line_data_t``)
   * - ``slot_release_valid``, ``slot_release``
     - out
     - one-cycle pulse with the slot whose last completion has read its data
   * - ``dl_state``
     - in
     - no TLP is chosen unless DL_ACTIVE
   * - ``tx_credit_limit``
     - in
     - device credit limits per class, registered on entry
   * - ``tlp_valid``, ``tlp_ready``, ``tlp``
     - out/in
     - TLPs to lrc_dl_tx, one TLP per transfer, ``bad`` set on every beat after an uncorrectable payload line
   * - ``np_sent_valid``, ``np_sent_tag``
     - out
     - pulse one cycle after lrc_dl_tx takes the first beat of an NP TLP
   * - ``np_cancel_valid``, ``np_cancel_tag``
     - out
     - pulse when an expired request is dropped from the NP head
   * - ``tag_expired``
     - in
     - one bit per tag, indexed by the low tag bits
   * - ``transmit_empty``
     - out
     - queues, payload FIFO and output pipeline empty
   * - ``err``
     - out
     - ``ERR_UNCORRECTABLE_INT`` and ``ERR_FC_PROTOCOL`` events with the header of the TLP
   * - ``posted_data_ecc``
     - out
     - ECC events of the posted payload FIFO

Queues
------

Each class has a queue of ``CFG.tx_hdr_depth`` (32) entries. The head of a
queue is a register, and the entries behind it are kept in a ``lrc_regfile``
(``fakeregfile_32x46`` macros in the default configuration) with a registered
read. The register file output holds the next entry, so the head can leave
every cycle. A TLP that enters an empty queue is written straight into the
head register, so the register file read never adds a cycle to it.

A posted TLP enters its queue with its last beat, after its payload lines
have been written to the payload FIFO, so a TLP can never start before its
data is stored. The payload FIFO holds ``CFG.tx_p_data_bytes`` (4 KB), one 64-byte line
per input beat, in two single-port banks by line. The writer waits for the
cycle in which the reader uses its bank. The issue stage tells the FIFO a
cycle ahead that it will read (``posted_read_next``), and the FIFO keeps that
in its own register, so its ``write_ready`` comes from registers alone and
``p_ready`` has no path from any input. The FIFO is laid out as a block of
its own, where a path from its read input to ``write_ready`` would get no
time under the port budgets.

The last four lines written to the payload FIFO are also kept in flops, enough
for a whole 256-byte payload. The reader can take the line at the head from
these flops instead of the RAM while at most four lines are stored. A line
written with an injected ECC error is marked and always read from the RAM, so
that the injection is still seen.

NP entries carry the one payload DW of I/O and configuration writes. The Cpl
queue takes UR and CA completions and DMA read completions, alternating
between the two sources when both are valid.

Ordering
--------

We count posted TLPs entering and leaving the P queue in 32-bit counters.
Every NP and Cpl entry is stamped with the entering count on arrival. An entry
at the head is held while its stamp is ahead of the leaving count by at most
the number of posted entries still queued. A counter wrap can only make an
entry wait for later posted TLPs, never let it pass an earlier one, and it
takes 2^32 posted TLPs leaving while the entry waits. Once a head has been seen
clear it stays clear until it leaves.

- P never waits for NP or Cpl.
- A completion with RO set passes when ``relaxed_ordering_enable`` is set.
- IDO never lets a completion pass here. The rule compares the completion's
  Completer ID with the write's Requester ID, and on transmit both are the
  root port.
- An RO completion cannot pass an older completion in its own queue.

Credits
-------

Consumed header and data credits are kept per class in 8-bit and 12-bit
counters. A head fits when its class is infinite or when
``(limit - (consumed + need)) mod 2^n <= 2^(n-1)``, with a header need of 1
and a data need of ``ceil(length / 4)`` for TLPs with data. Header and data
infinity are honoured separately. Credits are charged when the arbiter picks
the TLP. The limit is registered and the fit is registered again with the head
qualification below, so a returned credit is seen two cycles later.

Head qualification
------------------

Credit fit, ordering and tag expiry are computed for the entry that will be
the head in the next cycle and stored in one register per class. That entry is
the current head when it stays, or otherwise the entry behind it (the register
file output, or the input TLP when the queue is empty). When a class is
granted, the fit of its next head is computed against the consumed counts
that include the grant, so the head that follows is never let through on a
stale check, and two heads of the same class can leave in consecutive cycles.

The qualification reads ``tag_expired`` and the posted counters a cycle
before the grant. Ordering can only become clear over time, so a stale value
only delays an entry. A tag that expires in the cycle before its request is
granted is sent anyway, and lrc_tag_tracker quarantines a tag that is sent
after its timeout.

Arbitration
-----------

A head is eligible when DL is active, the issue stage is free and its class
is qualified. The arbiter alternates between CPU requests and completions
owed to devices, and within CPU requests between P and NP. A class that is out
of credit or held by its stamp is simply not eligible, so it never blocks
another class. At most one TLP is picked per cycle.

A request whose tag was flagged in ``tag_expired`` when it was qualified as
the NP head is dropped without credits and reported on ``np_cancel``. This
happens even when DL is not active.

Beat issue and latency
----------------------

The issue stage turns the picked TLP into one descriptor per cycle. A
descriptor that reads a RAM line goes through a register stage, the RAM read
and two cycles of RAM latency before the beat is formed and put into a
five-entry output queue. Five beats of about 720 bits stay below the 4,096-bit
limit for a flop array and still cover the three stages in flight. A descriptor is issued only when the output queue has
room for every beat in flight, so the RAM pipeline never stalls.

When the pipeline is empty, a header-only descriptor and a posted descriptor
whose line is in the flop copy skip it and go straight into the output queue,
so a beat never passes one still in the pipeline. The flop copy is read by a
four-way mux with the registered FIFO read pointer as select, so the skip adds
only a two-way data mux after the arbiter. The pick cycle starts from the
qualification registers, so it holds the arbiter, the launch mux and the beat
formation, with no credit or stamp arithmetic.

A DMA completion that starts inside a line reads one line ahead and shifts the
pair into place, so its first descriptor produces no beat and it may end with a
flush descriptor that reads nothing. Its slot is released when the last read of
the completion is sent to the RAM, or at once for a CA completion.

.. list-table::
   :header-rows: 1
   :widths: 50 15 35

   * - path, no contention
     - cycles
     - measured by
   * - NP or Cpl header-only TLP, input beat to first beat at lrc_dl_tx
     - 2
     - ``latency_and_link_state``
   * - posted write of up to four payload beats, last input beat to first beat
     - 2
     - ``posted_write_latency``
   * - DMA completion, ``dma_cpl`` handshake to first beat
     - 5
     - ``dma_completion_latency``

The 2-cycle budget of the specification holds for header-only TLPs, which
covers every MRd on the AR-to-link path, and for posted writes that find their
payload in the flop copy. A posted write behind more than four stored lines
reads the RAM, which adds three cycles, and that only happens when the queue
is busy anyway.

A DMA completion takes 5 cycles: the queue entry, the registered read request
to the read buffer, two cycles of RAM latency with the ECC check, and the
output queue. Its data was written long before, so no flop copy holds it. The
request register cannot be removed within one stage, because the read request
would then carry the credit check and arbiter into the bank arbitration of
lrc_axi_in that also drives RREADY.

With ``tlp_ready`` held high the unit streams one beat per cycle. The unit
testbench measured the rates below with infinite credits (``make test``).

.. list-table::
   :header-rows: 1
   :widths: 50 15 35

   * - stream, 100 TLPs
     - B per cycle
     - test
   * - 256-byte posted writes
     - 64.0
     - ``posted_throughput``
   * - 256-byte DMA read completions at 256-byte MPS
     - 64.0
     - ``read_completion_throughput``

Errors and progress timer
-------------------------

An uncorrectable word in a payload line (posted FIFO or read buffer) sets
``bad`` on that beat and every later beat of the TLP, so lrc_dl_tx nullifies
it, and reports ``ERR_UNCORRECTABLE_INT``.

When the P head has waited for posted credits for more than
``cpl_timeout_cycles`` (zero selects 26,650,000 cycles, 50 ms), the unit
reports ``ERR_FC_PROTOCOL`` once for that head. Flow Control Protocol Error is
fatal at its default severity, so lrc_err starts containment, and the drain
then answers the blocked AXI writes. The timer restarts whenever the head
leaves or its credits fit.

``drain`` is registered at the unit input, so the unit acts on a drain one
cycle after lrc_err raises it, like every other unit, and no path runs from
the port to the ready outputs. Under ``drain.drain`` every queue, the payload
FIFO and the output queue are flushed, every ready is high, and input is dropped. ``tlp_valid`` falls in the
first drain cycle even in the middle of a TLP or while ``tlp_ready`` is low,
because lrc_dl_tx discards its own state in the same drain. Nothing is released
to lrc_axi_in, which resets its slots at ``link_reset``.

Verification
------------

The unit testbench in ``dv/unit/transmit`` joins lrc_tx_tl and lrc_axi_in and
checks them against a Python model of the rules above (``make test``). The
tests for this unit cover class order and payloads under backpressure,
arbitration fairness, header and data credits with modular wrap and infinite
credits, a class out of credit next to two that flow, stamps with RO and IDO
completions, DMA completions behind CPU posted writes, cancellation of expired
tags, the progress timer, drain (also with ``tlp_ready`` low in the middle of a
TLP), reset under traffic, both ECC paths and the rates and latencies above.
``posted_write_latency`` checks the 2-cycle budget for writes of one, three and
four payload beats and their data. ``posted_data_ecc`` checks that a line
written with an injected error is read from the RAM and nullifies its TLP.
``credit_exact_back_to_back`` sends one-beat writes of one class in
consecutive cycles against a data limit that stops the third, so a stale
qualification would be seen. Every grant is also checked by an assertion
against the live consumed counts.

``test_tx_queue`` runs ``lrc_tx_queue`` alone against a list model with random
input, output and flush, in flops (16 bits by 4), in one row of 32-deep
register files (140 bits by 32) and in the 128-deep register files of the
piece queue (76 bits by 128). It checks the count, the head, the follower and
that the head is never empty for more than two cycles while entries wait.

Synthesis
---------

We synthesized the unit alone with the flow step and timing script that
``make synth`` runs, with the project config and SDC and with the flop array
limit at 4,096 bits (``SYNTH_MEMORY_MAX_BITS=4096``). The run used the speed
script and took 9 minutes on a loaded machine. The largest flop array is the
output queue of 3,585 bits. Slack is in picoseconds at the slow corner.

.. list-table::
   :header-rows: 1

   * - Cells
     - Area (µm²)
     - WNS
     - TNS
     - Failing endpoints
     - Register WNS
   * - 70,242
     - 17,312.8
     - -349.2
     - -573,932.8
     - 3,616
     - 639.8

Every failing path starts or ends at a unit port, most of them at ``drain``
(to the input readies and to the output queue), so the result is ``ports
only``. The worst register path (27 levels) runs from the last read stage of
the issue pipeline into the output queue. The timing script counts SRAM macros as storage but
not register file macros, so we timed the paths to and from the 17
``fakeregfile_32x46`` macros separately with OpenSTA. The worst starts at the
NP register file output and ends at the NP qualification register with
737.2 ps of slack.

``p_valid`` and ``p_tlp`` leave the send stage of lrc_axi_out from flops, so
``syn/constraint.sdc`` gives them the register split (375 ps on this side).
The qualification of a posted head that enters an empty queue, about 1,050 ps
after the port, then fits the cycle.

Known limits
------------

- DMA read completions take 5 cycles from ``dma_cpl`` to lrc_dl_tx, against
  the 2-cycle budget that header-only TLPs and posted writes meet. The
  specification sets no latency target for completions.
- A head that leaves while exactly one entry waits behind it, written to the
  register file in the cycle before, leaves the head register empty for up to
  two cycles while that entry is read.
- The synthesis figures above are of one unit run before layout. ``make synth``
  has not been run for the whole design with these sources.
