import random

import cocotb

from cocotb_top_errors import PacketInjector, contain_status, fill, posted_credits_left, release_containment
from cocotb_top_link import err_bit, forget_lost_writes
from env.link_model import LinkConfig, tlp_credits
from env.packets import DW_PER_BEAT
from env.tlp import decode, mrd_tlp, mwr_tlp
from model.refmodel import ErrorExpectation
from model.rules import (beyond_credits, check_completions, expected_initfc, initfc_fit_errors, named_config,
                         own_error_message, root_error_status)
from model.scoreboard import ExactlyOnce, WriteByteScoreboard
from tb import BAR0_PCIE, DEVICE_ID, HOST_BUFFER, MEM_WINDOW, Testbench

LINE = 64
READ_SIZE = 256
REDUCED_AXI_IDS = 4             # LRC_FORMAL_CONFIG has two AXI ID bits
QUICK_TURNAROUND = 100          # device ACK and UpdateFC delay for the small replay buffer


class SendLog:
    """Cycle and TLP of every first transmission of the link model."""

    def __init__(self, link):
        self.link = link
        self.sent = []
        take = link._take_packet

        def take_packet():
            packet = take()
            if packet is not None and packet.info and packet.info[0] == "tlp" and not packet.info[2]:
                self.sent.append((link.now, packet.info[3]))
            return packet

        link._take_packet = take_packet

    def arrivals(self, fc_class):
        """(cycle, header credits, data credits) of the TLPs of one class, in order."""
        result = []
        for cycle, raw in self.sent:
            kind, hdr, data = tlp_credits(raw)
            if kind == fc_class:
                result.append((cycle, hdr, data))
        return result


def overflow_split(tb, sends, fc_class, tlps):
    """TLPs of one class within the credits and beyond them, by the flow control rules."""
    sent = [raw for _, raw in sends.sent if tlp_credits(raw)[0] == fc_class]
    assert sent == tlps, f"the link model sent {len(sent)} {fc_class} TLPs, not the {len(tlps)} queued, in order"
    updates = [(cycle, hdr, data) for cycle, kind, hdr, data in tb.link.peer_updates if kind == fc_class]
    beyond = set(beyond_credits(sends.arrivals(fc_class), updates, tb.link.peer_initfc[fc_class]))
    within = [index for index in range(len(tlps)) if index not in beyond]
    tb.log.info("%s: %d TLPs within the credits, %d beyond from index %s", fc_class, len(within), len(beyond),
                min(beyond) if beyond else None)
    return within, beyond


async def allow_overflow(tb):
    severity = await tb.read_reg("LRC_VSEC_ERR_SEVERITY")
    await tb.write_reg("LRC_VSEC_ERR_SEVERITY", severity & ~err_bit(tb, "LRC_ERR_RX_OVERFLOW"))


async def status_errors(tb, must=(), may=()):
    """ERR_STATUS against the error kinds the test provoked and those it may have provoked."""
    expectation = ErrorExpectation()
    for kind in must:
        expectation.expect(kind)
    expectation.allow(*may)
    bit_of = {name[len("LRC_ERR_"):]: tb.reg(name) for name in tb.regs.names()
              if name.startswith("LRC_ERR_") and not name.endswith(("_MASK", "_RESET"))}
    return expectation.check_status(await tb.read_reg("LRC_VSEC_ERR_STATUS"), bit_of)


async def overflow_logged(tb):
    errors = await status_errors(tb, must=("RX_OVERFLOW",))
    contain = await contain_status(tb)
    if contain & tb.reg("LRC_CONTAIN_STA_ACTIVE"):
        errors.append(f"a non-fatal overflow contained the port (CONTAIN_STATUS {contain:#x})")
    return errors


def small_writes(rng, count, base):
    tlps = []
    for index in range(count):
        size = rng.randint(1, 8)
        offset = rng.randrange(LINE - size + 1)
        tlps.append(mwr_tlp(base + LINE * index + offset, fill(index + 1, size), requester_id=DEVICE_ID))
    return tlps


