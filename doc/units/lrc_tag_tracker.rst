lrc_tag_tracker
===============

lrc_tag_tracker owns the 256 outbound tags and drives AXI R and B. It hands free
tags to lrc_axi_out, reserves completion ring space for each read, checks
the completions that lrc_rx_tl looks up, records where released completions
landed in the completion ring, and answers every ticket from lrc_axi_out. R
and B follow AXI order per ID. Completion timeouts,
quarantine of timed-out tags and the drain are handled here.

Source files are listed in ``rtl/outbound/outbound.f``:

- ``lrc_tag_tracker.sv``: time base, deadline offset, AXI response and status.
- ``lrc_tag_ahead.sv``: release lookahead, the queued completions matched to the releases.
- ``lrc_tag_table.sv``: tag flags, takes, quarantine, ring reservation.
- ``lrc_tag_table_decide.sv``: release cycle decision.
- ``lrc_tag_table_finish.sv``: tags that end in a cycle (answers, timeouts, cancels).
- ``lrc_tag_table_query.sv``: tag state read for the answer engines, with its bypass.
- ``lrc_tag_table_free.sv``: free read tag collection.
- ``lrc_tag_table_lookup.sv``: completion lookups.
- ``lrc_tag_table_release.sv``: second release stage, progress, CRS retries, error report.
- ``lrc_tag_table_records.sv``: arrival records and free pointer.
- ``lrc_tag_order.sv``: read ticket slots, tag lists, oldest-ready pick, direct load.
- ``lrc_tag_order_fit.sv``: load rule against the oldest ticket not yet loaded.
- ``lrc_tag_order_fields.sv``: ticket fields read with the pick.
- ``lrc_tag_order_first.sv``: first-beat ring lines of each slot.
- ``lrc_tag_order_expiry.sv``: expiry reports and the tag walk of the read slots.
- ``lrc_tag_order_reads.sv``: registered reads of one slot's pieces for the walk and the planner.
- ``lrc_tag_read.sv``: read answer engine, joins the slots, the planner and the output, reads the planner's slot and registers its timeouts.
- ``lrc_tag_read_plan.sv``: beat planner, tag decisions, ring reads, direct load from a release.
- ``lrc_tag_read_out.sv``: flight queue, beat assembly, bad ring lines, R output and beat credits.
- ``lrc_tag_write.sv``: write ticket slots, early and completion B, write deadlines, park deadline.
- ``lrc_id_order.sv``: free slots, per-ID lists, deadlines and age rows, shared by the read and write slots.

Ports
-----

The ports shared with lrc_axi_out are listed in its own table.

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
     - ``requester_id``, ``ten_bit_tag_enable``, ``cpl_timeout_cycles`` (at most 7FFF_FFFFh, a zero is taken as 26,650,000, 50 ms), ``crs_retry_count`` (zero sends no re-issue), ``crs_visible`` (CRS Software Visibility Enable)
   * - ``drain``
     - in
     - ``drain`` answers everything with SLVERR; ``link_reset`` returns tags, quarantine and ring accounting to reset values. Both are registered at the input and act one cycle later
   * - ``s_axi_req``, ``s_axi_resp``
     - in/out
     - reads BREADY and RREADY, drives B and R; the other response fields are zero
   * - ``np_sent_valid``, ``np_sent_tag``
     - in
     - an NP TLP left lrc_tx_tl
   * - ``np_cancel_valid``, ``np_cancel_tag``
     - in
     - an expired NP TLP was dropped in lrc_tx_tl
   * - ``tag_expired``
     - out
     - one bit per tag: timed out while not yet sent, lrc_tx_tl must cancel it
   * - ``cpl_lookup``, ``cpl_match``
     - in/out
     - up to three lookups per cycle, each answered one cycle later
   * - ``cpl_ahead``
     - in
     - up to two completions a cycle as lrc_rx_tl queues them, in queue order, registered at once
   * - ``cpl_release_valid``, ``cpl_release_ready``, ``cpl_release``
     - in/out
     - committed completions in arrival order; ready is low after a CRS until the re-issue is taken
   * - ``cpl_ring_read``, ``cpl_ring_data``
     - out/in
     - two adjacent completion ring lines per read, never refused, data two cycles after the read
   * - ``cpl_ring_free_ptr``
     - out
     - every DW before it has been read or dropped
   * - ``outbound_answered``
     - out
     - no request is inside either unit and every response was accepted
   * - ``quarantine_count``
     - out
     - tags held after a timeout until their completion arrives (9 bits)
   * - ``err``
     - out
     - ``ERR_CPL_TIMEOUT`` once per timed-out request, ``ERR_UNEXPECTED_CPL`` with the header of a dropped release or of a release for a timed-out tag, two cycles after the release
   * - ``now``
     - out
     - free-running cycle count for the acceptance stamps in lrc_axi_out

Tags and ring space
-------------------

Tags 0 to 247 serve memory reads. Tags 248 to 255 (``CFG.np_write_tags``) serve
I/O and configuration requests, reads and writes, so a configuration write never
waits for a read tag. The wire tag is the tag number, with Tag[9:8] = 01b when
``ten_bit_tag_enable`` is set. Lookups then require that prefix, and without it
they require Tag[9:8] = 00b.

Freed read tags are collected from a free bitmap into a FIFO in two registered
steps (first a group of 16, then a bit), one per cycle, and the FIFO head is the
next read tag. At reset and after ``link_reset`` every read tag enters the FIFO
this way, so the first read tag is offered about four cycles after reset and
all of them after about 250 cycles. The next non-posted tag is picked from the
eight-bit bitmap in one step. The take ports from lrc_axi_out arrive late in
the cycle, so the per-tag flags of a take are enabled from the two registered
heads (the FIFO head and the next non-posted tag), and the take only gates
them.

We reserve ring space and completion records per read, not per tag. When the
first piece of an AR takes a read tag, the read reserves 32 DWs and two
records for every piece it can have. Later pieces of the same AR are offered
on a free tag alone. A read that waits for room therefore holds no tag and no
record. Every record that the free pointer waits on belongs to a read that has
taken all its pieces, and that read completes or times out without help from
the reads behind it.

lrc_axi_out counts the pieces of an AR when it loads the AR and presents the
count (``read_pieces``) with ``first_piece`` and ``last_piece`` in the take
information, all from registers. The count is one per 128-byte block of an
INCR burst, one per beat of a FIXED burst, and one more than the blocks of
the wrap region for a WRAP burst. A wrap that starts on a block boundary has one
piece less than that. lrc_axi_out also gives the count that the piece on
offer in the next cycle must reserve (``rd_next_pieces``). It is zero unless
that piece is the first of its read, and it follows the take of the cycle.

.. list-table::
   :header-rows: 1

   * - Count
     - Size
     - First piece offered while room holds
     - Reserved per read piece
     - Reserved per non-posted tag
   * - Ring DWs
     - 8,192
     - 32 per piece, room starts at 8,128
     - its length
     - 1 (reads only)
   * - Records
     - 1,024 (4 per tag)
     - 2 per piece, room starts at 1,008
     - 2
     - 1

The room left is kept as a register for each count and updated in the cycle
of the take. The offer's compare is made one cycle ahead, between
``rd_next_pieces`` and the rooms after the take and release of the cycle, and
registered, so ``rd_tag_valid`` is an AND of flops. Only a take that ends its
read can be followed by a first piece, and such a take holds no pieces
afterwards, so the room for the compare is worked out without the piece
count. Each update already contains every earlier take, so reads never go
past the room. Non-posted requests take their tag without the check.
At most ``np_write_tags`` of them are outstanding, so the margin of 64 DWs
requires ``np_write_tags`` to be 64 or fewer, and the record margin is twice
``np_write_tags``. The room registers are signed because these unchecked
reservations can take them below zero. A copy that does not fit is counted as
it is released, also without the check.

Reservations come back as follows:

- A piece that is taken turns 32 held DWs into its own length and gives the
  rest back at once. Its two held records become the records of its tag.
- The last piece gives back whatever the count held beyond the pieces taken.
  Phantom pieces of an abandoned or drained read give back their share and
  reserve nothing.
