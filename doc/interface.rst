Interface
=========

This document specifies what is seen at the ports of ``lrc_top``: the signals,
the link packet format, the rules on each bus, and the outcome wherever two
requests meet on one address or resource. The registers are specified in the
register map.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``CFG``
     - ``LRC_DEFAULT_CONFIG``
     - Sizes of tags, buffers and queues (see the specification)
   * - ``axi_req_t``, ``axi_resp_t``
     - ``lrc_pkg::axi_req_t``, ``lrc_pkg::axi_resp_t``
     - AXI4 request and response structs, used on both AXI ports
   * - ``apb_req_t``, ``apb_resp_t``
     - ``lrc_pkg::apb_req_t``, ``lrc_pkg::apb_resp_t``
     - APB4 request and response structs

The AXI structs carry the fields named in ``lrc_pkg``: ``aw``, ``aw_valid``,
``w``, ``w_valid``, ``b_ready``, ``ar``, ``ar_valid``, ``r_ready`` in the
request and ``aw_ready``, ``ar_ready``, ``w_ready``, ``b_valid``, ``b``,
``r_valid``, ``r`` in the response. The data width is 512 bits. The ID width
must equal ``CFG.axi_id_bits``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk``
     - in
     - logic
     - Core clock, 533 MHz
   * - ``rst_n``
     - in
     - logic
     - Asynchronous active-low reset, deasserted through the synchronizer
   * - ``s_axi_req``, ``s_axi_resp``
     - in, out
     - ``axi_req_t``, ``axi_resp_t``
     - Outbound AXI4 subordinate: CPU MMIO and ECAM
   * - ``m_axi_req``, ``m_axi_resp``
     - out, in
     - ``axi_req_t``, ``axi_resp_t``
     - Inbound AXI4 manager: device DMA, MSI, the root port's own MSI
   * - ``apb_req``, ``apb_resp``
     - in, out
     - ``apb_req_t``, ``apb_resp_t``
     - Register port, 32-bit data
   * - ``intx[3:0]``
     - out
     - logic
     - INTA to INTD levels
   * - ``err_cor``, ``err_nonfatal``, ``err_fatal``
     - out
     - logic
     - Error interrupt levels
   * - ``link_tx_valid``, ``link_tx_ready``
     - out, in
     - logic
     - Link transmit handshake
   * - ``link_tx``
     - out
     - ``link_beat_t``
     - Link transmit beat with its markers
   * - ``link_rx_valid``
     - in
     - logic
     - Link receive beat valid, cannot be stalled
   * - ``link_rx``
     - in
     - ``link_beat_t``
     - Link receive beat with its markers
   * - ``link_up``
     - in
     - logic
     - The LTSSM reports the link up
   * - ``link_state``
     - in
     - ``link_state_e``
     - Down, training, up or disabled
   * - ``link_retrain_req``
     - out
     - logic
     - One-cycle request to retrain
   * - ``link_hot_reset_req``
     - out
     - logic
     - Level, hot reset requested (secondary bus reset)
   * - ``link_disable_req``
     - out
     - logic
     - Level, link disable requested

Link packet format
------------------

A beat carries 16 DWs. DW *k* is ``data[32k+31:32k]``, and byte 0 of each DW,
which is first on the wire, is bits [7:0] of that DW. TLP headers are in wire
byte order, so byte 0 of header DW 0 holds Fmt and Type. Payload byte 0 sits
in byte lane 0 of the first payload DW.

A TLP packet is a framing DW, the TLP, and the LCRC DW.

.. list-table::
   :header-rows: 1

   * - Framing DW byte
     - Bits
     - Content
   * - 0
     - [3:0]
     - ``F`` (STP)
   * - 0
     - [7:4]
     - Length[3:0]
   * - 1
     - [6:0]
     - Length[10:4]
   * - 1
     - [7]
     - Frame parity, driven 0 and ignored
   * - 2
     - [3:0]
     - Sequence number [11:8]
   * - 2
     - [7:4]
     - Frame CRC, driven 0 and ignored
   * - 3
     - [7:0]
     - Sequence number [7:0]

