lrc_rx_tl
=========

lrc_rx_tl is the receive transaction layer. It takes the receive stream from
lrc_dl_rx one beat a cycle and never stalls it. It decodes every TLP header
that completes in a beat, up to three, checks each TLP, appends posted and
completion payloads to their rings, commits or rolls them back on the verdict,
and keeps the class queues whose heads lrc_order releases. It also sends UR
and CA completions to lrc_tx_tl, error messages and error reports to lrc_err,
and the receive credits to lrc_dl_tx.

Source files are listed in ``rtl/receive/receive.f``:

- ``lrc_receive_pkg.sv``: types shared with lrc_order (arrivals, stamps, queue entries).
- ``lrc_rx_segments.sv``: split of a beat into its TLPs and header gathering, shared with lrc_dl_rx.
- ``lrc_rx_lookup.sv``: completion lookups, instantiated in lrc_dl_rx.
- ``lrc_rx_ecrc.sv``: one ECRC lane with its residue check.
- ``lrc_rx_parse.sv``: decode stage, beat split and ECRC lane inputs.
- ``lrc_rx_header.sv``: decode stage register, check stage, header decode and checks, credit checks, payload placement.
- ``lrc_rx_check.sv``: header checks of one TLP.
- ``lrc_rx_tl.sv``: top, commit stage, arrivals.
- ``lrc_rx_append.sv``: ring write stage of one ring.
- ``lrc_rx_posted_ring.sv``, ``lrc_rx_cpl_ring.sv``: the rings with their write stages.
- ``lrc_rx_store.sv``: buffer stage, class queues, UR and CA completions, error messages, allocated credits.
- ``lrc_rx_queue.sv``: header queue with two pushes a cycle.

Pipeline
--------

We run five stages, each one cycle long.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - stage
     - work
   * - decode
     - Splits the beat into the TLP carried from the previous beat and the two
       that may start in it, pairs stops and verdicts with them, gathers the
       header DWs (holding a straddling header), numbers the completion
       headers that complete in the beat, and feeds the ECRC lanes.
   * - check
     - Decodes the headers, normalizes the byte enables of memory reads with
       TH set, runs the header checks, takes ``cpl_match``, checks the
       credits, and works out each TLP's ring and payload DWs and its place in
       the packed append of each ring.
   * - commit
     - Checks the room of each ring against copies of its pointers, decides
       rollback, append and commit, gives each TLP its ring position, reports
       arrivals to lrc_order and pushes completions.
   * - ring write
     - Rotates each TLP's payload into place and hands the append, commit and
       rollback to the rings, which rotate the line by the write offset and
       write the SRAM.
   * - buffer
     - Takes the ECRC results and the stamps of the commit stage's arrivals,
       pushes posted, non-posted, UR/CA and error message entries, writes the
       stamps into the completions and marks those that failed ECRC, and
       reports errors.

Every stage is registered. The decode stage register sits in
``lrc_rx_header`` with the check stage, and the ring write stage in the ring
wrappers, so each layout block starts from registers of its own (see the
layout notes). A completion is in the completion queue, visible
to lrc_order, three cycles after the beat that carries its verdict, and on
``cpl_release`` one cycle later. ``test_completion_latency`` checks the four
cycles, plus the one register of its testbench that stands in for the check
stage of lrc_dl_rx. Posted and non-posted entries become visible one cycle
later than completions, because they wait for the ECRC result.

An arrival is reported in the slot of its event, so slot 1 carries the second
TLP of the beat that ends here even when the first is not an arrival (a UR
request or an error message). lrc_order registers the arrivals and returns
their stamps on ``arrival_stamp`` one cycle later, when the events are in the
buffer stage. The stamp of event slot s is then taken from slot s. A
non-posted entry is pushed with its stamp. A completion was pushed in the
commit stage, so its stamp is written into the queue one cycle after the
push, the way the ECRC flag is. If that completion is already the head, the
queue raises ``cpl_head_late`` and lrc_order uses the stamp from its own
``arrival_stamp`` instead of ``cpl_head_stamp``.

