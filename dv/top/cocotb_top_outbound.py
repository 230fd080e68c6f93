import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import AxiProt
from cocotbext.axi.axi_master import AxiReadRespCmd, AxiWriteRespCmd

from cocotb_top_contain import TRIGGER_BUDGET, PortWatch, edge_cycle
from cocotb_top_errors import contain_status, fill, trickle_posted_credits
from cocotb_top_timeout import data_of, quiet_errors
from env.link_model import LinkConfig
from env.ltssm import signal_bit
from env.tlp import CPL_CRS, cpl_tlp, decode, enabled_bytes
from model.refmodel import (BURST_INCR, BURST_WRAP, OKAY, SLVERR, ErrorExpectation, ReadAnswerModel,
                            beat_bytes, burst_addresses, burst_lanes, completion_timeout,
                            contained_write_answers, crs_read_value, crs_vendor_id_read, stored_timeout)
from tb import DEVICE_ID, MEM_WINDOW, Testbench

LANES = 64
SMALLEST_TIMEOUT = 1024
LATE = 3000                   # host delay of the W data
ERROR_KINDS = ("BAD_TLP", "BAD_DLLP", "REPLAY_TIMEOUT", "REPLAY_ROLLOVER", "RECEIVER", "CORRECTED_INT",
               "DL_PROTOCOL", "SURPRISE_DOWN", "POISONED", "FC_PROTOCOL", "CPL_TIMEOUT", "COMPLETER_ABORT",
               "UNEXPECTED_CPL", "RX_OVERFLOW", "MALFORMED", "ECRC", "UNSUPPORTED", "UNCORRECTABLE_INT")


# RAW BURSTS
def open_command(interface, axi_id, command):
    """Let the cocotbext-axi master wait for the response of a burst put on its channels by hand."""
    interface.in_flight_operations += 1
    interface._idle.clear()
    interface.active_id[axi_id] += 1
    interface.tag_context_manager.start_cmd(axi_id, command)


def address_beat(channel, prefix, axi_id, address, beats, size, burst):
    """An AW or AR beat with every field set, WRAP bursts included."""
    beat = channel._transaction_obj()
    fields = {"id": axi_id, "addr": address, "len": beats - 1, "size": size, "burst": burst, "lock": 0,
              "cache": 0b0011, "prot": AxiProt.NONSECURE, "qos": 0, "region": 0, "user": 0}
    for name, value in fields.items():
        setattr(beat, prefix + name, value)
    return beat


class RawWrite:
    """One write burst whose AW and W beats the test offers when it likes.

    The AxiMaster forms INCR beats only, so WRAP bursts and late W data are
    put on its channels here, and its B handler is told of the burst.
    """

    def __init__(self, tb, axi_id, address, size, beats, burst=BURST_INCR, seed=0):
        self.tb = tb
        self.axi_id = axi_id
        self.address = address
        self.size = size
        self.beats = beats
        self.burst = burst
        self.words = []
        self.strobes = []
        data = fill(seed, beats << size)
        position = 0
        for beat in burst_addresses(address, size, beats, burst):
            word = strobe = 0
            for byte in beat_bytes(beat, size):
                lane = byte % LANES
                word |= data[position] << (8 * lane)
                strobe |= 1 << lane
                position += 1
            self.words.append(word)
            self.strobes.append(strobe)

        self.event = Event()
        open_command(tb.cpu.master.write_if, axi_id, AxiWriteRespCmd(
            address, beats << size, size, beats, AxiProt.NONSECURE, [beats], self.event))

    async def send_address(self):
        channel = self.tb.cpu.master.write_if.aw_channel
        await channel.send(address_beat(channel, "aw", self.axi_id, self.address, self.beats, self.size,
                                        self.burst))

    async def send_data(self, first=0, count=None):
        channel = self.tb.cpu.master.write_if.w_channel
        last = self.beats if count is None else first + count
        for index in range(first, last):
            w = channel._transaction_obj()
            w.wdata = self.words[index]
            w.wstrb = self.strobes[index]
            w.wlast = int(index == self.beats - 1)
            w.wuser = 0
            await channel.send(w)

    async def response(self):
        await self.event.wait()
        return self.event.data

    def expected(self):
        return self.tb.outbound.expected_burst_bytes(self.address, self.size, self.beats, self.burst,
                                                     self.words, self.strobes)


