lrc_axi_in
==========

lrc_axi_in is the inbound AXI bridge, the AXI4 manager of the root port. It
writes the posted writes that lrc_order releases, in order, from the posted
ring to host memory and retires them in the same order. It reads host memory
for device reads into a 32 KB read buffer and forms the completions that
lrc_tx_tl sends. It also writes the root port's own MSI.

Source files are listed in ``rtl/transmit/transmit.f``:

- ``lrc_axi_in.sv``: top, AXI request assembly, RREADY, status and errors.
- ``lrc_axi_in_write.sv``: posted write acceptance, AW, the B header log, retirement.
- ``lrc_axi_in_data.sv``: ring reads, lane rotation, strobes and W.
- ``lrc_axi_in_read.sv``: read splitting, slot ring, AR and R, the read buffer.
- ``lrc_axi_in_cpl.sv``: completion formation from finished pieces.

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
     - reads ``strict_posted``, ``max_payload``, ``requester_id`` (Completer ID) and ``ecc_inject[RAM_READ_BUFFER]``
   * - ``drain``
     - in
     - ``drain`` stops new work and collects what is outstanding, ``link_reset`` returns slots, counters and the free pointer to reset values
   * - ``m_axi_req``, ``m_axi_resp``
     - out/in
     - AXI4 manager, 512-bit data, type parameters ``axi_req_t`` and ``axi_resp_t``
   * - ``write_valid``, ``write_ready``, ``write_request``
     - in/out
     - posted entries from lrc_order in posted order (``inbound_request_t``)
   * - ``write_retire``
     - out
     - one-cycle pulse per retired entry, in the order received, at most one per cycle
   * - ``read_valid``, ``read_ready``, ``read_request``
     - in/out
     - device reads from lrc_order
   * - ``np_credit_return``
     - out
     - one-cycle pulse for every accepted read
   * - ``posted_ring_read``, ``posted_ring_read_ready``
     - out/in
     - read of one ring line, accepted when both are high
   * - ``posted_ring_data``
     - in
     - line data ``RAM_READ_LATENCY`` cycles after an accepted read
   * - ``posted_ring_free_ptr``
     - out
     - ring position (DW with wrap bit) after the payload of the last retired entry
   * - ``msi_request``, ``msi_ready``
     - in/out
     - the root port's own MSI, taken when both ``msi_request.valid`` and ``msi_ready`` are high
   * - ``dma_cpl_valid``, ``dma_cpl_ready``, ``dma_cpl``
     - out/in
     - one completion per transfer to lrc_tx_tl (``dma_cpl_t``)
   * - ``read_buffer_read``, ``read_buffer_data``
     - in/out
     - read port of the read buffer for lrc_tx_tl, data two cycles later, never refused
   * - ``slot_release_valid``, ``slot_release``
     - in
     - slot given back by lrc_tx_tl
   * - ``manager_idle``
     - out
     - nothing outstanding on AXI, no AW, AR or W burst pending, no write queued and no own MSI offered
   * - ``err``
     - out
     - ``ERR_UNCORRECTABLE_INT`` for an uncorrectable posted ring line, ``ERR_COMPLETER_ABORT`` for a refused write or a CA completion
   * - ``read_buffer_ecc``
     - out
     - ECC events of the read buffer

Every ready is low while ``rst_n`` is asserted and in the first cycle after it.

AXI use
-------

Writes and reads use AXI ID 0, 64-byte beats (AxSIZE 6), INCR bursts,
AxCACHE 0011 and AxPROT 000. BREADY is high outside reset. The host fabric must
observe writes of one ID in issue order, because posted writes are issued back
to back on one ID.

Posted writes
-------------

Each posted entry becomes one AXI burst. AWADDR is the TLP address rounded
down to 64 bytes, and AWLEN covers every 64-byte line the payload touches, so a
burst never crosses 4 KB. The ring lines holding the payload are read in order
and rotated from their ring lane to the AXI lane. WSTRB comes from the byte
enables: First DW BE on the first payload DW, Last DW BE on the last when the
length is above one, and all ones in between. Bytes outside the payload have no
strobe.