def host_write_errors(tb, tlps, expected, base, writes):
    """Host writes against the TLPs expected, one 64-byte line each: exactly once, in order, with data."""
    expected = set(expected)
    problems = {"made up": [], "wrong data": [], "twice": [], "late": [], "never": []}
    seen = set()
    previous = -1
    for write in writes:
        index = (write.address - base) // LINE
        if index not in expected:
            problems["made up"].append(index)
            continue
        if write.data != tb.inbound.host_write(tlps[index]):
            problems["wrong data"].append(index)
        if index in seen:
            problems["twice"].append(index)
        if index < previous:
            problems["late"].append(index)
        seen.add(index)
        previous = max(previous, index)
    problems["never"] = sorted(expected - seen)
    text = {"made up": "writes the host got for TLPs not expected there (beyond the credits or outside them)",
            "wrong data": "TLPs written with data other than their own",
            "twice": "TLPs written more than once",
            "late": "TLPs written after a later TLP",
            "never": "TLPs expected that never reached the host"}
    return [f"{len(found)} {text[kind]}, first {found[:6]}" for kind, found in problems.items() if found]


def answered_tags(tb):
    return {decode(raw).tag for _, raw in tb.port.direct_completions if decode(raw).requester_id == DEVICE_ID}


async def wait_answers(tb, tags, cycles):
    """Wait until every tag has a completion, the link model is idle and the host has nothing open."""
    tags = set(tags)
    for _ in range(cycles // 100):
        if tb.link.outstanding() == 0 and tb.host.idle() and tags <= answered_tags(tb):
            return
        await tb.cycles(100)
    raise AssertionError(f"reads answered: {len(tags & answered_tags(tb))} of {len(tags)} after {cycles} cycles")


def host_read_errors(tb, tlps):
    """ARADDR of every host read against the pieces the model expects, each exactly once."""
    reads = ExactlyOnce("host reads")
    for raw in tlps:
        for address, _ in tb.inbound.host_read_pieces(raw):
            reads.expect(address)
    for read in tb.host.read_log:
        reads.observe(read.address)
    return reads.final_errors()


async def hold_aw_in_stretches(tb, rng, done, stretches):
    """AWREADY low for up to 2,000 cycles at a time, with short open spells between."""
    for _ in range(stretches):
        tb.host.held.discard("aw")
        await tb.cycles(rng.randint(10, 40))
        if done():
            break
        tb.host.held.add("aw")
        await tb.cycles(rng.randint(800, 2000))
    tb.host.held.discard("aw")


# RECEIVE CREDIT OVERFLOW
@cocotb.test()
async def rx_overflow_posted(dut):
    """200 small device writes sent past the 127 posted header credits, AWREADY held in stretches."""
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=41))
    await tb.bring_up()
    await allow_overflow(tb)
    advertised = expected_initfc(named_config("LRC_DEFAULT_CONFIG"))["P"]
    await tb.wait_for(lambda: posted_credits_left(tb.link) == advertised, 20000, "posted credits returned")
    rng = random.Random(41)
    sends = SendLog(tb.link)
    tb.link.config.ignore_peer_credits = True
    tb.host.held.add("aw")
    tlps = small_writes(rng, 200, HOST_BUFFER)
    for raw in tlps:
        tb.port.send_direct(raw)
    await tb.wait_for(lambda: not tb.link.tx_app and not tb.link.replay_buffer, 6000,
                      "burst sent and acknowledged")
    within, beyond = overflow_split(tb, sends, "P", tlps)
    assert beyond, "no TLP went past the credits, so the overflow is not provoked"

    await hold_aw_in_stretches(tb, rng, lambda: len(tb.host.writes) >= len(within), 10)
    await tb.wait_for(lambda: tb.host.idle(), 20000, "host writes drained")
    await tb.cycles(500)
    errors = host_write_errors(tb, tlps, within, HOST_BUFFER, tb.host.writes)
    errors += await overflow_logged(tb)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


