import random
from collections import deque
from dataclasses import dataclass, field

from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import AxiBus, AxiMaster, AxiProt
from cocotbext.axi.axi_master import AxiReadRespCmd

from env.ltssm import signal_bit

LANES = 64
PAGE = 4096


def _int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return None


def pause_pattern(seed, probability):
    """Endless pause generator for cocotbext-axi channels, fixed seed."""
    rng = random.Random(seed)
    while True:
        yield rng.random() < probability


class CpuPort:
    """cocotbext-axi master on s_axi, with strobe masks for writes with gaps."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.master = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, reset_active_level=False)
        self.seed = seed
        self.masks = deque()
        channel = self.master.write_if.w_channel
        original_send = channel.send

        async def send_masked(beat):
            if self.masks:
                beat.wstrb = int(beat.wstrb) & self.masks.popleft()
            await original_send(beat)

        channel.send = send_masked

    def backpressure(self, probability, channels=("aw", "w", "ar", "b", "r")):
        index = 0
        for name in channels:
            side = self.master.write_if if name in ("aw", "w", "b") else self.master.read_if
            channel = getattr(side, f"{name}_channel")
            if probability:
                channel.set_pause_generator(pause_pattern(self.seed * 31 + index, probability))
            else:
                channel.clear_pause_generator()
            index += 1

    def hold(self, name, held):
        side = self.master.write_if if name in ("aw", "w", "b") else self.master.read_if
        channel = getattr(side, f"{name}_channel")
        channel.pause = held

    async def write(self, address, data, axi_id=0, size=None):
        return await self.master.write(address, data, awid=axi_id, size=size)

    async def write_with_strobes(self, address, data, strobes, axi_id=0):
        """Write data with per-byte strobes; only one such write at a time."""
        await self.master.wait_write()
        first = address % LANES
        total = first + len(data)
        for beat in range((total + LANES - 1) // LANES):
            mask = 0
            for lane in range(LANES):
                index = beat * LANES + lane - first
                if 0 <= index < len(data) and strobes[index]:
                    mask |= 1 << lane
            self.masks.append(mask)
        return await self.master.write(address, data, awid=axi_id)

    async def read(self, address, length, axi_id=0, size=None):
        return await self.master.read(address, length, arid=axi_id, size=size)

    async def read_now(self, address, axi_id):
        """One 64-byte read whose AR is on the pins from the current cycle.

        The AxiMaster queue adds a cycle before ARVALID, so the AR pins are
        driven here. The AxiMaster is told about the burst so that its own
        response handler takes the R beat. No other read may be in progress.
        """
        dut = self.dut
        read_if = self.master.read_if
        event = Event()
        read_if.active_id[axi_id] += 1
        read_if.tag_context_manager.start_cmd(
            axi_id, AxiReadRespCmd(address, LANES, 6, 1, AxiProt.NONSECURE, [1], event))
        fields = {"arid": axi_id, "araddr": address, "arlen": 0, "arsize": 6, "arburst": 1, "arlock": 0,
                  "arcache": 0b0011, "arprot": int(AxiProt.NONSECURE), "arqos": 0, "arvalid": 1}
        for name, value in fields.items():
            getattr(dut, f"s_axi_{name}").value = value
        presented = 0
        while True:
            await RisingEdge(dut.clk)
            presented += 1
            if signal_bit(dut.s_axi_arready):
                break
        dut.s_axi_arvalid.value = 0
        await event.wait()
        return event.data, presented


@dataclass
class HostWrite:
    axi_id: int
    address: int
    beats: int
    size: int
    burst: int
    aw_cycle: int
    data: dict = field(default_factory=dict)
    received: int = 0
    done_cycle: int = None
    commit_cycle: int = None
    b_cycle: int = None


@dataclass
class HostRead:
    axi_id: int
    address: int
    beats: int
    size: int
    burst: int
    ar_cycle: int
    sent: int = 0
    due: int = 0
    first_r_cycle: int = None


def beat_addresses(address, beats, size, burst):
    step = 1 << size
    aligned = address & ~(step - 1)
    result = []
    for index in range(beats):
        if burst == 0:
            result.append(address)
        elif burst == 2:
            container = beats * step
            base = address & ~(container - 1)
            result.append(base + (address - base + index * step) % container)
        elif index == 0:
            result.append(address)
        else:
            result.append(aligned + index * step)
    return result


def active_lanes(address, size):
    """Strobe mask of the byte lanes a beat of this address and size may write."""
    end = (address & ~((1 << size) - 1)) + (1 << size)
    return sum(1 << lane for lane in {byte % LANES for byte in range(address, end)})


def strobe_error(write, beat, address, strobe):
    outside = strobe & ~active_lanes(address, write.size)
    if outside:
        return (f"W beat {beat} of the write at {write.address:x} (size {1 << write.size}) strobes lanes "
                f"{outside:#x} outside its active lanes")
    return None


class HostMemory:
    """Subordinate on m_axi: sparse memory, backpressure, B delay and reordering across IDs."""

    def __init__(self, dut, seed=2, prefix="m_axi"):
        self.dut = dut
        self.prefix = prefix
        self.rng = random.Random(seed)
        self.pages = {}
        self.ready_probability = {"aw": 1.0, "w": 1.0, "ar": 1.0}
        self.held = set()                 # aw, w, ar, b, r
        self.b_delay = 0
        self.r_latency = 8
        self.reorder = False
        self.read_errors = set()          # 64-byte lines whose R beats carry SLVERR
        self.cycle = 0
        self.aw_queue = deque()
        self.w_beats = deque()
        self.open_writes = deque()
        self.pending_commit = []
        self.b_queue = []
        self.reads = deque()
        self.writes = []
        self.read_log = []
        self.errors = []
        self.on_aw = None
        self.on_commit = None
        self.on_b = None
        self.on_ar = None
        self.ready = {"aw": 0, "w": 0, "ar": 0}
        self.b_valid = False
        self.r_valid = False
        self.outstanding_b = 0
        for name in ("awready", "wready", "arready", "bvalid", "rvalid"):
            self._signal(name).value = 0

    def _signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    # MEMORY
    def write_byte(self, address, value):
        page = self.pages.setdefault(address // PAGE, bytearray(PAGE))
        page[address % PAGE] = value

    def read_byte(self, address):
        page = self.pages.get(address // PAGE)
        return page[address % PAGE] if page else 0

    def load(self, address, data):
        for index, value in enumerate(data):
            self.write_byte(address + index, value)

    def dump(self, address, length):
        return bytes(self.read_byte(address + index) for index in range(length))

    # CLOCK
    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self._sample()
            self._advance()
            self._drive()

    def _sample(self):
        sig = self._signal
        if self.ready["aw"] and signal_bit(sig("awvalid")):
            write = HostWrite(_int(sig("awid")), _int(sig("awaddr")), _int(sig("awlen")) + 1,
                              _int(sig("awsize")), _int(sig("awburst")), self.cycle)
            self.aw_queue.append(write)
            self.open_writes.append(write)
            self.writes.append(write)
            if self.on_aw:
                self.on_aw(self.cycle, write)
        if self.ready["w"] and signal_bit(sig("wvalid")):
            self.w_beats.append((_int(sig("wdata")), _int(sig("wstrb")), signal_bit(sig("wlast"))))
        if self.b_valid and signal_bit(sig("bready")):
            write = self.b_queue.pop(0)
            write.b_cycle = self.cycle
            self.outstanding_b -= 1
            if self.on_b:
                self.on_b(self.cycle, write)
        if self.ready["ar"] and signal_bit(sig("arvalid")):
            read = HostRead(_int(sig("arid")), _int(sig("araddr")), _int(sig("arlen")) + 1,
                            _int(sig("arsize")), _int(sig("arburst")), self.cycle)
            read.due = self.cycle + self.r_latency
            self.reads.append(read)
            self.read_log.append(read)
            if self.on_ar:
                self.on_ar(self.cycle, read)
        if self.r_valid and signal_bit(sig("rready")):
            read = self.reads[0]
            if read.first_r_cycle is None:
                read.first_r_cycle = self.cycle
            read.sent += 1
            if read.sent == read.beats:
                self.reads.popleft()

    def _advance(self):
        # W beats follow AW order
        while self.w_beats and self.open_writes:
            write = self.open_writes[0]
            data, strobe, last = self.w_beats.popleft()
            addresses = beat_addresses(write.address, write.beats, write.size, write.burst)
            base = addresses[write.received] & ~(LANES - 1)
            error = strobe_error(write, write.received, addresses[write.received], strobe)
            if error and len(self.errors) < 20:
                self.errors.append(f"{self.prefix} {error}")
            for lane in range(LANES):
                if strobe >> lane & 1:
                    write.data[base + lane] = (data >> (8 * lane)) & 0xFF
            write.received += 1
            if last != (write.received == write.beats):
                self.errors.append(f"WLAST wrong on beat {write.received} of {write.beats} at {write.address:x}")
            if write.received == write.beats:
                write.done_cycle = self.cycle
                self.open_writes.popleft()
                self.pending_commit.append(write)

        # commit, in order or reordered across IDs
        while self.pending_commit:
            if self.reorder:
                heads = {}
                for write in self.pending_commit:
                    heads.setdefault(write.axi_id, write)
                if self.rng.random() < 0.5:
                    break
                write = self.rng.choice(list(heads.values()))
            else:
                write = self.pending_commit[0]
            self.pending_commit.remove(write)
            for address, value in write.data.items():
                self.write_byte(address, value)
            write.commit_cycle = self.cycle
            if self.on_commit:
                self.on_commit(self.cycle, write)
            self.b_queue.append(write)
            write.b_due = self.cycle + self.b_delay
            self.outstanding_b += 1

    def _drive(self):
        sig = self._signal
        for name in ("aw", "w", "ar"):
            ready = name not in self.held and self.rng.random() < self.ready_probability[name]
            self.ready[name] = int(ready)
            sig(f"{name}ready").value = self.ready[name]

        self.b_valid = bool(self.b_queue) and "b" not in self.held and self.b_queue[0].b_due <= self.cycle
        sig("bvalid").value = int(self.b_valid)
        if self.b_valid:
            sig("bid").value = self.b_queue[0].axi_id
            sig("bresp").value = 0

        self.r_valid = bool(self.reads) and "r" not in self.held and self.reads[0].due <= self.cycle
        sig("rvalid").value = int(self.r_valid)
        if self.r_valid:
            read = self.reads[0]
            address = beat_addresses(read.address, read.beats, read.size, read.burst)[read.sent]
            base = address & ~(LANES - 1)
            value = int.from_bytes(self.dump(base, LANES), "little")
            sig("rid").value = read.axi_id
            sig("rdata").value = value
            sig("rresp").value = 2 if base // LANES in self.read_errors else 0
            sig("rlast").value = int(read.sent + 1 == read.beats)

    def reset(self):
        """Drop every transaction in flight, as the root port does in reset."""
        self.aw_queue.clear()
        self.w_beats.clear()
        self.open_writes.clear()
        self.pending_commit.clear()
        self.b_queue.clear()
        self.reads.clear()
        self.outstanding_b = 0

    def idle(self):
        return not (self.aw_queue and self.open_writes) and not self.pending_commit and not self.b_queue \
            and not self.reads


class SubordinateMonitor:
    """Watches s_axi handshakes for the response scoreboard and latency figures."""

    def __init__(self, dut, scoreboard, prefix="s_axi"):
        self.dut = dut
        self.scoreboard = scoreboard
        self.prefix = prefix
        self.cycle = 0
        self.ar_cycles = []
        self.ar_offers = []               # (first ARVALID cycle, handshake cycle, ID, address)
        self.ar_valid_since = None
        self.first_r_cycles = []
        self.r_beats = []
        self.b_log = []
        self.aw_log = []
        self.r_started = set()
        self.open_writes = deque()
        self.w_strobes = deque()
        self.errors = []

    def _sig(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    async def run(self):
        sig = self._sig
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if not signal_bit(self.dut.rst_n, default=1):
                self.open_writes.clear()
                self.w_strobes.clear()
                self.ar_valid_since = None
            if signal_bit(sig("awvalid")) and signal_bit(sig("awready")):
                self.scoreboard.aw(self.cycle, _int(sig("awid")), _int(sig("awaddr")), _int(sig("awlen")) + 1)
                self.aw_log.append((self.cycle, _int(sig("awid")), _int(sig("awaddr"))))
                self.open_writes.append(HostWrite(_int(sig("awid")), _int(sig("awaddr")), _int(sig("awlen")) + 1,
                                                  _int(sig("awsize")), _int(sig("awburst")), self.cycle))
            if signal_bit(sig("wvalid")) and signal_bit(sig("wready")):
                self.w_strobes.append(_int(sig("wstrb")))
            self._check_strobes()
            if signal_bit(sig("arvalid")) and self.ar_valid_since is None:
                self.ar_valid_since = self.cycle
            if signal_bit(sig("arvalid")) and signal_bit(sig("arready")):
                self.scoreboard.ar(self.cycle, _int(sig("arid")), _int(sig("araddr")), _int(sig("arlen")) + 1)
                self.ar_cycles.append((self.cycle, _int(sig("arid")), _int(sig("araddr"))))
                self.ar_offers.append((self.ar_valid_since, self.cycle, _int(sig("arid")), _int(sig("araddr"))))
                self.ar_valid_since = None
            elif not signal_bit(sig("arvalid")):
                self.ar_valid_since = None
            if signal_bit(sig("bvalid")) and signal_bit(sig("bready")):
                self.scoreboard.b(self.cycle, _int(sig("bid")), _int(sig("bresp")))
                self.b_log.append((self.cycle, _int(sig("bid")), _int(sig("bresp"))))
            if signal_bit(sig("rvalid")) and signal_bit(sig("rready")):
                axi_id = _int(sig("rid"))
                data = _int(sig("rdata"))
                last = signal_bit(sig("rlast"))
                if axi_id not in self.r_started:
                    self.first_r_cycles.append((self.cycle, axi_id))
                    self.r_started.add(axi_id)
                if last:
                    self.r_started.discard(axi_id)
                self.r_beats.append((self.cycle, axi_id, _int(sig("rresp")), data, last))
                self.scoreboard.r(self.cycle, axi_id, _int(sig("rresp")), data, last)

    def _check_strobes(self):
        # W may run ahead of its AW, so beats wait here for the AW they belong to
        while self.open_writes and self.w_strobes:
            write = self.open_writes[0]
            address = beat_addresses(write.address, write.beats, write.size, write.burst)[write.received]
            error = strobe_error(write, write.received, address, self.w_strobes.popleft())
            if error and len(self.errors) < 20:
                self.errors.append(f"{self.prefix} {error} at cycle {self.cycle}")
            write.received += 1
            if write.received == write.beats:
                self.open_writes.popleft()


class ApbMaster:
    """APB4 requester on the apb_* pins."""

    def __init__(self, dut, timeout=200):
        self.dut = dut
        self.timeout = timeout
        for name, value in (("psel", 0), ("penable", 0), ("pwrite", 0), ("paddr", 0), ("pwdata", 0),
                            ("pstrb", 0), ("pprot", 0)):
            getattr(dut, f"apb_{name}").value = value

    async def _transfer(self, address, write, data=0, strobe=0xF, immediate=False):
        dut = self.dut
        if not immediate:
            await RisingEdge(dut.clk)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = data if write else 0
        dut.apb_pstrb.value = strobe if write else 0
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        for _ in range(self.timeout):
            await RisingEdge(dut.clk)
            if signal_bit(dut.apb_pready):
                rdata = _int(dut.apb_prdata)
                error = signal_bit(dut.apb_pslverr)
                dut.apb_psel.value = 0
                dut.apb_penable.value = 0
                return rdata, error
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        raise TimeoutError(f"APB {'write' if write else 'read'} at {address:#x}: no PREADY in {self.timeout} cycles")

    async def read(self, address, immediate=False):
        data, error = await self._transfer(address, False, immediate=immediate)
        if error:
            raise IOError(f"APB read at {address:#x}: PSLVERR")
        return data

    async def write(self, address, data, strobe=0xF):
        _, error = await self._transfer(address, True, data, strobe)
        if error:
            raise IOError(f"APB write at {address:#x}: PSLVERR")
