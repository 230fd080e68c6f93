lrc_axi_out
===========

lrc_axi_out is the outbound AXI bridge. It takes AW, W and AR from the host,
decodes the eight address windows, and turns each request into memory, I/O or
configuration TLPs for lrc_tx_tl. It never drives B or R. Every request gets a
response ticket that it hands to lrc_tag_tracker, which answers on B and R in
order per ID, so the two units together form the AXI subordinate.

Source files are listed in ``rtl/outbound/outbound.f``:

- ``lrc_axi_out.sv``: drain register, NP arbiter, re-issue store, local
  configuration arbiter, and the tag take of the park head.
- ``lrc_axi_out_read.sv``: AR pacing, read command, piece register, issue.
- ``lrc_axi_out_piece.sv``: the parameters of one read piece.
- ``lrc_axi_out_write.sv``: AW decode, W chunks and posted runs.
- ``lrc_axi_out_write_data.sv``: the data registers of the posted path (fill
  buffer, spare beat, emitter DWs and send stage beat). Their enables and
  selects stay in ``lrc_axi_out_write.sv``.
- ``lrc_axi_out_ticket.sv``: write tickets held until their TLPs have left,
  and their paused deadlines.
- ``lrc_axi_out_decode.sv``: the decode shared by AR and AW, which builds the
  request from the address channel and works out the ECAM route of the
  matched request.
- ``lrc_axi_out_match.sv``: request register, window match, burst rules, match
  register and translation, and the burst shape of an AR.
  ``lrc_axi_out_ar_match.sv`` and ``lrc_axi_out_aw_match.sv`` hold it with
  the settings of AR and AW and without a type parameter, so that the layout
  can take each as a block.
- ``lrc_axi_out_park.sv``: the park of I/O and configuration writes and its
  TLP register.
- ``lrc_axi_out_window.sv``: window registers, window match and translation
  offsets.
- ``lrc_outbound_pkg.sv``: tickets and tag information shared with lrc_tag_tracker.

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
     - windows, bus numbers, ``requester_id``, ``max_payload``, ``ten_bit_tag_enable``
   * - ``drain``
     - in
     - ``drain`` answers new requests without TLPs and discards W data. The
       port is registered, so the unit acts on it one cycle after it changes
   * - ``now``
     - in
     - free-running cycle count from lrc_tag_tracker, stamped on every AR and AW
   * - ``s_axi_req``, ``aw_ready``, ``w_ready``, ``ar_ready``
     - in/out
     - AXI AW, W and AR; the readies are low during reset
   * - ``s_axi_resp``
     - in
     - R as driven by lrc_tag_tracker; only the RLAST handshake is read, by the AR pacing
   * - ``p_valid``, ``p_ready``, ``p_tlp``
     - out/in
     - posted writes to lrc_tx_tl, header with the first beat, payload from DW 0
   * - ``np_valid``, ``np_ready``, ``np_tlp``
     - out/in
     - reads and I/O or configuration requests, one beat each
   * - ``cfg_request``, ``cfg_ready``, ``cfg_answer``
     - out/in
     - access to the root port's own configuration space in lrc_cfg
   * - ``err``
     - out
     - tied off; decode misses are AXI errors, not PCIe errors
   * - ``rd_tag_valid``, ``rd_tag``, ``np_tag_valid``, ``np_tag``
     - in
     - the next free read tag and the next free non-posted tag
   * - ``rd_take_ready``, ``rd_take_valid``, ``rd_take_np``, ``rd_take_phantom``, ``rd_take_info``
     - in/out
     - a read piece takes a tag (``tag_info_t``, which also marks a configuration read of both Vendor ID bytes); phantom pieces take none
   * - ``rd_next_pieces``
     - out
     - the pieces that the next cycle's read piece must reserve, zero unless it is the first of its read
   * - ``wr_take_valid``, ``wr_take_discard``, ``wr_take_info``
     - out
     - a parked write takes a non-posted tag, or leaves without one in drain
   * - ``read_ticket_valid``, ``read_ticket_ready``, ``read_ticket``
     - out/in
     - one ``read_ticket_t`` per AR, in AR order
   * - ``write_ticket_valid``, ``write_ticket_ready``, ``write_ticket_id``, ``write_ticket_time``, ``write_ticket_beats``
     - out/in
     - one ticket per AW, in AW order, in the cycle after its done event is
       queued or once its deadline is three cycles away. It carries the cycle of the AW handshake
       plus the cycles paused so far, and the W beats the drain may have to
       take up to its own last beat
   * - ``write_done_valid``, ``write_done_ready``, ``write_done``
     - out/in
     - one ``write_done_t`` per AW once its W data is consumed
   * - ``reissue_valid``, ``reissue_ready``, ``reissue_tag``
     - in/out
     - send the stored request of a non-posted tag again after CRS
   * - ``read_abandon``
     - in
     - the answer side gave up waiting for the pieces of the current read
   * - ``park_expire``
     - in
     - the park head passed its deadline without a tag and leaves without one
   * - ``outbound_busy``
     - out
     - some request is inside the unit and has no ticket or done yet