@cocotb.test()
async def rx_overflow_np_reads(dut):
    """200 device reads sent past the 127 non-posted header credits, ARREADY held at first."""
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=42))
    await tb.bring_up()
    await allow_overflow(tb)
    base = HOST_BUFFER + 0x10000
    tb.host.load(base, fill(42, 200 * READ_SIZE))
    sends = SendLog(tb.link)
    tb.link.config.ignore_peer_credits = True
    tb.host.held.add("ar")
    tlps = [mrd_tlp(base + READ_SIZE * index, 4, requester_id=DEVICE_ID, tag=index) for index in range(200)]
    for raw in tlps:
        tb.port.send_direct(raw)
    await tb.wait_for(lambda: not tb.link.tx_app and not tb.link.replay_buffer, 6000,
                      "burst sent and acknowledged")
    within, beyond = overflow_split(tb, sends, "NP", tlps)
    assert beyond, "no TLP went past the credits, so the overflow is not provoked"

    await tb.cycles(1500)
    tb.host.held.discard("ar")
    await wait_answers(tb, within, 10000)
    await tb.cycles(1000)

    errors = []
    errors += host_read_errors(tb, [tlps[index] for index in within])
    memory = {base + k: v for k, v in enumerate(tb.host.dump(base, 200 * READ_SIZE))}
    for index, raw in enumerate(tlps):
        completions = tb.completions_for(index)
        if index in beyond:
            if completions:
                errors.append(f"read {index} beyond the credits was answered")
            continue
        errors += [f"read {index}: {e}" for e in check_completions(raw, completions, tb.bridge.mps_code, memory)]
    errors += await overflow_logged(tb)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


# SERR# ENABLE
PRIMARY_BUS = 2
SECONDARY_BUS = 3


async def serr_setup(tb):
    """Buses 2 and 3 so that the root port's own ID is not zero, SERR# Enable alone."""
    tb.bridge.primary_bus = PRIMARY_BUS
    tb.bridge.secondary_bus = tb.bridge.subordinate_bus = SECONDARY_BUS
    tb.bridge.requester_id = PRIMARY_BUS << 8
    await tb.bring_up()
    command = tb.reg("LRC_CFG_COMMAND_IO_EN") | tb.reg("LRC_CFG_COMMAND_MEM_EN") \
        | tb.reg("LRC_CFG_COMMAND_BUS_MASTER") | tb.reg("LRC_CFG_COMMAND_SERR_EN")
    assert command == 0x0107
    await tb.write_reg("LRC_CFG_COMMAND", command)
    await tb.write_reg("LRC_CFG_ROOT_CONTROL", 0)
    device_control = await tb.read_reg("LRC_CFG_DEVICE_CONTROL") & 0xFFFF
    reporting = tb.reg("LRC_CFG_DEVCTL_COR_REPORT") | tb.reg("LRC_CFG_DEVCTL_NONFATAL_REPORT") \
        | tb.reg("LRC_CFG_DEVCTL_FATAL_REPORT") | tb.reg("LRC_CFG_DEVCTL_UR_REPORT")
    assert not device_control & reporting, f"Device Control {device_control:#x} has a reporting enable set"
    return command, device_control


async def wait_error(tb, name):
    bit = err_bit(tb, name)
    for _ in range(40):
        if await tb.read_reg("LRC_VSEC_ERR_STATUS") & bit:
            return
        await tb.cycles(50)
    raise AssertionError(f"{name} never logged")


async def root_errors(tb, expected, own_id, sources):
    """ROOT_ERR_STATUS and ERR_SOURCE_ID against the expected message bits and sources."""
    errors = []
    status = await tb.read_reg("LRC_VSEC_ROOT_ERR_STATUS")
    if status != expected:
        errors.append(f"ROOT_ERR_STATUS {status:#x}, expected {expected:#x}")
    source = await tb.read_reg("LRC_VSEC_ERR_SOURCE_ID")
    wanted = (own_id if "uncorrectable" in sources else 0) << 16 | (own_id if "correctable" in sources else 0)
    if source != wanted:
        errors.append(f"ERR_SOURCE_ID {source:#x}, expected {wanted:#x}")
    return errors