- Reserved DWs return as the free pointer passes their records. DWs that
  never arrive and records that a tag did not use return when the tag
  completes, or at the cancel of a tag that was never sent. A tag that ends in
  any other way is complete by then, so the answer and timeout paths read no
  lengths.

The configuration must let a lone 4 KB read (32 pieces) through, so the ring
must hold at least 1,024 + 64 = 1,088 DWs, and ``4 * num_tags`` less twice
``np_write_tags`` must be at least 64 records. The second follows from the
rule of 32 read tags. It is asserted that neither count exceeds its size,
that the rooms agree with the counts, that the registered compare is the
compare of the piece on offer, that a first piece leaves only with room for
its read, that no read takes more pieces than it counted, and that both counts are zero once the tracker has been idle for four
cycles.

Completion records are kept in arrival order, one per completion with data,
holding its length, its tag and the life bit of that tag (the bit flips at
every take). The free pointer moves over the oldest record once its data is no
longer wanted: the record was dropped as it came, or its tag has been freed,
quarantined or taken again since. Ring space therefore returns in arrival
order. A held oldest record keeps every later record, while their tags are
freed and taken again behind it, so the number of records is bounded by the
record reservation and not by the tags. A tag that is taken twice while its
old record waits behind an older one shows the same life bit again, and that
record is then held until the new life ends. This delays the free pointer but
never frees data early.

Completion checks
-----------------

lrc_rx_tl looks up every completion when its header is complete, before the
data link verdict is known. The lookup reads the request fields of its tag
from its own register file copy and samples the tag flags in the same cycle.
The answer is formed from both registers in the next cycle, so
``cpl_match`` keeps its one-cycle timing. A completion that is later rolled
back is replayed by the device and looked up again. A lookup therefore changes no state, and
the answer depends only on the tag state that releases have built. Lookups in
one cycle or in nearby cycles on the same tag get the same answer, whatever the
verdict of the earlier one.

A lookup is expected when the tag is allocated, sent and not complete, Tag[9:8]
has the prefix of the tag mode, the requester ID is ``settings.requester_id``,
and:

- the status is not SC (it ends the tag), or
- I/O and configuration: lower address 0, length 1 for reads and 0 for
  writes, and byte count 4 for reads (a write's byte count is not checked,
  because some completers leave it zero), or
- first piece of a memory read, while no piece of the tag has been released:
  lower address and byte count equal those of the tag, and either the length
  covers the whole tag or the tag crosses the 64-byte boundary of its block and
  the length ends exactly there, or
- second piece of a memory read that crosses that boundary: lower address 40h,
  the remaining byte count and length.

Completions of a quarantined tag are expected in the same way. A second copy of
a piece can pass lookup while the first is not yet released, so a release is
checked again against the progress of the tag. It fits when the tag is
allocated, sent and not complete, and a memory read SC piece has the first lower
address before any release and 40h after one. A release that does not fit is
dropped: its ring space is marked consumed at once, ``ERR_UNEXPECTED_CPL`` is
raised with its header, and the tag is not changed. Completions that are not
expected are dropped and reported by lrc_rx_tl, so the tracker reports nothing
at lookup. ``cpl_match.last`` tells that the completion would end the tag.

Release lookahead
-----------------

lrc_rx_tl reports every completion it queues for lrc_order (``cpl_ahead``), and
lrc_order releases them in the same order, two cycles after the report at the
earliest. The tracker keeps the reports in a list of 16 entries behind a
register that takes the port as it is, because the port arrives late in the
cycle. Each entry holds the tag, the ring position, the lower address, the
length, the status and whether the completion has data. The list head is resolved into registers one cycle before its release,
and the entry behind it in every cycle the head is held, so that the next one
is ready when the head leaves. Resolving reads the tag flags and the read slot
by the tag of the entry, so no 256-entry selection is indexed from a port.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - cycle
     - step
   * - t
     - lrc_rx_tl queues the completion and reports it; the report is registered
   * - t + 1
     - the report is the list head (or the entry behind the held head). The
       table works out whether it ends its tag, the read slots give its slot,
       whether the tag still counts for it, and the ring lines of the slot's
       first beat. The release of this cycle is added to the result where it
       touches the same tag or slot. All of it is registered
   * - t + 2 or later
     - release. It meets the resolved head when tag and ring position match.
       The table decides the release with the registered tag number, and a
       direct load is taken from the registered slot (see Pipeline and
       latency)

A held head is dropped from the direct load (not from the list) when its tag
is taken, passed by the planner or timed out by the walk, when its slot is
taken by a new ticket, or when a release that did not meet the head touches
its tag or slot. The read then turns ready and goes through the pick.

A release that does not meet the resolved head goes to a late register and is
handled in the next cycle, with its tag taken from that register, and so does
every release behind it until a cycle without one. Releases keep their rate
of one per cycle on this path. A late release that matches the list head
takes it off the list, which brings the list back in line with the queue.
There is no direct load on the late path. A late CRS holds
``cpl_release_ready`` low for a cycle, so that its re-issue is held before the
next release is taken.

Releases take the late path only in these cases, and an assertion checks that
no other release does:

- the list was full and reports were dropped, for the dropped completions,
- after a drain or a link reset, which empties the list, for completions
  still released (lrc_order releases none in a drain, the unit testbench does).

Releases and CRS
----------------

A release records the ring position of the first payload DW, less the DW offset
of the completion inside its block, so the read engine finds every DW of a tag
with one add. Positions are DW indexes inside the configured ring (13 bits for
the 32 KB ring, 11 bits for the 8 KB ring of ``LRC_FORMAL_CONFIG``), so every
sum wraps at the ring size and a line number never carries bits above the
ring's own lines. The release of data must follow the previous one in the ring
(this is asserted). A CRS completion of a configuration request whose tag has
been retried fewer than ``crs_retry_count`` times is not recorded. The tag goes
back to not sent and lrc_axi_out sends the stored request again with the same
tag. After the last retry the CRS ends the tag like UR. Whether a retry is
left is worked out at the take and after each retry, from
``crs_retry_count`` as it is then, so a new count reaches a waiting request
at its next retry.

A configuration read whose bytes include both Vendor ID bytes (register 0,
byte enables 0 and 1) is marked at its take. With ``crs_visible`` set, such a
read is not re-issued. Its CRS ends the tag, and the read returns 0001h in the
Vendor ID and all-ones in the other bytes, with OKAY. The enable is sampled at
the take and after each retry, together with the retry count, so a read
re-issued while the enable was clear takes the visible answer from its next
CRS on. Every other configuration request keeps the re-issue.

Order lists
-----------

Read and write tickets keep their order in one instance each of
``lrc_id_order``. A ticket takes a slot from a free queue, which every slot
enters once after reset (one per cycle, from the second cycle) and again when
its ticket leaves. Per slot it holds:

- the AXI ID and the deadline. The deadline is the acceptance time plus a
  budget that the caller gives with the ticket. It is added in the cycle after
  acceptance, so each stage holds one 32-bit add, and the slot cannot expire
  before its deadline is written,
- the link to the next ticket of the same ID, and a waiting flag while an older
  ticket of that ID is live. A new ticket finds the tail of its ID by comparing
  its ID with every live tail, and at most one matches. A tail that leaves in
  the cycle the new ticket arrives no longer holds it back. The matched tail
  is also given to the caller as the new ticket's predecessor,
- an age row, with one bit for every slot that was live when it was accepted.

The oldest of a set of candidates is the one with no other candidate in its
age row. The module finds it combinationally for each candidate set of its
user, which registers around it. It also gives the successor of the slot that
leaves, so the write side can offer it in the next cycle.

Storage
-------

