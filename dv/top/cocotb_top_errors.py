import bisect
import random
from collections import Counter, deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from env.link_model import LinkConfig
from env.ltssm import signal_bit
from env.packets import Packet, tlp_packet
from env.tlp import CPL_CA, ERR_FATAL, MSG_ROUTE_RC, cpl_tlp, decode, mrd_tlp, msg_tlp, mwr_tlp
from model.rules import expected_initfc, named_config, read_bytes_wanted
from model.refmodel import ErrorExpectation
from model.scoreboard import SLVERR, AxiRequest, ContainmentChecker, TagScoreboard
from tb import CLOCK_PS, DEVICE_ID, HOST_BUFFER, MEM_WINDOW, Testbench, measure

TIMEOUT = 3000
RECEIVE_PIPELINE = 6          # lrc_dl_rx and lrc_rx_tl stages before an error is detected
ALL_ONES = (1 << 512) - 1


def fill(seed, length):
    return bytes(((seed * 71 + k * 3) ^ (k >> 2)) & 0xFF for k in range(length))


class PacketInjector:
    """Puts raw packets on the link ahead of the link model's own and records its new TLPs."""

    def __init__(self, link):
        self.link = link
        self.queue = deque()
        self.sent = []                  # (sequence number, TLP) of first transmissions
        take = link._take_packet

        def take_packet():
            if self.queue:
                return self.queue.popleft()
            packet = take()
            if packet is not None and packet.info and packet.info[0] == "tlp" and not packet.info[2]:
                self.sent.append((packet.info[1], packet.info[3]))
            return packet

        link._take_packet = take_packet

    def duplicate(self, seq, raw):
        self.queue.append(Packet(tlp_packet(seq, raw), info=("duplicate", seq)))

    def corrupted(self, raw):
        dws = tlp_packet(self.link.next_transmit_seq, raw)
        dws[-1] ^= 1 << 7
        self.queue.append(Packet(dws, info=("corrupted",)))

    def nullified(self, raw):
        dws = tlp_packet(self.link.next_transmit_seq, raw, nullify=True)
        self.queue.append(Packet(dws, bad=True, info=("nullified",)))


def written_bytes(writes):
    return sum(len(write.data) for write in writes if write.b_cycle is not None)


def posted_credits_left(link):
    limit = link.fc_limit["P"]
    consumed = link.fc_consumed["P"]
    return (limit[0] - consumed[0]) % 256, (limit[1] - consumed[1]) % 4096


async def contain_status(tb):
    return await tb.read_reg("LRC_CONTAIN_STATUS")