- Writes issue back to back. With ``strict_posted`` set, an AW waits until
  every earlier write has its B.
- B responses retire entries in order, one per cycle. A B with an error
  response retires its entry in the same way and is reported (see below).
- An entry with ``no_write`` makes no AXI write and retires in its turn.
- ``posted_ring_free_ptr`` moves to ``ring_pos + length`` when an entry with
  data retires, including a ``no_write`` entry with data.
- The own MSI is first held in a register and taken from there ahead of a
  waiting lrc_order entry, one cycle after its handshake. The register keeps
  ``msi_request`` off ``write_ready``. The MSI is one DW written with First
  DW BE 1111. It has no retirement entry, so it does not pulse
  ``write_retire``, does not move the free pointer and is never held by a
  stopped retirement.

Up to 32 entries can be between acceptance and retirement, and up to 32
writes, the own MSI included, can be waiting for their B.

Refused writes
--------------

The error table of the specification names lrc_axi_in as the reporter of
Completer abort and gives no entry for a write the host refuses. We report a
B with SLVERR or DECERR as Completer abort (``ERR_COMPLETER_ABORT``, non-fatal
by default) with the header of the device's MWr logged. The root port is the
completer of that posted request, and Completer abort is what a completer logs
when it cannot complete a request it has accepted. We do not use Unsupported
Request for DECERR, because the address already passed the root port's own
decode in lrc_rx_tl and the host fabric, not the root port, refused it.

To log the header, every AW pushes the encoded header of its write into a
32-entry queue, and each B pops one entry, since B responses return in AW order
on the one write ID. The own MSI pushes a zero header, which no MWr has, and a
refused own MSI is reported as Completer abort without a header. Refusals are
reported in a drain too, because W beats sent before it may have carried data.

A device read that ends in a CA completion is also reported as Completer
abort, with the header of the read logged, when the completion is handed to
lrc_tx_tl. When a refused write and a CA completion are reported in the same
cycle, the write's header is logged.

The report is registered, so ``err`` follows the B handshake by one cycle.

Ring ECC
--------

When a ring line with an uncorrectable word is used, the beat that used it and
every later W beat go out with WSTRB zero, and retirement stops. The unit does
this itself, without waiting for lrc_err, and reports
``ERR_UNCORRECTABLE_INT``. No write that follows lost data in posted order
becomes visible, and nothing stamped behind it is released, until the drain
and ``link_reset`` clear the state.

Device reads
------------

A read is cut at 256-byte-aligned addresses whatever MPS is, one piece per
cycle. ARADDR is the piece's address rounded down to 64 bytes, and ARLEN
covers every 64-byte line of the piece.
``read_ready`` is low while a request is being cut. Each AR leaves
through a two-entry queue whose room is a register, so ARREADY only pops the
queue and never reaches the split. A piece cut in cycle n is on AR in cycle
n+1, and with ARREADY high a piece is cut in every cycle. Each piece takes the
next of ``CFG.read_slots`` (128) slots of 256 bytes before its AR issues, so R
never waits for space, and its R beats land in the slot at the line given by
address bits 7:6. Slots are taken in ring order and handed back in ring order
once marked done, either by lrc_tx_tl or by the completion stage for a dropped
piece. A slot is therefore free only when every older slot is done too.

The pieces wait in ``lrc_tx_queue``, which keeps the head in flops and the
entries behind it in a register file with a registered read. A piece cut into
an empty queue goes straight to the head. The head can be empty for up to two
cycles after it leaves while its successor is read, which never delays a
completion, because a piece waits far longer for its R beats.

The read buffer has two single-port banks by line. The lrc_tx_tl read has
priority, and RREADY is low in a cycle in which the R beat would need the bank
being read.

Completions
-----------

Pieces are turned into completions in issue order once all their R beats are
in. A piece is sent as one completion, or at 128-byte MPS as up to two, where
the first ends on the last 64-byte boundary within 128 bytes of its start. Every
completion but the last of a request therefore ends on a 64-byte boundary.

- Completer ID is ``settings.requester_id``. Requester ID, tag, TC and
  attributes are copied from the request.
