lrc_dl_rx
=========

lrc_dl_rx is the receive half of the data link layer. It takes one link beat
per cycle from the physical layer, checks every TLP (LCRC, sequence number,
framing Length), passes the beat on to lrc_rx_tl with DLLPs taken out of the
markers and one verdict per TLP, and schedules ACKs and NAKs for lrc_dl_tx. It
also checks and decodes DLLPs, hands received ACKs and NAKs to lrc_dl_tx, and
runs flow-control initialization and the credit limits that lrc_tx_tl obeys.

The link receive side has no ready, so the unit never stalls. Every beat takes
the same fixed path, and nothing in it depends on the packet mix.

The source files are listed in ``rtl/dl_rx/dl_rx.f``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - file
     - contents
   * - ``lrc_dl_rx.sv``
     - top, acceptance gating, three LCRC lanes
   * - ``lrc_dl_rx_frame.sv``
     - packets per beat, lane inputs, DLLP extraction, stream markers
   * - ``lrc_dl_rx_check.sv``
     - verdicts, NEXT_RCV_SEQ, NAK_SCHEDULED, Ack latency timer
   * - ``lrc_dl_rx_dllp.sv``
     - DLLP CRC check and decode, DL state machine, credit limits
   * - ``lrc_dl_rx_pkg.sv``
     - unit-internal types and constants

The completion lookups are formed by ``lrc_rx_lookup`` and ``lrc_rx_segments``
from ``rtl/receive``, which lrc_rx_tl uses to split the same beats.

Ports
-----

Every output is driven from flops, with no combinational path from an input.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - port
     - dir
     - description
   * - ``clk``, ``rst_n``
     - in
     - core clock, asynchronous active-low reset
   * - ``settings``
     - in
     - only ``acknak_latency_limit`` is read (cycles, zero selects 21)
   * - ``drain``
     - in
     - ``drain`` drops packets and ``link_reset`` returns the link-facing state to reset values (``contain`` is not read)
   * - ``link_rx_valid``, ``link_rx``
     - in
     - link beat and its markers (``link_beat_t``)
   * - ``link_up``
     - in
     - link state from the LTSSM model, low forces DL_INACTIVE
   * - ``initfc2_sent``
     - in
     - from lrc_dl_tx, high once a whole InitFC2 set has been taken by its packer in DL_INIT2
   * - ``dl_state``
     - out
     - DL_INACTIVE, DL_INIT1, DL_INIT2, DL_ACTIVE
   * - ``dllp_request``
     - out
     - ``acknak`` is a one-cycle request and lrc_dl_tx keeps the newest one. ``send_initfc1`` and ``send_initfc2`` are levels.
   * - ``acknak_received``
     - out
     - one ACK or NAK from the device per cycle, one-cycle pulse
   * - ``tx_credit_limit``
     - out
     - device credit limits per class (``fc_credits_t``)
   * - ``rx_valid``, ``rx_stream``
     - out
     - beat toward lrc_rx_tl, only when it carries TLP DWs or TLP markers
   * - ``rx_verdict``
     - out
     - ``valid[i]`` equals ``rx_stream.stop[i]``, ``kind[i]`` is the verdict of that TLP
   * - ``cpl_lookup``
     - out
     - completion headers that complete in the beat on ``rx_stream``, slot 0 first, to lrc_tag_tracker
   * - ``err``
     - out
     - ERR_BAD_TLP, ERR_BAD_DLLP and ERR_RECEIVER events, no header log

Pipeline
--------

A beat on ``link_rx`` in cycle 0 is on ``rx_stream`` in cycle 4 with the
verdicts of the TLPs whose LCRC DW it carries. DLLP effects (received ACK/NAK,
credits, state) also become visible in cycle 4. The latency is fixed, so a
verdict always rides with the stream beat that carries its LCRC DW.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - work
   * - 0
     - Packets of the beat from the markers and the open-packet register, sequence
       numbers of the starts, content masks, lane assignment. Registered with the beat.
   * - 1
     - LCRC lanes take the beat. STP token and Length checked against the DW
       count, LCRC DW and DLLP words extracted, TLP starts and stops compacted
       into stream slots.
   * - 2
     - Lanes fold the beat. DLLP CRC-16 checked.
   * - 3
     - Lane results compared, sequence check, verdicts, ACK/NAK request. DLLPs
       applied to the state machine and credits. Completion lookups of the
       beat formed. Outputs registered.

Stage 0 works directly on the input port, so it holds only the marker decode,
a 16:1 mux of the 12-bit sequence number and the mask compares. The rest of the
STP token is read in stage 1 from the registered beat. The 12-bit sequence arithmetic of stage 3
(``NEXT_RCV_SEQ`` minus one, plus one, and the distance of each slot) is formed
from the register in parallel, so the verdict chain after the 32-bit LCRC compare
only selects.