Windows and routes
------------------

A window hits when it is enabled and ``base <= address <= limit``. The lowest
hitting window wins. The translated address is the AXI address plus
``target - base`` in 4 KB pages, so the low 12 bits pass unchanged. An address
outside every window is answered with DECERR and makes no TLP.

The window settings are copied into flops beside the match, so the compare
starts at a register. The translation offset is taken one cycle after the
compare, which is also where the translation runs, so a request sees the base
and the offset of the same cycle. A changed window applies from the second
cycle after the change.

- Memory windows make MRd and MWr, with a 3-DW header when the translated
  address is below 4 GB and a 4-DW header otherwise.
- I/O windows make IORd and IOWr with the low 32 bits of the translated address.
- A configuration window treats the translated address as the ECAM offset
  (bus in [27:20], device in [19:15], function in [14:12], register in [11:2]),
  so its ``target`` is normally zero.

ECAM routes:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - bus and device
     - route
   * - ``primary_bus``, device 0, function 0
     - local access to lrc_cfg
   * - ``primary_bus``, any other device or function
     - reads all-ones, writes dropped, OKAY
   * - ``secondary_bus``, device 0
     - Type 0 request
   * - ``secondary_bus``, device not 0
     - reads all-ones, writes dropped, OKAY
   * - above ``secondary_bus`` up to ``subordinate_bus``
     - Type 1 request
   * - any other bus
     - reads all-ones, writes dropped, OKAY

I/O and configuration accesses must be single beats whose bytes lie in one DW.
Anything wider is answered with SLVERR and makes no TLP. The byte enables of the
TLP are the AXI bytes (reads) or the strobes of that DW (writes).

The decode also refuses bursts that break the AXI4 rules with SLVERR and no
TLP. These are FIXED bursts of more than 16 beats, WRAP bursts of other than 2,
4, 8 or 16 beats or from an address off their beat size, INCR bursts that run
into a second 4 KB page, bursts of the reserved type 3 and beats of 128 bytes
(size 7). Without the check a FIXED read of 256 beats would take a tag per
beat, hold all 248 read tags and wait for tags that only its own answer frees.
A read of type 3 would be cut into pieces as INCR but planned beat by beat as
FIXED on the answer side, and would stall after its first beats. A write of
type 3 would walk its beats as FIXED, and beats of 128 bytes would overrun the
64-byte bus.

A refused burst still reaches the write beat walk and the read planner, with
its own type and size. The write only counts its W beats up to WLAST, and the
read planner only counts beats for the all-ones answer, so neither uses the
address walk or the read shape of such a burst.

