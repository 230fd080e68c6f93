Lulua-RC specification
======================

Lulua-RC is one PCI Express 5.0 root port for an x8 link at 32 GT/s. It runs
on a single clock near 533 MHz (1.876 ns) with a 512-bit datapath, so one beat
carries 64 bytes and the link's 31.5 GB/s is 59.1 bytes per cycle. The host
side is an AXI4 subordinate for CPU MMIO and ECAM, an AXI4 manager for device
DMA and MSI, and an APB register port. The link side is a packet interface to
the physical layer, which is a testbench model here. The ports, the packet
format and the registers are specified in the interface document.

The two hard parts of the block are ordering and containment. No completion or
MSI may reach the host ahead of the posted writes it must follow, and no
backpressure may deadlock the block. No device fault may hang or corrupt the
host.

Units
-----

Every unit is a module under ``lrc_top``. Each unit has its own section under
``doc/units``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Outbound AXI bridge
     - ``lrc_axi_out``
     - Eight windows, MWr/MRd/IO/Cfg formation, splitting, ECAM decode, local
       configuration access, AR pacing
   * - Transmit transaction layer
     - ``lrc_tx_tl``
     - P, NP and Cpl queues, credit gating, ordering stamps, arbitration,
       cancellation of timed-out requests
   * - Tag and completion tracker
     - ``lrc_tag_tracker``
     - 256 tags, completion ring reservation, reassembly, completion timeout,
       AXI R and B in order per ID
   * - Receive transaction layer
     - ``lrc_rx_tl``
     - Decode of up to three headers per beat, checks, class buffers, commit
       and rollback, error completions, receive credits
   * - Inbound ordering engine
     - ``lrc_order``
     - Posted sequence numbers, stamps, retirement, release toward AXI
   * - Inbound AXI bridge
     - ``lrc_axi_in``
     - AXI writes from the posted ring, AXI reads into the read buffer,
       completion formation
   * - Data link transmit
     - ``lrc_dl_tx``
     - Sequence numbers, packer, LCRC lanes, replay buffer, replay timer,
       REPLAY_NUM, DLLP transmit
   * - Data link receive
     - ``lrc_dl_rx``
     - LCRC and sequence checks, ACK/NAK scheduling, DLLP decode, FC
       initialization and update
   * - Configuration space
     - ``lrc_cfg``
     - Type 1 header, PCI Express, MSI and vendor capabilities, INTx wires
   * - Error collection and containment
     - ``lrc_err``
     - Status, logs, severities, error lines, containment, drain
   * - Register block
     - ``lrc_regs``
     - APB decode, bridge registers, configuration space view

Shared types are in ``lrc_pkg``: the configuration struct ``lrc_config_t``,
the decoded TLP header ``tlp_hdr_t`` with its wire encoder and decoder, DLLP
types, the link beat, and every struct that passes between units. Common
wrappers are the SECDED RAM ``lrc_ram``, the flop FIFO ``lrc_fifo``, the reset
synchronizer ``lrc_rst_sync``, the DW-packed ring ``lrc_ring``, and the CRC
modules ``lrc_crc32_lane`` and ``lrc_dllp_crc``.

Data flow
---------

A CPU request enters ``lrc_axi_out``, which checks the windows and forms TLPs.
Posted writes enter the P queue of ``lrc_tx_tl`` and get their B at once
through ``lrc_tag_tracker``. Reads and non-posted writes take tags and enter
the NP queue. ``lrc_tx_tl`` hands one TLP per cycle to ``lrc_dl_tx``, which
numbers it, stores it for replay and packs it onto the link.

On receive, ``lrc_dl_rx`` checks every TLP and gives one verdict per TLP.
``lrc_rx_tl`` decodes the headers, writes payloads into the posted or
completion ring and commits them on a good verdict. ``lrc_order`` releases
device writes and reads to ``lrc_axi_in`` and completions to
``lrc_tag_tracker`` in the order the ordering table below allows.
``lrc_axi_in`` answers device reads with completions that leave through
``lrc_tx_tl``.

