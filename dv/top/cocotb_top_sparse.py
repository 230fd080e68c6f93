import random

import cocotb

from cocotb_top_errors import WChannel, contain_status, fill, release_containment
from cocotb_top_outbound import (RawWrite, containment_errors, finish, memory_writes, settled_writes,
                                 unprovoked_errors, write_errors)
from env.link_model import LinkConfig
from env.tlp import decode, enabled_bytes
from model.refmodel import (BURST_INCR, OKAY, SLVERR, WriteAnswerModel, WriteTrace, beat_bytes,
                            beat_request_ceiling, burst_addresses, cycles_between)
from model.rules import DATA_FIELD, HDR_FIELD
from model.scoreboard import ContainmentChecker
from tb import MEM_WINDOW, Testbench, measure

SMALLEST_TIMEOUT = 1024
SPARSE = int("55" * 64, 16)       # byte 0 and byte 2 of every DW
FREE_CREDITS = 40                 # device ACK and UpdateFC turnaround, cycles
AREA = 0x2_0000                   # offset in BAR0 of the sparse writes
RANDOM_AREA = 0x4_0000
READ_AREA = 0x8_0000
RANDOM_WRITES = 24
FULL = (1 << 64) - 1


def credits_free_bring_up(dut, seed=1):
    # Credits return 40 cycles after each MWr reaches the device. With the
    # default turnaround of 533 cycles the device would run out of posted
    # credits during a write of 1,024 MWrs, which must then expire.
    return Testbench(dut, link_config=LinkConfig(name="device", seed=seed, turnaround=FREE_CREDITS), seed=seed)


def sparse_strobes(write, pattern):
    write.strobes = [strobe & pattern for strobe in write.strobes]


# W CHANNEL
class WWatch(WChannel):
    """Edges of the W handshakes, of the cycles with WVALID low and of those with a beat held back.

    A held beat counts only while the device has posted credits to give, as
    the link model sees them.
    """

    def __init__(self, tb):
        self.held = []
        self.starved = 0
        super().__init__(tb)

    def credits_out(self):
        link = self.tb.link
        allocated = link.fc_allocated["P"]
        received = link.fc_received["P"]
        return (allocated[0] - received[0]) % HDR_FIELD == 0 or (allocated[1] - received[1]) % DATA_FIELD < 4

    def refused(self, cycle):
        if self.credits_out():
            self.starved += 1
        else:
            self.held.append(cycle)


# WRITE CHECKS
def beat_spans(write):
    """PCIe byte range of every W beat of an INCR write."""
    spans = []
    for beat in burst_addresses(write.address, write.size, write.beats, write.burst):
        low = write.tb.outbound.decode(beat).address
        spans.append((low, low + len(beat_bytes(beat, write.size))))
    return spans


def own_tlps(write, tlps):
    spans = beat_spans(write)
    low, high = spans[0][0], spans[-1][1]
    return [raw for raw in tlps if any(low <= byte < high for byte in enabled_bytes(raw))]


def split_errors(write, tlps):
    """A beat may need one MWr for every DW with an enabled byte, never more."""
    errors = []
    beats = burst_addresses(write.address, write.size, write.beats, write.burst)
    for index, ((low, high), strobe, beat) in enumerate(zip(beat_spans(write), write.strobes, beats)):
        count = sum(low <= min(enabled_bytes(raw)) < high for raw in tlps if enabled_bytes(raw))
        ceiling = beat_request_ceiling(strobe, beat, write.size)
        if count > ceiling:
            errors.append(f"write at {write.address:#x} beat {index}: {count} MWrs for {ceiling} DWs with strobes")
    return errors


def bound_errors(tb, writes, watch, timeout):
    """B of every write against the write answer bound, writes in AW order."""
    errors = []
    traces = [WriteTrace(write.request().accept_cycle, write.beats) for write in writes]
    tb.log.info("W beats held back on %d cycles, %d more while the device had no posted credit", len(watch.held),
                watch.starved)
    for write, bound in zip(writes, WriteAnswerModel(timeout).bounds(traces, watch.taken, watch.idle, watch.held)):
        request = write.request()
        name = f"write ID {write.axi_id} at {write.address:#x} accepted at {request.accept_cycle}"
        if request.done_cycle is None:
            errors.append(f"{name} never answered")
            continue
        held = tb.held.own("write", write.axi_id, request.accept_cycle, request.done_cycle)
        tb.log.info("%s: last W at %s, %d quiet and %d held cycles, B at AW + %d, bound AW + %d", name,
                    bound.last_w, bound.quiet, bound.held, request.done_cycle - request.accept_cycle,
                    bound.latest - request.accept_cycle)
        if request.done_cycle - held > bound.latest:
            errors.append(f"{name}: B at {request.done_cycle} with {held} held by the host, bound {bound.latest} "
                          f"(timeout {timeout} + 64 + {bound.paused} paused)")
    return errors


