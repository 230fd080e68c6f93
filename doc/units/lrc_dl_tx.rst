lrc_dl_tx
=========

lrc_dl_tx is the transmit half of the data link layer. It gives every TLP from
lrc_tx_tl its sequence number and framing DW, keeps a copy in the 32 KB replay
ring until the device acknowledges it, and packs fresh TLPs, replayed TLPs and
DLLPs into 512-bit link beats with two pipelined LCRC lanes. It answers NAKs
and replay timeouts by replaying the ring, counts REPLAY_NUM, and sends ACK,
NAK, InitFC and UpdateFC DLLPs for the receive side.

Source files are listed in ``rtl/dl_tx/dl_tx.f``:

- ``lrc_dl_tx.sv``: top, wiring, ECC injection pulses and the three bit slices of the stream buffer lines.
- ``lrc_dl_tx_frame.sv``: input register, header encoding, framing DW, packet-form chunks.
- ``lrc_dl_tx_lines.sv``: one 11-bit slice of every stream buffer word (DW and bad flag), chunk alignment, the packer window and a copy of the low read position bits.
- ``lrc_dl_tx_buffer.sv``: stream buffer pointers and dirty lines, replay ring RAM, line write-back, replay fill and its parked line.
- ``lrc_dl_tx_pack.sv``: descriptor queue, beat layout, LCRC lanes.
- ``lrc_dl_tx_insert.sv``: LCRC insertion and output queue.
- ``lrc_dl_tx_dllp.sv``: DLLP selection and CRC.
- ``lrc_dl_tx_replay.sv``: sequence numbers, ACK/NAK handling, replay index, replay timer, REPLAY_NUM, replay walker.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - port
     - dir
     - description
   * - ``clk``, ``rst_n``
     - in
     - core clock, asynchronous active-low reset
   * - ``settings``
     - in
     - reads ``replay_timer_limit``, ``updatefc_period``, ``ecc_inject[RAM_REPLAY]`` and ``ecc_inject[RAM_REPLAY_INDEX]``
   * - ``drain``
     - in
     - ``drain`` drops the TLP side, ``link_reset`` returns sequence numbers, ring, index pointers and timers to reset values
   * - ``tlp_valid``, ``tlp_ready``, ``tlp``
     - in/out
     - TLPs from lrc_tx_tl, header with the first beat, payload from DW 0, ``bad`` on any beat nullifies the TLP, at most 512 payload bytes (the block sends at most 256)
   * - ``dl_state``
     - in
     - TLPs start only in ``DL_ACTIVE``, UpdateFC is sent only in ``DL_ACTIVE``
   * - ``dllp_request``
     - in
     - ACK or NAK to send (latest wins), and the InitFC1 and InitFC2 levels
   * - ``acknak_received``
     - in
     - ACK or NAK from the device, one per cycle at most
   * - ``initfc2_sent``
     - out
     - to lrc_dl_rx, high from the cycle after the packer takes the Cpl DLLP of an InitFC2 set until ``send_initfc2`` falls
   * - ``rx_credits``
     - in
     - cumulative credits allocated for P and NP, advertised in InitFC and UpdateFC
   * - ``link_tx_valid``, ``link_tx_ready``, ``link_tx``
     - out/in
     - link beats with start and stop markers, held stable while ``link_tx_ready`` is low, no empty cycle inside a packet while ``link_tx_ready`` is high
   * - ``retrain_request``
     - out
     - one-cycle pulse on REPLAY_NUM rollover
   * - ``replay_empty``
     - out
     - nothing unacknowledged and no TLP in the unit, or ``drain`` is high
   * - ``err``
     - out
     - one-cycle pulses of ``ERR_REPLAY_TIMEOUT``, ``ERR_REPLAY_ROLLOVER``, ``ERR_DL_PROTOCOL`` and ``ERR_UNCORRECTABLE_INT``, no header log
   * - ``replay_ecc``, ``index_ecc``
     - out
     - ECC events of the replay ring and the replay index

``tlp_ready`` and ``link_tx_valid`` stay low in reset.

Pipeline
--------

