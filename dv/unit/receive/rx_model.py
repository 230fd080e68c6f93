"""TLP builder, receive stream packer and reference model of the receive transaction layer rules."""

from dataclasses import dataclass, field

from env.crc import lcrc_bytes

DWS = 16
GOOD, BAD, DUPLICATE, NULLIFIED = 0, 1, 2, 3

# FMT AND TYPE
MRD32, MRD64, MWR32, MWR64 = 0x00, 0x20, 0x40, 0x60
IORD, IOWR, CFGRD0, CFGWR0 = 0x02, 0x42, 0x04, 0x44
CPL, CPLD, CPLLK = 0x0A, 0x4A, 0x0B
MSG_LOCAL, MSG_ROOT = 0x34, 0x30
MRDLK32 = 0x01
FETCHADD32, SWAP32, CAS32 = 0x4C, 0x4D, 0x4E
ATOMICS = (0x4C, 0x4D, 0x4E, 0x6C, 0x6D, 0x6E)
UNKNOWN_TYPE = 0x1B

# ERROR KINDS, as in lrc_pkg
ERR_POISONED, ERR_UNEXPECTED_CPL, ERR_RX_OVERFLOW = 8, 12, 13
ERR_MALFORMED, ERR_ECRC, ERR_UNSUPPORTED = 14, 15, 16

ERR_MESSAGE_SEVERITY = {0x30: 0, 0x31: 1, 0x33: 2}


@dataclass(frozen=True)
class Config:
    """The receive sizes of an lrc_pkg configuration."""
    posted_ring_bytes: int
    cpl_ring_bytes: int
    p_hdr_depth: int
    np_hdr_depth: int


DEFAULT_CONFIG = Config(posted_ring_bytes=32768, cpl_ring_bytes=32768, p_hdr_depth=128, np_hdr_depth=128)
REDUCED_CONFIG = Config(posted_ring_bytes=1024, cpl_ring_bytes=8192, p_hdr_depth=8, np_hdr_depth=8)