The stream and its verdicts reach the unit in the same cycle, so the check
stage adds one cycle between the verdict beat and ``cpl_release``. The tag
lookup of lrc_tag_tracker covers that cycle. lrc_dl_rx forms the lookups of a
beat while the beat waits in its check stage for the LCRC verdict, and sends
them from a register in the cycle the beat enters this unit. ``cpl_match``
comes back in the cycle the check stage runs. The lookup therefore has a
register on both sides of the tracker and costs no cycle.

The ring write of a beat lands one cycle after its commit decision. Its
completions reach lrc_tag_tracker one cycle after that, so the data is in the
SRAM before the tracker can read it.

Decode
------

A TLP is the framing DW, the TLP DWs and the LCRC DW. The TLP DWs of a beat
follow from the start and stop positions, so ``rx_stream.tlp_dw`` is not used.
The first stop of a beat belongs to the carried TLP when there is one,
otherwise to the first start. The verdict of a TLP is the one in the slot of
its stop. A header completes in a beat when its last header DW (3 or 4 DWs,
from Fmt) is in it. A TLP that stops before its header is complete is
malformed.

Completion lookups are packed from ``cpl_lookup[0]`` in arrival order and are
made when the header completes, before the verdict. The decode stage numbers
the completion headers in the same order, so each TLP finds its answer in
``cpl_match`` by that number. lrc_dl_rx and this unit split the beats with the
same module (``lrc_rx_segments``), one beat apart, and both clear at
``link_reset`` (lrc_dl_rx on the unregistered one). The tag tracker must not
change tag state on a lookup. A TLP with a bad verdict is dropped whatever its
match says.

Three CRC lanes compute the ECRC, and the TLP with arrival number n uses lane
n mod 3. Each lane runs over the TLP DWs including the digest, and the TLP
passes when the result equals the CRC-32 residue 2144DF1Ch (wire order, byte
0 in bits 7:0). The digest is therefore never located. The result is used
when TD is set and ``settings.ecrc_check_enable`` is set. A TLP cut short by
link down never gets its last beat here, and ``link_reset`` drops it from the
segments and from its lane in the same cycle.

Rings
-----

Posted write payloads go to the posted ring and the payloads of expected
completions go to the completion ring, each an ``lrc_ring`` of 32 KB
(``CFG.posted_ring_bytes``, ``CFG.cpl_ring_bytes``). The posted ring keeps its
lines in single-port RAMs and gives lrc_axi_in one line per read, refused in a
cycle that writes the line's bank. The completion ring keeps its lines in
register files (``PAIRS``) and gives lrc_tag_tracker two adjacent lines per
read, never refused, so an R beat whose DWs span two lines costs one read. Both
return data ``RAM_READ_LATENCY`` (2) cycles after the read. A ring position
uses as many bits of ``ring_ptr_t`` as the ring needs for its DW index and a
wrap bit, so the positions of a ring below 32 KB wrap below the width of the
type, and the rest of the bits are zero. A TLP's payload DWs are
the ones from the end of the header up to the header's length, so a digest
or a surplus DW is never written. Payloads of the TLPs in a beat are packed
from DW 0 in arrival order into one append per ring and cycle.

Each ring wrapper registers the commit stage decisions, a copy of the beat
and the free pointer, packs the beat and hands it to its ``lrc_ring``. The
posted ring refuses a read in a cycle that writes the read's bank, and the
wrapper works out those bank writes a cycle ahead from the commit stage
decisions, so ``posted_ring_read_ready`` is a register and a select on the
read's line. The forecast holds because the ring never refuses an append,
and an assertion compares it with the ring's own ready.

The ring applies rollback, then the append, then the commit, in one cycle.
The commit stage makes these decisions and the ring write stage applies
them. The commit stage keeps its own copies of the write and committed
pointers and checks the room itself, against the free pointer registered one
cycle earlier. The free pointer only moves forward, so a ring never refuses
an append that the commit stage let through, and the arrivals of a beat do
not wait for the ring.