The receive header queues take up to two entries a cycle and give one head a
cycle. Each queue keeps its head in a four-entry flop front and the other
entries in two 1R1W register file banks by entry parity. Writes go to a bank
one cycle after the push and never wait, and the head is read through the
bank's own read port, so reads and writes need no arbitration. The front is
refilled in every cycle that it has room, also while two entries a cycle are
pushed.

Configuration
-------------

``lrc_top`` takes one configuration struct. The default is
``LRC_DEFAULT_CONFIG``. ``LRC_FORMAL_CONFIG`` is the smallest build that we
ship and lint. It shrinks every size that the rules below leave free and
never changes a header field's width.

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Formal
     - Meaning
   * - ``axi_id_bits``
     - 8
     - 2
     - AXI ID width on both AXI ports
   * - ``num_tags``
     - 256
     - 64
     - Outbound non-posted tags
   * - ``np_write_tags``
     - 8
     - 2
     - Tags held back for I/O and configuration writes
   * - ``np_write_park``
     - 8
     - 2
     - Non-posted writes parked in ``lrc_axi_out``
   * - ``cpl_ring_bytes``
     - 32768
     - 8192
     - Completion ring
   * - ``posted_ring_bytes``
     - 32768
     - 1024
     - Posted ring
   * - ``replay_bytes``
     - 32768
     - 1024
     - Replay buffer
   * - ``replay_entries``
     - 2048
     - 16
     - Replay index. At most ``replay_entries - 1`` TLPs are unacknowledged,
       which is the base specification's Tx SEQ stall
   * - ``read_slots``
     - 128
     - 4
     - 256-byte slots of the read buffer
   * - ``p_hdr_depth``, ``np_hdr_depth``, ``cpl_hdr_depth``
     - 128, 128, 512
     - 8, 8, 128
     - Receive header queues
   * - ``tx_p_data_bytes``
     - 4096
     - 256
     - Transmit posted data FIFO
   * - ``tx_hdr_depth``
     - 32
     - 4
     - Transmit header queue per class
   * - ``ido_entries``
     - 8
     - 2
     - Requester ID table of ``lrc_order``

A CPU read is answered only once every piece of it holds a tag and every tag
is complete, and R bursts are not interleaved. Every configuration must
therefore carry the largest read by itself. That read is a 4 KB INCR burst,
which ``lrc_axi_out`` cuts into 32 pieces of at most 32 DWs, one per
128-byte block. Completions are advertised infinite (see Flow control), so
the receive side must also hold every completion that the tags can draw.
``lrc_pkg`` derives five rules from the struct, and ``lrc_top`` stops
elaboration with ``$fatal`` when one is broken:

- ``num_tags`` is a power of two, because the tag flags are indexed by the
  low bits of the wire tag.
- There are at least 32 read tags (``num_tags`` less ``np_write_tags``).
- The completion ring holds at least 1,088 DWs, and there are at most 48
  non-posted tags. ``lrc_tag_tracker`` reserves 32 DWs for every piece of a
  read when its first piece takes a tag, and only while the ring less 64 DWs
  has that room. A non-posted request reserves its one DW without the check,
  so the 64 DWs cover them and the last line of the ring, which is never
  filled (see Flow control). A 4 KB read alone thus always finds room.
- ``cpl_hdr_depth`` is at least twice the read tags plus the non-posted
  tags. A piece lies in one 128-byte block, so at the 64-byte read completion
  boundary it draws at most two completions, and a non-posted request draws
  one.
- The posted data credits cover 128 bytes, the smallest Max_Payload_Size.
  Every posted ring that ``lrc_ring`` accepts (256 bytes and up) meets this
  rule.

The default configuration holds 504 completions in 512 queue entries.
``LRC_FORMAL_CONFIG`` has 62 read tags, a ring of 2,048 DWs and 128 queue
entries for 126 completions. Its tag count stays a power of two, because a
completion lookup takes the tag number from the low bits of the wire tag.

Latency budgets
---------------

