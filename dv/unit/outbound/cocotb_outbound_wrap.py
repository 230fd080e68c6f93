import cocotb

from unit.outbound.outbound_env import OKAY, Tb

MEM32 = 0x4000_0000  # lands at 0x8000_0000 on the link
WRAP = 2


def page_end_wraps():
    """WRAP reads whose region ends at the last byte of a 4 KB page, from every start in the region."""
    cases = [(0x3_1FF4, 8, 2), (0x3_2FFC, 2, 2), (0x3_3F80, 4, 6)]
    page = 0x4_0000
    for beats in (2, 4, 8, 16):
        for size in range(7):
            region = beats << size
            for step in sorted({0, 1, beats // 2, beats - 1}):
                page += 0x1000
                cases.append((page + 0x1000 - region + (step << size), beats, size))
    return cases


@cocotb.test(timeout_time=60, timeout_unit="us")
async def test_wrap_at_page_end(dut):
    """WRAP reads whose wrap region ends the page are answered OKAY with the data of their own
    addresses on every beat, before and after the wrap."""
    tb = Tb(dut, seed=211, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    cases = page_end_wraps()
    for n, (offset, beats, size) in enumerate(cases):
        tb.read(MEM32 + offset, beats, n % 4, size, WRAP)
        await tb.drain_all()

    # the same shapes one page lower, so the region ends inside the page
    for n, (offset, beats, size) in enumerate(cases):
        tb.read(MEM32 + offset - 0x800, beats, n % 4, size, WRAP)
    await tb.drain_all()
    bad = [r for r in tb.r_log if r["resp"] != OKAY]
    tb.check(not bad, f"{len(bad)} WRAP reads not OKAY")
    tb.check(len(tb.r_log) == 2 * len(cases), f"{len(tb.r_log)} answers for {2 * len(cases)} reads")
    tb.finish()