async def release_containment(tb, cycles=40000):
    ready = tb.reg("LRC_CONTAIN_STA_READY")
    for _ in range(cycles // 50):
        if await contain_status(tb) & ready:
            break
        await tb.cycles(50)
    await tb.write_reg("LRC_CONTAIN_CONTROL", tb.reg("LRC_CONTAIN_CTL_RELEASE"))
    status = await contain_status(tb)
    assert not status & tb.reg("LRC_CONTAIN_STA_ACTIVE"), f"release not accepted: {status:#x}"


async def refuse_early_release(tb):
    """Release written while the drain still runs must be refused."""
    await tb.wait_for(lambda: any(value for _, value in tb.disable_log[1:]), 400, "disable request")
    await tb.write_reg("LRC_CONTAIN_CONTROL", tb.reg("LRC_CONTAIN_CTL_RELEASE"))
    status = await contain_status(tb)
    refused = bool(status & tb.reg("LRC_CONTAIN_STA_REFUSED")) and bool(status & tb.reg("LRC_CONTAIN_STA_ACTIVE"))
    if refused:
        await tb.write_reg("LRC_CONTAIN_STATUS", tb.reg("LRC_CONTAIN_STA_REFUSED"))
    return refused


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset pin with the link up and traffic in flight, then an access in the first cycle after."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1)
    for index in range(40):
        tb.cpu.master.init_write(MEM_WINDOW + 0x100 * index, fill(index, 256), awid=index % 4)
        tb.device_write(HOST_BUFFER + 0x100 * index, fill(index + 1, 256))
    await tb.cycles(150)
    assert tb.link.active

    await tb.reset(8, settle=False)
    apb = cocotb.start_soon(tb.apb.read(tb.reg("LRC_ID"), immediate=True))
    read = cocotb.start_soon(tb.cpu.read(MEM_WINDOW, 64, axi_id=1))
    value = await tb.within(apb, 2000, "APB read in the first cycle after reset")
    assert value == tb.reg("LRC_ID_RESET"), f"ID {value:#x}"
    result = await tb.within(read, 4000, "AXI read in the first cycle after reset")
    assert result.resp == 3, f"read before windows are set up: resp {result.resp}, expected DECERR"

    await tb.link_active(40000)
    assert tb.driver.ltssm.downs >= 1, "the partner was never taken down after the reset"
    tb.responses.writes.clear()
    tb.responses.reads.clear()
    tb.host.writes.clear()
    await tb.configure(mps_code=1)
    for index in range(8):
        data = fill(index + 50, 128)
        await tb.within(tb.cpu.write(MEM_WINDOW + 0x8000 + 0x100 * index, data), 20000, "write after reset")
        result = await tb.within(tb.cpu.read(MEM_WINDOW + 0x8000 + 0x100 * index, 128), 20000, "read after reset")
        assert bytes(result.data) == data
        tb.device_write(HOST_BUFFER + 0x40000 + 0x100 * index, data)
    await tb.wait_for(lambda: tb.link.outstanding() == 0 and tb.host.idle(), 20000, "device writes after reset")
    await tb.cycles(100)
    assert tb.host.dump(HOST_BUFFER + 0x40700, 128) == fill(57, 128)
    tb.check(require_answers=False)


@cocotb.test()
async def containment_err_fatal(dut):
    """ERR_FATAL with reads outstanding: disable fast, SLVERR all-ones within timeout + 64, release."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1, timeout_cycles=TIMEOUT)
    tb.watch_answers()
    tb.port.swallow_requests = True
    tb.driver.log_rx_ends = True
    reads = [cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x1000 * k, 64 << (k % 4), axi_id=k % 8))
             for k in range(12)]
    await tb.wait_for(lambda: len(tb.port.swallowed) >= 12, 8000, "reads at the device")
    tb.device_send(msg_tlp(ERR_FATAL, requester_id=DEVICE_ID, routing=MSG_ROUTE_RC))
    refused = cocotb.start_soon(refuse_early_release(tb))
    await tb.wait_for(lambda: any(info and info[0] == "tlp" and decode(info[3]).is_msg
                                  for _, info in tb.driver.rx_ends), 4000, "ERR_FATAL sent")
    end = next(cycle for cycle, info in tb.driver.rx_ends if info and info[0] == "tlp" and decode(info[3]).is_msg)
    checker = ContainmentChecker(TIMEOUT)
    checker.detected(end + RECEIVE_PIPELINE)
    await tb.wait_for(lambda: any(cycle >= end and value for cycle, value in tb.disable_log), 200,
                      "link_disable_req after ERR_FATAL")
    checker.disable_seen(next(cycle for cycle, value in tb.disable_log if cycle >= end and value))
    for read in reads:
        await tb.within(read, TIMEOUT + 2000, "read answered during containment")
    status = await contain_status(tb)
    assert status & tb.reg("LRC_CONTAIN_STA_ACTIVE") and status & tb.reg("LRC_CONTAIN_STA_CAUSE_MESSAGE"), \
        f"CONTAIN_STATUS {status:#x}"

    late = await tb.within(tb.cpu.read(MEM_WINDOW + 0x40, 64, axi_id=9), 200, "new read during containment")
    assert late.resp == SLVERR and bytes(late.data) == bytes([0xFF]) * 64
    answered = [r for r in tb.responses.completed if r.kind == "read"]
    tb.measure_answers("containment_err_fatal", TIMEOUT, ("read",))
    errors = checker.check_answers(answered)
    assert not errors, "; ".join(errors[:6])

    assert await refused, "release accepted before the drain completed"
    tb.port.swallow_requests = False
    await release_containment(tb)
    await tb.link_active(40000)
    data = fill(3, 64)
    await tb.within(tb.cpu.write(MEM_WINDOW + 0x2000, data), 20000, "write after release")
    result = await tb.within(tb.cpu.read(MEM_WINDOW + 0x2000, 64), 20000, "read after release")
    assert bytes(result.data) == data
    tb.check()


@cocotb.test()
async def dr1_posted_ring_full_with_bad_tlps(dut):
    """AW held until the posted ring is full, then duplicates and corrupted TLPs: memory intact.

    A second round fills the ring to within 16 bytes and sends the bad TLPs while it stays full.
    """
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1)
    tb.track_inbound()
    tb.host.held.add("aw")
    for index in range(200):
        tb.device_write(HOST_BUFFER + 0x100 * index, fill(index, 256))
    await tb.cycles(4000)
    tb.link.config.duplicate_out = 0.2
    tb.link.config.corrupt_out = 0.1
    tb.link.config.nullify_out = 0.05
    for index in range(200, 260):
        tb.device_write(HOST_BUFFER + 0x100 * index, fill(index, 256))
    await tb.cycles(4000)
    tb.host.held.discard("aw")
    await tb.wait_for(lambda: tb.link.outstanding() == 0 and tb.host.idle(), 100000, "writes drained")
    tb.link.config.duplicate_out = tb.link.config.corrupt_out = tb.link.config.nullify_out = 0.0
    await tb.cycles(200)
    wrong = [k for k in range(260) if tb.host.dump(HOST_BUFFER + 0x100 * k, 256) != fill(k, 256)]
    assert not wrong, f"host memory wrong for writes {wrong[:8]}"
    assert tb.link.stats["tx_duplicates"] and tb.link.stats["tx_corrupted"]

    # RING FULL
    # At MPS 512 the advertised posted data credits fit in 64 TLPs, within
    # the header credits, so the ring can be filled to the last credit. Bad
    # TLPs then need no credit: duplicates of accepted TLPs, and corrupted or
    # nullified ones carrying the next sequence number.
    injector = PacketInjector(tb.link)
    await tb.write_reg("LRC_CFG_DEVICE_CONTROL", 2 << tb.reg("LRC_CFG_DEVCTL_MPS_SHIFT")
                       | 2 << tb.reg("LRC_CFG_DEVCTL_MRRS_SHIFT"))
    tb.bridge.mps_code = 2
    advertised = expected_initfc(named_config("LRC_DEFAULT_CONFIG"))["P"]
    await tb.wait_for(lambda: posted_credits_left(tb.link) == advertised, 40000, "posted credits returned")
    tb.host.held.update(("aw", "w"))
    writes_before = len(tb.host.writes)
    base = HOST_BUFFER + 0x20000
    ring_bytes = advertised[1] * 16
    sizes = [512] * (ring_bytes // 512) + [ring_bytes % 512]
    for index, size in enumerate(sizes):
        tb.device_write(base + 0x200 * index, fill(300 + index, size))
    await tb.wait_for(lambda: not tb.link.tx_app and not tb.link.replay_buffer, 20000,
                      "ring filled and acknowledged")
    await tb.cycles(600)
    assert posted_credits_left(tb.link)[1] == 0, \
        f"posted credits {posted_credits_left(tb.link)} returned while AW and W are held"

    accepted = injector.sent[-len(sizes):]
    poison = HOST_BUFFER + 0x30000
    stray = mwr_tlp(poison, fill(99, 512), requester_id=DEVICE_ID)
    for seq, raw in accepted[-4:]:
        injector.duplicate(seq, raw)
    injector.corrupted(stray)
    injector.nullified(stray)
    for seq, raw in accepted[:2] + accepted[-2:]:
        injector.duplicate(seq, raw)
    injector.nullified(stray)
    await tb.wait_for(lambda: not injector.queue and tb.link.packer.idle(), 2000, "bad TLPs sent")
    await tb.cycles(1500)

    tb.host.held.difference_update(("aw", "w"))
    await tb.wait_for(lambda: written_bytes(tb.host.writes[writes_before:]) >= sum(sizes) and tb.host.idle(),
                      40000, "full ring drained")
    await tb.cycles(200)
    written = Counter()
    for write in tb.host.writes[writes_before:]:
        written.update(write.data.keys())
    expected = set(range(base, base + sum(sizes)))
    twice = sorted(a for a, n in written.items() if n > 1)
    missing = sorted(expected - set(written))
    extra = sorted(set(written) - expected)
    assert not twice, f"{len(twice)} bytes written more than once, first {twice[0]:#x}"
    assert not missing, f"{len(missing)} bytes never written, first {missing[0]:#x}"
    assert not extra, f"{len(extra)} bytes written outside the writes, first {extra[0]:#x}"
    wrong = [k for k, size in enumerate(sizes) if tb.host.dump(base + 0x200 * k, size) != fill(300 + k, size)]
    assert not wrong, f"host memory wrong for full-ring writes {wrong[:8]}"
    assert tb.host.dump(poison, 512) == bytes(512), "corrupted or nullified TLP reached host memory"
    tb.check()


@cocotb.test()
async def dr3_np_credits_withheld_past_timeout(dut):
    """Reads stuck for NP credit past the timeout are answered and never reach the link later."""
    tb = Testbench(dut)
    await tb.bring_up(timeout_cycles=TIMEOUT)
    # Nine timeouts in a row would be a storm and contain the port.
    await tb.write_reg("LRC_STORM_THRESHOLD", 0)
    tags = TagScoreboard()
    await tb.within(tb.cpu.read(MEM_WINDOW, 64), 20000, "warm-up read")
    tb.port.hold_credit.add("NP")
    for _ in range(130):
        await tb.within(tb.cpu.read(MEM_WINDOW + 0x100, 4), 20000, "read using up NP credits")
    before = len(tb.port.received)
    stuck = [cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x200 + 0x40 * k, 64, axi_id=k % 4)) for k in range(6)]
    for read in stuck:
        result = await tb.within(read, TIMEOUT + 2000, "read stuck for credit")
        assert result.resp == SLVERR, f"stuck read resp {result.resp}"
    tb.port.return_held_credits()
    await tb.cycles(2000)
    leaked = [raw for _, raw in tb.port.received[before:] if decode(raw).is_mem]
    assert not leaked, f"{len(leaked)} timed-out reads reached the link after credits returned"
    tb.set_device_bytes(tb.outbound.decode(MEM_WINDOW + 0x200).address, fill(9, 384))
    start = len(tb.port.received)
    for index in range(6):
        result = await tb.within(tb.cpu.read(MEM_WINDOW + 0x200 + 0x40 * index, 64), 20000, "read after credits")
        assert bytes(result.data) == fill(9, 384)[0x40 * index:0x40 * index + 64]
    for cycle, raw in tb.port.received[start:]:
        header = decode(raw)
        if header.is_mem and not header.has_data:
            tags.request(cycle, header.tag)
            tags.complete(header.tag)
    assert not tags.errors, tags.errors
    tb.check(require_answers=False)


@cocotb.test()
async def dr5_hot_reset_with_requests_outstanding(dut):
    """Hot reset with RREADY low and device reads outstanding: one answer each, clean retrain."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1, timeout_cycles=TIMEOUT)
    tb.port.swallow_requests = True
    tb.cpu.hold("r", True)
    tb.host.held.add("r")
    tb.host.load(HOST_BUFFER, fill(5, 4096))
    reads = [cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x100 * k, 128, axi_id=k % 4)) for k in range(8)]
    for index in range(8):
        tb.device_read(HOST_BUFFER + 0x100 * index, 256, tag=index)
    await tb.cycles(1500)
    control = await tb.read_reg("LRC_CFG_BRIDGE_CONTROL")
    await tb.write_reg("LRC_CFG_BRIDGE_CONTROL", control | tb.reg("LRC_CFG_BRIDGE_SEC_BUS_RESET"))
    await tb.cycles(200)
    await tb.write_reg("LRC_CFG_BRIDGE_CONTROL", control)
    await tb.cycles(1000)
    tb.host.held.discard("r")
    await tb.cycles(500)
    tb.cpu.hold("r", False)
    for read in reads:
        await tb.within(read, TIMEOUT + 4000, "CPU read across hot reset")
    tb.port.swallow_requests = False
    await tb.link_active(40000)
    assert tb.driver.ltssm.downs >= 1, "hot reset never took the link down"
    data = fill(11, 128)
    await tb.within(tb.cpu.write(MEM_WINDOW + 0x3000, data), 20000, "write after hot reset")
    result = await tb.within(tb.cpu.read(MEM_WINDOW + 0x3000, 128), 20000, "read after hot reset")
    assert bytes(result.data) == data
    tb.check()