We keep in flops only one-bit tag state (the flags that are looked at for
many tags in one cycle, and the few that the release cycle needs) and the
lower address, which the release cycle checks. Every other multi-bit field
is read by tag number from register files (``lrc_regfile``) with a
registered read.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - storage
     - kind
     - contents
   * - tag flags
     - flops, one bit per tag
     - allocated, sent, complete, released, split, quarantined, expired, to be freed, life bit, crosses the 64-byte boundary
   * - lower address
     - flops, 7 bits per tag
     - checked against a first piece and used for its ring base in the release cycle
   * - non-posted tag flags
     - flops, one bit per non-posted tag
     - write, may be re-issued after CRS, re-issued before, Vendor ID read, CRS answered with the Vendor ID value
   * - request fields
     - four register files, 256 by 45 bits (two ``fakeregfile_128x64`` each)
     - kind, configuration flag, lower address, byte count, length and the piece shapes worked out at the take. Three copies serve the lookups and one the read engine
   * - release length
     - register file, 256 by 6 bits (flops behind the wrapper)
     - length, read by the release
   * - cancel length
     - register file, 256 by 6 bits (flops behind the wrapper)
     - length, read by a cancel
   * - progress
     - register file, 256 by 9 bits (flops behind the wrapper)
     - arrived DWs and status, read and written back by the release
   * - read status
     - register file, 256 by 3 bits (flops behind the wrapper)
     - status, written with the progress and read by the read engine
   * - CRS retries
     - register file, 8 by 8 bits (flops behind the wrapper)
     - retries of each non-posted tag
   * - ring bases
     - two register files, 256 by 13 bits at the 32 KB ring (flops behind the wrapper)
     - ring position of the first and of the second piece
   * - completion records
     - register file, 1,024 by 16 bits (eight ``fakeregfile_128x64``)
     - tag, life bit, length and drop mark, read at the head one cycle ahead

A release is handled in two stages. In the release cycle the table decides
from the flags and the lower address whether the completion fits, ends the
tag or is re-issued, so ``complete_valid`` and the ring base leave in that
cycle. The flags are read by the tag number from the release lookahead
register and then compared with the header. No length is needed, because a
memory read is whole or cut once at the 64-byte boundary and the lookup
checked the lengths. A first piece ends
the tag unless its length stops at the boundary, and a second piece always
ends it. Kind comes from the tag number (read tags serve memory reads only)
and the write flag of the non-posted tags.

In the next cycle the length, the progress and the retry count of the tag
arrive from the register files. The arrived DWs and the status are
updated and written back, the DWs that will never arrive are returned, the
arrival record is written and an unexpected completion is reported. A
release of the same tag in the cycle of the write-back reads the old row, so
the new one reaches it through a bypass register. Before the first release
of a tag its progress is taken as zero and SC, so nothing is written at the
take.

A completion of a one-tag read that waits in the planner passes the tracker
as follows.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - cycle
     - step
   * - T
     - release, flags decide, tag completes, ring base written, planner loaded
   * - T + 1
     - second stage: progress read back and written, record written; planner
       plans the first beat and reads its ring lines
   * - T + 3
     - ring lines return
   * - T + 4
     - R register, RVALID

The read engine names the tag it will need in the next cycle (``r_query_tag``)
and gets every field registered. Changes to that tag in the same cycle come
through bypass registers, because a register file returns the old row when a
row is read and written together. The status of a tag released in the query
cycle is taken from the second stage. Once the first beat of a tag is planned,
the engine holds the ring lines of both halves of the tag in registers, so a
later beat of the tag reads the ring by a choice between them.

Whether the current piece moves on is decided too late in the cycle to choose
the index. The engine therefore names the next piece's tag as soon as the
answer for the current one is in hand. A piece that then waits (for its
completion, for R credits or for the walk) is named again until it moves.

The engine chooses the tag it names from registers only. It names the first
tag of the offered ticket whenever a load is likely: the planner is idle, it
holds a waiting ticket while the pick is ready, or it is on a last beat whose
tag is decided or whose answer is at hand. Otherwise it names its own current
or next tag. An answer is used only for the tag it was asked for, so a wrong
guess costs a cycle.

The write engine needs the status of non-posted tags only. It keeps one bit
per non-posted tag, set from the completing release.

Read answers
------------

Each read ticket takes one of 64 slots and keeps it until its last beat is
planned. Besides its order list entry, the slot holds in flops:

- whether the answer comes from tags,
- the pieces taken for it, real and phantom, and the first tag. The tags of
  one ticket are chained through a next-tag entry per tag, written when the
  next piece is taken. Pieces arrive in AR order, and all pieces of a ticket
  are taken before the next ticket, so they always belong to the latest one,
- the number of its tags not yet complete, counted down by the table when a
  release completes one of them.

The rest of the ticket (beats, size, burst, address, answer kind and local
data, 61 bits) is needed only for the offered slot. It is kept in a register
file of 64 by 61 bits, written at acceptance and read with the slot that the
pick register is about to load, so the fields arrive together with the pick. A
ticket written to that slot in the cycle of the read, or while the pick is
held, is taken from a bypass register instead. A second copy of the register
file is read by the resolved lookahead slot in every cycle, so a direct load
finds its fields there and the release that confirms it only selects them.
The acceptance time is not stored, because the deadline already contains it.

A ticket is ready when every piece is taken and its tags are complete, when
it has expired, when ``drain`` is set, or when it needs no tags. Every slot
compares its deadline with the time base each cycle.

Read pick
^^^^^^^^^

A ticket is eligible when it is ready, fits the load rule (see Load rule), is
not in the planner, and either no older ticket of its ID is left or the ticket
ahead of it in its ID is eligible or is a ready request in the planner. The
planner is offered the oldest eligible ticket. With none eligible it is
offered the oldest ticket outside it, counting the successor of its own
request, and holds it until it is ready (see
below).

The pick runs in three registered steps over the 64 slots. The first registers
the candidates: the ready and fitting first-of-ID slots outside the planner,
the successor of a ready planner request, and every waiting slot whose
predecessor was a ready candidate in the cycle before. A chain of ready tickets
of one ID thus enters the candidates one link per cycle behind its head, before
the head is loaded. The order list links forward only, so each slot keeps its
predecessor here. ``lrc_id_order`` gives it with the new ticket (``in_linked``,
``in_previous``), from the same tail compare that links the list.

The second and third steps hold the runner-up (``ready_first``, one-hot) and
the pick (``pick_slot``). They are the first and second of the ready candidates
as seen one cycle earlier, also while the pick waits for a busy planner. From
registers only, ``lrc_id_order`` finds the oldest slot of three sets: the new
candidates without the pick and the runner-up (B), B with the runner-up (C), and
B with the ready pick (E). A registered flag (``swap``) is set when the
runner-up is older than the pick.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - planner
     - next pick
     - next runner-up
     - next ``swap``
   * - takes the offer, or the pick is not a ready one
     - runner-up
     - B
     - B older than the runner-up
   * - holds the ready offer, ``swap`` set
     - runner-up
     - E
     - B older than the runner-up
   * - holds the ready offer, ``swap`` clear
     - kept
     - C
     - B older than the runner-up and the pick

The planner's decision arrives late in the cycle, so it only selects among
these precomputed values in the last multiplexer, and the pick and the ticket
fields read gain no logic level after it.

A ticket that has been eligible since cycle e is never passed by a load in
cycle e + 3 or later. It is a candidate from e + 1, the runner-up or pick is it
or an older ticket from e + 2, and the pick is from e + 3. Only loads in its
first three cycles of eligibility can pass it.

The pick is a few cycles old when used, so the slot is checked again before it
is loaded. The offer also carries the slot's expiry and its first piece when
that is taken, so the planner decides the first beat in the cycle after the
load, and expired one-beat reads leave one per cycle. When the planner gives up
a waiting ticket for the ready pick, the pick is held for one more cycle and
then dropped as busy. A pick whose predecessor is the planner's request is held
and offered in the cycle that request retires, and the planner loads it without
a gap.

Load rule
^^^^^^^^^

R bursts are not interleaved, so a read that starts on R holds it for all of
its beats. A ticket is therefore loaded only if its last beat leaves before
the expiry of every older ticket that is not yet loaded. Deadlines follow AR
order under the AR pacing (see Timeouts), so this is one compare against the
deadline of the oldest ticket not yet loaded. The planner's own ticket counts
as not loaded while it waits, neither ready nor started.

``lrc_tag_order_fit`` takes that ticket from the head pick register
(``head_first``), registers its deadline less ``now`` (the gap), and in the
next cycle compares the beats of every slot plus 8 with the gap. The margin
of 8 covers the two cycles by which the compare is late and the cycles from
the load to the last beat on R. A gap of 1,024 cycles or more fits any burst.
A slot that does not fit is not a ready candidate, is not offered as ready and
is not taken by a direct load. Two slots are exempt: the oldest ticket itself,
and an expired ticket, because every older ticket has expired before it and
wins the pick.