Both latency targets are 12 cycles without contention. Every stage holds at
most one 32-bit add or compare plus muxing, which is what fits in 1.876 ns at
the slow corner, so the longer steps are split into registered stages. The
budgets below add up to the targets, and a stage added to a path is paid for
inside the same path.

.. list-table::
   :header-rows: 1

   * - Path
     - Stage
     - Cycles
   * - AR accepted to first beat of its MRd on ``link_tx``
     - ``lrc_axi_out``: request register and window match, translation and
       route with the first piece worked out, issue from the piece
       register, TLP queue
     - 4
   * -
     - ``lrc_tx_tl``: queue write with the head qualified as it enters an
       empty queue, issue among qualified heads
     - 2
   * -
     - ``lrc_dl_tx`` with LCRC
     - 6
   * - Last beat of a one-beat completion on ``link_rx`` to first RVALID
     - ``lrc_dl_rx``, with the completion lookup of each header
     - 4
   * -
     - ``lrc_rx_tl``: header checks, commit and arrival, ring line write
     - 3
   * -
     - ``lrc_order``
     - 1
   * -
     - ``lrc_tag_tracker``: release, first beat planned with its ring read,
       ring lines, R register
     - 4

The AR path is counted from ARVALID. ``ARREADY`` comes from flops and is
high ahead of an AR whenever the pacing accepts any length, which is when no
AR was accepted in the last 256 cycles or no read is owed to the host.
Otherwise the AR is accepted in its second cycle at the earliest, and
``lrc_axi_out`` moves it from a copy of the port straight into its match
register, so its first MRd beat is still offered four cycles after ARVALID.
An AR longer than the cycles since the previous AR waits for the pacing while
a read is owed, and that wait lies outside the budget.

``lrc_dl_rx`` hands a TLP's last beat and its verdict to ``lrc_rx_tl`` in the
same cycle, so the check stage of ``lrc_rx_tl`` cannot run ahead of the verdict
and costs one cycle of its own. The tag tracker pays for it. ``lrc_dl_rx``
forms the completion lookups of a beat while the beat waits for its verdict and
sends them to the tag tracker from a register, so the answer meets the beat in
the check stage of ``lrc_rx_tl`` at no cost in cycles.

``lrc_rx_tl`` reports each completion to the tag tracker in the cycle it
queues it, at least two cycles before ``lrc_order`` can release it. The
tracker works out ahead of the release whether the completion ends the last
open tag of a read and where that read's first beat lies in the ring. The
release that completes the last tag of a read that is the oldest of its AXI ID
then loads that read into the answer planner at once, and the planner plans
the first beat with its ring read in the next cycle, so RVALID rises four
cycles after the release. This holds for a read of any number of tags and
whichever AXI ID completes first. One ring access returns two adjacent lines,
so a first beat that spans two lines costs no more. The fourth cycle is the
one that a first beat over two lines used to take. Planning the first beat a
cycle after the release keeps the burst at one ring read per beat from its
first beat on, so R carries one beat per cycle behind it. Any contention is
outside the budget, including a completion whose tag is not the oldest of its
AXI ID, another read that is ready to answer, a busy R channel, or a release
that the tracker could not resolve ahead.

Resets
------

There is one clock domain and one asynchronous active-low reset input. It is
deasserted through ``lrc_rst_sync``. No port accepts a transfer while the logic
behind it is in reset: AWREADY, WREADY, ARREADY, PREADY and ``link_tx_valid``
stay low, and received beats are ignored.

Two in-band events reset the link-facing state but never the registers, the
error logs or the window setup. They are link down (surprise, hot reset or
disable) and containment release. Both go through the same drain, described
under containment.

.. list-table::
   :header-rows: 1

   * - State
     - Reset pin
     - Link down
     - Containment release
     - Retrain
   * - Registers, windows, configuration space
     - reset
     - kept
     - kept
     - kept
   * - Error status and header logs
     - reset
     - kept
     - kept
     - kept
   * - Tags, quarantine, completion ring accounting
     - reset
     - reset after drain
     - reset after drain
     - kept
   * - Credits, sequence numbers, replay buffer
     - reset
     - reset after drain
     - reset after drain
     - kept
   * - Transmit and receive queues, ordering counters
     - reset
     - reset after drain
     - reset after drain
     - kept
   * - INTx virtual wires
     - reset
     - cleared
     - cleared
     - kept

