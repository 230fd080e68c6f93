import random
from collections import deque
from dataclasses import dataclass, field

from env.packets import (ACK, INITFC1, INITFC2, NAK, UPDATEFC, Dllp, LinkProtocolError, Packer,
                         Packet, Unpacker, dllp_packet, parse_dllp_packet, parse_tlp_packet,
                         tlp_packet)

SEQ_MOD = 4096
HDR_FIELD = 256
DATA_FIELD = 4096
HDR_LIMIT = 127     # unscaled flow control
DATA_LIMIT = 2047
OUTSTANDING_LIMIT = 2047  # Tx SEQ stall of the base specification
CLASSES = ("P", "NP", "CPL")
CYCLE_NS = 1.876


def tlp_class(tlp):
    fmt_type = tlp[0]
    kind = fmt_type & 0x1F
    if kind in (0x0A, 0x0B):
        return "CPL"
    if (kind & 0x18) == 0x10:
        return "P"
    if kind == 0x00 and fmt_type & 0x40:
        return "P"
    return "NP"


def tlp_payload_dw(tlp):
    if not tlp[0] & 0x40:
        return 0
    length = ((tlp[2] & 0x3) << 8) | tlp[3]
    return length or 1024


def tlp_credits(tlp):
    return tlp_class(tlp), 1, (tlp_payload_dw(tlp) + 3) // 4


@dataclass
class LinkConfig:
    turnaround: int = 533            # ACK and UpdateFC return, cycles
    nak_turnaround: int = None       # NAK return, cycles, None for turnaround
    ack_interval: int = 16           # at least this far apart, cycles
    update_interval: int = 16
    updatefc_period: int = 16000     # periodic UpdateFC per class
    initfc_interval: int = 24
    replay_timeout: int = 3000
    bytes_per_cycle: float = 59.1
    advertise: dict = field(default_factory=lambda: {"P": (127, 2047), "NP": (127, 2047), "CPL": (0, 0)})
    corrupt_out: float = 0.0         # TLPs sent with a bad LCRC
    corrupt_in: float = 0.0          # TLPs received and treated as corrupted
    corrupt_out_every: int = 0       # every Nth TLP sent gets a bad LCRC
    corrupt_in_every: int = 0        # every Nth TLP received is treated as corrupted
    rx_err_out: float = 0.0          # TLPs sent with the receive error flag
    duplicate_out: float = 0.0       # good TLPs sent a second time
    nullify_out: float = 0.0         # nullified copies inserted before a TLP
    max_gap: int = 0                 # idle DWs between packets
    hold_acks: bool = False          # no ACK or NAK leaves while set
    strict_init2: bool = True        # FC_INIT2 left only on InitFC2 of P, NP and Cpl
    dllp_return: int = 0             # received ACK, NAK and UpdateFC act this late, cycles
    ignore_peer_credits: bool = False  # send past the root port's credits, to provoke overflow
    seed: int = 1
    name: str = "link"


