import bisect
import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from cocotb_top_errors import (ONE_POSTED_HEADER, WChannel, contain_status, deadline_of, expected_detection, fill,
                               measure_write_answers, release_containment, spend_posted_credit, start_stalled_write,
                               trickle_posted_credits, w_refused, write_answer_errors, write_deadlines)
from env.link_model import LinkConfig
from env.ltssm import LtssmDelays, signal_bit
from env.tlp import CFGWR0, ERR_FATAL, IOWR, MSG_ROUTE_RC, decode, msg_tlp
from model.refmodel import OKAY, SLVERR, WIN_IO, Window, contained_write_answers
from model.rules import read_bytes_wanted
from model.scoreboard import ContainmentChecker
from tb import CLOCK_PS, DEVICE_ID, HOST_BUFFER, MEM_WINDOW, Testbench, measure

TIMEOUT = 3000
ANSWER_MARGIN = ContainmentChecker.ANSWER_MARGIN
TRIGGER_BUDGET = ContainmentChecker.TRIGGER_BUDGET
RECEIVE_STAGES = 7            # lrc_dl_rx 4 and lrc_rx_tl 3 in the latency budget
LANES = 64
ALL_ONES = (1 << 512) - 1
SMALLEST_RANGE = 0x1          # Device Control 2 completion timeout value of 39,975 cycles
SMALLEST_TIMEOUT = 39975
HOST_DELAY = 400              # cycles the host holds W back after the AW of a write the block then refuses
IO_WINDOW = 0x7000_0000
IO_TARGET = 0x1000
NP_WRITE_TAGS = 8
STREAM_BASE = HOST_BUFFER + 0x80000
PROBE_ID = 0x77               # read outstanding at the trigger, far from its own timeout

# The link stays up this long after the disable request, so that TLPs sent
# after the trigger still reach the pins and must be dropped by the block.
SLOW_DISABLE = LtssmDelays(disable=300)


def edge_cycle():
    """Index of the rising edge at the current simulation time, as LinkDriver counts them."""
    return int(get_sim_time("ps")) // CLOCK_PS


# PORT WATCH
@dataclass
class Beat:
    presented: int
    accepted: int
    axi_id: int
    resp: int
    data: int = 0
    last: bool = False


class PortWatch:
    """Pins that containment acts on, sampled at every rising edge."""

    def __init__(self, tb):
        self.tb = tb
        self.disable_rises = []
        self.link_falls = []
        self.r_beats = []
        self.b_answers = []
        self.w_beats = []             # edge of every W handshake
        self._r_presented = None
        self._b_presented = None
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        disable = signal_bit(dut.link_disable_req, default=1)
        up = signal_bit(dut.link_up)
        while True:
            await RisingEdge(dut.clk)
            cycle = edge_cycle()
            level = signal_bit(dut.link_disable_req, default=disable)
            if level and not disable:
                self.disable_rises.append(cycle)
            disable = level
            link = signal_bit(dut.link_up, default=up)
            if up and not link:
                self.link_falls.append(cycle)
            up = link

            if signal_bit(dut.s_axi_wvalid) and signal_bit(dut.s_axi_wready):
                self.w_beats.append(cycle)
            if signal_bit(dut.s_axi_rvalid):
                if self._r_presented is None:
                    self._r_presented = cycle
                if signal_bit(dut.s_axi_rready):
                    self.r_beats.append(Beat(self._r_presented, cycle, int(dut.s_axi_rid.value),
                                             int(dut.s_axi_rresp.value), int(dut.s_axi_rdata.value),
                                             bool(signal_bit(dut.s_axi_rlast))))
                    self._r_presented = None
            if signal_bit(dut.s_axi_bvalid):
                if self._b_presented is None:
                    self._b_presented = cycle
                if signal_bit(dut.s_axi_bready):
                    self.b_answers.append(Beat(self._b_presented, cycle, int(dut.s_axi_bid.value),
                                               int(dut.s_axi_bresp.value)))
                    self._b_presented = None

    def rise_after(self, cycle):
        return next((rise for rise in self.disable_rises if rise >= cycle), None)


class ReadyControl:
    """RREADY of the CPU port: open, held low, or high one cycle in eight."""

    def __init__(self, tb, period=8):
        self.tb = tb
        self.period = period
        self.mode = "open"
        cocotb.start_soon(self._run())

    async def _run(self):
        count = 0
        while True:
            count += 1
            if self.mode == "hold":
                held = True
            elif self.mode == "throttle":
                held = count % self.period != 0
            else:
                held = False
            self.tb.cpu.hold("r", held)
            await RisingEdge(self.tb.dut.clk)


def rx_end(tb, raw, since=0):
    """Edge at which the root port sampled the last beat of a TLP sent by the device."""
    return next((cycle for cycle, info in tb.driver.rx_ends
                 if cycle >= since and info and info[0] == "tlp" and info[3] == raw), None)


async def wait_rx_end(tb, raw, since, cycles=2000):
    await tb.wait_for(lambda: rx_end(tb, raw, since) is not None, cycles, "TLP on link_rx")
    return rx_end(tb, raw, since)


# SPLIT READ CONTAINED MID-BURST
def burst_errors(beats, expected, contained, late_from, bound):
    """Beats of one read burst against the device data and the containment point.

    A beat fed by a completion sent after the disable request rose (index
    late_from on) is never OKAY, and after the first failed beat every beat is
    SLVERR with all-ones data. An OKAY beat presented after the disable request
    is logged only, because its completion arrived before the trigger.
    """
    errors = []
    if contained is None:
        errors.append("link_disable_req never rose during the burst")
        contained = beats[-1].accepted if beats else 0
    count = len(expected) // LANES
    if len(beats) != count:
        errors.append(f"{len(beats)} R beats, expected {count}")
    lasts = [index for index, beat in enumerate(beats) if beat.last]
    if lasts != [len(beats) - 1]:
        errors.append(f"RLAST on beats {lasts} of {len(beats)}")
    failed = next((index for index, beat in enumerate(beats) if beat.resp != OKAY), None)
    if failed is None:
        errors.append("every beat OKAY although the port was contained mid-burst")
    for index, beat in enumerate(beats):
        what = f"beat {index} (presented {beat.presented}, accepted {beat.accepted})"
        if beat.resp == OKAY:
            want = int.from_bytes(expected[LANES * index:LANES * (index + 1)], "little")
            if beat.data != want:
                errors.append(f"{what} OKAY with data other than the device's bytes at its position")
            if failed is not None and index > failed:
                errors.append(f"{what} OKAY after failed beat {failed}")
            if beat.presented > contained:
                cocotb.log.info("%s OKAY, presented %d cycles after the disable request", what,
                                beat.presented - contained)
            if index >= late_from:
                errors.append(f"{what} OKAY with data of a completion sent after containment")
        elif beat.resp == SLVERR:
            if beat.data != ALL_ONES:
                errors.append(f"{what} SLVERR without all-ones data")
        else:
            errors.append(f"{what} resp {beat.resp}")
    if beats and beats[-1].accepted > bound:
        errors.append(f"burst ended at {beats[-1].accepted}, bound {bound}")
    return errors