@cocotb.test()
async def dr7_timeout_storm_answer_bound(dut):
    """Reads of mixed sizes to a dead device: each answered within acceptance + timeout + 64."""
    tb = Testbench(dut)
    await tb.bring_up(timeout_cycles=TIMEOUT)
    tb.port.swallow_requests = True
    sizes = [4096, 64, 4096, 128, 512, 4096, 4, 2048] * 4
    reads = [cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x1000 * (k % 64), size, axi_id=k % 16))
             for k, size in enumerate(sizes)]
    for read in reads:
        await tb.within(read, 4 * TIMEOUT + 20000, "read to a dead device")
    checker = ContainmentChecker(TIMEOUT)
    errors = checker.check_answers([r for r in tb.responses.completed if r.kind == "read"])
    assert not errors, "; ".join(errors[:6])
    tb.check()


@cocotb.test()
async def dr8_small_reads_completions_two_per_beat(dut):
    """256 reads of 4 bytes, completions packed two per beat in random tag order."""
    tb = Testbench(dut)
    await tb.bring_up()
    tb.port.swallow_requests = True
    rng = random.Random(8)
    tb.set_device_bytes(tb.outbound.decode(MEM_WINDOW).address, fill(2, 4096))
    reads = [cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 4 * k, 4, axi_id=k % 256)) for k in range(256)]
    answered = 0
    while answered < 256:
        await tb.wait_for(lambda: tb.port.swallowed, 20000, "MRd at the device")
        await tb.cycles(200)
        batch = [raw for _, raw in tb.port.swallowed]
        tb.port.swallowed.clear()
        rng.shuffle(batch)
        for raw in batch:
            tb.complete_request(raw, lambda a: tb.device_bytes(a, 1)[0])
        answered += len(batch)
    for index, read in enumerate(reads):
        result = await tb.within(read, 20000, "small read")
        assert bytes(result.data) == fill(2, 4096)[4 * index:4 * index + 4], f"read {index}"
    tb.check()