The head pick register is two cycles behind the planner, and the gap and the
compare add two more, so a ticket stays the reference of the compare for up
to four cycles after it is loaded. This can only hold reads back, because the
next reference is younger and expires later under the AR pacing. Near the
expiry of a ticket just loaded, a short younger ticket can then still fit while
longer older ones do not. A ticket is therefore counted as fitting the load
rule (see Read pick) against the oldest ticket that was not loaded four
cycles before.

When every ready ticket is held back, the pick offers the oldest ticket, and
the planner holds it. The held ticket starts in the cycle after it turns
ready, by its completion or by its expiry, ahead of the registered pick and of
a direct load. R therefore idles only while a read to a slow or dead device
is about to expire, and only for bursts that would end past that expiry. A
short read next to an older dead one is loaded at once.

Planner
^^^^^^^

The planner loads the ticket offered by the pick, and with none ready it holds
the oldest ticket outside it. A held ticket that has not planned a beat gives
way as soon as another ticket is ready, or to a direct load (see Pipeline and
latency). The planner serves one ticket
one beat per cycle, walks the beat addresses with the AXI rules and moves to
the next tag at the same points where lrc_axi_out cut the pieces. The tag of
the next piece is the look tag, read from the chain one piece ahead, or the
link of the current tag when no look tag is held yet. At the first beat of
each tag it decides:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - tag state
     - beats
   * - complete with SC and no EP, request neither failed nor lost
     - data from the completion ring, OKAY
   * - complete, and the request failed or lost, or ``drain`` is set
     - all-ones, SLVERR, the tag is freed
   * - complete, with EP set in any of its completions
     - all-ones, SLVERR
   * - complete with CRS, configuration read of both Vendor ID bytes, ``crs_visible`` set at its last take or retry
     - 0001h in the Vendor ID, all-ones in the other bytes, OKAY
   * - complete with UR, or CRS after the retries, configuration request
     - all-ones, OKAY
   * - complete with another status
     - all-ones, SLVERR
   * - not complete, and the request expired, failed or ``drain`` is set
     - all-ones, SLVERR, the tag times out
   * - timed out by the expiry walk
     - all-ones, SLVERR, the table is not touched
   * - phantom piece
     - all-ones, SLVERR
   * - not complete otherwise
     - wait

A request is lost when a piece was not yet taken or a tag not yet complete in
the first cycle after its deadline (see Timeouts). It keeps that mark until its slot is taken
again, so a tag that completed before the deadline cannot start its burst
with OKAY beats when the read is answered after the deadline.

``lrc_tag_table`` records a completion with EP as status CA, so no poisoned
byte reaches R, and a parked write whose completion has EP set is answered
SLVERR as well.

A tag stops counting for its ticket at its first beat, because a timeout can
free it there and lrc_axi_out can take it again before the planner passes it.

A data beat needs the ring lines that hold the tag's DWs for that 64-byte half,
one line or two. It enters the flight queue with its first line read, and the
beat is rotated into place when its lines return. Four beats at most are planned
and not yet accepted on R. Tickets without tags (DECERR, SLVERR, all-ones, local
configuration data) give their beats directly. Bursts longer than one tag are
stitched in order. R never interleaves IDs, because beats leave in plan order
and a ticket is planned to its last beat before the next one is loaded.

A ring line with an uncorrectable error turns its beat and every later beat
of the same burst into SLVERR with all-ones data. Beats already in the flight
queue are changed as they leave it, up to RLAST. If the burst is still being
planned, the planner also marks it failed, as after a timeout, so the rest of
it reads no ring lines.

Write answers
-------------

Each write ticket takes one of 32 slots and keeps it until its B is loaded.
Besides its order list entry, the slot holds:

- the done event, with its response and whether the write is parked,
- for a parked write, its tag, or a discard mark when it left the park without
  one (in drain or at its deadline).

Done events arrive in AW order, so the slot numbers wait for them in a queue.
Parked writes take their tags in AW order among themselves, but a write can
take its tag before or after its done event, so parked slots and taken tags
wait in two queues and are paired in order. A non-posted tag can also complete
before it is paired, so completion is kept in one flag per non-posted tag, set
by the release that completes the tag and cleared when the tag is taken.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - write
     - ready when
     - B
   * - posted, dropped or refused
     - its done event has arrived
     - the response of the done event, SLVERR in a drain
   * - parked, discarded in drain or at its deadline
     - done and paired
     - SLVERR
   * - parked
     - its tag is complete
     - OKAY for SC, SLVERR for any other status or in a drain, the tag is freed
   * - parked, not complete
     - expired or ``drain`` set, with its tag paired
     - SLVERR, the tag times out

Every B loaded into the B register while ``drain`` is set is SLVERR, whatever
the done event said, because the drain may have discarded the posted write in
lrc_tx_tl after its done event. A B already in the register keeps its
response. With the drain registered at the input, that is every B loaded from
the second cycle of the drain on.

A ticket arrives only once the write's W data is in (or three cycles before its
deadline, see Timeouts), so a done event can come first when every slot is
taken. A done event is taken only while a slot waits for one, so it waits for
its ticket.

The pick runs in two registered steps over the 32 slots: the candidates (live,
first of their ID, ready), then the one candidate with no older candidate in
its age row. The answered slot is masked out of both steps, and its successor
of the same ID joins the second step at once when it is ready, so one ID can
get a B every cycle. The picked slot is checked again before its B is loaded.
A parked write that waits for its completion holds back only the later writes
of its own ID.

Timeouts
--------

Every ticket carries its acceptance cycle. A read expires at

  acceptance + timeout - 8 - beats

so that an uncontended read has sent its last beat by the time the timeout
is due. The 8 cycles cover the pick and the planner, and one cycle is taken
per R beat. The 64 cycles after it are left to the reads queued ahead. An
expired read is ready, and ready reads are served oldest first. AR acceptance
is paced, so each request's last beat leaves within the timeout plus 64
cycles of its acceptance while RREADY and BREADY stay high.

Deadlines are compared with ``now`` by the sign of their 32-bit difference:
the slot expiry in ``lrc_id_order``, the planner's own expiry check and the
gap of the load rule. The timeout is at most 7FFF_FFFFh cycles, so a read
deadline lies at most 2^31 - 10 cycles after its acceptance. Assertions check
that every read budget stays below 2^31 and that an expired slot, an expired
planner request and a negative gap stay so until they leave.

In a timeout storm every read is answered at its expiry, and its slot turns
ready one cycle after the deadline, at acceptance + T - 7 - beats. An AR of L
beats is accepted no sooner than L cycles after the one before it, so a read
turns ready at least as many cycles after the read accepted before it as that
read has beats. Deadlines therefore follow AR order, each expired read is
eligible before every younger one, and by the pick bound no younger expired
read is loaded ahead of it.

Reads that turn ready through their completions are held to the load rule
(see Load rule). A younger read loaded while an older one is not loaded ends
its last beat before the older one expires, so no younger read holds R past
the expiry of an older read.

Take a read k with deadline d(k) = acceptance(k) + T - 8 - beats(k), and let
t0 be the last cycle before its last beat in which the planner plans no beat,
or the last beat of a younger read if that is later. Only reads older than k,
and k, are planned after t0. Let m be the oldest of them. Its deadline is
later than t0 - 4: had it expired earlier, it would have been ready, exempt
from the load rule and loaded by t0, and a younger read planned up to t0 ends
before d(m) by the load rule. So m was accepted after t0 - T + 4 + beats(m).
By the AR pacing the beats from m to k add up to at most acceptance(k) -
acceptance(m) + beats(m). One beat is planned per cycle, so the last beat of
k leaves by

  acceptance(k) + T - 4 + g

