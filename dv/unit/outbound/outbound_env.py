import random
from collections import defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadWrite, RisingEdge
from cocotbext.axi import AxiBus, AxiMaster
from cocotbext.axi.axi_channels import (AxiARBus, AxiARSource, AxiARTransaction, AxiAWBus, AxiAWSource,
                                        AxiAWTransaction, AxiBBus, AxiBSink, AxiRBus, AxiRSink, AxiWBus,
                                        AxiWSource, AxiWTransaction)

MEM, IO, CFG = 0, 1, 2
OKAY, SLVERR, DECERR = 0, 2, 3
SC, UR, CRS, CA = 0, 1, 2, 4
RING_DW = 8192
REQUESTER_ID = 0x0010
ALL_ONES = (1 << 512) - 1

WINDOWS = [
    # enable, kind, base, limit, target
    (1, MEM, 0x4000_0000, 0x4FFF_FFFF, 0x8000_0000),
    (1, MEM, 0x5000_0000, 0x5FFF_FFFF, 0x12_0000_0000),
    (1, IO, 0x6000_0000, 0x6000_FFFF, 0x0000_1000),
    (1, CFG, 0x7000_0000, 0x7FFF_FFFF, 0x0),
]
PRIMARY, SECONDARY, SUBORDINATE = 0, 1, 4


def default_byte(address):
    return (address * 7 + (address >> 8) + (address >> 16)) & 0xFF


# ---------------------------------------------------------------------------
# header encode and decode, written from the PCIe header layout
# ---------------------------------------------------------------------------
def wire_to_dws(value):
    dws = []
    for n in range(4):
        word = (value >> (32 * n)) & 0xFFFFFFFF
        dws.append(int.from_bytes(word.to_bytes(4, "little"), "big"))
    return dws


def dws_to_wire(dws):
    value = 0
    for n, dw in enumerate(dws):
        value |= int.from_bytes(dw.to_bytes(4, "big"), "little") << (32 * n)
    return value


def completion_tag(value):
    dw = wire_to_dws(value)
    return ((dw[0] >> 23) & 1) << 9 | ((dw[0] >> 19) & 1) << 8 | ((dw[2] >> 8) & 0xFF)


def decode_request(value):
    dw = wire_to_dws(value)
    fmt_type = dw[0] >> 24
    h = {
        "fmt_type": fmt_type,
        "fmt": fmt_type >> 5,
        "type": fmt_type & 0x1F,
        "length": dw[0] & 0x3FF or 1024,
        "tag": ((dw[0] >> 23) & 1) << 9 | ((dw[0] >> 19) & 1) << 8 | ((dw[1] >> 8) & 0xFF),
        "requester_id": dw[1] >> 16,
        "last_be": (dw[1] >> 4) & 0xF,
        "first_be": dw[1] & 0xF,
    }
    if h["type"] in (0b00100, 0b00101):
        h["target_id"] = dw[2] >> 16
        h["register"] = (dw[2] >> 2) & 0x3FF
    elif h["fmt"] & 1:
        h["address"] = (dw[2] << 32) | (dw[3] & ~3)
    else:
        h["address"] = dw[2] & ~3
    return h


def encode_completion(tag, status, byte_count, lower_address, length, with_data, poisoned=False):
    fmt_type = 0b010_01010 if with_data else 0b000_01010
    dw0 = (fmt_type << 24) | (((tag >> 9) & 1) << 23) | (((tag >> 8) & 1) << 19) | (length & 0x3FF)
    dw0 |= int(poisoned) << 14
    dw1 = (0x0100 << 16) | (status << 13) | (byte_count & 0xFFF)
    dw2 = (REQUESTER_ID << 16) | ((tag & 0xFF) << 8) | (lower_address & 0x7F)
    return dws_to_wire([dw0, dw1, dw2, 0])


# ---------------------------------------------------------------------------
# reference model of the outbound rules
# ---------------------------------------------------------------------------
def beat_addresses(address, beats, size, burst):
    nbytes = 1 << size
    aligned = address & ~(nbytes - 1)
    out = []
    if burst == 0:
        return [address] * beats
    if burst == 2:
        container = beats * nbytes
        base = address & ~(container - 1)
        for k in range(beats):
            out.append(base + ((address - base + k * nbytes) % container))
        return out
    for k in range(beats):
        out.append(address if k == 0 else aligned + k * nbytes)
    return out


def beat_lanes(beat_address, size):
    nbytes = 1 << size
    end = (beat_address & ~(nbytes - 1)) + nbytes
    return [a % 64 for a in range(beat_address, end)], list(range(beat_address, end))


def window_of(address):
    for enable, kind, base, limit, target in WINDOWS:
        if enable and base <= address <= limit:
            return kind, address - base + target
    return None, None


def one_dw(address, beats, size):
    return beats == 1 and size <= 2 and (address & 3) + (1 << size) <= 4


def burst_legal(address, beats, size, burst):
    """AXI4 shape rules, outside which a hit is answered SLVERR without a TLP."""
    nbytes = 1 << size
    if nbytes > 64:
        return False
    if burst == 0:
        return beats <= 16
    if burst == 2:
        return beats in (2, 4, 8, 16) and address % nbytes == 0
    end = (address & ~(nbytes - 1)) + beats * nbytes - 1
    return burst == 1 and address >> 12 == end >> 12


def ecam_route(offset):
    bus, device, function = (offset >> 20) & 0xFF, (offset >> 15) & 0x1F, (offset >> 12) & 7
    if bus == PRIMARY:
        return "local" if device == 0 and function == 0 else "ones"
    if bus == SECONDARY:
        return "type0" if device == 0 else "ones"
    if SECONDARY < bus <= SUBORDINATE:
        return "type1"
    return "ones"