- Only the carried TLP can own uncommitted data when a beat begins. Rollback
  is issued when that TLP is not kept (bad verdict, failed check) or when
  uncommitted data or a refused append is left over. The next TLP of the beat
  is appended in the same cycle.
- A TLP that starts and ends in the beat and is not kept is never appended.
- The commit pointer is the end of the last kept TLP of the beat.
- An append that would fill the ring past one line (16 DWs) short of its
  size, counted from the free pointer, is refused. Every TLP with DWs
  in a refused append is dropped as ``ERR_RX_OVERFLOW``, including a TLP that
  continues into later beats. No commit ends in a refused append. Whether the
  carried TLP lost data in an earlier beat is known only in the commit stage,
  so the check stage prepares the packing both with and without it.

So uncommitted data never passes a ring's read pointer and committed data is
never overwritten. The queue entry of each TLP carries the ring position of
its first payload DW. The spare line is ``lrc_ring``'s own limit (see the
common units), and the commit stage uses the same one.

A device within its credits never meets the limit on the posted ring,
because the posted data credits leave that line out. Expected completions
never meet it on the completion ring either. lrc_tag_tracker reserves ring
DWs for a read only while the reserved DWs stay within the ring less 64, a
non-posted read adds one DW past that, and the configuration rules allow at
most 48 non-posted tags. Reserved DWs return only once the free pointer
passes their data, so the data in the ring stays within the ring less 16 DWs.

Checks and actions
------------------

Checks run on every TLP with a good verdict, in this order. The first one
that fails decides the action and the error kind.

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - condition
     - action
     - error
   * - digest does not match (TD set, checking enabled)
     - see below
     - ``ERR_ECRC``
   * - unknown Fmt/Type, TLP prefix, TC other than 0, payload above MPS,
       memory request crossing 4 KB, byte enables (length 1 with Last DW BE,
       or longer with a zero First or Last DW BE), I/O or configuration
       length other than 1, TLP DW count different from header, length and
       digest
     - dropped
     - ``ERR_MALFORMED``
   * - header or data credits exceeded, or ring append refused
     - dropped
     - ``ERR_RX_OVERFLOW``
   * - completion that ``cpl_match`` does not expect
     - dropped, never written to the ring
     - ``ERR_UNEXPECTED_CPL``
   * - memory write with Bus Master Enable clear, or inside the bridge memory
       or prefetchable window
     - posted entry with ``no_write``
     - ``ERR_UNSUPPORTED``
   * - memory write with EP
     - posted entry with ``no_write``
     - ``ERR_POISONED``
   * - memory write
     - posted entry
     -
   * - Assert_INTx or Deassert_INTx (local routing)
     - posted entry
     -
   * - ERR_COR, ERR_NONFATAL, ERR_FATAL (routed to root)
     - ``err_message``
     -
   * - any other message
     - dropped
     - ``ERR_UNSUPPORTED``
   * - memory read, Bus Master Enable set, outside the windows
     - non-posted entry
     -
   * - completion, expected
     - completion entry, with EP as received
     - ``ERR_POISONED`` when EP is set
   * - other request (configuration, I/O, locked read, AtomicOp, read with
       Bus Master Enable clear or inside a window)
     - UR completion, CA when EP is set
     - ``ERR_UNSUPPORTED`` or ``ERR_POISONED``

An ECRC failure is reported as ``ERR_ECRC`` in place of the other kind. A
malformed TLP with a bad digest is dropped as malformed and reported as
``ERR_ECRC`` alone.
A posted entry that failed gets ``no_write`` (an INTx message is then not
delivered), a memory read gets a CA completion, a completion entry gets EP
set, so lrc_tag_tracker answers its read with an error. Anything else is
dropped.

