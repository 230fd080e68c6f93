import bisect
from collections import defaultdict
from dataclasses import dataclass, field

from env.tlp import decode
from model.rules import (check_memory_read, check_memory_write, read_bytes_wanted,
                         split_inbound_read, write_bytes)

OKAY, SLVERR, DECERR = 0, 2, 3
WIN_MEM, WIN_IO, WIN_CFG = 0, 1, 2
BURST_FIXED, BURST_INCR, BURST_WRAP = 0, 1, 2
ALL_ONES = 0xFF
LANES = 64

# COMPLETION TIMEOUT SETTINGS
TIMEOUT_FLOOR = 1024
TIMEOUT_CEILING = 0x7FFFFFFF        # larger CPL_TIMEOUT writes store this
TIMEOUT_DISABLED = TIMEOUT_CEILING
TIMEOUT_DISABLE_BIT = 0x10           # Device Control 2 Completion Timeout Disable
TIMEOUT_RANGES = {0x0: 5_330_000, 0x1: 39_975, 0x2: 2_665_000, 0x5: 15_990_000, 0x6: 53_300_000,
                  0x9: 266_500_000, 0xA: 1_066_000_000}
TIMEOUT_OTHER_RANGE = 5_330_000

CRS_VENDOR_ID = 0x0001               # Vendor ID returned under CRS Software Visibility


@dataclass
class Window:
    kind: int
    base: int
    limit: int          # last byte, inclusive
    target: int = 0
    enable: bool = True


@dataclass
class Target:
    kind: str           # mem, io, local, type0, type1, none, decerr
    address: int = 0
    bus: int = 0
    device: int = 0
    function: int = 0
    register: int = 0

    @property
    def target_id(self):
        return (self.bus << 8) | (self.device << 3) | self.function


@dataclass
class Bridge:
    primary_bus: int = 0
    secondary_bus: int = 1
    subordinate_bus: int = 1
    own_device: int = 0
    mps_code: int = 0
    requester_id: int = 0x0000
    msi_base: int = 0
    msi_limit: int = 0
    strict_posted: bool = False
    bus_master: bool = True
    memory_windows: list = field(default_factory=list)    # (base, limit) of the bridge windows


def burst_addresses(address, size, beats, burst):
    """Address of every beat of an AXI burst."""
    step = 1 << size
    if burst == BURST_FIXED:
        return [address] * beats
    if burst == BURST_WRAP:
        container = step * beats
        base = address & ~(container - 1)
        return [base + (address - base + index * step) % container for index in range(beats)]
    aligned = address & ~(step - 1)
    return [address] + [aligned + index * step for index in range(1, beats)]


def burst_legal(address, size, beats, burst):
    """True for a burst inside the AXI4 limits that the outbound port accepts."""
    if 1 << size > LANES:
        return False
    if burst == BURST_FIXED:
        return beats <= 16
    if burst == BURST_WRAP:
        return beats in (2, 4, 8, 16) and address % (1 << size) == 0
    if burst != BURST_INCR:
        return False
    last = (address & ~((1 << size) - 1)) + (beats << size) - 1
    return address >> 12 == last >> 12


def beat_bytes(address, size):
    """Byte addresses that one beat of this address and size carries."""
    return range(address, (address & ~((1 << size) - 1)) + (1 << size))


def burst_lanes(address, size, beats, burst):
    """(first lane, byte offset, byte count) of every beat, the bytes taken in beat order."""
    lanes = []
    offset = 0
    for beat in burst_addresses(address, size, beats, burst):
        count = len(beat_bytes(beat, size))
        lanes.append((beat % LANES, offset, count))
        offset += count
    return lanes


def stored_timeout(value):
    """CPL_TIMEOUT as it reads back after a write of value."""
    value &= 0xFFFFFFFF
    if 0 < value < TIMEOUT_FLOOR:
        return TIMEOUT_FLOOR
    return min(value, TIMEOUT_CEILING)


def completion_timeout(register, control2):
    """Completion timeout in cycles from CPL_TIMEOUT and Device Control 2."""
    if register:
        return stored_timeout(register)
    if control2 & TIMEOUT_DISABLE_BIT:
        return TIMEOUT_DISABLED
    return TIMEOUT_RANGES.get(control2 & 0xF, TIMEOUT_OTHER_RANGE)