class RawRead:
    """One read burst put on the AR channel as given, WRAP included."""

    def __init__(self, tb, axi_id, address, size, beats, burst=BURST_INCR):
        self.tb = tb
        self.axi_id = axi_id
        self.address = address
        self.size = size
        self.beats = beats
        self.burst = burst
        self.event = Event()
        open_command(tb.cpu.master.read_if, axi_id, AxiReadRespCmd(
            address, beats << size, size, beats, AxiProt.NONSECURE, [beats], self.event))

    async def send_address(self):
        channel = self.tb.cpu.master.read_if.ar_channel
        await channel.send(address_beat(channel, "ar", self.axi_id, self.address, self.beats, self.size,
                                        self.burst))

    async def done(self):
        await self.event.wait()

    def request(self):
        """The scoreboard entry of this read, with its R beats."""
        return next((request for request in self.tb.responses.completed if request.kind == "read"
                     and request.axi_id == self.axi_id and request.address == self.address), None)


# COMMON CHECKS
def error_bits(tb):
    return {kind: tb.reg(f"LRC_ERR_{kind}") for kind in ERROR_KINDS}


async def unprovoked_errors(tb, expectation=None):
    """ERR_STATUS against the error kinds the test provoked, none unless given."""
    status = await tb.read_reg("LRC_VSEC_ERR_STATUS")
    return (expectation or ErrorExpectation()).check_status(status, error_bits(tb))


async def containment_errors(tb, since):
    """No link disable request since the given cycle and CONTAIN_STATUS clear."""
    errors = [f"link_disable_req rose at {cycle}" for cycle, value in tb.disable_log if value and cycle > since]
    status = await contain_status(tb)
    if status:
        errors.append(f"CONTAIN_STATUS {status:#x}, expected clear")
    return errors


def memory_writes(tb, start):
    return [raw for _, raw in tb.port.received[start:] if decode(raw).is_mem and decode(raw).has_data]


async def settled_writes(tb, start, expected, cycles=2000):
    """MWrs since start once they cover the expected bytes, or after cycles without that."""
    def covered():
        seen = set()
        for raw in memory_writes(tb, start):
            seen.update(enabled_bytes(raw))
        return seen.issuperset(expected)

    for _ in range(cycles):
        if covered():
            break
        await RisingEdge(tb.dut.clk)
    await tb.cycles(40)
    return memory_writes(tb, start)


def write_errors(tb, name, tlps, expected):
    errors = tb.outbound.check_write_tlps(tlps, expected)
    if errors:
        shapes = [f"{decode(raw).address:#x}+{4 * decode(raw).payload_dw}" for raw in tlps]
        errors.append("MWrs: " + ", ".join(shapes))
    return [f"{name}: {error}" for error in errors]


def finish(tb, errors):
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


# WRAP WRITES AT A PAGE END
async def wrap_write(tb, name, address, size, beats, seed):
    """One WRAP write with every strobe and its W beats one per cycle, checked byte by byte at the device."""
    start = len(tb.port.received)
    write = RawWrite(tb, seed % 16, address, size, beats, BURST_WRAP, seed)
    cocotb.start_soon(write.send_address())
    cocotb.start_soon(write.send_data())
    result = await tb.within(write.response(), 4000, f"{name}: B")
    errors = []
    if result.resp != OKAY:
        errors.append(f"{name}: B resp {int(result.resp)}, expected OKAY")
    expected = write.expected()
    tlps = await settled_writes(tb, start, expected)
    errors += write_errors(tb, name, tlps, expected)
    return errors