class TracedWrite(RawWrite):
    def request(self):
        return next((request for request in self.tb.responses.completed + self.tb.responses.outstanding()
                     if request.kind == "write" and request.axi_id == self.axi_id
                     and request.address == self.address), None)


# ONE SPARSE WRITE
async def sparse_write(dut, timeout, size):
    tb = credits_free_bring_up(dut)
    await tb.bring_up(mps_code=1, timeout_cycles=timeout)
    tb.watch_answers()
    watch = WWatch(tb)
    tb.cpu.master.write_if.w_channel.queue_occupancy_limit = -1
    since = tb.cycle
    start = len(tb.port.received)

    beats = 4096 >> size
    write = TracedWrite(tb, 1, MEM_WINDOW + AREA, size, beats, BURST_INCR, seed=size)
    sparse_strobes(write, SPARSE)
    cocotb.start_soon(write.send_address())
    cocotb.start_soon(write.send_data())
    result = await tb.within(write.response(), timeout + 4000, "B of the sparse write")
    expected = write.expected()
    tlps = await settled_writes(tb, start, expected)
    name = f"{beats} x {1 << size} B write"

    errors = []
    if result.resp != OKAY:
        errors.append(f"{name}: B resp {int(result.resp)}, expected OKAY")
    errors += write_errors(tb, name, tlps, expected)
    if len(tlps) != 1024:
        errors.append(f"{name}: {len(tlps)} MWrs, expected 1,024 of one DW")
    shapes = {(decode(raw).payload_dw, decode(raw).first_be, decode(raw).last_be) for raw in tlps}
    if shapes != {(1, 0b0101, 0)}:
        errors.append(f"{name}: MWr shapes (DWs, first BE, last BE) {sorted(shapes)}, expected one DW with 0101b")
    request = write.request()
    if request is not None and request.done_cycle is not None:
        tb.log.info("%s: AW at %d, B after %d cycles, %d MWrs", name, request.accept_cycle,
                    request.done_cycle - request.accept_cycle, len(tlps))
    errors += split_errors(write, tlps)
    errors += bound_errors(tb, [write], watch, timeout)
    errors = await containment_errors(tb, since) + await unprovoked_errors(tb) + errors
    finish(tb, errors)


@cocotb.test()
async def sparse_write_64_beats_smallest_timeout(dut):
    """4 KB in 64 beats with WSTRB 0x5555... at a timeout of 1,024: 1,024 one-DW MWrs and B OKAY."""
    await sparse_write(dut, SMALLEST_TIMEOUT, 6)


@cocotb.test()
async def sparse_write_256_beats_smallest_timeout(dut):
    """As the 64-beat write, in 256 beats of 16 bytes."""
    await sparse_write(dut, SMALLEST_TIMEOUT, 4)


@cocotb.test()
async def sparse_write_64_beats_timeout_4096(dut):
    """As the 64-beat write at a timeout of 4,096."""
    await sparse_write(dut, 4096, 6)


# POSTED CREDITS THAT STOP
async def stop_posted_credits(tb, start, stall_at):
    """Keep every posted credit from the point where the credits already granted run out at MWr stall_at.

    The credits in hand when the device stops returning them still carry
    one advertisement of MWrs, so the hold starts that many MWrs earlier.
    """
    headers = tb.link.config.advertise["P"][0]
    await tb.wait_for(lambda: len(memory_writes(tb, start)) >= stall_at - headers, 8000,
                      f"{stall_at - headers} MWrs before the posted credits stop")
    tb.port.hold_credit.add("P")
    tb.log.info("posted credits held from MWr %d at %d", len(memory_writes(tb, start)), tb.cycle)


def cause_names(tb, status):
    names = ("FATAL", "MESSAGE", "STORM", "SOFTWARE", "DEADLINE")
    return [name for name in names if status & tb.reg(f"LRC_CONTAIN_STA_CAUSE_{name}")] or ["none"]


