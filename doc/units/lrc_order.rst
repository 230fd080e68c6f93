lrc_order
=========

lrc_order is the inbound ordering engine. It numbers every posted TLP that
lrc_rx_tl commits, stamps every committed non-posted request and completion
with the posted TLP it must follow, and releases the heads of the three
receive queues toward lrc_axi_in, lrc_tag_tracker and lrc_cfg. Posted writes
never wait for a read or a completion, so a stalled AR, a stalled R or a full
read buffer never holds up posted traffic.

The queues themselves are in lrc_rx_tl. lrc_order holds the posted counters,
the requester ID table and one output register per port. The source is
``rtl/receive/lrc_order.sv``, with the shared types in
``rtl/receive/lrc_receive_pkg.sv``.

Numbers and stamps
------------------

Posted numbers are 12 bits and wrap. Three counters hold the number of the
last posted entry that arrived, that left (handed to lrc_axi_in or delivered to
lrc_cfg) and that retired. The first posted TLP after reset or ``link_reset``
gets number 1, so a stamp of 0 is met from the start.

lrc_rx_tl reports up to two committed TLPs a cycle on ``arrival``, in the
order their verdicts arrived. Each arrival sits in the slot of its event in
lrc_rx_tl, so slot 1 can be valid without slot 0, and slot 0 is the older one
when both are valid. The arrivals leave lrc_rx_tl late in the cycle, after its
ring room check, so this unit registers them before any logic
(``arrival_q``). Numbering, the table update and the stamps are all worked
out from that register in the next cycle, and the stamp of each slot goes back
on ``arrival_stamp`` in that cycle, when lrc_rx_tl stores it with the queue
entry.

- A posted arrival takes the next number and updates the requester ID table.
- A non-posted or completion arrival is stamped with the number of the last
  posted arrival before it, counting a posted arrival in slot 0 of the same
  cycle.
- With IDO, the stamp is instead the table entry of the same ID: the Requester
  ID of a request, the Completer ID of a completion. IDO applies to a TLP
  whose IDO attribute is set, while the enable of its kind is set
  (``settings.ido_request_enable`` for a request,
  ``settings.ido_completion_enable`` for a completion).
- A completion with RO gets no stamp (``stamped`` is zero).

The table has ``CFG.ido_entries`` entries (8), each an ID, a number and a met
flag. A posted arrival whose ID is in the table refreshes that entry,
otherwise it replaces the entries in turn, starting with entry 0 after reset.
A lookup miss falls back to the overall number. The met flag is set one cycle
after the entry's number retires, and a hit on a met entry returns the current
retired number, so every stamp lies between the retired and the arrived
number.

Stamps are formed from the registered arrivals, table, counters and IDO
enables, so the table update of the cycle is not on the stamp path. The
effect of a posted arrival in slot 0 on slot 1 (the next number, a refreshed
entry of the same ID, or the entry it replaces) is worked out beside the
lookup. Valid entries never share an ID (an assertion checks it), so the hit
entry is picked with an AND-OR instead of a priority chain. The IDO enables
are copied from ``settings`` into registers that load in every cycle, so an
enable written by software applies to arrivals from the next cycle on.

Because the posted counter counts an arrival one cycle late, the unit relies
on lrc_rx_tl to show a posted TLP at the posted head no earlier than two
cycles after its arrival (event register, then queue front), so that it is
counted before it can leave. An assertion checks that every pop finds an
arrived entry that has not left.

A completion is pushed into its queue in the cycle of its arrival and can be
at the head one cycle later, before its stamp is stored. lrc_rx_tl then raises
``cpl_head_late``, and this unit takes the stamp of the first completion among
the registered arrivals instead of ``cpl_head_stamp``. Non-posted requests are
queued one cycle after their arrival with the stamp already known.

A stamp is met when it is not in the window of numbers that arrived but have
not retired: ``stamp - retired`` is zero or larger than ``arrived - retired``.
The arrived number used here includes the posted arrivals of the registered
slots (``posted_arrived_next``), so that a completion stamped behind a posted
write of the same beat is held even though that write is counted only at the
clock edge.
A stamp so old that it aliases back into the window only delays its entry
until the window moves past it. It never releases an entry early.

Release rules
-------------

Every output is a register. A head is taken when its rule holds and the
output register is empty or being emptied in the same cycle, so each port
passes one entry a cycle and adds one cycle of latency.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - head
     - leaves when
   * - posted write
     - the write port is free. In strict mode lrc_axi_in holds each AW until the previous B.
   * - posted write marked as MSI (``msi`` set)
     - every earlier posted entry has retired
   * - dropped posted write (``no_write``)
     - the write port is free. lrc_axi_in retires it in turn without an AXI write.
   * - INTx message
     - every earlier posted entry has retired. It pulses ``intx_valid`` and retires in the same cycle.
   * - device read
     - its stamp is met
   * - completion for a CPU read
     - its stamp is met, or it has no stamp