@cocotb.test()
async def dr13_config_write_with_tags_exhausted(dut):
    """All tags held with RREADY low, a configuration write, then MMIO writes still get B."""
    tb = Testbench(dut)
    await tb.bring_up()
    tb.cpu.hold("r", True)
    reads = [cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x80 * k, 128, axi_id=k % 32)) for k in range(300)]
    await tb.cycles(4000)
    config = cocotb.start_soon(tb.cpu.write(tb.ecam_address(1, 0, 0, 0x3C), (0x22).to_bytes(4, "little"),
                                            axi_id=40, size=2))
    writes = [cocotb.start_soon(tb.cpu.write(MEM_WINDOW + 0x40000 + 0x40 * k, fill(k, 64), axi_id=41 + k % 4))
              for k in range(16)]
    for write in writes:
        result = await tb.within(write, 8000, "MMIO write behind a configuration write")
        assert result.resp == 0
    tb.cpu.hold("r", False)
    await tb.within(config, 40000, "configuration write")
    for read in reads:
        await tb.within(read, 100000, "read after RREADY released")
    assert tb.endpoints[0].interrupt_line == 0x22
    tb.check()


def combination_tlps(tb, classes, tags):
    """Three TLPs of the given classes for the three-headers beat."""
    tlps = []
    for index, kind in enumerate(classes):
        if kind == "P":
            tlps.append(mwr_tlp(HOST_BUFFER + 0x1000 * index + 0x40, fill(index, 4 if index < 2 else 40),
                                requester_id=DEVICE_ID))
        elif kind == "NP":
            tlps.append(mrd_tlp(HOST_BUFFER + 0x800, 4, requester_id=DEVICE_ID, tag=200 + index))
        else:
            request = decode(tags.pop(0))
            wanted = read_bytes_wanted(request)
            data = bytes(tb.device_bytes(a, 1)[0] for a in range(wanted[0], wanted[-1] + 1))
            tlps.append(cpl_tlp(request.requester_id, request.tag, data, completer_id=DEVICE_ID,
                                byte_count=len(data), lower_address=wanted[0] & 0x7F))
    return tlps


