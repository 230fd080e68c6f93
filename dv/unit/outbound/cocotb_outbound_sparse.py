import cocotb
from cocotb.triggers import RisingEdge

from unit.outbound.cocotb_outbound_write import MEM32, WriteWatch, send_aw, send_w
from unit.outbound.outbound_env import OKAY, SLVERR, Tb, beat_addresses, beat_lanes, leave_drain, raise_drain

TIMEOUT = 1024  # the register's floor
ALTERNATE = int("55" * 64, 16)  # bytes 0 and 2 of every DW, one one-DW MWr per DW
FREE_BEATS = 12  # counted beats that do not shorten the deadline


class PacedTb(Tb):
    """The P queue takes a TLP beat only in every period-th cycle when a period is set."""

    def __init__(self, dut, **kwargs):
        super().__init__(dut, **kwargs)
        self.p_period = None

    def transmit(self):
        super().transmit()
        if self.p_period is not None:
            self.dut.p_ready.value = int(self.cycle % self.p_period == 0)


def strobed_beats(tb, address, beats, size, pattern=None):
    """Random data, with the pattern (or random strobes) on each beat's own lanes."""
    out = []
    for a in beat_addresses(address, beats, size, 1):
        lanes, _ = beat_lanes(a, size)
        active = sum(1 << lane for lane in lanes)
        strobe = tb.rng.getrandbits(64) if pattern is None else pattern
        out.append((tb.rng.getrandbits(512), strobe & active))
    return out


def one_dw_errors(tb, start, count):
    """The MWr from start on must be count one-DW MWr with bytes 0 and 2 enabled."""
    sent = tb.p_log[start:]
    errors = []
    if len(sent) != count:
        errors.append(f"{len(sent)} MWr, expected {count}")
    odd = [h for h in sent if h["length"] != 1 or h["first_be"] != 0x5]
    if odd:
        errors.append(f"{len(odd)} MWr other than one DW with first BE 0x5, first {odd[0]}")
    return errors