@cocotb.test()
async def wrap_write_page_end(dut):
    """A 16-beat 64-byte WRAP write from 0x1F40 of a page wraps to 0x1C00 of the same page."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1)
    first = tb.cycle
    errors = await wrap_write(tb, "wrap 16 x 64 B", MEM_WINDOW + 0x3_1F40, 6, 16, 1)
    errors += await unprovoked_errors(tb)
    errors += await containment_errors(tb, first)
    finish(tb, errors)


# beats, size and start offset in the page, the wrap region ending at the page end
NARROW_WRAPS = ((2, 2, 0xFFC), (4, 3, 0xFE8), (8, 4, 0xFD0), (16, 2, 0xFE4), (16, 5, 0xF60), (2, 6, 0xFC0),
                (4, 6, 0xF40), (16, 3, 0xFF8))


@cocotb.test()
async def wrap_write_narrow_page_end(dut):
    """WRAP writes of 2 to 16 beats of 4 to 64 bytes whose region ends at a page end, none from its base."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1)
    first = tb.cycle
    errors = []
    for index, (beats, size, offset) in enumerate(NARROW_WRAPS):
        address = MEM_WINDOW + 0x4_0000 + 0x1000 * index + offset
        errors += await wrap_write(tb, f"wrap {beats} x {1 << size} B at {address:#x}", address, size, beats,
                                   index + 2)
    errors += await unprovoked_errors(tb)
    errors += await containment_errors(tb, first)
    finish(tb, errors)