class Device:
    """Memory, I/O and configuration space behind the root port."""

    def __init__(self):
        self.memory = {}
        self.io = {}
        self.config = {}
        self.absent = set()
        self.crs = defaultdict(int)

    def read_byte(self, address):
        return self.memory.get(address, default_byte(address))

    def config_value(self, bdf, register):
        return self.config.get((bdf, register), (bdf * 0x10001 + register * 0x01010101) & 0xFFFFFFFF)

    def io_value(self, address):
        return self.io.get(address & ~3, (address * 0x9E3779B1) & 0xFFFFFFFF)


class Model:
    """Expected AXI answers, written from the outbound rules."""

    def __init__(self, device, local_config, crs_retry_count=3):
        self.device = device
        self.local = local_config
        self.crs_retry_count = crs_retry_count
        self.crs_visible = False  # CRS Software Visibility Enable
        self.drain = False
        self.dead = False
        self.dead_ranges = []  # (low, high) memory the device answers only after the timeout

    def read_beats(self, address, beats, size, burst):
        kind, translated = window_of(address)
        addresses = beat_addresses(address, beats, size, burst)
        dead_here = any(low <= address < high for low, high in self.dead_ranges) and kind == MEM
        if self.drain or dead_here or (self.dead and kind is not None and one_dw(address, beats, size) | (kind == MEM)):
            return [(None, SLVERR)] * beats
        if kind is None:
            return [(None, DECERR)] * beats
        if not burst_legal(address, beats, size, burst):
            return [(None, SLVERR)] * beats
        if kind == MEM:
            out = []
            for a in addresses:
                lanes, byte_addresses = beat_lanes(a, size)
                data = {lane: self.device.read_byte(b - address + translated)
                        for lane, b in zip(lanes, byte_addresses)}
                out.append((data, OKAY))
            return out
        if not one_dw(address, beats, size):
            return [(None, SLVERR)] * beats
        lanes, _ = beat_lanes(address, size)
        if kind == IO:
            value = self.device.io_value(translated)
            return [({lane: (value >> (8 * (lane % 4))) & 0xFF for lane in lanes}, OKAY)]
        route = ecam_route(translated)
        register = (translated >> 2) & 0x3FF
        bdf = (translated >> 12) & 0xFFFF
        # A read of both Vendor ID bytes that ends in CRS with visibility
        # enabled returns 0001h there and all-ones in its other bytes.
        vendor_id = register == 0 and 0 in lanes and 1 in lanes
        if route == "local":
            value = self.local.get(register, 0)
        elif route == "ones":
            value = 0xFFFFFFFF
        elif self.crs_visible and vendor_id and bdf not in self.device.absent and self.device.crs[bdf] > 0:
            value = 0xFFFF0001
        elif bdf in self.device.absent or self.device.crs[bdf] > self.crs_retry_count:
            value = 0xFFFFFFFF
        else:
            value = self.device.config_value(bdf, register)
        return [({lane: (value >> (8 * (lane % 4))) & 0xFF for lane in lanes}, OKAY)]

    def write_resp(self, address, beats, size, burst):
        kind, translated = window_of(address)
        if self.drain:
            return SLVERR
        if kind is None:
            return DECERR
        if not burst_legal(address, beats, size, burst):
            return SLVERR
        if kind == MEM:
            return OKAY
        if not one_dw(address, beats, size):
            return SLVERR
        if self.dead and (kind == IO or ecam_route(translated) in ("type0", "type1")):
            return SLVERR
        return OKAY


