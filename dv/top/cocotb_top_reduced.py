import heapq

import cocotb
from cocotb.triggers import RisingEdge

from cocotb_top_errors import fill
from cocotb_top_receive import REDUCED_AXI_IDS, reduced_testbench
from env.tlp import decode
from model.refmodel import OKAY
from model.rules import PAGE, RCB, READ_BLOCK, check_memory_read, read_bytes_wanted
from model.scoreboard import TagScoreboard
from tb import BAR0_PCIE, HOST_BUFFER, MEM_WINDOW

BEAT = 64
BEAT_SIZE = 6                   # ARSIZE of a 64-byte beat
READ_TIMEOUT = 20000
LATE_B = 1500                   # host B after its AW
READ_START = 20                 # CPU reads after the device write
DEVICE_DELAY = 100
SLOW_DEVICE_DELAY = 2000
RING_MARGIN_DW = 64             # completion ring DWs kept free of reservations
READ_BASE = MEM_WINDOW + 0x10000


# CONFIGURATION
def read_tags(config):
    return config["num_tags"] - config["np_write_tags"]


def whole_read_tags_drawn(config, pieces):
    """Read tags that reads of so many 128-byte pieces may hold at once.

    A read reserves 32 ring DWs for every piece when its first piece takes a
    tag, so only whole reads are open together.
    """
    ring_dw = config["cpl_ring_bytes"] // 4
    reads = min(read_tags(config) // pieces, (ring_dw - RING_MARGIN_DW) // (pieces * READ_BLOCK // 4))
    return reads * pieces


# HOST AND DEVICE
def delay_b_from_aw(host, delay):
    """Every B of the host memory model is given delay cycles after its AW."""
    advance = host._advance

    def advance_with_late_b():
        advance()
        for write in host.b_queue:
            write.b_due = write.aw_cycle + delay

    host._advance = advance_with_late_b


class Device:
    """Answers every MRd that reaches the device delay cycles after it, from the endpoint's memory.

    piece cuts the answer at every piece boundary of the address (RCB for
    split completions, PAGE for one completion per MRd).
    """

    def __init__(self, tb, delay, piece):
        self.tb = tb
        self.delay = delay
        self.piece = piece
        self.mrds = []                  # (cycle, MRd)
        self.sent = []                  # (host cycle, completion, stamp, MRd)
        self.due = []
        self.order = 0
        self.tags = TagScoreboard()
        tb.port.swallow_requests = True
        cocotb.start_soon(self._run())

    def data_of(self, address):
        return self.tb.device_bytes(address, 1)[0]

    def idle(self):
        return not self.due and not self.tb.port.swallowed

    async def _run(self):
        tb = self.tb
        while True:
            await RisingEdge(tb.dut.clk)
            while tb.port.swallowed:
                cycle, raw = tb.port.swallowed.pop(0)
                self.mrds.append((cycle, raw))
                self.tags.request(cycle, decode(raw).tag)
                heapq.heappush(self.due, (cycle + self.delay, self.order, raw))
                self.order += 1
            while self.due and self.due[0][0] <= tb.cycle:
                _, _, raw = heapq.heappop(self.due)
                for completion in tb.completion_pieces(raw, self.data_of, self.piece):
                    self.sent.append((tb.host.cycle, completion, tb.ordering.stamp(), raw))
                    tb.port.send_direct(completion)
                self.tags.complete(decode(raw).tag)

    def stamp_for(self, pcie_address, size):
        """Latest stamp among the completions that answer MRds of one read."""
        stamps = [stamp for _, _, stamp, raw in self.sent
                  if pcie_address <= decode(raw).address < pcie_address + size]
        return max(stamps) if stamps else None


def expected_mrds(pcie_address, size):
    """(address, bytes) of the MRds of one INCR read, cut at every 128-byte block."""
    pieces = []
    address = pcie_address
    end = pcie_address + size
    while address < end:
        stop = min(end, (address // READ_BLOCK + 1) * READ_BLOCK)
        pieces.append((address, stop - address))
        address = stop
    return pieces


def mrd_errors(device, reads):
    """MRds at the device against the 128-byte pieces of the reads, each exactly once."""
    errors = []
    wanted = {}
    for _, address, size, _ in reads:
        for piece in expected_mrds(address - MEM_WINDOW + BAR0_PCIE, size):
            wanted[piece] = 0
    for cycle, raw in device.mrds:
        header = decode(raw)
        errors += [f"MRd at {header.address:x}: {e}" for e in check_memory_read(raw)]
        bytes_wanted = read_bytes_wanted(header)
        piece = (bytes_wanted[0], len(bytes_wanted)) if bytes_wanted else (header.address, 0)
        if piece not in wanted:
            errors.append(f"MRd at {header.address:x} of {4 * (header.length or 1024)} bytes, cycle {cycle}, "
                          "is not a piece of any read")
            continue
        wanted[piece] += 1
    for (address, size), count in wanted.items():
        if count != 1:
            errors.append(f"MRd at {address:x} of {size} bytes seen {count} times")
    errors += [f"device: {e}" for e in device.tags.errors]
    return errors


# CPU READS
def start_reads(tb, reads):
    """Start (address, size, ID) reads of 64-byte beats, returning (task, address, size, ID)."""
    return [(cocotb.start_soon(tb.cpu.read(address, size, axi_id=axi_id, size=BEAT_SIZE)), address, size, axi_id)
            for address, size, axi_id in reads]


async def read_results(tb, device, reads, cycles):
    """Each read's data and responses against the device's memory, and its R behind the writes it follows."""
    errors = []
    for task, address, size, axi_id in reads:
        result = await tb.within(task, cycles, f"{size}-byte read on ID {axi_id} at {address:x}")
        pcie = tb.outbound.decode(address).address
        if result.resp != OKAY:
            errors.append(f"read on ID {axi_id} at {address:x}: resp {int(result.resp)}")
        if bytes(result.data) != tb.device_bytes(pcie, size):
            errors.append(f"read on ID {axi_id} at {address:x}: data differs from the device")

    for task, address, size, axi_id in reads:
        request = next((request for request in tb.responses.completed
                        if request.kind == "read" and request.address == address and request.axi_id == axi_id),
                       None)
        if request is None:
            errors.append(f"read on ID {axi_id} at {address:x} never seen on s_axi")
            continue
        if request.beats != size // BEAT:
            errors.append(f"read on ID {axi_id} at {address:x}: {request.beats} beats, expected {size // BEAT}")
        if any(resp != OKAY for resp in request.responses):
            errors.append(f"read on ID {axi_id} at {address:x}: beat responses {request.responses}")
        stamp = device.stamp_for(tb.outbound.decode(address).address, size)
        if stamp is not None:
            tb.ordering.completion_to_r(request.first_cycle, stamp)
    return errors


def read_list(count, size, stride):
    return [(READ_BASE + stride * index, size, index % REDUCED_AXI_IDS) for index in range(count)]


# COMPLETION QUEUE
async def reads_behind_late_b(tb, config, count):
    """A device MWr with its B 1,500 cycles after the AW, then count 128-byte reads answered in two
    completions each while the B is still due, so that every completion waits in the receive path."""
    tb.track_inbound()
    delay_b_from_aw(tb.host, LATE_B)
    device = Device(tb, DEVICE_DELAY, RCB)
    reads = read_list(count, READ_BLOCK, READ_BLOCK)
    tb.set_device_bytes(BAR0_PCIE + READ_BASE - MEM_WINDOW, fill(70, count * READ_BLOCK))

    written = fill(71, BEAT)
    tb.device_write(HOST_BUFFER, written)
    await tb.cycles(READ_START)
    tasks = start_reads(tb, reads)
    errors = await read_results(tb, device, tasks, READ_TIMEOUT)
    await tb.wait_for(lambda: tb.host.idle() and tb.link.outstanding() == 0, 4000, "host and link idle")

    write = next((write for write in tb.host.writes if write.address == HOST_BUFFER), None)
    if write is None or write.b_cycle is None:
        errors.append("the device write never got its B")
    else:
        early = sum(cycle < write.b_cycle for cycle, *_ in device.sent)
        wanted = 2 * min(count, whole_read_tags_drawn(config, 1))
        tb.log.info("%d reads, %d completions, %d of them sent before the write's B at cycle %d",
                    count, len(device.sent), early, write.b_cycle)
        if early < wanted:
            errors.append(f"only {early} completions arrived before the write's B, {wanted} were meant to wait")
    if tb.host.dump(HOST_BUFFER, BEAT) != written:
        errors.append("the device write is not in host memory")
    errors += mrd_errors(device, tasks)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


@cocotb.test()
async def reduced_cpl_queue_six_reads(dut):
    """Six 128-byte reads on IDs 0 to 3, twelve completions waiting behind a device write's late B."""
    tb, config = reduced_testbench(dut, 70)
    await tb.bring_up()
    await reads_behind_late_b(tb, config, 6)


@cocotb.test()
async def reduced_cpl_queue_every_read_tag(dut):
    """As many 128-byte reads as the read tags, at least six, each waiting in two completions."""
    tb, config = reduced_testbench(dut, 71)
    await tb.bring_up()
    await reads_behind_late_b(tb, config, max(6, read_tags(config)))


# READS OF MANY TAGS
async def long_read(tb, size, delay):
    device = Device(tb, delay, PAGE)
    tb.set_device_bytes(BAR0_PCIE + READ_BASE - MEM_WINDOW, fill(72, size))
    tasks = start_reads(tb, [(READ_BASE, size, 0)])
    errors = await read_results(tb, device, tasks, READ_TIMEOUT + 2000)
    await tb.wait_for(device.idle, 1000, "device idle")
    errors += mrd_errors(device, tasks)
    tb.log.info("%d-byte read: %d MRds, %d completions", size, len(device.mrds), len(device.sent))
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


@cocotb.test()
async def reduced_read_thirteen_beats(dut):
    """One 832-byte read on ID 0, seven tags, each MRd answered at once."""
    tb, _ = reduced_testbench(dut, 72)
    await tb.bring_up(timeout_cycles=READ_TIMEOUT)
    await long_read(tb, 13 * BEAT, 0)


@cocotb.test()
async def reduced_read_4kb(dut):
    """One 4 KB read on ID 0, 32 tags, each MRd answered at once."""
    tb, _ = reduced_testbench(dut, 73)
    await tb.bring_up(timeout_cycles=READ_TIMEOUT)
    await long_read(tb, PAGE, 0)


@cocotb.test()
async def reduced_read_thirteen_beats_slow_device(dut):
    """One 832-byte read on ID 0 whose MRds the device answers 2,000 cycles late."""
    tb, _ = reduced_testbench(dut, 74)
    await tb.bring_up(timeout_cycles=READ_TIMEOUT)
    await long_read(tb, 13 * BEAT, SLOW_DEVICE_DELAY)


# EVERY TAG HELD
@cocotb.test()
async def reduced_4kb_reads_every_id(dut):
    """A 4 KB read on every AXI ID, answered at the RCB while a device write's B is held, until the
    read tags are all waiting in the completion queue and ring."""
    tb, config = reduced_testbench(dut, 75)
    await tb.bring_up(timeout_cycles=READ_TIMEOUT)
    tb.track_inbound()
    device = Device(tb, DEVICE_DELAY, RCB)
    reads = read_list(REDUCED_AXI_IDS, PAGE, PAGE)
    tb.set_device_bytes(BAR0_PCIE + READ_BASE - MEM_WINDOW, fill(75, REDUCED_AXI_IDS * PAGE))

    tb.host.held.add("b")
    written = fill(76, BEAT)
    tb.device_write(HOST_BUFFER, written)
    await tb.wait_for(lambda: tb.host.writes, 2000, "AW of the device write")
    tasks = start_reads(tb, reads)

    # Hold the B until no further MRd comes
    drawn = min(REDUCED_AXI_IDS * PAGE // READ_BLOCK, whole_read_tags_drawn(config, PAGE // READ_BLOCK))
    await tb.wait_for(lambda: len(device.mrds) >= drawn and device.idle(), 8000,
                      lambda: f"{drawn} MRds answered ({len(device.mrds)} seen)")
    await tb.cycles(500)
    held = len(device.mrds)
    waiting = len(device.sent)
    tb.log.info("B held with %d MRds answered in %d completions", held, waiting)
    errors = []
    if held < drawn:
        errors.append(f"{held} MRds issued while the B was held, {drawn} read tags can be drawn")
    if any(task.done() for task, *_ in tasks):
        errors.append("a read was answered while the B it follows was held")
    tb.host.held.discard("b")

    errors += await read_results(tb, device, tasks, READ_TIMEOUT)
    await tb.wait_for(lambda: tb.host.idle() and tb.link.outstanding() == 0, 4000, "host and link idle")
    if tb.host.dump(HOST_BUFFER, BEAT) != written:
        errors.append("the device write is not in host memory")
    errors += mrd_errors(device, tasks)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])