# WRAP READS AT A PAGE END
async def wrap_read(dut, address, size, beats):
    """One WRAP read that the device completes must get OKAY with its bytes, log no error and not contain."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1)
    tb.driver.log_rx_ends = True
    pcie = tb.outbound.decode(address & ~0xFFF).address
    tb.set_device_bytes(pcie, fill(5, 0x1000))
    first = tb.cycle

    read = RawRead(tb, 4, address, size, beats, BURST_WRAP)
    await read.send_address()
    await tb.within(read.done(), 4000, f"WRAP read at {address:#x}")
    request = read.request()
    expected = bytes(tb.device_bytes(byte, 1)[0]
                     for byte in tb.outbound.burst_read_addresses(address, size, beats, BURST_WRAP))
    errors = ReadAnswerModel(0).beat_errors(request.responses, request.data, address, size, expected, {OKAY},
                                            lanes=burst_lanes(address, size, beats, BURST_WRAP))
    errors = [f"WRAP read {beats} x {1 << size} B at {address:#x}: {error}" for error in errors]
    errors += await unprovoked_errors(tb)
    errors += await containment_errors(tb, first)
    finish(tb, errors)


@cocotb.test()
async def wrap_read_page_end_32b(dut):
    """WRAP read of 8 beats of 4 bytes from 0xFF4 of a page, region 0xFE0 to 0xFFF."""
    await wrap_read(dut, MEM_WINDOW + 0x3_1FF4, 2, 8)


@cocotb.test()
async def wrap_read_page_end_8b(dut):
    """WRAP read of 2 beats of 4 bytes from the last DW of a page."""
    await wrap_read(dut, MEM_WINDOW + 0x3_2FFC, 2, 2)


@cocotb.test()
async def wrap_read_page_end_256b(dut):
    """WRAP read of 4 beats of 64 bytes from 0xF80 of a page, region 0xF00 to 0xFFF."""
    await wrap_read(dut, MEM_WINDOW + 0x3_3F80, 6, 4)


# LATE W DATA
async def late_w_bring_up(dut):
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1, timeout_cycles=SMALLEST_TIMEOUT)
    return tb, PortWatch(tb)


async def late_w_finish(tb, watch, write, name, received, since):
    result = await tb.within(write.response(), LATE + 2000, f"{name}: B")
    errors = []
    b_cycle = next((b.accepted for b in watch.b_answers if b.axi_id == write.axi_id and b.accepted > since), None)
    if result.resp != OKAY:
        errors.append(f"{name}: B resp {int(result.resp)}, expected OKAY")
    if b_cycle is None or not watch.w_beats or b_cycle <= watch.w_beats[-1]:
        errors.append(f"{name}: B at {b_cycle} not after the last W beat at {watch.w_beats[-1:]}")
    expected = write.expected()
    tlps = await settled_writes(tb, received, expected)
    errors += write_errors(tb, name, tlps, expected)
    errors += await unprovoked_errors(tb)
    errors += await containment_errors(tb, since)
    finish(tb, errors)


@cocotb.test()
async def late_w_data_single_beat(dut):
    """W of a one-beat write offered 3,000 cycles after its AW at the smallest timeout is taken and answered OKAY."""
    tb, watch = await late_w_bring_up(dut)
    received = len(tb.port.received)
    since = tb.cycle
    write = RawWrite(tb, 3, MEM_WINDOW + 0x5000, 6, 1, seed=30)
    aws = len(tb.monitor.aw_log)
    await write.send_address()
    await tb.wait_for(lambda: len(tb.monitor.aw_log) > aws, 400, "AW of the late write")
    accepted = tb.monitor.aw_log[aws][0]
    await tb.wait_for(lambda: edge_cycle() >= accepted + LATE, LATE + 100, "W offer time")
    await write.send_data()
    await late_w_finish(tb, watch, write, "late W", received, since)


@cocotb.test()
async def late_w_data_second_beat(dut):
    """Second W beat of a two-beat write offered 3,000 cycles after the first is taken and answered OKAY."""
    tb, watch = await late_w_bring_up(dut)
    received = len(tb.port.received)
    since = tb.cycle
    write = RawWrite(tb, 4, MEM_WINDOW + 0x6000, 6, 2, seed=31)
    beats = len(watch.w_beats)
    cocotb.start_soon(write.send_address())
    await write.send_data(0, 1)
    await tb.wait_for(lambda: len(watch.w_beats) > beats, 400, "first W beat of the late write")
    await tb.wait_for(lambda: edge_cycle() >= watch.w_beats[beats] + LATE, LATE + 100, "second W offer time")
    await write.send_data(1, 1)
    await late_w_finish(tb, watch, write, "late second W beat", received, since)


@cocotb.test()
async def write_deadline_w_offered_credits_trickled(dut):
    """W offered at once but blocked behind posted credits returned one TLP at a time still times out and contains.

    The head of the P queue moves every 300 cycles, so only an AW deadline can
    expire. The latest detection is the AW plus the timeout of the oldest
    write without its B at the disable request.
    """
    tb, watch = await late_w_bring_up(dut)
    tb.watch_answers()
    tb.port.hold_credit.add("P")
    trickle = cocotb.start_soon(trickle_posted_credits(tb, 300))
    tb.cpu.master.write_if.w_channel.queue_occupancy_limit = -1
    start = tb.cycle
    writes = [cocotb.start_soon(tb.cpu.write(MEM_WINDOW + 0x100 * k, fill(k, 256), axi_id=k % 4))
              for k in range(160)]
    for write in writes:
        await tb.within(write, 4 * SMALLEST_TIMEOUT + 8000, "write behind the full W path")
    await tb.within(trickle, 2000, "credit trickle stopped")

    errors = []
    disable = watch.rise_after(start)
    if disable is None:
        finish(tb, ["no link_disable_req"])
    open_at_trigger = sorted(request.accept_cycle for request in tb.responses.completed
                             if request.kind == "write" and request.done_cycle >= disable)
    tb.log.info("disable request at %d, oldest write without B accepted at %s", disable, open_at_trigger[:1])
    if not open_at_trigger:
        errors.append(f"link_disable_req at {disable} with every write answered")
    elif disable > open_at_trigger[0] + SMALLEST_TIMEOUT + TRIGGER_BUDGET:
        errors.append(f"link_disable_req at {disable}, {disable - open_at_trigger[0] - SMALLEST_TIMEOUT} cycles "
                      f"after the deadline of the write accepted at {open_at_trigger[0]}, budget {TRIGGER_BUDGET}")
    errors += tb.late_answers("write", SMALLEST_TIMEOUT)
    answered = [request for request in tb.responses.completed if request.kind == "write"]
    if not any(SLVERR in request.responses for request in answered):
        errors.append("no write was answered through containment")
    status = await contain_status(tb)
    if not status & tb.reg("LRC_CONTAIN_STA_CAUSE_DEADLINE"):
        errors.append(f"CONTAIN_STATUS {status:#x} without CAUSE_DEADLINE")
    tb.port.return_held_credits()
    finish(tb, errors)


# COMPLETION TIMEOUT CEILING
async def timeout_ceiling(dut, register, control2):
    """A read answered 300 cycles after its MRd, with a timeout setting at the top of its range."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1)
    await quiet_errors(tb)
    await tb.write_reg("LRC_CPL_TIMEOUT", register)
    await tb.write_reg("LRC_CFG_DEVICE_CONTROL2", control2)
    errors = []
    timeout = completion_timeout(register, control2)
    tb.port.swallow_requests = True
    tb.driver.log_rx_ends = True

    address = MEM_WINDOW + 0x7000
    pcie = tb.outbound.decode(address).address
    tb.set_device_bytes(pcie, fill(9, 64))
    ars = len(tb.monitor.ar_cycles)
    read = cocotb.start_soon(tb.cpu.read(address, 64, axi_id=2))
    await tb.wait_for(lambda: tb.port.swallowed, 400, "MRd of the read")
    _, mrd = tb.port.swallowed.pop(0)
    await tb.cycles(300)
    since = tb.cycle
    completion = tb.complete_request_raw(mrd, data_of(tb))
    result = await tb.within(read, 2000, "read answered")

    accepted = tb.monitor.ar_cycles[ars][0]
    allowed = ReadAnswerModel(timeout).answers(accepted, 1, tb.rx_end(completion, since))
    request = next(r for r in tb.responses.completed if r.kind == "read" and r.accept_cycle == accepted)
    errors += ReadAnswerModel(timeout).beat_errors(request.responses, request.data, address, 6,
                                                   tb.device_bytes(pcie, 64), allowed)
    if result.resp != OKAY:
        first_r = request.first_cycle
        errors.append(f"read resp {int(result.resp)} at AR + {first_r - accepted}, expected OKAY "
                      f"(timeout {timeout} cycles)")
    errors += await unprovoked_errors(tb)
    finish(tb, errors)