The check runs beside the window compare and is kept as a flag in the match
register. The route picks SLVERR after a miss and before the window kind, so a
miss stays DECERR, and the read and write paths treat the burst like a wide
I/O access. A read sends a SLVERR ticket without pieces, and a write takes its
W beats and is done with SLVERR. The AR-to-MRd latency does not change.

Read path
---------

AR goes through its own instance of the decode stage, which holds one AR in
its request and match registers. The AR pacing accepts an AR of L beats when
one of these holds:

- no AR has been accepted in the last 256 cycles,
- no read is owed to the host, which means every accepted AR has had its RLAST
  taken,
- at least L cycles have passed since the previous AR.

``ar_ready`` comes from flops. In the first two cases an AR of any length
fits, so the pacing flag is set ahead of time and the AR is taken in its first
cycle on the port. Otherwise the flag is worked out from the length of the AR
that waits on the port, whose fields AXI holds stable until the handshake, and
the AR is taken in its second cycle at the earliest. A counter of the ARs
whose RLAST has not been taken (``reads_owed``) follows the R handshakes on
``s_axi_resp``.

We give that cycle back in the decode stage. Every AR that waits on the port
is copied into a waiting register, and when it is taken it goes from that copy
straight into the match register in the handshake cycle, skipping the request
register. The decode stage of AR holds one request, so it is always empty at a
handshake. The window compare runs on the request register when it holds an
AR and on the waiting copy otherwise, selected by a flop, so the handshake
only enables the match register. The acceptance cycle stamped on the AR is
still the handshake cycle. An AR therefore offers its first MRd beat four
cycles after ARVALID whether it is taken at once or waits one cycle for its
pacing, which keeps AR to the link within 12 cycles of ARVALID when the AR
channel, the NP queue and the link are otherwise idle. An AR longer than the
cycles since the previous AR waits for them while a read is owed, and that
wait is outside the latency budget.

An assertion checks that the AR fields stay stable while ARVALID waits, and
another that a waiting AR is only taken into an empty decode stage with the
fields it was copied with. ARs that wait enter the decode stage one every two
cycles, and an AR taken in its first cycle keeps the stage for three. The rule
can add a fixed number of cycles to every AR (``PACE_EXTRA`` in
``lrc_axi_out_read``, zero today), in which case the saturation point moves up
by the same amount.

The pacing keeps the answer bound of lrc_tag_tracker (its Timeouts section).
That argument follows a read k back through the reads that the answer planner
serves back to back up to it, from the last cycle in which the planner had
nothing to plan, and needs each of them to have been accepted at least its own
length in cycles after the AR before it. The 256-cycle case gives exactly
that, because no AR is longer than 256 beats. The case with no read owed does
not, and the bound holds for another reason. When an AR is accepted with no
read owed, every older read has sent its last beat and the new read has no
ticket yet, so the planner has nothing to plan in that cycle. A run of reads
served back to back therefore never reaches back past such an AR, and inside a
run every read was accepted under the exact rule.

The same holds for the reads owed at any one time. They are the ARs accepted
since the last one that found no read owed, and each of the later ones was
accepted under the exact rule. In a timeout storm they turn ready in AR order,
each at least the previous read's beat count later, and counted from the first
of them the beats owed grow by at most one per cycle. The older reads are
answered and compete for nothing.

The read pipeline has four registered stages:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - stage
     - work
   * - request register or waiting copy
     - window compare, the burst rules, and the burst shape from the AR's own
       fields: beat mask, the mask of the region a piece may not leave, wrap
       base and end, and the end of the first walk
   * - match register
     - translation, ECAM decode and route, and the first piece from the shape
   * - read command and piece register
     - issue: the tag, ``take_ready``, the ticket channel and the room of the
       TLP queue select among registered values, and the next piece is worked
       out
   * - TLP queue
     - two entries with a registered room flag, ``np_valid`` toward the NP
       arbiter

Each piece is one tag and one TLP inside one 128-byte-aligned block:

- INCR: a piece ends at the block boundary or at the end of the burst.
- WRAP: a piece also ends at the wrap boundary, and the walk restarts at the
  wrap base, so a wrap inside one block gives two pieces.
- FIXED: every beat is a piece.

The last byte of a piece is the lower of address | mask and the last byte of
the walk. The mask is the 128-byte block, the wrap region when that is
smaller, or the beat for FIXED. The decode refuses WRAP lengths that are not
powers of two, so the smaller region is always a mask. Beat count, DW length,
byte count and byte enables are worked out for both candidate ends beside the
compare, which only selects between them. While the piece in the register
waits for its tag and the output, the next piece is worked out from its next
address, and the register moves on at the issue, so pieces of one burst still
leave one per cycle.

Narrow beats are covered by their own bytes only. The ticket leaves before the
first piece, so the answer side holds the request while no tag is free. It
leaves in the cycle of the first piece when a tag is free, and the next AR's
ticket waits for the last piece of the previous one. lrc_tag_tracker relies on
both: it counts every piece for the latest ticket, and it starts an answer in
the release cycle only when the ticket's first piece is known when the ticket
is loaded. With no other traffic the first MRd beat is offered four cycles
after ARVALID, which is three cycles after the handshake when the AR waited
for its pacing.

An accepted AR has no ticket until every piece of the AR ahead of it is taken,
and its deadline runs from the handshake. When no tag is free, its ticket
comes when the AR ahead times out and sends its rest as phantom pieces. In
timeout storms on the unit testbench such a ticket reached lrc_tag_tracker
between 23 cycles before and 7 cycles after the AR's deadline. A second AR
held without a ticket would be late by the phantom pieces of the first, so the
decode stage of AR holds one request, not two as for AW. The cost is one AR
every two cycles at most, which only reads of one beat reach.

When ``drain`` rises, or lrc_tag_tracker raises ``read_abandon`` because the
current read expired before all its pieces got tags, the rest of the burst is
sent as phantom pieces. They carry the beat count to the answer side and make no
TLP. A read whose ticket has not left when ``drain`` rises is answered SLVERR
without pieces.

Write path
----------

AW goes through the decode stage (``lrc_axi_out_decode``). Its request
register has two entries, so ``aw_ready`` comes from flops. At most two AWs
wait in the request and match registers. The window compare runs on the head
of the request register, and translation and route are computed from the match
register. The AW then waits as the active command until its W data has
arrived.

Each AW gets a ticket entry at its handshake, in a queue of four
(``lrc_axi_out_ticket``). The drain takes W beats in AW order, so a write is
answered only after the beats still owed to earlier AWs. The ticket's beat
count is therefore the write's own beats plus the beats owed ahead of it at
the handshake, and lrc_tag_tracker budgets two cycles of drain for each. A
counter keeps the beats owed (added at each AW, less one at each W beat
taken).

The host may offer W data as late as it likes, so a write's deadline must not
run while the host holds its data back. The entry keeps the write's deadline
and its time stamp, which starts as the handshake cycle. For every cycle in
which the write still has W beats to take and WVALID is low, the stamp and
the deadline both move one cycle later.

The emitter sends one MWr per run at one TLP beat per cycle, so a 64-byte
beat with sparse strobes takes up to 16 cycles. Each entry therefore has two
flags. ``w_open`` is cleared by the write's last W beat and gates the WVALID
pause. ``open`` is cleared by the write's done event and gates the emitter
pause, which is raised in every cycle in which no W beat is taken and the run
on ``p_tlp`` is split (``emit_busy``). A run is split when a later DW of its
end beat has strobes, or when the run before it was split that way
(``split_open``, set at each run search). A split run that is the last of its
beat and is refused by ``p_ready`` drops ``emit_busy``, so every beat is
charged one TLP's wait and a write held by withheld posted credits still
expires. The waits of the other split runs are paused even when ``p_ready``
is low, because the unit cannot tell a slow link from withheld credits. Both
inputs are registered first, because WVALID and ``p_ready`` come straight
from the ports, so the move comes a cycle late and the AW cycle itself
counts. A cycle in which the host offers a beat that the unit refuses while
no split run is on ``p_tlp`` is counted, so a write held by a full park still
expires.