A fresh TLP passes six registers between its input handshake and
``link_tx``, which is the 6-cycle budget of the data link transmit path. The
packer starts a TLP only once its last beat is in the input register, so a
TLP of one or two input beats leaves after 6 cycles and a longer one waits one
cycle for each further beat (8 cycles for a 256-byte write offered back to
back):

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - work
   * - 0
     - handshake, the beat is stored in the input register
   * - 1
     - header encoded (TD cleared), framing DW built, packet-form chunk appended to the stream buffer at the ring write position
   * - 2
     - packer lays out the beat from the stream buffer, the descriptor queue and the DLLP queue, starting a TLP whose last beat is in the input register
   * - 3
     - packed beat feeds the two LCRC lanes
   * - 4
     - beat waits beside the lanes
   * - 5
     - LCRC inserted (inverted for a nullified TLP), beat written to the 5-entry output queue
   * - 6
     - beat on ``link_tx``

The stages after the packer never stall. The packer issues a beat only when
the output queue has room for it and for every beat already in flight, so
``link_tx_ready`` reaches no logic beyond the queue. ``test_latency_and_format``
measures 6 cycles for TLPs of one or two input beats, 7 for three and 8 for
four.

Framing and the stream buffer
-----------------------------

The framing DW carries the link length (framing, header, payload and LCRC
DWs) and the sequence number in the STP layout. The frame stage turns each
input beat into a chunk of at most 16 DWs in packet form: framing DW and
header first, payload after them. The header pushes the last payload DWs of a
beat into the next chunk, so a TLP whose packet form needs one more line than
its payload holds the input register for one extra cycle. For 256-byte writes
with a 64-bit address this is one cycle in five.

Chunks are appended to a 128-DW stream buffer whose DW positions are the ring
positions modulo 128. The buffer holds eight ring lines. Each finished line is
written to the replay ring in the next cycle, and the open line is written in
a spare cycle, so the RAM sees at most one whole-line write per cycle and no
write mask is needed. The packer reads up to 16 DWs per beat from the buffer
read position.

The open line is written with zeros from the write position on, because
those DWs of its slot hold older or unreset data. Every 64-bit word of a
written line therefore has known check bits, also in a gate-level run from
unknown state. Ring room is counted from the start of the line that holds the
free position, so the open line never shares a RAM line with unacknowledged
DWs of the previous lap, which its whole-line write would destroy.

A descriptor (link length, sequence number, dead flag) is queued for every
TLP, so the packer never parses framing DWs. The queue holds 8 descriptors and
shows the packer its two oldest entries.

The buffer is sized for TLPs that are not yet complete. A TLP is held back
until its last beat has arrived, and up to then all of it must fit in the
buffer beside nothing else, so a TLP of 512 payload bytes fits. Eight lines
also leave the frame stage room to run ahead while the packer waits for the
link, which keeps 256-byte writes near the frame stage limit of 51.2 bytes
per cycle.

Packing rules
-------------

Every packet starts and ends on a DW boundary, and slot 0 of the markers is
the lower DW. A beat is laid out as follows:

- A TLP that continues from the previous beat starts at DW 0. If it ends in
  the beat, one DLLP may follow it, then one new TLP may start.
- Otherwise one DLLP may take DW 0 and 1, then a TLP may start. If no DLLP was
  placed and that TLP ends in the beat, a second TLP may start after it.
- A beat holds at most two starts, two stops and two TLPs, and one DLLP.
- A fresh TLP is not started before its last beat is in the input register.
  From then on the frame stage appends a chunk every cycle unless the buffer
  already holds more than the packer can send in the next cycle, so the rest
  of the TLP is always loaded in time. A replayed TLP is started once its
  first beat is loaded, and the replay fill keeps up with the packer.
- A TLP in progress is never interrupted and never waits for data, so its DWs
  follow back to back on the link whenever ``link_tx_ready`` is high.
- DLLPs go first whenever a start is free. TLP credit and replay stalls do not
  hold them back, and no TLP whose data is still arriving is in progress.

The LCRC lanes take the header and payload DWs of one TLP each, seeded with
the sequence number. TLPs alternate between the lanes, so the two TLPs of a
beat always use different lanes. A nullified TLP gets the inverted LCRC and
``stop_bad``.

DLLPs
-----

The DLLP queue holds two finished DLLPs (SDP token, body, CRC-16). One DLLP is
chosen per cycle in this order: ACK or NAK, InitFC, UpdateFC P, UpdateFC NP.

