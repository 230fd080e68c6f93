import heapq
import logging
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

from cover_record import CoverRecord
from env.tlp import (ASSERT_INTX, CPL_UR, DEASSERT_INTX, MSG_ROUTE_LOCAL, cpl_tlp, decode, enabled_bytes,
                     mrd_tlp, msg_tlp, mwr_tlp)
from model.refmodel import (CORRECTABLE_KINDS, OKAY, SLVERR, ErrorExpectation, MemoryImage)
from model.rules import (check_completions, check_memory_read, check_memory_write, mps_bytes,
                         read_bytes_wanted)
from model.scoreboard import ExactlyOnce, OrderingScoreboard, TagScoreboard, WriteByteScoreboard
from tb import (BAR0_PCIE, BAR_SIZE, HOST_BUFFER, MEM64_WINDOW, MEM_WINDOW, MSI_ADDRESS, ROOT_ID,
                Testbench)

REGION = 0x4000                  # bytes owned by one traffic thread
BLOCK = 128                      # one outbound read tag
PHASE_STRIDE = 0x40000           # regions after a reset start here
CPU_THREADS = 4
DEVICE_THREADS = 3
DEVICE_RIDS = [0x0100 + index for index in range(DEVICE_THREADS)]
COMPLETER_ID = DEVICE_RIDS[0]
OTHER_RIDS = [0x0108 + index for index in range(16)]   # posted writes only, past the eight IDO table entries
OTHER_RID_RATE = 0.6
IDO_ENTRIES = 8
CPU_SIZES = (1, 2, 3, 4, 5, 7, 8, 12, 16, 31, 32, 33, 63, 64, 65, 100, 127, 128, 129, 200, 255, 256,
             257, 384, 511, 512, 700, 1024)
DMA_SIZES = (1, 2, 3, 4, 5, 8, 12, 31, 60, 64, 65, 127, 128, 129, 200, 255, 256)
DMA_READ_SIZES = (1, 4, 7, 64, 65, 128, 200, 256, 300, 512, 1024)
OP_CYCLES = 60000                # cycle watchdog around one operation
STALL_CYCLES = 30000             # no handshake anywhere for this long is a deadlock
ERROR_TIMEOUT = 8000             # completion timeout in the error runs
ALL_ONES = 0xFF
RELAXED = 2                      # Attr[1]
IDO = 4                          # Attr[2]
IDO_RATE = 0.4                   # device TLPs that carry IDO, whether the root port honours it or not
FATE_POINTS = dict(ur="cp_rand_cpl_ur", drop="cp_rand_timeout", poison="cp_rand_cpl_poisoned")
ERROR_KINDS = ("BAD_TLP", "BAD_DLLP", "REPLAY_TIMEOUT", "REPLAY_ROLLOVER", "RECEIVER", "CORRECTED_INT",
               "DL_PROTOCOL", "SURPRISE_DOWN", "POISONED", "FC_PROTOCOL", "CPL_TIMEOUT", "COMPLETER_ABORT",
               "UNEXPECTED_CPL", "RX_OVERFLOW", "MALFORMED", "ECRC", "UNSUPPORTED", "UNCORRECTABLE_INT")


@dataclass
class Settings:
    seed: int
    errors: bool
    mps_code: int
    strict: bool
    ido_request: bool
    relaxed_enable: bool
    relaxed_rate: float
    ten_bit: bool
    cpu_pause: float
    host_ready: dict
    b_delay: int
    r_latency: int
    link_stall: float
    answer_delay: int
    corrupt: float
    ops: int
    ido_completion: bool = False
    completion_faults: bool = True

    @classmethod
    def draw(cls, seed, errors, ops):
        rng = random.Random(seed * 7919)
        settings = cls(seed=seed, errors=errors, mps_code=rng.choice((0, 1)), strict=rng.random() < 0.3,
                       ido_request=rng.random() < 0.5, relaxed_enable=rng.random() < 0.5,
                       relaxed_rate=rng.choice((0.0, 0.3)), ten_bit=rng.random() < 0.5,
                       cpu_pause=rng.choice((0.05, 0.2, 0.4)),
                       host_ready={name: rng.choice((0.4, 0.7, 1.0)) for name in ("aw", "w", "ar")},
                       b_delay=rng.choice((0, 20, 120)), r_latency=rng.choice((4, 40, 160)),
                       link_stall=rng.choice((0.0, 0.2, 0.4)), answer_delay=rng.choice((40, 250, 600)),
                       corrupt=rng.choice((0.005, 0.01, 0.02)) if errors else 0.0, ops=ops)

        # Drawn last so that the draws above keep their values
        settings.ido_completion = rng.random() < 0.5
        return settings


@dataclass
class OpenRead:
    start: int
    end: int
    mrds: list = field(default_factory=list)


@dataclass
class DeviceRead:
    thread: int
    raw: bytes
    tag: int
    start: int
    end: int
    expect: str                  # complete or ur
    memory: dict = None
    stamp: object = None
    completions: list = field(default_factory=list)
    done: bool = False
    first_ar: int = None


def b_before(entry, cycle):
    return entry["b"] is not None and entry["b"] <= cycle


class IdoTable:
    """Requester IDs held for IDO stamps, refreshed on a hit and replaced in turn on a miss."""

    def __init__(self, entries=IDO_ENTRIES):
        self.entries = [None] * entries
        self.next = 0
        self.replaced = set()            # IDs that held an entry and lost it
        self.replacements = 0

    def arrival(self, requester):
        if requester in self.entries:
            return
        old = self.entries[self.next]
        if old is not None:
            self.replaced.add(old)
            self.replacements += 1
        self.entries[self.next] = requester
        self.next = (self.next + 1) % len(self.entries)
        self.replaced.discard(requester)