# ---------------------------------------------------------------------------
# testbench
# ---------------------------------------------------------------------------
class Tb:
    def __init__(self, dut, seed=1, p_ready_rate=1.0, np_ready_rate=1.0, mps=1,
                 cpl_latency=(20, 80), split_rate=0.5, timeout=200_000, crs_retry_count=3,
                 use_master=False, bad_rate=0.02, duplicate_rate=0.01, ring_dw=RING_DW):
        self.dut = dut
        self.ring_dw = ring_dw
        self.use_master = use_master
        self.debug = False
        self.rng = random.Random(seed)
        self.cycle = 0
        self.p_ready_rate = p_ready_rate
        self.np_ready_rate = np_ready_rate
        self.mps = mps
        self.cpl_latency = cpl_latency
        self.split_rate = split_rate
        self.bad_rate = bad_rate
        self.duplicate_rate = duplicate_rate
        self.forced = deque()  # batches of lookups driven in one cycle, ahead of the device
        self.capture = None  # when a list, device completions are kept here instead
        self.rolled_back = 0
        self.answers = []  # (completion, expected) for every lookup
        self.released = []
        self.timeout = timeout
        self.device = Device()
        self.local_config = {0: 0x1234_abcd, 1: 0x0010_0007, 6: 0x0004_0100}
        self.model = Model(self.device, self.local_config, crs_retry_count)
        self.crs_retry_count = crs_retry_count
        self.errors = []
        self.device_dead = False
        self.late_delay = 0
        self.slow_ranges = []  # (low, high, extra cycles) for memory reads
        self.slow_config = {}  # bus, device and function: extra cycles for configuration requests
        self.ring_poison = {}  # PCIe address of a beat: its ring line reads once as uncorrectable
        self.bad_lines = set()
        self.hold_tags = set()  # completions for these wire tags are kept in held, not sent
        self.held = []
        self.release_cycles = []
        self.np_offer_cycles = []
        self.r_valid_cycles = []
        self.b_timeouts = 0
        self.sent_hold = False
        self.sent_at_timeout = []
        self.unexpected_tags = []
        self.extra_completions = []

        # monitors and checkers
        self.expected_r = defaultdict(deque)
        self.expected_b = defaultdict(deque)
        self.ar_log = []
        self.r_log = []
        self.b_log = []
        self.np_log = []
        self.p_log = []
        self.r_current_id = None
        self.write_queue = deque()
        self.w_beats = []
        self.reference = {}
        self.ar_outstanding = 0
        self.aw_outstanding = 0

        # transmit and receive stand-ins
        self.p_beats = []
        self.tx_queue = deque()
        self.completions = []
        self.release_queue = deque()
        self.ahead_pending = deque()
        self.release_hold = 0
        self.ring = [0] * ring_dw
        self.ring_write = 0
        self.ring_reads = deque()
        self.lookup_pending = []
        self.lookup_driven = []
        self.cfg_pending = deque()
        self.unexpected_seen = 0
        self.timeouts_seen = 0
        self.quarantine_max = 0
        self.tags_in_flight = set()

    # -- setup -------------------------------------------------------------
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        enable = kind = base = limit = target = 0
        for i, (e, k, b, l, t) in enumerate(WINDOWS):
            enable |= e << i
            kind |= k << (2 * i)
            base |= b << (64 * i)
            limit |= l << (64 * i)
            target |= t << (64 * i)
        dut.win_enable.value = enable
        dut.win_kind.value = kind
        dut.win_base.value = base
        dut.win_limit.value = limit
        dut.win_target.value = target
        dut.primary_bus.value = PRIMARY
        dut.secondary_bus.value = SECONDARY
        dut.subordinate_bus.value = SUBORDINATE
        dut.requester_id.value = REQUESTER_ID
        dut.max_payload.value = self.mps
        dut.ten_bit_tag_enable.value = 0
        dut.cpl_timeout_cycles.value = self.timeout
        dut.crs_retry_count.value = self.crs_retry_count
        dut.crs_visible.value = 0
        dut.drain_drain.value = 0
        dut.drain_link_reset.value = 0
        for name in ["p_ready", "np_ready", "np_sent_valid", "np_sent_tag", "np_cancel_valid",
                     "np_cancel_tag", "lookup_valid", "lookup_tag", "lookup_requester_id",
                     "lookup_byte_count", "lookup_lower_address", "lookup_length", "lookup_status",
                     "release_valid", "release_hdr", "release_ring_pos", "ahead_valid", "ahead_hdr",
                     "ahead_ring_pos",
                     "ring_data_valid", "ring_data", "ring_data_uncorrectable", "cfg_ready",
                     "cfg_answer_valid", "cfg_answer_rdata"]:
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        if self.use_master:
            self.axi = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, reset_active_level=False)
        else:
            args = (dut.clk, dut.rst_n)
            self.aw_source = AxiAWSource(AxiAWBus.from_prefix(dut, "s_axi"), *args, reset_active_level=False)
            self.w_source = AxiWSource(AxiWBus.from_prefix(dut, "s_axi"), *args, reset_active_level=False)
            self.b_sink = AxiBSink(AxiBBus.from_prefix(dut, "s_axi"), *args, reset_active_level=False)
            self.ar_source = AxiARSource(AxiARBus.from_prefix(dut, "s_axi"), *args, reset_active_level=False)
            self.r_sink = AxiRSink(AxiRBus.from_prefix(dut, "s_axi"), *args, reset_active_level=False)
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        # tags enter the free pool one per cycle after reset
        for _ in range(300):
            await RisingEdge(dut.clk)

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")
            self.dut._log.error("cycle %d: %s", self.cycle, message)

    # -- the cycle loop ------------------------------------------------------
    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                for name in ("ring_data_valid", "release_valid", "ahead_valid", "lookup_valid", "np_sent_valid",
                             "np_cancel_valid", "cfg_answer_valid"):
                    getattr(dut, name).value = 0
                continue
            self.monitor_axi()
            self.transmit()
            self.receive()
            self.config_space()

    # -- AXI monitors --------------------------------------------------------
    def monitor_axi(self):
        dut = self.dut
        if dut.s_axi_arvalid.value and dut.s_axi_arready.value:
            address = int(dut.s_axi_araddr.value)
            beats = int(dut.s_axi_arlen.value) + 1
            size = int(dut.s_axi_arsize.value)
            burst = int(dut.s_axi_arburst.value)
            ident = int(dut.s_axi_arid.value)
            expect = self.model.read_beats(address, beats, size, burst)
            self.expected_r[ident].append({"cycle": self.cycle, "beats": deque(expect), "address": address,
                                           "unordered": self.unordered_writes(),
                                           "beat_count": beats, "size": size, "burst": burst})
            self.ar_log.append({"cycle": self.cycle, "address": address, "beats": beats, "id": ident})
            self.ar_outstanding += 1
        if dut.s_axi_rvalid.value and not getattr(self, "r_valid_before", 0):
            self.r_valid_cycles.append(self.cycle)
        self.r_valid_before = int(dut.s_axi_rvalid.value) and not int(dut.s_axi_rready.value)
        if dut.s_axi_rvalid.value and dut.s_axi_rready.value:
            ident = int(dut.s_axi_rid.value)
            data = int(dut.s_axi_rdata.value)
            resp = int(dut.s_axi_rresp.value)
            last = int(dut.s_axi_rlast.value)
            self.check(self.r_current_id in (None, ident), f"R interleaved: {ident} inside {self.r_current_id}")
            self.r_current_id = None if last else ident
            self.check(len(self.expected_r[ident]) > 0, f"R beat for ID {ident} without AR")
            if self.expected_r[ident]:
                request = self.expected_r[ident][0]
                expect_data, expect_resp = request["beats"].popleft()
                unordered = self.unordered_bytes(request, expect_data)
                self.check(resp == expect_resp, f"R resp {resp} expected {expect_resp} id {ident} "
                                                f"address {request['address']:#x}")
                if expect_data is not None and resp == expect_resp:
                    for lane, value in expect_data.items():
                        got = (data >> (8 * lane)) & 0xFF
                        if got != value and got not in unordered.get(lane, ()):
                            self.check(False, f"R data lane {lane} {got:#x} expected {value:#x} "
                                              f"id {ident} address {request['address']:#x}")
                            break
                if expect_resp != OKAY and expect_data is None and resp == SLVERR:
                    self.check(data == ALL_ONES, "SLVERR beat without all-ones data")
                self.check(last == (len(request["beats"]) == 0), "RLAST misplaced")
                if last or not request["beats"]:
                    self.expected_r[ident].popleft()
                    self.r_log.append({"cycle": self.cycle, "start": request["cycle"], "id": ident,
                                       "resp": resp})
                    self.ar_outstanding -= 1
        if dut.s_axi_awvalid.value and dut.s_axi_awready.value:
            address = int(dut.s_axi_awaddr.value)
            beats = int(dut.s_axi_awlen.value) + 1
            size = int(dut.s_axi_awsize.value)
            burst = int(dut.s_axi_awburst.value)
            ident = int(dut.s_axi_awid.value)
            if burst == 1:
                # AXI forbids an INCR burst across 4 KB, so one here is a testbench fault
                end = (address & ~((1 << size) - 1)) + (beats << size) - 1
                self.check(address >> 12 == end >> 12, f"AW {address:#x} of {beats} x {1 << size} bytes crosses 4 KB")
            resp = self.model.write_resp(address, beats, size, burst)
            written = {}
            self.expected_b[ident].append({"cycle": self.cycle, "resp": resp, "written": written})
            self.write_queue.append({"address": address, "beats": beats, "size": size, "burst": burst,
                                     "resp": resp, "written": written})
            self.aw_outstanding += 1
        if dut.s_axi_wvalid.value and dut.s_axi_wready.value:
            self.w_beats.append((int(dut.s_axi_wdata.value), int(dut.s_axi_wstrb.value)))
            if dut.s_axi_wlast.value:
                self.apply_write(self.write_queue.popleft(), self.w_beats)
                self.w_beats = []
        if dut.s_axi_bvalid.value and dut.s_axi_bready.value:
            ident = int(dut.s_axi_bid.value)
            resp = int(dut.s_axi_bresp.value)
            self.check(len(self.expected_b[ident]) > 0, f"B for ID {ident} without AW")
            if self.expected_b[ident]:
                write = self.expected_b[ident].popleft()
                self.check(resp == write["resp"], f"B resp {resp} expected {write['resp']} id {ident}")
                self.b_log.append({"cycle": self.cycle, "start": write["cycle"], "id": ident, "resp": resp})
                self.aw_outstanding -= 1

    def apply_write(self, write, beats):
        addresses = beat_addresses(write["address"], write["beats"], write["size"], write["burst"])

        # AXI allows strobes only on the active byte lanes of a narrow or unaligned beat
        for n, (a, (_, strb)) in enumerate(zip(addresses, beats)):
            active = sum(1 << lane for lane in set(beat_lanes(a, write["size"])[0]))
            self.check(strb & ~active == 0, f"W beat {n} of the write at {write['address']:#x} (size "
                                            f"{1 << write['size']}) strobes lanes outside {active:#x}: {strb:#x}")
        if write["resp"] != OKAY:
            return
        kind, translated = window_of(write["address"])
        for a, (data, strb) in zip(addresses, beats):
            lanes, byte_addresses = beat_lanes(a, write["size"])
            for lane, b in zip(lanes, byte_addresses):
                if (strb >> lane) & 1:
                    value = (data >> (8 * lane)) & 0xFF
                    target = b - write["address"] + translated
                    if kind == MEM:
                        self.reference[target] = value
                        write["written"].setdefault(target, set()).add(value)
                    elif kind == IO:
                        self.ref_io = getattr(self, "ref_io", {})
                        self.ref_io[target] = value
                    elif kind == CFG:
                        route = ecam_route(translated)
                        self.ref_cfg = getattr(self, "ref_cfg", {})
                        self.ref_cfg[(route, translated & ~3, target & 3)] = value

    def unordered_writes(self):
        # A read whose AR comes before a write's B is not ordered against that
        # write, so it can return the old or any of the written bytes. A FIXED
        # burst writes the same bytes once per beat.
        return [write for queue in self.expected_b.values() for write in queue]

    def unordered_bytes(self, request, beat):
        address = request["address"]
        index = request["beat_count"] - len(request["beats"]) - 1
        kind, translated = window_of(address)
        if kind != MEM or not beat:
            return {}
        waiting = defaultdict(set)
        for write in request["unordered"]:
            for target, values in write["written"].items():
                waiting[target] |= values
        a = beat_addresses(address, request["beat_count"], request["size"], request["burst"])[index]
        lanes, byte_addresses = beat_lanes(a, request["size"])
        return {lane: waiting[b - address + translated] for lane, b in zip(lanes, byte_addresses)
                if b - address + translated in waiting}

    # -- lrc_tx_tl stand-in ----------------------------------------------------
    def transmit(self):
        dut = self.dut
        if dut.p_valid.value and dut.p_ready.value:
            if dut.p_sop.value:
                self.p_beats = [int(dut.p_hdr.value)]
            self.p_beats.append(int(dut.p_data.value))
            if dut.p_eop.value:
                self.posted(decode_request(self.p_beats[0]), self.p_beats[1:])
        if dut.np_valid.value and not getattr(self, "np_valid_before", 0):
            self.np_offer_cycles.append(self.cycle)
        self.np_valid_before = int(dut.np_valid.value) and not int(dut.np_ready.value)
        if dut.np_valid.value and dut.np_ready.value:
            h = decode_request(int(dut.np_hdr.value))
            h["data"] = int(dut.np_data.value) & 0xFFFFFFFF
            h["cycle"] = self.cycle
            self.np_log.append(h)
            self.check(h["tag"] not in self.tags_in_flight, f"tag {h['tag']} reused while in flight")
            self.tags_in_flight.add(h["tag"])
            self.tx_queue.append(h)
        dut.p_ready.value = int(self.rng.random() < self.p_ready_rate)
        dut.np_ready.value = int(self.rng.random() < self.np_ready_rate)

        # the head leaves, or is cancelled once its tag has expired
        dut.np_sent_valid.value = 0
        dut.np_cancel_valid.value = 0
        if self.tx_queue and not self.sent_hold:
            h = self.tx_queue[0]
            expired = (int(dut.tag_expired.value) >> (h["tag"] & 0xFF)) & 1
            if expired:
                self.tx_queue.popleft()
                dut.np_cancel_valid.value = 1
                dut.np_cancel_tag.value = h["tag"]
                self.tags_in_flight.discard(h["tag"])
            elif self.cycle >= h["cycle"] + 2:
                self.tx_queue.popleft()
                dut.np_sent_valid.value = 1
                dut.np_sent_tag.value = h["tag"]
                self.respond(h)
        elif self.tx_queue and self.sent_hold:
            h = self.tx_queue[0]
            if (int(dut.tag_expired.value) >> (h["tag"] & 0xFF)) & 1:
                self.tx_queue.popleft()
                dut.np_cancel_valid.value = 1
                dut.np_cancel_tag.value = h["tag"]
                self.tags_in_flight.discard(h["tag"])

    async def send_at_timeout(self, limit):
        """While sends are held, the head TLP leaves in the cycle its tag times out."""
        # The cycle loop answers a cycle after what it samples, too late here.
        # The timeout is read inside the tracker after the edge and only times
        # the send.
        dut = self.dut
        tracker = dut.u_tag_tracker
        for _ in range(limit):
            await RisingEdge(dut.clk)
            await ReadWrite()
            if not self.tx_queue:
                continue
            h = self.tx_queue[0]
            tag = h["tag"] & 0xFF
            if (int(tracker.r_timeout_valid.value) and int(tracker.r_timeout_tag.value) == tag) or \
                    (int(tracker.b_timeout_valid.value) and int(tracker.b_timeout_tag.value) == tag):
                self.tx_queue.popleft()
                dut.np_sent_valid.value = 1
                dut.np_sent_tag.value = h["tag"]
                self.sent_at_timeout.append(h["tag"])
                self.respond(h)
                return

    def posted(self, h, payload):
        self.p_log.append(h)
        length = h["length"]
        self.check(h["fmt_type"] in (0x40, 0x60), f"posted TLP type {h['fmt_type']:#x}")
        self.check(length * 4 <= 128 << self.mps, f"MWr length {length} above MPS")
        address = h["address"]
        self.check((address & ~0xFFF) == ((address + length * 4 - 1) & ~0xFFF), "MWr crosses 4 KB")
        self.check((h["fmt_type"] == 0x60) == (address >= 1 << 32), "MWr header size")
        if length == 1:
            self.check(h["last_be"] == 0, "1-DW MWr with last BE")
        else:
            self.check(h["first_be"] in (0xF, 0xE, 0xC, 0x8), f"first BE {h['first_be']:#x} not contiguous")
            self.check(h["last_be"] in (0xF, 0x7, 0x3, 0x1), f"last BE {h['last_be']:#x} not contiguous")
        words = []
        for beat in payload:
            for j in range(16):
                words.append((beat >> (32 * j)) & 0xFFFFFFFF)
        for n in range(length):
            be = h["first_be"] if n == 0 else (h["last_be"] if n == length - 1 else 0xF)
            for byte in range(4):
                if (be >> byte) & 1:
                    self.device.memory[address + 4 * n + byte] = (words[n] >> (8 * byte)) & 0xFF

    # -- device ------------------------------------------------------------------
    def respond(self, h):
        if self.device_dead:
            return
        if h["tag"] in self.hold_tags:
            before = len(self.completions)
            self.respond_now(h)
            self.held += self.completions[before:]
            del self.completions[before:]
            return
        if self.capture is not None:
            before = len(self.completions)
            self.respond_now(h)
            self.capture += self.completions[before:]
            del self.completions[before:]
            return
        self.respond_now(h)

    def respond_now(self, h):
        when = self.cycle + self.rng.randint(*self.cpl_latency) + self.late_delay
        tag = h["tag"]
        t = h["type"]
        for low, high, extra in self.slow_ranges:
            if t == 0 and low <= h["address"] < high:
                when += extra
        if t == 0 and not (h["fmt"] & 2):
            first_be, last_be, length = h["first_be"], h["last_be"], h["length"]
            first = h["address"] + ((first_be & -first_be).bit_length() - 1 if first_be else 0)
            if length == 1:
                last_byte = h["address"] + max(first_be.bit_length() - 1, 0)
            else:
                last_byte = h["address"] + 4 * (length - 1) + last_be.bit_length() - 1
            total = last_byte - first + 1
            pieces = [(first, total)]
            boundary = (first | 63) + 1
            if last_byte >= boundary and self.rng.random() < self.split_rate:
                pieces = [(first, boundary - first), (boundary, last_byte - boundary + 1)]
            remaining = total
            for start, count in pieces:
                dw_start = start & ~3
                dw_end = (start + count + 3) & ~3
                data = [sum(self.device.read_byte(a + b) << (8 * b) for b in range(4))
                        for a in range(dw_start, dw_end, 4)]
                self.completions.append({"when": when, "tag": tag, "status": SC, "byte_count": remaining,
                                         "lower": start & 0x7F, "data": data, "address": dw_start})
                remaining -= count
                when += self.rng.randint(0, 10)
        elif t in (0b00100, 0b00101):
            bdf = h["target_id"]
            write = bool(h["fmt"] & 2)
            when += self.slow_config.get(bdf, 0)
            if self.device.crs[bdf] > 0:
                self.device.crs[bdf] -= 1
                self.completions.append({"when": when, "tag": tag, "status": CRS, "byte_count": 4,
                                         "lower": 0, "data": []})
                self.crs_reissued = getattr(self, "crs_reissued", 0) + 1
                return
            if bdf in self.device.absent:
                self.completions.append({"when": when, "tag": tag, "status": UR, "byte_count": 4,
                                         "lower": 0, "data": []})
                return
            if write:
                self.device.config[(bdf, h["register"])] = h["data"]
                self.completions.append({"when": when, "tag": tag, "status": SC, "byte_count": 4,
                                         "lower": 0, "data": []})
            else:
                self.completions.append({"when": when, "tag": tag, "status": SC, "byte_count": 4,
                                         "lower": 0, "data": [self.device.config_value(bdf, h["register"])]})
        elif t == 0b00010:
            write = bool(h["fmt"] & 2)
            if write:
                self.device.io[h["address"]] = h["data"]
                data = []
            else:
                data = [self.device.io_value(h["address"])]
            self.completions.append({"when": when, "tag": tag, "status": SC, "byte_count": 4,
                                     "lower": 0, "data": data})

    # -- lrc_rx_tl and lrc_order stand-in ---------------------------------------
    def receive(self):
        dut = self.dut
        # Matches for the lookups of the previous cycle. Like lrc_rx_tl, a
        # completion is looked up at its header and kept only with a good
        # verdict. A bad verdict rolls back it and everything after it in the
        # beat, and the device replays them.
        matched, self.lookup_pending = self.lookup_pending, self.lookup_driven
        if matched:
            valid = int(dut.match_valid.value)
            expected = int(dut.match_expected.value)
            last = int(dut.match_last.value)
            rolled = []
            for slot, c in enumerate(matched):
                self.check((valid >> slot) & 1, "match without valid")
                ok = (expected >> slot) & 1
                self.answers.append((c, ok))
                if "expect" in c:
                    self.check(ok == c.pop("expect"), f"completion tag {c['tag']} lookup {ok}")
                    c["checked"] = True
                verdict = c.pop("verdict", None)
                if verdict is None:
                    bad = self.bad_rate > 0 and self.rng.random() < self.bad_rate
                    verdict = "bad" if bad else "good"
                if rolled or verdict == "bad":
                    if not c.get("copy"):
                        rolled.append(c)
                    continue
                if verdict == "duplicate":
                    continue
                if c.pop("checked", False):
                    pass
                elif c.get("unexpected"):
                    self.check(not ok, f"unexpected completion tag {c['tag']} matched")
                    self.unexpected_seen += 1
                    continue
                else:
                    self.check(ok, f"completion tag {c['tag']} lookup not expected")
                c["last"] = (last >> slot) & 1
                if ok and not c.get("copy") and self.duplicate_rate > 0 and \
                        self.rng.random() < self.duplicate_rate:
                    # the device replays a TLP that was already received
                    copy = dict(c, copy=True, verdict="duplicate", when=self.cycle)
                    self.extra_completions.append(copy)
                if ok:
                    position = self.ring_write
                    free = int(dut.ring_free_ptr.value)
                    used = (self.ring_write - free) % (2 * self.ring_dw)
                    self.check(used + len(c["data"]) <= self.ring_dw, "completion ring overflow")
                    for n, word in enumerate(c["data"]):
                        self.ring[(position + n) % self.ring_dw] = word
                        block = (c.get("address", -64) + 4 * n) & ~63
                        if block in self.ring_poison:
                            self.bad_lines.add(((position + n) % self.ring_dw) // 16)
                    for n in range(len(c["data"])):
                        self.ring_poison.pop((c.get("address", -64) + 4 * n) & ~63, None)
                    self.ring_write = (self.ring_write + len(c["data"])) % (2 * self.ring_dw)
                    c["ring_pos"] = position
                    c.pop("ahead_cycle", None)
                    self.release_queue.append(c)
                    self.ahead_pending.append(c)
            if rolled:
                # the TLPs looked up since are dropped with it
                rolled += [c for c in self.lookup_pending if not c.get("copy")]
                self.lookup_pending = []
            for c in reversed(rolled):
                self.rolled_back += 1
                c["when"] = self.cycle + self.rng.randint(2, 12)
                self.completions.insert(0, c)
        if int(dut.err_unexpected.value):
            self.unexpected_logged = getattr(self, "unexpected_logged", 0) + 1
            self.unexpected_tags.append(completion_tag(int(dut.err_log_hdr.value)))
        if int(dut.err_timeout.value):
            self.timeouts_seen += 1
        self.quarantine_max = max(self.quarantine_max, int(dut.quarantine_count.value))

        # new lookups, up to three a cycle, completions of one tag in order
        pending = defaultdict(list)
        for c in self.completions:
            pending[c["tag"]].append(c)
        heads = [p for p in pending.values() if p[0]["when"] <= self.cycle]
        heads += [[c] for c in self.extra_completions if c["when"] <= self.cycle]
        self.rng.shuffle(heads)
        chosen = []
        limit = self.rng.randint(1, 3)
        if self.forced and self.forced[0][0]["when"] <= self.cycle:
            chosen = self.forced.popleft()
            heads = []
        for p in heads:
            if len(chosen) >= limit:
                break
            chosen.append(p[0])
            if len(p) > 1 and p[1]["when"] <= self.cycle and len(chosen) < limit and self.rng.random() < 0.5:
                chosen.append(p[1])
        lookup = {"valid": 0, "tag": 0, "rid": 0, "bc": 0, "la": 0, "len": 0, "st": 0}
        for slot, c in enumerate(chosen):
            self.completions = [other for other in self.completions if other is not c]
            self.extra_completions = [other for other in self.extra_completions if other is not c]
            lookup["valid"] |= 1 << slot
            lookup["tag"] |= c["tag"] << (10 * slot)
            lookup["rid"] |= c.get("requester_id", REQUESTER_ID) << (16 * slot)
            lookup["bc"] |= (c["byte_count"] & 0xFFF) << (12 * slot)
            lookup["la"] |= c["lower"] << (7 * slot)
            lookup["len"] |= len(c["data"]) << (11 * slot)
            lookup["st"] |= c["status"] << (3 * slot)
        self.lookup_driven = chosen
        dut.lookup_valid.value = lookup["valid"]
        dut.lookup_tag.value = lookup["tag"]
        dut.lookup_requester_id.value = lookup["rid"]
        dut.lookup_byte_count.value = lookup["bc"]
        dut.lookup_lower_address.value = lookup["la"]
        dut.lookup_length.value = lookup["len"]
        dut.lookup_status.value = lookup["st"]

        # Completions are reported to the tracker as lrc_rx_tl queues them,
        # up to two a cycle, and released two cycles after the report at the
        # earliest, as lrc_order does. release_hold stalls the releases.
        ahead = {"valid": 0, "hdr": 0, "pos": 0}
        for slot in range(2):
            if not self.ahead_pending:
                break
            c = self.ahead_pending.popleft()
            c["ahead_cycle"] = self.cycle
            ahead["valid"] |= 1 << slot
            ahead["hdr"] |= encode_completion(c["tag"], c["status"], c["byte_count"], c["lower"], len(c["data"]),
                                              bool(c["data"]), c.get("poisoned", False)) << (128 * slot)
            ahead["pos"] |= c["ring_pos"] << (14 * slot)
        dut.ahead_valid.value = ahead["valid"]
        dut.ahead_hdr.value = ahead["hdr"]
        dut.ahead_ring_pos.value = ahead["pos"]

        # releases in arrival order
        if dut.release_valid.value and dut.release_ready.value:
            self.release_cycles.append(self.cycle)
            c = self.release_queue.popleft()
            self.released.append((self.cycle, c))
            if c["status"] == CRS or c["last"]:
                self.tags_in_flight.discard(c["tag"])
        if self.release_queue and self.cycle >= self.release_queue[0].get("ahead_cycle", self.cycle) + 2 and \
                self.release_hold <= self.cycle and "ahead_cycle" in self.release_queue[0]:
            c = self.release_queue[0]
            dut.release_valid.value = 1
            dut.release_hdr.value = encode_completion(c["tag"], c["status"], c["byte_count"], c["lower"],
                                                      len(c["data"]), bool(c["data"]), c.get("poisoned", False))
            dut.release_ring_pos.value = c.get("ring_pos", self.ring_write)
        else:
            dut.release_valid.value = 0

        # ring reads of two adjacent lines, data two cycles after the read
        dut.ring_data_valid.value = 0
        dut.ring_data_uncorrectable.value = 0
        if self.ring_reads and self.ring_reads[0][0] <= self.cycle:
            _, line, second = self.ring_reads.popleft()
            value = 0
            for j in range(32):
                value |= self.ring[(line * 16 + j) % self.ring_dw] << (32 * j)
            dut.ring_data_valid.value = 1
            dut.ring_data.value = value
            flags = 0
            for half, used in ((0, True), (1, second)):
                bad = (line + half) % (self.ring_dw // 16)
                if used and bad in self.bad_lines:
                    # one uncorrectable word, reported on the first read of the line only
                    self.bad_lines.discard(bad)
                    flags |= 1 << (8 * half + self.rng.randint(0, 7))
                    self.poisoned_reads = getattr(self, "poisoned_reads", 0) + 1
            dut.ring_data_uncorrectable.value = flags
        if self.debug:
            r = dut.u_tag_tracker.u_read
            self.dut._log.info("cyc %d rrv %d line %d second %d rdv %d fv %d plan %d push %d mode %d act %d",
                               self.cycle, int(dut.ring_read_valid.value), int(dut.ring_read_line.value),
                               int(dut.ring_read_second.value), int(dut.ring_data_valid.value),
                               int(r.flight_valid.value), int(r.planned.value), int(r.plan_push.value),
                               int(r.mode.value), int(r.tag_active.value))
        if dut.ring_read_valid.value:
            line = int(dut.ring_read_line.value)
            # lrc_ring asserts that no line number reaches past its size
            self.check(line < self.ring_dw // 16, f"ring read of line {line} in a ring of {self.ring_dw // 16}")
            self.ring_reads.append((self.cycle + 1, line, bool(dut.ring_read_second.value)))

    # -- lrc_cfg stand-in ------------------------------------------------------------
    def config_space(self):
        dut = self.dut
        dut.cfg_answer_valid.value = 0
        if self.cfg_pending and self.cfg_pending[0][0] <= self.cycle:
            _, value = self.cfg_pending.popleft()
            dut.cfg_answer_valid.value = 1
            dut.cfg_answer_rdata.value = value
        if dut.cfg_valid.value and dut.cfg_ready.value:
            register = int(dut.cfg_dw_index.value)
            if dut.cfg_write.value:
                be = int(dut.cfg_byte_enable.value)
                old = self.local_config.get(register, 0)
                new = int(dut.cfg_wdata.value)
                mask = sum(0xFF << (8 * b) for b in range(4) if (be >> b) & 1)
                self.local_config[register] = (old & ~mask) | (new & mask)
                self.cfg_pending.append((self.cycle + 1, 0))
            else:
                self.cfg_pending.append((self.cycle + 1, self.local_config.get(register, 0)))
        dut.cfg_ready.value = int(self.rng.random() < 0.7)

    # -- reset in mid-traffic ----------------------------------------------------------
    async def reset_pulse(self, cycles=5):
        dut = self.dut
        dut.rst_n.value = 0
        # the host side restarts too: requests not yet sent are dropped
        for source in (self.aw_source, self.w_source, self.ar_source):
            source.clear()
        await RisingEdge(dut.clk)
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            for name in ("s_axi_arready", "s_axi_awready", "s_axi_wready", "s_axi_rvalid", "s_axi_bvalid",
                         "p_valid", "np_valid", "release_ready"):
                self.check(int(getattr(dut, name).value) == 0, f"{name} high during reset")
        self.expected_r.clear()
        self.expected_b.clear()
        self.write_queue.clear()
        self.w_beats = []
        self.r_current_id = None
        self.ar_outstanding = 0
        self.aw_outstanding = 0
        self.p_beats = []
        self.tx_queue.clear()
        self.completions = []
        self.extra_completions = []
        self.release_queue.clear()
        self.ahead_pending.clear()
        self.ring_write = 0
        self.ring_reads.clear()
        self.lookup_pending = []
        self.lookup_driven = []
        self.cfg_pending.clear()
        self.tags_in_flight.clear()
        self.reference = {}
        self.device.memory_before_reset = dict(self.device.memory)
        dut.rst_n.value = 1

    # -- channel-level requests ------------------------------------------------------
    def read(self, address, beats=1, ident=0, size=6, burst=1):
        self.ar_source.send_nowait(AxiARTransaction(arid=ident, araddr=address, arlen=beats - 1,
                                                    arsize=size, arburst=burst))

    def write(self, address, beats, ident=0, size=6, burst=1):
        """beats: list of (data, strobe) with data and strobe as integers on the lanes"""
        self.aw_source.send_nowait(AxiAWTransaction(awid=ident, awaddr=address, awlen=len(beats) - 1,
                                                    awsize=size, awburst=burst))
        for n, (data, strobe) in enumerate(beats):
            self.w_source.send_nowait(AxiWTransaction(wdata=data, wstrb=strobe, wlast=int(n == len(beats) - 1)))

    def random_write_beats(self, address, beats, size, burst, gaps=0.0):
        out = []
        for a in beat_addresses(address, beats, size, burst):
            lanes, _ = beat_lanes(a, size)
            data = self.rng.getrandbits(512)
            strobe = 0
            for lane in lanes:
                if self.rng.random() >= gaps:
                    strobe |= 1 << lane
            out.append((data, strobe))
        return out

    def r_pause(self, value):
        self.r_sink.pause = value

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    # -- end of test -------------------------------------------------------------------
    async def drain_all(self, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            sources_idle = self.use_master or (self.ar_source.idle() and self.aw_source.idle()
                                               and self.w_source.idle())
            if sources_idle and self.ar_outstanding == 0 and self.aw_outstanding == 0 and not self.write_queue:
                break
        for _ in range(20):
            await RisingEdge(self.dut.clk)
        if not self.use_master:
            self.r_sink.clear()
            self.b_sink.clear()
        self.check(self.ar_outstanding == 0, f"{self.ar_outstanding} reads not answered")
        self.check(self.aw_outstanding == 0, f"{self.aw_outstanding} writes not answered")

    def compare_memory(self):
        bad = 0
        for address, value in self.reference.items():
            got = self.device.read_byte(address)
            if got != value:
                bad += 1
                if bad < 5:
                    self.check(False, f"device memory {address:#x} = {got:#x}, expected {value:#x}")
        before = getattr(self.device, "memory_before_reset", {})
        for address in self.device.memory:
            if address not in self.reference and before.get(address) != self.device.memory[address]:
                self.check(False, f"device memory {address:#x} written without a strobe")
                break

    def finish(self):
        # no deadline can pass in a test shorter than the timeout
        if self.cycle < self.timeout:
            self.check(self.timeouts_seen == 0, f"{self.timeouts_seen} timeout reports before any deadline")
        assert not self.errors, "\n".join(self.errors[:20])


async def contain_at_stall(tb, limit):
    """Raise drain 16 cycles after the first stalled write is reported, as lrc_err may at the latest."""
    dut = tb.dut
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if int(dut.u_tag_tracker.write_stalled.value):
            stalled = tb.cycle
            break
    else:
        return None
    await raise_drain(tb)
    return stalled


async def raise_drain(tb):
    """Drain 16 cycles on, as lrc_err may at the latest, with every B not yet given expected SLVERR."""
    await tb.cycles(16)
    for queue in list(tb.expected_b.values()):
        for write in queue:
            write["resp"] = SLVERR
    for write in tb.write_queue:
        write["resp"] = SLVERR
    tb.model.drain = True
    tb.reference.clear()
    tb.dut.drain_drain.value = 1


async def leave_drain(tb):
    dut = tb.dut
    await tb.cycles(10)
    tb.check(int(dut.outbound_answered.value) == 1, "outbound_answered low after drain")
    dut.drain_link_reset.value = 1
    await RisingEdge(dut.clk)
    dut.drain_link_reset.value = 0
    dut.drain_drain.value = 0
    tb.model.drain = False
    tb.p_ready_rate = 1.0
    tb.tags_in_flight.clear()
    tb.tx_queue.clear()
    await tb.cycles(300)


async def dead_storm(tb, base):
    """Reads to a dead device on eight IDs, with the sent reports held in every third hundred cycles.

    Returns the (address, beats) of every read issued, once all are answered.
    """
    tb.late_delay = tb.timeout + 1500
    tb.model.dead = True
    issued = []
    for n in range(700):
        if tb.ar_source.count() < 2:
            beats = tb.rng.choice([1, 1, 2, 4, 8, 16, 64])
            address = base + 0x1000 * (n % 64)
            issued.append((address, beats))
            tb.read(address, beats, tb.rng.randint(0, 7), 6)
        tb.sent_hold = (n // 100) % 3 == 1
        await RisingEdge(tb.dut.clk)
    tb.sent_hold = False
    await tb.drain_all(4 * tb.timeout)
    return issued