- ACK and NAK carry the last requested sequence number. A request that
  arrives before the previous one was queued replaces it.
- While ``send_initfc1`` or ``send_initfc2`` is high, a set of P, NP and Cpl
  InitFC DLLPs is sent in that order, and the next set 128 cycles after the
  Cpl DLLP of the last one is queued (about four sets per microsecond). A set
  never mixes InitFC1 and InitFC2.
- When ``send_initfc2`` rises, the first InitFC2 set is queued at once and does
  not wait out the period of the last InitFC1 set. An InitFC1 set already
  begun is finished first, and a pending ACK or NAK goes ahead of each DLLP of
  the set.
- ``initfc2_sent`` rises in the cycle after the packer takes the Cpl DLLP of
  an InitFC2 set and stays high until ``send_initfc2`` falls or a link reset.
  Every packet the packer places later follows that set on the link, so
  lrc_dl_rx enters ``DL_ACTIVE`` only after a whole InitFC2 set has been
  committed to the link.
- In ``DL_ACTIVE`` an UpdateFC for P or NP is sent when its credits differ from
  the last value sent, at most once per 32 cycles per class, and both are sent
  every ``updatefc_period`` cycles. A period of zero selects 4096 cycles
  (7.7 us).
- HdrScale and DataScale are zero. Infinite credits are advertised as zero,
  and Cpl is always advertised as 0/0. No UpdateFC is sent for Cpl.

Sequence numbers and the replay ring
------------------------------------

NEXT_TRANSMIT_SEQ and ACKD_SEQ reset to 0 and 4095. A fresh TLP takes
NEXT_TRANSMIT_SEQ when it starts, and the counter moves on when its last beat
has been taken, unless the TLP was nullified. A nullified fresh TLP therefore
shares its number with the next TLP.

The replay ring stores the framing DW and the TLP without LCRC, DW-packed, in
512 lines of 512 bits in one single-port ``lrc_ram``. The replay index is a
2048-entry ``lrc_ram`` addressed by the low 11 bits of the sequence number.
Each entry holds the ring position just after the TLP and a dead flag. The
entry is written when the last beat of the TLP is taken. A nullified TLP
writes its entry with the dead flag, and the next TLP with the same number
overwrites it.

An ACK or NAK whose sequence number is ACKD_SEQ or an unacknowledged TLP is
accepted. Any other number is reported as ``ERR_DL_PROTOCOL`` and ignored. An
accepted number past ACKD_SEQ moves ACKD_SEQ at once, clears REPLAY_NUM, and
queues one index read. Its result becomes the ring free position. ACKs that
arrive while a read is queued replace it, so one lookup purges any number of
TLPs. The index port serves the purge ahead of the end write of a one-beat
TLP, but yields to it for one cycle at most, so an uncontended TLP is never
delayed and a stream of TLP ends cannot starve the purge. Under a stream of
minimal TLPs each purge still costs one cycle. The end write of a longer TLP
always goes first, because the packer may already be sending that TLP and
needs its last chunk in time. A start beat separates two such writes, so the
purge still gets the port.

New TLPs wait at their first beat while any of these holds:

- a replay is requested or running,
- the ring lacks room for the whole TLP (framing, header and payload DWs),
  counted from the start of the line that holds the free position,
- 2047 TLPs are unacknowledged, counted up to the last finished purge. This is
  the Tx SEQ stall of the base specification, which stops the transmitter when
  (NEXT_TRANSMIT_SEQ - ACKD_SEQ) mod 4096 reaches 2048, and it also keeps an
  index entry from being overwritten before its purge has read it,
- ``dl_state`` is below ``DL_ACTIVE``,
- the stream buffer or the descriptor queue is full.

2048 minimal TLPs would fill the 8192-DW ring exactly. With the free position
at a line start the ring never stops minimal TLPs before the sequence limit
does. Inside a line it gives up to 15 DWs, so it can stop them after 2044.
``test_outstanding_limit_and_wrap`` checks that exactly 2047 go out without an
ACK, and ``test_ring_full`` that exactly 118 writes of 256 bytes with a 64-bit
address (69 ring DWs each) go out without an ACK.

Replay
------

A NAK or a replay timeout requests a replay. A replay runs in three steps:

1. New TLPs stop at the next TLP boundary. The unit waits until every fresh
   TLP already taken has left the packer, every ring line has been written,
   and no purge is pending.
2. The ring is read line by line from the free position to the write
   position into the stream buffer, one line a cycle and up to eight lines
   ahead of the packer. The data returns two cycles after the read, so a line
   whose slot the packer has not yet left waits in a parked line register and
   enters the slot as soon as it is free. With the link taking every beat, a
   replayed TLP does not wait for its data. The walker reads each framing DW
   from the buffer, looks up the index entry of its sequence number, and
   queues a descriptor. A TLP whose entry is dead, or whose entry does not
   end where the TLP ends, is a nullified TLP whose number was reused, and it
   is replayed nullified again.
3. When the walker has reached the write position and the packer is empty,
   the line holding the write position is read back into the buffer, because
   fresh appends rewrite that line as a whole. Then new TLPs may start, or the
   next replay starts if one was requested meanwhile.

Replayed TLPs keep their sequence numbers and use the same packer, lanes and
markers as fresh ones. An ACK during a replay purges the ring as usual. TLPs
still being replayed may already be acknowledged, which the device discards
as duplicates.

Replay rules that verification needs:

- REPLAY_NUM increments once per replay, when the replay is requested and no
  replay is waiting to start. A NAK or timeout that arrives while a replay
  waits to start joins it.
- A NAK during a running replay is accepted and its purge is done, and one
  further replay is requested. It starts when the running replay has finished
  and covers everything after the new ACKD_SEQ. REPLAY_NUM counts it.
- REPLAY_NUM is cleared by any ACK or NAK that acknowledges at least one TLP.
  A NAK that acknowledges TLPs and requests a replay leaves REPLAY_NUM at 1.
- When REPLAY_NUM rolls over from 3 to 0, ``retrain_request`` pulses and
  ``ERR_REPLAY_ROLLOVER`` is reported. The replay still runs, and the physical
  layer holds it back with ``link_tx_ready`` while the link retrains.

These rules and the timer rules below follow the Murphi model of the replay
pipeline. It lets a NAK that arrives during a replay wait for that replay to
end, starts a replay only once the fresh TLP on the link and the index reads
are done, and lets the replay timer expire only outside a replay. The
protocol model restarts a replay at once on such a NAK. Both deliver every TLP
exactly once, and the unit follows the pipeline model because it describes
this pipeline.

Replay timer
------------

The timer counts core clock cycles up to ``replay_timer_limit``. A limit of
zero selects 3250 cycles (6.1 us), which is the simplified REPLAY_TIMER limit
of 24,000 symbol times at 32.0 GT/s.

- It starts when the packer issues the beat in which a fresh TLP ends, if it
  is not running.
- It restarts when an ACK or NAK acknowledges TLPs and some remain
  unacknowledged, and stops when none remain.
- It stops when a replay is requested, does not count during the replay, and
  restarts when the replay ends.
- It holds while ``dl_state`` is below ``DL_ACTIVE`` and stops while ``drain``
  is high.

On expiry a replay is requested and ``ERR_REPLAY_TIMEOUT`` is reported.

Data errors
-----------

A TLP is nullified, never sent with a good LCRC, when ``tlp.bad`` is seen on
any of its beats or when a replay-ring read flags one of its DWs
uncorrectable. Each nullified TLP reports ``ERR_UNCORRECTABLE_INT``, and two
that end in the same beat share one pulse. An uncorrectable index entry
reports the error. In a purge it leaves the free position unchanged, and in a
replay the TLP is nullified. Containment follows in every case.

An uncorrectable framing DW loses the length and sequence number of its TLP,
so the rest of the ring can no longer be parsed. The base specification has
no rule for a replay buffer that cannot be read, and we settle it as follows:

- The walker stops at that DW and reports ``ERR_UNCORRECTABLE_INT``. The
  TLPs queued before it are replayed, and the replay ends after them.
- The TLP with the bad framing DW and every TLP after it are not sent again.
  Nothing read from the damaged part of the ring reaches the link.
- Fresh TLPs resume after the replay. The line holding the write position is
  read back as after any replay, so they are stored correctly.
- The device still waits for the lost TLP, so it NAKs or lets the replay
  timer expire. Every later replay stops at the same DW and reports the
  error again, and REPLAY_NUM rolls over and requests a retrain as usual.