@cocotb.test()
async def cpl_timeout_readback(dut):
    """CPL_TIMEOUT reads back what the register map says a write stores, over its whole range."""
    tb = Testbench(dut)
    await tb.start()
    errors = []
    for value in (1, 0x3FF, 0x400, 0x12345, 0x7FFFFFFF, 0x80000000, 0xFFFF0000, 0xFFFFFFFF, 0):
        await tb.write_reg("LRC_CPL_TIMEOUT", value)
        stored = await tb.read_reg("LRC_CPL_TIMEOUT")
        if stored != stored_timeout(value):
            errors.append(f"CPL_TIMEOUT reads {stored:#x} after a write of {value:#x}, "
                          f"expected {stored_timeout(value):#x}")
    finish(tb, errors)


TIMEOUT_CEILINGS = {
    "disable": (0, 0x10),
    "ffff0000": (0xFFFF0000, 0),
    "ffffffff": (0xFFFFFFFF, 0),
    "80000000": (0x80000000, 0),
    "disable_range_1": (0, 0x11),
    "disable_range_a": (0, 0x1A),
}


# POSTED B AT A CONTAINMENT TRIGGER
class BWatch:
    """Every B with the edge it was first presented at and the response then and at its handshake."""

    def __init__(self, tb):
        self.tb = tb
        self.answers = []             # (presented, accepted, ID, resp presented, resp accepted)
        self.changed = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        presented = None
        while True:
            await RisingEdge(dut.clk)
            if not signal_bit(dut.s_axi_bvalid):
                presented = None
                continue
            now = (int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value))
            if presented is None:
                presented = (edge_cycle(), *now)
            elif now != presented[1:]:
                self.changed.append(f"B ID {presented[1]} resp {presented[2]} presented at {presented[0]} "
                                    f"changed to ID {now[0]} resp {now[1]} at {edge_cycle()} before its handshake")
                presented = (presented[0], *now)
            if signal_bit(dut.s_axi_bready):
                self.answers.append((presented[0], edge_cycle(), presented[1], presented[2], now[1]))
                presented = None