The ticket leaves for lrc_tag_tracker in the cycle after its done event is
queued, and from then on the deadline runs in plain cycles there. The stamp
carries the pauses, so the tracker's deadline is the same one. The done event
waits on the port for its ticket, which adds one cycle to every B.

A write whose data the unit still holds when its deadline is three cycles
away is sent then, together with every ticket ahead of it, because its done
event cannot come and only the tracker can report it. The three cycles are
the tracker's path from a ticket to its expiry flag, so such a write is
reported in the same cycle as one whose ticket was already there. A pause in
those last three cycles is not counted. The local deadline is worked out with
the budget of lrc_tag_write, from the timeout in ``settings``, so the two
agree.

lrc_tag_write takes a done event only while a ticket waits for it. The done
queue feeds the ticket release, and the tickets of writes queued there are
never held back, so the two cannot wait for each other.

AW is held while 64 or more beats are owed, so a ticket counts at most 319
beats. Each counted beat moves the deadline two cycles earlier while the
write is charged about one cycle to take it (the other cycles of a split
beat are paused), so a healthy queue of writes stays clear of its deadlines
only when the timeout is about 3 x 319 - 24 = 933 cycles or more, plus the
write pipeline and the time W is held off. The hold costs no throughput,
because the next AW is decoded long before 63 beats are taken.

W beats of a memory write are collected in a fill buffer of four beats and
handed to the emitter, so one chunk is collected while the previous one is
sent. A beat that arrives while a complete chunk still waits in the fill
buffer is written into the fill buffer when the emitter takes the chunk in
that cycle, and into a spare beat register otherwise. The spare beat moves
into the fill buffer with the next hand-over. A memory beat is refused only
while the spare beat is full, so ``w_ready`` is decoded from registers.

- A chunk of a full-width INCR burst ends at the aligned boundary of
  Max_Payload_Size or 256 bytes, whichever is smaller, or at WLAST. A TLP
  therefore never crosses MPS, 256 bytes or 4 KB.
- Every beat of a narrow, WRAP or FIXED burst is a chunk of its own. A WRAP
  beat whose last byte is the last byte of the wrap region is followed by the
  region base, also when the region ends at a 4 KB page end.
- The emitter cuts a chunk into runs. A run starts at an enabled DW. If that DW
  is enabled up to byte 3 it extends over fully enabled DWs and may end with
  one DW enabled from byte 0; otherwise the run is that one DW. Each run is one
  MWr, so every multi-DW TLP has contiguous byte enables and DWs with no strobe
  are never written.

The emitter has two stages. When a chunk moves from the fill buffer, the end
of the run that would start at each DW is stored in a table beside the data,
and so is a flag per DW that a later DW of the same beat has strobes. The
flag at the run end marks the last run of a beat (``run_last``) for the
deadline pause.
The search stage picks the lowest DW not yet sent, reads its run end from the
table and loads the run into the send stage, which puts out one beat per
cycle. The send stage selects the 16 DWs of a beat when it loads the run and
at each P handshake, so ``p_tlp`` and ``p_valid`` leave from flops or a gate
after them. DWs of the last beat past the end of the run are loaded as zero,
because the fill beats they would come from may not have been written for this
chunk and the payload FIFO of lrc_tx_tl needs known check bits for every line.
The next run is found while the last beat of the current one is
offered, so runs follow without a gap. A chunk is released with the last beat
of its last run, and the first run of the next chunk is loaded one cycle
later.