class SplitRead:
    """A 512-byte CPU read that leaves as four MRd of 128 bytes, each with its own tag."""

    SIZE = 512
    AXI_ID = 3

    def __init__(self, tb, watch, offset, seed):
        self.tb = tb
        self.watch = watch
        self.address = MEM_WINDOW + offset
        self.data = fill(seed, self.SIZE)
        tb.set_device_bytes(tb.outbound.decode(self.address).address, self.data)
        self.mrds = []
        self.task = None
        self.ar_cycle = None

    async def issue(self):
        tb = self.tb
        tb.port.swallowed.clear()
        ars = len(tb.monitor.ar_cycles)
        self.task = cocotb.start_soon(tb.cpu.read(self.address, self.SIZE, axi_id=self.AXI_ID))
        await tb.wait_for(lambda: len(tb.port.swallowed) >= 4, 4000, "four MRd of the split read")
        self.mrds = sorted((raw for _, raw in tb.port.swallowed), key=lambda raw: decode(raw).address)
        self.ar_cycle = tb.monitor.ar_cycles[ars][0]
        base = tb.outbound.decode(self.address).address
        for index, raw in enumerate(self.mrds):
            wanted = read_bytes_wanted(decode(raw))
            assert wanted == list(range(base + 128 * index, base + 128 * (index + 1))), \
                f"MRd {index} covers {wanted[0]:#x}..{wanted[-1]:#x}, not its own 128-byte block"
        tags = {decode(raw).tag for raw in self.mrds}
        assert len(tags) == 4, f"tags {sorted(tags)} of the split read are not distinct"

    def complete(self, index):
        self.tb.complete_request(self.mrds[index], lambda a: self.tb.device_bytes(a, 1)[0])

    def beats(self):
        return [beat for beat in self.watch.r_beats if beat.axi_id == self.AXI_ID and beat.accepted > self.ar_cycle]

    async def finish(self, contained, late_from):
        result = await self.tb.within(self.task, TIMEOUT + 2000, "split read answered")
        bound = self.ar_cycle + TIMEOUT + ANSWER_MARGIN
        errors = burst_errors(self.beats(), self.data, contained, late_from, bound)
        if contained is not None and contained > self.ar_cycle + TIMEOUT - 2 * ANSWER_MARGIN:
            errors.append(f"disable request at AR + {contained - self.ar_cycle}, near the read's own timeout, "
                          "so the stimulus missed the burst")
        if result.resp != SLVERR:
            errors.append(f"burst resp {int(result.resp)}, expected SLVERR")
        if errors:
            errors.append("beats (resp, presented, accepted): "
                          + ", ".join(f"({b.resp}, {b.presented}, {b.accepted})" for b in self.beats())
                          + f", disable request at {contained}")
        return errors


async def contained_bring_up(dut):
    tb = Testbench(dut, ltssm=SLOW_DISABLE)
    await tb.bring_up(mps_code=1, timeout_cycles=TIMEOUT)
    tb.watch_answers()
    tb.port.swallow_requests = True
    tb.driver.log_rx_ends = True
    return tb, PortWatch(tb), ReadyControl(tb)


async def first_beat_taken(tb, split):
    await tb.wait_for(lambda: split.beats(), 4000, "first R beat of the split read")


async def send_late(tb, split, watch, first, start):
    """Completions of the tags from first on, sent once the disable request is up.

    Without containment they are sent when the burst stops, so that it ends and
    its beats can be checked.
    """
    def stopped():
        return watch.rise_after(start) is not None or split.task.done() or \
            (split.beats() and tb.cycle - split.beats()[-1].accepted > 200)

    await tb.wait_for(stopped, 4000, "link_disable_req or a stop of the burst")
    contained = watch.rise_after(start)
    for index in range(first, 4):
        split.complete(index)
    return contained


async def after_contain(tb, release=True):
    status = await contain_status(tb)
    errors = []
    if not status & tb.reg("LRC_CONTAIN_STA_ACTIVE"):
        errors.append(f"no containment: CONTAIN_STATUS {status:#x}")
    if release and status & tb.reg("LRC_CONTAIN_STA_ACTIVE"):
        await release_containment(tb)
        await tb.link_active(40000)
        tb.port.swallow_requests = True
    return status, errors


def half_sent_errors(split, contained):
    """The burst must be under way on R, and not finished, when the disable request rises."""
    taken = [beat for beat in split.beats() if beat.accepted <= contained]
    if not 0 < len(taken) < SplitRead.SIZE // LANES:
        return [f"{len(taken)} beats taken by the disable request at {contained}, so the burst was not half sent"]
    return []


@cocotb.test()
async def contain_split_read_err_fatal(dut):
    """ERR_FATAL with a 512-byte read split over four tags.

    In the first round the device has completed two tags. In the second it has
    completed all four and R, throttled, is half way through the burst.
    """
    tb, watch, ready = await contained_bring_up(dut)
    errors = []
    for round_, completed in enumerate((2, 4)):
        split = SplitRead(tb, watch, 0x4000 + 0x1000 * round_, 31 + round_)
        await split.issue()
        ready.mode = "throttle"
        for index in range(completed):
            split.complete(index)
        if completed == 4:
            await first_beat_taken(tb, split)
        else:
            await tb.cycles(100)
        tb.log.info("round %d: %d tags completed, %d R beats taken before ERR_FATAL", round_, completed,
                    len(split.beats()))
        start = tb.cycle
        tb.device_send(msg_tlp(ERR_FATAL, requester_id=DEVICE_ID, routing=MSG_ROUTE_RC))
        contained = await send_late(tb, split, watch, completed, start)
        ready.mode = "open"
        more = await split.finish(contained, late_from=2 * completed)
        if completed == 4 and contained is not None:
            more += half_sent_errors(split, contained)
        status, contain = await after_contain(tb)
        more += contain
        if not status & tb.reg("LRC_CONTAIN_STA_CAUSE_MESSAGE"):
            more.append(f"CONTAIN_STATUS {status:#x} without CAUSE_MESSAGE")
        errors += [f"round {round_}: {e}" for e in more]
    tb.measure_answers("contain_split_read_err_fatal", TIMEOUT, ("read",))
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


@cocotb.test()
async def contain_split_read_ring_ecc(dut):
    """An uncorrectable completion ring line in the middle of a 512-byte burst."""
    tb, watch, ready = await contained_bring_up(dut)
    ram = tb.reg("LRC_RAM_CPL_RING")
    split = SplitRead(tb, watch, 0x4000, 32)
    await split.issue()
    ready.mode = "throttle"

    # The last tag completes first, so the damaged line holds the last beats
    # and is read back from the ring after the clean beats of the other tags.
    await tb.write_reg("LRC_ECC_INJECT", tb.reg("LRC_ECC_INJECT_DOUBLE"), ram)
    start = tb.cycle
    split.complete(3)
    await tb.cycles(60)
    for index in (0, 1, 2):
        split.complete(index)
    contained = await send_late(tb, split, watch, 4, start)
    ready.mode = "open"
    errors = await split.finish(contained, late_from=8)
    if contained is not None:
        errors += half_sent_errors(split, contained)
    tb.log.info("beats (resp, presented, accepted) %s, disable request at %s",
                [(beat.resp, beat.presented, beat.accepted) for beat in split.beats()], contained)
    ecc = await tb.read_reg("LRC_ECC_STATUS", ram)
    if not ecc & tb.reg("LRC_ECC_STATUS_UNCORRECTABLE"):
        errors.append(f"ECC_STATUS(3) {ecc:#x} without UNCORRECTABLE")
    status, more = await after_contain(tb)
    errors += more
    if not status & tb.reg("LRC_CONTAIN_STA_CAUSE_FATAL"):
        errors.append(f"CONTAIN_STATUS {status:#x} without CAUSE_FATAL")
    tb.measure_answers("contain_split_read_ring_ecc", TIMEOUT, ("read",))
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