- Byte Count is the number of bytes still owed from the start of the
  completion, with 4096 encoded as zero. For a one-DW request it follows the
  First DW BE table of the base specification.
- Lower Address is the address of the first enabled byte for the first
  completion, and the 64-byte-aligned start address for the others.

When any beat of a piece comes back with an error response, the piece produces
one completion with status CA and no data, carrying the Byte Count and Lower
Address it would have had. Later pieces of that request are dropped and their
slots freed. Earlier pieces were already sent normally.

For the error log, every slot keeps the encoded header of the read that owns
it in a ``lrc_regfile``. The entry of the next slot is written in every cycle
of the split while that slot is free, so the write enable does not depend on
ARREADY, and a slot is never written while it is owned. The register file is
read at the slot of the head piece, and the header of a piece that ends in CA
is held beside its completion until lrc_tx_tl takes it. The whole wire header
is kept, because the fields the completion does not already carry would need
the same two macro columns.

Drain
-----

``drain`` is registered at the unit input, so the unit acts on a drain one
cycle after lrc_err raises it, like every other unit, and no path runs from
the port to the ready outputs. Under ``drain.drain`` no device request is
accepted and no device write or
read issues. Queued device writes without an AW are dropped, one per cycle. An
AW already valid, and every AR already in the AR queue, stays until accepted,
and every W burst already owed is sent in full with WSTRB zero and no ring
reads. B and R are collected,
and no retirement or completion is produced. A completion still offered when
the drain starts is taken and dropped by lrc_tx_tl, which holds every ready
high in a drain. ``manager_idle`` rises when nothing is outstanding, and
``link_reset`` then resets the slots, counters, free pointer and ECC stop.

The own MSI is written in a drain, not dropped or held. In containment it
can carry the error interrupt of the fault that started the drain, and only
software ends containment, so holding the MSI until ``link_reset`` could wait
forever. An MSI queued when the drain starts stays queued, and one offered
during the drain is taken. It issues behind the AW already owed and is sent
with its strobes, also after a ring ECC stop, because it is not part of the
device's posted order. ``manager_idle`` stays low while an MSI is offered,
queued or waiting for its B, so ``link_reset`` can never cut it off. Only the
cycle of ``link_reset`` itself refuses the MSI, and it is taken in the next
cycle.

Latency
-------

.. list-table::
   :header-rows: 1
   :widths: 55 15 30

   * - path
     - cycles
     - measured by
   * - ``write_request`` handshake to AWVALID
     - 2
     - not measured
   * - ``read_request`` handshake to ARVALID
     - 2
     - not measured
   * - last R beat of a piece to ``dma_cpl_valid``
     - 2
     - not measured

A burst whose ring lane equals its AXI lane reads one ring line per W beat, so
W runs at one beat per cycle. When the lanes differ, the burst reads one line
more than it has beats, or ends with one beat that needs no new line. The
unit testbench measured 64.0 B per cycle on W for 100 back-to-back 256-byte
writes with aligned ring positions and AWREADY and WREADY high
(``posted_throughput``, ``make test``). Unaligned ring positions were not
measured, and by construction they cost up to one cycle per burst.

Buffers
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - buffer
     - size
   * - read buffer
     - 32 KB, ``lrc_ram`` with SECDED, two banks of 256 lines
   * - piece queue
     - 128 entries of 76 bits, head in flops, the rest in a ``lrc_regfile``
   * - read headers
     - 128 entries of 128 bits, one per slot, ``lrc_regfile``
   * - R tracking queue
     - 128 entries of 9 bits, flops
   * - write jobs, ring lines
     - 4 entries each
   * - retirement queue
     - 32 entries
   * - B header log
     - 32 entries of 128 bits, flops

Verification
------------

The unit testbench in ``dv/unit/transmit`` (``make test``) drives the bridge
from Python stand-ins for lrc_order and the posted ring and from a host memory
model with random stalls and delayed B. It checks host memory byte by byte for
writes of every length up to 256 DW at every DW alignment and with mixed byte
enables, strict mode by counting open writes, ``no_write`` entries and the MSI,
ECC stops in the ring, reads of every size and alignment at 128-byte and
256-byte MPS against the completion rules, CA on error responses with slot
recovery, more reads than slots, drain under traffic, and reset under traffic.