The beat waits in stage 3 for its verdicts and meets no logic there, so the
completion lookups of lrc_rx_tl are formed in that cycle and leave from a
register with the beat. lrc_tag_tracker answers them in the cycle that
lrc_rx_tl checks the beat (see lrc_rx_tl). The lookups follow packet
boundaries one beat ahead of lrc_rx_tl and clear on the unregistered
``link_reset``, which lrc_rx_tl acts on a cycle later.

``drain`` and ``settings`` are registered at the unit input, so the unit acts
on a drain one cycle after lrc_err raises it, like every other unit.

Packets in a beat
-----------------

A beat touches up to three packets: the one left open by the previous beat and
up to two starts. Taken in DW order, the k-th stop slot closes the k-th of these
packets, so the open packet takes stop slot 0 and the starts take the rest. At
most one packet stays open at the end of a beat.

Each TLP keeps one LCRC lane (``lrc_crc32_lane``, LCRC mode) for all of its
beats. The open TLP holds its lane, and the first and second starts take the
next two lanes modulo three, so every beat always has two free lanes for its
starts. The lane is given the TLP DWs only, without the framing and LCRC DWs,
and the sequence number from the STP token as its seed.

The stream keeps the beat data unchanged. ``tlp_dw`` marks header and payload
DWs of delivered TLPs, ``start`` and ``stop`` mark their framing and LCRC DWs in
DW order from slot 0. DLLP DWs and dropped packets are left unmarked.

Verdicts
--------

Checks run in the order below, and the first that applies gives the verdict.

.. list-table::
   :header-rows: 1
   :widths: 45 15 20 20

   * - condition
     - verdict
     - NAK
     - error
   * - drain, link down, link reset, or DL_INACTIVE
     - nullified
     - no
     - none
   * - ``stop_rx_err``, STP nibble not Fh, Length below 5, or Length not equal to the DWs between the markers
     - bad
     - yes
     - ERR_RECEIVER
   * - ``stop_bad`` and LCRC inverted
     - nullified
     - no
     - none
   * - ``stop_bad`` and LCRC not inverted
     - bad
     - yes
     - ERR_BAD_TLP
   * - LCRC mismatch
     - bad
     - yes
     - ERR_BAD_TLP
   * - sequence number equal to NEXT_RCV_SEQ
     - good
     - no
     - none
   * - NEXT_RCV_SEQ minus sequence number in 1 to 2048 (modulo 4096)
     - duplicate
     - no
     - none
   * - any other sequence number (ahead)
     - bad
     - yes
     - ERR_BAD_TLP

We treat a framing Length error as a receiver error because the STP Length
check belongs to the physical layer framing rules. Scaled flow control is not
supported, and the STP parity and frame CRC bits are not checked.

Two TLPs ending in one beat are checked in slot order. The second sees
NEXT_RCV_SEQ and NAK_SCHEDULED as left by the first. A good TLP increments
NEXT_RCV_SEQ and clears NAK_SCHEDULED.

ACK and NAK scheduling
----------------------

The unit raises at most one ACK/NAK request per cycle. Every request carries
NEXT_RCV_SEQ minus one after the verdicts of that cycle.

- A bad verdict with NAK_SCHEDULED clear sets NAK_SCHEDULED and requests a NAK at once.
- A duplicate with NAK_SCHEDULED clear requests an ACK at once.
- A good verdict starts the Ack latency timer if no ACK is pending. The ACK is
  requested exactly ``acknak_latency_limit`` cycles after the verdict that started
  the timer, and covers every good TLP received until then.
- Any request clears the pending ACK and the timer.
- A NAK wins over an ACK due in the same cycle.

At the ports, the ACK DLLP leaves ``link_tx`` 10 cycles plus the Ack latency
(ACKNAK_LATENCY, or 21 cycles when it is zero) after the last beat on
``link_rx`` of the TLP that started the timer, while ``link_tx_ready`` is
high.

While NAK_SCHEDULED is set, duplicates request nothing. lrc_dl_tx keeps only
the newest request, and an ACK of the same sequence number could otherwise
replace a NAK that has not been sent yet.

The default Ack latency (``acknak_latency_limit`` = 0) is 21 cycles. The base
specification's Ack latency limit for a x8 link at 128-byte Max_Payload_Size is
163 symbol times, 40.75 ns at 32 GT/s. The limit grows with the payload size,
so the 128-byte value is safe at every Max_Payload_Size.

DLLPs
-----

A DLLP is good when it has exactly two DWs, starts with the SDP bytes F0h ACh,
carries no ``stop_bad`` or ``stop_rx_err``, and its CRC-16 (``lrc_dllp_crc``)
matches. A DLLP with ``stop_rx_err`` reports ERR_RECEIVER, any other failure
reports ERR_BAD_DLLP. A failed DLLP is discarded.