@cocotb.test()
async def contain_split_read_cpl_at_trigger(dut):
    """A completion of the third tag arrives as ERR_FATAL triggers containment mid-burst.

    The first round ends the completion in the same beat as ERR_FATAL, so both
    leave the receive stages together. The second ends it on link_rx in the
    detection cycle of ERR_FATAL.
    """
    tb, watch, ready = await contained_bring_up(dut)
    errors = []
    for round_, offset in enumerate((0, RECEIVE_STAGES)):
        split = SplitRead(tb, watch, 0x4000 + 0x1000 * round_, 33 + round_)
        await split.issue()
        ready.mode = "throttle"
        split.complete(0)
        split.complete(1)
        await tb.cycles(100)
        start = tb.cycle
        fatal = msg_tlp(ERR_FATAL, requester_id=DEVICE_ID, routing=MSG_ROUTE_RC)
        third = split.mrds[2]
        if offset == 0:
            # completion first: its 37 DWs and the message's 6 end in one beat
            split.complete(2)
            tb.device_send(fatal)
        else:
            tb.device_send(fatal)
            end = await wait_rx_end(tb, fatal, start)
            await tb.wait_for(lambda: tb.cycle >= end + offset - 4, 400, "cycle to send the completion")
            split.complete(2)
        fatal_end = await wait_rx_end(tb, fatal, start)
        completions = [raw for _, raw in tb.port.direct_requests if decode(raw).is_cpl
                       and decode(raw).tag == decode(third).tag]
        third_end = await wait_rx_end(tb, completions[-1], start)
        tb.log.info("round %d: ERR_FATAL ends at %d, third completion at %d (offset %d, wanted %d)",
                    round_, fatal_end, third_end, third_end - fatal_end, offset)
        if abs(third_end - fatal_end - offset) > 1:
            errors.append(f"round {round_}: completion ended {third_end - fatal_end} cycles after ERR_FATAL, "
                          f"the stimulus wanted {offset}")
        contained = await send_late(tb, split, watch, 3, start)
        ready.mode = "open"
        errors += [f"round {round_}: {e}" for e in await split.finish(contained, late_from=6)]
        _, more = await after_contain(tb)
        errors += [f"round {round_}: {e}" for e in more]
    tb.measure_answers("contain_split_read_cpl_at_trigger", TIMEOUT, ("read",))
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