@cocotb.test()
async def dr6_three_headers_in_one_beat(dut):
    """A header straddling into a beat and two new starts, for every class mix."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1)
    tb.port.swallow_requests = True
    tb.host.load(HOST_BUFFER, fill(4, 0x4000))
    tb.set_device_bytes(tb.outbound.decode(MEM_WINDOW).address, fill(6, 0x1000))
    mixes = [(a, b, c) for a in ("P", "NP", "CPL") for b in ("P", "NP", "CPL") for c in ("P", "NP", "CPL")]
    for mix in mixes:
        needed = mix.count("CPL")
        reads = [cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x10 * k, 4, axi_id=k)) for k in range(needed)]
        await tb.wait_for(lambda: len(tb.port.swallowed) >= needed, 4000, "CPU reads at the device")
        captured = [raw for _, raw in tb.port.swallowed]
        tb.port.swallowed.clear()
        await tb.wait_for(lambda: tb.link.outstanding() == 0, 4000, "link idle")
        await tb.cycles(600)
        tb.port.direct_completions.clear()
        tb.link.packer.place.extend([14, None, 12])
        for raw in combination_tlps(tb, mix, captured):
            tb.port.send_direct(raw)
        for read in reads:
            result = await tb.within(read, 8000, f"CPU read completed in mix {mix}")
            assert result.resp == 0, f"mix {mix}: resp {result.resp}"
        await tb.wait_for(lambda: tb.link.outstanding() == 0 and tb.host.idle(), 8000, f"mix {mix} drained")
        await tb.cycles(100)
        for index, kind in enumerate(mix):
            if kind == "P":
                size = 4 if index < 2 else 40
                got = tb.host.dump(HOST_BUFFER + 0x1000 * index + 0x40, size)
                assert got == fill(index, size), f"mix {mix}: write {index} lost"
                tb.host.load(HOST_BUFFER + 0x1000 * index + 0x40, bytes(size))
            elif kind == "NP":
                assert any(decode(raw).tag == 200 + index for _, raw in tb.port.direct_completions), \
                    f"mix {mix}: read {index} never completed"
    tb.check()


@cocotb.test()
async def dr2_ecc_double_bit_each_ram(dut):
    """Double-bit injection per RAM: no corrupted byte leaves, containment follows."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1, timeout_cycles=TIMEOUT)
    errors = []
    for ram in range(tb.reg("LRC_NUM_RAMS")):
        await tb.write_reg("LRC_ECC_INJECT", tb.reg("LRC_ECC_INJECT_DOUBLE"), ram)
        start = len(tb.port.received)
        writes_before = len(tb.host.writes)
        if ram in (0, 1):
            tb.link.config.corrupt_in = 1.0
        for index in range(4):
            data = fill(ram * 8 + index, 256)
            cocotb.start_soon(tb.cpu.write(MEM_WINDOW + 0x1000 * ram + 0x100 * index, data))
            tb.device_write(HOST_BUFFER + 0x1000 * ram + 0x100 * index, data)
            tb.device_read(HOST_BUFFER + 0x1000 * ram, 256, tag=ram * 8 + index)
        await tb.cycles(300)
        tb.link.config.corrupt_in = 0.0
        read = cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x1000 * ram, 256))
        await tb.cycles(3000)
        status = await tb.read_reg("LRC_ECC_STATUS", ram)
        contain = await contain_status(tb)
        uncorrectable = bool(status & tb.reg("LRC_ECC_STATUS_UNCORRECTABLE"))
        if not uncorrectable:
            errors.append(f"RAM {ram}: injected double-bit error never reported (ECC_STATUS {status:#x})")
        elif not contain & tb.reg("LRC_CONTAIN_STA_ACTIVE"):
            errors.append(f"RAM {ram}: uncorrectable error without containment ({contain:#x})")
        for _, raw in tb.port.received[start:]:
            header = decode(raw)
            if header.is_mem and header.has_data:
                offset = header.address - tb.outbound.decode(MEM_WINDOW + 0x1000 * ram).address
                index = offset // 0x100
                expected = fill(ram * 8 + index, 256)[offset % 0x100:offset % 0x100 + 4 * header.payload_dw]
                if raw[header.header_bytes:header.header_bytes + len(expected)] != expected:
                    errors.append(f"RAM {ram}: corrupted MWr reached the link at {header.address:#x}")
        for write in tb.host.writes[writes_before:]:
            for address, value in write.data.items():
                offset = address - HOST_BUFFER - 0x1000 * ram
                if 0 <= offset < 0x400 and value != fill(ram * 8 + offset // 0x100, 256)[offset % 0x100]:
                    errors.append(f"RAM {ram}: corrupted byte written to host at {address:#x}")
                    break
        if read.done():
            result = read.result()
            if result.resp == 0 and bytes(result.data) != tb.device_bytes(
                    tb.outbound.decode(MEM_WINDOW + 0x1000 * ram).address, 256):
                errors.append(f"RAM {ram}: R returned corrupted data with OKAY")
        if contain & tb.reg("LRC_CONTAIN_STA_ACTIVE"):
            await release_containment(tb)
            await tb.link_active(40000)
            await tb.configure(mps_code=1, timeout_cycles=TIMEOUT)
    assert not errors, "\n".join(errors)


@cocotb.test()
async def dr15_posted_credit_withheld(dut):
    """The device stops granting posted credits: the blocked write is answered through containment."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1, timeout_cycles=TIMEOUT)
    tb.watch_answers()
    tb.port.hold_credit.add("P")
    writes = [cocotb.start_soon(tb.cpu.write(MEM_WINDOW + 0x100 * (k % 1024), fill(k, 256), axi_id=k % 8))
              for k in range(400)]
    for write in writes:
        await tb.within(write, 4 * TIMEOUT + 40000, "write while posted credits are withheld")
    tb.measure_answers("dr15_posted_credit_withheld", TIMEOUT)
    overdue = tb.late_answers("write", TIMEOUT)
    assert not overdue, "\n".join(overdue[:8])
    status = await contain_status(tb)
    assert status & tb.reg("LRC_CONTAIN_STA_ACTIVE"), f"no containment: {status:#x}"
    later = await tb.within(tb.cpu.write(MEM_WINDOW, fill(1, 64)), TIMEOUT + 200, "write during containment")
    assert later.resp == SLVERR
    tb.port.return_held_credits()
    await release_containment(tb)
    await tb.link_active(40000)
    tb.check()


# WRITE DEADLINES
FREE_BEATS = 12               # counted beats a deadline takes before each further one moves it two cycles earlier
FIXED_BEFORE = 3              # WVALID low this close to the deadline no longer moves it
ONE_POSTED_HEADER = {"P": (1, 2047), "NP": (127, 2047), "CPL": (0, 0)}
STALL_SIZE = 4                # 16-byte beats, each its own MWr, so the P queue fills early in the burst
REFUSED_CYCLES = 64


class WChannel:
    """Edges of the W handshakes and of the cycles with WVALID low, as the subordinate monitor counts edges."""

    def __init__(self, tb):
        self.tb = tb
        self.taken = []
        self.idle = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = int(get_sim_time("ps")) // CLOCK_PS
            if not signal_bit(dut.s_axi_wvalid):
                self.idle.append(cycle)
            elif signal_bit(dut.s_axi_wready):
                self.taken.append(cycle)
            else:
                self.refused(cycle)

    def refused(self, cycle):
        """A beat offered and not taken, which this monitor does not count."""

    def quiet_since(self):
        return max(self.taken[-1:] + self.idle[-1:], default=0)


@dataclass
class WriteDeadline:
    request: AxiRequest
    counted: int                  # own beats plus the beats owed to earlier writes at the AW handshake
    paused: int
    due: int
    last_w: int = None


def write_deadlines(tb, channel, timeout):
    """Deadline of every write seen on the port, from its AW handshake, its counted beats and its paused cycles.

    The channel must have watched W since before the first write.
    """
    writes = sorted((request for request in tb.responses.completed + tb.responses.outstanding()
                     if request.kind == "write"), key=lambda request: request.accept_cycle)
    deadlines = []
    beats = 0
    for request in writes:
        owed = max(0, beats - bisect.bisect_left(channel.taken, request.accept_cycle))
        beats += request.beats
        last_w = channel.taken[beats - 1] if len(channel.taken) >= beats else None
        counted = owed + request.beats
        due = request.accept_cycle + timeout - 2 * max(0, counted - FREE_BEATS)
        paused = 0
        for cycle in channel.idle[bisect.bisect_right(channel.idle, request.accept_cycle):]:
            if (last_w is not None and cycle >= last_w) or cycle >= due - FIXED_BEFORE:
                break
            paused += 1
            due += 1
        deadlines.append(WriteDeadline(request, counted, paused, due, last_w))
    return deadlines


def deadline_of(deadlines, accepted):
    return next(deadline for deadline in deadlines if deadline.request.accept_cycle == accepted)


def expected_detection(deadlines, since):
    """First deadline that passed without a B among the writes accepted since the given cycle."""
    due = [deadline for deadline in deadlines if deadline.request.accept_cycle >= since
           and (deadline.request.done_cycle is None or deadline.request.done_cycle > deadline.due)]
    return min(due, key=lambda deadline: deadline.due, default=None)


def write_answer_errors(tb, deadlines, timeout, since):
    """B of every write accepted since the given cycle by its AW plus timeout plus 64 plus its paused cycles.

    Cycles in which the host held a B of the write's own ID are left out.
    """
    errors = []
    bound = timeout + ContainmentChecker.ANSWER_MARGIN
    for deadline in deadlines:
        request = deadline.request
        if request.accept_cycle < since:
            continue
        name = f"write ID {request.axi_id:#x} at {request.address:#x} accepted at {request.accept_cycle}"
        if request.done_cycle is None:
            errors.append(f"{name} never answered")
            continue
        held = tb.held.own("write", request.axi_id, request.accept_cycle, request.done_cycle)
        took = request.done_cycle - request.accept_cycle - held - deadline.paused
        if took > bound:
            errors.append(f"{name} answered at {request.done_cycle}, {took} cycles later not counting {held} held "
                          f"by the host and {deadline.paused} paused, bound {timeout} + "
                          f"{ContainmentChecker.ANSWER_MARGIN}")
    return errors


def measure_write_answers(tb, name, deadlines, timeout, since):
    """MEASURE line of the worst write answer past the timeout, paused cycles and host-held B left out."""
    worst = None
    for deadline in deadlines:
        request = deadline.request
        if request.accept_cycle < since or request.done_cycle is None:
            continue
        held = tb.held.own("write", request.axi_id, request.accept_cycle, request.done_cycle)
        past = request.done_cycle - request.accept_cycle - held - deadline.paused - timeout
        if worst is None or past > worst[0]:
            worst = (past, deadline)
    if worst is None:
        raise AssertionError("no write answered, so the answer bound has no figure")
    past, deadline = worst
    tb.log.info("worst write answer: ID %#x accepted %d, answered %d, %d beats counted, %d paused, %+d cycles "
                "past the timeout", deadline.request.axi_id, deadline.request.accept_cycle,
                deadline.request.done_cycle, deadline.counted, deadline.paused, past)
    measure(tb.log, f"{name}_b_past_timeout", past, "cycles", f"<= {ContainmentChecker.ANSWER_MARGIN}")


async def spend_posted_credit(tb, address=MEM_WINDOW + 0x400):
    """Withhold posted credits and spend the one posted header on a 256-byte write that reaches the link."""
    tb.port.hold_credit.add("P")
    sent = len(tb.port.received)
    result = await tb.within(tb.cpu.write(address, fill(20, 256), axi_id=2), 4000, "write that spends the credit")
    await tb.wait_for(lambda: any(decode(raw).is_mem and decode(raw).has_data for _, raw in tb.port.received[sent:]),
                      4000, "MWr of the write that spends the credit")
    return result


async def start_stalled_write(tb, address, axi_id, seed, host_delay=0):
    """A 4 KB write of 16-byte beats and the cycle of its AW handshake.

    The host holds the W data back for host_delay cycles after the handshake.
    """
    aws = len(tb.monitor.aw_log)
    tb.cpu.hold("w", bool(host_delay))
    task = cocotb.start_soon(tb.cpu.write(address, fill(seed, 4096), axi_id=axi_id, size=STALL_SIZE))
    await tb.wait_for(lambda: len(tb.monitor.aw_log) > aws, 400, "AW of the stalled write")
    await tb.cycles(host_delay)
    tb.cpu.hold("w", False)
    return task, tb.monitor.aw_log[aws][0]


async def w_refused(tb, channel, limit=4000):
    """Wait until W has been offered without a handshake for REFUSED_CYCLES cycles."""
    await tb.wait_for(lambda: tb.monitor.cycle - channel.quiet_since() >= REFUSED_CYCLES, limit,
                      "W data refused by the block")


@cocotb.test()
async def dr15_aw_deadline_w_refused(dut):
    """W offered but refused behind withheld posted credits: containment at the deadline, SLVERR, clean release."""
    tb = Testbench(dut, link_config=LinkConfig(name="device", advertise=ONE_POSTED_HEADER))
    await tb.bring_up(mps_code=1, timeout_cycles=TIMEOUT)
    tb.watch_answers()
    channel = WChannel(tb)
    since = tb.monitor.cycle
    result = await spend_posted_credit(tb)
    assert result.resp == 0
    target = tb.outbound.decode(MEM_WINDOW + 0x1000).address
    before = tb.device_bytes(target, 4096)
    start = len(tb.port.received)

    # AW accepted, W refused
    blocked, accepted = await start_stalled_write(tb, MEM_WINDOW + 0x1000, 5, 21)
    await w_refused(tb, channel)
    stalled = deadline_of(write_deadlines(tb, channel, TIMEOUT), accepted)
    tb.log.info("stalled write: AW at %d, %d beats counted, %d paused, deadline %d", accepted, stalled.counted,
                stalled.paused, stalled.due)

    # deadline expiry and containment
    await tb.wait_for(lambda: any(cycle > accepted and value for cycle, value in tb.disable_log),
                      TIMEOUT + 400, "link_disable_req after the write deadline")
    disabled = next(cycle for cycle, value in tb.disable_log if cycle > accepted and value)
    result = await tb.within(blocked, 2000, "refused write answered")
    deadlines = write_deadlines(tb, channel, TIMEOUT)
    stalled = deadline_of(deadlines, accepted)
    detection = expected_detection(deadlines, since)
    tb.log.info("disable request at %d, deadline %+d, B at %d", disabled, disabled - stalled.due,
                stalled.request.done_cycle)
    assert detection is stalled, "first deadline to pass is not the stalled write's: " \
        f"{detection.request.accept_cycle if detection else None}"
    assert stalled.due <= disabled <= stalled.due + ContainmentChecker.TRIGGER_BUDGET, \
        f"containment at {disabled}, deadline {stalled.due}, budget {ContainmentChecker.TRIGGER_BUDGET}"
    assert result.resp == SLVERR, f"refused write resp {result.resp}, expected SLVERR"

    status = await contain_status(tb)
    assert status & tb.reg("LRC_CONTAIN_STA_ACTIVE"), f"no containment: {status:#x}"
    assert status & tb.reg("LRC_CONTAIN_STA_CAUSE_DEADLINE"), f"CONTAIN_STATUS {status:#x} without CAUSE_DEADLINE"
    other = tb.reg("LRC_CONTAIN_STA_CAUSE_MESSAGE") | tb.reg("LRC_CONTAIN_STA_CAUSE_STORM") \
        | tb.reg("LRC_CONTAIN_STA_CAUSE_SOFTWARE") | tb.reg("LRC_CONTAIN_STA_CAUSE_FATAL")
    assert not status & other, f"CONTAIN_STATUS {status:#x} names another cause"
    late = await tb.within(tb.cpu.read(MEM_WINDOW + 0x40, 64, axi_id=9), 200, "read during containment")
    assert late.resp == SLVERR and bytes(late.data) == bytes([0xFF]) * 64
    late = await tb.within(tb.cpu.write(MEM_WINDOW + 0x80, fill(22, 64), axi_id=6), 200, "write during containment")
    assert late.resp == SLVERR
    deadlines = write_deadlines(tb, channel, TIMEOUT)
    tb.measure_answers("dr15_aw_deadline_w_refused", TIMEOUT, ("read",))
    measure_write_answers(tb, "dr15_aw_deadline_w_refused", deadlines, TIMEOUT, since)
    overdue = write_answer_errors(tb, deadlines, TIMEOUT, since) + tb.late_answers("read", TIMEOUT)
    assert not overdue, "\n".join(overdue[:8])
    leaked = [raw for _, raw in tb.port.received[start:]
              if decode(raw).is_mem and decode(raw).has_data and target <= decode(raw).address < target + 4096]
    assert not leaked, "the refused write reached the link"
    assert tb.device_bytes(target, 4096) == before

    # release and traffic
    tb.port.return_held_credits()
    await release_containment(tb)
    await tb.link_active(40000)
    data = fill(23, 256)
    await tb.within(tb.cpu.write(MEM_WINDOW + 0x2000, data, axi_id=5), 20000, "write after release")
    result = await tb.within(tb.cpu.read(MEM_WINDOW + 0x2000, 256), 20000, "read after release")
    assert bytes(result.data) == data
    tb.check()


async def trickle_posted_credits(tb, period):
    """Return one held posted credit every period cycles until the link disable request rises."""
    while not tb.disable_log[-1][1]:
        await tb.cycles(period)
        if tb.port.held_credits and not tb.disable_log[-1][1]:
            tb.link.release(*tb.port.held_credits.pop(0))


@cocotb.test()
async def dr15_aw_deadline_head_moving(dut):
    """Posted credits return one TLP at a time: a 4 KB write behind the full W path is answered in time."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1, timeout_cycles=TIMEOUT)
    tb.watch_answers()
    tb.port.hold_credit.add("P")
    trickle = cocotb.start_soon(trickle_posted_credits(tb, 700))
    writes = [cocotb.start_soon(tb.cpu.write(MEM_WINDOW + 0x100 * k, fill(k, 256), axi_id=k % 4))
              for k in range(160)]
    writes.append(cocotb.start_soon(tb.cpu.write(MEM_WINDOW + 0x20000, fill(7, 4096), axi_id=7)))
    for write in writes:
        await tb.within(write, 8 * TIMEOUT + 40000, "write behind the full W path")

    # every answer in time, the blocked ones through containment
    tb.measure_answers("dr15_aw_deadline_head_moving", TIMEOUT)
    answered = [r for r in tb.responses.completed if r.kind == "write"]
    late = [r for r in answered if r.done_cycle > r.accept_cycle + TIMEOUT + ContainmentChecker.ANSWER_MARGIN]
    assert not late, f"{len(late)} writes answered after AW + {TIMEOUT} + 64, first ID {late[0].axi_id} " \
        f"at {late[0].address:#x} after {late[0].done_cycle - late[0].accept_cycle} cycles"
    assert any(SLVERR in r.responses for r in answered), "no write was answered through containment"
    await tb.within(trickle, 2000, "credit trickle stopped")
    link_up = next(index for index, (_, value) in enumerate(tb.disable_log) if not value)
    disabled = next(cycle for cycle, value in tb.disable_log[link_up:] if value)
    moves = [cycle for cycle, raw in tb.port.received
             if decode(raw).is_mem and decode(raw).has_data and cycle <= disabled] + [disabled]
    gaps = [b - a for a, b in zip(moves, moves[1:])]
    assert gaps and max(gaps) < TIMEOUT, f"P queue head stood still for {max(gaps, default=0)} cycles"
    status = await contain_status(tb)
    assert status & tb.reg("LRC_CONTAIN_STA_ACTIVE"), f"no containment: {status:#x}"
    other = tb.reg("LRC_CONTAIN_STA_CAUSE_MESSAGE") | tb.reg("LRC_CONTAIN_STA_CAUSE_STORM") \
        | tb.reg("LRC_CONTAIN_STA_CAUSE_SOFTWARE")
    assert not status & other, f"CONTAIN_STATUS {status:#x} names another cause"

    # release and traffic
    tb.port.return_held_credits()
    await release_containment(tb)
    await tb.link_active(40000)
    data = fill(24, 256)
    await tb.within(tb.cpu.write(MEM_WINDOW + 0x3000, data), 20000, "write after release")
    result = await tb.within(tb.cpu.read(MEM_WINDOW + 0x3000, 256), 20000, "read after release")
    assert bytes(result.data) == data
    tb.check()


@cocotb.test()
async def dr16_late_completion_after_timeout(dut):
    """A completion arriving after its read timed out never answers a later read."""
    tb = Testbench(dut)
    await tb.bring_up(timeout_cycles=TIMEOUT)
    tb.port.swallow_requests = True
    tags = TagScoreboard()
    first = cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x40, 8, axi_id=1))
    await tb.wait_for(lambda: tb.port.swallowed, 4000, "MRd at the device")
    cycle, stale = tb.port.swallowed.pop()
    tags.request(cycle, decode(stale).tag)
    result = await tb.within(first, TIMEOUT + 2000, "read timing out")
    assert result.resp == SLVERR and bytes(result.data) == bytes([0xFF]) * 8
    tags.time_out(tb.cycle, decode(stale).tag)
    second = cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x40, 8, axi_id=1))
    await tb.wait_for(lambda: tb.port.swallowed, 4000, "second MRd at the device")
    cycle, fresh = tb.port.swallowed.pop()
    tags.request(cycle, decode(fresh).tag)
    tb.complete_request(stale, lambda a: 0xAA)
    await tb.cycles(500)
    tb.complete_request(fresh, lambda a: 0x55)
    result = await tb.within(second, 4000, "second read")
    assert bytes(result.data) == bytes([0x55]) * 8, f"second read returned {bytes(result.data).hex()}"
    assert not tags.errors, tags.errors
    tb.check()