where g counts the cycles after t0 in which no beat is planned (pick, load and
the waits for the walk) and the cycles from the last plan
to R. The bound of T + 64 holds while g stays below 68. Every beat is one ring
access of two lines, whatever the alignment of its data, so no beat adds to g.
A piece of one beat (every beat of a FIXED burst, for example) is followed by
the next piece in the next cycle, so pieces add nothing to g either.
A held read that turns ready is started in the next cycle, ahead of the pick
and of a direct load, and a ready read waits at most three cycles for the
pick. With no queue ahead a read's last beat leaves T - 2 to T cycles after
its AR, and ``test_pick_rule_storm`` (``make test``) measured a worst answer
of 2,998 cycles at a timeout of 3,000.

The timeout itself is decided where the deadlines are kept, not when the
planner reaches the read. A read slot that answers from tags and still has a
piece not taken or a tag not complete in its first expired cycle is marked
lost, and the mark is kept in a flag per slot. Every cycle the lost slots not
yet reported are collected, and the lowest of them is reported
(``ERR_CPL_TIMEOUT``) from a register, one per cycle. A lost read is answered
SLVERR on every beat, also when its last tag completes before its turn to be
reported. A read whose tags are all complete by its deadline is answered with
its data and is not reported. In cycles after the deadline cycle d:

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - step
     - cycle
   * - slot expired flag (lrc_id_order register)
     - d + 1
   * - ``read_abandon`` for a read that lrc_axi_out is still cutting
     - d + 1
   * - ``ERR_CPL_TIMEOUT`` at the tracker output, k-th of reads due together
     - d + 1 + k
   * - first tag on the table's timeout port
     - d + 3
   * - ``quarantine_count`` raised for a sent tag
     - d + 4

Since d is 8 + beats cycles before the timeout is due, the report and the
quarantine reach lrc_err before the timeout is due, whatever answers are queued
ahead and whatever RREADY does.

The tags of a reported read are timed out by a walk along its piece chain, one
piece per cycle, starting in the cycle the slot is first due. Reads wait for
the walk in slot order, so the tags of a read start n cycles later when n
pieces are walked ahead of it. Every piece belongs either to the walk or to the
planner. The walk takes every real piece that the planner has not yet decided
(it skips pieces before the planner's current one, and the current one once it
has its first beat), and the planner treats a piece the walk has passed, or
takes in the same cycle, as timed out. It then answers SLVERR with all-ones
and sends nothing to the table, because the walked tag may already be free and
taken again. A walk that finds itself behind the planner jumps to the
planner's own piece and takes its tags from the planner (current and next
tag), because a tag the planner has passed may be free and taken again by
another read, which rewrites its link. For the same reason the planner waits
while the walk sits on the planner's undecided piece. The walk and the planner
each have their own timeout port into the table (see Table ports of the walk
and the planner below). A tag that the planner times out itself (in drain,
after a bad ring line, or on its own expiry check before the walk reaches it)
follows the decision table above.

A read can expire while lrc_axi_out is still cutting it, when it holds
complete tags and waits for more. We raise ``read_abandon`` from the expired
flag of the latest slot in d + 1, and lrc_axi_out takes every later piece of
the read as a phantom. The walk and the planner free the read's complete tags
from d + 3 on, so none of them can come back as a real piece of the same read.
A piece taken in d + 1 can still be real, and no request leaves for a piece
taken after that. The walk waits at the first piece not yet taken until the
phantoms are in.

Table ports of the walk and the planner
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every per-tag or per-slot read of the walk takes its index from a register
and delivers into a register, and so does every timeout that reaches the
table. The walk keeps, beside its slot, piece and tag, registered copies of
the slot's taken and real piece counts, its all-taken flag and the owned bit
of the walked tag. They are read in the cycle before with the index that the
walk will hold next, and a change made in that cycle (a take into the slot, a
pass by the planner, the walk's own timeout of a tag) is applied to them on
the way in. The walk therefore decides from registers alone whether it times
out its tag, and the planner sees that decision through a few gates.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - cycle
     - step
   * - c - 1
     - next slot, piece and tag chosen. The slot counts and the owned bit are
       read by them, with the take, the pass and the walk timeout of this
       cycle applied, and registered
   * - c
     - the walk times out its tag (``walk_act``) from registers. The planner
       treats its piece as walked when the walk is past it or takes it now
   * - c + 1
     - the tag is on the walk's timeout port. The table frees it when it is
       complete, quarantines it when it was sent and expires it otherwise
   * - c + 2
     - ``quarantine_count`` and ``tag_expired`` show it

The planner reads its own slot in the same way. The slot's piece counts, its
all-taken flag and its first tag are registered by the slot the planner holds
next (the offer when it loads one, the resolved slot on a direct load, or its
own), with the take of the cycle applied. Only the slot's ready flag is still
read directly, because a release or an expiry can change it in any cycle.

The planner's own timeouts (its expiry check, a drain, a bad ring line) go to
the table through a register of their own, one cycle after the decision. The
two timeout ports are never given the same tag, because a piece belongs to
either the walk or the planner. A release that reaches the table in the
decision cycle is taken as an ordinary completion and the timeout in the next
cycle then frees the tag, while the planner has already answered SLVERR. A
release in the cycle the timeout reaches the table is dropped and reported as
late, as before. Either way exactly one answer leaves. The planner no longer
waits for a shared port.

The ends that follow the AXI ready inputs (data consumed on R, the B of a
parked write and the timeout of its tag) also reach the table through
registers, so RREADY and BREADY never reach the per-tag finish logic. In the
table every finish slot is decided without the release of the same cycle. A
release that completes a timed-out tag then only turns that tag's quarantine
or expiry into a free, and it selects between two quarantine counts worked
out ahead, one with and one without it.

The lookahead gains no cycle. A completion can be reported two cycles before
its release, so its head is still resolved in one cycle. The tag's first-tag
mark is kept per tag, set when the tag is taken as the first real piece of
its slot, so the resolve reads it beside the tag's slot instead of after it.

No stage is added on the path from a release to RVALID, and the walk's first
tag still reaches its timeout port in d + 3. Only the planner's own timeouts
reach the table a cycle later than the decision.

A write ticket counts its own beats and the W beats still owed to earlier
writes at its AW handshake. It expires at the earlier of

  stamp + timeout, and
  stamp + timeout + 64 - 24 - 16 - 2 x beats,

that is, at the timeout unless the drain of its W beats would not fit after
it. The margin of 24 covers the acceptance and answer pipelines twice. The
stamp is the AW handshake plus every cycle before the last W handshake in
which the host offered no W beat. lrc_axi_out keeps the ticket until the last
W beat is taken and moves the stamp on in those cycles, so a host that is
late with its W data never reaches a deadline. A write whose data lrc_axi_out
still holds is sent three cycles before its deadline, so that it expires here
on time.

A write that expires before its W data could leave is answered by the drain,
so its deadline leaves room for containment and for the W beats the drain must
still take. The budget from the deadline to B is:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - step
     - cycles
   * - expiry flag and report (``write_stalled``), and the done event through
       the fill buffer, emitter, pick and B register
     - 24
   * - containment in lrc_err
     - 16
   * - drain of the remaining W beats
     - 2 per beat

``test_write_deadline_budget`` (timeout 1,500) measured ``write_stalled`` one
cycle after the deadline and, with the drain raised 16 cycles later, B after a
further 6 cycles for one beat, 17 for 16 full beats, 77 for 64 full beats and
317 for 256 narrow beats, so the drain takes about 1.25 cycles per beat.

The longest burst the bridge accepts is 256 beats (for example 16-byte beats
over 4 KB), so such a write expires 488 cycles before the timeout. A 4 KB
write of full beats expires 104 cycles before the timeout, and a write of up
to 12 beats at the timeout. A one-beat read expires 9 cycles before the
timeout and a 256-beat read 264 cycles before it.

Writes accepted behind a stalled burst have their own deadlines, and each
counts the beats of the stalled burst that the drain must take first.

An expired write is reported before it is answered. One expired slot is
reported per cycle, lowest slot number first, and it can be answered from the
next cycle on. A write report waits while a read report is raised in the same
cycle, so no report is lost.

When a tag times out:

- complete: its data is dropped and the tag is freed,
- sent: the tag is quarantined until its completion has fully arrived. Arrived
  data is dropped, and the late data is dropped as it is released with no
  answer. Every late release raises ``ERR_UNEXPECTED_CPL`` with its header, and
  the release that completes the tag ends the quarantine,
- not sent: ``tag_expired`` is set, and the tag is freed by ``np_cancel``. A tag
  that is sent in the cycle it times out, or after it expired, is quarantined
  instead, because lrc_tx_tl can no longer cancel it.

A timeout and a release of the same tag that reach the table in one cycle
are taken together, so the release sees the timeout and exactly one answer
leaves. The release loses and is reported like a late one. A release one
cycle earlier, in the cycle the timeout was decided, completes the tag, and
the timeout then frees it without a report. A quarantined tag is never
freed by time alone. ``ERR_CPL_TIMEOUT`` is raised once per timed-out read
(at its expiry, as above) and once per write whose deadline passes
unanswered. lrc_err counts them for the timeout storm and can
compare ``quarantine_count`` against its own limit.

A write whose W data cannot leave (posted credits withheld) is reported at its
deadline and answered with SLVERR once ``drain`` is set. Because its done event
has not come, the report also raises ``write_stalled``, which triggers
containment in lrc_err. A write whose host holds its W data back does not
expire, because lrc_axi_out keeps its ticket and pauses its deadline.

A parked write that has no tag at its deadline (every non-posted tag is
quarantined, or the NP interface is held) has not reached the link. It is
reported, and ``park_expire`` sends it out of the park without a tag, so it is
answered SLVERR a few cycles later and is never sent. The request is raised
only for the oldest parked write that is done, has not been paired and has no
tag take in flight, so the park head is that write when the request arrives.
A parked write that already has its tag times out with its tag as above.

Drain and link reset
--------------------

With ``drain`` set, every waiting tag times out as above, new requests are
answered in order with SLVERR (or DECERR for misses) and make no TLP, and the
rest of a burst already half sent on R continues with SLVERR and all-ones.
``outbound_answered`` is high when both units hold no request and no response
waits on B or R. ``link_reset`` then frees every tag, clears quarantine, the
records, the reservation and the free pointer.

The tracker registers ``drain`` at its input, so a drain or a link reset
acts one cycle after lrc_err raises it, and no path runs from the port into
the unit. ``cpl_ring_free_ptr`` is driven as zero while the table applies the
link reset, because lrc_rx_tl restarts its ring a cycle earlier and reloads
its copy of the pointer in that cycle.

Pipeline and latency
--------------------

The release that completes the last open tag of a read loads that read
straight into the planner (a direct load), so its answer does not wait for the
slot to turn ready and pass the three-step pick. The first R beat of a read
always lies in the first piece of its first tag, because a piece is either the
whole tag or ends at the 64-byte boundary. Each slot therefore keeps the ring
line, the two-line flag and the shift of its first beat, taken from the
release of that piece, together with a mark when a piece of the first tag is
not SC or has EP. The first piece is recognized by its lower address, which
must equal the low seven bits of the ticket's address, so a stale copy of
another shape is never taken for it. When the completing release is the first
piece itself, the lines come from its own report.

Everything that depends on the tag is resolved a cycle ahead (see Release
lookahead). The release cycle reads only the flags of the resolved slot, by a
slot number from a register. A direct load is taken when:

- the resolved completion ends its tag, the tag counts for the slot, the
  report is SC and the first-beat lines are known and not marked,
- the slot is the oldest of its AXI ID, answers from tags, has all its pieces,
  has exactly one open tag and is neither expired nor reported,
- the planner is idle, or holds a ticket that has not started and is not
  ready,
- the slot fits the load rule, and no other slot is ready and fitting or in
  the ready pick, so oldest-ready order holds,
- a beat credit is free and ``drain`` is low,
- and the release meets the resolved head, the table completes the tag with it
  and the release has no EP. Only this last condition comes from the release
  port, and it reaches the planner's registers only.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - cycle
     - step
   * - r - 1
     - the completion resolved (tag, slot, first-beat lines) into registers
   * - r
     - release; planner loaded with the slot, its first tag decided as data;
       the slot's ticket fields read from their second copy (the offer is
       masked in r + 1)
   * - r + 1
     - ticket fields from the register file; first beat planned with its ring
       read from the slot's registered lines; first tag named to the table
   * - r + 2
     - the tag's ring fields arrive, second beat planned with its ring read
   * - r + 3
     - both lines of the first beat return
   * - r + 4
     - beat on R (RVALID)

