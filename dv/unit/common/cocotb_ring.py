import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from unit.common.common_models import cycle_watchdog, reset, start_clock

DWS = 16
READ_LATENCY = 2
SPARE_DWS = 16  # the last line of the ring is never filled


class RingModel:
    """Positions are unbounded DW counts; the ring sees them modulo two laps."""

    def __init__(self, capacity):
        self.capacity = capacity
        self.limit = capacity - SPARE_DWS
        self.memory = {}
        self.clear()

    def clear(self):
        self.write = 0
        self.committed = 0
        self.free = 0
        self.hold = False

    def pointer(self, position):
        return position % (2 * self.capacity)

    def cycle(self, append, rollback, commit_to):
        """Apply one cycle: rollback, then append, then commit. Return overflow."""
        base = self.committed if rollback else self.write
        hold_active = self.hold and not rollback
        drop = False
        if append is not None:
            fits = base - self.free + len(append) <= self.limit
            if fits and not hold_active:
                for index, value in enumerate(append):
                    self.memory[(base + index) % self.capacity] = value
                base += len(append)
            else:
                drop = True
        self.write = base
        if commit_to is not None:
            self.committed = commit_to
        self.hold = (hold_active or drop) and commit_to is None
        return hold_active or drop


class RingBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lines = int(dut.BYTES.value) // 64
        self.pairs = bool(int(dut.PAIRS.value))
        self.ring = dut.g_pairs.u_ring if self.pairs else dut.g_lines.u_ring
        self.model = RingModel(int(dut.BYTES.value) // 4)
        self.reads = []  # (cycle due, [(DW in line, value)], end position, second line used)
        self.cycle = 0
        self.read_to = 0  # next DW to read, up to a few lines ahead of the release
        self.release_to = 0
        self.stats = dict(appends=0, drops=0, commits=0, rollbacks=0, reads=0,
                          read_stalls=0, dws_checked=0, flushes=0, reads_ahead=0,
                          history_commits=0, second_lines=0, reads_of_written_rows=0,
                          reads_after_written_rows=0)
        self.written_before = []  # lines written in the cycle before

    def idle(self):
        dut = self.dut
        for name in ("flush", "wr_valid", "wr_data", "wr_count", "commit", "commit_ptr",
                     "rollback", "free_ptr", "rd_valid", "rd_line", "rd_second", "inject_single",
                     "inject_double"):
            getattr(dut, name).value = 0

    def check_registered(self):
        dut = self.dut
        model = self.model
        assert int(dut.wr_ptr.value) == model.pointer(model.write), f"cycle {self.cycle}: wr_ptr"
        assert int(dut.committed_ptr.value) == model.pointer(model.committed), \
            f"cycle {self.cycle}: committed_ptr"
        due = [r for r in self.reads if r[0] == self.cycle]
        self.reads = [r for r in self.reads if r[0] != self.cycle]
        assert bool(dut.rd_data_valid.value) == bool(due), f"cycle {self.cycle}: rd_data valid"
        if due:
            _, expected, end, second = due[0]
            data = int(dut.rd_data.value)
            if self.pairs and not second:
                assert data >> 512 == 0, f"cycle {self.cycle}: unused second line not zero"
            for position, value in expected:
                got = (data >> (32 * position)) & 0xFFFFFFFF
                assert got == value, f"cycle {self.cycle}: DW {position} {got:08x} != {value:08x}"
            assert int(dut.rd_uncorrectable.value) == 0, f"cycle {self.cycle}: uncorrectable"
            assert not int(dut.ecc_uncorrectable.value) and not int(dut.ecc_corrected.value), \
                f"cycle {self.cycle}: ECC event without injection"
            self.stats["dws_checked"] += len(expected)
            self.release_to = max(self.release_to, end)

    def pick_commit(self, write_next):
        """A commit point the ring accepts: in one of the last three lines."""
        model = self.model
        low = max(model.committed, (write_next // DWS - 2) * DWS)
        if low > write_next:
            return None
        return self.rng.randint(low, write_next)

    async def step(self, append_rate, commit_rate, rollback_rate, consume_rate, flush=False):
        dut = self.dut
        model = self.model
        rng = self.rng
        await FallingEdge(dut.clk)
        self.check_registered()

        if flush:
            # free_ptr drops to zero after the flush, as in lrc_rx_tl
            self.idle()
            dut.free_ptr.value = model.pointer(model.free)
            dut.flush.value = 1
            model.clear()
            # reads in flight still return, with nothing left to check
            self.reads = [(due, [], 0, second) for due, _, _, second in self.reads]
            self.read_to = 0
            self.release_to = 0
            self.written_before = []
            self.stats["flushes"] += 1
            self.cycle += 1
            return

        # consumer: release up to a line of what was checked, then read on
        # from the last read, and with pairs the next line as well. Reads keep
        # their pace while the release stalls, so they run up to the committed
        # pointer, as lrc_axi_in reads writes while older ones wait for B.
        # Pairs are read a quarter as often.
        if rng.random() < consume_rate and self.release_to > model.free:
            model.free = rng.randint(model.free + 1, min(self.release_to, (model.free // DWS + 1) * DWS))
        read = None
        read_rate = 0.7 / 4 if self.pairs else 0.7
        if not self.reads and self.read_to < model.committed and rng.random() < read_rate:
            line_start = self.read_to // DWS * DWS
            end = min(model.committed, line_start + (2 if self.pairs else 1) * DWS)
            expected = [(p - line_start, model.memory[p % model.capacity])
                        for p in range(self.read_to, end)]
            read = ((self.read_to // DWS) % self.lines, expected, end, end > line_start + DWS)

        append = None
        if rng.random() < append_rate:
            count = rng.choice([1, 2, 3, 4, 8, 15, 16, rng.randint(1, 16)])
            append = [rng.getrandbits(32) for _ in range(count)]
        rollback = rng.random() < rollback_rate

        dut.flush.value = 0
        dut.wr_valid.value = int(append is not None)
        if append is not None:
            noise = [rng.getrandbits(32) for _ in range(DWS - len(append))]
            data = 0
            for value in reversed(append + noise):
                data = (data << 32) | value
            dut.wr_data.value = data
            dut.wr_count.value = len(append)
        dut.rollback.value = int(rollback)
        dut.free_ptr.value = model.pointer(model.free)
        dut.rd_valid.value = int(read is not None)
        dut.rd_line.value = read[0] if read else 0
        dut.rd_second.value = int(read[3]) if read else 0

        # the commit point depends on whether the append is taken
        base = model.committed if rollback else model.write
        hold_active = model.hold and not rollback
        taken = (append is not None and not hold_active
                 and base - model.free + len(append) <= model.limit)
        write_next = base + (len(append) if taken else 0)
        commit_to = self.pick_commit(write_next) if rng.random() < commit_rate else None
        dut.commit.value = int(commit_to is not None)
        dut.commit_ptr.value = model.pointer(commit_to) if commit_to is not None else 0

        await ReadOnly()
        overflow = model.cycle(append, rollback, commit_to)
        assert bool(dut.overflow.value) == overflow, f"cycle {self.cycle}: overflow"
        ring = self.ring
        written = []
        if int(ring.write_first.value):
            written.append(int(ring.base_line.value) % self.lines)
        if int(ring.write_assembly.value):
            written.append(int(ring.next_line.value) % self.lines)
        if read is not None:
            if bool(dut.rd_ready.value):
                self.reads.append((self.cycle + READ_LATENCY, read[1], read[2], read[3]))
                self.read_to = read[2]
                self.stats["reads"] += 1
                self.stats["reads_ahead"] += read[2] - model.free > self.model.limit - DWS
                self.stats["second_lines"] += read[3]
                # rows written in the cycle of the read or the one before are
                # still on their way into a register file bank
                pair = {read[0], (read[0] + 1) % self.lines} if self.pairs else {read[0]}
                self.stats["reads_of_written_rows"] += any(line in pair for line in written)
                self.stats["reads_after_written_rows"] += any(
                    line in pair for line in self.written_before)
            else:
                assert not self.pairs, f"cycle {self.cycle}: pair read refused"
                self.stats["read_stalls"] += 1
        # internal coverage: commits that end in a line already completed
        if int(ring.partial_commit.value) and not int(ring.commit_in_assembly.value):
            self.stats["history_commits"] += 1
        self.stats["appends"] += append is not None
        self.stats["drops"] += overflow and append is not None
        self.stats["commits"] += commit_to is not None
        self.stats["rollbacks"] += rollback
        self.written_before = written
        self.cycle += 1


async def start(dut, seed, cycles):
    start_clock(dut)
    cocotb.start_soon(cycle_watchdog(dut.clk, cycles + 100))
    bench = RingBench(dut, seed)
    bench.idle()
    await reset(dut)
    return bench


@cocotb.test()
async def random_traffic(dut):
    cycles = 12_000
    bench = await start(dut, 61, cycles)
    # phases: balanced, consumer stalled so the ring fills, consumer fast.
    # A stall must last long enough to fill the 32 KB ring.
    phases = [(0.6, 0.3, 0.05, 0.7), (0.7, 0.3, 0.03, 0.05), (0.5, 0.4, 0.05, 0.95)]
    phase_cycles = 700 if bench.lines <= 16 else 2_800
    for cycle in range(cycles - 20):
        phase = phases[(cycle // phase_cycles) % len(phases)]
        await bench.step(*phase, flush=(cycle == cycles // 2))
    for _ in range(10):
        await bench.step(0, 0, 0, 1)
    stats = bench.stats
    dut._log.info(f"ring statistics: {stats}")
    assert stats["dws_checked"] > 20_000
    assert stats["rollbacks"] > 200 and stats["history_commits"] > 100
    assert stats["flushes"] == 1
    if bench.pairs:
        assert stats["read_stalls"] == 0 and stats["second_lines"] > 200
        assert stats["reads_of_written_rows"] > 10 and stats["reads_after_written_rows"] > 5
    else:
        assert stats["read_stalls"] > 20
    assert stats["drops"] > 50 and stats["reads_ahead"] > 0


async def append_line(dut, bench, line, inject=None):
    """Append one full line and commit it, with an injection pulse the cycle before."""
    model = bench.model
    if inject:
        getattr(dut, inject).value = 1
        await FallingEdge(dut.clk)
        getattr(dut, inject).value = 0
    data = 0
    for value in reversed(line):
        data = (data << 32) | value
    dut.wr_valid.value = 1
    dut.wr_data.value = data
    dut.wr_count.value = DWS
    dut.commit.value = 1
    dut.commit_ptr.value = model.pointer(model.write + DWS)
    model.cycle(line, False, model.write + DWS)
    await FallingEdge(dut.clk)
    dut.wr_valid.value = 0
    dut.commit.value = 0
    return data


async def read_back(dut, line, second=False):
    """Read a line, or a pair with pairs, and return data, flags and ECC events."""
    await FallingEdge(dut.clk)
    dut.rd_valid.value = 1
    dut.rd_line.value = line
    dut.rd_second.value = int(second)
    await FallingEdge(dut.clk)
    dut.rd_valid.value = 0
    await ReadOnly()
    assert not bool(dut.rd_data_valid.value)
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert bool(dut.rd_data_valid.value)
    return (int(dut.rd_data.value), int(dut.rd_uncorrectable.value),
            bool(dut.ecc_corrected.value), bool(dut.ecc_uncorrectable.value))


@cocotb.test()
async def error_injection(dut):
    bench = await start(dut, 62, 300)
    model = bench.model
    mask = (1 << 512) - 1
    for kind, name in (("single", "inject_single"), ("double", "inject_double")):
        # a clean line, then a line corrupted by the pulse
        await FallingEdge(dut.clk)
        clean = await append_line(dut, bench, [bench.rng.getrandbits(32) for _ in range(DWS)])
        hit = await append_line(dut, bench, [bench.rng.getrandbits(32) for _ in range(DWS)], name)
        hit_line = ((model.write - DWS) // DWS) % bench.lines
        clean_line = (hit_line - 1) % bench.lines
        data, flags, corrected, uncorrectable = await read_back(dut, hit_line)
        if kind == "single":
            assert data & mask == hit and flags & 0xFF == 0
            assert corrected and not uncorrectable
        else:
            assert flags & 0xFF == 1
            assert uncorrectable and not corrected
        data, flags, corrected, uncorrectable = await read_back(dut, clean_line)
        assert data & mask == clean and flags == 0
        if bench.pairs:
            # the corrupted line as an unused second line reads as zero and counts nothing
            assert data >> 512 == 0
            assert not corrected and not uncorrectable
            data, flags, corrected, uncorrectable = await read_back(dut, clean_line, second=True)
            assert data & mask == clean
            if kind == "single":
                assert data >> 512 == hit and flags == 0
                assert corrected and not uncorrectable
            else:
                assert flags == 1 << 8
                assert uncorrectable and not corrected
        else:
            assert not corrected and not uncorrectable
        await FallingEdge(dut.clk)
        model.free = model.write
        dut.free_ptr.value = model.pointer(model.free)


@cocotb.test()
async def empty_dws_written_as_zero(dut):
    """Every DW of a written line past the appended data reads back as zero."""
    bench = await start(dut, 63, 2_000)
    model = bench.model
    rng = bench.rng
    lines_checked = 0

    async def read_line(line):
        await FallingEdge(dut.clk)
        dut.rd_valid.value = 1
        dut.rd_line.value = line
        dut.rd_second.value = 0
        await ReadOnly()
        assert bool(dut.rd_ready.value)
        await FallingEdge(dut.clk)
        dut.rd_valid.value = 0
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert bool(dut.rd_data_valid.value)
        return int(dut.rd_data.value)

    for round_index in range(60):
        # a short append, sometimes rolled back and replaced by a shorter one
        await FallingEdge(dut.clk)
        count = rng.randint(1, DWS - 1)
        values = [rng.getrandbits(32) for _ in range(DWS)]
        data = 0
        for value in reversed(values):
            data = (data << 32) | value
        dut.wr_valid.value = 1
        dut.wr_data.value = data
        dut.wr_count.value = count
        dut.free_ptr.value = model.pointer(model.free)
        rolled_back = round_index % 3 == 1
        if rolled_back:
            model.cycle(values[:count], False, None)
            await FallingEdge(dut.clk)
            count = rng.randint(1, count)
            values = [rng.getrandbits(32) for _ in range(DWS)]
            data = 0
            for value in reversed(values):
                data = (data << 32) | value
            dut.wr_data.value = data
            dut.wr_count.value = count
            dut.rollback.value = 1
        start_position = model.committed if rolled_back else model.write
        end = start_position + count
        dut.commit.value = 1
        dut.commit_ptr.value = model.pointer(end)
        model.cycle(values[:count], rolled_back, end)
        await FallingEdge(dut.clk)
        dut.wr_valid.value = 0
        dut.commit.value = 0
        dut.rollback.value = 0

        line = ((end - 1) // DWS) % bench.lines
        got = await read_line(line)
        line_start = ((end - 1) // DWS) * DWS
        for position in range(DWS):
            word = (got >> (32 * position)) & 0xFFFFFFFF
            absolute = line_start + position
            if absolute < end:
                assert word == model.memory[absolute % model.capacity], \
                    f"line {line} DW {position}: data {word:08x}"
            else:
                assert word == 0, f"line {line} DW {position} holds no data but reads {word:08x}"
        lines_checked += 1
        model.free = model.write
    assert lines_checked == 60


async def offer(dut, bench, count, refusals):
    """Offer count DWs for a cycle and commit them in the next, or roll back if the ring refuses them.

    A refusal where the spare line still had room, or an append taken past it, is noted in refusals.
    """
    model = bench.model
    values = [bench.rng.getrandbits(32) for _ in range(count)]
    data = 0
    for value in reversed(values + [0] * (DWS - count)):
        data = (data << 32) | value
    room = model.write - model.free + count <= model.capacity - SPARE_DWS
    dut.wr_valid.value = 1
    dut.wr_data.value = data
    dut.wr_count.value = count
    dut.free_ptr.value = model.pointer(model.free)
    await ReadOnly()
    taken = not bool(dut.overflow.value)
    if taken != room:
        refusals.append((model.write, model.free, count, taken))
    await FallingEdge(dut.clk)
    dut.wr_valid.value = 0
    if taken:
        for index, value in enumerate(values):
            model.memory[(model.write + index) % model.capacity] = value
        model.write += count
        model.committed = model.write
        dut.commit.value = 1
        dut.commit_ptr.value = model.pointer(model.committed)
    else:
        dut.rollback.value = 1
    await FallingEdge(dut.clk)
    dut.commit.value = 0
    dut.rollback.value = 0
    return taken


@cocotb.test()
async def fill_to_limit_one_lap_ahead(dut):
    """A ring filled as far as it takes data, with its oldest line partly released, reads back every DW.

    The consumer reads the newest line while the oldest is still held, as
    lrc_axi_in does while its writes wait for B. The newest line must never
    be the oldest one a lap on, so its data has to be in the RAM when read.
    """
    bench = await start(dut, 66, 30 * (int(dut.BYTES.value) // 64) + 2_000)
    model = bench.model
    refusals = []
    for free_offset in (4, 15, 1):
        # free_ptr drops to zero after the flush, as in lrc_rx_tl
        await FallingEdge(dut.clk)
        dut.flush.value = 1
        model.clear()
        await FallingEdge(dut.clk)
        dut.flush.value = 0
        dut.free_ptr.value = 0

        # part of a lap written and released, so the fill starts mid-ring
        for _ in range(bench.lines // 2 + 1):
            await offer(dut, bench, DWS, refusals)
        model.free = model.write
        start_position = model.write

        # whole lines until one is refused, then the oldest line partly
        # released and short writes until they are refused as well
        while await offer(dut, bench, DWS, refusals):
            pass
        model.free = start_position + free_offset
        for count in (3, 1):
            while await offer(dut, bench, count, refusals):
                pass

        # every committed line read back, the newest last
        for line_start in range(model.free // DWS * DWS, model.committed, DWS):
            data, flags, corrected, uncorrectable = await read_back(dut, (line_start // DWS) % bench.lines)
            assert flags == 0 and not corrected and not uncorrectable
            for position in range(max(line_start, model.free), min(line_start + DWS, model.committed)):
                got = (data >> (32 * (position - line_start))) & 0xFFFFFFFF
                expected = model.memory[position % model.capacity]
                assert got == expected, \
                    f"release at +{free_offset}: DW {position} of {model.committed} committed reads " \
                    f"{got:08x}, written {expected:08x}"
        assert model.committed - model.free == model.capacity - SPARE_DWS, \
            f"release at +{free_offset}: filled to {model.committed - model.free} DWs"
    assert not refusals, f"(write, free, count, taken) against the one-line spare: {refusals}"