- The link recovers through containment, which ``ERR_UNCORRECTABLE_INT``
  triggers at its default severity. The drain and link reset discard the
  ring. If software makes the error non-fatal, the link stays in this state
  until software resets it.

Drain and link reset
--------------------

``drain`` and ``settings`` are registered at the unit input, so the unit acts
on a drain one cycle after lrc_err raises it, like every other unit, and a
register value one cycle after it is written. While ``drain.drain`` is high
the input accepts and drops every beat, and the
frame stage, stream buffer, descriptor queue, walker and replay sequence are
cleared. A TLP that the packer was sending is cut off at the last beat issued,
and its LCRC lane drops it at the same edge.
Beats already in the pipeline still leave under ``link_tx_ready``. DLLPs keep
flowing. ``replay_empty`` is high during drain, because the replay buffer is
discarded.

ACKs and NAKs received during drain are ignored. A purge already accepted
still completes, whether it is pending or its index read is in flight, so a
drain that ends without a link reset leaves the free position at the end of
the TLP named by ACKD_SEQ.

A drain leaves the ring holding whole TLPs only, so a replay after a drain
that ends without a link reset reads it correctly:

- A TLP cut off before its last beat was taken has no index entry and no
  sequence number yet. The ring write position and the buffer read position
  move back to its framing DW, and the dirty flags of the lines after its
  first line are cleared. Such a TLP holds at most 112 DWs (512 payload
  bytes), so the buffer slot of its first line still holds that line.
- A TLP whose last beat was taken has its index entry and number. Its tail
  chunk of at most five DWs is appended in the drain if it was still pending,
  so the TLP stays whole in the ring and a later replay sends it. The tail is
  appended even without buffer room, because it reaches at most the next line,
  which is never dirty, and the drain discards what the packer has not read.

``drain.link_reset`` also clears the sequence numbers, the ring pointers, the
purge and timer state, REPLAY_NUM, the pending ACK or NAK and the output queue.
Index entries are not cleared, because an entry is read only for a sequence
number that was written since.

Verification
------------