def crs_vendor_id_read(register, enables, visible):
    """True for a read that CRS Software Visibility completes at once, one that covers both Vendor ID bytes."""
    return visible and register & ~3 == 0 and enables & 0x3 == 0x3


def crs_read_value(register, enables, visible):
    """DW returned for a configuration read that the device answers with CRS every time."""
    if crs_vendor_id_read(register, enables, visible):
        return 0xFFFF0000 | CRS_VENDOR_ID
    return 0xFFFFFFFF


def contained_write_answers(presented, drain):
    """B responses allowed for a write whose B was first presented at presented.

    A B presented before the drain took effect (at cycle drain) is a response
    already given and keeps the value it was presented with. Every other
    write outstanding at the trigger is answered SLVERR.
    """
    if presented is not None and presented < drain:
        return {OKAY, SLVERR}
    return {SLVERR}


class OutboundModel:
    """What a CPU access on the subordinate AXI port turns into."""

    def __init__(self, bridge=None, windows=()):
        self.bridge = bridge or Bridge()
        self.windows = list(windows)

    def decode(self, address):
        for window in self.windows:
            if window.enable and window.base <= address <= window.limit:
                offset = address - window.base
                if window.kind == WIN_MEM:
                    return Target("mem", window.target + offset)
                if window.kind == WIN_IO:
                    return Target("io", window.target + offset)
                return self.ecam(offset)
        return Target("decerr")

    def ecam(self, offset):
        bus = (offset >> 20) & 0xFF
        device = (offset >> 15) & 0x1F
        function = (offset >> 12) & 0x7
        register = offset & 0xFFF
        bridge = self.bridge
        if bus == bridge.primary_bus:
            kind = "local" if device == bridge.own_device else "none"
        elif bus == bridge.secondary_bus:
            kind = "type0" if device == 0 else "none"
        elif bridge.secondary_bus < bus <= bridge.subordinate_bus:
            kind = "type1"
        else:
            kind = "none"
        return Target(kind, offset, bus, device, function, register)

    def write_response(self, address):
        return DECERR if self.decode(address).kind == "decerr" else OKAY

    def refused_response(self, address, size, beats, burst):
        """DECERR for a miss, SLVERR for a burst outside the AXI4 limits, None otherwise."""
        if self.decode(address).kind == "decerr":
            return DECERR
        if not burst_legal(address, size, beats, burst):
            return SLVERR
        return None

    def expected_write_bytes(self, address, data, strobes):
        """PCIe byte address to value for a memory-window write."""
        result = {}
        for index, value in enumerate(data):
            if strobes[index]:
                target = self.decode(address + index)
                if target.kind == "mem":
                    result[target.address] = value
        return result

    def expected_burst_bytes(self, address, size, beats, burst, words, strobes):
        """PCIe byte address to value for a memory-window write burst, beat by beat.

        words and strobes hold WDATA and WSTRB of each beat. A strobe outside
        the beat's own bytes is ignored here and caught by the port monitor.
        """
        result = {}
        for beat, word, strobe in zip(burst_addresses(address, size, beats, burst), words, strobes):
            for byte in beat_bytes(beat, size):
                lane = byte % LANES
                if strobe >> lane & 1:
                    target = self.decode(byte)
                    if target.kind == "mem":
                        result[target.address] = (word >> (8 * lane)) & 0xFF
        return result

    def burst_read_addresses(self, address, size, beats, burst):
        """PCIe byte addresses of a memory-window read burst, in beat order."""
        return [self.decode(byte).address for beat in burst_addresses(address, size, beats, burst)
                for byte in beat_bytes(beat, size)]

    def check_write_tlps(self, tlps, expected):
        """Memory writes seen at the device for one AXI write, against expected bytes."""
        errors = []
        seen = {}
        for tlp in tlps:
            header = decode(tlp)
            if not (header.is_mem and header.has_data):
                errors.append(f"unexpected TLP type {header.fmt_type:02x} for a memory write")
                continue
            if header.requester_id != self.bridge.requester_id:
                errors.append(f"requester ID {header.requester_id:04x}, expected {self.bridge.requester_id:04x}")
            errors += check_memory_write(tlp, self.bridge.mps_code)
            for address, value in write_bytes(tlp).items():
                if address in seen:
                    errors.append(f"byte {address:x} written twice")
                seen[address] = value
        if seen != expected:
            missing = sorted(set(expected) - set(seen))[:4]
            extra = sorted(set(seen) - set(expected))[:4]
            wrong = [a for a in expected if a in seen and seen[a] != expected[a]][:4]
            errors.append(f"write bytes differ: missing {[hex(a) for a in missing]} "
                          f"extra {[hex(a) for a in extra]} wrong {[hex(a) for a in wrong]}")
        return errors

    def check_read_tlps(self, tlps, address, size):
        """Memory reads at the device for one AXI read of size bytes at address."""
        errors = []
        covered = set()
        target = self.decode(address)
        for tlp in tlps:
            header = decode(tlp)
            if not header.is_mem or header.has_data:
                errors.append(f"unexpected TLP type {header.fmt_type:02x} for a memory read")
                continue
            errors += check_memory_read(tlp)
            wanted = read_bytes_wanted(header)
            if covered.intersection(wanted):
                errors.append(f"bytes read twice at {header.address:x}")
            covered.update(wanted)
        needed = set(range(target.address, target.address + size))
        if not needed.issubset(covered):
            errors.append(f"{len(needed - covered)} requested bytes never read")
        return errors


