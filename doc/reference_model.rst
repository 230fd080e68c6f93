Reference model
===============

The reference model predicts, at transaction level, what the host sees on AXI
for each event on the link and what the device sees on the link for each AXI
request. It is written from the specification, the interface document and the
register map, and it never reads the design. It lives in ``dv/model`` and is
used by the top-level tests in ``dv/top``. The device side of the data link
layer is a separate model in ``dv/env`` (below), because it plays the link
partner rather than predicting the block.

Outbound requests
-----------------

``OutboundModel`` holds the eight windows and the bus numbers and decodes an
AXI address the way the interface document states:

- A memory or I/O window translates the address to its target.
- The configuration window decodes bus, device, function and register. The
  primary bus with device 0 is the root port itself, device 0 on the secondary
  bus gets Type 0, buses above it up to the subordinate bus get Type 1, and
  everything else reads all-ones without a TLP.
- An address outside every enabled window gets DECERR without a TLP.
- A hit by a burst outside the AXI4 rules gets SLVERR without a TLP
  (``burst_legal``). These are FIXED bursts of more than 16 beats, WRAP bursts
  of other than 2, 4, 8 or 16 beats or off their beat size, INCR bursts across
  4 KB, burst type 3 and beats wider than the 64-byte bus.

We do not predict how a write is split into TLPs, because the specification
leaves the split free within the rules. Instead the model predicts the bytes
the device must see, and every TLP is checked against the rules:

- payload at most Max_Payload_Size, no 4 KB crossing, a 3-DW header below
  4 GB and a 4-DW header above,
- first and last byte enables as the base specification allows,
- reads inside one 128-byte block (one tag each),
- the union of enabled bytes equals the strobed bytes of the AXI write, with no
  byte written twice, and the reads cover every requested byte once.

Inbound requests
----------------

``InboundModel`` predicts the host side of a device request: the bytes of a
posted write and the one AXI burst that carries it, whether its address is in
the MSI window, and the AXI read pieces of a device read (cut at 256-byte
boundaries). The burst of a posted write starts at the 64-byte line of its
first payload DW, has one beat for every line the payload touches, and strobes
only the enabled bytes.

``check_completions`` takes one device read and the completions the root port
returned, and checks the tag and requester ID, the byte count and lower
address of each completion, the payload against host memory, the payload limit
of MPS and the cut at the 64-byte read completion boundary for every
completion but the last.

Advertised credits
------------------

The credits that the root port advertises and the Max_Payload_Size that it
supports follow from the configuration struct, which ``named_config`` reads
from ``rtl/lrc_pkg.sv``. The model derives them as follows:

- Header credits are the smaller of 127 and the depth of the class's receive
  header queue.
- Posted data credits are the posted ring in 16-byte units less four, which
  keeps one 64-byte ring line free, capped at 2047 by the unscaled field.
- Max_Payload_Size Supported is the largest of 128, 256, 512, 1,024, 2,048
  and 4,096 bytes that the posted data credits cover.
- Non-posted data credits are 16, and completion credits are infinite.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Posted ring
     - InitFC P
     - InitFC NP
     - Max_Payload_Size Supported
     - Device Capabilities
   * - ``LRC_DEFAULT_CONFIG``
     - 32 KB
     - 127/2044
     - 127/16
     - 4,096 bytes
     - 0x00008FE5
   * - ``LRC_FORMAL_CONFIG``
     - 1 KB
     - 8/60
     - 8/16
     - 512 bytes
     - 0x00008FE2

``initfc_fit_errors`` checks an advertisement against these rules.

Scoreboards
-----------

.. list-table::
   :header-rows: 1

   * - Scoreboard
     - Invariant
   * - ``ExactlyOnce``
     - Every TLP or write is delivered exactly once, optionally in order.
   * - ``AxiResponseScoreboard``
     - Every request on the subordinate port gets exactly one response, in
       order per ID, with RLAST on the last beat of the burst.
   * - ``OrderingScoreboard``
     - Posted writes are issued on the manager port in arrival order. A
       completion's R, an MSI write, a device read's AR and an INTx level
       change each follow the B of every posted write that arrived before
       them (a completion with RO is exempt).
   * - ``TagScoreboard``
     - A tag is never reused while outstanding, and a timed-out tag stays
       quarantined until its completion has arrived or the link went down.
       With 10-bit tags, Tag[9:8] is 01b.
   * - ``ContainmentChecker``
     - The link disable request follows detection within 16 cycles, and every
       request answered during containment gets SLVERR (all-ones data for
       reads) within its acceptance plus the completion timeout plus 64
       cycles.

Credit limits are checked in the link model, because it sees every flow
control DLLP.