@cocotb.test()
async def serr_enable_poisoned_write(dut):
    """Poisoned device write with SERR# Enable set and Device Control clear: own non-fatal message."""
    tb = Testbench(dut)
    command, device_control = await serr_setup(tb)
    before = await tb.read_reg("LRC_VSEC_ROOT_ERR_STATUS")
    assert before == 0, f"ROOT_ERR_STATUS {before:#x} before the test"
    address = HOST_BUFFER + 0x400
    tb.port.send_direct(mwr_tlp(address, fill(7, 16), requester_id=SECONDARY_BUS << 8, ep=1))
    await wait_error(tb, "LRC_ERR_POISONED")
    await tb.cycles(100)

    severity = await tb.read_reg("LRC_VSEC_ERR_SEVERITY")
    kind = "fatal" if severity & err_bit(tb, "LRC_ERR_POISONED") else "nonfatal"
    expected = root_error_status([own_error_message(kind, command, device_control)])
    assert expected == 0x24
    errors = await root_errors(tb, expected, tb.bridge.requester_id, ("uncorrectable",))
    errors += await status_errors(tb, must=("POISONED",))
    if tb.host.dump(address, 16) != bytes(16):
        errors.append("the poisoned write reached host memory")
    errors += tb.final_errors()
    assert not errors, "\n".join(errors)


@cocotb.test()
async def serr_enable_correctable_unreported(dut):
    """Bad LCRC with SERR# Enable set and Device Control clear: no ERR_COR, then one once enabled."""
    tb = Testbench(dut)
    command, device_control = await serr_setup(tb)
    injector = PacketInjector(tb.link)
    stray = mwr_tlp(HOST_BUFFER + 0x800, fill(8, 16), requester_id=SECONDARY_BUS << 8)
    injector.corrupted(stray)
    await wait_error(tb, "LRC_ERR_BAD_TLP")
    await tb.cycles(100)
    expected = root_error_status([own_error_message("correctable", command, device_control)])
    errors = await root_errors(tb, expected, tb.bridge.requester_id, ())

    # Enabled by Device Control, the same error must reach the root status
    device_control |= tb.reg("LRC_CFG_DEVCTL_COR_REPORT")
    await tb.write_reg("LRC_CFG_DEVICE_CONTROL", device_control)
    await tb.write_reg("LRC_VSEC_ERR_STATUS", err_bit(tb, "LRC_ERR_BAD_TLP"))
    injector.corrupted(stray)
    await wait_error(tb, "LRC_ERR_BAD_TLP")
    await tb.cycles(100)
    expected = root_error_status([own_error_message("correctable", command, device_control)])
    errors += [f"with COR reporting: {e}"
               for e in await root_errors(tb, expected, tb.bridge.requester_id, ("correctable",))]
    if tb.host.dump(HOST_BUFFER + 0x800, 16) != bytes(16):
        errors.append("the corrupted write reached host memory")
    errors += tb.final_errors()
    assert not errors, "\n".join(errors)


# REDUCED CONFIGURATION
def reduced_testbench(dut, seed):
    """Testbench for the LRC_FORMAL_CONFIG build, after checking what it assumes of the configuration."""
    config = named_config("LRC_FORMAL_CONFIG")
    assert 1 << config["axi_id_bits"] == REDUCED_AXI_IDS, "CPU reads use more AXI IDs than the build has"
    assert config["num_tags"] > config["np_write_tags"], "no tag left for a CPU read"
    assert config["cpl_ring_bytes"] >= LINE and config["read_slots"] >= 1, "a read does not fit its buffer"
    return Testbench(dut, link_config=LinkConfig(name="device", seed=seed, turnaround=QUICK_TURNAROUND)), config


@cocotb.test()
async def reduced_initfc_fits_buffers(dut):
    """InitFC of the reduced build against its header queues and posted ring."""
    tb, config = reduced_testbench(dut, 50)
    await tb.bring_up()
    errors = initfc_fit_errors(tb.link.peer_initfc, config)
    tb.log.info("InitFC %s for %s", tb.link.peer_initfc, config)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors)


