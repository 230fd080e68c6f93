from collections import deque
from dataclasses import dataclass, field

from env.crc import dllp_crc_bytes, lcrc_of_tlp

DW_PER_BEAT = 16
BYTES_PER_BEAT = 64
STP_NIBBLE = 0xF
SDP = (0xF0, 0xAC)
MAX_STARTS = 2
MAX_STOPS = 2

# DLLP TYPES
ACK = 0x00
NAK = 0x10
INITFC1 = {"P": 0x40, "NP": 0x50, "CPL": 0x60}
INITFC2 = {"P": 0xC0, "NP": 0xD0, "CPL": 0xE0}
UPDATEFC = {"P": 0x80, "NP": 0x90, "CPL": 0xA0}
FC_CLASS_OF = {code: name for table in (INITFC1, INITFC2, UPDATEFC) for name, code in table.items()}


class LinkProtocolError(Exception):
    pass


def bytes_to_dws(data):
    assert len(data) % 4 == 0
    return [int.from_bytes(data[i:i + 4], "little") for i in range(0, len(data), 4)]


def dws_to_bytes(dws):
    return b"".join(dw.to_bytes(4, "little") for dw in dws)


# TLP PACKETS
def framing_dw(length_dw, seq):
    return bytes([STP_NIBBLE | ((length_dw & 0xF) << 4), (length_dw >> 4) & 0x7F,
                  (seq >> 8) & 0x0F, seq & 0xFF])