Read answers
------------

``ReadAnswerModel`` predicts the response of a CPU read from the cycle at
which its last completion ended on ``link_rx``. The specification bounds the
answer at the acceptance plus the completion timeout plus 64 cycles, but it
does not fix the deadline, so the model allows both answers in a window:

.. list-table::
   :header-rows: 1

   * - Last completion ends
     - Allowed response
   * - by the acceptance plus the timeout, less 76 cycles and the read's beats
     - OKAY with the device's bytes
   * - too late for the last beat to meet the bound, or never
     - SLVERR with all-ones data
   * - in between
     - either
   * - after the link disable request of a drain
     - SLVERR with all-ones data

The 76 cycles are 64 for the answer pipeline that a deadline may allow for
and 12 for the completion path. A read whose data arrived before a drain may
start with OKAY beats and turn SLVERR at any beat, and never back. The bound
itself is checked for every read, whatever its response. It is the timeout
in force at the AR handshake plus 64 cycles, or the bound of an older read of
the same ID when that is later (``ReadAnswerModel.bounds``).

Write answers
-------------

``WriteAnswerModel`` gives the latest B of every write from the AW handshakes
and the W channel. The bound is the AW handshake plus the timeout plus 64
cycles plus the write's paused cycles. Two kinds of cycle count as paused,
from the AW handshake up to the write's last W handshake:

- cycles with WVALID low,
- cycles in which a W beat is offered and not taken, unless the device has
  run out of posted credits.

The second kind covers a beat held back while the MWrs of an earlier beat
are still leaving, which happens for every beat whose strobes need more than
one MWr. It also covers the beats of older writes still owed at the AW,
because the drain takes those first. We count cycles rather than MWrs
because the link, not the emitter, sets the pace in the reduced
configuration. The sum is formed in ``write_pause`` alone.

The model does not predict how a write is split, but a W beat never needs
more MWrs than it has DWs with an enabled byte (``beat_request_ceiling``),
and the tests check that limit.

Link partner
------------

``LinkModel`` is the device end of the data link layer, stepped once per
clock. It has its own sequence numbers, LCRC and DLLP CRC, replay buffer,
replay timer and ACK/NAK scheduling, and it runs InitFC1 and InitFC2 and
UpdateFC. Its numbers are:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - ACK and UpdateFC turnaround
     - 533 cycles (1 us)
   * - Link rate
     - 59.1 bytes per cycle, paced per beat
   * - Replay timer
     - 3000 cycles
   * - Credits it advertises
     - P 127/2047, NP 127/2047, Cpl infinite
   * - Packet starts and ends per beat
     - at most two each
   * - FC_INIT2 left on
     - an InitFC2 of each of P, NP and Cpl (``strict_init2``, the default),
       or without it an InitFC2 of any class, an UpdateFC or a TLP

The PCI Express Base Specification, Revision 5.0, section 3.4.1 (Flow
Control Initialization State Machine Rules) lets a port in FC_INIT2 set FI2
on any InitFC2, on an UpdateFC or on a TLP. With ``strict_init2`` set in
``LinkConfig``, the model is stricter on purpose and leaves FC_INIT2 only once
the root port's InitFC2 has arrived for P, NP and Cpl. This checks that the
root port sends its InitFC2 set, without which a device that waits for
InitFC2 stays in FC_INIT2 until the first periodic UpdateFC. TLPs and UpdateFC DLLPs that arrive meanwhile are still
taken and acknowledged, but they do not end FC_INIT2. The option is on by
default, and the environment self-tests name their relaxed peers. The model's own
InitFC1 and InitFC2 always carry its first advertisement, not the credits
released since.

It raises a protocol error when the root port advertises more than 127
header or 2047 data credits beyond what the model has consumed, uses a scale
field, sends more than the model granted, acknowledges a sequence number
outside the unacknowledged range, or breaks the beat marker rules. Corruption
can be injected at a programmed rate each way (bad LCRC or a receive error
flag into the root port, and TLPs from the root port treated as corrupted so
that the model NAKs them), together with duplicates and nullified TLPs.

The LCRC is a table-driven MSB-first CRC-32 over byte-mirrored input. Its
bytes go on the wire in the order of the usual reflected CRC-32, which the
self-tests confirm against ``zlib``. The DLLP CRC is checked against the
cocotbext-pcie DLLP packing.

``LtssmCore`` reports down, training, up and disabled and obeys the retrain,
hot reset and disable requests with fast or slow delays. ``AdapterPort`` joins
the link model to cocotbext-pcie, so its endpoint and switch models sit behind
the link and its root complex can enumerate an identical tree as a peer.
