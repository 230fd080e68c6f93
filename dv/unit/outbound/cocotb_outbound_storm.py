import cocotb

from unit.outbound.outbound_env import SLVERR, Tb, dead_storm

MEM32 = 0x4000_0000
TIMEOUT = 3000


async def storm(dut, seed):
    tb = Tb(dut, seed=seed, timeout=TIMEOUT)
    await tb.start()
    await dead_storm(tb, MEM32 + 0x20_0000)
    worst = max(r["cycle"] - r["start"] for r in tb.r_log)
    dut._log.info("seed %d worst answer %d cycles against %d", seed, worst, TIMEOUT + 64)
    for r in tb.r_log:
        tb.check(r["cycle"] - r["start"] <= TIMEOUT + 64,
                 f"read ID {r['id']} answered after {r['cycle'] - r['start']} cycles")
        tb.check(r["resp"] == SLVERR, "timed-out read not SLVERR")
    await tb.cycles(2 * TIMEOUT)
    tb.finish()


@cocotb.test(timeout_time=80, timeout_unit="us")
async def test_timeout_storm_73(dut):
    """Dead device, seed 73: every read answered within the timeout plus 64 cycles."""
    await storm(dut, 73)


@cocotb.test(timeout_time=80, timeout_unit="us")
async def test_timeout_storm_95(dut):
    """Dead device, seed 95: every read answered within the timeout plus 64 cycles."""
    await storm(dut, 95)