The unit testbench is ``dv/unit/dl_tx`` and runs with
``.venv/bin/python -m pytest -q dv/unit/dl_tx`` (also part of ``make test``).
It decodes every link beat back into packets, checks the marker rules, checks
the LCRC and DLLP CRC with a bit-serial implementation written from the
polynomials, and runs a device-side receiver that delivers TLPs in order. It
checks that every TLP is sent fresh exactly once with the right sequence
number and bytes, that every good TLP is delivered exactly once in order, and
that a replayed TLP matches its first transmission, and fails any test with
a cycle in which ``link_tx_ready`` is high and no beat follows inside a TLP.
Assertions in the RTL run in every test from the first reset on. One of them
tracks the packet open on ``link_tx`` and requires a beat in every ready cycle
until it ends, and another requires the packer to issue whenever a TLP is in
progress and the output queue has room.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - test
     - covers
   * - ``test_latency_and_format``
     - every TLP kind and payload size around the beat boundaries, header layout with TD cleared, latency at most 6 cycles for one input beat and 6 plus the beats past the second for longer TLPs
   * - ``test_back_to_back_minimal``
     - 600 header-only TLPs back to back at one per cycle, then two TLPs per beat under backpressure
   * - ``test_outstanding_limit_and_wrap``
     - stall at exactly 2047 unacknowledged, then 8200 TLPs in all, so sequence numbers wrap twice
   * - ``test_ring_full``
     - stall when the ring lacks room for the next 256-byte write
   * - ``test_backpressure_and_throughput``
     - random traffic with ``link_tx_ready`` high 55 % of cycles, then 256-byte writes with ready high 92.3 % of cycles and ACKs after 500 cycles
   * - ``test_paused_input``
     - a 256-byte write paused after its first beat is not started and an ACK requested meanwhile leaves within 16 cycles, then random pauses inside TLPs with backpressure and DLLP requests, no empty ready cycle inside a TLP
   * - ``test_nak_replay``
     - NAKs for rejected TLPs, replay in order, delivery exactly once
   * - ``test_nak_during_replay``
     - a NAK that arrives while a replay runs
   * - ``test_replay_timer``
     - timeouts without ACKs, replays, REPLAY_NUM rollover and one retrain request
   * - ``test_nullified``
     - ``tlp.bad`` TLPs nullified without taking a sequence number, and replayed nullified after a NAK
   * - ``test_dllps``
     - InitFC1 and InitFC2 sets with their values, ACK and NAK with latest-wins, UpdateFC on change and by period
   * - ``test_drain_and_link_reset``
     - drain in mid-traffic, link reset, sequence numbers from 0 again
   * - ``test_drain_without_link_reset``
     - drain raised while the index read of an ACK purge is in flight and dropped without a link reset, then a full ring of 256-byte writes with the sequence numbers going on
   * - ``test_drain_cut_without_link_reset``
     - drain without a link reset that cuts off a 256-byte write after its first beat, then one that comes while a tail chunk waits for buffer room under a stopped link, each followed by new TLPs and a NAK whose replay must send every TLP of the ring once, in order and as first sent
   * - ``test_protocol_error``
     - an ACK for a number never sent
   * - ``test_random_traffic``
     - three fixed seeds of random kinds, sizes, gaps, backpressure, NAKs and nullified TLPs
   * - ``test_replay_ecc``
     - double-bit error injected into the replay ring, nullified replay, error reported
   * - ``test_reset_mid_traffic``
     - ``rst_n`` asserted in mid-traffic, then a TLP offered in the first cycle after reset
   * - ``test_replay_timer_default``
     - ``replay_timer_limit`` of zero, no replay with ACKs returning 3200 cycles after a TLP, then a timeout 3250 cycles after the TLP leaves when ACKs stop, and the replay that follows
   * - ``test_replay_without_stalls``
     - replay of 256-byte writes at unaligned ring positions with random DLLP requests, no cycle without a beat inside a TLP with ready high and under backpressure
   * - ``test_replay_framing_error``
     - double-bit error in the line holding a framing DW, replay up to the TLP before it, fresh TLPs after it, then the device missing that TLP, repeated replays, REPLAY_NUM rollover, and recovery after drain and link reset
   * - ``test_initfc2_set_in_init2``
     - InitFC2 set on the link within 16 cycles of ``send_initfc2`` while the InitFC1 period still runs, P, NP and Cpl in order with the advertised values, three more sets 128 to 132 cycles apart, nothing else meanwhile, ``initfc2_sent`` before the Cpl DLLP reaches the link and low after ``send_initfc2`` falls
   * - ``test_ring_lines_known``
     - every replay ring write of random traffic with gaps and backpressure, up to a full lap, holds the ring DWs of the TLPs sent and zeros past them, and the last write of each line holds the whole line
   * - ``test_ring_full_in_free_line``
     - a ring filled to the sequence limit with the free position inside a line, then a NAK whose replay starts in that line and must match the first transmission

Measured by ``test_backpressure_and_throughput`` (part of ``make test``),
256-byte writes reach 50.4 payload bytes per cycle with ``link_tx_ready`` high
92.3 % of cycles, against the 48-byte target.

Known limitations
-----------------

- At most one DLLP is placed per beat.
- A TLP whose packet form needs one line more than its payload costs one input
  cycle, which caps 256-byte writes at 51.2 payload bytes per cycle.
- A TLP of more than two input beats starts one cycle later for each further
  beat, because it waits for its last beat. Header-only TLPs keep the 6-cycle
  latency.
- A drain cuts off the TLP being sent at the last beat issued, while the link
  is being disabled or is down.
- The replay timer starts when the ending beat is issued by the packer, up to
  the output queue depth of cycles before it leaves ``link_tx``.
- The unit maps to 137,952 cells and 32,876.3 um2, with +286.2 ps of
  register-to-register slack at the slow corner. This was measured with the
  synthesis step and timing script of ``make synth`` run for this unit alone
  (``LRC_SYNTH_ONLY=lrc_dl_tx``). The deepest register path is the packer
  stage, from the descriptor read pointer to the buffer read position (30
  levels). Every path meets the clock, the worst by 190.9 ps (``replay_empty``,
  15 levels). ``tlp_ready`` runs 17 levels from the header register of the
  frame stage through the ring room check and the take, and meets its 700 ps
  output budget by 316.5 ps. lrc_tx_tl needs only 196 ps behind that port, so
  the SDC gives this side the larger share of the net.