Posted entries take a posted number even when they make no write, so they
retire in their turn. The windows are ``settings.bridge_mem_base`` to
``bridge_mem_limit`` (32-bit addresses only) and ``bridge_pref_base`` to
``bridge_pref_limit``, limits inclusive.

UR and CA completions carry Completer ID ``settings.requester_id``, the
request's Requester ID, tag and attributes, and TC 0. They wait in a queue of
``CFG.np_hdr_depth`` entries, which the NP header credits cannot overflow.
Byte Count and Lower Address depend on the request, as the base
specification's completion rules set them. A failed read gets a single
completion, so its Byte Count covers the whole request.

.. list-table::
   :header-rows: 1
   :widths: 24 42 34

   * - request
     - Byte Count
     - Lower Address
   * - memory read, locked memory read
     - bytes from the first to the last enabled byte, 1 for a zero-length
       read, 0 for 4096 bytes
     - address bits 6:2 and the lane of the first enabled byte (lane 0 for
       a zero-length read)
   * - AtomicOp
     - operand size, which is the payload for FetchAdd and Swap and half of
       it for CAS
     - 0
   * - I/O, configuration
     - 4
     - 0

Both fields are computed in the buffer stage from the decoded header and
stored with the queue entry. A memory read with TH set carries ST[7:0] in its
byte-enable field. Its enables are implied (First DW BE 1111b, Last DW BE
0000b for one DW and 1111b otherwise), and the check stage puts them into the
decoded header, so the checks, the forwarded read and a failed read's Byte
Count and Lower Address all use them. The logged header keeps the bits as
received. A locked memory read is answered with CplLk,
every other request with Cpl.

Queues
------

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - queue
     - entries
     - content
   * - posted
     - ``p_hdr_depth``
     - ``inbound_request_t``: header, ring position, ``no_write``, ``msi``
   * - non-posted
     - ``np_hdr_depth``
     - stamp and ``inbound_request_t``
   * - completion
     - ``cpl_hdr_depth``
     - stamp written one cycle after the push, ``cpl_release_t`` and an ECRC
       flag merged into EP at the head
   * - UR and CA completions
     - ``np_hdr_depth``
     - Requester ID, tag, attributes, status, Byte Count, Lower Address, NP
       data credits (0 to 16)
   * - error messages
     - ``p_hdr_depth``
     - severity and source ID

The depths are fields of ``CFG``. The default configuration has 128 entries
in every queue but the completion queue, which has 512, and the reduced
configuration has 8 in each but the completion queue, which has 128.

Each queue takes two pushes a cycle. It keeps a four-entry flop front that
holds the head and two register file banks (``lrc_regfile``, with SECDED from
``lrc_secded_line``) by entry parity behind it. A push goes straight to the
front while nothing older is in the banks, so an empty queue shows a new entry
in the next cycle. Writes to the banks are made one cycle after the push, once
the ECRC flag and the stamp are known, and the flop front takes both in the
same cycle. The ECRC flag is also merged into the head, but the stamp is not,
to keep the stamp path from lrc_order away from the head.

Each bank has a read port of its own, so reads and writes never compete. Two
pushes a cycle write both banks in every cycle, and the front is still
refilled with one entry a cycle whenever it has room. The head slot can be
read in the cycle it is written. The register file then returns the old row,
so the new codeword is forwarded from a register instead. With the front
empty, an entry that goes through the banks reaches the head four cycles
after its push (the write with its read, two cycles of read latency and the
front write). Every other read is of a slot written earlier, and the queue
never holds more than its depth, so no other read meets a write of its row.

I/O and configuration writes and AtomicOps from below are always answered
with UR or CA, so their data is not stored. Their NP data credits come back
with the completion.

MSI writes
----------

The buffer stage marks a posted entry as MSI (``msi``) when it is a memory
write that makes an AXI write and its address lies in ``settings.msi_base`` to
``settings.msi_limit``, limits inclusive. A dropped write (``no_write``, also
after an ECRC failure) and an INTx message are never marked. The compare uses
the window that the unit's settings register holds in the cycle the entry is
pushed, and the flag stays with the entry, so lrc_order only reads it at the
head.