A chunk of one beat whose strobes form exactly one run (``emit_single``, from
the strobes of the fill buffer at the hand-over) is released in the cycle in
which its run is found instead. The send stage keeps the page and address
type of its own run, and when a released chunk was the last of its write
(``run_owes``) it queues the done event at the run's P handshake. Narrow
beats with full strobes, and full WRAP or FIXED beats, therefore pass at one
per cycle, and each is charged one cycle against the AW deadline. Such a chunk
is held until its run has left, as other chunks are, when it ends a write and
the done queue has no room or the run ahead still owes a done event, so that
every done event finds room. A chunk that sends nothing waits until a
released chunk's run has left, so done events stay in order.

We cap posted payload at 256 bytes even when MPS is larger. The fill buffer then
needs four beats, and 256-byte TLPs already carry the posted throughput target.

The done event for a posted write is queued with the P handshake of its last
TLP, and lrc_tag_tracker turns it into an early B. The done queue has two
entries and a registered room flag, so ``write_done_valid`` leaves from flops
and one cycle after that handshake. The response of a done event is fixed when
it is queued, but lrc_tag_tracker answers SLVERR for every B that it loads in
a drain. A write whose strobes are all zero makes no TLP and is done at
once. Misses, dropped ECAM writes and refused
accesses consume their W beats and are done with DECERR, OKAY or SLVERR. In drain
the emitter withdraws ``p_valid`` (the only case where it drops without a
handshake), drops the run in the send stage, takes and discards W, and reports
SLVERR.

I/O and configuration writes are parked with their one DW in a FIFO of
``CFG.np_write_park`` entries and are done (``parked``) at once, so posted
writes behind them go on. The park head takes a tag from the non-posted pool and
leaves on the NP interface. The head takes its tag only while the park's TLP
register is empty, so no path runs from ``np_ready`` to the take, and parked
writes leave at most one every two cycles. Its B follows its completion, and
only later writes of the same ID wait for it.

The park head leaves without a tag and without a TLP in two cases: in drain,
and when lrc_tag_tracker raises ``park_expire`` because the head reached its
write deadline with no tag. Both take the park head with ``wr_take_discard``
set, and lrc_tag_tracker answers the write with SLVERR. A head that has its tag
but still waits for ``np_ready`` is already in the TLP register and is not
affected.

NP arbiter and re-issue
-----------------------

The NP interface takes, in priority order, a CRS re-issue, the park head, then
the read path. A TLP on offer stays selected until ``np_ready``.
lrc_tag_tracker records one tag take per cycle, so a read piece does not take
a tag in a cycle in which the park head takes one, and an assertion checks
this. The read pieces and the park take their tags from registered room flags,
so ``np_ready`` and ``p_ready`` reach only flops. The only paths from an input
port to an output port are the tag handshakes, from the tag offers,
``rd_take_ready``, ``read_ticket_ready`` and ``park_expire`` to the takes, and
``syn/constraint.sdc`` splits those nets on the assumption that lrc_tag_tracker
drives the inputs from flops and a compare at most.

Every I/O and
configuration TLP is stored by its tag in an eight-entry store when it is
accepted, and a re-issue sends the stored TLP again with the same tag.

Local configuration access
--------------------------

A local read stalls the read path until lrc_cfg answers and then sends a ticket
that carries the DW. A local write waits for ``cfg_ready`` only. The read path
has priority at lrc_cfg. Because lrc_cfg answers every access one cycle after
it takes it, the read waiting for its answer never sees the answer to a write.

Verification
------------

The unit is verified together with lrc_tag_tracker, see that unit's
Verification section. ``test_latency`` checks the budget from the AR
handshake to the first NP beat offered. ``test_ar_pacing`` checks that an AR
offered after 256 idle cycles is taken in its first cycle, that an AR offered
sooner waits at most one cycle when the decode stage is free, and that in a
stream of ARs of 1 to 64 beats each is taken at least its own length in cycles
after the previous one.