class LinkModel:
    """Device end of the data link layer, stepped once per clock."""

    def __init__(self, config=None):
        self.config = config or LinkConfig()
        self.rng = random.Random(self.config.seed)
        self.now = 0
        self.packer = Packer(self.config.bytes_per_cycle, self.config.max_gap, self.rng)
        self.unpacker = Unpacker(self.config.name)
        self.tx_app = deque()             # (order, tlp, info) waiting for credit
        self.order = 0
        self.rx_queue = deque()           # delivered TLPs
        self.on_receive = None
        self.auto_release = True
        self.on_link_reset = None
        self.stats = {"tx_tlp": 0, "tx_replayed": 0, "tx_corrupted": 0, "tx_duplicates": 0,
                      "tx_nullified": 0, "rx_tlp": 0, "rx_bad": 0, "rx_duplicate": 0,
                      "rx_nullified": 0, "rx_payload_bytes": 0, "tx_payload_bytes": 0,
                      "naks_sent": 0, "naks_received": 0, "acks_sent": 0, "replays": 0,
                      "replay_timeouts": 0, "bad_dllp": 0, "updatefc_received": 0,
                      "naks_during_replay": 0, "rx_unacked_max": 0}
        self.peer_initfc = {}
        self.peer_updates = []
        self.state = "inactive"
        self.last_rx_packet = None
        self.tlps_sent = 0
        self.tlps_received = 0
        self.last_injected_seq = None
        self.beat_corruptor = None        # called with each beat sent, returns stop slots to corrupt
        self.reject_in = None             # called with (seq, tlp, slot, count), True treats the TLP as corrupted
        self.rx_log = None                # list of (cycle, seq, verdict) for every TLP received when set
        self.acknak_log = []              # (cycle, kind, seq) of every ACK and NAK queued
        self._reset_link_state()

    # LINK STATE
    def _reset_link_state(self):
        self.next_transmit_seq = 0
        self.ackd_seq = SEQ_MOD - 1
        self.replay_buffer = deque()      # (seq, tlp, info)
        self.replay_queue = deque()
        self.replay_num = 0
        self.replay_timer = None
        self.next_rcv_seq = 0
        self.nak_scheduled = False
        self.ack_line = deque()
        self.acknak_out = deque()         # (due, kind, seq)
        self.last_acknak_seq = SEQ_MOD - 1
        self.last_ack_cycle = -10**9
        self.pending_ack = None
        self.initfc2_sent = False
        self.dllp_out = deque()
        self.fc_limit = {}                # peer credit limits
        self.fc_consumed = {c: [0, 0] for c in CLASSES}
        self.fc_infinite = {}
        self.fc_allocated = {c: list(self.config.advertise[c]) for c in CLASSES}
        self.fc_received = {c: [0, 0] for c in CLASSES}
        self.fc_pending = deque()         # (due, class, hdr, data)
        self.fc_dirty = set()
        self.dllp_line = deque()          # (due, DLLP) received in DL_Active, acting late
        self.fc_last_update = {c: -10**9 for c in CLASSES}
        self.fc_periodic = self.now + self.config.updatefc_period
        self.fi1 = set()
        self.fi2 = False
        self.peer_initfc2 = set()         # classes of InitFC2 received in FC_INIT2
        self.init2_left_by = None         # what ended FC_INIT2
        self.active_cycle = None
        self.initfc_due = self.now
        self.packer.current = None
        self.unpacker.reset()

    def link_up(self):
        self._reset_link_state()
        self.state = "init1"

    def link_down(self):
        lost = [(tlp, info) for _, tlp, info in self.replay_buffer]
        lost += [(tlp, info) for _, tlp, info in self.tx_app]
        self.tx_app.clear()
        self._reset_link_state()
        self.state = "inactive"
        if self.on_link_reset:
            self.on_link_reset(lost)
        return lost

    @property
    def active(self):
        return self.state == "active"

    # APPLICATION SIDE
    def send(self, tlp, info=None):
        self.tx_app.append((self.order, bytes(tlp), info))
        self.order += 1

    def release(self, fc_class, hdr, data):
        self.fc_pending.append((self.now + self.config.turnaround, fc_class, hdr, data))

    def outstanding(self):
        return len(self.replay_buffer) + len(self.tx_app)

    # TRANSMIT
    def _peer_credit_ok(self, tlp):
        fc_class, hdr, data = tlp_credits(tlp)
        if fc_class not in self.fc_limit:
            return False
        if self.config.ignore_peer_credits:
            return True
        limit = self.fc_limit[fc_class]
        consumed = self.fc_consumed[fc_class]
        inf_hdr, inf_data = self.fc_infinite[fc_class]
        hdr_ok = inf_hdr or (limit[0] - consumed[0]) % HDR_FIELD >= hdr
        data_ok = inf_data or data == 0 or (limit[1] - consumed[1]) % DATA_FIELD >= data
        return hdr_ok and data_ok

    def _consume_peer_credit(self, tlp):
        fc_class, hdr, data = tlp_credits(tlp)
        consumed = self.fc_consumed[fc_class]
        consumed[0] = (consumed[0] + hdr) % HDR_FIELD
        consumed[1] = (consumed[1] + data) % DATA_FIELD

    def _pick_new_tlp(self):
        # Posted requests may pass the others, nothing passes a posted request.
        candidates = []
        for index, (order, tlp, info) in enumerate(self.tx_app):
            fc_class = tlp_class(tlp)
            if fc_class == "P":
                candidates.append(index)
                break
            if not any(tlp_class(self.tx_app[c][1]) == fc_class for c in candidates):
                candidates.append(index)
            if len(candidates) == 3:
                break
        for index in sorted(candidates):
            if self._peer_credit_ok(self.tx_app[index][1]):
                return index
        return None

    def _tlp_packet(self, seq, tlp, info, replay):
        # The every-Nth rule counts first transmissions only, so a replay is
        # never corrupted by it and recovery cannot livelock.
        every = self.config.corrupt_out_every
        if not replay:
            self.tlps_sent += 1
        nth = bool(every) and not replay and self.tlps_sent % every == 0
        bad_lcrc = self.rng.random() < self.config.corrupt_out or nth
        rx_err = not bad_lcrc and self.rng.random() < self.config.rx_err_out
        if bad_lcrc or rx_err:
            self.stats["tx_corrupted"] += 1
        dws = tlp_packet(seq, tlp)
        if bad_lcrc:
            dws[-1] ^= 1 << self.rng.randrange(32)
        return Packet(dws, rx_err=rx_err, info=("tlp", seq, replay, tlp))

    def _take_packet(self):
        if self.dllp_out:
            dllp = self.dllp_out.popleft()
            return Packet(dllp_packet(dllp), dllp=True, info=("dllp", dllp.kind, dllp.seq))
        if self.state != "active":
            return None
        if self.replay_queue:
            seq, tlp, info = self.replay_queue.popleft()
            self.stats["tx_replayed"] += 1
            self._start_replay_timer()
            return self._tlp_packet(seq, tlp, info, True)
        if self.config.nullify_out and self.tx_app and self.rng.random() < self.config.nullify_out:
            self.stats["tx_nullified"] += 1
            tlp = self.tx_app[0][1]
            return Packet(tlp_packet(self.next_transmit_seq, tlp, nullify=True), bad=True,
                          info=("nullified",))
        if self.config.duplicate_out and self.replay_buffer and self.rng.random() < self.config.duplicate_out:
            seq, tlp, info = self.replay_buffer[-1]
            self.stats["tx_duplicates"] += 1
            return Packet(tlp_packet(seq, tlp), info=("duplicate", seq))
        if len(self.replay_buffer) >= OUTSTANDING_LIMIT:
            return None
        index = self._pick_new_tlp()
        if index is None:
            return None
        order, tlp, info = self.tx_app[index]
        del self.tx_app[index]
        self._consume_peer_credit(tlp)
        seq = self.next_transmit_seq
        self.next_transmit_seq = (seq + 1) % SEQ_MOD
        self.replay_buffer.append((seq, tlp, info))
        self.stats["tx_tlp"] += 1
        self.stats["tx_payload_bytes"] += 4 * tlp_payload_dw(tlp)
        self._start_replay_timer()
        return self._tlp_packet(seq, tlp, info, False)

    def _start_replay_timer(self):
        if self.replay_timer is None:
            self.replay_timer = self.now + self.config.replay_timeout

    def _start_replay(self):
        self.replay_queue = deque(self.replay_buffer)
        self.replay_timer = None
        self.stats["replays"] += 1
        if self.replay_queue:
            self._start_replay_timer()

    # RECEIVE: DLLPS
    def _handle_acknak(self, dllp):
        newest = (self.next_transmit_seq - 1) % SEQ_MOD
        if (newest - dllp.seq) % SEQ_MOD > (newest - self.ackd_seq) % SEQ_MOD:
            raise LinkProtocolError(
                f"{self.config.name}: {'NAK' if dllp.kind == NAK else 'ACK'} {dllp.seq} outside "
                f"the unacknowledged range (acked {self.ackd_seq}, next {self.next_transmit_seq})")
        progressed = dllp.seq != self.ackd_seq
        while self.replay_buffer and self.ackd_seq != dllp.seq:
            self.replay_buffer.popleft()
            self.ackd_seq = (self.ackd_seq + 1) % SEQ_MOD
        if self.replay_queue:
            self.replay_queue = deque(e for e in self.replay_queue
                                      if (e[0] - self.ackd_seq) % SEQ_MOD < SEQ_MOD // 2
                                      and e[0] != self.ackd_seq)
        if progressed:
            self.replay_num = 0
            self.replay_timer = None
            if self.replay_buffer:
                self._start_replay_timer()
        if dllp.kind == NAK:
            self.stats["naks_received"] += 1
            if self.replay_queue:
                self.stats["naks_during_replay"] += 1
            self._start_replay()

    def _check_advertisement(self, fc_class, hdr, data, scale_h, scale_d, what):
        if scale_h or scale_d:
            raise LinkProtocolError(f"{self.config.name}: {what} {fc_class} uses scaled flow control")
        if hdr > HDR_LIMIT or data > DATA_LIMIT:
            raise LinkProtocolError(
                f"{self.config.name}: {what} {fc_class} advertises {hdr}/{data}, above 127/2047")

    def _handle_fc(self, dllp):
        fc_class = dllp.fc_class
        kind = dllp.kind & 0xF8
        if kind == INITFC1[fc_class] or kind == INITFC2[fc_class]:
            what = "InitFC1" if kind == INITFC1[fc_class] else "InitFC2"
            self._check_advertisement(fc_class, dllp.hdr_fc, dllp.data_fc, dllp.hdr_scale,
                                      dllp.data_scale, what)
            previous = self.peer_initfc.get(fc_class)
            if previous is not None and previous != (dllp.hdr_fc, dllp.data_fc) and self.state != "init1":
                raise LinkProtocolError(f"{self.config.name}: {what} {fc_class} changed value")
            self.peer_initfc[fc_class] = (dllp.hdr_fc, dllp.data_fc)
            if self.state == "init1":
                self.fc_limit[fc_class] = [dllp.hdr_fc, dllp.data_fc]
                self.fc_infinite[fc_class] = (dllp.hdr_fc == 0, dllp.data_fc == 0)
                self.fi1.add(fc_class)
                if len(self.fi1) == 3:
                    self.state = "init2"
                    self.initfc_due = self.now
            elif self.state == "init2" and kind == INITFC2[fc_class]:
                self.peer_initfc2.add(fc_class)
                if not self.config.strict_init2 or len(self.peer_initfc2) == 3:
                    self._enter_active("InitFC2")
            return
        # UpdateFC
        self.stats["updatefc_received"] += 1
        if self.state == "init1":
            return
        if self.state == "init2" and not self.config.strict_init2:
            self._enter_active("UpdateFC")
        inf_hdr, inf_data = self.fc_infinite[fc_class]
        if (inf_hdr and dllp.hdr_fc) or (inf_data and dllp.data_fc):
            raise LinkProtocolError(f"{self.config.name}: UpdateFC {fc_class} for an infinite class is not zero")
        if dllp.hdr_scale or dllp.data_scale:
            raise LinkProtocolError(f"{self.config.name}: UpdateFC {fc_class} uses scaled flow control")
        consumed = self.fc_consumed[fc_class]
        granted_hdr = (dllp.hdr_fc - consumed[0]) % HDR_FIELD
        granted_data = (dllp.data_fc - consumed[1]) % DATA_FIELD

        # Past an overflow our count runs ahead of what the peer took, so its grant cannot be judged
        if self.config.ignore_peer_credits:
            granted_hdr = granted_data = 0
        if not inf_hdr and granted_hdr > HDR_LIMIT:
            raise LinkProtocolError(
                f"{self.config.name}: UpdateFC {fc_class} grants {granted_hdr} headers beyond those consumed")
        if not inf_data and granted_data > DATA_LIMIT:
            raise LinkProtocolError(
                f"{self.config.name}: UpdateFC {fc_class} grants {granted_data} data credits beyond those consumed")
        self.peer_updates.append((self.now, fc_class, dllp.hdr_fc, dllp.data_fc))
        self.fc_limit[fc_class] = [dllp.hdr_fc, dllp.data_fc]

    def _enter_active(self, cause):
        # The peer leaves FC_INIT2 only on an InitFC2, an UpdateFC or a TLP
        # from us, so one InitFC2 set goes out even when ours were not due yet.
        self.fi2 = True
        self.state = "active"
        self.init2_left_by = cause
        self.active_cycle = self.now
        if not self.initfc2_sent:
            self._queue_initfc(INITFC2)

    def _receive_dllp(self, dws):
        dllp = parse_dllp_packet(dws)
        if dllp is None:
            self.stats["bad_dllp"] += 1
            return
        if self.state == "inactive":
            return
        if self.config.dllp_return and self.state == "active":
            self.dllp_line.append((self.now + self.config.dllp_return, dllp))
            return
        self._act_on_dllp(dllp)

    def _act_on_dllp(self, dllp):
        if dllp.kind in (ACK, NAK):
            if self.state == "active":
                self._handle_acknak(dllp)
            return
        if dllp.fc_class is None:
            raise LinkProtocolError(f"{self.config.name}: unknown DLLP type {dllp.kind:02x}")
        self._handle_fc(dllp)

    # RECEIVE: TLPS
    def _schedule_nak(self):
        if not self.nak_scheduled:
            self.nak_scheduled = True
            delay = self.config.nak_turnaround
            self.acknak_out.append((self.now + (self.config.turnaround if delay is None else delay), NAK,
                                    (self.next_rcv_seq - 1) % SEQ_MOD))

    def _log_rx(self, seq, verdict):
        if self.rx_log is not None:
            self.rx_log.append((self.now, seq, verdict))

    def _receive_tlp(self, packet, slot=0, count=1):
        if self.state in ("inactive", "init1"):
            return
        parsed = parse_tlp_packet(packet.dws)
        if packet.bad:
            if not parsed.nullified_ok:
                self.stats["rx_bad"] += 1
                self._log_rx(parsed.seq, "bad")
                self._schedule_nak()
            else:
                self.stats["rx_nullified"] += 1
                self._log_rx(parsed.seq, "nullified")
            return
        if self.state == "init2" and not self.config.strict_init2:
            self._enter_active("TLP")
        every = self.config.corrupt_in_every
        nth = False
        if parsed.seq == self.next_rcv_seq and parsed.lcrc_ok and not packet.rx_err:
            self.tlps_received += 1
            nth = bool(every) and self.tlps_received % every == 0 and parsed.seq != self.last_injected_seq
            if nth:
                self.last_injected_seq = parsed.seq
        injected = self.rng.random() < self.config.corrupt_in or nth
        if (self.reject_in is not None and parsed.seq == self.next_rcv_seq and parsed.lcrc_ok
                and not packet.rx_err and self.reject_in(parsed.seq, parsed.tlp, slot, count)):
            injected = True
        if packet.rx_err or not parsed.lcrc_ok or injected:
            self.stats["rx_bad"] += 1
            self._log_rx(parsed.seq, "rejected" if injected else "bad")
            self._schedule_nak()
            return
        if parsed.seq == self.next_rcv_seq:
            self._log_rx(parsed.seq, "accepted")
            self._accept(parsed.tlp)
            self.ack_line.append((self.now, parsed.seq))
            self.next_rcv_seq = (self.next_rcv_seq + 1) % SEQ_MOD
            self.nak_scheduled = False
            unacked = (self.next_rcv_seq - 1 - self.last_acknak_seq) % SEQ_MOD
            self.stats["rx_unacked_max"] = max(self.stats["rx_unacked_max"], unacked)
            if unacked > OUTSTANDING_LIMIT:
                raise LinkProtocolError(f"{self.config.name}: peer has {unacked} TLPs unacknowledged, "
                                        f"above {OUTSTANDING_LIMIT}")
        elif (self.next_rcv_seq - parsed.seq) % SEQ_MOD <= SEQ_MOD // 2:
            self.stats["rx_duplicate"] += 1
            self._log_rx(parsed.seq, "duplicate")
            self.acknak_out.append((self.now + self.config.turnaround, ACK,
                                    (self.next_rcv_seq - 1) % SEQ_MOD))
        else:
            self._log_rx(parsed.seq, "ahead")
            self._schedule_nak()

    def _accept(self, tlp):
        fc_class, hdr, data = tlp_credits(tlp)
        allocated = self.fc_allocated[fc_class]
        received = self.fc_received[fc_class]
        received[0] = (received[0] + hdr) % HDR_FIELD
        received[1] = (received[1] + data) % DATA_FIELD
        if self.config.advertise[fc_class][0] and (allocated[0] - received[0]) % HDR_FIELD >= HDR_FIELD // 2:
            raise LinkProtocolError(f"{self.config.name}: peer exceeded {fc_class} header credits")
        if self.config.advertise[fc_class][1] and (allocated[1] - received[1]) % DATA_FIELD >= DATA_FIELD // 2:
            raise LinkProtocolError(f"{self.config.name}: peer exceeded {fc_class} data credits")
        self.stats["rx_tlp"] += 1
        self.stats["rx_payload_bytes"] += 4 * tlp_payload_dw(tlp)
        if self.on_receive:
            self.on_receive(tlp)
        else:
            self.rx_queue.append(tlp)
        if self.auto_release:
            self.release(fc_class, hdr, data)

    def receive_beat(self, beat):
        packets = self.unpacker.push(beat)
        count = sum(not packet.dllp for packet in packets)
        slot = 0
        for packet in packets:
            self.last_rx_packet = packet
            if packet.dllp:
                self._receive_dllp(packet.dws)
            else:
                self._receive_tlp(packet, slot, count)
                slot += 1

    def receive_idle(self):
        """A cycle in which the physical layer was ready and the peer sent no beat."""
        # A packet is one symbol stream, so once started it may not pause.
        if self.state != "inactive" and self.unpacker.current is not None:
            raise LinkProtocolError(f"{self.config.name}: peer left a cycle empty inside a packet")

    # DLLP SCHEDULING
    def _schedule_dllps(self):
        config = self.config
        if self.state in ("init1", "init2") and self.now >= self.initfc_due and not self.dllp_out:
            self._queue_initfc(INITFC1 if self.state == "init1" else INITFC2)
            self.initfc_due = self.now + config.initfc_interval
        if self.state != "active" and self.state != "init2":
            return

        if not config.hold_acks:
            self._schedule_acknaks()
        self._schedule_updates()

    def _schedule_acknaks(self):
        config = self.config

        # ACK and NAK after the turnaround
        ackable = None
        while self.ack_line and self.ack_line[0][0] + config.turnaround <= self.now:
            ackable = self.ack_line.popleft()[1]
        if ackable is not None:
            self.pending_ack = ackable
        if self.pending_ack is not None and self.now - self.last_ack_cycle >= config.ack_interval:
            self._emit_acknak(ACK, self.pending_ack)
            self.pending_ack = None
        while self.acknak_out and self.acknak_out[0][0] <= self.now:
            _, kind, seq = self.acknak_out.popleft()
            self._emit_acknak(kind, seq)

    def _schedule_updates(self):
        config = self.config

        # UpdateFC after the turnaround
        while self.fc_pending and self.fc_pending[0][0] <= self.now:
            _, fc_class, hdr, data = self.fc_pending.popleft()
            allocated = self.fc_allocated[fc_class]
            if config.advertise[fc_class][0]:
                allocated[0] = (allocated[0] + hdr) % HDR_FIELD
            if config.advertise[fc_class][1]:
                allocated[1] = (allocated[1] + data) % DATA_FIELD
            self.fc_dirty.add(fc_class)
        if self.now >= self.fc_periodic:
            self.fc_dirty.update(c for c in CLASSES if any(config.advertise[c]))
            self.fc_periodic = self.now + config.updatefc_period
        for fc_class in CLASSES:
            if fc_class in self.fc_dirty and self.now - self.fc_last_update[fc_class] >= config.update_interval:
                hdr, data = self.fc_allocated[fc_class]
                self.dllp_out.append(Dllp(UPDATEFC[fc_class], hdr_fc=hdr, data_fc=data))
                self.fc_last_update[fc_class] = self.now
                self.fc_dirty.discard(fc_class)

    def _queue_initfc(self, table):
        # InitFC carries the first advertisement, never the credits released
        # since, because TLPs can arrive while we wait in FC_INIT2.
        for fc_class in CLASSES:
            hdr, data = self.config.advertise[fc_class]
            self.dllp_out.append(Dllp(table[fc_class], hdr_fc=hdr % HDR_FIELD, data_fc=data % DATA_FIELD))
        if table is INITFC2:
            self.initfc2_sent = True

    def _emit_acknak(self, kind, seq):
        # Never acknowledge less than before: the peer treats that as a protocol error.
        # A step of exactly 2048 is forward, because that many TLPs can be open.
        if (seq - self.last_acknak_seq) % SEQ_MOD > SEQ_MOD // 2:
            seq = self.last_acknak_seq
        self.last_acknak_seq = seq
        self.acknak_log.append((self.now, kind, seq))
        self.dllp_out.append(Dllp(kind, seq=seq))
        self.last_ack_cycle = self.now
        self.stats["naks_sent" if kind == NAK else "acks_sent"] += 1

    # CLOCK
    def tick(self):
        """Advance one cycle and return the beat to send, or None."""
        self.now += 1
        while self.dllp_line and self.dllp_line[0][0] <= self.now:
            self._act_on_dllp(self.dllp_line.popleft()[1])
        if self.state == "active" and self.replay_timer is not None and self.now >= self.replay_timer:
            self.stats["replay_timeouts"] += 1
            self.replay_num += 1
            self._start_replay()
        self._schedule_dllps()
        beat = self.packer.next_beat(self._take_packet)
        if beat is not None and self.beat_corruptor is not None:
            for slot in self.beat_corruptor(beat):
                beat.data[beat.stop_dw[slot]] ^= 1 << self.rng.randrange(32)
                self.stats["tx_corrupted"] += 1
        return beat


def connect_back_to_back(left, right, cycles, until=None):
    """Run two link models against each other for some cycles."""
    for _ in range(cycles):
        to_right = left.tick()
        to_left = right.tick()
        if to_right is not None:
            right.receive_beat(to_right)
        if to_left is not None:
            left.receive_beat(to_left)
        if until is not None and until():
            return True
    return False