lrc_rx_tl marks a write as MSI when it queues it, against the MSI window in
force at that moment (see lrc_rx_tl), and the flag passes unchanged to
lrc_axi_in. No window compare is made here, so the window is not on the path
from the posted head to its pop. Only a write that makes an AXI write can be
marked. An INTx entry with ``no_write`` set (a message that failed its ECRC
check) retires in its turn without a pulse on ``intx_valid``.

Relaxed ordering and IDO are not used among posted writes. Completions and
reads are released in queue order within their class, so a completion whose
stamp is not met holds later completions.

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
     - reads ``ido_request_enable`` and ``ido_completion_enable``
   * - ``drain``
     - in
     - ``drain`` clears the output registers and blocks every release, ``link_reset`` also zeroes the counters and the table
   * - ``write_valid``, ``write_ready``, ``write_request``
     - out/in
     - posted entries to lrc_axi_in, in arrival order
   * - ``write_retire``
     - in
     - one pulse per retired write entry, in order
   * - ``read_valid``, ``read_ready``, ``read_request``
     - out/in
     - device reads to lrc_axi_in
   * - ``cpl_release_valid``, ``cpl_release_ready``, ``cpl_release``
     - out/in
     - completions to lrc_tag_tracker
   * - ``intx_valid``, ``intx_code``
     - out
     - one-cycle pulse with the message code of an INTx message, to lrc_cfg
   * - ``arrival``
     - in
     - up to two committed TLPs a cycle from lrc_rx_tl (``arrival_t``), slot 0 older, registered here
   * - ``arrival_stamp``
     - out
     - stamp for each slot of the previous cycle's arrivals, from registers (``stamp_t``)
   * - ``posted_head_valid``, ``posted_head``, ``posted_head_pop``
     - in/in/out
     - posted queue head (``inbound_request_t``), removed when ``posted_head_pop`` is high. Each pop returns one posted header credit.
   * - ``np_head_valid``, ``np_head``, ``np_head_stamp``, ``np_head_pop``
     - in/in/in/out
     - non-posted queue head with its stamp
   * - ``cpl_head_valid``, ``cpl_head``, ``cpl_head_stamp``, ``cpl_head_pop``
     - in/in/in/out
     - completion queue head (``cpl_release_t``) with its stamp
   * - ``cpl_head_late``
     - in
     - the completion head was pushed in the previous cycle, and its stamp is the one on ``arrival_stamp``
   * - ``order_idle``
     - out
     - no output register holds an entry

A pop is made only for a valid head, and heads must hold their value while
valid and not popped.

Latency
-------

A head that is valid in cycle n and whose rule holds is on its output port in
cycle n+1. With lrc_rx_tl this gives four cycles from the beat that carries a
completion's verdict to ``cpl_release_valid``, within the receive budget of
lrc_rx_tl 3 and lrc_order 1. Stamping in the cycle after the arrival adds no
cycle, because the completion's stamp reaches the release through
``cpl_head_late`` in the cycle in which its head first shows. A retirement in cycle n can release a stamped
head in cycle n+1, on the port in cycle n+2.

Drain
-----

``drain`` is registered at the unit input, so the unit acts on a drain one
cycle after lrc_err raises it, like every other unit. While ``drain.drain`` is
high no head is popped and every output register is
cleared. lrc_rx_tl flushes its queues at the same time. ``link_reset`` zeroes
the three counters and clears the table, so numbering restarts at 1.

Assertions
----------

- A retirement never arrives when every handed-on entry has retired.
- The posted window (arrived minus retired) stays below 2048.
- Every stamp lies between the retired and the arrived number.
- A posted pop always finds an arrived entry that has not left.
- With ``cpl_head_late``, a completion is among the registered arrivals.
- A posted head marked as MSI is a memory write without ``no_write``.
- Output handshakes hold their value until accepted, and pops are made only of
  valid heads.

Verification
------------

The unit testbench is ``dv/unit/receive`` (``cocotb_order.py``), run with
``.venv/bin/python -m pytest -q dv/unit/receive -k order``. It plays lrc_rx_tl,
lrc_axi_in, lrc_tag_tracker and lrc_cfg against a Python model written from
the rules above (``order_model.py``) and checks every release against the
retirements seen so far. Like lrc_rx_tl, it shows posted and non-posted
entries at their heads two cycles after the arrival and completions one
cycle after it, with ``cpl_head_late`` and a random stale stamp, and it
sometimes sends a single arrival in slot 1. It marks MSI heads itself, as
lrc_rx_tl does. It covers:

- random mixes of every row of the table, with and without RO and IDO, under
  random backpressure and B delay;
- strict mode, with a write port that takes a write only after the previous B;
- a DMA write, Assert_INTx, a completion, a dropped write, a read, an MSI and
  Deassert_INTx, checking that each retires in its turn;
- each of the read and completion ports held off for a whole run while every
  posted write completes, and RO completions passing held writes;
- exact IDO stamps with ten requester IDs, including two table misses;
- a completion in slot 1 behind a write in slot 0 of the same cycle, at the
  head one cycle later with a stale stamp on ``cpl_head_stamp``, with and
  without IDO;
- drain and ``link_reset``.
