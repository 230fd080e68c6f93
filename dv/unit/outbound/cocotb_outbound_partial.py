import cocotb
from cocotb.triggers import RisingEdge

from unit.outbound.outbound_env import ALL_ONES, OKAY, SLVERR, Tb

MEM32 = 0x4000_0000
PCIE32 = 0x8000_0000  # where the first memory window lands on the link
TIMEOUT = 3000
LIVE_TAGS = 24  # tags left for the live read


def configuration(dut):
    """Read tags and completion ring DWs of the configuration the testbench was built with."""
    tags = len(dut.u_tag_tracker.u_read.u_order.owned)
    np_tags = len(dut.u_tag_tracker.u_table.np_write)
    ring_dw = 1 << len(dut.u_tag_tracker.r_base0)
    return tags - np_tags, ring_dw


async def watch(tb, events):
    dut = tb.dut
    while True:
        await RisingEdge(dut.clk)
        if int(dut.err_timeout.value):
            events["reports"].append(tb.cycle)
        if int(dut.np_valid.value) and int(dut.np_ready.value):
            events["requests"].append(tb.cycle)
        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
            events["beats"].append((int(dut.s_axi_rid.value), int(dut.s_axi_rresp.value),
                                    int(dut.s_axi_rdata.value)))


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_partly_issued_read_expires(dut):
    """A 4 KB read that holds complete tags and waits for more when it expires.

    Older reads to a dead function hold all read tags but a few, and their
    tags are quarantined at their expiry. The 4 KB read behind them is answered
    at once for the pieces it got. At its expiry it must be answered SLVERR
    with all-ones on every beat and reported once, its complete tags must be
    freed, and no request may leave for its remaining pieces. Once the late
    completions of the dead reads arrive, every tag is free and later reads
    return their data.
    """
    read_tags, ring_dw = configuration(dut)
    live_tags = LIVE_TAGS
    dut._log.info("%d read tags, %d ring DWs, %d tags left for the live read", read_tags, ring_dw, live_tags)
    tb = Tb(dut, seed=307, timeout=TIMEOUT, cpl_latency=(2, 2), split_rate=0.0, bad_rate=0.0,
            duplicate_rate=0.0, ring_dw=ring_dw)
    await tb.start()
    events = {"reports": [], "requests": [], "beats": []}
    cocotb.start_soon(watch(tb, events))

    # Dead reads on IDs 1 to 3 hold every read tag but live_tags. Each starts
    # 40h into its first block, so a read of 32 pieces reserves 1,008 ring DWs
    # and seven of them leave the room that the live read reserves at its
    # first piece.
    dead = MEM32 + 0x10_0000
    dead_tags = read_tags - live_tags
    sizes = [min(32, dead_tags - 32 * n) for n in range((dead_tags + 31) // 32)]
    reserved = sum(32 * tags - 16 for tags in sizes)
    tb.check(reserved + 32 * 32 <= ring_dw - 64, f"dead reads reserve {reserved} ring DWs, no room for the live read")
    tb.slow_ranges = [(PCIE32 + 0x10_0000, PCIE32 + 0x20_0000, TIMEOUT + 1500)]
    tb.model.dead_ranges = [(dead, dead + 0x10_0000)]
    for n, tags in enumerate(sizes):
        tb.read(dead + 0x1000 * n + 0x40, 2 * tags - 1, 1 + n % 3, 6)

    # the live read, answered at once but lost at its expiry
    live = MEM32 + 0x8000
    tb.model.dead_ranges.append((live, live + 0x1000))
    tb.read(live, 64, 0, 6)
    while not any(a["address"] == live for a in tb.ar_log):
        await RisingEdge(dut.clk)
    accepted = tb.cycle
    await tb.cycles(TIMEOUT // 2)
    np_before = len(tb.np_log)
    live_requests = [h for h in tb.np_log if PCIE32 + 0x8000 <= h["address"] < PCIE32 + 0x9000]
    tb.check(len(live_requests) == live_tags,
             f"{len(live_requests)} MRd of the live read before its expiry, expected {live_tags}")
    tb.check(int(dut.quarantine_count.value) == 0, "a tag quarantined before any expiry")

    await tb.cycles(accepted + TIMEOUT + 100 - tb.cycle)
    expected_reports = len(sizes) + 1
    tb.check(len(events["reports"]) == expected_reports,
             f"{len(events['reports'])} timeout reports, expected {expected_reports}")
    tb.check(len(tb.np_log) == np_before, f"{len(tb.np_log) - np_before} MRd sent after the expiries")
    tb.check(int(dut.quarantine_count.value) == dead_tags,
             f"quarantine_count {int(dut.quarantine_count.value)} after the expiries, expected {dead_tags}")
    live_beats = [(resp, data) for ident, resp, data in events["beats"] if ident == 0]
    tb.check(len(live_beats) == 64 and all(resp == SLVERR and data == ALL_ONES for resp, data in live_beats),
             f"the live read gave {len(live_beats)} beats, not 64 beats of SLVERR with all-ones")
    for r in tb.r_log:
        tb.check(r["cycle"] - r["start"] <= TIMEOUT + 64,
                 f"read ID {r['id']} answered {r['cycle'] - r['start']} cycles after its AR")

    # the late completions end the quarantine, and later reads return data
    await tb.cycles(2000)
    tb.check(int(dut.quarantine_count.value) == 0,
             f"{int(dut.quarantine_count.value)} tags quarantined after the late completions")
    tb.check(getattr(tb, "unexpected_logged", 0) == dead_tags,
             f"{getattr(tb, 'unexpected_logged', 0)} late completions reported, expected {dead_tags}")
    later = MEM32 + 0x4_0000
    tb.model.dead_ranges = []
    first_later = len(tb.r_log)
    for n, beats in enumerate((1, 2 * live_tags, 2 * min(32, read_tags))):
        tb.read(later + 0x1000 * n, beats, n, 6)
    await tb.drain_all(4 * TIMEOUT)
    tb.check(len(tb.r_log) - first_later == 3 and all(r["resp"] == OKAY for r in tb.r_log[first_later:]),
             "a later read was not answered OKAY")
    tb.check(len(events["reports"]) == expected_reports, "a later read was reported as timed out")
    tb.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_read_longer_than_the_tags(dut):
    """One read of 832 bytes, seven tags of 128 bytes, answered at once at a timeout of 2,000.

    With fewer read tags than it needs, the read takes them all, its tags
    complete, and it expires waiting for the seventh. It must be answered
    SLVERR with all-ones and reported once, and no request may leave after its
    expiry. With seven read tags or more it returns its data.
    """
    read_tags, ring_dw = configuration(dut)
    timeout = 2000
    tb = Tb(dut, seed=311, timeout=timeout, cpl_latency=(2, 2), split_rate=0.0, bad_rate=0.0,
            duplicate_rate=0.0, ring_dw=ring_dw)
    await tb.start()
    events = {"reports": [], "requests": [], "beats": []}
    cocotb.start_soon(watch(tb, events))
    pieces = 7
    fits = read_tags >= pieces
    if not fits:
        tb.model.dead_ranges = [(MEM32, MEM32 + 0x1000)]
    tb.read(MEM32, 13, 0, 6)
    await tb.drain_all(2 * timeout)
    tb.check(len(tb.r_log) == 1 and tb.r_log[0]["resp"] == (OKAY if fits else SLVERR),
             f"answers {tb.r_log}, expected one {'OKAY' if fits else 'SLVERR'}")
    tb.check(len(events["reports"]) == (0 if fits else 1), f"{len(events['reports'])} timeout reports")
    tb.check(len(events["requests"]) == min(pieces, read_tags),
             f"{len(events['requests'])} MRd for a read of {pieces} pieces with {read_tags} read tags")
    for r in tb.r_log:
        tb.check(r["cycle"] - r["start"] <= timeout + 64,
                 f"read answered {r['cycle'] - r['start']} cycles after its AR")
    await tb.cycles(100)
    tb.check(int(dut.quarantine_count.value) == 0, f"{int(dut.quarantine_count.value)} tags quarantined")
    tb.finish()