POSTED_HEADERS = 2
POSTED_WRITES = 6


async def posted_b_at_trigger(dut, delay):
    """Six writes held on B while four wait for posted credit, then a software trigger."""
    config = LinkConfig(name="device", advertise={"P": (POSTED_HEADERS, 2047), "NP": (127, 2047), "CPL": (0, 0)})
    tb = Testbench(dut, link_config=config)
    await tb.bring_up(mps_code=1, timeout_cycles=3000)
    tb.port.hold_credit.add("P")
    watch = PortWatch(tb)
    answers = BWatch(tb)
    tb.cpu.hold("b", True)

    first = len(tb.port.received)
    beats = len(watch.w_beats)
    start = tb.cycle
    addresses = [MEM_WINDOW + 0x8000 + 0x100 * axi_id for axi_id in range(POSTED_WRITES)]
    writes = [cocotb.start_soon(tb.cpu.write(address, fill(axi_id, 64), axi_id=axi_id))
              for axi_id, address in enumerate(addresses)]
    await tb.wait_for(lambda: len(watch.w_beats) >= beats + POSTED_WRITES, 2000, "W data of the six writes")
    await tb.wait_for(lambda: len(memory_writes(tb, first)) >= POSTED_HEADERS, 4000, "MWrs within the credit")
    await tb.wait_for(lambda: signal_bit(dut.s_axi_bvalid), 400, "BVALID")
    await tb.cycles(50)

    await tb.write_reg("LRC_CONTAIN_CONTROL", tb.reg("LRC_CONTAIN_CTL_TRIGGER"))
    await tb.wait_for(lambda: watch.rise_after(start) is not None, 400, "link_disable_req")
    disable = watch.rise_after(start)
    await tb.wait_for(lambda: edge_cycle() >= disable + delay, delay + 10, "BREADY time")
    tb.cpu.hold("b", False)
    for write in writes:
        await tb.within(write, 4000, "write answered after the trigger")

    # The drain is raised with the disable request and acted on a cycle later
    drain = disable + 2
    errors = list(answers.changed)
    sent = {decode(raw).address for raw in memory_writes(tb, first)}
    for axi_id, address in enumerate(addresses):
        own = [answer for answer in answers.answers if answer[2] == axi_id and answer[1] > start]
        if len(own) != 1:
            errors.append(f"write ID {axi_id}: {len(own)} B")
            continue
        presented, accepted, _, _, resp = own[0]
        allowed = contained_write_answers(presented, drain)
        pcie = tb.outbound.decode(address).address
        if resp not in allowed:
            errors.append(f"write ID {axi_id} ({'MWr sent' if pcie in sent else 'MWr never sent'}): B {resp} "
                          f"presented at {presented}, accepted at {accepted}, disable request at {disable}, "
                          f"allowed {sorted(allowed)}")
    if len(sent) > POSTED_HEADERS:
        errors.append(f"{len(sent)} MWrs reached the link with {POSTED_HEADERS} posted header credits")
    status = await contain_status(tb)
    if not status & tb.reg("LRC_CONTAIN_STA_CAUSE_SOFTWARE"):
        errors.append(f"CONTAIN_STATUS {status:#x} without CAUSE_SOFTWARE")
    tb.port.return_held_credits()
    finish(tb, errors)


BREADY_DELAYS = (20, 40, 60)


# CRS SOFTWARE VISIBILITY
class CrsDevice:
    """Answers every configuration read with CRS and counts them."""

    def __init__(self, tb):
        self.tb = tb
        self.reads = []
        tb.port.swallow_requests = True
        cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        while True:
            await RisingEdge(tb.dut.clk)
            while tb.port.swallowed:
                _, raw = tb.port.swallowed.pop(0)
                header = decode(raw)
                self.reads.append(header)
                tb.port.send_direct(cpl_tlp(header.requester_id, header.tag, completer_id=DEVICE_ID,
                                            status=CPL_CRS, byte_count=4))


