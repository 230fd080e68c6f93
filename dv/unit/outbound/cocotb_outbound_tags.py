from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from unit.outbound.cocotb_outbound_replay import captured, ring_reclaimed
from unit.outbound.outbound_env import OKAY, SLVERR, Tb

MEM32 = 0x4000_0000


async def count_bypass(tb, hits):
    release = tb.dut.u_tag_tracker.u_table.u_release
    while True:
        await RisingEdge(tb.dut.clk)
        if int(release.bypass_valid.value):
            hits.append(tb.cycle)


@cocotb.test(timeout_time=60, timeout_unit="us")
async def test_split_pieces_back_to_back(dut):
    """Both pieces of split tags released in consecutive cycles, clean and with EP on the first piece."""
    tb = Tb(dut, seed=211, bad_rate=0.0, duplicate_rate=0.0, split_rate=1.0)
    await tb.start()
    hits = []
    cocotb.start_soon(count_bypass(tb, hits))

    # clean pairs at several offsets of the first 64 bytes, three 32-byte beats each
    for n, offset in enumerate(range(0x08, 0x40, 0x0C)):
        tb.capture = []
        tb.read(MEM32 + 0x7000 + 0x100 * n + offset, 3, n % 4, 5)
        first, second = await captured(tb, 2)
        tb.check(second["lower"] == 0x40, "device did not split at 64 bytes")
        tb.forced.append([dict(first, expect=True), dict(second, expect=True)])
        await tb.drain_all()
    reads = len(tb.r_log)
    tb.check(all(r["resp"] == OKAY for r in tb.r_log), "a clean split read was not OKAY")
    tb.check(len(hits) >= reads, f"{len(hits)} same-tag bypasses for {reads} split reads")

    # EP on the first piece: the status read back for the second comes through the bypass
    before = len(hits)
    tb.capture = []
    tb.read(MEM32 + 0x7800 + 0x20, 2, 5, 5)
    first, second = await captured(tb, 2)
    tb.expected_r[5][0]["beats"] = deque([(None, SLVERR), (None, SLVERR)])
    tb.forced.append([dict(first, poisoned=True, expect=True), dict(second, expect=True)])
    await tb.drain_all()
    tb.check(len(hits) > before, "the poisoned pair did not use the bypass")
    tb.check(tb.r_log[-1]["resp"] == SLVERR, "a read with a poisoned first piece was not SLVERR")
    tb.check(getattr(tb, "unexpected_logged", 0) == 0, "a piece was reported as unexpected")
    await tb.cycles(20)
    ring_reclaimed(tb)
    tb.finish()