@cocotb.test()
async def reduced_device_reads(dut):
    """60 device reads of 256 bytes within the advertised NP credits: one answer each."""
    tb, _ = reduced_testbench(dut, 51)
    await tb.bring_up()
    count = 60
    tb.host.load(HOST_BUFFER, fill(51, count * READ_SIZE))
    tlps = [tb.device_read(HOST_BUFFER + READ_SIZE * index, READ_SIZE, tag=index)[0] for index in range(count)]
    await wait_answers(tb, range(count), 20000)
    await tb.cycles(500)

    errors = host_read_errors(tb, tlps)
    memory = {HOST_BUFFER + k: v for k, v in enumerate(tb.host.dump(HOST_BUFFER, count * READ_SIZE))}
    for index, raw in enumerate(tlps):
        errors += [f"read {index}: {e}" for e in check_completions(raw, tb.completions_for(index),
                                                                   tb.bridge.mps_code, memory)]
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


@cocotb.test()
async def reduced_device_writes(dut):
    """200 four-byte device writes within the advertised posted credits: all in order."""
    tb, _ = reduced_testbench(dut, 52)
    await tb.bring_up()
    tb.track_inbound()
    count = 200
    tlps = [tb.device_write(HOST_BUFFER + LINE * index, fill(index + 1, 4)) for index in range(count)]
    await tb.wait_for(lambda: tb.link.outstanding() == 0 and tb.host.idle()
                      and len(tb.host.writes) >= count, 40000,
                      lambda: f"writes delivered ({len(tb.host.writes)} of {count})")
    await tb.cycles(500)
    errors = host_write_errors(tb, tlps, range(count), HOST_BUFFER, tb.host.writes)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


@cocotb.test()
async def reduced_cpu_reads(dut):
    """Forty CPU reads of window 0, one at a time, 64 bytes and 1 KB in turn, data from the device.
    Together they go round the completion ring more than twice."""
    tb, config = reduced_testbench(dut, 53)
    await tb.bring_up()
    count = 40
    sizes = [LINE if index % 2 == 0 else 1024 for index in range(count)]
    assert sum(sizes) > 2 * config["cpl_ring_bytes"], "the reads do not go round the completion ring"
    tb.set_device_bytes(BAR0_PCIE, fill(53, sum(sizes)))
    errors = []
    offset = 0
    for index, size in enumerate(sizes):
        result = await tb.within(tb.cpu.read(MEM_WINDOW + offset, size, axi_id=index % REDUCED_AXI_IDS),
                                 20000, f"CPU read {index}")
        if result.resp != 0 or bytes(result.data) != tb.device_bytes(BAR0_PCIE + offset, size):
            errors.append(f"CPU read {index}: resp {int(result.resp)}, data differs from the device")
        offset += size
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


# LINK DOWN INSIDE A TLP
CUT_WRITE = 256


