import cocotb

from unit.outbound.outbound_env import OKAY, Tb

MEM32 = 0x4000_0000
RING_DW = 2048  # the 8 KB completion ring of LRC_FORMAL_CONFIG


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reduced_ring_lines(dut):
    """With LRC_FORMAL_CONFIG, reads one at a time go round the completion ring four times, alternating
    4 KB reads, which take all 32 pieces of a read, with unaligned one-beat reads. Forty reads of up to
    four beats follow together. Every ring read stays inside the ring."""
    tb = Tb(dut, seed=219, ring_dw=RING_DW, split_rate=0.5, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    for n in range(16):
        if n % 2:
            tb.read(MEM32 + 0x1000 * n + 4 * tb.rng.randint(0, 15), 1, n % 4, 6)
        else:
            tb.read(MEM32 + 0x1000 * n, 64, n % 4, 6)
        await tb.drain_all()
    for n in range(40):
        tb.read(MEM32 + 0x1000 * n + 64 * tb.rng.randint(0, 60), tb.rng.choice([1, 2, 4]), n % 4, 6)
    await tb.drain_all()
    bad = [r for r in tb.r_log if r["resp"] != OKAY]
    tb.check(not bad, f"{len(bad)} reads not OKAY")
    tb.check(len(tb.r_log) == 16 + 40, f"{len(tb.r_log)} reads answered")
    tb.finish()