A change of the MSI window therefore applies to posted writes pushed from the
cycle in which the new value reaches the settings register. Writes already in
the posted queue, or further on toward lrc_axi_in, keep the class they were
given. The window is never compared again, which keeps the compare off the
loop from the posted head through lrc_order to ``posted_head_pop``. The host
sees this rule as stated in the interface document (Where requests meet).

Credits
-------

``rx_credits`` holds the cumulative credits allocated (8-bit header, 12-bit
data), starting from the advertised values after reset and ``link_reset``.
The advertised values follow from ``CFG``, so that every credit has a place
to go:

- A posted header takes an entry of the posted queue or of the error message
  queue, both ``CFG.p_hdr_depth`` deep.
- A non-posted header takes an entry of the non-posted queue or of the UR/CA
  queue, both ``CFG.np_hdr_depth`` deep.
- A posted data credit takes 16 bytes of the posted ring. The spare line of
  the ring (four credits) is never advertised.
- Non-posted data is never stored. Its 16 credits are carried in the UR/CA
  entry of the request, whose field holds all 16, so they hold in every
  configuration.

Headers are capped at 127 and data at 2047, the limits of unscaled flow
control.

.. list-table::
   :header-rows: 1
   :widths: 15 22 22 41

   * - class
     - header
     - data
     - returned when
   * - posted
     - ``min(127, p_hdr_depth)``
     - ``min(2047, posted_ring_bytes / 16 - 4)``
     - header: lrc_order pops the entry, or the TLP leaves no entry. Data:
       ``posted_ring_free_ptr`` passes the end of the write's payload, or the
       TLP leaves no ring data.
   * - non-posted
     - ``min(127, np_hdr_depth)``
     - 16
     - header: ``np_credit_return``, or the UR/CA completion is accepted, or
       the TLP leaves no entry. Data: with the UR/CA completion.
   * - completion
     - infinite
     - infinite
     - ``hdr_inf`` and ``data_inf`` are set, values are zero
   * - error message
     -
     -
     - its posted header credit returns when ``err_message`` is sent

The two shipped configurations advertise these values.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - configuration
     - P header
     - P data
     - NP header
     - NP data
   * - ``LRC_DEFAULT_CONFIG``
     - 127
     - 2044
     - 127
     - 16
   * - ``LRC_FORMAL_CONFIG``
     - 8
     - 60
     - 8
     - 16

Data credits are 4-DW units per TLP while the ring packs DWs. The data
credits of each popped write are therefore held in a 64-entry FIFO with the
ring position of the write's end, and returned when the free pointer passes
it. A popped write enters the FIFO from a register in the next cycle, so the
pop from lrc_order only reaches flops here. The posted head is held back from
lrc_order when the FIFO is full, or when one entry is left and a write waits
in that register. The header credit of a pop returns in the cycle of the pop.

The free pointer has passed a write's end when their distance, taken at the
ring's pointer width, is at most the ring size. That width holds twice the
ring, so the compare would be ambiguous with exactly a full ring between
them. The spare line is not advertised, so the data of the writes that still
hold data credits is always less than the ring.

Receiver overflow
~~~~~~~~~~~~~~~~~

Every TLP with a good verdict counts in the credits received of its class,
whatever happens to it afterwards. This is the base specification's rule for
CREDITS_RECEIVED, and it keeps our counters in step with the device's
CREDITS_CONSUMED. Every dropped TLP also has its credits returned to the
allocated count, two cycles after it was counted, so received can be ahead
of allocated for those two cycles.

The check therefore reads the room left as a signed value, as the base
specification's receiver overflow rule does. A TLP overflows when
``(allocated - (received + need)) mod 2^n`` is at least ``2^(n-1)``, with n
of 8 for headers and 12 for data. The data check applies only to a TLP that
carries data. When two TLPs of a class end in one beat, the second is checked
behind the first, also when the first overflows. A TLP that overflows is
dropped as ``ERR_RX_OVERFLOW``, and the TLPs after it are checked in the
usual way, so traffic continues once credits come back.

