import cocotb
from cocotb.triggers import RisingEdge

from unit.outbound.outbound_env import SLVERR, Tb

MEM32 = 0x4000_0000
TIMEOUT = 3000


async def storm(dut, seed):
    tb = Tb(dut, seed=seed, timeout=TIMEOUT)
    await tb.start()
    tb.late_delay = TIMEOUT + 1500
    tb.model.dead = True
    for n in range(700):
        if tb.ar_source.count() < 2:
            beats = tb.rng.choice([1, 1, 2, 4, 8, 16, 64])
            tb.read(MEM32 + 0x20_0000 + 0x1000 * (n % 64), beats, tb.rng.randint(0, 7), 6)
        tb.sent_hold = (n // 100) % 3 == 1
        await RisingEdge(dut.clk)
    tb.sent_hold = False
    await tb.drain_all(4 * TIMEOUT)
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