# ANSWER BOUND CORNERS
@cocotb.test()
async def write_deadline_4k_smallest_timeout(dut):
    """A 4 KB write behind the full W path at the 75 us range: B within AW + timeout + 64."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1)
    await tb.write_reg("LRC_CPL_TIMEOUT", 0)
    await tb.write_reg("LRC_CFG_DEVICE_CONTROL2", SMALLEST_RANGE << tb.reg("LRC_CFG_DEVCTL2_CTO_VALUE_SHIFT"))
    tb.watch_answers()

    # Credits come back at the rate that keeps the P queue head moving
    # (700 cycles at a 3,000-cycle timeout), so only the write deadline fires.
    period = SMALLEST_TIMEOUT * 700 // 3000
    tb.port.hold_credit.add("P")
    trickle = cocotb.start_soon(trickle_posted_credits(tb, period))
    writes = [cocotb.start_soon(tb.cpu.write(MEM_WINDOW + 0x100 * k, fill(k, 256), axi_id=k % 4))
              for k in range(160)]
    big = cocotb.start_soon(tb.cpu.write(MEM_WINDOW + 0x20000, fill(7, 4096), axi_id=7))
    for write in writes + [big]:
        await tb.within(write, 3 * SMALLEST_TIMEOUT + 40000, "write behind the full W path")

    tb.measure_answers("write_deadline_4k_smallest_timeout", SMALLEST_TIMEOUT)
    errors = []
    answered = [r for r in tb.responses.completed if r.kind == "write"]
    large = [r for r in answered if r.axi_id == 7]
    if not large:
        errors.append("the 4 KB write was never seen answered")
    else:
        waited = large[0].done_cycle - large[0].accept_cycle
        tb.log.info("4 KB write: AW at %d, B after %d cycles, resp %s", large[0].accept_cycle, waited,
                    large[0].responses)
        if waited > SMALLEST_TIMEOUT + ANSWER_MARGIN:
            errors.append(f"4 KB write answered {waited} cycles after its AW, bound {SMALLEST_TIMEOUT} + 64")
    late = [r for r in answered if r.done_cycle > r.accept_cycle + SMALLEST_TIMEOUT + ANSWER_MARGIN]
    if late:
        errors.append(f"{len(late)} writes answered after AW + {SMALLEST_TIMEOUT} + 64, first ID {late[0].axi_id} "
                      f"at {late[0].address:#x} after {late[0].done_cycle - late[0].accept_cycle} cycles")
    if not any(SLVERR in r.responses for r in answered):
        errors.append("no write was answered through containment")
    await tb.within(trickle, period + 2000, "credit trickle stopped")
    status = await contain_status(tb)
    if not status & tb.reg("LRC_CONTAIN_STA_CAUSE_DEADLINE"):
        errors.append(f"CONTAIN_STATUS {status:#x} without CAUSE_DEADLINE")
    tb.port.return_held_credits()
    if status & tb.reg("LRC_CONTAIN_STA_ACTIVE"):
        await release_containment(tb)
        await tb.link_active(40000)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


@cocotb.test()
async def timeout_answer_bound_single_beat_reads(dut):
    """Thirty-two 64-byte reads to a dead device, accepted back to back: each answered by AR + timeout + 64."""
    tb = Testbench(dut)
    await tb.bring_up(timeout_cycles=TIMEOUT)
    await tb.write_reg("LRC_STORM_THRESHOLD", 0)
    tb.port.swallow_requests = True
    reads = [cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x40 * k, 64, axi_id=k)) for k in range(32)]
    for read in reads:
        await tb.within(read, 2 * TIMEOUT + 4000, "read to a dead device")
    answered = sorted((r for r in tb.responses.completed if r.kind == "read"), key=lambda r: r.accept_cycle)
    tb.log.info("AR cycles %s", [r.accept_cycle - answered[0].accept_cycle for r in answered])
    tb.log.info("answers after AR + timeout %s", [r.done_cycle - r.accept_cycle - TIMEOUT for r in answered])
    errors = ContainmentChecker(TIMEOUT).check_answers(answered)
    finish(tb, errors)


async def add_io_window(tb):
    window = Window(WIN_IO, IO_WINDOW, IO_WINDOW + 0xFFF, IO_TARGET)
    tb.outbound.windows.append(window)
    await tb.program_window(len(tb.outbound.windows) - 1, window)


def np_writes_on_link(tb, since=0):
    return [(cycle, raw) for cycle, raw in tb.port.received[since:] if decode(raw).fmt_type in (CFGWR0, IOWR)]


@cocotb.test()
async def parked_np_write_tags_quarantined(dut):
    """All eight non-posted write tags quarantined: ECAM and I/O writes get SLVERR in time, never a TLP."""
    tb = Testbench(dut)
    await tb.bring_up(timeout_cycles=TIMEOUT)
    tb.watch_answers()
    await add_io_window(tb)

    # Eight quarantined tags reach the default quarantine limit, which would
    # contain the port and answer the parked writes through the drain.
    await tb.write_reg("LRC_STORM_THRESHOLD", 0)
    tb.port.swallow_requests = True
    quarantining = [cocotb.start_soon(tb.cpu.write(tb.ecam_address(1, 0, 0, 0x10 + 4 * (k % 6)),
                                                   (0x1000 * k).to_bytes(4, "little"), axi_id=16 + k, size=2))
                    for k in range(NP_WRITE_TAGS)]
    await tb.wait_for(lambda: len(np_writes_on_link(tb)) >= NP_WRITE_TAGS, 8000, "eight CfgWr at the device")
    for write in quarantining:
        result = await tb.within(write, TIMEOUT + 2000, "configuration write timing out")
        assert result.resp == SLVERR, f"timed-out configuration write resp {result.resp}"
    tags = sorted({decode(raw).tag for _, raw in np_writes_on_link(tb)})
    tb.log.info("quarantined write tags %s", tags)
    contain = await contain_status(tb)
    assert not contain & tb.reg("LRC_CONTAIN_STA_ACTIVE"), f"contained with the limit off: {contain:#x}"

    since = len(tb.port.received)
    aws = len(tb.monitor.aw_log)
    ecam = cocotb.start_soon(tb.cpu.write(tb.ecam_address(1, 0, 0, 0x3C), (0x5A).to_bytes(4, "little"),
                                          axi_id=40, size=2))
    io = cocotb.start_soon(tb.cpu.write(IO_WINDOW + 0x10, (0x1234).to_bytes(4, "little"), axi_id=41, size=2))
    await tb.wait_for(lambda: len(tb.monitor.aw_log) >= aws + 2, 400, "AW of the two parked writes")
    errors = []
    for task, name, axi_id in ((ecam, "ECAM", 40), (io, "I/O", 41)):
        accepted = next(cycle for cycle, aid, _ in tb.monitor.aw_log[aws:] if aid == axi_id)
        bound = accepted + TIMEOUT + ANSWER_MARGIN
        try:
            result = await tb.within(task, bound + 400 - tb.cycle, f"parked {name} write answered")
        except AssertionError as error:
            errors.append(f"{name} write accepted at {accepted}: {error} (bound {bound})")
            continue
        answer = next(cycle for cycle, aid, _ in tb.monitor.b_log if aid == axi_id)
        if answer > bound:
            errors.append(f"{name} write answered {answer - accepted} cycles after its AW, bound {TIMEOUT} + 64")
        if result.resp != SLVERR:
            errors.append(f"{name} write resp {int(result.resp)}, expected SLVERR")
    tb.measure_answers("parked_np_write_tags_quarantined", TIMEOUT)
    errors += tb.late_answers("write", TIMEOUT)
    await tb.cycles(2 * TIMEOUT)
    leaked = np_writes_on_link(tb, since)
    if leaked:
        errors.append(f"{len(leaked)} parked writes reached the link, first at cycle {leaked[0][0]}")
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


# TRIGGER LATENCY
class DeviceStream:
    """Four-byte device writes to fresh host addresses, one every other cycle."""

    def __init__(self, tb, first=0):
        self.tb = tb
        self.sent = []
        self.running = False
        self.index = first

    def start(self):
        self.running = True
        cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    async def _run(self):
        while self.running:
            address = STREAM_BASE + 4 * self.index
            self.sent.append((address, self.tb.device_write(address, self.index.to_bytes(4, "little"))))
            self.index += 1
            await self.tb.cycles(2)

    def first_drop(self):
        """End cycle of the first stream TLP that never reached the host, and any delivered after it."""
        landed = set()
        for write in self.tb.host.writes:
            landed.update(write.data)
        ended = [(rx_end(self.tb, raw), address) for address, raw in self.sent]
        ended = sorted((cycle, address) for cycle, address in ended if cycle is not None)
        dropped = [cycle for cycle, address in ended if address not in landed]
        if not dropped:
            return None, []
        after = [(cycle, address) for cycle, address in ended if cycle > dropped[0] and address in landed]
        return dropped[0], after


class TriggerRun:
    """Detection against the disable request, the first dropped TLP and the first SLVERR answer."""

    def __init__(self, tb, watch, name):
        self.tb = tb
        self.watch = watch
        self.name = name
        self.stream = DeviceStream(tb)
        self.probe = None
        self.probe_cycle = None

    async def open(self):
        """A read the device never answers and device writes, from now until after the trigger."""
        tb = self.tb
        ars = len(tb.monitor.ar_cycles)
        self.probe = cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0xF000, 64, axi_id=PROBE_ID))
        await tb.wait_for(lambda: len(tb.monitor.ar_cycles) > ars, 400, "AR of the probe read")
        self.probe_cycle = tb.monitor.ar_cycles[ars][0]
        self.stream.start()

    async def close(self, detection, cause):
        tb = self.tb
        errors = []
        await tb.wait_for(lambda: self.watch.rise_after(detection - 100) is not None, 2000,
                          f"{self.name}: link_disable_req")
        disable = self.watch.rise_after(detection - 100)
        await tb.cycles(SLOW_DISABLE.disable + 100)
        self.stream.stop()
        await tb.within(self.probe, TIMEOUT + 2000, f"{self.name}: probe read answered")
        await tb.wait_for(lambda: tb.host.idle(), 4000, f"{self.name}: host idle")
        await tb.cycles(200)

        measure(tb.log, f"contain_{self.name}_disable", disable - detection, "cycles", f"<= {TRIGGER_BUDGET}")
        if disable - detection > TRIGGER_BUDGET:
            errors.append(f"{self.name}: link_disable_req {disable - detection} cycles after detection at "
                          f"{detection}, budget {TRIGGER_BUDGET}")
        dropped, after = self.stream.first_drop()
        if dropped is None:
            tb.log.info("%s: no device write was dropped, so no drop figure", self.name)
        else:
            measure(tb.log, f"contain_{self.name}_drop", dropped - detection, "cycles", "report")
        if after:
            errors.append(f"{self.name}: device write ending at {after[0][0]} reached the host after the one "
                          f"ending at {dropped} was dropped")
        probe = [beat for beat in self.watch.r_beats
                 if beat.axi_id == PROBE_ID and beat.accepted > self.probe_cycle]
        if not probe or probe[0].resp != SLVERR or probe[0].data != ALL_ONES:
            errors.append(f"{self.name}: probe read answered {probe[:1]}, expected SLVERR with all-ones")
        else:
            measure(tb.log, f"contain_{self.name}_slverr", probe[0].presented - detection, "cycles", "report")
        status = await contain_status(tb)
        if not status & tb.reg("LRC_CONTAIN_STA_ACTIVE"):
            errors.append(f"{self.name}: CONTAIN_STATUS {status:#x} not active")
        if cause and not status & tb.reg(cause):
            errors.append(f"{self.name}: CONTAIN_STATUS {status:#x} without {cause}")
        tb.log.info("%s: detection %d, disable %d, first drop %s", self.name, detection, disable, dropped)
        return errors


async def trigger_bring_up(dut, swallow=True):
    tb = Testbench(dut, ltssm=SLOW_DISABLE)
    await tb.bring_up(mps_code=1, timeout_cycles=TIMEOUT)
    tb.port.swallow_requests = swallow
    tb.driver.log_rx_ends = True
    return tb, PortWatch(tb)


def finish(tb, errors):
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


@cocotb.test()
async def trigger_latency_err_fatal(dut):
    """ERR_FATAL: detection is its last beat on link_rx plus the receive stages."""
    tb, watch = await trigger_bring_up(dut)
    run = TriggerRun(tb, watch, "err_fatal")
    await run.open()
    await tb.cycles(60)
    fatal = msg_tlp(ERR_FATAL, requester_id=DEVICE_ID, routing=MSG_ROUTE_RC)
    start = tb.cycle
    tb.device_send(fatal)
    detection = await wait_rx_end(tb, fatal, start) + RECEIVE_STAGES
    finish(tb, await run.close(detection, "LRC_CONTAIN_STA_CAUSE_MESSAGE"))


@cocotb.test()
async def trigger_latency_uncorrectable(dut):
    """Uncorrectable error in the transmit posted data: detection is the W handshake of the damaged beat."""
    tb, watch = await trigger_bring_up(dut)
    run = TriggerRun(tb, watch, "uncorrectable")
    await run.open()
    await tb.write_reg("LRC_ECC_INJECT", tb.reg("LRC_ECC_INJECT_DOUBLE"), tb.reg("LRC_RAM_TX_POSTED"))
    await tb.cycles(40)
    beats = len(watch.w_beats)
    write = cocotb.start_soon(tb.cpu.write(MEM_WINDOW + 0x800, fill(40, 64), axi_id=2))
    await tb.wait_for(lambda: len(watch.w_beats) > beats, 400, "W beat of the damaged write")
    detection = watch.w_beats[beats]
    errors = await run.close(detection, "LRC_CONTAIN_STA_CAUSE_FATAL")
    await tb.within(write, 400, "damaged write answered")
    finish(tb, errors)


def log_timeout_answers(tb, watch, first, count):
    """When each timed-out read was answered, against its AR plus the timeout."""
    for cycle, axi_id, _ in tb.monitor.ar_cycles[first:first + count]:
        answer = next((beat for beat in watch.r_beats if beat.axi_id == axi_id and beat.accepted > cycle), None)
        if answer is not None:
            tb.log.info("read ID %#x: AR at %d, resp %d presented at AR + timeout + %d", axi_id, cycle,
                        answer.resp, answer.presented - cycle - TIMEOUT)


@cocotb.test()
async def trigger_latency_storm(dut):
    """Timeout storm of reads held for NP credit: detection is the due cycle of the eighth timeout."""
    tb, watch = await trigger_bring_up(dut, swallow=False)
    threshold = await tb.read_reg("LRC_STORM_THRESHOLD")
    await tb.within(tb.cpu.read(MEM_WINDOW, 64), 20000, "warm-up read")
    tb.port.hold_credit.add("NP")
    for _ in range(tb.link.config.advertise["NP"][0]):
        await tb.within(tb.cpu.read(MEM_WINDOW + 0x100, 4), 20000, "read using up NP credits")

    # Reads still queued at their timeout are cancelled, so no tag is quarantined.
    ars = len(tb.monitor.ar_cycles)
    stuck = [cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x200 + 0x40 * k, 64, axi_id=8 + k))
             for k in range(threshold)]
    await tb.wait_for(lambda: len(tb.monitor.ar_cycles) >= ars + threshold, 400, "AR of the stuck reads")
    detection = max(cycle for cycle, _, _ in tb.monitor.ar_cycles[ars:ars + threshold]) + TIMEOUT
    run = TriggerRun(tb, watch, "storm")
    await tb.wait_for(lambda: tb.cycle >= detection - 150, TIMEOUT, "shortly before the storm")
    await run.open()
    errors = await run.close(detection, "LRC_CONTAIN_STA_CAUSE_STORM")
    for read in stuck:
        await tb.within(read, 400, "stuck read answered")
    log_timeout_answers(tb, watch, ars, threshold)
    tb.port.return_held_credits()
    finish(tb, errors)


@cocotb.test()
async def trigger_latency_quarantine(dut):
    """Quarantine limit with timeouts spaced past the storm window: detection is the eighth timeout."""
    tb, watch = await trigger_bring_up(dut)
    threshold = await tb.read_reg("LRC_STORM_THRESHOLD")
    await tb.write_reg("LRC_STORM_WINDOW", 200)
    ars = len(tb.monitor.ar_cycles)
    reads = []
    for k in range(threshold):
        reads.append(cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x200 + 0x40 * k, 64, axi_id=8 + k)))
        await tb.cycles(400)
    await tb.wait_for(lambda: len(tb.monitor.ar_cycles) >= ars + threshold, 400, "AR of the dead reads")
    detection = tb.monitor.ar_cycles[ars + threshold - 1][0] + TIMEOUT
    run = TriggerRun(tb, watch, "quarantine")
    await tb.wait_for(lambda: tb.cycle >= detection - 150, TIMEOUT, "shortly before the last timeout")
    await run.open()
    errors = await run.close(detection, "LRC_CONTAIN_STA_CAUSE_STORM")
    for read in reads:
        await tb.within(read, 400, "dead read answered")
    log_timeout_answers(tb, watch, ars, threshold)
    finish(tb, errors)


@cocotb.test()
async def trigger_latency_surprise_down(dut):
    """Surprise down: detection is the first edge that samples link_up low."""
    tb, watch = await trigger_bring_up(dut)
    run = TriggerRun(tb, watch, "surprise_down")
    await run.open()
    await tb.cycles(60)
    falls = len(watch.link_falls)
    tb.driver.ltssm.surprise_down()
    await tb.wait_for(lambda: len(watch.link_falls) > falls, 20, "link_up low")
    finish(tb, await run.close(watch.link_falls[falls], "LRC_CONTAIN_STA_CAUSE_FATAL"))


@cocotb.test()
async def trigger_latency_write_deadline(dut):
    """AW deadline of a write whose W data the block refuses: detection is the write's deadline.

    The device advertises one posted header and withholds its credits. The
    write has 256 beats of 16 bytes, each its own MWr, so the P queue is full
    early in the burst, and its deadline, brought forward by its 256 beats,
    comes long before the P queue head timer. The host holds the W data back
    for a while after the AW, which moves the deadline later by as many cycles.
    """
    tb = Testbench(dut, link_config=LinkConfig(name="device", advertise=ONE_POSTED_HEADER), ltssm=SLOW_DISABLE)
    await tb.bring_up(mps_code=1, timeout_cycles=TIMEOUT)
    tb.port.swallow_requests = True
    tb.driver.log_rx_ends = True
    watch = PortWatch(tb)
    tb.watch_answers()
    channel = WChannel(tb)
    since = tb.cycle
    errors = []
    await spend_posted_credit(tb)
    blocked, accepted = await start_stalled_write(tb, MEM_WINDOW + 0x1000, 5, 21, HOST_DELAY)
    await w_refused(tb, channel)
    stalled = deadline_of(write_deadlines(tb, channel, TIMEOUT), accepted)
    detection = stalled.due
    if stalled.paused < HOST_DELAY:
        errors.append(f"{stalled.paused} paused cycles, fewer than the {HOST_DELAY} the host held W back")
    tb.log.info("stalled write: AW at %d, %d beats counted, %d paused, deadline %d", accepted, stalled.counted,
                stalled.paused, detection)

    run = TriggerRun(tb, watch, "write_deadline")
    await tb.wait_for(lambda: tb.cycle >= detection - 150, TIMEOUT, "shortly before the deadline")
    await run.open()
    errors += await run.close(detection, "LRC_CONTAIN_STA_CAUSE_DEADLINE")
    disable = watch.rise_after(since)
    if disable < detection:
        errors.append(f"link_disable_req at {disable}, before the deadline at {detection}")
    result = await tb.within(blocked, 2000, "refused write answered")
    if result.resp != SLVERR:
        errors.append(f"refused write resp {int(result.resp)}, expected SLVERR")
    deadlines = write_deadlines(tb, channel, TIMEOUT)
    first = expected_detection(deadlines, since)
    if first is not deadline_of(deadlines, accepted) or first.due != detection:
        errors.append(f"first deadline to pass {first}, expected the refused write's at {detection}")
    status = await contain_status(tb)
    if status & tb.reg("LRC_CONTAIN_STA_CAUSE_FATAL"):
        errors.append(f"CONTAIN_STATUS {status:#x} with CAUSE_FATAL, so the P queue head timer fired too")
    tb.measure_answers("trigger_latency_write_deadline", TIMEOUT, ("read",))
    measure_write_answers(tb, "trigger_latency_write_deadline", deadlines, TIMEOUT, since)
    errors += write_answer_errors(tb, deadlines, TIMEOUT, since) + tb.late_answers("read", TIMEOUT)
    tb.port.return_held_credits()
    finish(tb, errors)


@cocotb.test()
async def trigger_latency_posted_progress(dut):
    """P queue head without credit: detection is the B of the write at the head plus the timeout."""
    tb, watch = await trigger_bring_up(dut)
    tb.port.hold_credit.add("P")
    hdr, data = tb.link.config.advertise["P"]
    count = min(hdr, data // 16)
    for k in range(count):
        await tb.within(tb.cpu.write(MEM_WINDOW + 0x100 * k, fill(k, 256), axi_id=k % 4), 4000,
                        "write using up posted credits")
    await tb.wait_for(lambda: len([1 for _, raw in tb.port.received if decode(raw).is_mem
                                   and decode(raw).has_data]) >= count, 8000, "writes on the link")
    bs = len(tb.monitor.b_log)
    head = await tb.within(tb.cpu.write(MEM_WINDOW + 0x10000, fill(99, 256), axi_id=6), 4000,
                           "write that heads the P queue")
    if head.resp != OKAY:
        raise AssertionError(f"head write resp {int(head.resp)}")
    detection = tb.monitor.b_log[bs][0] + TIMEOUT
    run = TriggerRun(tb, watch, "posted_progress")
    await tb.wait_for(lambda: tb.cycle >= detection - 150, TIMEOUT, "shortly before the head timer")
    await run.open()
    errors = await run.close(detection, None)
    tb.port.return_held_credits()
    finish(tb, errors)


# TRIGGERS BEHIND QUEUED ANSWERS
QUEUED = 40                   # one-beat answers waiting on R ahead of the expiring reads
QUEUED_ID = 0x20
QUEUED_BASE = MEM_WINDOW + 0x8000
QUEUE_LEAD = 200              # the queued reads are completed and R slowed this long before detection
HELD_PAST = 100               # R stays slow this long after detection
SLOW_PERIOD = 32              # RREADY high one cycle in this many when slow


class HostReady:
    """RREADY of the CPU port with every edge at which it was low."""

    def __init__(self, tb):
        self.tb = tb
        self.control = ReadyControl(tb, SLOW_PERIOD)
        self.low = []
        self.released = None
        cocotb.start_soon(self._sample())

    async def _sample(self):
        while True:
            await RisingEdge(self.tb.dut.clk)
            if not signal_bit(self.tb.dut.s_axi_rready, default=0):
                self.low.append(edge_cycle())

    def slow(self, mode):
        self.control.mode = mode

    def release(self):
        self.control.mode = "open"
        self.released = edge_cycle()

    def held_after(self, cycle):
        return len(self.low) - bisect.bisect_left(self.low, cycle)


async def issue_queued(tb):
    """One-beat reads on IDs of their own whose MRds the device keeps for now."""
    tb.port.swallowed.clear()
    for k in range(QUEUED):
        tb.set_device_bytes(tb.outbound.decode(QUEUED_BASE + 0x40 * k).address, fill(100 + k, 64))
    reads = [cocotb.start_soon(tb.cpu.read(QUEUED_BASE + 0x40 * k, 64, axi_id=QUEUED_ID + k)) for k in range(QUEUED)]
    await tb.wait_for(lambda: len(tb.port.swallowed) >= QUEUED, 4000, "MRd of the queued reads")
    return reads, [raw for _, raw in tb.port.swallowed[:QUEUED]]


async def complete_queued(tb, ready, mode, mrds, detection):
    """Slow R down and complete the queued reads, so that their answers wait ahead of the expiring reads."""
    await tb.wait_for(lambda: tb.cycle >= detection - QUEUE_LEAD, 2 * TIMEOUT, "time to queue the answers")
    ready.slow(mode)
    completions = [tb.complete_request_raw(raw, lambda a: tb.device_bytes(a, 1)[0]) for raw in mrds]
    end = await wait_rx_end(tb, completions[-1], 0, 1000)
    answered = sum(1 for r in tb.responses.completed if r.kind == "read" and r.axi_id >= QUEUED_ID
                   and r.axi_id < QUEUED_ID + QUEUED)
    tb.log.info("queued completions ended at %d, %d answers had left by then", end, answered)


def queued_errors(tb, first_cycle, detection):
    """Queued reads are OKAY with the device's bytes, or SLVERR with all-ones once contained."""
    errors = []
    counts = {OKAY: 0, SLVERR: 0}
    waiting = 0
    for k in range(QUEUED):
        answers = [r for r in tb.responses.completed
                   if r.kind == "read" and r.axi_id == QUEUED_ID + k and r.accept_cycle >= first_cycle]
        if len(answers) != 1:
            errors.append(f"queued read ID {QUEUED_ID + k:#x}: {len(answers)} answers")
            continue
        answer = answers[0]
        waiting += answer.done_cycle > detection
        resp = answer.responses[0] if answer.responses else None
        if resp == OKAY and answer.data[0] == int.from_bytes(fill(100 + k, 64), "little"):
            counts[OKAY] += 1
        elif resp == SLVERR and answer.data[0] == ALL_ONES:
            counts[SLVERR] += 1
        else:
            errors.append(f"queued read ID {QUEUED_ID + k:#x}: resp {resp} with other data")
    tb.log.info("queued reads: %d OKAY, %d SLVERR, %d still waiting at detection", counts[OKAY], counts[SLVERR],
                waiting)
    if waiting < 32:
        errors.append(f"only {waiting} queued answers were waiting at detection, so the stimulus missed the case")
    return errors