The allocated counts live in the store, which also sends the check stage
the sums it forms from its own registers. The check stage adds the pops,
NP credit returns and UR/CA handshakes of the cycle to those sums and keeps
its own copy of the counts, which an assertion compares with the store's.

The signed reading is exact while the room stays inside half of the field.
The room is at most the advertised credits, and it falls below zero only by
the credits of TLPs dropped in the two cycles before, at most four headers
and about 270 data credits.

Errors
------

``err`` carries one bit per error kind and one logged header a cycle, so
failing TLPs are reported one at a time in arrival order. A 3-DW header is
logged with DW 3 zero.

- The first failing TLP of a cycle is reported at once, with its kind and
  header.
- A second failing TLP in the same cycle is held for one cycle and then
  reported with its kind and header. Both headers reach lrc_err, which logs
  the first one whose kind it does not mask.
- When the held TLP is reported in a cycle that brings two new failing TLPs,
  both new ones wait a cycle. The first is then reported with its header and
  the second with its kind only.

The last case is the only one in which a header does not reach lrc_err. It
needs a run of beats that each end a failing TLP, started by a beat that ends
two, and then another beat that ends two. The report carries one header a
cycle, and failures that arrive at two a cycle cannot be passed on at that
rate without an unbounded queue, so we keep the kind and drop the header. Its
kind goes out in the same report as the header of the TLP before it, which
lrc_err takes first, so the order is kept.

Correctable and uncorrectable ECC events of the queue RAMs set
``ERR_CORRECTED_INT`` and ``ERR_UNCORRECTABLE_INT``. ``err_message`` carries
one message a cycle, at least two cycles after its TLP's verdict.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - port
     - dir
     - description
   * - ``clk``, ``rst_n``
     - in
     - core clock, asynchronous active-low reset
   * - ``settings``
     - in
     - reads ``max_payload``, ``bus_master_enable``, the bridge windows, the MSI window, ``ecrc_check_enable``, ``requester_id`` and ``ecc_inject`` of both rings
   * - ``drain``
     - in
     - ``drain`` drops the receive stream and flushes the queues, ``link_reset`` also resets rings, counters and credits
   * - ``rx_valid``, ``rx_stream``, ``rx_verdict``
     - in
     - receive stream from lrc_dl_rx, verdict in the slot of each stop
   * - ``cpl_match``
     - in
     - result of each lookup that lrc_dl_rx made for the beat in the decode stage, slot 0 first
   * - ``posted_ring_read``, ``posted_ring_read_ready``, ``posted_ring_data``
     - in/out/out
     - line read of the posted ring for lrc_axi_in, data ``RAM_READ_LATENCY`` cycles later
   * - ``posted_ring_free_ptr``
     - in
     - every posted ring DW before it is released
   * - ``cpl_ring_read``, ``cpl_ring_data``
     - in/out
     - pair read of the completion ring for lrc_tag_tracker (``pair_read_t``, ``pair_data_t``), never refused, data ``RAM_READ_LATENCY`` cycles later
   * - ``cpl_ring_free_ptr``
     - in
     - every completion ring DW before it is released
   * - ``cpl_request_valid``, ``cpl_request_ready``, ``cpl_request``
     - out/in/out
     - UR and CA completions to lrc_tx_tl, header only
   * - ``np_credit_return``
     - in
     - one NP header credit per pulse, when lrc_axi_in accepts a read
   * - ``rx_credits``
     - out
     - credits allocated per class, for UpdateFC
   * - ``err``
     - out
     - error kinds of the cycle and one logged header
   * - ``err_message``
     - out
     - ERR_COR, ERR_NONFATAL or ERR_FATAL received, with the source ID
   * - ``receive_empty``
     - out
     - nothing queued here or in lrc_order, no TLP in progress
   * - ``posted_ring_ecc``, ``cpl_ring_ecc``
     - out
     - ECC events of the rings
   * - ``arrival``, ``arrival_stamp``
     - out/in
     - committed TLPs to lrc_order in the slots of their events, and their stamps one cycle later
   * - ``posted_head_valid``, ``posted_head``, ``posted_head_pop``
     - out/out/in
     - posted queue head
   * - ``np_head_valid``, ``np_head``, ``np_head_stamp``, ``np_head_pop``
     - out/out/out/in
     - non-posted queue head
   * - ``cpl_head_valid``, ``cpl_head``, ``cpl_head_stamp``, ``cpl_head_pop``
     - out/out/out/in
     - completion queue head
   * - ``cpl_head_late``
     - out
     - the completion head was pushed in the previous cycle, so its stamp is not yet in ``cpl_head_stamp``
   * - ``cpl_ahead``
     - out
     - the completions pushed into the completion queue in this cycle, in queue order, for the release lookahead of lrc_tag_tracker. They leave with the arrivals, from the commit stage
   * - ``order_idle``
     - in
     - lrc_order holds no entry, for ``receive_empty``

