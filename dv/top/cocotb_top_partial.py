import random

import cocotb
from cocotb.triggers import Lock, RisingEdge

from cocotb_top_timeout import BLOCK, PAGE, StormDevice, answer_of, data_of, plan_read, quiet_errors
from env.tlp import decode
from model.refmodel import OKAY, SLVERR, ReadAnswerModel
from model.rules import read_bytes_wanted
from tb import BAR_SIZE, MEM_WINDOW, Testbench

TIMEOUT = 3000
READ_TAGS = 248                  # num_tags less np_write_tags of LRC_DEFAULT_CONFIG
FULL_BEATS = PAGE // 64
DEAD_IDS = (0, 1, 2, 3)
YOUNG_ID = 8
BATCH_IDS = tuple(range(16, 24))
DEAD_SPACING = 200               # AR to AR, so that each timeout report has a window of its own
ROUND_PAGES = 12
BATCH_BASE = MEM_WINDOW + 200 * PAGE
REPORT_BEFORE = 12
REPORT_AFTER = 16
LATE_AFTER = 20                  # late completion of a dead read, after its AR plus the timeout

# Dead reads of each round and the read tags they leave. A read takes its
# first tag only when the ring holds 32 DWs for each of its pieces, so every
# dead read ends with a half block. The 4 KB read then still finds room.
SHORT_PAGE = PAGE - BLOCK // 2
LEAVE_24 = (SHORT_PAGE,) * 7
LEAVE_25 = (SHORT_PAGE,) * 6 + (SHORT_PAGE - BLOCK,)
LEAVE_28 = (SHORT_PAGE,) * 6 + (SHORT_PAGE - 4 * BLOCK,)


def block_of(raw):
    header = decode(raw)
    wanted = read_bytes_wanted(header)
    return (wanted[0] if wanted else header.address) & ~(BLOCK - 1)


def completion_end(tb, read, since):
    """End on link_rx of the read's last completion, or None while a block has none.

    Completions are searched from the read's AR on, so that an identical
    completion of an older read on the same tag is not taken for its own.
    """
    if len(read.sent_cycles) < len(read.fates):
        return None
    ends = [tb.rx_end(raw, since) for raw in read.completions]
    return None if not ends or None in ends else max(ends)


def send_late(tb, reads):
    """Completions for every MRd of the reads that the device has not answered yet."""
    sent = []
    for read in reads:
        for raw in read.requests:
            block = block_of(raw)
            if block in read.sent_cycles:
                continue
            read.completions.append(tb.complete_request_raw(raw, data_of(tb)))
            read.sent_cycles[block] = tb.monitor.cycle
            sent.append(read.completions[-1])
    return sent


class TimeoutReports:
    """CPL_TIMEOUT in ERR_STATUS, sampled and cleared on both sides of every read's expiry.

    The bit must be clear just before the earliest expiry that the read answer
    model allows, and set after the AR plus the timeout only for a read that
    times out, so that each read is reported once and in its own window.
    """

    def __init__(self, tb, timeout):
        self.tb = tb
        self.timeout = timeout
        self.model = ReadAnswerModel(timeout)
        self.bit = 1 << tb.reg("LRC_ERR_CPL_TIMEOUT")
        self.points = []
        self.lock = Lock()
        self.errors = []
        self.log = []
        cocotb.start_soon(self._run())

    def expect(self, name, accepted, beats, timed_out):
        self.points.append((self.model.earliest_expiry(accepted, beats) - REPORT_BEFORE, False,
                            f"{name} before its expiry"))
        self.points.append((accepted + self.timeout + REPORT_AFTER, timed_out,
                            f"{name} after its AR plus the timeout"))
        self.points.sort(key=lambda point: point[0])

    async def _run(self):
        tb = self.tb
        while True:
            if not self.points or self.points[0][0] > tb.monitor.cycle:
                await RisingEdge(tb.dut.clk)
                continue
            cycle, wanted, what = self.points.pop(0)
            async with self.lock:
                started = tb.monitor.cycle
                status = await tb.read_reg("LRC_VSEC_ERR_STATUS")
                seen = bool(status & self.bit)
                if seen:
                    await tb.write_reg("LRC_VSEC_ERR_STATUS", self.bit)
            self.log.append((cycle, what, seen))
            if started > cycle + 4:
                self.errors.append(f"ERR_STATUS for {what} sampled at {started}, {started - cycle} cycles late")
            if seen != wanted:
                self.errors.append(f"CPL_TIMEOUT {'set' if seen else 'clear'} at {started}, {what}")

    async def settle(self):
        await self.tb.wait_for(lambda: not self.points and not self.lock.locked(), 4 * self.timeout,
                               "last ERR_STATUS sample")