The block leaves the reset pin with ``link_disable_req`` asserted and drops it
once the LTSSM reports the link down. Both ends then restart from DL_Inactive,
even when the reset pin was asserted with the link up. A retrain, including
the one requested after REPLAY_NUM rollover, resets nothing unless the link
goes down.

Ordering
--------

Inbound, ``lrc_order`` numbers every posted TLP in arrival order. Every NP and
Cpl entry is stamped on arrival with the number of the last posted TLP it must
follow. That is the last posted TLP overall, or, with IDO enabled, the last one
from the same requester ID. IDO applies to a TLP whose IDO attribute is set,
while the Device Control 2 IDO enable of its kind (request or completion) is
set. For a completion the comparison is between its
Completer ID and the posted request's Requester ID. The requester IDs come
from an eight-entry table, and a miss falls back to the overall number.
Completions with RO get no stamp.

.. list-table::
   :header-rows: 1

   * - Leaving toward AXI
     - Waits for
   * - Posted write
     - Earlier posted writes to be issued, or their B in strict mode
   * - MSI write (address in the MSI window), INTx message
     - B of every earlier posted write
   * - Device read (AR)
     - Retirement of the posted writes up to its stamp
   * - Completion for a CPU read (R)
     - Retirement of the posted writes up to its stamp

Nothing waits on NP or Cpl, so a stalled AR, a stalled R or a full read buffer
never blocks posted writes. A posted entry that makes no AXI write (an INTx
message, a dropped poisoned or UR write) retires in its turn once handled.
RO and IDO passing among posted writes is not used.

Outbound, ``lrc_tx_tl`` gives every NP and Cpl entry the count of P entries
queued before it. The entry leaves only after those P entries have left. Only
RO lets a completion pass a posted write on transmit. IDO never does, because
the rule compares the completion's Completer ID with the write's Requester ID,
and on transmit both are the root complex. P entries never wait for NP or Cpl,
and a class out of credit never blocks another class.

Flow control
------------

The root port advertises unscaled credits. Scaled flow control is not
supported.

.. list-table::
   :header-rows: 1

   * - Class
     - Header credits
     - Data credits
     - Buffer
   * - Posted
     - 127
     - 2044
     - 32 KB posted ring, 128-entry header queue
   * - Non-posted
     - 127
     - 16
     - 128-entry header queue (request data is not stored)
   * - Completion
     - infinite
     - infinite
     - 32 KB completion ring, 512-entry header queue

The table gives the default configuration. The credits follow from the
configuration struct: header credits are the smaller of 127 and the header
queue depth, and posted data credits the smaller of 2047 and the posted ring
size in 16-byte units less four. ``LRC_FORMAL_CONFIG`` advertises 8 and 60
posted and 8 and 16 non-posted credits.

Neither receive ring is filled past one 64-byte line short of its size, and
data past that is refused as a receiver overflow. ``lrc_ring`` writes a line
whole at every commit, so the line being written must never be the line of
the oldest unreleased DW one lap on, and the spare line guarantees that.
``lrc_axi_in`` reads posted data ahead of the release at B, so it relies on
every committed DW being in the RAM. The spare line also lets the release
compare of the data credits tell a full ring from an empty one.

Max_Payload_Size Supported in Device Capabilities is the largest of 128 to
4,096 bytes that the posted data credits cover. That is 4,096 bytes in the
default configuration and 512 bytes in ``LRC_FORMAL_CONFIG``.

Completion credits can be infinite because ``lrc_tag_tracker`` reserves every
read's length in the completion ring before the read issues. A non-posted
header credit is returned when ``lrc_axi_in`` accepts the read. Freed credits
go back by UpdateFC as buffers drain, and periodically.