``cocotb_outbound_ar`` holds the tests of the ready rule. ``test_ar_ready_rule``
compares ``ar_ready`` in every cycle with a model of the three cases and the
decode stage's own ready, with R held so that beats stay owed, with R released,
and in a stream of mixed lengths. It also checks that an AR of 256 beats
offered soon after an answered read is taken at once, that an AR of 64 beats
offered a few cycles after the previous one waits exactly until 64 cycles have
passed, and that ``ar_ready`` rises in the cycle after the last RLAST.
``test_ar_to_np_from_arvalid`` counts from the first cycle of ARVALID to the
first NP beat offered, after idle time, with nothing owed, and with reads to a
slow device in flight on other IDs, and checks at most four cycles, the
handshake cycle of each case and the acceptance stamp of each ticket. ``test_queued_write_deadline``
stalls a write of 1 to 16 beats behind withheld posted credits with one or two
writes of up to 256 beats accepted right behind it, and checks that every B is
SLVERR within the timeout plus 64. ``test_queued_writes_healthy`` queues
writes of up to 256 beats back to back with posted credits free at a timeout
of 1,500 and checks that ``write_stalled`` never rises.

``cocotb_outbound_illegal`` holds the tests of the burst rules. The unit
testbench model refuses the same shapes, so the expected answers come from it.
``test_fixed_read_past_tags`` sends a FIXED read of 256 beats of 64 bytes to a
live device at a timeout of 3,000 and checks SLVERR without an MRd.
``test_bursts_outside_axi4`` sends FIXED bursts of 17 beats, INCR bursts across
a 4 KB boundary and WRAP bursts of 1, 3 and 12 beats, read and written, and
checks SLVERR without a TLP. FIXED bursts of 16 beats, INCR bursts that end at
the last byte of a page and a WRAP of 16 beats must still reach the device, and
FIXED bursts of 256 beats to a hole must get DECERR.
``test_reserved_unaligned_wide`` sends bursts of type 3, WRAP bursts from
addresses off their beat size and bursts of 128-byte beats (INCR, FIXED and
WRAP, up to 256 beats), read and written, and checks SLVERR without a TLP. WRAP
bursts of 4-, 16- and 64-byte beats from aligned addresses must still reach the
device, and a burst of type 3 and size 7 to a hole must get DECERR. In every
test a read on the same ID after each burst must return its data.

``cocotb_outbound_narrow`` sends single INCR writes of 16-, 32- and 64-byte
beats, 4 KB and shorter, aligned and unaligned, with and without strobe gaps,
at MPS 128 and 256 bytes. Every MWr is compared field by field (format,
length, address, byte enables, requester ID and enabled payload bytes) with
TLPs the test derives from the chunk and run rules above, and every payload
DW past the length of an MWr must be zero. ``test_narrow_beat_tail`` adds
short writes of 64-byte beats at any offset, runs late in a full chunk whose
last beat would wrap to the chunk start, and random writes of 1 to 299 bytes
with and without DW gaps.

``cocotb_outbound_write`` holds the tests of the write answer rules:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - checks
   * - ``test_wrap_page_end``
     - WRAP writes of 2 to 16 beats of 4 to 64 bytes whose region ends at a
       page end, entered at every beat past the base. The MWr addresses must
       follow the AXI wrap rule, and the MRd of the same WRAP read must cover
       the region from the start address.
   * - ``test_late_w_data``
     - at a timeout of 1,024, a write whose W beat comes 3,000 cycles after
       AW and a 16-beat write that stops for 3,000 cycles after four beats,
       with a write accepted behind it. All get OKAY, with no
       ``write_stalled`` and no timeout report. Then a write of 1 or 16 beats
       with W 700 or 500 cycles late and posted credits withheld must be
       reported between its paused deadline and four cycles after it
   * - ``test_drain_b_held``
     - six writes with BREADY low, all MWr handed over or two handed over and
       four held, then the drain. Only the B on the channel keeps OKAY, and
       the other five are SLVERR