class PartialRun:
    def __init__(self, tb, backpressure=0.0):
        self.tb = tb
        self.backpressure = backpressure
        self.model = ReadAnswerModel(TIMEOUT)
        self.device = None
        self.reports = None
        self.errors = []
        self.started = None

    async def start(self):
        tb = self.tb
        tb.driver.log_rx_ends = True
        await tb.bring_up(timeout_cycles=TIMEOUT)
        await quiet_errors(tb)
        tb.port.swallow_requests = True
        tb.set_device_bytes(tb.outbound.decode(MEM_WINDOW).address, random.Random(29).randbytes(BAR_SIZE))
        self.device = StormDevice(tb, TIMEOUT, random.Random(29))
        cocotb.start_soon(self.device.run())
        tb.watch_answers()
        self.reports = TimeoutReports(tb, TIMEOUT)
        self.started = tb.monitor.cycle
        if self.backpressure:
            tb.cpu.backpressure(self.backpressure, channels=("r",))

    async def issue(self, read, name, timed_out):
        tb = self.tb
        self.device.add(read)
        read.task = cocotb.start_soon(tb.cpu.read(read.address, read.size, read.axi_id))
        await tb.wait_for(lambda: self.device.ar_cycle(read) is not None, 2000, f"AR of {name}")
        accepted = self.device.ar_cycle(read)
        self.reports.expect(name, accepted, read.size // 64, timed_out)
        return accepted

    def answer_errors(self, read, name, want=None):
        """Responses, bytes and answer time of one read against the read answer model."""
        tb = self.tb
        request = answer_of(tb, read)
        if request is None:
            return [f"{name}: no answer seen by the monitor"]
        completed = completion_end(tb, read, request.accept_cycle)
        allowed = self.model.answers(request.accept_cycle, request.beats, completed)
        expected = tb.device_bytes(read.pcie, read.size)
        errors = self.model.beat_errors(request.responses, request.data, read.address, 6, expected, allowed)
        held = tb.held.between("read", request.accept_cycle, request.done_cycle)
        took = request.done_cycle - request.accept_cycle - held
        if took > TIMEOUT + self.model.MARGIN:
            errors.append(f"answered {took} cycles after its AR at {request.accept_cycle} (RREADY low {held} of "
                          f"them), bound {TIMEOUT} + {self.model.MARGIN}")
        if want == OKAY and allowed != {OKAY}:
            errors.append(f"its last completion ended at {completed}, too late for data due by "
                          f"{self.model.data_by(request.accept_cycle, request.beats)}")
        if want is not None and set(request.responses) != {want}:
            errors.append(f"responses {sorted(set(request.responses))}, expected {want} on every beat")
        tb.log.info("%s: AR %d, last completion end %s, last beat %d (AR + %d, RREADY low %d), responses %s",
                    name, request.accept_cycle, completed, request.done_cycle,
                    request.done_cycle - request.accept_cycle, held, sorted(set(request.responses)))
        return [f"{name}: {error}" for error in errors]

    async def round(self, index, dead_sizes, young_fate=None, dead_fate=None, young_gap=DEAD_SPACING,
                    train_before=None):
        """Dead reads hold all but a few read tags, then a 4 KB read to a live range takes the rest.

        young_fate answers the MRds of the 4 KB read. dead_fate answers the
        dead reads' MRds, and train_before sends every one of them that many
        cycles before the 4 KB read's expiry. Otherwise they are answered once
        every read of the round has its response.
        """
        tb = self.tb
        device = self.device
        base = MEM_WINDOW + ROUND_PAGES * PAGE * index
        freed = dead_fate is not None or train_before is not None
        label = f"round {index}"

        # DEAD READS
        deads = []
        dead_ars = []
        accepted = None
        for position, size in enumerate(dead_sizes):
            if accepted is not None:
                await tb.wait_for(lambda: tb.monitor.cycle >= accepted + DEAD_SPACING, DEAD_SPACING + 10, "spacing")
            dead = plan_read(tb, position, DEAD_IDS[position % len(DEAD_IDS)], base + PAGE * position, size,
                             dead_fate)
            accepted = await self.issue(dead, f"{label} dead read {position}", True)
            deads.append(dead)
            dead_ars.append(accepted)
        held = sum(len(dead.fates) for dead in deads)
        await tb.wait_for(lambda: sum(len(dead.requests) for dead in deads) == held, 2000,
                          lambda: f"{label}: MRds of the dead reads, {sum(len(d.requests) for d in deads)} of {held}")

        # PARTLY ISSUED READ
        await tb.wait_for(lambda: tb.monitor.cycle >= accepted + young_gap, young_gap + 10, "young read gap")
        young = plan_read(tb, len(deads), YOUNG_ID, base + PAGE * (ROUND_PAGES - 1), PAGE,
                          young_fate or "fast")
        young_name = f"{label} 4 KB read"
        young_ar = await self.issue(young, young_name, not freed)
        expiry = young_ar + TIMEOUT - 8 - FULL_BEATS
        room = READ_TAGS - held
        await tb.wait_for(lambda: len(young.requests) >= min(room, len(young.fates)), 2000,
                          lambda: f"{label}: MRds of the 4 KB read, {len(young.requests)} of {room} free tags")
        taken = len(young.requests)
        if not 0 < taken < len(young.fates):
            self.errors.append(f"{label}: the 4 KB read took {taken} of its {len(young.fates)} pieces at once, "
                               f"so it is not partly issued")
        if train_before is not None:
            start = expiry - train_before
            if start < accepted + TIMEOUT + LATE_AFTER:
                raise AssertionError(f"{label}: late train at {start} before the last dead read's timeout")
            await tb.wait_for(lambda: tb.monitor.cycle >= start, max(start - tb.monitor.cycle, 0) + 10, "late train")
            late = send_late(tb, deads)
            tb.log.info("%s: %d late completions from %d, %d cycles before the 4 KB read's expiry", label,
                        len(late), start, train_before)

        # ANSWERS, THEN THE LATE COMPLETIONS
        for read, name in [(dead, f"{label} dead read {dead.index}") for dead in deads] + [(young, young_name)]:
            await tb.within(read.task, 3 * TIMEOUT, f"{name} answered")
        late = send_late(tb, deads + [young])
        await tb.cycles(3 * len(late) + 300)
        if late and tb.rx_end(late[-1], young_ar) is None:
            self.errors.append(f"{label}: the last of {len(late)} late completions never reached link_rx")

        # CHECKS
        for dead in deads:
            self.errors += self.answer_errors(dead, f"{label} dead read {dead.index} ID {dead.axi_id}")
        self.errors += self.answer_errors(young, young_name, want=OKAY if freed else SLVERR)
        answer = answer_of(tb, young)
        issued = sorted(young.mrd_cycles.values())
        after_expiry = [cycle for cycle in issued if cycle > expiry]
        tags = [(young.mrd_cycles[block_of(raw)], decode(raw).tag) for raw in young.requests]
        late_tags = [tag for cycle, tag in tags if cycle > expiry]
        reused = set(late_tags) & {tag for cycle, tag in tags if cycle <= expiry}
        tb.log.info("%s: 4 KB read AR %d, expiry %d, %d of %d pieces sent at once and the others at %s, %d after "
                    "the expiry (tags %s, %d of them freed by its own timeout), last R beat %s", label, young_ar,
                    expiry, taken, len(young.fates), issued[taken:], len(after_expiry), late_tags, len(reused),
                    answer.done_cycle if answer else None)
        if freed:
            dead_ends = [completion_end(tb, dead, dead_ar) for dead, dead_ar in zip(deads, dead_ars)]
            by_expiry = sum(cycle <= expiry for cycle in issued)
            if by_expiry < len(young.fates) and None not in dead_ends:
                self.errors.append(f"{label}: the 4 KB read sent {by_expiry} of its {len(young.fates)} MRds by its "
                                   f"expiry at {expiry}, although the last late completion of a dead read ended "
                                   f"at {max(dead_ends)}")
        if answer is not None and not freed:
            leaked = [cycle for cycle in issued if cycle > answer.done_cycle]
            if leaked:
                self.errors.append(f"{label}: {len(leaked)} MRds of the 4 KB read left after its SLVERR answer "
                                   f"ended at {answer.done_cycle}, first at {leaked[0]}")
        ends = [tb.rx_end(raw, young_ar) for raw in young.completions]
        if young.completions and None not in ends:
            tb.log.info("%s: the 4 KB read's last completion ended %+d cycles from its expiry", label,
                        max(ends) - expiry)

        await self.reports.settle()
        async with self.reports.lock:
            unexpected = 1 << tb.reg("LRC_ERR_UNEXPECTED_CPL")
            status = await tb.read_reg("LRC_VSEC_ERR_STATUS")
            if not status & unexpected:
                self.errors.append(f"{label}: ERR_STATUS {status:#x} without UNEXPECTED_CPL after the late "
                                   f"completions of the dead reads")
            await tb.write_reg("LRC_VSEC_ERR_STATUS", unexpected)
        return young

    async def every_tag(self):
        """Reads to a live range that hold every read tag at once, then get their data."""
        tb = self.tb
        reads = []
        for position, axi_id in enumerate(BATCH_IDS):
            read = plan_read(tb, position, axi_id, BATCH_BASE + PAGE * position, SHORT_PAGE, None)
            await self.issue(read, f"tag cycle read {position}", False)
            reads.append(read)

        def issued():
            return sum(len(read.requests) for read in reads)

        await tb.wait_for(lambda: issued() >= READ_TAGS, 4000,
                          lambda: f"tag cycle: {issued()} of {READ_TAGS} read tags issued while all are held")
        await tb.cycles(50)
        tags = {decode(raw).tag for read in reads for raw in read.requests}
        if issued() != READ_TAGS or len(tags) != READ_TAGS:
            self.errors.append(f"tag cycle: {issued()} MRds with {len(tags)} distinct tags while every read tag "
                               f"was held, expected {READ_TAGS}")
        for read in reads:
            for block in read.fates:
                if block not in read.mrd_cycles:
                    read.fates[block] = "fast"
        send_late(tb, reads)
        for read in reads:
            await tb.within(read.task, 3 * TIMEOUT, f"tag cycle read {read.index} answered")
        await tb.cycles(300)
        for read in reads:
            self.errors += self.answer_errors(read, f"tag cycle read {read.index} ID {read.axi_id}",
                                              want=OKAY)

    async def finish(self):
        tb = self.tb
        await self.reports.settle()
        async with self.reports.lock:
            contain = await tb.read_reg("LRC_VSEC_CONTAIN_STATUS")
        if contain:
            self.errors.append(f"CONTAIN_STATUS {contain:#x}, expected clear")
        rises = [cycle for cycle, level in tb.disable_log if level and cycle > self.started]
        if rises:
            self.errors.append(f"link_disable_req rose at {rises[0]}")
        errors = list(self.device.errors) + self.reports.errors + self.errors + tb.final_errors()
        assert not errors, "\n".join(errors[:16])


@cocotb.test()
async def partial_read_at_deadline(dut):
    """A 4 KB read holds the last free read tags while dead reads hold the others, and reaches its deadline."""
    run = PartialRun(Testbench(dut))
    await run.start()
    await run.round(0, LEAVE_24)
    await run.round(1, LEAVE_28)
    await run.every_tag()
    await run.finish()


# DEADLINE SWEEP
SWEEP_OFFSETS = (-40, -12, -4, 0, 4, 12, 40)
SWEEP_OFFSETS_RREADY = (-12, 0, 12)


async def deadline_sweep(dut, offsets, backpressure):
    """The 4 KB read's own MRds answered just before, at and just after its expiry."""
    run = PartialRun(Testbench(dut), backpressure)
    await run.start()
    cases = [(offset, dead_sizes) for offset in offsets for dead_sizes in (LEAVE_24, LEAVE_28)]
    for index, (offset, dead_sizes) in enumerate(cases):
        due = (lambda accepted, offset=offset: accepted + TIMEOUT - 8 - FULL_BEATS + offset)
        run.tb.log.info("round %d: the 4 KB read's completions sent %+d cycles from its expiry, %d tags left", index,
                        offset, READ_TAGS - sum(-(-size // BLOCK) for size in dead_sizes))
        await run.round(index, dead_sizes, young_fate=due)
    await run.every_tag()
    await run.finish()


def register(name, body):
    async def test(dut):
        await body(dut)
    test.__name__ = test.__qualname__ = name
    globals()[name] = cocotb.test(name=name)(test)


register("partial_read_deadline_sweep", lambda dut: deadline_sweep(dut, SWEEP_OFFSETS, 0.0))
register("partial_read_deadline_sweep_rready", lambda dut: deadline_sweep(dut, SWEEP_OFFSETS_RREADY, 0.4))


# TAGS FREED BEFORE THE DEADLINE
TRAIN_GAP = 1000                 # last dead AR to the 4 KB read's AR
TRAIN_BEFORE = 850               # 224 late completions take about 520 cycles of the link


@cocotb.test()
async def partial_read_freed_before_deadline(dut):
    """The dead reads' late completions free tags before the 4 KB read's expiry, so it gets its data."""
    run = PartialRun(Testbench(dut))
    await run.start()
    for index, dead_sizes in enumerate((LEAVE_25, LEAVE_24)):
        await run.round(index, dead_sizes, dead_fate=lambda accepted: accepted + TIMEOUT + LATE_AFTER)
    await run.round(2, LEAVE_24, young_gap=TRAIN_GAP, train_before=TRAIN_BEFORE)
    await run.every_tag()
    await run.finish()
