import cocotb

from unit.outbound.outbound_env import DECERR, OKAY, SLVERR, Tb

MEM32 = 0x4000_0000
MISS = 0x3000_0000
FIXED, INCR, WRAP, RESERVED = 0, 1, 2, 3
CROSSING = "crosses 4 KB"  # the environment's own AW check, hit on purpose here


async def one_burst(tb, write, address, beats, size, burst, ident):
    """One read or write on its own, then a legal read on the same ID. Returns the TLPs it made."""
    np_before, p_before = len(tb.np_log), len(tb.p_log)
    if write:
        tb.write(address, tb.random_write_beats(address, beats, size, burst), ident, size, burst)
    else:
        tb.read(address, beats, ident, size, burst)
    await tb.drain_all()
    made = len(tb.np_log) - np_before + len(tb.p_log) - p_before
    answers = len(tb.r_log)
    tb.read(MEM32 + 0x20_0000 + 0x40 * ident, 2, ident, 6, INCR)
    await tb.drain_all()
    tb.check(len(tb.r_log) == answers + 1 and tb.r_log[-1]["resp"] == OKAY,
             f"read on ID {ident} after the burst at {address:#x} not answered OKAY")
    return made


def expected_crossings(tb, count):
    """Drop the environment's complaints about the INCR writes across 4 KB sent here, after counting them."""
    crossings = [error for error in tb.errors if CROSSING in error]
    tb.errors = [error for error in tb.errors if CROSSING not in error]
    tb.check(len(crossings) == count, f"{len(crossings)} AW crossings seen, {count} sent")


@cocotb.test(timeout_time=60, timeout_unit="us")
async def test_fixed_read_past_tags(dut):
    """A FIXED read of 256 beats of 64 bytes to a live device is refused with SLVERR and all-ones on
    every beat and makes no MRd, and the next read on its ID returns its data."""
    tb = Tb(dut, seed=231, timeout=3000, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    made = await one_burst(tb, False, MEM32 + 0x1_0000, 256, 6, FIXED, 0)
    tb.check(made == 0, f"FIXED read of 256 beats made {made} TLPs")
    refused = tb.r_log[0] if tb.r_log else {"resp": None}
    tb.check(refused["resp"] == SLVERR, f"FIXED read of 256 beats answered {refused['resp']}")
    tb.finish()


# write, address offset, beats, size, burst
REFUSED = [
    (False, 0x1_0000, 17, 6, FIXED),
    (True, 0x1_1000, 17, 6, FIXED),
    (False, 0x1_2F80, 4, 6, INCR),
    (True, 0x1_3F80, 4, 6, INCR),
    (False, 0x1_4FFC, 2, 2, INCR),
    (True, 0x1_5FF0, 3, 3, INCR),
    (False, 0x1_6000, 3, 6, WRAP),
    (True, 0x1_7000, 12, 6, WRAP),
    (False, 0x1_8000, 1, 6, WRAP),
]
# reserved burst type, WRAP from an address off its beat size, and beats wider than the bus
REFUSED_SHAPES = [
    (False, 0x1_9000, 4, 6, RESERVED),
    (True, 0x1_A000, 4, 6, RESERVED),
    (False, 0x1_B004, 4, 6, WRAP),
    (True, 0x1_C008, 4, 4, WRAP),
    (False, 0x1_D002, 8, 2, WRAP),
    (False, 0x1_E000, 1, 7, INCR),
    (True, 0x1_F000, 2, 7, INCR),
    (False, 0x2_8000, 256, 7, INCR),
    (False, 0x2_9000, 4, 7, FIXED),
    (True, 0x2_A000, 2, 7, WRAP),
]
LEGAL = [
    (False, 0x2_0000, 16, 6, FIXED),
    (True, 0x2_1000, 16, 6, FIXED),
    (False, 0x2_2F00, 4, 6, INCR),
    (True, 0x2_3F00, 4, 6, INCR),
    (False, 0x2_4FFE, 1, 2, INCR),
    (False, 0x2_5000, 64, 6, INCR),
    (True, 0x2_6000, 64, 6, INCR),
    (False, 0x2_7FC0, 16, 6, WRAP),
]
LEGAL_SHAPES = [
    (False, 0x2_B004, 4, 2, WRAP),
    (True, 0x2_C030, 4, 4, WRAP),
    (False, 0x2_D7C0, 16, 6, WRAP),
]


@cocotb.test(timeout_time=80, timeout_unit="us")
async def test_bursts_outside_axi4(dut):
    """FIXED of 17 beats, INCR across 4 KB and WRAP of 1, 3 or 12 beats, read and written, get SLVERR
    without a TLP and take their W beats. FIXED of 16 beats and INCR ending at the page end still go
    to the device, and a miss of an illegal shape stays DECERR."""
    tb = Tb(dut, seed=232, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    for n, (write, offset, beats, size, burst) in enumerate(REFUSED):
        made = await one_burst(tb, write, MEM32 + offset, beats, size, burst, n % 4)
        tb.check(made == 0, f"refused burst at {offset:#x} made {made} TLPs")
    for n, (write, offset, beats, size, burst) in enumerate(LEGAL):
        made = await one_burst(tb, write, MEM32 + offset, beats, size, burst, n % 4)
        tb.check(made > 0, f"legal burst at {offset:#x} made no TLP")
    for write in (False, True):
        made = await one_burst(tb, write, MISS, 256, 6, FIXED, 5)
        tb.check(made == 0, f"missed FIXED burst made {made} TLPs")
    expected_crossings(tb, 2)
    responses = [b["resp"] for b in tb.b_log] + [r["resp"] for r in tb.r_log]
    tb.check(SLVERR in responses and DECERR in responses, "no refusal or miss answered")
    tb.compare_memory()
    tb.finish()


@cocotb.test(timeout_time=80, timeout_unit="us")
async def test_reserved_unaligned_wide(dut):
    """Burst type 3, WRAP from an address off its beat size and beats of 128 bytes, read and written,
    get SLVERR without a TLP and take their W beats. Narrow WRAP bursts from aligned addresses still
    go to the device, and a miss of a reserved type stays DECERR."""
    tb = Tb(dut, seed=233, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    for n, (write, offset, beats, size, burst) in enumerate(REFUSED_SHAPES):
        made = await one_burst(tb, write, MEM32 + offset, beats, size, burst, n % 4)
        tb.check(made == 0, f"refused burst at {offset:#x} made {made} TLPs")
    for n, (write, offset, beats, size, burst) in enumerate(LEGAL_SHAPES):
        made = await one_burst(tb, write, MEM32 + offset, beats, size, burst, n % 4)
        tb.check(made > 0, f"legal burst at {offset:#x} made no TLP")
    for write in (False, True):
        made = await one_burst(tb, write, MISS, 4, 7, RESERVED, 5)
        tb.check(made == 0, f"missed reserved burst made {made} TLPs")
    responses = [b["resp"] for b in tb.b_log] + [r["resp"] for r in tb.r_log]
    tb.check(SLVERR in responses and DECERR in responses, "no refusal or miss answered")
    tb.compare_memory()
    tb.finish()