async def crs_bring_up(dut, visible):
    tb = Testbench(dut)
    await tb.bring_up()
    await tb.write_reg("LRC_CFG_ROOT_CONTROL", tb.reg("LRC_CFG_ROOTCTL_CRS_VISIBLE") if visible else 0)
    retries = 2
    await tb.write_reg("LRC_CRS_RETRY", retries)
    return tb, CrsDevice(tb), retries


async def crs_read(tb, device, retries, visible, register, offset, size):
    """One configuration read of bus 1 device 0 that meets CRS on every try."""
    length = 1 << size
    enables = ((1 << length) - 1) << offset
    name = f"read of {length} B at {register + offset:#x} with visibility {'set' if visible else 'clear'}"
    before = len(device.reads)
    result = await tb.within(tb.cpu.read(tb.ecam_address(1, 0, 0, register) + offset, length, size=size),
                             20000, name)
    value = crs_read_value(register, enables, visible)
    expected = value.to_bytes(4, "little")[offset:offset + length]
    errors = []
    if result.resp != OKAY or bytes(result.data) != expected:
        errors.append(f"{name}: resp {int(result.resp)} data {int.from_bytes(result.data, 'little'):#x}, "
                      f"expected OKAY {int.from_bytes(expected, 'little'):#x}")
    tries = device.reads[before:]
    if not tries:
        errors.append(f"{name}: no configuration read reached the device")
    for header in tries:
        if not header.is_cfg or header.has_data or header.target_id != DEVICE_ID \
                or header.register != register >> 2 or header.first_be != enables:
            errors.append(f"{name}: request {header.fmt_type:#04x} to {header.target_id:#06x} register "
                          f"{header.register:#x} enables {header.first_be:#x}")
    if not crs_vendor_id_read(register, enables, visible) and len(tries) != 1 + retries:
        errors.append(f"{name}: {len(tries)} tries, expected one and {retries} re-issues")
    return errors


@cocotb.test()
async def crs_visible_vendor_id(dut):
    """With CRS Software Visibility a Vendor ID read that meets CRS returns 0001h and all-ones above it."""
    tb, device, retries = await crs_bring_up(dut, True)
    errors = await crs_read(tb, device, retries, True, 0, 0, 2)
    errors += await crs_read(tb, device, retries, True, 0, 0, 1)
    finish(tb, errors)


@cocotb.test()
async def crs_hidden_vendor_id(dut):
    """Without CRS Software Visibility a Vendor ID read that meets CRS returns all-ones after the re-issues."""
    tb, device, retries = await crs_bring_up(dut, False)
    finish(tb, await crs_read(tb, device, retries, False, 0, 0, 2))


@cocotb.test()
async def crs_visible_other_bytes(dut):
    """With CRS Software Visibility reads without both Vendor ID bytes return all-ones after the re-issues."""
    tb, device, retries = await crs_bring_up(dut, True)
    errors = await crs_read(tb, device, retries, True, 0, 2, 0)
    errors += await crs_read(tb, device, retries, True, 0, 3, 0)
    errors += await crs_read(tb, device, retries, True, 8, 0, 2)
    finish(tb, errors)


# REGISTERED VARIANTS
def register(name, body):
    async def test(dut):
        await body(dut)
    test.__name__ = test.__qualname__ = name
    globals()[name] = cocotb.test(name=name)(test)


for ceiling, (cpl_timeout, device_control2) in TIMEOUT_CEILINGS.items():
    register(f"timeout_ceiling_{ceiling}",
             lambda dut, value=cpl_timeout, control=device_control2: timeout_ceiling(dut, value, control))
for bready_delay in BREADY_DELAYS:
    register(f"posted_b_at_trigger_d{bready_delay}",
             lambda dut, delay=bready_delay: posted_b_at_trigger(dut, delay))