Length counts every DW of the packet, including the framing and LCRC DWs. The
frame CRC and parity belong to the physical layer, which is outside the block.
The LCRC follows the base specification and covers the 16 bits of bytes 2 and
3 (with the frame CRC bits taken as zero) and every TLP byte.

A DLLP packet is two DWs: ``F0h``, ``ACh`` and DLLP bytes 0 and 1, then DLLP
bytes 2 and 3 and the two CRC bytes.

Each beat has two marker slots. Slot 0 belongs to the packet with the lower DW
index.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``start[i]``
     - A packet starts in this beat
   * - ``start_dw[i]``
     - DW index of its framing or SDP DW
   * - ``start_dllp[i]``
     - The packet is a DLLP
   * - ``stop[i]``
     - A packet ends in this beat
   * - ``stop_dw[i]``
     - DW index of its last DW
   * - ``stop_bad[i]``
     - The TLP is nullified (LCRC inverted). The receiver discards it without
       a NAK.
   * - ``stop_rx_err[i]``
     - Receive only. The physical layer saw an error in this packet.

A beat carries at most two packet starts and at most two packet ends. Up to
three packets can touch one beat, and up to three TLP headers can complete in
it. A packet's DWs are consecutive across valid beats. Idle DWs between
packets are allowed. The transmitter places at most two TLPs in one beat,
plus DLLPs.

On transmit a beat moves when ``link_tx_valid`` and ``link_tx_ready`` are both
high, and the physical layer may hold ``link_tx_ready`` low. The physical layer
sends a packet as one continuous symbol stream, so once a packet has started
on ``link_tx``, ``link_tx_valid`` is high in every cycle in which
``link_tx_ready`` is high until the beat that ends it. Only a drain while
``link_disable_req`` is high, or the link going down, cuts a packet short. On
receive ``link_rx_valid`` has no ready, and the block never stalls it.

Link control
------------

``link_disable_req`` is high from reset until the LTSSM reports the link down,
while containment or a link-down drain runs, and while Link Control Link
Disable is set. ``link_hot_reset_req`` follows the Secondary Bus Reset bit.
``link_retrain_req`` pulses on a write of Link Control Retrain Link and after
REPLAY_NUM rollover.

Once ``link_disable_req`` rises, a TLP can start on ``link_tx`` only within
the next 24 cycles with ``link_tx_ready`` high. A TLP whose last beat arrives on
``link_rx`` more than 2 cycles after the rise never writes to AXI, issues a
read or completes a CPU read with OKAY.

Inbound AXI port
----------------

The block issues ordered posted writes back to back on one AXI ID. It relies
on the host fabric to make writes with the same ID visible in the order
issued. A fabric without that property must set strict posted ordering, which
makes every posted write wait for the previous one's B. BREADY is always high.
Reads are at most 256 bytes and never cross a 256-byte boundary. A write never
crosses 4 KB.

Outbound AXI port
-----------------

An address that hits no enabled window gets DECERR without a TLP. An access
to an I/O or configuration window must be a single beat of at most 4 bytes
inside one DW (ARSIZE or AWSIZE of 2 or less). A wider access gets SLVERR, with
all-ones read data, without a TLP. The following bursts are outside the AXI4
rules:

- a FIXED burst of more than 16 beats,
- a WRAP burst of other than 2, 4, 8 or 16 beats, or from an address that is
  not aligned to its beat size,
- an INCR burst that crosses a 4 KB boundary,
- a burst of the reserved type (ARBURST or AWBURST of 3),
- a burst of 128-byte beats (ARSIZE or AWSIZE of 7), wider than the data bus.