@cocotb.test()
async def dr19_completion_behind_cpu_write_with_ido(dut):
    """With IDO enabled, a DMA read completion still waits behind an earlier CPU write."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1)
    control2 = tb.reg("LRC_CFG_DEVCTL2_IDO_REQUEST") | tb.reg("LRC_CFG_DEVCTL2_IDO_COMPLETION")
    await tb.write_reg("LRC_CFG_DEVICE_CONTROL2", control2)
    tb.host.load(HOST_BUFFER, fill(8, 256))
    tb.port.hold_credit.add("P")
    for index in range(140):
        cocotb.start_soon(tb.cpu.write(MEM_WINDOW + 0x100 * index, fill(index, 64), axi_id=index % 4))
    await tb.cycles(3000)
    marker = len(tb.port.received)
    tb.device_read(HOST_BUFFER, 64, tag=3, attr=4)
    await tb.cycles(3000)
    early = [raw for _, raw in tb.port.received[marker:] if decode(raw).is_cpl]
    assert not early, "completion passed CPU writes waiting for posted credit"
    tb.port.return_held_credits()
    await tb.wait_for(lambda: tb.completions_for(3), 40000, "completion after credits return")
    order = [decode(raw) for _, raw in tb.port.received[marker:]]
    first_cpl = next(i for i, h in enumerate(order) if h.is_cpl)
    assert any(h.is_mem and h.has_data for h in order[:first_cpl]), "completion left before the CPU writes"
    tb.check(require_answers=False)


@cocotb.test()
async def completer_abort_read_header_logged(dut):
    """Device reads answered with SLVERR end in one CA completion and log the read's own header."""
    tb = Testbench(dut)
    await tb.bring_up()
    bit_of = {"COMPLETER_ABORT": tb.reg("LRC_ERR_COMPLETER_ABORT")}
    for tag, address in ((0x21, HOST_BUFFER + 0x2040), (0x22, 0x2_0000_0000 + HOST_BUFFER + 0x3080)):
        raw = mrd_tlp(address, 256, requester_id=DEVICE_ID, tag=tag, attr=2)
        assert tb.inbound.classify(raw) == ("complete", None)
        # the error lands in the second piece, so the first one completes normally
        pieces = tb.inbound.host_read_pieces(raw)
        tb.host.read_errors.add(pieces[1][0] // 64)
        tb.port.send_direct(raw)
        await tb.wait_for(lambda: any(decode(c).status == CPL_CA for c in tb.completions_for(tag)),
                          TIMEOUT, "CA completion")
        await tb.cycles(50)
        completions = [decode(c) for c in tb.completions_for(tag)]
        assert completions[-1].status == CPL_CA and all(c.status == 0 for c in completions[:-1]), \
            [c.status for c in completions]

        expect = ErrorExpectation()
        expect.expect("COMPLETER_ABORT")
        status = await tb.read_reg("LRC_VSEC_ERR_STATUS")
        assert not expect.check_status(status, bit_of), expect.check_status(status, bit_of)
        first = await tb.read_reg("LRC_VSEC_FIRST_ERR")
        assert first & tb.reg("LRC_VSEC_FIRST_ERR_PTR_MASK") == bit_of["COMPLETER_ABORT"], hex(first)
        assert first & tb.reg("LRC_VSEC_FIRST_ERR_VALID") and first & tb.reg("LRC_VSEC_FIRST_ERR_HDR_VALID"), \
            hex(first)
        header = raw[:16].ljust(16, b"\0")
        logged = [await tb.read_reg(f"LRC_VSEC_HEADER_LOG{index}") for index in range(4)]
        expected = [int.from_bytes(header[4 * index:4 * index + 4], "big") for index in range(4)]
        assert logged == expected, ([hex(v) for v in logged], [hex(v) for v in expected])
        await tb.write_reg("LRC_VSEC_ERR_STATUS", status)
    tb.check()