Refused writes are checked by ``write_error_response_reported``. The host
answers SLVERR and DECERR for chosen writes and for an own MSI, and the test
compares each logged header with the testbench's own encoding of the MWr.
``device_read_axi_error`` checks that each CA completion is reported once, in
completion order, with the testbench's own encoding of the read's header
logged. Its second part fails twelve reads back to back, four of them with
64-bit addresses, while lrc_tx_tl takes completions in 40 % of cycles, so
headers are held while a completion waits.
``msi_in_drain`` writes an own MSI after a ring ECC stop, one queued when a
drain starts and one offered during the drain, checks their data in host
memory, and checks that ``manager_idle`` is never high while an MSI is offered.

Layout blocks
-------------

The unit is laid out in two levels (``doc/layout.rst``). The write, data and
read modules are blocks, and the completion stage, the error register and the
AXI request assembly are the unit's own logic. Each block is laid out alone
with the half-cycle budget on every port, so no block has a path from an
input to an output without a register on it:

- The write, data and read blocks each hold a copy of the drain register. The
  unit keeps its own copy for the completion stage.
- The write block offers its head job to the data block (``issue_ready``,
  ``writes_pending`` and the burst fields). The data block forms the AW load
  again from these, ``aw_valid``, AWREADY and its own room, to the same value
  that the write block loads the AW with. An assertion in the unit checks
  that the two agree in every cycle.
- RREADY is formed in the unit from ``r_open``, ``r_discard`` and ``r_bank``
  of the read block and the read buffer request, which reaches RREADY in the
  same cycle.
- The unit decodes a refused B from BRESP and adds an offered own MSI to
  ``manager_idle``.
- The data block holds the register of the ring ECC report, which drives the
  ``ERR_UNCORRECTABLE_INT`` bit of ``err``.

The completion stage stays in the unit because ``piece_pop`` follows
``piece_valid`` and ``dma_cpl_ready`` in the same cycle.

Synthesis
---------

We synthesized the unit alone with the flow step and timing script that
``make synth`` runs (``LRC_SYNTH_ONLY=lrc_axi_in``), with the project config
and SDC and with the flop array limit at 4,096 bits. The run took 5 minutes.
The largest flop array is the B header log of 4,096 bits. Slack is in
picoseconds at the slow corner.

.. list-table::
   :header-rows: 1

   * - Cells
     - Area (µm²)
     - WNS
     - TNS
     - Failing endpoints
     - Register WNS
   * - 83,536
     - 24,767.2
     - -38.2
     - -62.6
     - 2
     - 661.9

This run had the AR queue and the register for the own MSI, and the ring
reader still took its jobs from an ``lrc_fifo``. The paths from the AXI
responses into the read splitter and from ``msi_request`` to ``write_ready``
are no longer among the five worst, the fifth of which has 86.3 ps of slack.
Both failing endpoints are the ready and valid registers of that job FIFO,
reached from ``posted_ring_read_ready`` through the pop of the last line's
job (9 levels, 400 ps left by the port budget). The job queue was then
rewritten so that the ring ready only picks between two next states worked
out ahead, and that version has not been synthesized. The worst register
path (19 levels) runs from the R tracking queue to the read buffer address.
Paths to and from the four ``fakeregfile_128x64`` macros of the piece queue
and the read headers are not counted as storage by the timing script. They
were timed with OpenSTA on the netlist of the previous run, where the worst
path to a read header macro had 1,289.7 ps of slack and the worst from one
1,563.6 ps.

Known limits
------------

- The B header log (32 entries of 128 bits) is exactly at the 4,096-bit size
  that the layout flow accepts as a flop array.
- The last unit run misses the budget of ``posted_ring_read_ready`` by
  38.2 ps in the ring reader's job FIFO, which has since been replaced and
  not synthesized again (see Synthesis).
- The synthesis figures above are of one unit run before layout. ``make synth``
  has not been run for the whole design with these sources.
- The blocks and the unit have not been laid out (``doc/layout.rst``, Runs).