def bound_errors(tb, ready, first_cycle):
    """Every read accepted since first_cycle answered by AR + timeout + 64, not counting low RREADY.

    Each read has an ID of its own, so one answer per read shows that no read
    was answered twice.
    """
    errors = []
    reads = [r for r in tb.responses.completed if r.kind == "read" and r.accept_cycle >= first_cycle]
    reads += [r for r in tb.responses.outstanding() if r.kind == "read" and r.accept_cycle >= first_cycle]
    ids = [r.axi_id for r in reads]
    for axi_id in sorted({i for i in ids if ids.count(i) > 1}):
        errors.append(f"ID {axi_id:#x} has {ids.count(axi_id)} reads, so its answers cannot be told apart")
    for read in reads:
        held = ready.held_after(read.accept_cycle)
        if read.done_cycle is None:
            errors.append(f"read ID {read.axi_id:#x} accepted at {read.accept_cycle} never answered")
        elif read.done_cycle > read.accept_cycle + TIMEOUT + ANSWER_MARGIN + held:
            errors.append(f"read ID {read.axi_id:#x} accepted at {read.accept_cycle} answered at "
                          f"{read.done_cycle}, after AR + {TIMEOUT} + 64 + {held} cycles of low RREADY")
        elif len(read.responses) != read.beats:
            errors.append(f"read ID {read.axi_id:#x}: {len(read.responses)} beats for {read.beats}")
    answered = [r.done_cycle for r in reads if r.done_cycle is not None]
    if answered and ready.released is not None:
        tb.log.info("%d reads, last answer %d cycles after R was released", len(reads),
                    max(answered) - ready.released)
    return errors