# PHASE OF TRAFFIC
class Traffic:
    """Models and scoreboards of one stretch of traffic between resets."""

    def __init__(self, run, phase):
        self.run = run
        self.tb = run.tb
        self.phase = phase
        self.settings = run.settings
        self.rng = random.Random(run.settings.seed * 1000 + phase)
        self.ordering = OrderingScoreboard()
        self.ido_table = IdoTable()
        self.replaced_stamps = set()     # IDO stamps of a requester whose table entry was replaced
        self.device_writes = ExactlyOnce("device writes", ordered=True)
        self.cpu_bytes = WriteByteScoreboard("MMIO bytes")
        self.device_memory = MemoryImage()
        self.host_memory = MemoryImage()
        self.fates = {}                  # PCIe 128-byte block -> fate of its MRd
        self.open_reads = []
        self.device_reads = {}           # (requester, tag) -> DeviceRead
        self.msi_queue = {rid: [] for rid in DEVICE_RIDS}
        self.intx_messages = {line: [] for line in range(4)}
        self.cpu_write_b = {}            # MMIO write key -> cycle its B was seen by
        self.cpu_write_count = 0
        self.errors = []
        self.counts = dict(cpu_writes=0, cpu_reads=0, dma_writes=0, dma_reads=0, msi=0, intx=0, poisoned=0,
                           ur_writes=0, ur_reads=0, cpl_ur=0, cpl_poisoned=0, dropped=0, late=0, raw=0,
                           split_cpl=0, relaxed_cpl=0, ordered_checks=0,
                           cpl_behind_mmio=0, ido_hits=0, ido_misses=0, ido_replaced_checks=0)
        self.stopping = False
        self.quiet = False               # a reset is under way: responses are not checked

    def error(self, text):
        if len(self.errors) < 60:
            self.errors.append(text)

    # ADDRESSES
    def cpu_region(self, thread):
        window = MEM_WINDOW if thread % 2 == 0 else MEM64_WINDOW
        return window + PHASE_STRIDE * self.phase + REGION * (thread // 2 + 1)

    def host_region(self, thread):
        return HOST_BUFFER + PHASE_STRIDE * self.phase + 0x10000 * thread

    def other_region(self, thread):
        """Host bytes written under the other requester IDs, which no device read covers."""
        return HOST_BUFFER + PHASE_STRIDE * self.phase + 0x10000 * DEVICE_THREADS + REGION * thread

    # IDO STAMPS
    def arrival_stamp(self, header, enabled):
        stamp = self.ordering.arrival_stamp(header, enabled)
        if isinstance(stamp, tuple):
            requester = stamp[1]
            if requester in self.ido_table.entries:
                self.counts["ido_hits"] += 1
            else:
                self.counts["ido_misses"] += 1
                if requester in self.ido_table.replaced:
                    self.replaced_stamps.add(stamp)
        return stamp

    # COVER RECORDS
    def ordered(self, point, cycle, stamp, passed):
        """A passed ordering check that had a device write to follow, and one that IDO let it pass."""
        if not passed:
            return
        count, requester = stamp if isinstance(stamp, tuple) else (stamp, None)
        ahead = [entry for entry in self.ordering.posted[:count] if entry["writes"]]
        if any(requester is None or entry["requester_id"] == requester for entry in ahead):
            self.run.cover.hit(point, cycle)
        if requester is not None and any(entry["requester_id"] != requester and not b_before(entry, cycle)
                                         for entry in ahead):
            self.run.cover.hit("cp_rand_ido", cycle)
        if stamp in self.replaced_stamps and any(entry["requester_id"] == requester for entry in ahead):
            self.counts["ido_replaced_checks"] += 1
            self.run.cover.hit("cp_rand_ido_replaced", cycle)

    def held_by_strict(self, cycle, entry):
        """A device write that arrived before the previous one's B and was issued after it."""
        earlier = [e for e in self.ordering.posted[:entry["index"]] if e["writes"]]
        previous_b = earlier[-1]["b"] if earlier else None
        if previous_b is not None and entry["arrival"] < previous_b <= cycle:
            self.run.cover.hit("cp_rand_strict", cycle)

    # WIRE ORDER
    def on_wire(self, cycle, tlp, record):
        """First transmission of a TLP from the device, in the order the root port accepts them."""
        header = decode(tlp)
        action, _ = self.run.inbound.classify(tlp)
        if header.is_cpl:
            self._completion_on_wire(header, record)
            return
        if header.is_mem and not header.has_data:
            record.stamp = self.arrival_stamp(header, self.settings.ido_request)
            return
        self.ido_table.arrival(header.requester_id)
        stamp = self.ordering.stamp()
        entry = self.ordering.posted_arrival(cycle, tlp, makes_write=action in ("write", "msi"))
        if action in ("write", "msi"):
            entry["bytes"] = enabled_bytes(tlp)
            self.device_writes.expect(entry["index"])
        if action == "msi":
            self.msi_queue[header.requester_id].append((stamp, record))
        if action == "intx":
            record.append(stamp)

    def _completion_on_wire(self, header, record):
        if record is None:
            return
        mrd, late = record
        if late:
            return
        low, high = mrd["first"], mrd["last"] + 1
        if header.status == 0 and header.payload_dw:
            low = (mrd["first"] & ~0x7F) | header.lower_address
            high = low + min(header.byte_count, 4 * header.payload_dw - (header.lower_address & 3))
        if header.ro:
            self.counts["relaxed_cpl"] += 1
            mrd["relaxed_stamp"] = self.ordering.stamp()
            mrd["pieces"].append((low, high, None))
            return
        mrd["stamp"] = self.arrival_stamp(header, self.settings.ido_completion)
        mrd["pieces"].append((low, high, mrd["stamp"]))

    # HOST SIDE
    def on_aw(self, cycle, write):
        entry = self.ordering.host_aw(cycle, write.address, key=id(write))
        if entry is not None and self.settings.strict:
            self.held_by_strict(cycle, entry)
        if not (HOST_BUFFER <= write.address < HOST_BUFFER + 0x100000 or
                MSI_ADDRESS <= write.address < MSI_ADDRESS + 0x1000):
            self.error(f"host write at {write.address:x} outside every device buffer")
        if entry is not None and MSI_ADDRESS <= entry["start"] < MSI_ADDRESS + 0x1000:
            rid = DEVICE_RIDS[(entry["start"] - MSI_ADDRESS) // 4]
            if not self.msi_queue[rid]:
                self.error(f"MSI write at {write.address:x} with no MSI sent")
                return
            stamp, snapshot = self.msi_queue[rid].pop(0)
            self.ordered("cp_rand_msi_order", cycle, stamp, self.ordering.msi_aw(cycle, stamp))
            wrong = [a for a, v in snapshot.items() if self.tb.host.read_byte(a) != v]
            if wrong:
                self.error(f"MSI from {rid:04x} at cycle {cycle} reached the host before data at {wrong[0]:x}")

    def on_commit(self, cycle, write):
        entry = self.ordering.by_write.get(id(write))
        if entry is None:
            return
        if write.data != entry.get("bytes"):
            differ = sorted(set(write.data.items()) ^ set(entry.get("bytes", {}).items()))[:2]
            self.error(f"host write at {write.address:x} bytes differ from its TLP: {differ}")
        self.device_writes.observe(entry["index"])

    def on_b(self, cycle, write):
        self.ordering.host_b(cycle, id(write))

    def on_ar(self, cycle, read):
        size = read.beats << read.size
        start = read.address & ~((1 << read.size) - 1)
        if size > 256 or start // 256 != (start + size - 1) // 256:
            self.error(f"AXI read {read.address:x} x{read.beats} crosses 256 bytes")
        for device_read in self.device_reads.values():
            if not device_read.done and device_read.start & ~63 <= read.address < device_read.end:
                if device_read.stamp is not None:
                    self.ordered("cp_rand_ar_order", cycle, device_read.stamp,
                                 self.ordering.device_ar(cycle, device_read.stamp))
                    self.counts["ordered_checks"] += 1
                if device_read.first_ar is None:
                    device_read.first_ar = cycle
                return
        self.error(f"host read at {read.address:x} matches no device read")

    # DEVICE SIDE: TLPS FROM THE ROOT PORT
    def on_mmio_write(self, cycle, raw):
        errors = check_memory_write(raw, self.settings.mps_code)
        header = decode(raw)
        if header.requester_id != ROOT_ID:
            errors.append(f"requester ID {header.requester_id:04x}")
        for text in errors:
            self.error(f"MWr at {header.address:x}: {text}")
        data = enabled_bytes(raw)
        self.cpu_bytes.observe(cycle, data)

    def on_mmio_read(self, cycle, raw):
        header = decode(raw)
        for text in check_memory_read(raw):
            self.error(f"MRd at {header.address:x}: {text}")
        self.run.tags.request(cycle, header.tag)
        wanted = read_bytes_wanted(header)
        first = wanted[0] if wanted else header.address
        mrd = dict(tag=header.tag, first=first, last=wanted[-1] if wanted else first, stamp=None,
                   relaxed_stamp=None, pieces=[], split=False, answered=False)
        for read in self.open_reads:
            if read.start <= first < read.end:
                read.mrds.append(mrd)
                break
        else:
            self.error(f"MRd at {first:x} matches no CPU read")
        fate = self.fates.get(first & ~(BLOCK - 1), "ok")
        mrd["fate"] = fate
        mrd["cycle"] = cycle
        self.run.answer(raw, wanted, fate, mrd)

    def on_device_completion(self, cycle, raw):
        header = decode(raw)
        read = self.device_reads.get((header.requester_id, header.tag))
        if read is None or read.done:
            self.error(f"completion for {header.requester_id:04x} tag {header.tag:x} with no read outstanding")
            return
        if not header.ro or not self.settings.relaxed_enable:
            # Every MMIO write whose B came before the host saw this read must be ahead of its completion.
            first_ar = read.first_ar
            if first_ar is not None:
                behind = self.counts["cpl_behind_mmio"]
                for key, b_cycle in self.cpu_write_b.items():
                    self.counts["cpl_behind_mmio"] += b_cycle < first_ar
                    if b_cycle < first_ar and not self.cpu_bytes.delivered(key):
                        self.error(f"completion for tag {header.tag:x} passed MMIO write {key} (B at {b_cycle}, "
                                   f"AR at {first_ar})")
                        break
                else:
                    if self.counts["cpl_behind_mmio"] > behind:
                        self.run.cover.hit("cp_rand_cpl_behind_mmio", cycle)
        read.completions.append(raw)
        available = 4 * header.payload_dw - (header.lower_address & 3)
        if header.status != 0 or header.byte_count <= available:
            read.done = True


# RUN
class RandomRun:
    def __init__(self, dut, settings):
        self.dut = dut
        self.settings = settings
        self.rng = random.Random(settings.seed)
        self.ido_rng = random.Random(settings.seed * 17)    # IDO draws, apart from the stimulus stream
        self.tb = Testbench(dut, seed=settings.seed)
        self.cover = CoverRecord(self.tb)
        # The AXI and PCIe models log every transfer, which takes longer than the simulation.
        for log in (self.tb.cpu.master.write_if.log, self.tb.cpu.master.read_if.log, logging.getLogger("cocotb.pcie")):
            log.setLevel(logging.WARNING)
        self.inbound = self.tb.inbound
        self.tags = TagScoreboard(ten_bit=settings.ten_bit)
        self.expect = ErrorExpectation()
        self.traffic = None
        self.history = []                # earlier phases
        self.answers = []                # heap of (due, order, raw, record)
        self.answer_order = 0
        self.received_index = 0
        self.progress = 0
        self.stalled = False
        self.errors = []

    # SETUP
    async def bring_up(self):
        tb = self.tb
        settings = self.settings
        await tb.start()
        await tb.link_active()
        await self.configure()
        original = tb.link._tlp_packet

        def tapped(seq, tlp, info, replay):
            if not replay and self.traffic is not None and not self.traffic.quiet and info != "device":
                self.traffic.on_wire(tb.cycle, tlp, None if info == "direct" else info)
            return original(seq, tlp, info, replay)

        tb.link._tlp_packet = tapped
        tb.link.rx_log = []
        tb.host.on_aw = lambda cycle, write: self._host("on_aw", cycle, write)
        tb.host.on_commit = lambda cycle, write: self._host("on_commit", cycle, write)
        tb.host.on_b = lambda cycle, write: self._host("on_b", cycle, write)
        tb.host.on_ar = lambda cycle, read: self._host("on_ar", cycle, read)
        tb.port.swallow_requests = True
        tb.link.on_link_reset = self._link_reset
        tb.cpu.backpressure(settings.cpu_pause)
        tb.host.ready_probability = dict(settings.host_ready)
        tb.host.b_delay = settings.b_delay
        tb.host.r_latency = settings.r_latency
        tb.driver.ready_stall = settings.link_stall
        if settings.errors:
            tb.link.config.corrupt_out = settings.corrupt
            tb.link.config.rx_err_out = settings.corrupt / 4
            tb.link.config.corrupt_in = settings.corrupt
            tb.link.config.duplicate_out = settings.corrupt
            tb.link.config.nullify_out = settings.corrupt / 2
        cocotb.start_soon(self._device_side())
        cocotb.start_soon(self._holds())
        cocotb.start_soon(self._progress())

    async def configure(self):
        tb = self.tb
        settings = self.settings
        bridge = tb.bridge
        await tb.configure(mps_code=settings.mps_code, strict=settings.strict,
                           timeout_cycles=ERROR_TIMEOUT if settings.errors else None)
        bridge.memory_windows = [(BAR0_PCIE, BAR0_PCIE + BAR_SIZE - 1)]
        control = settings.mps_code << tb.reg("LRC_CFG_DEVCTL_MPS_SHIFT") | 2 << tb.reg("LRC_CFG_DEVCTL_MRRS_SHIFT")
        control |= tb.reg("LRC_CFG_DEVCTL_COR_REPORT") | tb.reg("LRC_CFG_DEVCTL_NONFATAL_REPORT") \
            | tb.reg("LRC_CFG_DEVCTL_FATAL_REPORT") | tb.reg("LRC_CFG_DEVCTL_UR_REPORT")
        if settings.relaxed_enable:
            control |= tb.reg("LRC_CFG_DEVCTL_RELAXED_ORDER")
        await tb.write_reg("LRC_CFG_DEVICE_CONTROL", control)
        control2 = 0
        if settings.ido_request:
            control2 |= tb.reg("LRC_CFG_DEVCTL2_IDO_REQUEST")
        if settings.ido_completion:
            control2 |= tb.reg("LRC_CFG_DEVCTL2_IDO_COMPLETION")
        if settings.ten_bit:
            control2 |= tb.reg("LRC_CFG_DEVCTL2_TEN_BIT_TAG")
        await tb.write_reg("LRC_CFG_DEVICE_CONTROL2", control2)
        await tb.write_reg("LRC_CFG_ROOT_CONTROL", tb.reg("LRC_CFG_ROOTCTL_SERR_COR")
                           | tb.reg("LRC_CFG_ROOTCTL_SERR_NONFATAL") | tb.reg("LRC_CFG_ROOTCTL_SERR_FATAL"))
        # A few dropped reads must not look like a storm, so the threshold is
        # raised well above the number of timeouts a run provokes.
        await tb.write_reg("LRC_STORM_THRESHOLD", 64)

    def _host(self, name, cycle, item):
        self.progress += 1
        if self.traffic is not None and not self.traffic.quiet:
            getattr(self.traffic, name)(cycle, item)

    # DEVICE MODEL
    def answer(self, raw, wanted, fate, mrd):
        """Schedule the device's answer to one MRd from the root port."""
        traffic = self.traffic
        rng = self.rng
        request = decode(raw)
        memory = self.shadow
        first = wanted[0] if wanted else request.address
        data = bytes(memory.get(a, 0) for a in range(first, wanted[-1] + 1)) if wanted else b"\0"
        due = self.tb.cycle + rng.randrange(8, self.settings.answer_delay)
        late = False
        record_counts = traffic is not None and not traffic.quiet
        if fate == "drop":
            traffic.counts["dropped"] += 1
            self.tags.time_out(self.tb.cycle, request.tag)
            return
        if fate == "late":
            traffic.counts["late"] += 1
            self.tags.time_out(self.tb.cycle, request.tag)
            due = self.tb.cycle + ERROR_TIMEOUT + 2000
            late = True
        attr = RELAXED if rng.random() < self.settings.relaxed_rate else 0
        attr |= self.ido_attribute()
        if fate == "ur":
            traffic.counts["cpl_ur"] += record_counts
            tlps = [cpl_tlp(request.requester_id, request.tag, b"", completer_id=COMPLETER_ID, status=CPL_UR,
                            lower_address=first & 0x7F, attr=attr)]
        else:
            ep = int(fate == "poison")
            if record_counts:
                traffic.counts["cpl_poisoned"] += ep
            boundary = (first // 64 + 1) * 64
            if fate == "ok" and first + len(data) > boundary and rng.random() < 0.5:
                cut = boundary - first
                tlps = [cpl_tlp(request.requester_id, request.tag, data[:cut], completer_id=COMPLETER_ID,
                                byte_count=len(data), lower_address=first & 0x7F, attr=attr),
                        cpl_tlp(request.requester_id, request.tag, data[cut:], completer_id=COMPLETER_ID,
                                byte_count=len(data) - cut, lower_address=boundary & 0x7F, attr=attr)]
                if record_counts:
                    traffic.counts["split_cpl"] += 1
                if mrd is not None:
                    mrd["split"] = True
            else:
                tlps = [cpl_tlp(request.requester_id, request.tag, data, completer_id=COMPLETER_ID,
                                byte_count=len(data), lower_address=first & 0x7F, attr=attr, ep=ep)]
        for index, tlp in enumerate(tlps):
            final = index == len(tlps) - 1
            heapq.heappush(self.answers, (due + index, self.answer_order, tlp,
                                          (mrd, late) if mrd is not None else None, final))
            self.answer_order += 1

    def ido_attribute(self):
        return IDO if self.ido_rng.random() < IDO_RATE else 0

    async def _device_side(self):
        tb = self.tb
        self.shadow = {}
        while True:
            await RisingEdge(tb.dut.clk)
            received = tb.port.received
            while self.received_index < len(received):
                _, raw = received[self.received_index]
                self.received_index += 1
                self.progress += 1
                header = decode(raw)
                if header.is_mem and header.has_data:
                    self.shadow.update(enabled_bytes(raw))
                    if self.traffic is not None and not self.traffic.quiet:
                        self.traffic.on_mmio_write(tb.cycle, raw)
                elif header.is_mem:
                    if self.traffic is not None and not self.traffic.quiet:
                        self.traffic.on_mmio_read(tb.cycle, raw)
                    else:
                        self.answer(raw, read_bytes_wanted(header), "ok", None)
                elif header.is_cpl and self.traffic is not None and not self.traffic.quiet:
                    self.traffic.on_device_completion(tb.cycle, raw)
            while self.answers and self.answers[0][0] <= tb.cycle:
                _, _, tlp, record, final = heapq.heappop(self.answers)
                if final:
                    self.tags.complete(decode(tlp).tag)
                if record is not None and record[1] and record[0]["answered"]:
                    self.cover.hit("cp_rand_late_cpl")
                tb.port.send_direct(tlp, info=record)

    def drop_answers(self):
        self.answers.clear()

    def _link_reset(self, lost):
        # The device loses its pending answers with the link, as a real one is
        # reset by a hot reset, so no stale completion crosses the link down.
        self.drop_answers()
        self.tags.link_down()

    # BACKPRESSURE
    async def _holds(self):
        tb = self.tb
        rng = random.Random(self.settings.seed * 13)
        while True:
            await tb.cycles(rng.randrange(200, 1500))
            channel = rng.choice(("aw", "w", "b", "ar", "r", "link"))
            length = rng.randrange(20, 400)
            if channel == "link":
                tb.driver.hold_ready_low = True
                await tb.cycles(length)
                tb.driver.hold_ready_low = False
            else:
                tb.host.held.add(channel)
                await tb.cycles(length)
                tb.host.held.discard(channel)

    # WATCHDOG
    async def _progress(self):
        tb = self.tb
        last, since = -1, tb.cycle
        while True:
            await tb.cycles(500)
            seen = self.progress + len(tb.monitor.b_log) + len(tb.monitor.r_beats)
            if seen != last:
                last, since = seen, tb.cycle
            elif tb.cycle - since > STALL_CYCLES:
                self.errors.append(f"no progress for {tb.cycle - since} cycles at cycle {tb.cycle}")
                self.stalled = True

    # CPU THREADS
    async def cpu_thread(self, traffic, thread, operations):
        tb = self.tb
        rng = random.Random(self.settings.seed * 100 + traffic.phase * 10 + thread)
        base = traffic.cpu_region(thread)
        write_id, read_id = thread, thread + 16
        for _ in range(operations):
            if traffic.stopping:
                return
            kind = rng.choices(("write", "read", "raw", "burst"), (3, 3, 3, 2))[0]
            if kind == "burst":
                slots = rng.sample(range(REGION // 1024), rng.randrange(2, 5))
                jobs = []
                for slot in slots:
                    size = rng.choice(CPU_SIZES[:22])
                    offset = slot * 1024 + rng.randrange(0, 1024 - size + 1)
                    if rng.random() < 0.6:
                        jobs.append(self.cpu_write(traffic, thread, base + offset, size, write_id, rng))
                    else:
                        jobs.append(self.cpu_read(traffic, thread, base + offset, min(size, 512), read_id, rng,
                                                  fate_allowed=False))
                tasks = [cocotb.start_soon(job) for job in jobs]
                for task in tasks:
                    await tb.within(task, OP_CYCLES, f"CPU thread {thread} burst")
                continue
            size = rng.choice(CPU_SIZES)
            if kind != "write":
                size = min(size, 512)
            offset = rng.randrange(0, REGION - size + 1)
            if kind != "write" and (offset % 4096) + size > 4096:
                offset -= (offset % 4096) + size - 4096
            address = base + offset
            if kind in ("write", "raw"):
                await tb.within(cocotb.start_soon(self.cpu_write(traffic, thread, address, size, write_id, rng)),
                                OP_CYCLES, f"CPU thread {thread} write")
            if kind in ("read", "raw"):
                traffic.counts["raw"] += kind == "raw"
                await tb.within(cocotb.start_soon(self.cpu_read(traffic, thread, address, size, read_id, rng,
                                                                fate_allowed=True, raw=kind == "raw")),
                                OP_CYCLES, f"CPU thread {thread} read")

    async def cpu_write(self, traffic, thread, address, size, axi_id, rng):
        tb = self.tb
        data = bytes(rng.randrange(256) for _ in range(size))
        expected = tb.outbound.expected_write_bytes(address, data, [1] * size)
        key = (traffic.phase, thread, traffic.cpu_write_count)
        traffic.cpu_write_count += 1
        traffic.cpu_bytes.expect(key, expected)
        traffic.device_memory.write(expected)
        traffic.counts["cpu_writes"] += 1
        result = await tb.cpu.write(address, data, axi_id)
        if traffic.quiet:
            return
        traffic.cpu_write_b[key] = tb.cycle
        if result is None or result.resp != OKAY:
            traffic.error(f"MMIO write {address:x}+{size} response {None if result is None else result.resp}")

    async def cpu_read(self, traffic, thread, address, size, axi_id, rng, fate_allowed, raw=False):
        tb = self.tb
        pcie = tb.outbound.decode(address).address
        expected = bytearray(traffic.device_memory.read(pcie, size))
        failed = set()
        forced = set()               # bytes of the failed block, all-ones whatever the timing
        if fate_allowed and self.settings.errors and rng.random() < 0.15:
            blocks = sorted({(pcie + k) & ~(BLOCK - 1) for k in range(size)})
            block = rng.choice(blocks)
            if self.settings.completion_faults:
                traffic.fates[block] = rng.choices(("ur", "poison", "drop", "late"), (3, 3, 1, 1))[0]
            else:
                traffic.fates[block] = rng.choices(("ur", "drop"), (3, 1))[0]
            failed.add(block)
            for index in range(size):
                if (pcie + index) & ~(BLOCK - 1) == block:
                    expected[index] = ALL_ONES
                    forced.add(index)
            if traffic.fates[block] in ("drop", "late"):
                self.expect.expect("CPL_TIMEOUT")
            if traffic.fates[block] == "late":
                self.expect.expect("UNEXPECTED_CPL")
            if traffic.fates[block] == "poison":
                self.expect.expect("POISONED")
        record = OpenRead(pcie, pcie + size)
        traffic.open_reads.append(record)
        traffic.counts["cpu_reads"] += 1
        issued = tb.cycle
        result = await tb.cpu.read(address, size, axi_id)
        traffic.open_reads.remove(record)
        for block in failed:
            traffic.fates.pop(block, None)
        if traffic.quiet or result is None:
            return
        # A failed tag fails its request, so the other tags of a failed read may
        # also answer all-ones, depending on when the planner reaches them.
        wanted_resp = SLVERR if failed else OKAY
        wrong = next((k for k in range(size) if result.data[k] != expected[k]
                      and not (failed and k not in forced and result.data[k] == ALL_ONES)), None)
        if result.resp != wanted_resp or wrong is not None:
            traffic.error(f"MMIO read {address:x}+{size} (PCIe {pcie:x}) resp {int(result.resp)} expected "
                          f"{wanted_resp}, first wrong byte {wrong}"
                          + (f" {result.data[wrong]:02x} != {expected[wrong]:02x}" if wrong is not None else "")
                          + f" MRds {[(hex(m['tag']), hex(m['first']), m['fate'], m['cycle']) for m in record.mrds]}"
                          + f" fates {[hex(b) for b in failed]} issued {issued} done {tb.cycle}")
        ordered = self._check_r_order(traffic, axi_id, address, record)
        if ordered and result.resp == wanted_resp and wrong is None:
            self._cover_read(record, raw and not failed)

    def _cover_read(self, record, raw):
        """A CPU read answered as the model expects, by the completions its MRds got."""
        cover = self.cover
        if raw:
            cover.hit("cp_rand_raw")
        for mrd in record.mrds:
            mrd["answered"] = True
            if mrd["fate"] in FATE_POINTS:
                cover.hit(FATE_POINTS[mrd["fate"]])
            if mrd["split"] and mrd["fate"] == "ok":
                cover.hit("cp_rand_cpl_split")
            if mrd["tag"] >> 8 == 1:
                cover.hit("cp_rand_ten_bit")

    def _check_r_order(self, traffic, axi_id, address, record):
        request = next((r for r in reversed(self.tb.responses.completed[-64:])
                        if r.kind == "read" and r.axi_id == axi_id and r.address == address
                        and not getattr(r, "claimed", False)), None)
        if request is None:
            traffic.error(f"read {address:x} on ID {axi_id} not seen by the monitor")
            return False
        request.claimed = True
        passed = True

        # Every R beat against the stamps of the completions that carry its bytes. A read
        # that timed out is answered without its data, so its beats are held only to the last.
        # The first beat of each stamp is the one checked, because later beats follow it.
        timed_out = any(mrd["fate"] in ("drop", "late") for mrd in record.mrds)
        pieces = [piece for mrd in record.mrds for piece in mrd["pieces"] if piece[2] is not None]
        offset = record.start - address
        read_end = address + record.end - record.start
        first_beat = {}
        for beat, cycle in enumerate(request.beat_cycles):
            low = max(address, (address & ~63) + 64 * beat) + offset
            high = min((address & ~63) + 64 * (beat + 1), read_end) + offset
            for first, last, stamp in pieces:
                if first < high and low < last:
                    first_beat.setdefault(stamp, (beat, request.done_cycle if timed_out else cycle))
        for stamp, (beat, cycle) in first_beat.items():
            met = traffic.ordering.completion_to_r(cycle, stamp)
            traffic.ordered("cp_rand_r_order", cycle, stamp, met)
            traffic.counts["ordered_checks"] += 1
            if not met:
                traffic.error(f"R beat {beat} of read {address:x} on ID {axi_id} at cycle {cycle}")
            passed = passed and met

        # A relaxed completion whose R came before the B of a device write that arrived ahead of it
        for mrd in record.mrds:
            count = mrd["relaxed_stamp"]
            if count is not None and any(entry["writes"] and not b_before(entry, request.first_cycle)
                                         for entry in traffic.ordering.posted[:count]):
                self.cover.hit("cp_rand_cpl_ro", request.first_cycle)
                break
        return passed

    # DEVICE THREADS
    async def device_thread(self, traffic, thread, operations):
        tb = self.tb
        settings = self.settings
        rng = random.Random(self.settings.seed * 200 + traffic.phase * 10 + thread)
        rid_rng = random.Random(self.settings.seed * 300 + traffic.phase * 10 + thread)
        rid = DEVICE_RIDS[thread]
        base = traffic.host_region(thread)
        tag = 0
        intx_line = thread + 1
        asserted = False
        mps = mps_bytes(settings.mps_code)
        kinds = ["write", "write_read", "read", "msi", "intx"]
        weights = [8, 2, 3, 2, 1]
        if settings.errors:
            kinds += ["poisoned", "ur_write", "ur_read"]
            weights += [1, 1, 1]
        for _ in range(operations):
            if traffic.stopping:
                return
            kind = rng.choices(kinds, weights)[0]
            if kind in ("write", "write_read", "poisoned", "ur_write"):
                size = rng.choice(DMA_SIZES)
                offset = rng.randrange(0, REGION - size + 1)
                writer, region = rid, base
                if kind == "write" and rid_rng.random() < OTHER_RID_RATE:
                    writer, region = rid_rng.choice(OTHER_RIDS), traffic.other_region(thread)
                address = (BAR0_PCIE + 0x80000 if kind == "ur_write" else region) + offset
                if (address % 4) + size > mps:
                    size = mps - address % 4
                if (address % 4096) + size > 4096:
                    address -= (address % 4096) + size - 4096
                data = bytes(rng.randrange(256) for _ in range(size))
                attr = (RELAXED if rng.random() < 0.3 else 0) | self.ido_attribute()
                raw = mwr_tlp(address, data, requester_id=writer, attr=attr, ep=int(kind == "poisoned"))
                action, kind_reported = self.inbound.classify(raw)
                if kind_reported:
                    self.expect.expect(kind_reported)
                if action == "write":
                    traffic.host_memory.write(enabled_bytes(raw))
                    traffic.counts["dma_writes"] += 1
                else:
                    traffic.counts["poisoned" if kind == "poisoned" else "ur_writes"] += 1
                tb.port.send_direct(raw)
                if kind == "write_read":
                    tag = await self.device_read(traffic, thread, rid, tag, address, size)
                    traffic.counts["raw"] += 1
            elif kind in ("read", "ur_read"):
                size = rng.choice(DMA_READ_SIZES)
                if kind == "ur_read":
                    size = min(size, 64)
                offset = rng.randrange(0, REGION - size + 1)
                address = (BAR0_PCIE + 0x90000 if kind == "ur_read" else base) + offset
                if (address % 4096) + size > 4096:
                    address -= (address % 4096) + size - 4096
                tag = await self.device_read(traffic, thread, rid, tag, address, size)
            elif kind == "msi":
                snapshot = {a: traffic.host_memory.get(a) for a in traffic.host_memory.exact
                            if base <= a < base + REGION}
                traffic.counts["msi"] += 1
                raw = mwr_tlp(MSI_ADDRESS + 4 * thread, (0x40 + traffic.counts["msi"]).to_bytes(4, "little"),
                              requester_id=rid, attr=self.ido_attribute())
                traffic.host_memory.write(enabled_bytes(raw))
                tb.port.send_direct(raw, info=snapshot)
            else:
                asserted = not asserted
                code = (ASSERT_INTX if asserted else DEASSERT_INTX) + intx_line
                stamps = []
                traffic.intx_messages[intx_line].append((asserted, stamps))
                traffic.counts["intx"] += 1
                tb.port.send_direct(msg_tlp(code, requester_id=rid, routing=MSG_ROUTE_LOCAL), info=stamps)
            await tb.cycles(rng.randrange(1, 40))

    async def device_read(self, traffic, thread, rid, tag, address, size):
        tb = self.tb
        tag_value = tag % 256
        attr = (RELAXED if self.rng.random() < 0.3 else 0) | self.ido_attribute()
        raw = mrd_tlp(address, size, requester_id=rid, tag=tag_value, attr=attr)
        action, kind_reported = self.inbound.classify(raw)
        if kind_reported:
            self.expect.expect(kind_reported)
        header = decode(raw)
        start = header.address
        end = header.address + 4 * header.length
        memory = {a: traffic.host_memory.get(a) for a in range(start, end)}
        read = DeviceRead(thread, raw, tag_value, start, end, action, memory)
        traffic.device_reads[(rid, tag_value)] = read
        traffic.counts["dma_reads" if action == "complete" else "ur_reads"] += 1
        tb.port.send_direct(raw, info=read)
        await tb.wait_for(lambda: read.done or traffic.quiet, OP_CYCLES,
                          f"completion for device read {address:x}+{size} tag {tag_value:x}")
        if traffic.quiet:
            return tag + 1
        del traffic.device_reads[(rid, tag_value)]
        if action == "complete":
            for text in check_completions(raw, read.completions, self.settings.mps_code, memory)[:4]:
                traffic.error(f"device read {address:x}+{size}: {text}")
        else:
            only = decode(read.completions[0])
            if len(read.completions) != 1 or only.status != CPL_UR or only.completer_id != ROOT_ID:
                traffic.error(f"device read {address:x} in the bridge window: status {only.status}, "
                              f"completer {only.completer_id:04x}, {len(read.completions)} completions")
            else:
                self.cover.hit("cp_rand_ur_read")
        return tag + 1

    # PHASES
    def start_traffic(self, phase):
        traffic = Traffic(self, phase)
        traffic.start_cycle = self.tb.cycle
        traffic.intx_start = int(self.tb.dut.intx.value)
        self.traffic = traffic
        tasks = [cocotb.start_soon(self.cpu_thread(traffic, t, self.settings.ops)) for t in range(CPU_THREADS)]
        tasks += [cocotb.start_soon(self.device_thread(traffic, t, self.settings.ops))
                  for t in range(DEVICE_THREADS)]
        return traffic, tasks

    async def wait_tasks(self, tasks, what, cycles):
        tb = self.tb
        deadline = tb.cycle + cycles
        while not all(task.done() for task in tasks):
            await tb.cycles(100)
            if self.stalled:
                raise AssertionError(f"{what}: " + "; ".join(self.errors[:3]) + self.state()
                                     + await self.registers())
            if tb.cycle > deadline:
                raise AssertionError(f"{what}: not done within {cycles} cycles" + self.state()
                                     + await self.registers())
        for task in tasks:
            if task.exception() is not None:
                raise task.exception()

    def state(self):
        tb = self.tb
        link = tb.link
        waiting = [decode(tlp).fmt_type for _, tlp, _ in link.tx_app][:8]
        return (f" (link outstanding {link.outstanding()}, link {link.state}, LTSSM {tb.driver.ltssm.core.phase}, "
                f"replay buffer {len(link.replay_buffer)}, waiting types {[hex(t) for t in waiting]}, "
                f"credit limit {link.fc_limit} consumed {link.fc_consumed}, host idle {tb.host.idle()}, "
                f"outstanding AXI {len(tb.responses.outstanding())}, answers {len(self.answers)})")

    async def registers(self):
        tb = self.tb
        values = []
        for name in ("LRC_VSEC_ERR_STATUS", "LRC_CONTAIN_STATUS", "LRC_LINK_STATUS", "LRC_VSEC_FIRST_ERR",
                     "LRC_VSEC_HEADER_LOG0", "LRC_VSEC_HEADER_LOG1", "LRC_VSEC_HEADER_LOG2", "LRC_VSEC_HEADER_LOG3"):
            values.append(f"{name[4:]} {await tb.read_reg(name):#x}")
        return " " + ", ".join(values)

    async def drain(self, traffic):
        """Every device write has reached host memory and every MMIO byte the device."""
        tb = self.tb

        def drained():
            return (tb.link.outstanding() == 0 and tb.host.idle() and not traffic.device_writes.pending
                    and not traffic.cpu_bytes.pending and not self.answers and tb.port.downstream.empty())
        await tb.wait_for(drained, OP_CYCLES, lambda: "traffic drained" + self.state()
                          + f" device writes left {len(traffic.device_writes.pending)}"
                          + f" MMIO bytes left {len(traffic.cpu_bytes.pending)}")
        await tb.cycles(100)

    # FINAL CHECKS
    def check_traffic(self, traffic):
        tb = self.tb
        errors = []
        for line, messages in traffic.intx_messages.items():
            changes = [(cycle, value >> line & 1) for cycle, value in tb.intx_log if cycle >= traffic.start_cycle]
            edges = []
            level = traffic.intx_start >> line & 1
            for cycle, bit in changes:
                if bit != level:
                    edges.append((cycle, bit))
                    level = bit
            if len(edges) != len(messages):
                errors.append(f"INTx line {line}: {len(messages)} messages, {len(edges)} level changes")
                continue
            for (cycle, bit), (asserted, stamps) in zip(edges, messages):
                if bit != asserted:
                    errors.append(f"INTx line {line} went to {bit} for an {'assert' if asserted else 'deassert'}")
                if stamps:
                    traffic.ordered("cp_rand_intx_order", cycle, stamps[0],
                                    traffic.ordering.intx_change(cycle, stamps[0]))
        errors += traffic.errors
        errors += traffic.ordering.errors
        errors += traffic.device_writes.final_errors()
        errors += traffic.cpu_bytes.final_errors()
        errors += traffic.host_memory.check(tb.host.read_byte, "host")
        errors += traffic.device_memory.check(self.device_byte, "device")
        for write in tb.host.writes:
            if BAR0_PCIE <= write.address < BAR0_PCIE + BAR_SIZE:
                errors.append(f"host written at {write.address:x} by a UR write")
                break
        return errors

    def device_byte(self, address):
        return self.tb.device_bytes(address, 1)[0]

    async def check_errors(self):
        """Error registers against the errors the run provoked."""
        tb = self.tb
        bit_of = {name: tb.reg(f"LRC_ERR_{name}") for name in ERROR_KINDS}
        if self.settings.errors:
            self.expect.allow(*CORRECTABLE_KINDS)
        self.expect.allow("REPLAY_TIMEOUT")
        status = await tb.read_reg("LRC_VSEC_ERR_STATUS")
        severity = await tb.read_reg("LRC_VSEC_ERR_SEVERITY")
        errors = self.expect.check_status(status, bit_of)
        counts = self.traffic.counts
        if counts["poisoned"] and status >> bit_of["POISONED"] & 1:
            self.cover.hit("cp_rand_poisoned_write")
        if counts["ur_writes"] and status >> bit_of["UNSUPPORTED"] & 1:
            self.cover.hit("cp_rand_ur_write")
        link_bits = 1 << bit_of["BAD_TLP"] | 1 << bit_of["RECEIVER"]
        if tb.link.stats["tx_corrupted"] and not status & link_bits:
            errors.append(f"{tb.link.stats['tx_corrupted']} corrupted TLPs sent, ERR_STATUS {status:#x}")
        fatal, nonfatal = self.expect.uncorrectable(status, bit_of, severity)
        device_status = await tb.read_reg("LRC_CFG_DEVICE_CONTROL") & 0xFFFF0000
        root_status = await tb.read_reg("LRC_VSEC_ROOT_ERR_STATUS")
        contain = await tb.read_reg("LRC_CONTAIN_STATUS")
        want_nonfatal = bool(nonfatal)
        if bool(device_status & tb.reg("LRC_CFG_DEVSTA_NONFATAL_DETECTED")) != want_nonfatal:
            errors.append(f"Device Status {device_status:#x}, non-fatal errors {sorted(nonfatal)}")
        if bool(device_status & tb.reg("LRC_CFG_DEVSTA_UR_DETECTED")) != ("UNSUPPORTED" in nonfatal | fatal):
            errors.append(f"Device Status {device_status:#x}, UR detected {'UNSUPPORTED' in nonfatal}")
        if bool(root_status & tb.reg("LRC_VSEC_ROOT_STA_NONFATAL")) != want_nonfatal:
            errors.append(f"ROOT_ERR_STATUS {root_status:#x}, non-fatal errors {sorted(nonfatal)}")
        if root_status & tb.reg("LRC_VSEC_ROOT_STA_FATAL") or fatal:
            errors.append(f"fatal errors {sorted(fatal)}, ROOT_ERR_STATUS {root_status:#x}")
        if int(tb.dut.err_nonfatal.value) != want_nonfatal:
            errors.append(f"err_nonfatal is {tb.dut.err_nonfatal.value}, non-fatal errors {sorted(nonfatal)}")
        if contain & tb.reg("LRC_CONTAIN_STA_ACTIVE"):
            errors.append(f"containment active: CONTAIN_STATUS {contain:#x}")
        first = await tb.read_reg("LRC_VSEC_FIRST_ERR")
        if nonfatal and first & tb.reg("LRC_VSEC_FIRST_ERR_VALID"):
            pointer = first & tb.reg("LRC_VSEC_FIRST_ERR_PTR_MASK")
            if pointer not in {bit_of[k] for k in nonfatal}:
                errors.append(f"FIRST_ERR points at {pointer}, reported {sorted(nonfatal)}")
        tb.log.info("ERR_STATUS %#x, must %s, device status %#x, root status %#x", status,
                    sorted(self.expect.must), device_status, root_status)
        return errors

    def report(self, traffic):
        tb = self.tb
        tb.log.info("settings %s", self.settings)
        tb.log.info("phase %d counts %s, ordering checks %s", traffic.phase, traffic.counts,
                    dict(traffic.ordering.checked))
        tb.log.info("IDO table replacements %d, stamps of replaced requesters %d",
                    traffic.ido_table.replacements, len(traffic.replaced_stamps))
        tb.log.info("link stats %s", tb.link.stats)

    def cover_replays(self):
        """Device TLPs replayed into the root port, and root port TLPs accepted after their NAK."""
        tb = self.tb
        if tb.link.stats["tx_replayed"]:
            self.cover.hit("cp_rand_replay_in")
        refused = set()
        for _, seq, verdict in tb.link.rx_log:
            if verdict in ("bad", "rejected"):
                refused.add(seq)
            elif verdict == "accepted" and seq in refused:
                self.cover.hit("cp_rand_replay_out")
                refused.discard(seq)


# TESTS
async def mixed_run(dut, seed, errors, ops, completion_faults=True):
    settings = Settings.draw(seed, errors, ops)
    settings.completion_faults = completion_faults
    run = RandomRun(dut, settings)
    tb = run.tb
    await run.bring_up()
    traffic, tasks = run.start_traffic(0)
    await run.wait_tasks(tasks, "random traffic", 400000)
    await run.drain(traffic)
    failures = run.check_traffic(traffic)
    run.report(traffic)
    failures += run.tags.errors
    failures += run.errors
    failures += await run.check_errors()
    failures += tb.final_errors()
    run.cover_replays()
    assert not failures, "\n".join(failures[:25])


async def reset_run(dut, seed, ops):
    run = RandomRun(dut, Settings.draw(seed, False, ops))
    tb = run.tb
    rng = random.Random(seed * 31)
    await run.bring_up()
    traffic, tasks = run.start_traffic(0)
    await tb.cycles(rng.randrange(1500, 6000))
    hot = rng.random() < 0.5
    tb.log.info("%s in mid-traffic at cycle %d", "hot reset" if hot else "reset pin", tb.cycle)
    open_requests = len(tb.responses.outstanding())
    traffic.stopping = True
    traffic.quiet = True
    run.drop_answers()
    failures = []
    if hot:
        control = await tb.read_reg("LRC_CFG_BRIDGE_CONTROL")
        await tb.write_reg("LRC_CFG_BRIDGE_CONTROL", control | tb.reg("LRC_CFG_BRIDGE_SEC_BUS_RESET"))
        await tb.cycles(200)
        await tb.write_reg("LRC_CFG_BRIDGE_CONTROL", control)
        # Outstanding MMIO requests must all be answered by the drain.
        await run.wait_tasks(tasks[:CPU_THREADS], "MMIO requests answered across the hot reset", 100000)
        for task in tasks[CPU_THREADS:]:
            task.cancel()
    else:
        for task in tasks:
            task.cancel()
        await tb.reset(8)
        tb.responses.writes.clear()
        tb.responses.reads.clear()
    await tb.link_active(60000)
    run.drop_answers()
    if tb.driver.ltssm.downs < 1:
        failures.append("the link never went down")
    if int(tb.dut.intx.value) != 0:
        failures.append(f"INTx {tb.dut.intx.value} after the link went down")
    if not hot:
        await run.configure()
    await tb.wait_for(lambda: tb.host.idle() and tb.link.outstanding() == 0, OP_CYCLES, "idle after reset")
    await tb.cycles(200)
    run.tags.link_down()
    run.history.append(traffic)
    traffic.device_memory.forget()
    traffic.host_memory.forget()
    failures += traffic.device_memory.check(run.device_byte, "device after reset")
    failures += traffic.host_memory.check(tb.host.read_byte, "host after reset")
    failures += tb.responses.final_errors()
    if open_requests and not failures:
        run.cover.hit("cp_rand_hot_reset" if hot else "cp_rand_reset_pin")

    second, tasks = run.start_traffic(1)
    await run.wait_tasks(tasks, "traffic after reset", 400000)
    await run.drain(second)
    failures += run.check_traffic(second)
    run.report(second)
    failures += run.tags.errors
    failures += run.errors
    status = await tb.read_reg("LRC_VSEC_ERR_STATUS")
    severity = await tb.read_reg("LRC_VSEC_ERR_SEVERITY")
    if status & severity & tb.reg("LRC_ERR_KINDS_MASK") & ~tb.reg("LRC_ERR_CORRECTABLE_MASK"):
        failures.append(f"fatal error kinds in ERR_STATUS {status:#x}")
    contain = await tb.read_reg("LRC_CONTAIN_STATUS")
    if contain & tb.reg("LRC_CONTAIN_STA_ACTIVE"):
        failures.append(f"containment active after the reset: {contain:#x}")
    failures += tb.final_errors()
    assert not failures, "\n".join(failures[:25])


SEEDS = (11, 23, 37, 41)
TRAFFIC_OPS = 110
ERROR_OPS = 60
RESET_OPS = 40


def register(name, body):
    async def test(dut):
        await body(dut)
    test.__name__ = test.__qualname__ = name
    globals()[name] = cocotb.test(name=name)(test)


for seed in SEEDS:
    register(f"random_traffic_s{seed}", lambda dut, seed=seed: mixed_run(dut, seed, False, TRAFFIC_OPS))
    register(f"random_errors_s{seed}", lambda dut, seed=seed: mixed_run(dut, seed, True, ERROR_OPS))
    register(f"random_request_errors_s{seed}",
             lambda dut, seed=seed: mixed_run(dut, seed, True, ERROR_OPS, completion_faults=False))
    register(f"random_reset_s{seed}", lambda dut, seed=seed: reset_run(dut, seed, RESET_OPS))
