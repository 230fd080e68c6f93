import cocotb

from cocotb_top_errors import fill
from cocotb_top_outbound import (RawRead, RawWrite, containment_errors, finish, settled_writes,
                                 unprovoked_errors, write_errors)
from model.refmodel import ALL_ONES, BURST_FIXED, BURST_INCR, BURST_WRAP, LANES, OKAY, ReadAnswerModel, burst_lanes
from tb import MEM_WINDOW, Testbench

SHORT_TIMEOUT = 4000
AREA = 0x8_0000               # offset in BAR0 of the bytes read here
FOLLOW = 0x9_0000             # offset of the legal read after each burst
BURST_RESERVED = 3


async def bring_up(dut, timeout_cycles=None):
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1, timeout_cycles=timeout_cycles)
    tb.driver.log_rx_ends = True
    pcie = tb.outbound.decode(MEM_WINDOW).address
    tb.set_device_bytes(pcie + AREA, fill(7, 0x2_0000))
    return tb


def expected_response(tb, address, size, beats, burst):
    refused = tb.outbound.refused_response(address, size, beats, burst)
    return OKAY if refused is None else refused


def device_expected(tb, address, size, beats, burst):
    return bytes(tb.device_bytes(byte, 1)[0] for byte in tb.outbound.burst_read_addresses(address, size, beats,
                                                                                            burst))


async def follow_read(tb, axi_id, name):
    """A legal 128-byte read on the ID of the burst before it, which must return the device's bytes."""
    address = MEM_WINDOW + FOLLOW + 0x100 * axi_id
    pcie = tb.outbound.decode(address).address
    result = await tb.within(tb.cpu.read(address, 128, axi_id=axi_id), 4000, f"{name}: read behind it")
    errors = []
    if result.resp != OKAY or result.data != tb.device_bytes(pcie, 128):
        errors.append(f"{name}: read on ID {axi_id} behind it answered {int(result.resp)} "
                      f"{'with' if result.data == tb.device_bytes(pcie, 128) else 'without'} the device's bytes")
    return errors


async def burst_read(tb, axi_id, address, size, beats, burst, limit=4000):
    name = f"read {beats} x {1 << size} B burst {burst} at {address:#x}"
    start = len(tb.port.received)
    read = RawRead(tb, axi_id, address, size, beats, burst)
    await read.send_address()
    await tb.within(read.done(), limit, name)
    made = len(tb.port.received) - start
    request = read.request()
    response = expected_response(tb, address, size, beats, burst)
    errors = []
    if response == OKAY:
        expected = device_expected(tb, address, size, beats, burst)
        if not made:
            errors.append(f"{name}: no MRd on the link")
    else:
        expected = bytes([ALL_ONES]) * len(device_expected(tb, address, size, beats, burst))
        if made:
            errors.append(f"{name}: {made} TLPs on the link, expected none")
    # A beat wider than the bus is checked on the lanes the bus has.
    lanes = [(lane, offset, min(count, LANES - lane)) for lane, offset, count in burst_lanes(address, size, beats,
                                                                                             burst)]
    errors += [f"{name}: {error}" for error in ReadAnswerModel(0).beat_errors(
        request.responses, request.data, address, size, expected, {response}, lanes=lanes)]
    errors += await follow_read(tb, axi_id, name)
    return errors


async def burst_write(tb, axi_id, address, size, beats, burst, seed):
    name = f"write {beats} x {1 << size} B burst {burst} at {address:#x}"
    start = len(tb.port.received)
    write = RawWrite(tb, axi_id, address, size, beats, burst, seed)
    cocotb.start_soon(write.send_address())
    cocotb.start_soon(write.send_data())
    result = await tb.within(write.response(), 4000, f"{name}: B")
    response = expected_response(tb, address, size, beats, burst)
    errors = []
    if result.resp != response:
        errors.append(f"{name}: B resp {int(result.resp)}, expected {response}")
    expected = write.expected() if response == OKAY else {}
    if burst == BURST_FIXED and response == OKAY:
        # Every beat goes to the same bytes, so only the last one stays.
        await tb.cycles(2000)
        for byte, value in expected.items():
            if tb.device_bytes(byte, 1)[0] != value:
                errors.append(f"{name}: device byte {byte:#x} is not the last beat's")
                break
    else:
        tlps = await settled_writes(tb, start, expected)
        errors += write_errors(tb, name, tlps, expected)
    errors += await follow_read(tb, axi_id, name)
    return errors


@cocotb.test()
async def refused_fixed_read_256(dut):
    """A FIXED read of 256 beats of 64 bytes to a live device, more beats than read tags, is answered
    SLVERR with all-ones on every beat without a TLP, and the next read on its ID returns its data."""
    tb = await bring_up(dut, SHORT_TIMEOUT)
    first = tb.cycle
    errors = await burst_read(tb, 0, MEM_WINDOW + AREA, 6, 256, BURST_FIXED, SHORT_TIMEOUT + 2000)
    errors += await unprovoked_errors(tb)
    errors += await containment_errors(tb, first)
    finish(tb, errors)


@cocotb.test()
async def refused_bursts_and_limits(dut):
    """FIXED bursts of 17 beats, INCR bursts across a 4 KB boundary, burst type 3, WRAP bursts from an
    address off their beat size and beats of 128 bytes, read and written, get SLVERR without a TLP, a
    refused write after its W beats. FIXED of 16 beats, INCR ending at the last byte of a page and a
    narrow WRAP from an aligned address go to the device."""
    tb = await bring_up(dut)
    first = tb.cycle
    base = MEM_WINDOW + AREA
    errors = []
    errors += await burst_read(tb, 1, base + 0x40, 6, 17, BURST_FIXED)
    errors += await burst_write(tb, 2, base + 0x1040, 6, 17, BURST_FIXED, 1)
    errors += await burst_read(tb, 3, base + 0x2F80, 6, 4, BURST_INCR)
    errors += await burst_write(tb, 4, base + 0x3FC0, 6, 2, BURST_INCR, 2)
    errors += await burst_read(tb, 5, base + 0x4FF8, 3, 2, BURST_INCR)
    errors += await burst_read(tb, 1, base + 0xA000, 6, 4, BURST_RESERVED)
    errors += await burst_write(tb, 2, base + 0xB000, 6, 4, BURST_RESERVED, 5)
    errors += await burst_read(tb, 3, base + 0xC002, 2, 4, BURST_WRAP)
    errors += await burst_write(tb, 4, base + 0xD020, 6, 4, BURST_WRAP, 6)
    errors += await burst_read(tb, 5, base + 0xE000, 7, 1, BURST_INCR)
    errors += await burst_write(tb, 1, base + 0xF000, 7, 2, BURST_INCR, 7)
    errors += await burst_read(tb, 1, base + 0x5040, 6, 16, BURST_FIXED)
    errors += await burst_write(tb, 2, base + 0x6040, 6, 16, BURST_FIXED, 3)
    errors += await burst_read(tb, 3, base + 0x7F00, 6, 4, BURST_INCR)
    errors += await burst_write(tb, 4, base + 0x8F00, 6, 4, BURST_INCR, 4)
    errors += await burst_read(tb, 5, base + 0x9FF8, 3, 1, BURST_INCR)
    errors += await burst_read(tb, 2, base + 0x1_0004, 2, 4, BURST_WRAP)
    errors += await unprovoked_errors(tb)
    errors += await containment_errors(tb, first)
    finish(tb, errors)