async def credits_stop(dut, name, pattern, size, count, stall_at, causes=("DEADLINE", "FATAL")):
    """One 4 KB write whose posted credits stop for good: SLVERR through containment within timeout + 64.

    The bound leaves out the cycles without WVALID before the last W
    handshake and those with a B of the write held by the host.
    """
    tb = credits_free_bring_up(dut)
    await tb.bring_up(mps_code=1, timeout_cycles=SMALLEST_TIMEOUT)
    tb.watch_answers()
    watch = WWatch(tb)
    tb.cpu.master.write_if.w_channel.queue_occupancy_limit = -1
    since = tb.cycle
    start = len(tb.port.received)

    write = TracedWrite(tb, 1, MEM_WINDOW + AREA, size, 4096 >> size, BURST_INCR, seed=size)
    sparse_strobes(write, pattern)
    cocotb.start_soon(stop_posted_credits(tb, start, stall_at))
    cocotb.start_soon(write.send_address())
    cocotb.start_soon(write.send_data())
    result = await tb.within(write.response(), 3 * SMALLEST_TIMEOUT + 4000, "B of the write")
    await tb.cycles(40)

    # answer time
    errors = []
    request = write.request()
    accepted, answered = request.accept_cycle, request.done_cycle
    last_w = watch.taken[-1] if len(watch.taken) == write.beats else None
    if last_w is None:
        errors.append(f"{len(watch.taken)} W handshakes, expected {write.beats}")
    quiet = cycles_between(watch.idle, accepted, last_w)
    held = tb.held.own("write", write.axi_id, accepted, answered)
    took = answered - accepted - quiet - held
    measure(tb.log, f"{name}_b_past_timeout", took - SMALLEST_TIMEOUT, "cycles",
            f"<= {ContainmentChecker.ANSWER_MARGIN}")
    if took > SMALLEST_TIMEOUT + ContainmentChecker.ANSWER_MARGIN:
        errors.append(f"B at AW + {answered - accepted} with {quiet} cycles without WVALID and {held} held, "
                      f"{took} against the bound {SMALLEST_TIMEOUT} + {ContainmentChecker.ANSWER_MARGIN}")
    if result.resp != SLVERR:
        errors.append(f"B resp {int(result.resp)}, expected SLVERR")

    # stall and containment
    tlps = memory_writes(tb, start)
    stalled = max((cycle for cycle, raw in tb.port.received[start:] if decode(raw).is_mem
                   and decode(raw).has_data), default=None)
    disable = next((cycle for cycle, value in tb.disable_log if value and cycle > since), None)
    status = await contain_status(tb)
    logged = await tb.read_reg("LRC_VSEC_ERR_STATUS")
    tb.log.info("AW at %d, %d of %d MWrs at the device, last at AW + %s, last W at AW + %s, disable request at "
                "AW + %s, B at AW + %d, CONTAIN_STATUS %#x (%s), ERR_STATUS %#x", accepted, len(tlps), count,
                None if stalled is None else stalled - accepted, None if last_w is None else last_w - accepted,
                None if disable is None else disable - accepted, answered - accepted, status,
                " ".join(cause_names(tb, status)), logged)
    if len(tlps) >= count:
        errors.append(f"all {count} MWrs reached the device, so the credits never ran out")
    if disable is None:
        errors.append("link_disable_req never rose")
    if not status & tb.reg("LRC_CONTAIN_STA_ACTIVE"):
        errors.append(f"no containment: CONTAIN_STATUS {status:#x}")
    if not any(status & tb.reg(f"LRC_CONTAIN_STA_CAUSE_{cause}") for cause in causes):
        errors.append(f"CONTAIN_STATUS {status:#x} without CAUSE_{' or CAUSE_'.join(causes)}")
    others = [cause for cause in cause_names(tb, status) if cause in ("MESSAGE", "STORM", "SOFTWARE")]
    if others:
        errors.append(f"CONTAIN_STATUS {status:#x} names CAUSE_{others[0]}")

    # bytes that left
    expected = write.expected()
    reached = set()
    for raw in tlps:
        reached.update(enabled_bytes(raw))
    errors += write_errors(tb, name, tlps, {address: expected[address] for address in reached if address in expected})

    # release
    tb.port.return_held_credits()
    if status & tb.reg("LRC_CONTAIN_STA_ACTIVE"):
        await release_containment(tb)
        await tb.link_active(40000)
    finish(tb, errors)


@cocotb.test()
async def sparse_write_credits_stop(dut):
    """4 KB in 64 sparse beats at a timeout of 1,024, posted credits stopping after about 200 MWrs."""
    await credits_stop(dut, "sparse_write_credits_stop", SPARSE, 6, 1024, 200)