Drain
-----

``drain`` and ``settings`` are registered at the unit input, so the unit acts
on the drain one cycle after lrc_err raises it, like every other unit. The
check stage and the store keep their own copies of these registers.

While ``drain.drain`` is high the stream is ignored, the TLP in progress is
forgotten, every queue is flushed and no UR/CA completion is offered. The
rings keep their contents and pointers until ``link_reset``, because
lrc_axi_in may still be reading a burst it started. ``link_reset`` returns the
rings, the credit counters and the received counters to their reset values.

Assertions
----------

- The verdict valid bits equal the stop bits, at most two TLPs end in a beat,
  and start and stop slot 1 are used only with slot 0.
- A carried TLP never grows past 1029 DWs.
- No queue overflows, and pops are made only of valid heads.
- The free pointer and the end of the write at the head of the data credit
  FIFO are never exactly a ring apart.
- A commit ends inside the data appended since the committed pointer, and the
  rings check pointer order themselves.
- The rings never refuse an append, and their pointers follow the commit
  stage's copies one cycle later.
- The forecast bank writes of the posted ring give its own read-ready.
- The check stage's copy of the allocated credits equals the store's.
- Every TLP that needs an ECRC result has one in the buffer stage.
- Every arrival is an event in the same slot.
- Only the older push of a cycle can be a queue's head in the next cycle.
- The completion ring takes data only of expected completions.

Verification
------------

The testbench is ``dv/unit/receive`` (``cocotb_rx_tl.py`` with
``lrc_receive_tb.sv``), run with
``.venv/bin/python -m pytest -q dv/unit/receive -k rx_tl``. It runs
lrc_rx_tl together with lrc_order, and plays lrc_dl_rx, lrc_tag_tracker,
lrc_axi_in (reading the rings and moving the free pointers) and lrc_tx_tl. The
expected results come from ``rx_model.py``, which builds the TLPs and digests,
packs them into beats with at most two starts and two stops, and applies the
rules above. The device side obeys the advertised credits except where a test
exceeds them on purpose. The tests are:

- random class mixes with random packing, idle beats, bad, duplicate and
  nullified verdicts, ECRC, unexpected completions and backpressure, at MPS
  256 and at MPS 128 with slow consumers;
- every class mix of three headers completing in one beat;
- the posted ring full of committed data with AXI held off, then 128-DW bad,
  duplicate and nullified TLPs, then more traffic;
- 256 one-DW completions two per beat in random tag order;
- the malformed, unsupported, poisoned, ECRC and message cases, and Bus
  Master Enable clear;
- a receiver overflow past the posted header credits;
- 300 short writes and then long writes sent regardless of the posted header
  and data credits, and 400 reads and I/O writes regardless of the NP
  credits, with the consumers held in random stretches. Every TLP that the
  credits seen by the device covered must arrive once and in order, every
  missing one must be a receiver overflow, and all credits must come back;