@dataclass
class InboundModel:
    """What a device request from the link turns into on the manager AXI port."""

    bridge: Bridge = field(default_factory=Bridge)

    def is_msi(self, tlp):
        header = decode(tlp)
        return (header.is_mem and header.has_data
                and self.bridge.msi_base <= header.address <= self.bridge.msi_limit
                and self.bridge.msi_limit > self.bridge.msi_base)

    def host_write(self, tlp):
        return write_bytes(tlp)

    def host_write_burst(self, tlp):
        """AWADDR, beat count and strobed bytes of the one AXI write of a posted MWr.

        The burst starts at the 64-byte line of the first payload DW and has a
        beat for every line the payload touches.
        """
        header = decode(tlp)
        first = header.address & ~(LANES - 1)
        end = header.address + 4 * (header.length or 1024)
        return first, (end - first + LANES - 1) // LANES, write_bytes(tlp)

    def in_bridge_window(self, address):
        return any(base <= address <= limit for base, limit in self.bridge.memory_windows)

    def classify(self, tlp):
        """What the root port does with a request from below, and the error kind it reports.

        Actions: write, msi, intx, drop (posted entry without a write), complete (AXI read),
        ur (UR completion). Error kinds are the names of the error table.
        """
        header = decode(tlp)
        if header.is_msg:
            if header.msg_code in range(0x20, 0x28):
                return "intx", None
            return "drop", "UNSUPPORTED"
        if header.is_mem and header.has_data:
            if not self.bridge.bus_master or self.in_bridge_window(header.address):
                return "drop", "UNSUPPORTED"
            if header.ep:
                return "drop", "POISONED"
            return ("msi" if self.is_msi(tlp) else "write"), None
        if header.is_mem:
            if not self.bridge.bus_master or self.in_bridge_window(header.address):
                return "ur", "UNSUPPORTED"
            return "complete", None
        return "ur", "UNSUPPORTED"

    def host_read_pieces(self, tlp):
        header = decode(tlp)
        wanted = read_bytes_wanted(header) or [header.address]
        start = header.address
        end = header.address + 4 * (header.length or 1024)
        assert wanted[0] >= start and wanted[-1] < end
        return split_inbound_read(start, end - start)