async def queued_trigger_close(tb, watch, ready, run, detection, cause):
    await tb.wait_for(lambda: tb.cycle >= detection + HELD_PAST, 2 * TIMEOUT, "end of the slow R")
    tb.log.info("R released at %d, detection %d, disable request %s", tb.cycle, detection,
                watch.rise_after(detection - 100))
    ready.release()
    return await run.close(detection, cause)


def timed_out_errors(name, reads):
    errors = []
    for axi_id, read in reads:
        result = read.result()
        if result.resp != SLVERR or bytes(result.data) != b"\xff" * 64:
            errors.append(f"{name} read ID {axi_id}: resp {int(result.resp)}, expected SLVERR with all-ones")
    return errors


async def storm_queued(dut, mode, name):
    """Timeout storm of reads held for NP credit, with 40 answers waiting on a slow R ahead of them.

    Detection is the cycle the timeout of the eighth read is due, which is its AR
    handshake plus the programmed timeout, whatever the state of R. The device
    advertises exactly as many NP credits as the queued reads use.
    """
    advertise = {"P": (127, 2047), "NP": (QUEUED, 2047), "CPL": (0, 0)}
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=1, advertise=advertise), ltssm=SLOW_DISABLE)
    await tb.bring_up(mps_code=1, timeout_cycles=TIMEOUT)
    tb.port.swallow_requests = True
    tb.port.hold_credit.add("NP")
    tb.driver.log_rx_ends = True
    watch = PortWatch(tb)
    ready = HostReady(tb)
    threshold = await tb.read_reg("LRC_STORM_THRESHOLD")
    first_cycle = tb.cycle
    queued, mrds = await issue_queued(tb)

    # NP credits are used up, so these stay in the NP queue and are cancelled at their timeout
    ars = len(tb.monitor.ar_cycles)
    stuck = [cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x200 + 0x40 * k, 64, axi_id=8 + k))
             for k in range(threshold)]
    await tb.wait_for(lambda: len(tb.monitor.ar_cycles) >= ars + threshold, 400, "AR of the stuck reads")
    detection = max(cycle for cycle, _, _ in tb.monitor.ar_cycles[ars:ars + threshold]) + TIMEOUT
    await complete_queued(tb, ready, mode, mrds, detection)
    run = TriggerRun(tb, watch, name)
    await tb.wait_for(lambda: tb.cycle >= detection - 150, TIMEOUT, "shortly before the storm")
    await run.open()
    errors = await queued_trigger_close(tb, watch, ready, run, detection, "LRC_CONTAIN_STA_CAUSE_STORM")
    for read in stuck + queued:
        await tb.within(read, 2000, "read answered")
    errors += timed_out_errors("stuck", [(8 + k, read) for k, read in enumerate(stuck)])
    errors += queued_errors(tb, first_cycle, detection)
    errors += bound_errors(tb, ready, first_cycle)
    log_timeout_answers(tb, watch, ars, threshold)
    tb.port.return_held_credits()
    finish(tb, errors)