- the advertised credits after reset, compared with the values the test
  derives from the configuration's queue depths and ring size;
- 60 reads of 256 bytes and 600 four-byte writes within the credits, with slow
  or stalled consumers;
- AtomicOps of up to 64 DWs, whose NP data credits (up to all 16) must all
  come back with their UR completions;
- the four-cycle completion latency;
- drain and ``link_reset`` in mid-traffic, then traffic again;
- expected completions beyond the completion ring's space less its spare
  line;
- 80 one-DW writes with the posted ring held, of which exactly 64 leave
  before the data credit FIFO holds the posted head back;
- a DMA write, Assert_INTx, a completion, an MSI and Deassert_INTx through
  both units, checked against the retirement times.
- TLPs that end with a good verdict before their header is complete, with
  3-DW and 4-DW headers, a completion and a header straddling two beats, each
  logged as malformed with the header DWs that arrived;
- a write whose last beat holds only its LCRC, kept while the posted ring
  refuses the append of the TLP that starts after it in that beat;
- UR and CA completions for memory and locked reads of every length class
  and byte enable pattern, 1024-DW and zero-length reads, reads failing
  ECRC, I/O and configuration requests and every AtomicOp size, with Byte
  Count and Lower Address computed in the test from the enabled bytes of
  each request;
- two failing TLPs in one beat, both logged in order, and runs of such beats
  back to back and one beat apart, logged as the rules above say;
- memory reads with TH set and ST values in the byte-enable field, forwarded
  with the implied enables or answered with UR, with Byte Count and Lower
  Address computed in the test from the whole DW range.

The same testbench is built a second time with ``LRC_FORMAL_CONFIG`` (its
``REDUCED`` parameter) and runs the credit tests there: the advertised
credits, the reads and writes within the credits and the two overflow runs.
The other tests assume the default ring and queue sizes. The credit tests
are run one by one with
``.venv/bin/python -m pytest -q dv/unit/receive -k rx_tl_reduced``.

``lrc_rx_queue`` has a testbench of its own (``cocotb_rx_queue.py`` with
``lrc_rx_queue_tb.sv``), run with
``.venv/bin/python -m pytest -q dv/unit/receive -k rx_queue``. It is built at
the completion queue's size with its mark and stamp fields, at the posted
queue's size and as an 8-entry flop queue with both fields. The expected
heads come from a list that applies each mark and late field in the cycle
after the push. The tests are:

- two pushes and one pop in every cycle after a first fill of three cycles,
  then bursts of two pushes every other cycle, with the head valid in every
  cycle until the queue is empty;
- the same with pops from the first push on, across the change from the
  front to the banks;
- marks and late fields on every entry of a filled queue, a flush in the
  cycle after a push, and a flush while reads are under way;
- one flipped bit in a stored entry of one bank and two in the other, with
  the corrected entry at the head and exactly one event of each kind;
- 30,000 cycles of random pushes, pops, marks, late fields and flushes at
  changing rates, with the queue full on part of them.

Every test checks the head, ``head_late`` and ``count`` in every cycle, and
that the head is never empty while an entry pushed four or more cycles before
waits. The tests without flipped bits also check that no ECC event occurs.

The MSI window rule is checked at the top level by
``msi_window_change_keeps_queued_class`` (``test_top_dma.py``). It queues a
write inside the old window and one inside the new window behind held AWs,
moves the window, sends one of each again, and checks from AW and B times
that each was ordered by the window in force when it was received.

Limits
------

- The stream and its verdicts arrive together, so the check stage lengthens
  this unit's part of the completion path by one cycle (see Pipeline).
- Queue entries hold the whole decoded header, which makes the queue RAMs
  wider than they need to be.
- Vendor-defined Type 1 messages are reported as unsupported like other
  messages rather than dropped silently.