A first beat reaches R in r + 4 whether its DWs lie in one ring line or in
two, because one ring read returns both lines, and ring writes never refuse
it. The first beat is read in the cycle it is planned, like every later one,
so the burst keeps one beat per cycle. Every other case (a ticket that is not
first of its ID, or meets another ready ticket, a busy planner, a full R
queue, or a release on the late path) waits for the slot to turn ready.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - path
     - budget
     - measured
   * - AR handshake to first MRd beat offered
     - 4 cycles
     - 4
   * - release of the last completion of a read to first RVALID, first beat on one ring line
     - 4 cycles
     - 4
   * - the same, first beat on two ring lines
     - 4 cycles
     - 4
   * - done event of a posted write to BVALID
     - none
     - 4

Figures are from ``test_latency`` and ``test_b_rate_one_id``, and the release
figures also from ``test_completion_to_r_one_line``, all in
``dv/unit/outbound`` (run by ``make test``). That test sweeps reads of 4, 32,
64, 128 and 256 bytes (one and two tags, split and whole completions) at five
offsets, moves the ring position with filler reads, and completes the younger
or the older of two reads on AXI IDs 0 and 1 first, with R idle.

Decisions and limits
--------------------

- R is ordered per ID, oldest ready first, so a slow read holds back only the
  later reads of its own ID. A read can be passed only by loads in its first
  three cycles of eligibility (see Read pick), and a ready read that would end
  past the expiry of an older read waits for that read (see Load rule).
- The load rule costs 64 by 10 flops for the beats of each slot, a 64 by 32
  AND-OR for the oldest deadline, one 32-bit subtraction and 64 compares of
  10 bits.
- The load rule counts a burst at one beat per cycle from its load. With
  RREADY low a younger burst can still be on R when an older read expires,
  which the answer bound leaves out like any RREADY stall. The rule also
  relies on deadlines following AR order among live reads, as the AR pacing
  gives them. A pacing that let a long AR in right behind a short live one
  would need the earliest deadline of all older tickets instead of the
  oldest ticket's.
- A completion timeout lowered while reads are outstanding gives later reads
  earlier deadlines than older ones. An expired read is exempt from the load
  rule, so on another ID it is answered at its own expiry. Behind an older
  read of its own ID it waits for that read, as AXI order requires, and its
  answer can then come later than its own timeout plus 64 cycles.
- The planner's expiry check and the gap of the load rule wrap for a read
  that is still unanswered about 2^31 cycles (4 s) after its deadline, which
  only a host that holds RREADY low that long can cause. The read then counts
  as not expired again there. The slot expiry of ``lrc_id_order`` holds once
  set, so the slot itself stays expired.
- The three oldest-of-set picks of the ready candidates cost two more 64 by 64
  AND and reduction blocks than a frozen pick would. The predecessor links cost
  64 by 6 flops and a 64 to 1 select per slot for the candidate bit of its
  predecessor. The ID compare at acceptance is the one of ``lrc_id_order``.
- A read timeout is reported at its expiry and its tags are walked one per
  cycle. Reads due in the same cycle report one per cycle and walk in slot
  order, so with many multi-tag reads due together the last tags are
  quarantined later than the first. Reads due together are limited by the AR
  pacing, and each is due 8 + beats cycles before its timeout.
- A read that expires with all its tags complete is answered with its data
  and is not reported. A read reported at expiry answers SLVERR on every beat,
  including the tags that completed before its deadline, which are freed as
  the planner passes them. A completion accepted between the report and
  the table's timeout of its tag (up to the cycle in which the walk or the
  planner decides that timeout) completes the tag, which the timeout then
  frees. Its data is dropped without an unexpected-completion report.
- B is ordered per ID, oldest ready first, like R. A parked configuration or
  I/O write holds back only the later writes of its own ID until its
  completion or timeout. Ready times closer together than the two-step pick
  can leave in either order.
- The answered write's successor link, decoded and compared against the age
  rows, is the longest path of the B pick.