class MemoryImage:
    """Expected memory contents, plus every value each byte has been sent.

    After a loss of state (reset, link down) the exact contents are no longer
    known, so forget() turns every byte written so far into a byte that may hold
    any value it was ever sent, or its initial value.
    """

    def __init__(self, initial=0):
        self.initial = initial
        self.exact = {}
        self.history = defaultdict(set)

    def write(self, data):
        for address, value in data.items():
            self.exact[address] = value
            self.history[address].add(value)

    def get(self, address):
        return self.exact.get(address, self.initial)

    def read(self, address, length):
        return bytes(self.get(address + index) for index in range(length))

    def forget(self):
        self.exact.clear()

    def check(self, read_byte, name, limit=8):
        """Errors for bytes that differ from the image; read_byte(address) gives the real byte."""
        errors = []
        for address in sorted(self.history):
            value = read_byte(address)
            if address in self.exact:
                if value != self.exact[address]:
                    errors.append(f"{name} byte {address:x} is {value:02x}, expected {self.exact[address]:02x}")
            elif value != self.initial and value not in self.history[address]:
                errors.append(f"{name} byte {address:x} is {value:02x}, never written there")
            if len(errors) >= limit:
                break
        return errors


CORRECTABLE_KINDS = ("BAD_TLP", "BAD_DLLP", "REPLAY_TIMEOUT", "REPLAY_ROLLOVER", "RECEIVER", "CORRECTED_INT")


class ErrorExpectation:
    """Error kinds a test provoked (must be reported) and may have provoked (may be reported)."""

    def __init__(self):
        self.must = set()
        self.may = set()

    def expect(self, kind):
        self.must.add(kind)

    def allow(self, *kinds):
        self.may.update(kinds)

    def check_status(self, status, bit_of):
        """ERR_STATUS against the expectation; bit_of maps a kind name to its bit."""
        errors = []
        for kind in sorted(self.must):
            if not status >> bit_of[kind] & 1:
                errors.append(f"{kind} provoked but not in ERR_STATUS {status:#x}")
        for kind, bit in sorted(bit_of.items()):
            if status >> bit & 1 and kind not in self.must | self.may:
                errors.append(f"{kind} in ERR_STATUS {status:#x} but never provoked")
        return errors

    def uncorrectable(self, status, bit_of, fatal_mask):
        """Reported uncorrectable kinds split into fatal and non-fatal by ERR_SEVERITY."""
        fatal, nonfatal = set(), set()
        for kind, bit in bit_of.items():
            if kind in CORRECTABLE_KINDS or not status >> bit & 1:
                continue
            (fatal if fatal_mask >> bit & 1 else nonfatal).add(kind)
        return fatal, nonfatal


def all_ones(size):
    return bytes([ALL_ONES]) * size


def beat_lanes(address, size, length, lanes=64):
    """(first lane, byte offset, byte count) of every beat of an INCR read."""
    step = 1 << size
    beats = []
    offset = 0
    while offset < length:
        count = min(step - (address + offset) % step, length - offset)
        beats.append(((address + offset) % lanes, offset, count))
        offset += count
    return beats