Buffers and ECC
---------------

Every RAM is a single-port macro without write mask behind ``lrc_ram``, with
SECDED per 64 bits, except the completion ring and the receive header queues.
They are written and read in the same cycle and use 1R1W register files
(``lrc_regfile``) with the same SECDED. Correctable errors are corrected and
counted. An uncorrectable error is stopped where it is read and then triggers
containment.

.. list-table::
   :header-rows: 1

   * - RAM
     - Size
     - Organization
     - On an uncorrectable read
   * - Replay buffer
     - 32 KB
     - DW-packed ring, one bank
     - TLP nullified
   * - Replay index
     - 2048 entries
     - ring position per sequence number
     - replay stopped, containment
   * - Posted ring
     - 32 KB
     - DW-packed ring, two banks
     - WSTRB zero from that beat, later writes held
   * - Completion ring
     - 32 KB
     - DW-packed ring, two banks
     - SLVERR and all-ones from that beat
   * - Read buffer
     - 32 KB
     - 128 slots of 256 bytes, two banks
     - completion nullified
   * - Transmit posted data
     - 4 KB
     - FIFO between AXI W and ``lrc_tx_tl``
     - TLP nullified

When the posted ring returns an uncorrectable word, ``lrc_axi_in`` zeroes the
strobes of that beat and of every later write beat, and stops retiring, without
waiting for ``lrc_err``. Nothing that follows lost data in posted order becomes
visible to the host.

Completion timeout and tags
---------------------------

Every outbound request has one deadline, set when its AXI handshake completes
and shared by all of its tags. It times out early enough, by its own length in
beats and the answer pipeline, that its last response beat leaves within the
programmed timeout plus 64 cycles while the host holds RREADY and BREADY high.
AR acceptance is paced so that the R beats owed to the host grow by at most
one per cycle, and timeout answers are served oldest first.

An AR of L beats is accepted at least L cycles after the previous AR, or at
any time when no read is owed to the host, which means that every accepted AR
has had its RLAST taken. After 256 cycles any length fits. When an AR is
accepted with no read owed, every older read has already sent its last beat
and the new read has no ticket yet, so the answer planner has nothing to plan
in that cycle. The reads owed at any time are therefore the ARs accepted since
the last such AR, each accepted at least its own length after the one before
it. In a timeout storm they turn ready in AR order, each at least the
previous read's beat count later, and no run of answers served back to back
reaches back past that AR.

R bursts are not interleaved, so a read that has started on R holds it to its
last beat. The tag tracker therefore loads a read for R only if its last beat
leaves before the expiry of every older read that is not yet loaded. Under the
AR pacing expiries follow AR order, so this is one compare against the oldest
such read. A read held for that reason starts as soon as it turns ready, ahead
of any other. R idles only while a read to a slow or dead device is about to
expire, and only for bursts that would end past that expiry. Every R beat is
one completion ring access of two adjacent lines, whatever the alignment of its
data, so R carries one beat per cycle. With this rule no younger read holds R
past the expiry of an older one, the beats of the older reads served ahead of a
read are bounded by the AR pacing, and a ready read waits at most three cycles
for the pick, which together keep every answer within the bound. The full
argument is in the tag tracker's unit notes (Timeouts).

A read times out when its deadline passes while one of its tags has not
completed. The timeout is reported to ``lrc_err``, and the tags of the read
are timed out (quarantined when sent), in the cycles after the deadline,
before the programmed timeout is due and whatever answers are queued ahead of
the read on R. The SLVERR answer itself follows in answer order. A read whose
tags have all completed by its deadline is answered with its data.