async def quarantine_queued(dut, mode, name):
    """Quarantine limit reached by a read whose timeout falls behind 40 answers waiting on a slow R.

    Seven reads to a device that never answers time out one by one with R
    free, 400 cycles apart against a STORM_WINDOW of 200. Then 40 reads and
    the eighth dead read are accepted, and the 40 are completed while R is
    slow. Detection is the cycle the eighth read's timeout is due, its AR
    handshake plus the programmed timeout.
    """
    tb, watch = await trigger_bring_up(dut)
    ready = HostReady(tb)
    threshold = await tb.read_reg("LRC_STORM_THRESHOLD")
    await tb.write_reg("LRC_STORM_WINDOW", 200)
    first_cycle = tb.cycle
    errors = []

    ars = len(tb.monitor.ar_cycles)
    dead = []
    for k in range(threshold - 1):
        dead.append(cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x200 + 0x40 * k, 64, axi_id=8 + k)))
        await tb.cycles(400)
    for read in dead:
        await tb.within(read, TIMEOUT + 2000, "dead read timing out with R free")
    status = await contain_status(tb)
    if status & tb.reg("LRC_CONTAIN_STA_ACTIVE"):
        errors.append(f"contained after {threshold - 1} quarantined tags: {status:#x}")

    queued, mrds = await issue_queued(tb)
    last_ar = len(tb.monitor.ar_cycles)
    last_id = 8 + threshold - 1
    last = cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x200 + 0x40 * (threshold - 1), 64, axi_id=last_id))
    await tb.wait_for(lambda: len(tb.monitor.ar_cycles) > last_ar, 400, "AR of the last dead read")
    detection = tb.monitor.ar_cycles[last_ar][0] + TIMEOUT
    await complete_queued(tb, ready, mode, mrds, detection)
    run = TriggerRun(tb, watch, name)
    await tb.wait_for(lambda: tb.cycle >= detection - 150, TIMEOUT, "shortly before the last timeout")
    await run.open()
    errors += await queued_trigger_close(tb, watch, ready, run, detection, "LRC_CONTAIN_STA_CAUSE_STORM")
    for read in queued + [last]:
        await tb.within(read, 2000, "read answered")
    errors += timed_out_errors("last dead", [(last_id, last)])
    errors += queued_errors(tb, first_cycle, detection)
    errors += bound_errors(tb, ready, first_cycle)
    log_timeout_answers(tb, watch, ars, threshold - 1)
    finish(tb, errors)


# WRITES HELD IN DECODE
DECODE_SEEDS = (11, 23, 37)
LONG_BASE = MEM_WINDOW + 0x40000
FILL_BASE = MEM_WINDOW + 0x60000
FILL_WAIT = 32                # cycles a filler's four W beats may take before the posted path counts as full


async def fill_posted_path(tb, channel):
    """256-byte writes on ID 0, one at a time, until the block refuses the W data of one."""
    fillers = []
    for index in range(128):
        wanted = len(channel.taken) + 4
        fillers.append(cocotb.start_soon(tb.cpu.write(FILL_BASE + 0x100 * index, fill(index, 256), axi_id=0)))
        for _ in range(FILL_WAIT):
            await RisingEdge(tb.dut.clk)
            if len(channel.taken) >= wanted:
                break
        if len(channel.taken) < wanted:
            tb.log.info("posted path full after %d fillers, %d W beats taken", index, len(channel.taken))
            return fillers
    raise AssertionError(f"{len(fillers)} fillers taken with posted credits withheld")


async def answer_fillers(tb, fillers):
    """Return held posted credits one at a time until every filler is answered."""
    while not all(filler.done() for filler in fillers):
        answered = sum(filler.done() for filler in fillers)
        await tb.wait_for(lambda: tb.port.held_credits, 4000, "a posted credit held by the device")
        tb.link.release(*tb.port.held_credits.pop(0))
        await tb.wait_for(lambda: sum(filler.done() for filler in fillers) > answered, 4000,
                          "a filler answered after a credit returned")
    wrong = [filler.result().resp for filler in fillers if filler.result().resp != OKAY]
    if wrong:
        raise AssertionError(f"fillers answered {wrong}")
    tb.log.info("every filler answered, %d held credits", len(tb.port.held_credits))


def b_presented(watch, request):
    return next((b.presented for b in watch.b_answers
                 if b.axi_id == request.axi_id and b.accepted == request.done_cycle), None)