def beat_request_ceiling(strobe, address, size):
    """Most MWrs that one W beat can need, one for every DW with an enabled byte."""
    dws = {byte // 4 for byte in beat_bytes(address, size) if strobe >> (byte % LANES) & 1}
    return len(dws)


def write_pause(quiet, held):
    """Cycles that a write's answer bound adds to the timeout plus 64.

    quiet counts the cycles without WVALID and held those in which a W beat
    was offered and not taken, both after the AW handshake and before the
    write's last W handshake. A beat refused while the device withholds
    posted credits is not a pause, so held must leave such cycles out.
    """
    return quiet + held


@dataclass
class WriteTrace:
    accept: int              # AW handshake
    beats: int


@dataclass
class WriteBound:
    trace: WriteTrace
    last_w: int              # None while a beat is owed
    quiet: int
    held: int
    paused: int
    latest: int              # last cycle for the B


def cycles_between(cycles, first, last):
    """Entries of a sorted cycle list after first and before last (None for no end)."""
    stop = len(cycles) if last is None else bisect.bisect_left(cycles, last)
    return max(0, stop - bisect.bisect_right(cycles, first))


class WriteAnswerModel:
    """Latest B of every write from its AW handshake and the W channel."""

    MARGIN = 64

    def __init__(self, timeout):
        self.timeout = timeout

    def bounds(self, traces, taken, idle, held):
        """Bound of every write, traces in AW order.

        taken holds the cycle of every W handshake, idle every cycle with
        WVALID low and held every cycle with a W beat offered and not taken,
        all in order from before the first AW. W beats follow AW order.
        """
        results = []
        beats = 0
        for trace in traces:
            beats += trace.beats
            last_w = taken[beats - 1] if beats <= len(taken) else None
            quiet = cycles_between(idle, trace.accept, last_w)
            refused = cycles_between(held, trace.accept, last_w)
            paused = write_pause(quiet, refused)
            results.append(WriteBound(trace, last_w, quiet, refused, paused,
                                      trace.accept + self.timeout + self.MARGIN + paused))
        return results


class ReadAnswerModel:
    """Response of a CPU read from its completions, the completion timeout and containment.

    The specification bounds the answer, not the deadline. A read is taken to
    expire no earlier than PIPELINE cycles and its beats ahead of the timeout,
    and no later than its last beat can still meet the bound, so a read whose
    last completion arrives between the two may get either answer.
    """

    MARGIN = 64            # answer bound past the timeout
    PIPELINE = 64          # widest answer pipeline a deadline may allow for
    RECEIVE = 12           # last completion beat to RVALID

    def __init__(self, timeout):
        self.timeout = timeout

    def bound(self, accept):
        return accept + self.timeout + self.MARGIN

    def bounds(self, reads):
        """Latest last R beat of each read, in AR order.

        reads holds (AXI ID, AR handshake) pairs, or triples that add the
        timeout in force at the handshake. A read may also take as long as an
        older read of its own ID.
        """
        latest = {}
        result = []
        for axi_id, accept, *timeout in reads:
            own = accept + (timeout[0] if timeout else self.timeout) + self.MARGIN
            bound = max(own, latest.get(axi_id, 0))
            latest[axi_id] = bound
            result.append(bound)
        return result

    def earliest_expiry(self, accept, beats):
        return accept + self.timeout - self.PIPELINE - beats

    def data_by(self, accept, beats):
        """Last cycle at which the end of its last completion still earns the read its data."""
        return self.earliest_expiry(accept, beats) - self.RECEIVE

    def slverr_from(self, accept, beats):
        """First cycle at which the end of its last completion is too late for its data to meet the bound."""
        return self.bound(accept) - beats + 1

    def answers(self, accept, beats, completed=None, contained=None):
        """Responses allowed for a read whose last completion ended on link_rx at completed
        (None when it never did), with the disable request raised at contained."""
        if completed is None or completed >= self.slverr_from(accept, beats):
            return {SLVERR}
        if contained is not None:
            return {SLVERR} if completed >= contained else {OKAY, SLVERR}
        if completed <= self.data_by(accept, beats):
            return {OKAY}
        return {OKAY, SLVERR}

    def beat_errors(self, responses, data, address, size, expected, allowed, mixed=False, lanes=None):
        """R beats against the device bytes: OKAY beats carry them, SLVERR beats all-ones.

        Only a drain may end a burst begun with OKAY beats in SLVERR (mixed).
        lanes gives the beats of a burst other than INCR (burst_lanes).
        """
        errors = []
        if lanes is None:
            lanes = beat_lanes(address, size, len(expected))
        if len(responses) != len(lanes):
            errors.append(f"{len(responses)} R beats, expected {len(lanes)}")
        failed = None
        for index, (resp, word, (lane, offset, count)) in enumerate(zip(responses, data, lanes)):
            got = bytes((word >> (8 * (lane + k))) & 0xFF for k in range(count))
            if resp not in allowed:
                errors.append(f"beat {index} resp {resp}, allowed {sorted(allowed)}")
            if resp == OKAY:
                if got != expected[offset:offset + count]:
                    errors.append(f"beat {index} OKAY with bytes other than the device's")
                if failed is not None:
                    errors.append(f"beat {index} OKAY after SLVERR beat {failed}")
            elif resp == SLVERR:
                if got != bytes([ALL_ONES]) * count:
                    errors.append(f"beat {index} SLVERR without all-ones data")
                if failed is None:
                    failed = index
                    if index and not mixed:
                        errors.append(f"burst turns SLVERR at beat {index} outside a drain")
        return errors[:8]