Such a burst gets SLVERR without a TLP when it hits a window, with all-ones
data on every beat of a read and one B after the last W beat of a write. Posted
writes get their B when their TLP enters the P queue. I/O and configuration
writes get their B from their completion. An I/O or configuration write whose
strobes are all zero is sent with First DW BE 0000b and answered from its
completion. A configuration read that ends in
UR, or in CRS after the programmed number of retries, returns all-ones with
OKAY. With CRS Software Visibility Enable set in Root Control, a configuration
read that includes both Vendor ID bytes is not re-issued after CRS. It returns
0001h in the Vendor ID and all-ones in its other bytes, with OKAY. A memory or
I/O read whose completion has status UR or CA, or has EP set, returns SLVERR
and all-ones on the beats of that completion's tag. UR and CA completions are
not logged, and a poisoned one is logged as Poisoned TLP. A read that times
out or is answered during containment returns SLVERR
and all-ones data. Every request gets exactly one response, within the
programmed completion timeout plus 64 cycles when RREADY and BREADY are high.
The bound uses the timeout in force at the request's handshake. A request can
also wait for an older request of its ID and is then answered within that
request's bound.
A write's bound is counted from its AW handshake and grows by one cycle for
every cycle before its last W handshake in which WVALID is low, because its
deadline is paused in those cycles. A write whose W data the host holds back
is answered after its last W beat, with OKAY when nothing else failed, and
never triggers containment. A W beat with sparse strobes can form up to 16
MWrs, and the block sends one TLP per cycle. Until a write's last MWr has
left, a cycle in which no W beat is taken while the block sends the MWrs of
such a beat also grows the bound by one cycle, except while the last MWr of
the beat waits for posted credits or the link. The exact rule is in the
specification (Completion timeout and tags).

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - CPU write, then CPU read of the same address (any IDs)
     - A read whose AR is issued after the write's B returns the written
       data, because the write's MWr entered the P queue before its B and the
       read's MRd leaves behind it. A read issued before the write's B is not
       ordered against the write, as AXI orders reads and writes only through
       the response.
   * - CPU writes on different IDs to one address
     - Leave in the order their AW handshakes completed.
   * - Device write, then device read of the same host address
     - The AR issues only after the write's B, so the read returns the
       written data.
   * - Device write, then a completion for a CPU read
     - R leaves only after the write's B, unless the completion has RO set.
   * - Device write, then MSI or INTx
     - The MSI write or the INTx level change happens only after the B of
       every earlier write.
   * - MSI window change, then device writes
     - A device write is classified as MSI or not by the MSI window in force
       when the root port receives it, and keeps that class while it waits.
       A write whose TLP ends on the link after the APB write of
       ``MSI_BASE_*`` or ``MSI_LIMIT_*`` completes is classified by the new
       value. One whose TLP ended 16 or more cycles before keeps the class
       of the old value. A write in between can get either class.
   * - Bus Master Enable change, then device requests
     - A request whose TLP ends on the link more than 20 cycles after the
       write of the Command register completes is handled by the new value,
       and one that ended more than 20 cycles before by the old value. A
       request in between is handled by either.
   * - Completion against its own timeout
     - Serialized in one tag pipeline. Exactly one response leaves. A
       completion that loses is discarded and logged as unexpected, and its
       tag stays quarantined until it has fully arrived or the link goes down.
       A read is reported at its deadline and its tags are timed out in the
       cycles after. A completion accepted in between is not logged, its data
       is dropped and its tag freed, and the read is answered SLVERR.
   * - Containment against traffic in flight
     - Responses already given stand. Every request outstanding at the
       trigger, and every new one, gets SLVERR (all-ones data). A request
       accepted during containment gets SLVERR, a miss included. Received TLPs
       not yet released are dropped. Manager bursts already started finish
       with WSTRB zero. A B keeps its response only when BVALID is high by
       the cycle after the drain starts (the cycle in which
       ``link_disable_req`` rises for containment or a link-down drain).
       Every B first presented later is SLVERR, also for a posted write whose
       MWr had already left.
   * - Release or link-down reset against outstanding requests
     - The link-facing state is reset only after every request is answered
       and accepted, the manager is idle, and the link is down.
   * - APB and ECAM on one configuration register
     - Serialized in ``lrc_cfg``, one access at a time, in the fixed order
       the register map states. Each access completes before the next one
       starts.