async def write_deadline_aw_in_decode(dut, seed):
    """A short write stalled on refused W data with two 4 KB bursts accepted behind it, at the smallest timeout.

    The device advertises one posted header and withholds its credits, and
    256-byte writes fill the posted path until the block refuses the W data
    of one. Credits are then returned one at a time until every filler is
    answered, which moves the P queue head, so that only a write deadline can
    fire. The posted data store stays full, so the short write is held
    without its B and the long bursts are refused. The short write
    follows, then the long bursts. One 4 KB burst has 256 beats of 16 bytes
    and the other 64 full beats. The seed draws the short write's shape, the
    gap after its AW and the order of the long bursts.
    """
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=seed, advertise=ONE_POSTED_HEADER), seed=seed)
    rng = random.Random(seed)
    await tb.bring_up(mps_code=1)
    await tb.write_reg("LRC_CPL_TIMEOUT", 0)
    await tb.write_reg("LRC_CFG_DEVICE_CONTROL2", SMALLEST_RANGE << tb.reg("LRC_CFG_DEVCTL2_CTO_VALUE_SHIFT"))
    tb.watch_answers()
    watch = PortWatch(tb)
    channel = WChannel(tb)

    # W beats of every write queue in the AxiMaster, so that later AWs are not held behind them
    tb.cpu.master.write_if.w_channel.queue_occupancy_limit = -1
    short_size = rng.choice((4, 6))
    short_beats = rng.randint(1, 4)
    gap = rng.randrange(12)
    shapes = [(4, 2), (6, 3)]
    rng.shuffle(shapes)
    tb.log.info("short write %d beats of %d bytes, gap %d, long bursts %s", short_beats, 1 << short_size, gap,
                [f"ID {axi_id} size {1 << size}" for size, axi_id in shapes])

    start = tb.cycle
    tb.port.hold_credit.add("P")
    writes = await fill_posted_path(tb, channel)
    await answer_fillers(tb, writes)
    aws = len(tb.monitor.aw_log)
    writes.append(cocotb.start_soon(tb.cpu.write(MEM_WINDOW + 0x1000, fill(seed, short_beats << short_size),
                                                 axi_id=1, size=short_size)))
    await tb.wait_for(lambda: len(tb.monitor.aw_log) > aws, 400, "AW of the short write")
    await tb.cycles(gap)
    for index, (size, axi_id) in enumerate(shapes):
        writes.append(cocotb.start_soon(tb.cpu.write(LONG_BASE + 0x1000 * index, fill(seed + axi_id, 4096),
                                                     axi_id=axi_id, size=size)))
    await tb.wait_for(lambda: watch.rise_after(start) is not None, SMALLEST_TIMEOUT + 4000, "link_disable_req")
    for write in writes:
        await tb.within(write, 4000, "write answered after the disable request")
    deadlines = write_deadlines(tb, channel, SMALLEST_TIMEOUT)
    measure_write_answers(tb, f"write_deadline_aw_in_decode_s{seed}", deadlines, SMALLEST_TIMEOUT, start)

    errors = []
    disable = watch.rise_after(start)
    first = expected_detection(deadlines, start)
    accepted = tb.monitor.aw_log[aws:]
    tb.log.info("AW at %s, disable request at %d", [(cycle, axi_id) for cycle, axi_id, _ in accepted], disable)
    if first is None:
        errors.append(f"disable request at {disable} with no deadline passed")
    else:
        tb.log.info("first deadline %d of write ID %d accepted at %d, %d beats counted, %d paused", first.due,
                    first.request.axi_id, first.request.accept_cycle, first.counted, first.paused)
        if not first.due <= disable <= first.due + TRIGGER_BUDGET:
            errors.append(f"disable request at {disable}, first deadline {first.due}, budget {TRIGGER_BUDGET}")
    for axi_id in (1, 2, 3):
        answers = [b for b in watch.b_answers if b.axi_id == axi_id and b.accepted > start]
        aw = [cycle for cycle, aid, _ in accepted if aid == axi_id]
        if len(aw) != 1 or len(answers) != 1:
            errors.append(f"write ID {axi_id}: {len(aw)} AW and {len(answers)} B")
            continue
        tb.log.info("write ID %d: AW at %d, B after AW + timeout + %d, resp %d", axi_id, aw[0],
                    answers[0].accepted - aw[0] - SMALLEST_TIMEOUT, answers[0].resp)
    short = next((deadline for deadline in deadlines if deadline.request.axi_id == 1
                  and deadline.request.accept_cycle > start), None)
    if short is not None:
        if short.request.done_cycle is not None and short.request.done_cycle < disable:
            errors.append(f"short write answered at {short.request.done_cycle}, before the disable request")
        if short.request.responses != [SLVERR]:
            errors.append(f"short write answered {short.request.responses}, expected SLVERR")

    # The drain is raised with the disable request and acted on a cycle later
    drain = disable + 2
    for deadline in deadlines:
        request = deadline.request
        if request.accept_cycle > start and request.done_cycle is not None:
            presented = b_presented(watch, request)
            if request.responses[-1] not in contained_write_answers(presented, drain):
                errors.append(f"write ID {request.axi_id} at {request.address:#x} B {request.responses} presented "
                              f"at {presented}, drain at {drain}")
    errors += write_answer_errors(tb, deadlines, SMALLEST_TIMEOUT, start)
    status = await contain_status(tb)
    if not status & tb.reg("LRC_CONTAIN_STA_CAUSE_DEADLINE"):
        errors.append(f"CONTAIN_STATUS {status:#x} without CAUSE_DEADLINE")
    if status & tb.reg("LRC_CONTAIN_STA_CAUSE_FATAL"):
        errors.append(f"CONTAIN_STATUS {status:#x} with CAUSE_FATAL, so the P queue head timer fired too")
    tb.port.return_held_credits()
    if status & tb.reg("LRC_CONTAIN_STA_ACTIVE"):
        await release_containment(tb)
        await tb.link_active(40000)
    finish(tb, errors)


# W HELD AT THE HOST
HELD_SHAPES = (              # address, bytes, ID, AWSIZE (None for full beats)
    (MEM_WINDOW + 0x1000, 256, 5, None),
    (MEM_WINDOW + 0x3000, 64, 1, None),
    (MEM_WINDOW + 0x5000, 4096, 3, 4),
)


@cocotb.test()
async def write_deadline_w_held_by_host(dut):
    """W held at the host for twice the timeout: the write and two behind it are answered OKAY after their data.

    The writes behind the first are on other IDs, and the last has 256 beats
    of 16 bytes, so its deadline is brought forward by 488 cycles and only
    the pause keeps it from passing before its data. No containment and no
    error may follow.
    """
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1, timeout_cycles=TIMEOUT)
    tb.watch_answers()
    watch = PortWatch(tb)
    channel = WChannel(tb)
    tb.cpu.master.write_if.w_channel.queue_occupancy_limit = -1
    start = tb.cycle

    tb.cpu.hold("w", True)
    aws = len(tb.monitor.aw_log)
    writes = [cocotb.start_soon(tb.cpu.write(address, fill(50 + index, length), axi_id=axi_id, size=size))
              for index, (address, length, axi_id, size) in enumerate(HELD_SHAPES)]
    await tb.wait_for(lambda: len(tb.monitor.aw_log) >= aws + len(HELD_SHAPES), 400, "AW of every write")
    held_from = tb.monitor.aw_log[aws][0]
    await tb.wait_for(lambda: tb.cycle >= held_from + 2 * TIMEOUT, 2 * TIMEOUT + 100, "end of the hold")
    tb.cpu.hold("w", False)
    tb.log.info("AW at %s, W released at %d", [(cycle, axi_id) for cycle, axi_id, _ in tb.monitor.aw_log[aws:]],
                tb.cycle)

    errors = []
    for write, (address, _, axi_id, _) in zip(writes, HELD_SHAPES):
        result = await tb.within(write, 4000, "write answered after its W data")
        if result.resp != OKAY:
            errors.append(f"write ID {axi_id} at {address:#x} resp {int(result.resp)}, expected OKAY")
    deadlines = [deadline for deadline in write_deadlines(tb, channel, TIMEOUT)
                 if deadline.request.accept_cycle > start]
    for deadline in deadlines:
        request = deadline.request
        tb.log.info("write ID %d: AW at %d, %d beats counted, %d paused, last W at %s, B at %s", request.axi_id,
                    request.accept_cycle, deadline.counted, deadline.paused, deadline.last_w, request.done_cycle)
        if deadline.last_w is None or request.done_cycle is None or request.done_cycle <= deadline.last_w:
            errors.append(f"write ID {request.axi_id}: B at {request.done_cycle}, last W beat at {deadline.last_w}")
        if deadline.paused < TIMEOUT + ANSWER_MARGIN:
            errors.append(f"write ID {request.axi_id}: only {deadline.paused} paused cycles, so the hold missed "
                          "the case")
    errors += write_answer_errors(tb, deadlines, TIMEOUT, start)

    def delivered():
        return all(tb.device_bytes(tb.outbound.decode(address).address, length) == fill(50 + index, length)
                   for index, (address, length, _, _) in enumerate(HELD_SHAPES))

    await tb.wait_for(delivered, 2000, "written data at the device")
    disable = watch.rise_after(start)
    if disable is not None:
        errors.append(f"link_disable_req rose at {disable}")
    status = await contain_status(tb)
    if status:
        errors.append(f"CONTAIN_STATUS {status:#x}, expected clear")
    logged = await tb.read_reg("LRC_VSEC_ERR_STATUS")
    if logged:
        timeout = logged >> tb.reg("LRC_ERR_CPL_TIMEOUT") & 1
        errors.append(f"ERR_STATUS {logged:#x} (completion timeout {timeout}), expected clear")
    finish(tb, errors)


def register(name, body):
    async def test(dut):
        await body(dut)
    test.__name__ = test.__qualname__ = name
    globals()[name] = cocotb.test(name=name)(test)


for decode_seed in DECODE_SEEDS:
    register(f"write_deadline_aw_in_decode_s{decode_seed}",
             lambda dut, seed=decode_seed: write_deadline_aw_in_decode(dut, seed))
register("trigger_latency_storm_queued", lambda dut: storm_queued(dut, "hold", "storm_queued"))
register("trigger_latency_storm_queued_slow", lambda dut: storm_queued(dut, "throttle", "storm_queued_slow"))
register("trigger_latency_quarantine_queued", lambda dut: quarantine_queued(dut, "hold", "quarantine_queued"))
register("trigger_latency_quarantine_queued_slow",
         lambda dut: quarantine_queued(dut, "throttle", "quarantine_queued_slow"))