- A write's deadline is paused by WVALID low and by the split TLPs of
  ``lrc_axi_out``, not by which write the host would offer next. A write accepted behind another whose data the
  host holds back is paused with it, and a write behind data that the unit
  refuses is not.
- The release lookahead keeps 16 reports. A backlog of more queued
  completions (lrc_order holding them behind posted writes while more arrive)
  drops the newer reports, and their releases take the late path, one cycle
  later and without a direct load.
- The piece behind one that waited with its table answer in hand, or behind
  a direct load whose first tag has one beat, waits one cycle for the table's
  registered answer.
- Up to 64 read tickets and 32 write tickets are outstanding. lrc_axi_out then
  holds further requests off.
- The read slots keep in flops only what is looked at for every slot each
  cycle. The largest of these arrays are the age rows (64 by 64 bits) and the
  deadlines (64 by 32 bits). The ticket fields register file (64 by 61 bits)
  fits the 4,096-bit flop limit, so ``lrc_regfile`` builds it from flops. Its
  second copy for the direct load costs about 20,000 cells.
- Every slot compares its own deadline each cycle (64 read and 32 write
  subtractions of 32 bits).

Verification
------------

The unit testbench in ``dv/unit/outbound`` drives lrc_axi_out and
lrc_tag_tracker together through ``tb_outbound.sv``. cocotbext-axi drives the
AXI port (AxiMaster in the first test, channel sources elsewhere for WRAP,
FIXED, strobes and RREADY control). Python stand-ins play lrc_tx_tl (P and NP
acceptance with backpressure, ``np_sent`` and ``np_cancel``), the device
(memory, I/O and configuration space, completions split at 64 bytes and
reordered, UR, CRS), the receive side (lookups, a DW-packed ring, releases,
ring reads two cycles after acceptance) and lrc_cfg. The receive stand-in
behaves like lrc_rx_tl. It looks a completion up at its header, then draws a
verdict (2% bad by default), and a bad verdict rolls back that completion and
every one looked up after it, which the device replays later. Good completions
that are expected are written to the ring, reported on ``cpl_ahead`` two at
most a cycle, and released in order two cycles after their report at the
earliest, and 1% of them are sent once more as duplicates that are dropped.
Unlike lrc_order, the stand-in goes on releasing in a drain, which exercises
the late path. The checks come from a
Python model of the rules above.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - covers
   * - ``test_mmio_master``
     - writes and reads of 1 to 300 bytes at many alignments, 3- and 4-DW headers, 4 KB crossing
   * - ``test_bursts``
     - INCR, WRAP, FIXED, narrow sizes, strobe gaps, misses, 32 IDs, P and NP backpressure, MPS 128
   * - ``test_bursts_mps256``
     - full-beat bursts up to 64 beats at MPS 256, sparse strobes, RREADY toggling
   * - ``test_ecam_and_io``
     - every ECAM route, local access, UR, CRS within and beyond the retry count, byte accesses, I/O
   * - ``test_tag_exhaustion``
     - 400 reads against 248 read tags, split completions in random order
   * - ``test_unexpected``
     - unknown tag, wrong requester ID, wrong byte count and lower address
   * - ``test_latency``
     - the latency table above
   * - ``test_timeout_storm``
     - dead device, mixed read lengths with RREADY high against timeout + 64, cancellation, quarantine, late completions during new reads
   * - ``test_nonposted_write_does_not_block``
     - read tags exhausted with RREADY low, then an ECAM write and MMIO writes get their B
   * - ``test_drain``
     - posted credits withheld, write deadlines, drain answers, ``outbound_answered``, link reset, traffic after it
   * - ``test_write_deadline``
     - no ``ERR_CPL_TIMEOUT`` for writes answered in time, exactly one for each posted write held past its deadline
   * - ``test_nonposted_write_deadline``
     - configuration and I/O writes to a dead device are answered SLVERR and reported once each
   * - ``test_deadline_reports_together``
     - reads and non-posted writes on 16 IDs expire within a few cycles of each other, one report each
   * - ``test_write_deadline_budget``
     - writes of 1, 16 and 64 full beats, 256 16-byte beats and 256 one-byte beats stalled by withheld posted credits, each with a one-beat write queued behind it. ``write_stalled`` comes within 4 cycles of the deadline above, the drain is raised 16 cycles later, and both B are SLVERR within the timeout plus 64
   * - ``test_parked_write_expires``
     - every non-posted tag quarantined, four parked configuration and I/O writes on two IDs answered SLVERR within the timeout plus 64 and reported once each, none of them sent, posted writes on other IDs not held back, and a configuration write OKAY once the late completions end the quarantine
   * - ``test_ten_bit_tags``
     - Tag[9:8] = 01b on the wire, an 8-bit tag is not matched
   * - ``test_replay_after_bad_verdict``
     - a completion looked up, rolled back, replayed and committed gives one correct answer
   * - ``test_split_first_bad``
     - both pieces of a split tag in one cycle with the first one bad, then replayed
   * - ``test_duplicate_piece_released``
     - second copies of both pieces released, two reports, one answer, ring space reclaimed, a copy after completion not expected
   * - ``test_late_completion_quarantined``
     - late pieces of a timed-out tag, one of them rolled back, end the quarantine without an answer, and each is reported as unexpected with its tag
   * - ``test_reset_in_traffic``
     - reset three times under traffic, every ready and valid low in reset, an access in the first cycle after it
   * - ``test_slow_id_does_not_block``
     - a read answered 800 cycles late on one ID, reads on three other IDs behind it, R order against a Python model of the ordering rule
   * - ``test_timeout_answers_back_to_back``
     - 48 one-beat reads on 32 IDs to a dead device, accepted as fast as AR allows with RREADY high. Every answer is SLVERR within the timeout plus 64, the oldest within the timeout, the answers spread over no more than the ARs plus 8 cycles, and one report each
   * - ``test_timeout_storm_many_ids``
     - dead reads on 8 IDs among live reads on 24 others, RREADY high, timeout + 64, live reads answered OKAY within half the timeout
   * - ``test_stalled_config_write_many_ids``
     - a configuration write answered 1,500 cycles late on one ID, 93 posted and missed writes on 31 other IDs get their B meanwhile, the stalled ID waits
   * - ``test_b_order_per_id``
     - 300 writes of every kind (posted, miss, wide, local, dropped ECAM, device configuration, I/O) on four IDs with BREADY toggling, responses in AW order per ID
   * - ``test_b_rate_one_id``
     - one-beat posted writes on one ID, B keeps pace with AW, and 32 B held back by BREADY leave in 32 cycles
   * - ``test_ring_ecc_fails_rest_of_burst``
     - an uncorrectable ring line in the first, a middle and the last beat of a burst, SLVERR and all-ones from that beat to RLAST, the next burst unaffected
   * - ``test_sent_in_timeout_cycle``
     - a read TLP sent in the cycle its tag times out, the tag quarantined and never marked expired, its late completion reported and the quarantine ended
   * - ``test_releases_held_past_lookahead``
     - releases held while 48 one-beat reads complete, so 32 reports are
       dropped and take the late path (counted at 32), every answer checked,
       then 48 spaced reads whose releases all meet the lookahead and none is late
   * - ``test_poisoned_completion``
     - EP on a whole tag and on the second piece of a split tag, every beat of the tag SLVERR with all-ones
   * - ``previous_with_tail_leaving``, ``previous_random`` (``lrc_id_order`` alone)
     - the predecessor given at acceptance, with the tail of the same ID leaving in that cycle, against a model of the per-ID lists
   * - ``test_copy_for_reused_tag``
     - an old copy of a piece released after its tag was freed and taken by a read of the same shape (expected failure)
   * - ``test_ring_behind_own_record``
     - seven 4 KB reads and a 2 KB read to a device that answers 2,000 cycles late hold all read tags but eight, and a 4 KB read on another ID takes those eight from a fast target, so its completions arrive first. The 4 KB read waits at its first piece until the late answers free room. Timeout 10,000, every read OKAY with data and no timeout report
   * - ``test_ring_behind_own_record_reduced`` (``LRC_FORMAL_CONFIG``)
     - reads answered 1,500 cycles late reserve so much of the ring that a 4 KB read on another ID cannot take all its pieces at once, with every count taken from the configuration. Timeout 8,000, every read OKAY with data. The test fails at once when the configuration cannot carry a 4 KB read
   * - ``test_records_behind_late_tag``
     - a 256-byte read whose second tag is answered 8,000 cycles late, then 1,200 one-beat 4-byte reads on another ID answered within 40 cycles, more than the 1,024 completion records. Every read OKAY with data and no assertion
   * - ``test_expiry_behind_queue_sent``
     - 40 completed reads wait behind RREADY low while eight reads to a dead device, sent, reach their deadlines. Each timeout is reported by its AR plus the timeout, and the k-th tag is quarantined by the k-th due time. Then every answer is checked and the late completions end the quarantine
   * - ``test_expiry_behind_queue_unsent``
     - the same with the eight reads held in the NP queue, so their tags are cancelled instead
   * - ``test_expiry_during_burst``
     - dead reads of up to 64 beats on four IDs among live ones on four others, RREADY low half the time, so reads expire while the planner is inside them. One report per read that times out, healthy reads still waiting for tags at their expiry among them, none after it was due, every answer as the timeout rule gives it, the quarantine empty at the end
   * - ``test_np_write_waits_for_release``
     - an I/O write whose completion is reported ahead but held back from its release for 400 cycles. No B before the release, exactly one release of the tag and one B after it
   * - ``test_expiry_tags_reused``
     - 4 KB reads whose upper half is answered after the timeout, among live reads of 1 to 64 beats, RREADY low half the time, so the tags run out and freed tags are taken again at once while reads expire with the planner inside them. Live reads get their data, one report per expiring read, the quarantine empty at the end, and the assertion that the walk only times out tags of the slot it walks holds
   * - ``test_two_tag_read_at_expiry``
     - a 256-byte read in two tags, one completed early and the other released in one of about 20 cycles around the read's expiry (AR plus the timeout less 8 and the beats), on its own and behind an older dead read on another ID that waits in the planner. Every burst OKAY with data when the last release is at least 2 cycles before the expiry, SLVERR with all-ones when it is more than 2 cycles after, never mixed, and one timeout report for each read answered SLVERR and none for the others
   * - ``test_completion_to_r_one_line``
     - the release-to-RVALID table above: 300 pairs of reads on IDs 0 and 1, at most 4 cycles whether the first beat is on one ring line or spans two
   * - ``test_timeout_storm_73``, ``test_timeout_storm_95``
     - the first half of ``test_timeout_storm`` on two more seeds, where an older read waiting behind its own ID was passed by a younger 64-beat read. Every answer SLVERR within the timeout (3,000) plus 64
   * - ``test_older_ready_while_pick_waits``
     - R held low while an 8-beat read is in the planner, a younger read turns ready first and an older one 300 cycles later. R order against the rule model (``expected_order``), three lengths of the older read
   * - ``test_older_behind_short_read``
     - the same with the older read behind a late read of 1, 2 or 4 beats on its own ID, and a younger read on another ID that turns ready after both
   * - ``test_pick_rule_mixed``
     - live and dead reads on eight IDs with RREADY low 30% of the time, timeout 2,000
   * - ``test_pick_rule_storm``
     - the traffic of ``test_timeout_storm_73``, every answer within the timeout plus 64
   * - ``test_fixed_storm_narrow``, ``_wide``, ``_one_id``, ``_spare_tags``, ``test_incr_storm_same_pieces``, ``test_incr_storm_crossing``
     - timeout 3,000 and dead reads issued back to back. Fifteen FIXED reads of 16 beats of 4 or 64 bytes on IDs 1 to 3 or on ID 1 alone, or fifteen 2 KB INCR reads of 16 pieces, each followed by a 4 KB read on ID 0. Also eight FIXED reads that leave read tags free, and 64 INCR reads of two full beats across a 128-byte boundary. Every read SLVERR with all-ones on every beat within the timeout plus 64 of its AR, or within the bound of an older read of its ID, one report each, and no tag quarantined after the late completions
   * - ``test_load_rule_long_younger``
     - timeout 3,000, an older one-beat read that completes shortly before its expiry, with a burst of 256, 64 or 128 beats and a one-beat read on two other IDs that turn ready about 100 cycles before that expiry. Every answer OKAY within the timeout plus 64, and the older read leaves before the 256-beat burst
   * - ``test_release_at_walk_timeout``
     - timeout 1,024, 4-tag reads to a device whose completions are held and then released one per cycle. A first read measures when the walk reaches its tags, and six more are shifted by one more cycle each against it. Releases land in the cycle the walk times out their tag and in the cycle that timeout reaches the table. Every read SLVERR with one report, and no tag allocated, counted or quarantined at the end
   * - ``test_release_at_planner_timeout``
     - nine drains, each over one 4-tag read whose completions are released while the planner times out its tags. The first measures when the planner starts, and the other eight are shifted by one more cycle each. Releases land in the planner's decision cycle and in the cycle its timeout reaches the table. Every read SLVERR, and no tag left before each link reset
   * - ``test_wrap_at_page_end``
     - WRAP reads of 2 to 16 beats and every size whose wrap region ends at the end of a 4 KB page, from several starts in the region, then the same shapes inside the page. Every beat OKAY with the data of its own address
   * - ``test_crs_visible_vendor_id``
     - with ``crs_visible`` set, 4-byte and 2-byte Vendor ID reads of Type 0 and Type 1 targets that answer CRS are sent once and return 0001h with all-ones, while reads of one Vendor ID byte, of bytes 2 and 3 and of other registers are re-issued ``crs_retry_count`` times and return all-ones. With the enable clear the Vendor ID read is re-issued as well
   * - ``test_timeout_ceiling``, ``test_timeout_default``
     - reads and writes at the 7FFF_FFFFh timeout ceiling, and at the default for a zero setting. Every read OKAY with data, no timeout report, no quarantine
   * - ``test_reduced_ring_lines`` (``LRC_FORMAL_CONFIG``)
     - sixteen reads one at a time, 4 KB reads of 32 pieces and unaligned one-beat reads in turn, four times around the 8 KB completion ring, then forty reads of up to four beats together. Every answer OKAY with data and every ring read line inside the ring
   * - ``test_take_during_walk``
     - ten 4 KB reads to a device that answers after three timeouts, so read tags and ring space run out and the last reads are walked while lrc_axi_out finishes them with phantom pieces, which are taken into the walked slot. Every read SLVERR with one report, and no tag left once the late completions end the quarantine
   * - ``test_partly_issued_read_expires``
     - older reads to a dead function hold all read tags but 24, and leave ring room for a 4 KB read answered at once behind them, which expires while it waits for tags. It is answered SLVERR with all-ones on every beat and reported once, no MRd leaves after the expiries, its tags are freed and not quarantined, and once the late completions end the quarantine, later reads return data
   * - ``test_read_longer_than_the_tags`` (default and ``LRC_FORMAL_CONFIG``)
     - an 832-byte read answered at once at a timeout of 2,000. SLVERR with one report when fewer than seven read tags exist, otherwise OKAY with data

The last three tests count each case in the middle of the cycle from the
tracker's internal signals and fail when a case was not reached. A pass by
the planner of the tag that the walk holds is not reached, because it needs a
walk that runs behind the planner.

In the four pick tests a monitor follows the read slots and flags every load
of a read while an older read has been eligible (see Read pick) for three
cycles or more. Age and ID come from the AR log of the testbench.

Every test that ends before the timeout can pass also checks that no
``ERR_CPL_TIMEOUT`` was raised. B order within an ID is checked through the
responses, so the ordering tests mix misses and refused writes into every ID.

``test_copy_for_reused_tag`` is marked as an expected failure. The old copy
matches the new request in tag, requester ID, lower address, byte count and
length, so it is released as the new request's data, and the real completion
is then dropped as unexpected. Nothing in the completion tells the two lives
of the tag apart.

The formal configuration is run by ``test_reduced_ring_lines``,
``test_ring_behind_own_record_reduced`` and ``test_read_longer_than_the_tags``.
Its ring leaves no room for a 4 KB read behind reads that hold all but a few
read tags, so a read cannot be partly issued there.