@cocotb.test()
async def sparse_write_credits_stop_late(dut):
    """As the sparse write, with the credits stopping after about 900 MWrs."""
    await credits_stop(dut, "sparse_write_credits_stop_late", SPARSE, 6, 1024, 900)


@cocotb.test()
async def dense_write_credits_stop(dut):
    """4 KB in 256 beats of 16 bytes with full strobes, the credits stopping after about 128 MWrs.

    Full 64-byte beats would be merged into 256-byte MWrs that the posted
    payload FIFO of lrc_tx_tl takes whole, so the B would leave before the
    stall. Each 16-byte beat forms one MWr, and the 32-entry P queue
    fills long before the write's last beat.
    """
    await credits_stop(dut, "dense_write_credits_stop", FULL, 4, 256, 128, ("DEADLINE",))


# RANDOM STROBES
def random_strobe(rng, strobe):
    kind = rng.random()
    if kind < 0.1:
        return strobe
    if kind < 0.15:
        return 0
    return strobe & rng.getrandbits(64)


async def reader(tb, rng, count, errors):
    """Reads between the writes, each checked against the device's bytes."""
    for index in range(count):
        size = rng.choice((64, 128, 256, 512))
        address = MEM_WINDOW + READ_AREA + 0x400 * index
        result = await tb.within(tb.cpu.read(address, size, axi_id=3), 20000, "read between the writes")
        if result.resp != OKAY or bytes(result.data) != tb.device_bytes(tb.outbound.decode(address).address, size):
            errors.append(f"read of {size} B at {address:#x} resp {int(result.resp)} without the device's bytes")
        await tb.cycles(rng.randrange(1, 60))


async def random_strobe_writes(dut, seed):
    """Writes of 25 to 30 full beats with random strobes on three IDs, with reads among them."""
    tb = credits_free_bring_up(dut, seed)
    rng = random.Random(seed)
    await tb.bring_up(mps_code=1, timeout_cycles=SMALLEST_TIMEOUT)
    tb.watch_answers()
    watch = WWatch(tb)
    tb.cpu.master.write_if.w_channel.queue_occupancy_limit = -1
    tb.set_device_bytes(tb.outbound.decode(MEM_WINDOW + READ_AREA).address, fill(seed, 0x8000))
    since = tb.cycle
    start = len(tb.port.received)

    errors = []
    reads = cocotb.start_soon(reader(tb, rng, 16, errors))
    writes = []
    while len(writes) < RANDOM_WRITES:
        for _ in range(min(rng.randint(1, 3), RANDOM_WRITES - len(writes))):
            address = MEM_WINDOW + RANDOM_AREA + 0x800 * len(writes) + rng.randrange(64)
            write = TracedWrite(tb, rng.randrange(3), address, 6, rng.randint(25, 30), BURST_INCR,
                                seed=seed + len(writes))
            write.strobes = [random_strobe(rng, strobe) for strobe in write.strobes]
            await write.send_address()
            await write.send_data()
            writes.append(write)
        await tb.cycles(rng.choice((1, 10, 100, 400)))
    for write in writes:
        result = await tb.within(write.response(), 3 * SMALLEST_TIMEOUT + 20000, "B of a random write")
        if result.resp != OKAY:
            errors.append(f"write ID {write.axi_id} at {write.address:#x}: B resp {int(result.resp)}, expected OKAY")
    await tb.within(reads, 40000, "reads between the writes")

    expected = {}
    for write in writes:
        expected.update(write.expected())
    tlps = await settled_writes(tb, start, expected)
    for write in writes:
        errors += write_errors(tb, f"write at {write.address:#x}", own_tlps(write, tlps), write.expected())
        errors += split_errors(write, own_tlps(write, tlps))
    order = sorted(writes, key=lambda write: write.request().accept_cycle)
    tb.log.info("%d writes, %d MWrs", len(writes), len(memory_writes(tb, start)))
    errors += bound_errors(tb, order, watch, SMALLEST_TIMEOUT)
    errors = await containment_errors(tb, since) + await unprovoked_errors(tb) + errors
    finish(tb, errors)


RANDOM_SEEDS = (121, 122, 123)


def register(name, body):
    async def test(dut):
        await body(dut)
    test.__name__ = test.__qualname__ = name
    globals()[name] = cocotb.test(name=name)(test)


for strobe_seed in RANDOM_SEEDS:
    register(f"reduced_random_strobe_writes_s{strobe_seed}",
             lambda dut, seed=strobe_seed: random_strobe_writes(dut, seed))
