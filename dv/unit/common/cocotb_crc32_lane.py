import random
import zlib

import cocotb
from cocotb.triggers import FallingEdge

from unit.common.common_models import cycle_watchdog, ecrc, lcrc, reset, start_clock

DWS = 16
CRC_LATENCY = 2


def packet_beats(rng, dw_count, first_offset, empty_first, empty_last):
    """Split a packet of dw_count DWs into (mask, positions) beats.

    empty_first leading beats carry no packet DWs (framing DW at DW 15),
    empty_last adds a trailing one (LCRC DW alone in the next beat).
    """
    beats = [[] for _ in range(int(empty_first))]
    if empty_first:
        first_offset = 0
    position = first_offset
    remaining = dw_count
    while remaining:
        take = min(DWS - position, remaining)
        beats.append(list(range(position, position + take)))
        remaining -= take
        position = 0
    if empty_last:
        beats.append([])
    return beats


def zlib_crc(ecrc_mode, seq, payload):
    """The lane result from zlib, whose CRC-32 is the link CRC in transmit bit order."""
    if ecrc_mode:
        variant = bytearray(payload)
        variant[0] |= 0x01
        variant[2] |= 0x40
        return zlib.crc32(bytes(variant))
    return zlib.crc32(bytes([(seq >> 8) & 0x0F, seq & 0xFF]) + payload)


async def run_packets(dut, ecrc_mode, seed, count, leading=None, reference=None, cut=0.0):
    start_clock(dut)
    cocotb.start_soon(cycle_watchdog(dut.clk, 60 * count + 1000))
    rng = random.Random(seed)
    dut.in_valid.value = 0
    dut.in_first.value = 0
    dut.in_last.value = 0
    dut.in_dw_mask.value = 0
    dut.in_data.value = 0
    dut.in_seq.value = 0
    dut.in_abandon.value = 0
    await reset(dut)

    due = {}  # cycle: expected CRC
    cycle = 0
    checked = 0
    abandoned = 0

    async def clock_cycle(valid=False, data=0, mask=0, first=False, last=False, seq=0,
                          abandon=False):
        nonlocal cycle, checked
        await FallingEdge(dut.clk)
        out_valid = bool(dut.out_valid.value)
        assert out_valid == (cycle in due), f"cycle {cycle}: out_valid {out_valid}"
        if out_valid:
            got = int(dut.out_crc.value)
            expected = due.pop(cycle)
            assert got == expected, f"cycle {cycle}: crc {got:08x}, expected {expected:08x}"
            checked += 1
        dut.in_valid.value = int(valid)
        dut.in_data.value = data
        dut.in_dw_mask.value = mask
        dut.in_first.value = int(first)
        dut.in_last.value = int(last)
        dut.in_seq.value = seq
        dut.in_abandon.value = int(abandon)
        cycle += 1

    for _ in range(count):
        dw_count = rng.choice([1, 2, 3, 4, 5, 8, 15, 16, 17, 31, 32, 33]
                              + [rng.randrange(1, 80)] * 4)
        if ecrc_mode:
            dw_count = max(dw_count, 3)
        payload = rng.randbytes(4 * dw_count)
        seq = rng.randrange(4096)
        if reference is None:
            expected = ecrc(payload) if ecrc_mode else lcrc(seq, payload)
        else:
            expected = reference(ecrc_mode, seq, payload)
        first_offset = rng.randrange(DWS)
        empty_first = leading(rng) if leading else int(rng.random() < 0.1)
        beats = packet_beats(rng, dw_count, first_offset, empty_first, rng.random() < 0.1)

        # a cut packet is dropped with its last beat sent or in a later idle cycle
        kept = len(beats)
        abandon_with_beat = False
        if cut and len(beats) > 1 and rng.random() < cut:
            kept = rng.randrange(1, len(beats))
            abandon_with_beat = rng.random() < 0.5
            abandoned += 1

        next_dw = 0
        for index, positions in enumerate(beats[:kept]):
            # DWs outside the mask carry noise
            words = [rng.getrandbits(32) for _ in range(DWS)]
            mask = 0
            for position in positions:
                words[position] = int.from_bytes(payload[4 * next_dw:4 * next_dw + 4], "little")
                mask |= 1 << position
                next_dw += 1
            data = 0
            for position in reversed(range(DWS)):
                data = (data << 32) | words[position]
            last = index == len(beats) - 1
            if last:
                due[cycle + CRC_LATENCY] = expected
            abandon = abandon_with_beat and index == kept - 1
            await clock_cycle(True, data, mask, index == 0, last, seq if index == 0 else 0, abandon)
            # stalls inside and between packets
            while rng.random() < 0.2:
                await clock_cycle()

        # the rest of the cut, or an abandon with no packet open
        if kept < len(beats) and not abandon_with_beat:
            await clock_cycle(abandon=True)
        elif cut and rng.random() < cut / 4:
            await clock_cycle(abandon=True)
    for _ in range(CRC_LATENCY + 2):
        await clock_cycle()
    assert checked == count - abandoned and not due


@cocotb.test()
async def random_packets(dut):
    ecrc_mode = bool(int(dut.ECRC.value))
    await run_packets(dut, ecrc_mode, 51 + ecrc_mode, 600)


@cocotb.test()
async def empty_leading_beats(dut):
    """Two or three beats without packet DWs open each packet, checked against zlib."""
    ecrc_mode = bool(int(dut.ECRC.value))
    await run_packets(dut, ecrc_mode, 61 + ecrc_mode, 300, leading=lambda rng: rng.choice([2, 2, 3]),
                      reference=zlib_crc)


@cocotb.test()
async def abandoned_packets(dut):
    """Packets cut after one or more beats by in_abandon, then whole packets on the same lane."""
    ecrc_mode = bool(int(dut.ECRC.value))
    await run_packets(dut, ecrc_mode, 71 + ecrc_mode, 600, leading=lambda rng: rng.choice([0, 0, 1, 2]),
                      cut=0.3)
