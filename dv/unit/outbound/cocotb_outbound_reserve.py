import cocotb

from model.rules import named_config
from unit.outbound.outbound_env import OKAY, Tb

MEM32 = 0x4000_0000
PCIE32 = 0x8000_0000  # where the first memory window lands on the link
SLOW = 0x10_0000  # offset of the memory that the device answers late
FAST = 0x1000
BLOCK_DW = 32  # 128 bytes, the most one read tag carries
READ_BLOCKS = 32  # tags of a 4 KB read


def read_blocks(tb, offset, blocks, idents):
    """4 KB reads, and one shorter read for the rest, that take the given number of tags."""
    reads = 0
    while blocks:
        count = min(blocks, READ_BLOCKS)
        tb.read(MEM32 + offset + 0x1000 * reads, 2 * count, idents[reads % len(idents)], 6)
        blocks -= count
        reads += 1
    return reads


def fast_read_checks(tb):
    """Every read OKAY, the 4 KB read on ID 0 among them, and no timeout report."""
    halfway = next(a["cycle"] for a in tb.ar_log if a["id"] == 0) + tb.timeout // 2
    sent = sum(1 for h in tb.np_log if PCIE32 + FAST <= h.get("address", -1) < PCIE32 + FAST + 0x1000
               and h["cycle"] < halfway)
    answers = [r for r in tb.r_log if r["id"] == 0]
    tb.check([r["resp"] for r in answers] == [OKAY],
             f"4 KB read on ID 0: answers {[(r['resp'], r['cycle']) for r in answers]}, "
             f"{sent} of its {READ_BLOCKS} MRd sent in the first half of its timeout")
    bad = sorted({r["id"] for r in tb.r_log if r["resp"] != OKAY})
    tb.check(not bad, f"reads not OKAY on IDs {bad}")
    tb.check(tb.timeouts_seen == 0, f"{tb.timeouts_seen} timeout reports for reads to a live device")


# RING SPACE
@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_ring_behind_own_record(dut):
    """Slow reads leave a 4 KB read eight tags. Its completions come first, and it must still get its data."""
    config = named_config("LRC_DEFAULT_CONFIG")
    read_tags = config["num_tags"] - config["np_write_tags"]
    timeout = 10_000
    tb = Tb(dut, seed=223, timeout=timeout, cpl_latency=(20, 40), split_rate=0.0, bad_rate=0.0,
            duplicate_rate=0.0, ring_dw=config["cpl_ring_bytes"] // 4)
    await tb.start()
    tb.slow_ranges = [(PCIE32 + SLOW, PCIE32 + 2 * SLOW, 2000)]

    # seven 4 KB reads and a 2 KB read on IDs 1 to 8
    read_blocks(tb, SLOW, read_tags - 8, list(range(1, 9)))
    tb.read(MEM32 + FAST, 2 * READ_BLOCKS, 0, 6)

    await tb.drain_all(2 * timeout)
    fast_read_checks(tb)
    tb.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_ring_behind_own_record_reduced(dut):
    """LRC_FORMAL_CONFIG: slow reads reserve so much of the ring that a 4 KB read cannot take every
    piece at once. Its completions come first, and it must still get its data."""
    config = named_config("LRC_FORMAL_CONFIG")
    ring_dw = config["cpl_ring_bytes"] // 4
    limit = ring_dw - 2 * BLOCK_DW  # tags are offered up to this many reserved DWs
    read_tags = config["num_tags"] - config["np_write_tags"]
    idents = list(range(1, 1 << config["axi_id_bits"]))
    assert read_tags >= READ_BLOCKS and limit >= (READ_BLOCKS - 1) * BLOCK_DW, \
        f"{read_tags} read tags and a {ring_dw}-DW ring cannot carry a 4 KB read"

    # one tag more than lets the 4 KB read take its last piece
    slow_blocks = (limit - (READ_BLOCKS - 1) * BLOCK_DW) // BLOCK_DW + 1
    assert slow_blocks < read_tags and slow_blocks * BLOCK_DW <= limit, \
        f"{slow_blocks} slow tags leave the 4 KB read no piece"
    timeout = 8_000
    tb = Tb(dut, seed=227, timeout=timeout, cpl_latency=(20, 40), split_rate=0.0, bad_rate=0.0,
            duplicate_rate=0.0, ring_dw=ring_dw)
    await tb.start()
    tb.slow_ranges = [(PCIE32 + SLOW, PCIE32 + 2 * SLOW, 1500)]
    reads = read_blocks(tb, SLOW, slow_blocks, idents)
    assert reads < config["read_slots"], f"{reads} slow reads fill the {config['read_slots']} read slots"
    tb.read(MEM32 + FAST, 2 * READ_BLOCKS, 0, 6)

    await tb.drain_all(2 * timeout)
    fast_read_checks(tb)
    tb.finish()


# COMPLETION RECORDS
@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_records_behind_late_tag(dut):
    """A 256-byte read whose second tag is answered late, and 1,200 quick 4-byte reads on another ID
    behind it, more than the 1,024 completion records."""
    timeout = 20_000
    tb = Tb(dut, seed=229, timeout=timeout, cpl_latency=(20, 40), split_rate=0.0, bad_rate=0.0,
            duplicate_rate=0.0)
    await tb.start()
    tb.slow_ranges = [(PCIE32 + SLOW + 0x80, PCIE32 + SLOW + 0x100, 8000)]
    tb.read(MEM32 + SLOW, 4, 1, 6)
    await tb.cycles(200)

    for n in range(1200):
        tb.read(MEM32 + 0x2000 + 0x40 * (n % 64), 1, 2, 2)

    await tb.drain_all(2 * timeout)
    bad = [r for r in tb.r_log if r["resp"] != OKAY]
    tb.check(not bad, f"{len(bad)} reads not OKAY")
    tb.check(len(tb.r_log) == 1201, f"{len(tb.r_log)} of 1,201 reads answered")
    tb.check(tb.timeouts_seen == 0, f"{tb.timeouts_seen} timeout reports for reads to a live device")
    tb.finish()