The completion timeout is at least 1,024 cycles. The tightest request is a
4 KB write of 256 16-byte beats accepted while 63 W beats are still owed to
earlier writes, so its deadline counts 319 beats (see the AW deadline below).
It expires early by the 24 cycles of the answer pipeline, the 16 cycles of the
containment trigger and two cycles per counted beat for the drain of the W
data, less the 64 cycles allowed past the timeout, which is 614 cycles before
the timeout ends. Every W beat is charged about one cycle while its data
flows. The block takes beats with full strobes at close to one per cycle,
narrow beats included, and a beat that forms several TLPs is charged for
one, because the cycles of its other TLPs are pauses (see the AW deadline
below). With W data offered in every cycle the last beat is then taken
about 319 charged cycles after the AW, and the TLPs still to send after it
are paused in the same way. A timeout of 3 x 319 - 24 = 933 cycles plus the
write pipeline is therefore the least at which a write whose data flows
never reaches its deadline, and the floor rounds this up to 1,024 cycles.

The timeout and a late completion for the same tag are serialized in one tag
pipeline, so exactly one response leaves. A request still queued in
``lrc_tx_tl`` when it times out is cancelled there. A timed-out tag whose TLP
was sent stays quarantined until its completion has fully arrived or the link
goes down. It is never reused on time alone, because a device may be late by
more than one timeout period. Containment triggers when the number of
quarantined tags reaches its limit.

A completion carries no field that tells two lives of one tag apart, so the
distance between two lives is kept by the order in which read tags are reused.
A freed read tag joins the back of the free tag FIFO and is taken again only
after every read tag that was free before it. With T of the 248 read tags in
use when a tag is freed, at least 248 - T other read tags are taken before its
next life starts, once every read tag has entered the FIFO after reset or
``link_reset``. A tag is freed only when its completion has fully arrived,
or after its quarantine ends the same way, so a completion for an old life can
only be a second copy that a device sent. Such a copy is rejected when its
length, lower address or byte count does not fit the new request, and is taken
as data of the new request when it fits. The eight tags for I/O and
configuration requests are picked from a bitmap and can be reused at once.

Every accepted AW also has a deadline that runs until its B. It starts at
the AW handshake and counts the write's own W beats plus the W beats still
owed to earlier writes at that moment, because the drain takes those first.
An AW is held while 64 or more beats are owed, so a deadline counts at most
319 beats. With N beats counted, the deadline is the AW handshake plus the
timeout, less 2 x N - 24 cycles when N is above 12.

AXI sets no limit between an AW and its W data, so the deadline is paused
while the host holds the data back. Every cycle from the AW handshake up to
the write's last W handshake, that one excluded, in which WVALID is low moves
the deadline one cycle later.

A W beat forms one MWr per run of enabled bytes, up to 16, and the block
sends one TLP beat per cycle. A TLP is the last of its beat when no enabled
byte of the W beat that holds its last DW follows that DW. Every cycle from
the AW handshake up to the one in which the block hands the write's last TLP
to ``lrc_tx_tl``, that one excluded, moves the deadline one cycle later when
no W beat is taken in it and the TLP on the block's P port is not the last
of its beat, or follows one that is not. The exception is a cycle in which
the P queue refuses a TLP that is the last of its beat, which is charged.
Every other cycle is charged, so a beat that forms one TLP is charged every
cycle spent on it, and a beat that forms several is charged for one of
them. If the block still holds the write's data or TLPs three cycles
before its deadline, the deadline is fixed at that point, and no later cycle
counts as a pause.

We pause the waits of the other TLPs of a beat even while the P queue is
full, because the emitter cannot tell a slow link from withheld credits. In
``LRC_FORMAL_CONFIG`` the 16-entry replay index keeps the P queue full at
about one TLP per eight cycles, and writes of 25 to 30 beats with random
strobes form several hundred TLPs.

A write whose data cannot leave, because the device withholds posted credits,
is charged the waits of the last TLP of each beat and expires at its
deadline. If the credits stop while another TLP of a beat waits, the deadline
stays paused. The head of the P queue in ``lrc_tx_tl`` has a progress timer
with the same period, which then expires instead. Expiry of either triggers
containment, and the drain then takes the blocked W data and answers the
write. Its B leaves within the timeout plus 64 cycles plus its paused cycles,
counted from the AW handshake, while BREADY is high. A write whose host never
offers its W data never expires and is never answered, because AXI forbids a
B before the last W beat. The drain then waits for that data before it can
end.