async def write_and_check(tb, watch, writes, name, limit=20000):
    """AW of every write first, then their W beats back to back: B OKAY for each, no expiry."""
    stalls = len(watch.stalls)
    timeouts = tb.timeouts_seen
    answers = len(tb.b_log)
    for address, beats, ident, size in writes:
        send_aw(tb, address, len(beats), ident, size)
    for address, beats, ident, size in writes:
        send_w(tb, beats)
    await tb.drain_all(limit)
    answered = tb.b_log[answers:]
    tb.dut._log.info("%s: B %s cycles after AW, %s", name, [b["cycle"] - b["start"] for b in answered],
                     [b["resp"] for b in answered])
    tb.check(len(answered) == len(writes), f"{name}: {len(answered)} of {len(writes)} B")
    tb.check(all(b["resp"] == OKAY for b in answered), f"{name}: B {[b['resp'] for b in answered]}")
    tb.check(len(watch.stalls) == stalls, f"{name}: write_stalled at {watch.stalls[stalls:stalls + 4]}")
    tb.check(tb.timeouts_seen == timeouts, f"{name}: {tb.timeouts_seen - timeouts} timeout reports")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_alternate_bytes_full_beats(dut):
    """A 4 KB write of 64-byte beats with every other byte strobed leaves as 1,024 one-DW MWr, B OKAY."""
    tb = Tb(dut, seed=401, timeout=TIMEOUT, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    watch = WriteWatch(dut)
    start = len(tb.p_log)
    address = MEM32 + 0x1_0000
    await write_and_check(tb, watch, [(address, strobed_beats(tb, address, 64, 6, ALTERNATE), 1, 6)],
                          "64 x 64 bytes")
    for error in one_dw_errors(tb, start, 1024):
        tb.check(False, error)
    tb.compare_memory()
    tb.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_alternate_bytes_narrow_beats(dut):
    """A 4 KB write of 16-byte beats with every other byte strobed leaves as 1,024 one-DW MWr, B OKAY."""
    tb = Tb(dut, seed=402, timeout=TIMEOUT, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    watch = WriteWatch(dut)
    start = len(tb.p_log)
    address = MEM32 + 0x2_0000
    await write_and_check(tb, watch, [(address, strobed_beats(tb, address, 256, 4, ALTERNATE), 1, 4)],
                          "256 x 16 bytes")
    for error in one_dw_errors(tb, start, 1024):
        tb.check(False, error)
    tb.compare_memory()
    tb.finish()


async def narrow_behind_owed(dut, seed, pattern):
    """A 64-beat write of 64-byte beats, then a 4 KB write of 16-byte beats accepted with about 63 beats owed."""
    tb = Tb(dut, seed=seed, timeout=TIMEOUT, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    watch = WriteWatch(dut)
    first = MEM32 + 0x10_0000
    second = first + 0x1000
    await write_and_check(tb, watch, [(first, strobed_beats(tb, first, 64, 6, pattern), 2, 6),
                                      (second, strobed_beats(tb, second, 256, 4, pattern), 3, 4)],
                          f"strobes {pattern & 0xFF:#x}")
    tb.check(len(watch.aw) == 2 and watch.aw[1] - watch.aw[0] < 8,
             f"second AW {watch.aw} not accepted within 8 cycles of the first")
    tb.compare_memory()
    tb.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_alternate_bytes_behind_owed_beats(dut):
    """The tightest deadline with every other byte strobed: each beat is charged about one cycle."""
    await narrow_behind_owed(dut, 403, ALTERNATE)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_full_narrow_beats_behind_owed_beats(dut):
    """The tightest deadline with full strobes: each 16-byte beat is a chunk of one run, taken one per cycle."""
    await narrow_behind_owed(dut, 406, -1)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_random_strobes_slow_posted_queue(dut):
    """Writes of 25 to 30 beats with random strobes while the P queue takes a TLP beat every eighth cycle.

    This is the rate of a link whose replay index holds 16 TLPs. MPS is
    512 bytes, so a chunk holds four beats and up to 64 TLPs follow the
    last W beat of a write.
    """
    tb = PacedTb(dut, seed=404, timeout=TIMEOUT, mps=2, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    watch = WriteWatch(dut)
    tb.p_period = 8
    for n in range(4):
        writes = []
        for k in range(1 + n % 2):
            beats = tb.rng.randint(25, 30)
            address = MEM32 + 0x20_0000 + 0x1000 * (2 * n + k)
            writes.append((address, strobed_beats(tb, address, beats, 6), k, 6))
        await write_and_check(tb, watch, writes, f"round {n}", limit=40000)
    tb.p_period = None
    tb.compare_memory()
    tb.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_alternate_bytes_trickled_credits_expire(dut):
    """Every other byte strobed while the P queue takes a TLP beat every 240th cycle: the write still expires.

    Each beat is charged the wait of its last MWr, so the deadline passes
    after a few beats and the drain answers SLVERR. The stall cannot come
    before the deadline without pauses.
    """
    tb = PacedTb(dut, seed=405, timeout=TIMEOUT, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    watch = WriteWatch(dut)
    tb.p_period = 240
    beats = 16
    address = MEM32 + 0x30_0000
    send_aw(tb, address, beats, 4)
    send_w(tb, strobed_beats(tb, address, beats, 6, ALTERNATE))
    for _ in range(40 * TIMEOUT):
        await RisingEdge(dut.clk)
        if watch.stalls:
            break
    tb.check(bool(watch.stalls), "no stalled write reported")
    if watch.stalls:
        earliest = watch.aw[0] + TIMEOUT - max(0, 2 * (beats - FREE_BEATS))
        dut._log.info("AW at %d, stall at %d, %d MWr sent", watch.aw[0], watch.stalls[0], len(tb.p_log))
        tb.check(watch.stalls[0] >= earliest, f"stall at {watch.stalls[0]}, before the deadline {earliest}")
        tb.check(len(tb.p_log) < 16 * beats, "every MWr left before the stall")
    await raise_drain(tb)
    await tb.drain_all(4 * TIMEOUT)
    tb.check(tb.b_log and tb.b_log[-1]["resp"] == SLVERR, f"B {tb.b_log[-1:]}")
    tb.p_period = None
    await leave_drain(tb)
    tb.finish()