Only VC0 flow-control DLLPs, ACK and NAK are decoded. Other DLLP types are
ignored without an error.

Received ACKs and NAKs pass to ``acknak_received`` in DL_ACTIVE only. When two
end in the same beat, a NAK wins over an ACK and otherwise the later one wins.
The ACK that loses to a NAK is covered by the NAK or by a later ACK. We do not
check the sequence number against the outstanding range here. lrc_dl_tx knows
the outstanding TLPs and reports ERR_DL_PROTOCOL.

Flow-control initialization
---------------------------

We run the flow control initialization protocol of the base specification
(PCI Express Base Specification, Data Link Layer, flow control initialization
protocol) for VC0. FC_INIT1 is DL_INIT1 and FC_INIT2 is DL_INIT2.

.. list-table::
   :header-rows: 1
   :widths: 16 26 30 28

   * - state
     - we send
     - DLLPs and TLPs taken
     - leaves when
   * - DL_INACTIVE
     - nothing
     - none
     - to DL_INIT1 when ``link_up`` is high and no drain is running
   * - DL_INIT1
     - InitFC1 sets (``send_initfc1``)
     - InitFC1 and InitFC2 values are recorded, a repeat overwrites them. FI1 is set once P, NP and Cpl are recorded.
     - to DL_INIT2 with FI1
   * - DL_INIT2
     - InitFC2 sets (``send_initfc2``)
     - InitFC2 or UpdateFC of any class, or a good TLP, sets FI2. Their values are not taken.
     - to DL_ACTIVE when FI2 is set and ``initfc2_sent`` is high
   * - DL_ACTIVE
     - UpdateFC
     - UpdateFC, ACK, NAK
     - only by link down or link reset

The sets themselves are built by lrc_dl_tx. A set is P, NP and Cpl in that
order, and the next set follows 128 cycles after the last one, far inside the
34 us that the base specification allows between sets. The first InitFC2 set
goes out as soon as DL_INIT2 begins. The advertised values are those of
``rx_credits``, with Cpl infinite (0/0).

A device that received our InitFC1 sets may wait in FC_INIT2 for an InitFC2 DLLP
from us. If it has already reached DL_Active, its own InitFC2 or UpdateFC
sets FI2 in our first cycle of DL_INIT2, and leaving then would leave it
waiting for our first UpdateFC, up to ``updatefc_period`` cycles later. FI2 is
therefore kept, and DL_INIT2 is left only once ``initfc2_sent`` reports that a
whole InitFC2 set has been taken by the packer. Every later packet follows it
on the link. With the link taking every beat and no ACK or NAK in the way,
this adds a few cycles to DL_INIT2.

The state moves by at most one step per cycle, and all DLLPs of a beat are
judged against the state at the start of that cycle. ``send_initfc1`` and
``send_initfc2`` follow DL_INIT1 and DL_INIT2. FI2 clears outside DL_INIT2.

Recorded InitFC values become the credit limits. A header or data value of zero
sets the infinite flag of that field. In DL_ACTIVE an UpdateFC replaces the limit
of every field that is not infinite. An UpdateFC that arrives in DL_INIT2 is
not taken, and the next one sets the limit. ``link_up`` low or ``link_reset``
returns to DL_INACTIVE in the next cycle and clears the limits, the flags and
FI2.

TLPs are accepted from DL_INIT2 on, because the device can reach DL_ACTIVE and
send TLPs before our state machine does. In DL_INACTIVE and DL_INIT1 TLPs are
dropped without a verdict. DLLPs are taken in every state but DL_INACTIVE.

Drain, link down and link reset
-------------------------------

Packets are accepted or dropped as a whole at their start. A packet that starts
while ``drain.drain`` is high, ``link_up`` is low or ``link_reset`` is high is
dropped and never reaches lrc_rx_tl. A TLP that started earlier still ends on
the stream, so lrc_rx_tl sees whole packets, but its verdict is nullified and
it has no effect on NEXT_RCV_SEQ, NAK_SCHEDULED or the ACK timer. DLLPs are
dropped during drain too, because lrc_dl_tx discards its replay buffer and the
credits are reset by ``link_reset``.

In DL_INACTIVE, while ``link_up`` is low and on ``link_reset`` NEXT_RCV_SEQ returns to 0, NAK_SCHEDULED
and the pending ACK clear, and no ACK/NAK is requested. Link down or link reset
also forgets an open packet. Its LCRC lane forgets it one cycle later, after
taking the last beat framing gave it, so the lane is free for the next TLP.
Every beat of a TLP cut this way has already been passed on without a stop, so
lrc_rx_tl must reset its own packet state on ``link_reset``.

Link receive rules
------------------

The unit relies on these rules of the link receive interface, and checks them
with assertions:

- Start and stop slots fill from slot 0, and slot 0 is the lower DW.
- A start never falls inside an open packet, and a packet never ends before it starts.
- At most one packet is left open at the end of a beat.

Assertions
----------

Each module ends with concurrent assertions. They check one verdict per stream
stop, verdict slots filled from slot 0, alternating TLP starts and stops on the
stream, lane results present for every ending TLP, NEXT_RCV_SEQ moving only by
good verdicts, a NAK only with NAK_SCHEDULED clear, the state sequence
DL_INACTIVE, DL_INIT1, DL_INIT2, DL_ACTIVE, DL_ACTIVE entered only with
``initfc2_sent``, cleared credits after link down,
received ACK/NAK only in DL_ACTIVE, and no request during drain or link down.

Verification
------------

The unit testbench is in ``dv/unit/dl_rx``. A cycle-accurate Python model
(``dl_rx_model.py``) is written from this page. It computes the LCRC and DLLP
CRC bit by bit from their polynomials and cuts packets out of the beats by
walking the DWs, so it shares no structure with the RTL. Every cycle the
testbench compares all outputs with the model: stream data and markers, verdicts,
ACK/NAK requests, received ACK/NAK, error bits, DL state and credit limits.
Tests also check their own directed expectations. The testbench raises
``initfc2_sent`` in the fifth cycle of DL_INIT2, about when lrc_dl_tx does, unless a
test holds it low. Assertions are enabled, the flops start from random values,
and every test has a cycle watchdog.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - test
     - covers
   * - ``two_tlps_share_a_beat``
     - LCRC of two TLPs in one beat, the 4-cycle verdict latency, the 21-cycle default Ack latency
   * - ``lcrc_error_on_second_of_two``
     - LCRC error on the second TLP of a beat, NAK, replay, 1030-DW TLP packets
   * - ``three_packets_touch_a_beat``
     - open TLP plus two starts, open DLLP plus a TLP and a DLLP, lane rotation
   * - ``duplicates_are_acknowledged``
     - duplicates with an immediate ACK, edge of the 2048 window
   * - ``out_of_sequence_naks_once``
     - TLPs ahead, one NAK per NAK_SCHEDULED, no ACK for duplicates meanwhile
   * - ``nullified_and_end_bad``
     - nullified TLP, end-bad marker with a good LCRC
   * - ``receiver_error_and_framing``
     - receive error flag on a TLP and a DLLP, Length mismatch, Length below 5
   * - ``sequence_wraps_at_4096``
     - 4100 TLPs in order, duplicate and ahead across the wrap
   * - ``ack_coalescing_under_the_timer``
     - ACK spacing and coalescing at a programmed limit
   * - ``drain_and_link_reset``
     - drain in mid-traffic, link down, link reset, initialization again
   * - ``link_down_in_mid_traffic``
     - ``link_up`` low during traffic without drain, no request after it, initialization again
   * - ``link_down_in_mid_tlp``
     - ``link_up`` low with a TLP open, once a cycle after its beat and once with the beat, cutting a TLP on each of the three lanes, then nine TLPs over every lane, all good
   * - ``reset_in_mid_traffic``
     - ``rst_n`` during traffic with the link going down, a beat in the first cycle after reset, initialization again
   * - ``random_traffic_seed_1..3``
     - random TLP sizes, corruption, replays, nullified TLPs, DLLPs, gaps and idle cycles
   * - ``fc_init_to_active``
     - InitFC1 and InitFC2 recording, infinite flags, UpdateFC limits, link down
   * - ``updatefc_or_tlp_ends_init2``
     - UpdateFC or a good TLP ending DL_INIT2
   * - ``init2_waits_for_own_initfc2``
     - InitFC2 and UpdateFC in DL_INIT2 with ``initfc2_sent`` held low, DL_INIT2 kept and the UpdateFC not taken, DL_ACTIVE after ``initfc2_sent``, and ``initfc2_sent`` alone not leaving DL_INIT2
   * - ``dllp_crc_errors``
     - bad CRC, bad SDP, wrong DLLP length, end-bad marker on a DLLP
   * - ``acknak_received_two_per_beat``
     - the two-per-beat selection rule
   * - ``acknak_and_tlps_ignored_before_active``
     - TLPs dropped in DL_INIT1, ACK/NAK ignored before DL_ACTIVE
   * - ``random_dllps_seed_1..2``
     - random DLLP streams with errors and unknown types

Run with ``.venv/bin/python -m pytest -q dv/unit/dl_rx`` (part of ``make
test``). The unit passes Verilator ``-Wall`` and slang ``-Wextra`` on its own
files, and Yosys read_slang with ``proc`` and ``check`` finds no latch or
problem. Synthesis and timing of the unit at 1.876 ns have not been run in the
project flow.
