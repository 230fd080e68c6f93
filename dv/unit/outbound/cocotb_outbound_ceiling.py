import cocotb

from unit.outbound.outbound_env import OKAY, Tb

MEM32 = 0x4000_0000
CEILING = 0x7FFF_FFFF  # the largest completion timeout the registers hold


async def reads_and_writes(tb, count):
    for n in range(count):
        beats = tb.rng.choice([1, 2, 4, 16, 64])
        address = MEM32 + 0x1000 * n
        tb.write(address, tb.random_write_beats(address, beats, 6, 1), n % 4)
        tb.read(address, beats, n % 4)
        tb.read(address + 0x800, 1, (n + 1) % 4, 2)
    await tb.drain_all()


async def live_traffic(tb, timeout):
    await tb.start()
    await reads_and_writes(tb, 40)
    bad = [r for r in tb.r_log if r["resp"] != OKAY]
    tb.check(not bad, f"timeout {timeout:#x}: {len(bad)} reads not OKAY")
    tb.check(tb.timeouts_seen == 0, f"timeout {timeout:#x}: {tb.timeouts_seen} timeout reports")
    tb.check(tb.quarantine_max == 0, f"timeout {timeout:#x}: tags quarantined")
    tb.finish()


@cocotb.test(timeout_time=40, timeout_unit="us")
async def test_timeout_ceiling(dut):
    """At the timeout ceiling live reads get their data and no deadline passes."""
    await live_traffic(Tb(dut, seed=215, timeout=CEILING, cpl_latency=(20, 200)), CEILING)


@cocotb.test(timeout_time=40, timeout_unit="us")
async def test_timeout_default(dut):
    """The same with a zero setting, which selects the default timeout."""
    await live_traffic(Tb(dut, seed=217, timeout=0, cpl_latency=(20, 200)), 0)