Errors
------

``lrc_err`` collects the errors that the units detect and the error messages
received from below. The default severities follow the base specification.

.. list-table::
   :header-rows: 1

   * - Error
     - Reported by
     - Default severity
   * - Bad TLP
     - ``lrc_dl_rx``
     - correctable
   * - Bad DLLP
     - ``lrc_dl_rx``
     - correctable
   * - Replay timer timeout
     - ``lrc_dl_tx``
     - correctable
   * - REPLAY_NUM rollover
     - ``lrc_dl_tx``
     - correctable
   * - Receiver error
     - ``lrc_dl_rx``
     - correctable
   * - Corrected internal error
     - RAM wrappers
     - correctable
   * - Data link protocol error
     - ``lrc_dl_rx``, ``lrc_dl_tx``
     - fatal
   * - Surprise down
     - ``lrc_err``
     - fatal
   * - Poisoned TLP received
     - ``lrc_rx_tl``
     - non-fatal
   * - Flow control protocol error
     - ``lrc_dl_rx``
     - fatal
   * - Completion timeout
     - ``lrc_tag_tracker``
     - non-fatal
   * - Completer abort
     - ``lrc_axi_in``
     - non-fatal
   * - Unexpected completion
     - ``lrc_rx_tl``, ``lrc_tag_tracker``
     - non-fatal
   * - Receiver overflow
     - ``lrc_rx_tl``
     - fatal
   * - Malformed TLP
     - ``lrc_rx_tl``
     - fatal
   * - ECRC error
     - ``lrc_rx_tl``
     - non-fatal
   * - Unsupported request
     - ``lrc_rx_tl``
     - non-fatal
   * - Uncorrectable internal error
     - RAM readers
     - fatal

Containment
-----------

Containment triggers on any unmasked fatal error, on a received ERR_FATAL, on a
completion timeout storm (a programmed number of timeouts within a programmed
window), on the AW deadline or P-head progress timer, on the quarantine limit,
or by software. Within 16 cycles of the detecting event ``lrc_err`` sets the
containment status and asserts ``link_disable_req``, and raises the drain in
the same cycle. Detection is the last beat on ``link_rx`` of the packet that
carries or causes the error, the APB setup phase of a TRIGGER write, or the
fall of ``link_up``. For a trigger from a timer it is the cycle the timeout or
deadline is due, and for an uncorrectable RAM error the cycle the damaged line
can first be read.
Every unit registers the drain at its input and acts on it one
cycle later. A request accepted in that cycle is outstanding at the trigger
and is answered by the drain like any other. Then:

- ``lrc_dl_rx`` drops every packet. ``lrc_rx_tl``, ``lrc_order`` and
  ``lrc_axi_in`` drop what is queued.
- AXI bursts already started on the manager port finish with WSTRB zero, and
  outstanding AXI reads and writes are collected and discarded.
- ``lrc_tag_tracker`` answers every outstanding request with SLVERR and
  all-ones data, oldest first, including the rest of a burst already half sent
  on R. New requests are answered the same way without a TLP.
- ``lrc_tx_tl`` and ``lrc_dl_tx`` discard their queues and the replay buffer.

The drain is complete when every outbound AXI request has been answered and
its response accepted, the AXI manager has nothing outstanding, and the LTSSM
has reported the link down after the disable request. ``lrc_err`` reads the
status flags of the units only once the drain has been up for two cycles, so
that every unit has seen it. Release is a register
write, and it is refused until the drain is complete. Release returns tags,
quarantine, credits, sequence numbers, the replay buffer and the ordering
counters to their reset values and drops the disable request, so the link
retrains and FC initialization starts afresh at both ends.

A link down outside containment runs the same drain, and the link-facing state
is reset only once the same conditions hold.

Protocol models
---------------

The ACK/NAK replay protocol, the replay pipeline of ``lrc_dl_tx`` and the
containment handshake are model-checked in Murphi. The models, their sizes,
what they leave out and their results are described in the models document.