class MidPacketCut:
    """Takes the link down right after a chosen beat of one TLP that the device sends.

    position is first (after its first beat), middle, or before_last (after
    the beat ahead of its last). The LTSSM drops link_up in the cycle after
    that beat, so the root port never sees the rest of the packet.
    """

    def __init__(self, tb, raw, position):
        self.tb = tb
        self.raw = bytes(raw)
        self.position = position
        self.beats = 0
        self.total = None
        self.pending = False
        self.cycle = None
        self.errors = []
        link = tb.link
        ltssm = tb.driver.ltssm
        tick = link.tick
        step = ltssm.step

        def counted_tick():
            before = link.packer.current
            beat = tick()
            if beat is None or self.cycle is not None:
                return beat
            after = link.packer.current
            if not (self._target(before) or self._target(after) or any(map(self._target, beat.ended))):
                return beat
            self.beats += 1
            if self.total is None:
                if not self._target(after):
                    self.errors.append("the chosen TLP fit in one beat")
                    return beat
                first_dw = DW_PER_BEAT - link.packer.offset
                self.total = (first_dw + len(after.dws) + DW_PER_BEAT - 1) // DW_PER_BEAT
            cut_after = {"first": 1, "middle": self.total // 2, "before_last": self.total - 1}[self.position]
            if self.beats == cut_after and self._target(after):
                self.pending = True
            return beat

        def step_with_cut():
            if self.pending:
                self.pending = False
                self.cycle = tb.driver.cycle
                ltssm.surprise_down()
            step()

        link.tick = counted_tick
        ltssm.step = step_with_cut

    def _target(self, packet):
        return packet is not None and bool(packet.info) and packet.info[0] == "tlp" and packet.info[3] == self.raw


def stream_writes(tb, base, count, seed):
    return [tb.device_write(base + CUT_WRITE * index, fill(seed + index, CUT_WRITE)) for index in range(count)]


async def cut_and_recover(tb, position, contained):
    """Writes flowing, link down inside one of them, then writes after the link is back."""
    tb.track_inbound()
    before = stream_writes(tb, HOST_BUFFER, 24, 100)
    target = before[12]
    cut = MidPacketCut(tb, target, position)
    await tb.wait_for(lambda: cut.cycle is not None or cut.errors, 4000, f"link down after the {position} beat")
    assert not cut.errors, cut.errors
    tb.log.info("link down at cycle %d after beat %d of %d of write 12", cut.cycle, cut.beats, cut.total)
    complete = {index for index, raw in enumerate(before)
                if tb.host.dump(decode(raw).address, CUT_WRITE) == fill(100 + index, CUT_WRITE)}

    if contained:
        await tb.wait_for(lambda: any(value for cycle, value in tb.disable_log if cycle >= cut.cycle), 400,
                          "link_disable_req after the link went down")
        await release_containment(tb)
    await tb.link_active(40000)
    forget_lost_writes(tb)

    errors = []
    for index, raw in enumerate(before):
        address = decode(raw).address
        got = tb.host.dump(address, CUT_WRITE)
        wanted = fill(100 + index, CUT_WRITE)
        if index in complete and got != wanted:
            errors.append(f"write {index}, complete in host memory before the link went down, changed after")
        elif index == 12 and got != bytes(CUT_WRITE):
            errors.append("the write cut by the link down reached host memory")
        elif any(value not in (0, wanted[k]) for k, value in enumerate(got)):
            errors.append(f"write {index} from before the link went down holds bytes it never carried")

    # AFTER THE LINK IS BACK
    start = len(tb.host.writes)
    base = HOST_BUFFER + 0x10000
    after = stream_writes(tb, base, 24, 200)
    await tb.wait_for(lambda: tb.link.outstanding() == 0 and tb.host.idle(), 20000, "writes after the link came back")
    await tb.cycles(300)
    writes = [write for write in tb.host.writes[start:] if write.address >= base]
    board = WriteByteScoreboard("writes after the link came back")
    for index, raw in enumerate(after):
        board.expect(index, tb.inbound.host_write(raw))
    for write in writes:
        board.observe(write.aw_cycle, write.data)
    errors += board.final_errors()

    # A packet cut by the link going down may count as a bad TLP or a receiver error
    errors += await status_errors(tb, may=("SURPRISE_DOWN", "BAD_TLP", "RECEIVER"))
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


@cocotb.test()
async def link_down_mid_tlp(dut):
    """Surprise down inside a device write, contained and released, then device writes again."""
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=60))
    await tb.bring_up(mps_code=1)
    await cut_and_recover(tb, "middle", contained=True)


async def link_down_cut_at(dut, position, seed):
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=seed))
    await tb.bring_up(mps_code=1)
    await tb.write_reg("LRC_VSEC_ERR_MASK", err_bit(tb, "LRC_ERR_SURPRISE_DOWN"))
    await cut_and_recover(tb, position, contained=False)


@cocotb.test()
async def link_down_cut_first_beat(dut):
    """Masked surprise down after the first beat of a device write."""
    await link_down_cut_at(dut, "first", 61)


@cocotb.test()
async def link_down_cut_middle_beat(dut):
    """Masked surprise down in the middle of a device write."""
    await link_down_cut_at(dut, "middle", 62)


@cocotb.test()
async def link_down_cut_before_last_beat(dut):
    """Masked surprise down after the beat ahead of the last of a device write."""
    await link_down_cut_at(dut, "before_last", 63)