def advertised_credits(config):
    """Receive credits (P hdr, P data, NP hdr, NP data) that the buffers of a configuration hold.

    Every posted header takes a posted queue entry and every non-posted header an
    NP or UR/CA queue entry. A data credit is 16 bytes of the posted ring, and the
    ring's last 64-byte line is held back. NP data is never stored, so its 16
    credits hold in every configuration. The unscaled fields cap headers at 127
    and data at 2047.
    """
    return (min(127, config.p_hdr_depth), min(2047, config.posted_ring_bytes // 16 - 4),
            min(127, config.np_hdr_depth), 16)


P_HDR, P_DATA, NP_HDR, NP_DATA = advertised_credits(DEFAULT_CONFIG)


@dataclass
class Tlp:
    fmt_type: int
    length: int = 1             # DW, as in the header (0 means 1024)
    address: int = 0
    requester_id: int = 0x0100
    completer_id: int = 0
    tag: int = 0
    first_be: int = 0xF
    last_be: int = 0
    tc: int = 0
    ep: int = 0
    td: int = 0
    ido: int = 0
    ro: int = 0
    th: int = 0                 # memory reads: ST[7:0] sits in the byte-enable field
    msg_code: int = 0
    status: int = 0
    byte_count: int = 4
    lower_address: int = 0
    payload: list = field(default_factory=list)   # DWs as carried in the stream
    digest_bad: bool = False
    extra_dws: int = 0                             # malformed: payload longer than length

    @property
    def four_dw(self):
        return bool(self.fmt_type & 0x20)

    @property
    def has_data(self):
        return bool(self.fmt_type & 0x40)

    @property
    def length_dw(self):
        return 1024 if self.length == 0 else self.length

    @property
    def enables(self):
        """First and Last DW BE as they apply: a memory read with TH set implies them."""
        if self.th and self.fmt_type in (MRD32, MRD64):
            return 0xF, (0 if self.length_dw == 1 else 0xF)
        return self.first_be, self.last_be

    def header_dws_be(self):
        tag = self.tag
        dw0 = ((self.fmt_type << 24) | (((tag >> 9) & 1) << 23) | (self.tc << 20)
               | (((tag >> 8) & 1) << 19) | (self.ido << 18) | (self.th << 16) | (self.td << 15)
               | (self.ep << 14)
               | (self.ro << 13) | (self.length & 0x3FF))
        if self.fmt_type in (CPL, CPLD):
            dw1 = (self.completer_id << 16) | (self.status << 13) | (self.byte_count & 0xFFF)
            dw2 = (self.requester_id << 16) | ((tag & 0xFF) << 8) | (self.lower_address & 0x7F)
            return [dw0, dw1, dw2]
        if (self.fmt_type & 0x18) == 0x10:
            dw1 = (self.requester_id << 16) | ((tag & 0xFF) << 8) | self.msg_code
            return [dw0, dw1, 0, 0]
        dw1 = (self.requester_id << 16) | ((tag & 0xFF) << 8) | (self.last_be << 4) | self.first_be
        if self.four_dw:
            return [dw0, dw1, (self.address >> 32) & 0xFFFFFFFF, self.address & 0xFFFFFFFC]
        return [dw0, dw1, self.address & 0xFFFFFFFC]

    def header_bytes(self):
        return b"".join(dw.to_bytes(4, "big") for dw in self.header_dws_be())

    def tlp_dws(self):
        """Header, payload and digest DWs in stream form (byte 0 at bits 7:0)."""
        raw = self.header_bytes() + b"".join(dw.to_bytes(4, "little") for dw in self.payload)
        if self.td:
            variant = bytearray(raw)
            variant[0] |= 0x01
            variant[2] |= 0x40
            digest = bytearray(lcrc_bytes(bytes(variant)))
            if self.digest_bad:
                digest[1] ^= 0x10
            raw += bytes(digest)
        return [int.from_bytes(raw[i:i + 4], "little") for i in range(0, len(raw), 4)]

    def header_wire(self):
        """The header as lrc_pkg logs it: DW n at bits 32n+31:32n, wire byte order."""
        value = 0
        raw = self.header_bytes()
        for index in range(len(raw) // 4):
            value |= int.from_bytes(raw[4 * index:4 * index + 4], "little") << (32 * index)
        return value


@dataclass
class Packet:
    tlp: Tlp
    verdict: int = GOOD
    gap: int = 0                # idle DWs before the framing DW
    drop_payload_dws: int = 0   # malformed: fewer DWs than the header says
    align: int = None           # start at this DW of a fresh beat


@dataclass
class Beat:
    valid: int = 1
    data: list = field(default_factory=lambda: [0] * DWS)
    tlp_dw: int = 0
    start: list = field(default_factory=list)      # framing DW positions
    stop: list = field(default_factory=list)       # LCRC DW positions
    verdict: list = field(default_factory=list)
    packets: list = field(default_factory=list)   # packets that start here


def packet_dws(packet):
    dws = packet.tlp.tlp_dws()
    if packet.drop_payload_dws:
        dws = dws[:len(dws) - packet.drop_payload_dws]
    dws = dws + [0x5A5A0000 + n for n in range(packet.tlp.extra_dws)]
    return [0xF0000000 | len(dws)] + dws + [0xC0C0C0C0]


def pack(packets, rng=None, idle_beat_p=0.0):
    """Place packets in beats: at most two starts and two stops a beat."""
    beats = []
    beat = Beat()
    position = 0

    def next_beat(carry=0):
        nonlocal beat, position
        beats.append(beat)
        beat = Beat()
        position = carry
        if rng is not None and rng.random() < idle_beat_p:
            beats.append(Beat(valid=0))

    for packet in packets:
        dws = packet_dws(packet)
        if packet.align is not None:
            next_beat(packet.align)
        position += packet.gap
        while True:
            if position >= DWS:
                next_beat(position - DWS)
                continue
            end = position + len(dws) - 1
            if len(beat.start) == 2 or (end < DWS and len(beat.stop) == 2):
                next_beat()
                continue
            break
        for index, dw in enumerate(dws):
            if position >= DWS:
                next_beat()
            beat.data[position] = dw
            if index == 0:
                beat.start.append(position)
                beat.packets.append(packet)
            elif index == len(dws) - 1:
                beat.stop.append(position)
                beat.verdict.append(packet.verdict)
            else:
                beat.tlp_dw |= 1 << position
            position += 1
    beats.append(beat)
    return beats


# REFERENCE MODEL
@dataclass
class Settings:
    max_payload: int = 1        # 256 bytes
    bus_master_enable: int = 1
    ecrc_check_enable: int = 1
    requester_id: int = 0x0000
    bridge_mem_base: int = 0xC000_0000
    bridge_mem_limit: int = 0xC0FF_FFFF
    bridge_pref_base: int = 0x40_0000_0000
    bridge_pref_limit: int = 0x40_0FFF_FFFF
    msi_base: int = 0xFEE0_0000
    msi_limit: int = 0xFEE0_0FFF


@dataclass
class Expect:
    writes: list = field(default_factory=list)     # (address, length, payload, no_write, msi)
    intx: list = field(default_factory=list)
    reads: list = field(default_factory=list)      # (address, length, tag)
    cpls: list = field(default_factory=list)       # (tag, payload, ep)
    rejects: list = field(default_factory=list)    # (tag, requester, status, count, lower, fmt)
    messages: list = field(default_factory=list)   # (severity, source)
    errors: list = field(default_factory=list)     # (kind, header wire)
    p_hdr: int = 0
    p_data: int = 0
    np_hdr: int = 0
    np_data: int = 0


def classify(tlp, settings, expected_tags, missing=0):
    """Return (action, error kind or None) for a TLP with a good LCRC."""
    fmt = tlp.fmt_type
    length = tlp.length_dw
    is_mem = (fmt & 0x9F) == 0x00
    is_write = is_mem and tlp.has_data
    is_read = is_mem and not tlp.has_data
    is_cpl = (fmt & 0x9E) == 0x0A and not tlp.four_dw
    is_msg = (fmt & 0x98) == 0x10 and tlp.four_dw
    is_io_cfg = fmt in (IORD, IOWR, CFGRD0, CFGWR0, 0x05, 0x45)
    known = is_mem or is_cpl or is_msg or is_io_cfg or fmt in (MRDLK32, 0x21) or fmt in ATOMICS
    payload = length if tlp.has_data else 0
    first_be, last_be = tlp.enables
    header_dws = 4 if tlp.four_dw else 3
    actual_dws = header_dws + len(tlp.payload) + tlp.td + tlp.extra_dws - missing
    malformed = (not known or tlp.tc != 0
                 or (tlp.has_data and not is_msg and length * 4 > (128 << settings.max_payload))
                 or ((is_mem or fmt == MRDLK32) and ((tlp.address >> 2) & 0x3FF) + length > 1024)
                 or ((is_mem or is_io_cfg or fmt == MRDLK32)
                     and ((last_be != 0) if length == 1 else (first_be == 0 or last_be == 0)))
                 or (is_io_cfg and length != 1)
                 or actual_dws != header_dws + payload + tlp.td)
    ecrc_bad = tlp.td and settings.ecrc_check_enable and tlp.digest_bad
    if malformed:
        return "drop", ERR_ECRC if ecrc_bad else ERR_MALFORMED
    peer = ((tlp.address >> 32) == 0 and settings.bridge_mem_base <= tlp.address <= settings.bridge_mem_limit) \
        or settings.bridge_pref_base <= tlp.address <= settings.bridge_pref_limit
    if is_write:
        if not settings.bus_master_enable or peer:
            return "write_drop", ERR_ECRC if ecrc_bad else ERR_UNSUPPORTED
        if tlp.ep:
            return "write_drop", ERR_ECRC if ecrc_bad else ERR_POISONED
        if ecrc_bad:
            return "write_drop", ERR_ECRC
        return "write", None
    if is_msg:
        if fmt == MSG_LOCAL and not tlp.has_data and 0x20 <= tlp.msg_code <= 0x27:
            return ("intx_drop", ERR_ECRC) if ecrc_bad else ("intx", None)
        if fmt == MSG_ROOT and not tlp.has_data and tlp.msg_code in ERR_MESSAGE_SEVERITY:
            return ("drop", ERR_ECRC) if ecrc_bad else ("message", None)
        return "drop", ERR_ECRC if ecrc_bad else ERR_UNSUPPORTED
    if is_read and settings.bus_master_enable and not peer:
        return ("reject_ca", ERR_ECRC) if ecrc_bad else ("read", None)
    if is_cpl:
        if tlp.tag not in expected_tags:
            return "drop", ERR_ECRC if ecrc_bad else ERR_UNEXPECTED_CPL
        if ecrc_bad:
            return "cpl_poisoned", ERR_ECRC
        return ("cpl_poisoned", ERR_POISONED) if tlp.ep else ("cpl", None)
    if ecrc_bad:
        return "reject_ca", ERR_ECRC
    if tlp.ep:
        return "reject_ca", ERR_POISONED
    return "reject_ur", ERR_UNSUPPORTED


def credits_needed(packet):
    """Header and data credits of a packet as (P hdr, P data, NP hdr, NP data)."""
    if packet.verdict != GOOD:
        return (0, 0, 0, 0)
    tlp = packet.tlp
    data = ((tlp.length_dw + 3) // 4) if tlp.has_data else 0
    cls = fc_class(tlp)
    if cls == "P":
        return (1, data, 0, 0)
    if cls == "NP":
        return (0, 0, 1, data)
    return (0, 0, 0, 0)


def fc_class(tlp):
    fmt = tlp.fmt_type
    if fmt in (MWR32, MWR64) or (fmt & 0xB8) == 0x30:
        return "P"
    if (fmt & 0xBE) == 0x0A:
        return "CPL"
    return "NP"


def expect_all(packets, settings, expected_tags):
    expect = Expect()
    for packet in packets:
        tlp = packet.tlp
        if packet.verdict != GOOD:
            continue
        action, error = classify(tlp, settings, expected_tags, packet.drop_payload_dws)
        credits = ((tlp.length_dw + 3) // 4) if tlp.has_data else 0
        cls = fc_class(tlp)
        if cls == "P":
            expect.p_hdr += 1
            expect.p_data += credits
        elif cls == "NP":
            expect.np_hdr += 1
            expect.np_data += credits
        if error is not None:
            expect.errors.append((error, tlp.header_wire()))
        msi = settings.msi_base <= tlp.address <= settings.msi_limit
        if action == "write":
            expect.writes.append((tlp.address, tlp.length_dw, list(tlp.payload), 0, int(msi)))
        elif action == "write_drop":
            expect.writes.append((tlp.address, tlp.length_dw, list(tlp.payload), 1, 0))
        elif action == "intx":
            expect.intx.append(tlp.msg_code)
        elif action == "read":
            expect.reads.append((tlp.address, tlp.length_dw, tlp.tag))
        elif action in ("reject_ur", "reject_ca"):
            # a locked read is answered with CplLk, every other request with Cpl
            fmt = CPLLK if tlp.fmt_type in (MRDLK32, 0x21) else CPL
            expect.rejects.append((tlp.tag, tlp.requester_id, 1 if action == "reject_ur" else 4)
                                  + failed_completion_fields(tlp) + (fmt,))
        elif action in ("cpl", "cpl_poisoned"):
            expect.cpls.append((tlp.tag, list(tlp.payload) if tlp.has_data else [],
                                int(action == "cpl_poisoned")))
        elif action == "message":
            expect.messages.append((ERR_MESSAGE_SEVERITY[tlp.msg_code], tlp.requester_id))
    return expect


def enabled_bytes(tlp):
    """Byte addresses a memory request names, from its DW address and byte enables."""
    length = tlp.length_dw
    result = []
    first_be, last_be = tlp.enables
    for index in range(length):
        if index == 0:
            enables = first_be
        elif index == length - 1:
            enables = last_be
        else:
            enables = 0xF
        result += [(tlp.address & ~3) + 4 * index + lane for lane in range(4) if enables >> lane & 1]
    return result


def failed_completion_fields(tlp):
    """Byte Count and Lower Address of the UR or CA completion that answers a request.

    A memory read gets the span of its enabled bytes and the address of the first
    one (a zero-length read counts one byte at its DW address). An AtomicOp gets
    its operand size, which is half the payload for CAS, and every other request
    gets 4 and 0. The 12-bit field encodes 4096 as 0.
    """
    if tlp.fmt_type in (MRD32, MRD64, MRDLK32, 0x21):
        named = enabled_bytes(tlp)
        if not named:
            return (1, tlp.address & 0x7C)
        return ((named[-1] - named[0] + 1) % 4096, named[0] & 0x7F)
    if tlp.fmt_type in ATOMICS:
        size = 4 * tlp.length_dw
        if tlp.fmt_type & 0x1F == 0x0E:
            size //= 2
        return (size, 0)
    return (4, 0)


def error_reports(failures_per_cycle):
    """Headers lrc_rx_tl logs for failing TLPs, given per cycle in arrival order.

    A report carries one header. The second failure of a cycle is reported in
    the next cycle, and when a held failure is reported in a cycle that has two
    new failures, the second new one is reported without its header.
    """
    logged = []
    held = None
    for failures in list(failures_per_cycle) + [[]]:
        if held is not None:
            logged.append(held)
            held = failures[0] if failures else None
        elif failures:
            logged.append(failures[0])
            held = failures[1] if len(failures) > 1 else None
    if held is not None:
        logged.append(held)
    return logged
