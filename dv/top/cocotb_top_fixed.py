import cocotb

from cocotb_top_outbound import RawRead, finish
from cocotb_top_timeout import quiet_errors
from model.refmodel import ALL_ONES, BURST_FIXED, BURST_INCR, LANES, SLVERR, ReadAnswerModel, burst_lanes
from tb import MEM_WINDOW, Testbench

TIMEOUT = 3000
FIXED_READS = 15
FIXED_IDS = (1, 2, 3)
FIXED_BEATS = 16                  # longest FIXED burst of AXI4
READ_REQUEST = 512                # Max_Read_Request_Size that the testbench programs
PIECE_READS = 100
PIECE_STRIDE = 0x400              # keeps every read inside its 4 KB page
PIECE_IDS = 16


async def dead_device_bring_up(dut):
    tb = Testbench(dut)
    await tb.bring_up(timeout_cycles=TIMEOUT)
    await quiet_errors(tb)
    tb.port.swallow_requests = True
    tb.watch_answers()
    return tb


async def issue_back_to_back(tb, shapes):
    """Every AR queued at once, so that ARVALID stays high from the first handshake to the last."""
    reads = [RawRead(tb, axi_id, address, size, beats, burst) for axi_id, address, size, beats, burst in shapes]
    for read in reads:
        await read.send_address()
    for read in reads:
        await tb.within(read.done(), 2 * TIMEOUT + 20000, f"read ID {read.axi_id} at {read.address:#x}")
    return reads


def answer_errors(tb, reads):
    """SLVERR with all-ones on every beat, each read within its bound or that of an older read of its ID."""
    requests = sorted((read.request() for read in reads), key=lambda request: request.accept_cycle)
    model = ReadAnswerModel(TIMEOUT)
    bounds = model.bounds([(request.axi_id, request.accept_cycle) for request in requests])
    errors = []
    for request, bound in zip(requests, bounds):
        read = next(read for read in reads if read.request() is request)
        name = f"read ID {read.axi_id} at {read.address:#x} accepted at {request.accept_cycle}"
        lanes = burst_lanes(read.address, read.size, read.beats, read.burst)
        expected = bytes([ALL_ONES]) * sum(count for _, _, count in lanes)
        errors += [f"{name}: {error}" for error in model.beat_errors(
            request.responses, request.data, read.address, read.size, expected, {SLVERR}, lanes=lanes)]
        held = tb.held.own("read", read.axi_id, request.accept_cycle, request.done_cycle)
        if request.done_cycle - held > bound:
            errors.append(f"{name}: answered at AR + {request.done_cycle - request.accept_cycle} with {held} held "
                          f"by the host, bound AR + {bound - request.accept_cycle}")
    tb.log.info("answers past AR + timeout: %s", [(request.axi_id, request.done_cycle - request.accept_cycle - TIMEOUT)
                                                 for request in requests])
    return errors


def stimulus_errors(tb, reads):
    errors = []
    if not tb.port.swallowed:
        errors.append("no MRd reached the device")
    accepted = sorted(read.request().accept_cycle for read in reads)
    tb.log.info("AR handshakes after the first: %s", [cycle - accepted[0] for cycle in accepted])
    return errors


@cocotb.test()
async def fixed_reads_dead_device(dut):
    """Fifteen 16-beat FIXED reads on IDs 1 to 3 and a 4 KB read on ID 0 to a device that never answers."""
    tb = await dead_device_bring_up(dut)
    shapes = [(FIXED_IDS[index % len(FIXED_IDS)], MEM_WINDOW + 0x40 + 0x1000 * index, 6, FIXED_BEATS, BURST_FIXED)
              for index in range(FIXED_READS)]
    shapes.append((0, MEM_WINDOW + 0x1000 * FIXED_READS, 6, 4096 // LANES, BURST_INCR))
    reads = await issue_back_to_back(tb, shapes)

    errors = stimulus_errors(tb, reads)
    errors += answer_errors(tb, reads)
    tb.measure_answers("fixed_reads_dead_device", TIMEOUT, ("read",))
    finish(tb, errors)


@cocotb.test()
async def one_beat_piece_reads_dead_device(dut):
    """Two-beat reads that start 64 bytes before a read request boundary, on sixteen IDs, to a dead device."""
    tb = await dead_device_bring_up(dut)
    shapes = [(index % PIECE_IDS, MEM_WINDOW + PIECE_STRIDE * index + READ_REQUEST - LANES, 6, 2, BURST_INCR)
              for index in range(PIECE_READS)]
    reads = await issue_back_to_back(tb, shapes)

    errors = stimulus_errors(tb, reads)
    errors += answer_errors(tb, reads)
    tb.measure_answers("one_beat_piece_reads_dead_device", TIMEOUT, ("read",))
    finish(tb, errors)
