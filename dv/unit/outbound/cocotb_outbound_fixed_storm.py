import cocotb
from cocotb.triggers import RisingEdge

from unit.outbound.outbound_env import ALL_ONES, SLVERR, Tb

MEM32 = 0x4000_0000
PCIE32 = 0x8000_0000  # where the first memory window lands on the link
DEAD = 0x10_0000  # offset of the range the device answers only after the timeout
TIMEOUT = 3000
BOUND = TIMEOUT + 64
LATE = TIMEOUT + 1500
READS = 15


async def watch(tb, beats):
    dut = tb.dut
    while True:
        await RisingEdge(dut.clk)
        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
            beats.append((tb.cycle, int(dut.s_axi_rid.value), int(dut.s_axi_rresp.value),
                          int(dut.s_axi_rdata.value)))


def limits(tb):
    """Latest answer cycle of each AR, its own bound or that of an older read of its ID when later."""
    latest = {}
    out = []
    for ar in tb.ar_log:
        limit = max(ar["cycle"] + BOUND, latest.get(ar["id"], 0))
        latest[ar["id"]] = limit
        out.append(limit)
    return out


async def storm(dut, beats, size, burst, idents, reads=READS, offset=0, long_read=True):
    """Dead reads issued back to back on idents in turn, then a dead 4 KB read on ID 0 when long_read.

    Every read must be answered SLVERR with all-ones on every beat by its limit
    and reported once, and the late completions must end the quarantine.
    """
    tb = Tb(dut, seed=131, timeout=TIMEOUT, cpl_latency=(2, 2), split_rate=0.0, bad_rate=0.0,
            duplicate_rate=0.0)
    await tb.start()
    seen = []
    cocotb.start_soon(watch(tb, seen))

    dead = MEM32 + DEAD
    tb.model.dead_ranges = [(dead, dead + 0x10_0000)]
    tb.slow_ranges = [(PCIE32 + DEAD, PCIE32 + DEAD + 0x10_0000, LATE)]
    for n in range(reads):
        tb.read(dead + 0x1000 * n + offset, beats, idents[n % len(idents)], size, burst=burst)
    if long_read:
        tb.read(dead + 0x1000 * reads, 64, 0, 6)
    await tb.drain_all(3 * TIMEOUT)

    # split the beats by ID, in AR order within each ID
    by_id = {}
    for cycle, ident, resp, data in seen:
        by_id.setdefault(ident, []).append((cycle, resp, data))
    late = []
    worst = 0
    for ar, limit in zip(tb.ar_log, limits(tb)):
        taken = by_id.get(ar["id"], [])[:ar["beats"]]
        by_id[ar["id"]] = by_id.get(ar["id"], [])[ar["beats"]:]
        tb.check(len(taken) == ar["beats"], f"AR at {ar['cycle']} got {len(taken)} of {ar['beats']} beats")
        if not taken:
            continue
        tb.check(all(resp == SLVERR and data == ALL_ONES for _, resp, data in taken),
                 f"AR at {ar['cycle']} ID {ar['id']} not SLVERR with all-ones on every beat")
        end = taken[-1][0]
        worst = max(worst, end - ar["cycle"])
        if end > limit:
            late.append(f"AR at {ar['cycle']} ID {ar['id']} answered {end - ar['cycle']} cycles after it, "
                        f"limit {limit - ar['cycle']}")
    expected = reads + int(long_read)
    dut._log.info("%d reads, worst answer %d cycles against %d, %d late", len(tb.ar_log), worst, BOUND,
                  len(late))
    tb.check(len(tb.ar_log) == expected, f"{len(tb.ar_log)} ARs accepted, expected {expected}")
    tb.check(tb.timeouts_seen == expected, f"{tb.timeouts_seen} timeout reports, expected {expected}")
    for message in late:
        tb.check(False, message)

    await tb.cycles(LATE)
    tb.check(int(dut.quarantine_count.value) == 0,
             f"{int(dut.quarantine_count.value)} tags quarantined after the late completions")
    tb.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_fixed_storm_narrow(dut):
    """FIXED reads of 16 four-byte beats on IDs 1 to 3, then a 4 KB read on ID 0."""
    await storm(dut, 16, 2, 0, (1, 2, 3))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_fixed_storm_wide(dut):
    """FIXED reads of 16 full beats on IDs 1 to 3, then a 4 KB read on ID 0."""
    await storm(dut, 16, 6, 0, (1, 2, 3))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_fixed_storm_one_id(dut):
    """FIXED reads of 16 four-byte beats on ID 1, then a 4 KB read on ID 0."""
    await storm(dut, 16, 2, 0, (1,))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_fixed_storm_spare_tags(dut):
    """Eight FIXED reads of 16 four-byte beats, which leave read tags free."""
    await storm(dut, 16, 2, 0, (1, 2, 3), reads=8, long_read=False)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_incr_storm_same_pieces(dut):
    """INCR reads of 2 KB, 16 pieces each, on IDs 1 to 3, then a 4 KB read on ID 0."""
    await storm(dut, 32, 6, 1, (1, 2, 3))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_incr_storm_crossing(dut):
    """64 INCR reads of two full beats across a 128-byte boundary, two one-beat pieces each."""
    await storm(dut, 2, 6, 1, (1, 2, 3), reads=64, offset=0x40, long_read=False)