def tlp_packet(seq, tlp, nullify=False):
    """Framing DW, TLP and LCRC DW as a list of DWs."""
    tlp = bytes(tlp)
    assert len(tlp) % 4 == 0 and len(tlp) >= 12
    lcrc = lcrc_of_tlp(seq, tlp)
    if nullify:
        lcrc = bytes(b ^ 0xFF for b in lcrc)
    return bytes_to_dws(framing_dw(len(tlp) // 4 + 2, seq) + tlp + lcrc)


@dataclass
class ParsedTlp:
    seq: int
    tlp: bytes
    lcrc_ok: bool
    nullified_ok: bool


def parse_tlp_packet(dws):
    raw = dws_to_bytes(dws)
    if raw[0] & 0xF != STP_NIBBLE:
        raise LinkProtocolError(f"framing DW {dws[0]:08x} is not an STP token")
    length = (raw[0] >> 4) | ((raw[1] & 0x7F) << 4)
    if length != len(dws):
        raise LinkProtocolError(f"framing length {length} but packet has {len(dws)} DWs")
    seq = ((raw[2] & 0x0F) << 8) | raw[3]
    tlp = raw[4:-4]
    good = lcrc_of_tlp(seq, tlp)
    return ParsedTlp(seq, tlp, raw[-4:] == good, raw[-4:] == bytes(b ^ 0xFF for b in good))


# DLLPS
@dataclass
class Dllp:
    kind: int
    seq: int = 0
    hdr_fc: int = 0
    data_fc: int = 0
    hdr_scale: int = 0
    data_scale: int = 0

    @property
    def fc_class(self):
        return FC_CLASS_OF.get(self.kind & 0xF8)

    def body(self):
        if self.kind in (ACK, NAK):
            return bytes([self.kind, 0, (self.seq >> 8) & 0x0F, self.seq & 0xFF])
        return bytes([self.kind,
                      (self.hdr_scale << 6) | ((self.hdr_fc >> 2) & 0x3F),
                      ((self.hdr_fc & 3) << 6) | (self.data_scale << 4) | ((self.data_fc >> 8) & 0xF),
                      self.data_fc & 0xFF])


def dllp_packet(dllp, corrupt=False):
    body = dllp.body()
    crc = dllp_crc_bytes(body)
    if corrupt:
        crc = bytes([crc[0] ^ 0x01, crc[1]])
    return bytes_to_dws(bytes(SDP) + body + crc)


def parse_dllp_packet(dws):
    """Return the DLLP, or None when its CRC is bad."""
    if len(dws) != 2:
        raise LinkProtocolError(f"DLLP packet of {len(dws)} DWs")
    raw = dws_to_bytes(dws)
    if tuple(raw[:2]) != SDP:
        raise LinkProtocolError(f"DLLP packet without SDP token: {raw[:2].hex()}")
    body = raw[2:6]
    if dllp_crc_bytes(body) != raw[6:8]:
        return None
    kind = body[0]
    if kind in (ACK, NAK):
        return Dllp(kind, seq=((body[2] & 0x0F) << 8) | body[3])
    return Dllp(kind,
                hdr_scale=body[1] >> 6,
                hdr_fc=((body[1] & 0x3F) << 2) | (body[2] >> 6),
                data_scale=(body[2] >> 4) & 3,
                data_fc=((body[2] & 0xF) << 8) | body[3])


# BEATS
@dataclass
class Beat:
    data: list = field(default_factory=lambda: [0] * DW_PER_BEAT)
    start: list = field(default_factory=lambda: [0, 0])
    start_dw: list = field(default_factory=lambda: [0, 0])
    start_dllp: list = field(default_factory=lambda: [0, 0])
    stop: list = field(default_factory=lambda: [0, 0])
    stop_dw: list = field(default_factory=lambda: [0, 0])
    stop_bad: list = field(default_factory=lambda: [0, 0])
    stop_rx_err: list = field(default_factory=lambda: [0, 0])
    ended: list = field(default_factory=list)     # packets whose last DW is in this beat

    def data_int(self):
        value = 0
        for index, dw in enumerate(self.data):
            value |= (dw & 0xFFFFFFFF) << (32 * index)
        return value

    @staticmethod
    def packed(pair, bits):
        return pair[0] | (pair[1] << bits)

    @staticmethod
    def unpacked(value, bits):
        mask = (1 << bits) - 1
        return [value & mask, (value >> bits) & mask]


@dataclass
class Packet:
    dws: list
    dllp: bool = False
    bad: bool = False       # nullified, stop_bad set
    rx_err: bool = False    # receive error flag set on the stop
    info: object = None


class Packer:
    """Turns packets into beats at a byte rate, two starts and two stops per beat at most."""

    def __init__(self, bytes_per_cycle=59.1, max_gap=0, rng=None):
        self.bytes_per_cycle = bytes_per_cycle
        self.tokens = 0.0
        self.current = None
        self.offset = 0
        self.max_gap = max_gap
        self.rng = rng
        self.beats_with_data = 0
        self.place = deque()      # DW index for each coming TLP packet, None to follow on
        self.hold_place = None

    def next_beat(self, take_packet):
        """Build one beat. take_packet() returns the next Packet or None."""
        # A packet in flight must fill its beats to the last DW, so the rate is
        # paced per beat: a beat leaves only when a whole beat of bytes is due.
        self.tokens = min(self.tokens + self.bytes_per_cycle, 2 * BYTES_PER_BEAT)
        if self.tokens < BYTES_PER_BEAT:
            return None
        beat = Beat()
        starts = stops = 0
        position = 0
        used = 0
        while position < DW_PER_BEAT:
            if self.current is None:
                if starts == MAX_STARTS:
                    break
                packet = take_packet()
                if packet is None:
                    break
                self.current, self.offset = packet, 0
                if self.place and not packet.dllp:
                    self.hold_place = self.place.popleft()
                elif self.max_gap and self.rng is not None:
                    position += self.rng.randrange(self.max_gap + 1)
                    continue
            if self.offset == 0 and self.hold_place is not None:
                if position > self.hold_place:
                    break
                position = self.hold_place
                self.hold_place = None
                continue
            remaining = len(self.current.dws) - self.offset
            take = min(remaining, DW_PER_BEAT - position)
            ends = take == remaining
            if ends and stops == MAX_STOPS:
                break
            if self.offset == 0:
                if starts == MAX_STARTS:
                    break
                beat.start[starts] = 1
                beat.start_dw[starts] = position
                beat.start_dllp[starts] = int(self.current.dllp)
                starts += 1
            beat.data[position:position + take] = self.current.dws[self.offset:self.offset + take]
            position += take
            used += take
            self.offset += take
            if ends:
                beat.stop[stops] = 1
                beat.stop_dw[stops] = position - 1
                beat.stop_bad[stops] = int(self.current.bad)
                beat.stop_rx_err[stops] = int(self.current.rx_err)
                beat.ended.append(self.current)
                stops += 1
                self.current = None
        if used == 0:
            return None
        self.tokens -= BYTES_PER_BEAT
        self.beats_with_data += 1
        return beat

    def idle(self):
        return self.current is None


class Unpacker:
    """Cuts beats back into packets and checks the marker rules."""

    def __init__(self, name="link"):
        self.name = name
        self.current = None
        self.current_dllp = False
        self.current_first = 0
        self.beats = 0
        self.cut_allowed = False   # the peer may cut a packet short (drain under link disable)
        self.cuts = 0

    def push(self, beat):
        """Return the packets that end in this beat as Packet objects."""
        if sum(beat.start) > MAX_STARTS or sum(beat.stop) > MAX_STOPS:
            raise LinkProtocolError(f"{self.name}: more than two starts or stops in a beat")
        starts = {}
        stops = {}
        for slot in range(2):
            if beat.start[slot]:
                if beat.start_dw[slot] in starts:
                    raise LinkProtocolError(f"{self.name}: two starts on DW {beat.start_dw[slot]}")
                starts[beat.start_dw[slot]] = bool(beat.start_dllp[slot])
            if beat.stop[slot]:
                if beat.stop_dw[slot] in stops:
                    raise LinkProtocolError(f"{self.name}: two stops on DW {beat.stop_dw[slot]}")
                stops[beat.stop_dw[slot]] = (bool(beat.stop_bad[slot]), bool(beat.stop_rx_err[slot]))
        if beat.start[0] and beat.start[1] and beat.start_dw[0] > beat.start_dw[1]:
            raise LinkProtocolError(f"{self.name}: start slots out of DW order")
        if beat.stop[0] and beat.stop[1] and beat.stop_dw[0] > beat.stop_dw[1]:
            raise LinkProtocolError(f"{self.name}: stop slots out of DW order")
        done = []
        for index in range(DW_PER_BEAT):
            if index in starts:
                if self.current is not None and self.cut_allowed:
                    self.current = None
                    self.cuts += 1
                if self.current is not None:
                    raise LinkProtocolError(f"{self.name}: start on DW {index} inside a packet")
                self.current = []
                self.current_dllp = starts[index]
                self.current_first = self.beats
            if self.current is not None:
                self.current.append(beat.data[index])
            if index in stops:
                if self.current is None:
                    raise LinkProtocolError(f"{self.name}: stop on DW {index} outside a packet")
                bad, rx_err = stops[index]
                done.append(Packet(self.current, self.current_dllp, bad, rx_err, info=self.current_first))
                self.current = None
        self.beats += 1
        return done

    def reset(self):
        self.current = None
