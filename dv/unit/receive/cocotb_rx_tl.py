"""cocotb tests of lrc_rx_tl, run together with lrc_order, against the receive model."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from rx_model import (credits_needed, Tlp, Packet, Settings, pack, expect_all, GOOD, BAD, DUPLICATE, NULLIFIED,
                      MRD32, MRD64, MWR32, MWR64, CPLD, CPL, MSG_LOCAL, MSG_ROOT, IORD, IOWR,
                      CFGRD0, CFGWR0, MRDLK32, UNKNOWN_TYPE, P_HDR, P_DATA, NP_HDR, NP_DATA,
                      ERR_RX_OVERFLOW, ERR_MALFORMED, FETCHADD32, SWAP32, CAS32, classify,
                      error_reports, DEFAULT_CONFIG, REDUCED_CONFIG, advertised_credits)

RING_DWS = 8192
WATCHDOG = 40000
DL_RX_STAGE = 1  # the testbench register that stands in for the lrc_dl_rx check stage


def value(signal):
    return int(signal.value)


class RxBench:
    def __init__(self, dut, settings, rng, expected_tags=(), write_ready_p=0.9,
                 read_ready_p=0.9, cpl_ready_p=0.9, reject_ready_p=0.9):
        self.dut = dut
        self.settings = settings
        self.rng = rng
        self.config = REDUCED_CONFIG if int(dut.REDUCED.value) else DEFAULT_CONFIG
        self.initial = advertised_credits(self.config)
        # a ring position wraps at twice its ring
        self.ring_dws = {"posted": self.config.posted_ring_bytes // 4, "cpl": self.config.cpl_ring_bytes // 4}
        self.ptr_mask = {kind: 2 * dws - 1 for kind, dws in self.ring_dws.items()}
        self.expected_tags = set(expected_tags)
        self.ready_p = {"write": write_ready_p, "read": read_ready_p, "cpl": cpl_ready_p,
                        "reject": reject_ready_p}
        self.hold = {"write": False, "read": False, "cpl": False, "reject": False}
        self.ring_hold = {"posted": False, "cpl": False}
        self.got = {"writes": [], "intx": [], "reads": [], "cpls": [], "rejects": [],
                    "messages": [], "errors": [], "err_bits": set()}
        self.posted_jobs = deque()
        self.cpl_jobs = deque()
        self.retire_due = deque()
        self.posted_free = 0
        self.cpl_free = 0
        self.cycle = 0
        self.max_lookups = 0
        self.np_returns = 0
        self.read_enables = []
        self.consumed = [0, 0, 0, 0]
        self.next_posted_pos = 0
        self.within = {}
        self.all_jobs = []
        self.events = []
        self.retired = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        s = self.settings
        dut.rst_n.value = 0
        dut.max_payload.value = s.max_payload
        dut.bus_master_enable.value = s.bus_master_enable
        dut.ecrc_check_enable.value = s.ecrc_check_enable
        dut.ido_request_enable.value = 0
        dut.ido_completion_enable.value = 0
        dut.requester_id.value = s.requester_id
        dut.bridge_mem_base.value = s.bridge_mem_base
        dut.bridge_mem_limit.value = s.bridge_mem_limit
        dut.bridge_pref_base.value = s.bridge_pref_base
        dut.bridge_pref_limit.value = s.bridge_pref_limit
        dut.msi_base.value = s.msi_base
        dut.msi_limit.value = s.msi_limit
        dut.drain_drain.value = 0
        dut.drain_link_reset.value = 0
        self.idle_stream()
        for name in ("match_expected", "cpl_release_ready", "cpl_read_valid", "cpl_read_line",
                     "cpl_free_ptr", "write_ready", "write_retire", "read_ready",
                     "np_credit_return", "posted_read_valid", "posted_read_line",
                     "posted_free_ptr", "cpl_request_ready"):
            getattr(dut, name).value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.ring_reader("posted"))
        cocotb.start_soon(self.ring_reader("cpl"))

    def idle_stream(self):
        dut = self.dut
        dut.rx_valid.value = 0
        dut.rx_data.value = 0
        dut.rx_tlp_dw.value = 0
        dut.rx_start.value = 0
        dut.rx_start_dw0.value = 0
        dut.rx_start_dw1.value = 0
        dut.rx_stop.value = 0
        dut.rx_stop_dw0.value = 0
        dut.rx_stop_dw1.value = 0
        dut.verdict_valid.value = 0
        dut.verdict_kind0.value = 0
        dut.verdict_kind1.value = 0

    def credits_allow(self, need):
        dut = self.dut
        limits = (value(dut.credit_p_hdr), value(dut.credit_p_data), value(dut.credit_np_hdr),
                  value(dut.credit_np_data))
        for index, (limit, bits) in enumerate(zip(limits, (8, 12, 8, 12))):
            modulus = 1 << bits
            if need[index] and (limit - self.consumed[index] - need[index]) % modulus >= modulus // 2:
                return False
        return True

    def note_within(self, beat):
        """Record for each packet starting in the beat whether the advertised credits covered it."""
        taken = [0, 0, 0, 0]
        for packet in beat.packets:
            taken = [a + b for a, b in zip(taken, credits_needed(packet))]
            self.within[id(packet)] = self.credits_allow(taken)

    async def send(self, beats, respect_credits=True):
        dut = self.dut
        for beat in beats:
            await FallingEdge(dut.clk)
            need = [0, 0, 0, 0]
            for packet in beat.packets:
                need = [a + b for a, b in zip(need, credits_needed(packet))]
            waited = 0
            while respect_credits and not self.credits_allow(need):
                self.idle_stream()
                await FallingEdge(dut.clk)
                waited += 1
                assert waited < 5000, f"watchdog: no credits for {need} after {waited} cycles, " \
                    f"consumed {self.consumed}"
            self.note_within(beat)
            self.consumed = [a + b for a, b in zip(self.consumed, need)]
            if not beat.valid:
                self.idle_stream()
                continue
            data = 0
            for index, dw in enumerate(beat.data):
                data |= (dw & 0xFFFFFFFF) << (32 * index)
            dut.rx_valid.value = 1
            dut.rx_data.value = data
            dut.rx_tlp_dw.value = beat.tlp_dw
            dut.rx_start.value = (1 << len(beat.start)) - 1
            dut.rx_start_dw0.value = beat.start[0] if beat.start else 0
            dut.rx_start_dw1.value = beat.start[1] if len(beat.start) > 1 else 0
            dut.rx_stop.value = (1 << len(beat.stop)) - 1
            dut.verdict_valid.value = (1 << len(beat.stop)) - 1
            dut.rx_stop_dw0.value = beat.stop[0] if beat.stop else 0
            dut.rx_stop_dw1.value = beat.stop[1] if len(beat.stop) > 1 else 0
            dut.verdict_kind0.value = beat.verdict[0] if beat.verdict else 0
            dut.verdict_kind1.value = beat.verdict[1] if len(beat.verdict) > 1 else 0
        await FallingEdge(dut.clk)
        self.idle_stream()

    def ready(self, name):
        return int(not self.hold[name] and self.rng.random() < self.ready_p[name])

    async def monitor(self):
        """Tag tracker, inbound AXI and lrc_tx_tl models, one cycle at a time."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            dut.write_ready.value = self.ready("write")
            dut.read_ready.value = self.ready("read")
            dut.cpl_release_ready.value = self.ready("cpl")
            dut.cpl_request_ready.value = self.ready("reject")
            retire = bool(self.retire_due) and self.retire_due[0] <= self.cycle
            dut.write_retire.value = int(retire)
            dut.np_credit_return.value = int(self.np_returns > 0)
            if self.np_returns:
                self.np_returns -= 1
            await ReadOnly()
            lookups = value(dut.lookup_valid)
            tags = value(dut.lookup_tag)
            expected = 0
            for slot in range(3):
                if (lookups >> slot) & 1 and ((tags >> (10 * slot)) & 0x3FF) in self.expected_tags:
                    expected |= 1 << slot
            self.max_lookups = max(self.max_lookups, bin(lookups).count("1"))
            if value(dut.write_valid) and value(dut.write_ready):
                job = (value(dut.write_address), value(dut.write_length), value(dut.write_ring_pos),
                       value(dut.write_no_write), value(dut.write_msi))
                if self.next_posted_pos is not None:
                    assert job[2] == self.next_posted_pos, \
                        f"write at ring {job[2]:#x}, expected {self.next_posted_pos:#x} ({job}) " \
                        f"after {[(hex(a), n, hex(r)) for a, n, r, _, _ in self.all_jobs[-4:]]}"
                self.next_posted_pos = (job[2] + job[1]) & self.ptr_mask["posted"]
                self.posted_jobs.append(job)
                self.all_jobs.append(job)
                self.events.append((self.cycle, "write", job[0]))
            if value(dut.read_valid) and value(dut.read_ready):
                self.got["reads"].append((value(dut.read_address), value(dut.read_length),
                                          value(dut.read_tag)))
                self.read_enables.append((value(dut.read_first_be), value(dut.read_last_be)))
                self.np_returns += 1
            if value(dut.cpl_release_valid) and value(dut.cpl_release_ready):
                self.events.append((self.cycle, "cpl", value(dut.cpl_tag)))
                self.cpl_jobs.append((value(dut.cpl_tag), value(dut.cpl_length),
                                      value(dut.cpl_ring_pos), value(dut.cpl_ep)))
            if value(dut.cpl_request_valid) and value(dut.cpl_request_ready):
                self.got["rejects"].append((value(dut.cpl_request_tag),
                                            value(dut.cpl_request_requester),
                                            value(dut.cpl_request_status),
                                            value(dut.cpl_request_byte_count),
                                            value(dut.cpl_request_lower_address),
                                            value(dut.cpl_request_fmt_type)))
                assert value(dut.cpl_request_completer) == self.settings.requester_id
            if value(dut.intx_valid):
                self.got["intx"].append(value(dut.intx_code))
                self.events.append((self.cycle, "intx", value(dut.intx_code)))
            if value(dut.err_message_valid):
                self.got["messages"].append((value(dut.err_message_severity),
                                             value(dut.err_message_source)))
            bits = value(dut.err_set)
            for kind in range(18):
                if (bits >> kind) & 1:
                    self.got["err_bits"].add(kind)
            if value(dut.err_log_valid):
                self.got["errors"].append((value(dut.err_log_kind), value(dut.err_log_hdr)))
            await RisingEdge(dut.clk)
            dut.match_expected.value = expected
            if retire:
                self.retire_due.popleft()
                self.events.append((self.cycle, "retire", self.retired))
                self.retired += 1

    async def read_lines(self, kind, ring_pos, length):
        dut = self.dut
        prefix = "posted" if kind == "posted" else "cpl"
        dws = []
        ring_dws = self.ring_dws[kind]
        index = ring_pos % ring_dws
        remaining = length
        while remaining:
            line = index // 16
            await FallingEdge(dut.clk)
            getattr(dut, f"{prefix}_read_valid").value = 1
            getattr(dut, f"{prefix}_read_line").value = line
            for waited in range(1000):
                await ReadOnly()
                accepted = value(getattr(dut, f"{prefix}_read_ready"))
                await RisingEdge(dut.clk)
                if accepted:
                    break
                await FallingEdge(dut.clk)
            assert accepted, f"watchdog: {kind} ring read of line {line} refused {waited} cycles"
            await FallingEdge(dut.clk)
            getattr(dut, f"{prefix}_read_valid").value = 0
            data = None
            for _ in range(20):
                await ReadOnly()
                if value(getattr(dut, f"{prefix}_data_valid")):
                    data = value(getattr(dut, f"{prefix}_data"))
                    break
                await RisingEdge(dut.clk)
            assert data is not None, f"watchdog: no data for {kind} ring line {line}"
            take = min(remaining, 16 - index % 16)
            for offset in range(take):
                dws.append((data >> (32 * (index % 16 + offset))) & 0xFFFFFFFF)
            index = (index + take) % ring_dws
            remaining -= take
            await RisingEdge(dut.clk)
        return dws

    async def ring_reader(self, kind):
        dut = self.dut
        jobs = self.posted_jobs if kind == "posted" else self.cpl_jobs
        while True:
            await RisingEdge(dut.clk)
            if not jobs or self.ring_hold[kind]:
                continue
            if kind == "posted":
                address, length, ring_pos, no_write, msi = jobs.popleft()
                payload = [] if no_write else await self.read_lines(kind, ring_pos, length)
                self.got["writes"].append((address, length, payload, no_write, msi))
                self.posted_free = (ring_pos + length) & self.ptr_mask["posted"]
                await FallingEdge(dut.clk)
                dut.posted_free_ptr.value = self.posted_free
                self.retire_due.append(self.cycle + self.rng.randint(1, 8))
            else:
                tag, length, ring_pos, ep = jobs.popleft()
                payload = await self.read_lines(kind, ring_pos, length) if length else []
                self.got["cpls"].append((tag, payload, ep))
                if length:
                    self.cpl_free = (ring_pos + length) & self.ptr_mask["cpl"]
                    await FallingEdge(dut.clk)
                    dut.cpl_free_ptr.value = self.cpl_free

    async def wait_idle(self, limit=WATCHDOG):
        dut = self.dut
        quiet = 0
        for _ in range(limit):
            await RisingEdge(dut.clk)
            busy = (self.posted_jobs or self.cpl_jobs or self.retire_due or not value(dut.receive_empty))
            quiet = 0 if busy else quiet + 1
            if quiet > 40:
                return
        raise AssertionError(f"watchdog: receive side still busy after {limit} cycles")

    def check(self, expect, credits=True):
        got = self.got
        want_writes = [(a, n, [] if nw else p, nw, m) for a, n, p, nw, m in expect.writes]
        assert got["writes"] == want_writes, first_difference("writes", got["writes"], want_writes)
        assert got["intx"] == expect.intx, (got["intx"], expect.intx)
        assert got["reads"] == expect.reads, first_difference("reads", got["reads"], expect.reads)
        assert got["cpls"] == expect.cpls, first_difference("cpls", got["cpls"], expect.cpls)
        assert got["rejects"] == expect.rejects, (got["rejects"], expect.rejects)
        assert got["messages"] == expect.messages, (got["messages"], expect.messages)
        want_kinds = {kind for kind, _ in expect.errors}
        assert got["err_bits"] == want_kinds, (sorted(got["err_bits"]), sorted(want_kinds))
        remaining = iter(expect.errors)
        for entry in got["errors"]:
            assert any(entry == want for want in remaining), \
                f"error log {entry[0]} {entry[1]:032x} unexpected or out of arrival order"
        if credits:
            self.check_credits(expect)

    def check_credits(self, expect):
        """Every credit taken has come back: allocated is advertised plus all received."""
        dut = self.dut
        p_hdr, p_data, np_hdr, np_data = self.initial
        got = (value(dut.credit_p_hdr), value(dut.credit_p_data), value(dut.credit_np_hdr),
               value(dut.credit_np_data))
        want = ((p_hdr + expect.p_hdr) % 256, (p_data + expect.p_data) % 4096,
                (np_hdr + expect.np_hdr) % 256, (np_data + expect.np_data) % 4096)
        assert got == want, f"credits allocated {got}, want {want}"
        assert value(dut.credit_cpl_inf) == 3


def first_difference(name, got, want):
    for index, (a, b) in enumerate(zip(got, want)):
        if a != b:
            return f"{name}[{index}]: got {a} want {b}"
    return f"{name}: {len(got)} entries, want {len(want)}"


# TRAFFIC
def payload(rng, length):
    return [rng.getrandbits(32) for _ in range(length)]


def mwr(rng, length, address=None, **kw):
    if address is None:
        address = rng.randrange(0x1000_0000, 0x2000_0000) & ~0x3
        address -= ((address >> 2) & 0x3FF) + length > 1024 and (address & 0xFFF) or 0
    four = address >> 32 or rng.random() < 0.5
    tlp = Tlp(MWR64 if four else MWR32, length=length % 1024, address=address,
              first_be=0xF, last_be=0xF if length > 1 else 0, payload=payload(rng, length), **kw)
    return tlp


def mrd(rng, tag, length=16, **kw):
    address = rng.randrange(0x1000_0000, 0x2000_0000) & ~0xFFF
    return Tlp(MRD64 if rng.random() < 0.5 else MRD32, length=length, address=address, tag=tag,
               first_be=0xF, last_be=0xF if length > 1 else 0, **kw)


def cpld(rng, tag, length, **kw):
    return Tlp(CPLD, length=length, tag=tag, completer_id=0x0200, requester_id=0,
               byte_count=4 * length, payload=payload(rng, length), **kw)


def random_traffic(rng, count, tags, verdict_p=0.1, td_p=0.1):
    packets = []
    free_tags = list(tags)
    for _ in range(count):
        roll = rng.random()
        if roll < 0.40:
            tlp = mwr(rng, rng.choice([1, 2, 3, 4, 7, 8, 16, 31, 32]))
        elif roll < 0.55:
            tlp = mrd(rng, rng.randrange(256))
        elif roll < 0.78 and free_tags:
            tag = free_tags.pop(0)
            free_tags.append(tag)
            tlp = cpld(rng, tag, rng.choice([1, 2, 4, 8, 16, 32]), ro=int(rng.random() < 0.3))
        elif roll < 0.80:
            tlp = cpld(rng, 1000 + rng.randrange(20), 2)
        elif roll < 0.85:
            tlp = Tlp(MSG_LOCAL, length=0, msg_code=0x20 + rng.randrange(8))
        elif roll < 0.88:
            tlp = Tlp(MSG_ROOT, length=0, msg_code=rng.choice([0x30, 0x31, 0x33]),
                      requester_id=rng.randrange(1 << 16))
        else:
            tlp = mwr(rng, rng.choice([1, 5, 12]))
        if rng.random() < td_p:
            tlp.td = 1
            tlp.digest_bad = rng.random() < 0.3
        verdict = GOOD
        if rng.random() < verdict_p:
            verdict = rng.choice([BAD, DUPLICATE, NULLIFIED])
        packets.append(Packet(tlp, verdict, gap=rng.choice([0, 0, 0, 0, 1, 2, 5])))
    return packets


# TESTS
async def random_mix(dut, seed, settings, count, ready_p):
    rng = random.Random(seed)
    tags = list(range(0, 200))
    rng.shuffle(tags)
    bench = RxBench(dut, settings, rng, expected_tags=tags, write_ready_p=ready_p,
                    read_ready_p=ready_p, cpl_ready_p=ready_p, reject_ready_p=ready_p)
    await bench.start()
    packets = random_traffic(rng, count, tags)
    await bench.send(pack(packets, rng, idle_beat_p=0.1))
    await bench.wait_idle()
    bench.check(expect_all(packets, settings, bench.expected_tags))


@cocotb.test(timeout_time=48, timeout_unit="us")
async def test_random_mix(dut):
    """Random class mix and packing, bad verdicts rolled back, random backpressure."""
    await random_mix(dut, 1, Settings(), 2000, 0.9)


@cocotb.test(timeout_time=40, timeout_unit="us")
async def test_random_mix_slow_consumers(dut):
    """The same at MPS 128 with ECRC checking off and consumers ready a third of the time."""
    await random_mix(dut, 11, Settings(max_payload=0, ecrc_check_enable=0), 1500, 0.35)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_three_headers_per_beat(dut):
    """A straddling header and two new ones complete in one beat, for every class mix."""
    rng = random.Random(2)
    settings = Settings()
    bench = RxBench(dut, settings, rng, expected_tags=range(256))
    await bench.start()

    def make(kind, tag, position):
        if kind == "P":
            return mwr(rng, 1, address=0x1000_0000 + 0x40 * tag) if position != 2 else \
                mwr(rng, 1, address=0x1_0000_0000 + 0x40 * tag)
        if kind == "NP":
            return Tlp(MRD32 if position != 2 else MRD64, length=1, tag=tag,
                       address=0x2000_0000 + 0x40 * tag)
        return cpld(rng, tag, 1)

    packets = []
    tag = 0
    classes = ("P", "NP", "CPL")
    for first in classes:
        for second in classes:
            for third in classes:
                a, b, c = (make(first, tag, 0), make(second, tag + 1, 1), make(third, tag + 2, 2))
                tag += 3
                a_dws = len(a.tlp_dws())
                b_dws = len(b.tlp_dws())
                c_header = 4 if c.four_dw else 3
                # a's framing at DW 14 of a fresh beat, c's header ending at DW 15 of the next
                c_framing = 15 - c_header
                gap_c = c_framing - (a_dws - 1 + 1 + b_dws + 2)
                assert gap_c >= 0
                packets += [Packet(a, align=14), Packet(b), Packet(c, gap=gap_c)]
    await bench.send(pack(packets))
    await bench.wait_idle()
    bench.check(expect_all(packets, settings, bench.expected_tags))
    assert bench.max_lookups == 3, bench.max_lookups


@cocotb.test(timeout_time=25, timeout_unit="us")
async def test_rollback_ring_full(dut):
    """Posted ring full of committed data with AXI stalled, then duplicates and bad TLPs."""
    rng = random.Random(3)
    settings = Settings(max_payload=2)
    bench = RxBench(dut, settings, rng)
    bench.hold["write"] = True
    await bench.start()
    # 127 headers and 8128 of the 8192 ring DWs committed, then 128-DW TLPs that never fit
    packets = [Packet(mwr(rng, 64)) for _ in range(127)]
    for _ in range(40):
        packets.append(Packet(mwr(rng, 128), verdict=rng.choice([BAD, DUPLICATE, NULLIFIED])))
    await bench.send(pack(packets, rng))
    for _ in range(200):
        await RisingEdge(dut.clk)
    bench.hold["write"] = False
    await bench.wait_idle()
    # and traffic afterwards lands in the freed space
    more = [Packet(mwr(rng, 32)) for _ in range(40)]
    await bench.send(pack(more, rng))
    await bench.wait_idle()
    bench.check(expect_all(packets + more, settings, set()))


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_completions_two_per_beat(dut):
    """256 one-DW completions, two per beat, in random tag order."""
    rng = random.Random(4)
    settings = Settings()
    tags = list(range(256))
    rng.shuffle(tags)
    bench = RxBench(dut, settings, rng, expected_tags=tags, cpl_ready_p=0.7)
    await bench.start()
    packets = [Packet(cpld(rng, tag, 1)) for tag in tags]
    beats = pack(packets)
    assert max(len(beat.stop) for beat in beats) == 2
    await bench.send(beats)
    await bench.wait_idle()
    bench.check(expect_all(packets, settings, bench.expected_tags))


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_malformed_and_unsupported(dut):
    """Malformed, unsupported, poisoned, ECRC and message cases with their reports."""
    rng = random.Random(5)
    settings = Settings(max_payload=0)
    bench = RxBench(dut, settings, rng, expected_tags={7, 8, 9})
    await bench.start()
    tlps = [
        mwr(rng, 64),                                         # over MPS of 128 bytes
        mwr(rng, 8, address=0x1000_0FF0),                     # crosses 4 KB
        Tlp(MWR32, length=2, address=0x1000_0000, first_be=0xF, last_be=0, payload=payload(rng, 2)),
        Tlp(MWR32, length=1, address=0x1000_0040, tc=1, payload=payload(rng, 1)),
        Tlp(UNKNOWN_TYPE, length=0, address=0),
        Tlp(CFGRD0, length=1, tag=0x11, requester_id=0x0300),
        Tlp(IORD, length=1, tag=0x12, requester_id=0x0300),
        Tlp(IOWR, length=1, tag=0x13, requester_id=0x0300, payload=payload(rng, 1)),
        Tlp(CFGWR0, length=1, tag=0x14, requester_id=0x0300, payload=payload(rng, 1)),
        Tlp(MRDLK32, length=1, tag=0x15, address=0x1000_0000),
        mwr(rng, 4, address=0xC000_1000),                     # own memory window
        mwr(rng, 4, address=0x40_0000_2000),                  # own prefetchable window
        Tlp(MRD32, length=1, tag=0x16, address=0xC000_0040),  # read of own window
        mwr(rng, 4, ep=1),                                    # poisoned write
        Tlp(MRD32, length=1, tag=0x17, address=0x1000_0000, ep=1),
        Tlp(MSG_ROOT, length=0, msg_code=0x18),               # PM_PME, not supported
        Tlp(MSG_ROOT, length=0, msg_code=0x30, requester_id=0x0401),
        Tlp(MSG_ROOT, length=0, msg_code=0x31, requester_id=0x0402),
        Tlp(MSG_ROOT, length=0, msg_code=0x33, requester_id=0x0403),
        mwr(rng, 4, td=1),                                    # good digest
        mwr(rng, 4, td=1, digest_bad=True),
        cpld(rng, 7, 2, td=1, digest_bad=True),
        cpld(rng, 8, 2, ep=1),
        cpld(rng, 99, 2),                                     # unexpected
        Tlp(MRD64, length=4, tag=0x18, address=0x1_0000_0000, td=1, digest_bad=True),
        Tlp(MSG_LOCAL, length=0, msg_code=0x21, td=1, digest_bad=True),
        Tlp(CPL, length=0, tag=9, status=1, completer_id=0x200),
    ]
    short = mwr(rng, 4)
    long = mwr(rng, 4)
    long.extra_dws = 2
    packets = [Packet(tlp) for tlp in tlps] + [Packet(short, drop_payload_dws=1), Packet(long)]
    await bench.send(pack(packets, rng))
    await bench.wait_idle()
    bench.check(expect_all(packets, settings, bench.expected_tags))
    # bus mastering off turns device writes and reads into unsupported requests
    bench.got = {key: ([] if isinstance(item, list) else set()) for key, item in bench.got.items()}
    dut.bus_master_enable.value = 0
    settings.bus_master_enable = 0
    more = [Packet(mwr(rng, 2)), Packet(mrd(rng, 0x20, 1)), Packet(Tlp(MSG_LOCAL, msg_code=0x24))]
    await bench.send(pack(more, rng))
    await bench.wait_idle()
    expect = expect_all(more, settings, set())
    bench.check(expect, credits=False)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_credit_overflow(dut):
    """A posted TLP past the advertised header credits is a receiver overflow."""
    rng = random.Random(6)
    settings = Settings()
    bench = RxBench(dut, settings, rng)
    bench.hold["write"] = True
    await bench.start()
    # one header credit comes back when the first write reaches the held write port
    packets = [Packet(mwr(rng, 1)) for _ in range(P_HDR + 2)]
    await bench.send(pack(packets, rng), respect_credits=False)
    for _ in range(100):
        await RisingEdge(dut.clk)
    assert ERR_RX_OVERFLOW in bench.got["err_bits"]
    assert value(dut.credit_p_hdr) == (P_HDR + 2) % 256, value(dut.credit_p_hdr)
    bench.hold["write"] = False
    await bench.wait_idle()
    assert len(bench.got["writes"]) == P_HDR + 1
    assert value(dut.credit_p_hdr) == (P_HDR + P_HDR + 2) % 256


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_completion_latency(dut):
    """A one-beat completion leaves lrc_order four cycles after the beat with its verdict."""
    rng = random.Random(7)
    settings = Settings()
    bench = RxBench(dut, settings, rng, expected_tags={5}, cpl_ready_p=1.0)
    await bench.start()
    beats = pack([Packet(cpld(rng, 5, 4), align=0)])
    beats = [beat for beat in beats if beat.start or beat.stop]
    assert len(beats) == 1
    await bench.send(beats)
    # send() leaves the beat in the cycle before this falling edge
    for cycle in range(1, 10):
        await ReadOnly()
        if value(dut.cpl_release_valid):
            break
        await FallingEdge(dut.clk)
    assert cycle == 4 + DL_RX_STAGE, f"completion released {cycle} cycles after its verdict beat"
    await bench.wait_idle()
    bench.check(expect_all([Packet(cpld(random.Random(7), 5, 4))], settings, {5}), credits=False)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_drain_and_link_reset(dut):
    """Drain in mid-traffic drops what is queued, link reset restores credits and rings."""
    rng = random.Random(8)
    settings = Settings()
    tags = list(range(64))
    bench = RxBench(dut, settings, rng, expected_tags=tags)
    bench.hold["write"] = True
    bench.hold["cpl"] = True
    await bench.start()
    first = random_traffic(rng, 60, tags[:32], verdict_p=0.0, td_p=0.0)
    await bench.send(pack(first, rng))
    for _ in range(20):
        await RisingEdge(dut.clk)
    dut.drain_drain.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert not value(dut.write_valid) and not value(dut.cpl_release_valid)
    assert value(dut.receive_empty), "queues not empty under drain"
    await FallingEdge(dut.clk)
    dut.drain_link_reset.value = 1
    dut.posted_free_ptr.value = 0
    dut.cpl_free_ptr.value = 0
    await FallingEdge(dut.clk)
    dut.drain_link_reset.value = 0
    dut.drain_drain.value = 0
    # the unit registers the drain at its input
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert value(dut.credit_p_hdr) == P_HDR and value(dut.credit_p_data) == P_DATA
    assert value(dut.credit_np_hdr) == NP_HDR and value(dut.credit_np_data) == NP_DATA
    # the device side restarts its counters too
    await FallingEdge(dut.clk)
    bench.got = {key: ([] if isinstance(item, list) else set()) for key, item in bench.got.items()}
    bench.posted_jobs.clear()
    bench.cpl_jobs.clear()
    bench.retire_due.clear()
    bench.consumed = [0, 0, 0, 0]
    bench.next_posted_pos = 0
    bench.hold["write"] = False
    bench.hold["cpl"] = False
    second = random_traffic(rng, 120, tags[32:], verdict_p=0.1, td_p=0.1)
    await bench.send(pack(second, rng))
    await bench.wait_idle()
    bench.check(expect_all(second, settings, bench.expected_tags))


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_data_credit_overflow(dut):
    """Posted payload past the advertised data credits is a receiver overflow."""
    rng = random.Random(7)
    settings = Settings(max_payload=2)
    bench = RxBench(dut, settings, rng)
    bench.hold["write"] = True
    await bench.start()
    # 512-byte writes take 32 data credits each, well inside the header credits,
    # and the last one is the first that no longer fits
    packets = [Packet(mwr(rng, 128)) for _ in range(P_DATA // 32 + 1)]
    await bench.send(pack(packets, rng), respect_credits=False)
    for _ in range(100):
        await RisingEdge(dut.clk)
    assert ERR_RX_OVERFLOW in bench.got["err_bits"]
    bench.hold["write"] = False
    await bench.wait_idle()
    assert len(bench.got["writes"]) == P_DATA // 32, len(bench.got["writes"])


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_data_return_full(dut):
    """Popped writes whose ring data is not freed fill the 64-entry data credit FIFO exactly."""
    rng = random.Random(17)
    settings = Settings()
    bench = RxBench(dut, settings, rng, write_ready_p=1.0)
    bench.ring_hold["posted"] = True
    await bench.start()
    packets = [Packet(mwr(rng, 1)) for _ in range(80)]
    await bench.send(pack(packets, rng))
    for _ in range(200):
        await RisingEdge(dut.clk)
    assert len(bench.all_jobs) == 64, f"{len(bench.all_jobs)} writes left with the ring held"
    bench.ring_hold["posted"] = False
    await bench.wait_idle()
    bench.check(expect_all(packets, settings, bench.expected_tags))


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_completion_ring_full(dut):
    """Expected completions past the completion ring's space less its last line are dropped."""
    rng = random.Random(9)
    settings = Settings(max_payload=1)
    tags = list(range(141))
    bench = RxBench(dut, settings, rng, expected_tags=tags)
    bench.hold["cpl"] = True
    await bench.start()
    # 127 x 64 + 12 x 4 DWs fill the 8192-DW ring to one line short of full, the last two fit
    # in no space and end in the beat whose append the ring refuses
    packets = [Packet(cpld(rng, tag, 64)) for tag in tags[:127]]
    packets += [Packet(cpld(rng, tag, 4)) for tag in tags[127:139]]
    packets += [Packet(cpld(rng, tag, 4), align=0) for tag in tags[139:]]
    assert 127 * 64 + 12 * 4 == RING_DWS - 16
    await bench.send(pack(packets, rng))
    for _ in range(50):
        await RisingEdge(dut.clk)
    bench.hold["cpl"] = False
    await bench.wait_idle()
    expect = expect_all(packets[:139], settings, bench.expected_tags)
    expect.errors += [(ERR_RX_OVERFLOW, packet.tlp.header_wire()) for packet in packets[139:]]
    bench.check(expect, credits=False)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_intx_and_msi_order(dut):
    """DMA write, Assert_INTx, completion, MSI, Deassert_INTx through both units."""
    rng = random.Random(10)
    settings = Settings()
    bench = RxBench(dut, settings, rng, expected_tags={3}, write_ready_p=1.0, cpl_ready_p=1.0)
    await bench.start()
    packets = [Packet(mwr(rng, 16, address=0x1000_0000)),
               Packet(Tlp(MSG_LOCAL, length=0, msg_code=0x20)),
               Packet(cpld(rng, 3, 4)),
               Packet(Tlp(MWR32, length=1, address=settings.msi_base, payload=payload(rng, 1))),
               Packet(Tlp(MSG_LOCAL, length=0, msg_code=0x24))]
    await bench.send(pack(packets))
    await bench.wait_idle()
    bench.check(expect_all(packets, settings, {3}), credits=False)
    when = {}
    for cycle, kind, detail in bench.events:
        when[(kind, detail)] = cycle
    write_retired = when[("retire", 0)]
    msi_retired = when[("retire", 1)]
    assert when[("intx", 0x20)] > write_retired, bench.events
    assert when[("cpl", 3)] > write_retired, bench.events
    assert when[("write", settings.msi_base)] > when[("intx", 0x20)], bench.events
    assert when[("intx", 0x24)] > msi_retired, bench.events


def seen_mask(packet):
    received = len(packet.tlp.tlp_dws()) - packet.drop_payload_dws
    return (1 << (32 * min(received, len(packet.tlp.header_dws_be())))) - 1


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_short_header(dut):
    """TLPs that end with a good verdict before their header is complete are malformed."""
    rng = random.Random(12)
    settings = Settings()
    bench = RxBench(dut, settings, rng, expected_tags={0x32})
    await bench.start()
    # each short TLP is the only failing one of its beat, so each is logged
    short = [
        Packet(Tlp(MRD32, length=1, tag=0x30, address=0x1000_0100), drop_payload_dws=1, align=0),
        Packet(Tlp(MWR64, length=1, address=0x1_0000_0040, payload=payload(rng, 1)),
               drop_payload_dws=2, align=0),
        Packet(cpld(rng, 0x32, 2), drop_payload_dws=3, align=0),
        Packet(Tlp(MRD64, length=1, tag=0x33, address=0x1_0000_0080), drop_payload_dws=1, align=14),
    ]
    packets = []
    for index, packet in enumerate(short):
        packets += [packet, Packet(mwr(rng, 4)), Packet(mrd(rng, 0x40 + index, 1))]
    packets.append(Packet(cpld(rng, 0x32, 2)))
    await bench.send(pack(packets))
    await bench.wait_idle()

    # short TLPs log only the header DWs that arrived
    logged = bench.got["errors"]
    bench.got["errors"] = []
    expect = expect_all(packets, settings, bench.expected_tags)
    bench.check(expect)
    assert all(kind == ERR_MALFORMED for kind, _ in expect.errors), expect.errors
    assert len(logged) == len(short), [(kind, hex(hdr)) for kind, hdr in logged]
    for packet, (kind, hdr) in zip(short, logged):
        mask = seen_mask(packet)
        assert kind == ERR_MALFORMED, kind
        assert hdr & mask == packet.tlp.header_wire() & mask, f"logged {hdr:032x}"


@cocotb.test(timeout_time=25, timeout_unit="us")
async def test_payload_free_segment_at_refused_append(dut):
    """A write whose last beat holds only its LCRC commits while the next TLP's append is refused."""
    rng = random.Random(13)
    settings = Settings(max_payload=2)
    bench = RxBench(dut, settings, rng)
    bench.hold["write"] = True
    await bench.start()

    # 125 x 64 + 52 + 124 = 8176 DWs fill the posted ring to one line short of full, which is
    # also the last posted data credit
    packets = [Packet(mwr(rng, 64)) for _ in range(125)] + [Packet(mwr(rng, 52))]
    last = Tlp(MWR32, length=124, address=0x1000_0000, last_be=0xF, payload=payload(rng, 124))
    packets.append(Packet(last, align=0))
    assert 125 * 64 + 52 + 124 == P_DATA * 4 == RING_DWS - 16

    # framing at DW 0 puts the last payload DW at DW 15, so the next beat carries only the LCRC,
    # and the bad write after it starts at DW 1 with 11 payload DWs that cannot fit
    refused = Tlp(MWR32, length=128, address=0x1100_0000, last_be=0xF, payload=payload(rng, 128))
    packets.append(Packet(refused, verdict=BAD))
    beats = pack(packets)
    carry = [beat for beat in beats if beat.packets and beat.packets[0].tlp is refused]
    assert len(carry) == 1 and carry[0].stop == [0] and carry[0].start == [1]

    await bench.send(beats)
    for _ in range(100):
        await RisingEdge(dut.clk)
    bench.hold["write"] = False
    await bench.wait_idle()

    more = [Packet(mwr(rng, rng.choice([1, 16, 33]))) for _ in range(24)]
    await bench.send(pack(more, rng))
    await bench.wait_idle()
    bench.check(expect_all(packets + more, settings, set()))


def read_enables(rng, length, address):
    """Legal byte enables of a memory read: any first BE for one DW, contiguous ones otherwise."""
    if length == 1:
        return rng.randrange(16), 0
    if length == 2 and address % 8 == 0 and rng.random() < 0.5:
        return rng.randrange(1, 16), rng.randrange(1, 16)
    return rng.choice([0xF, 0xE, 0xC, 0x8]), rng.choice([0x1, 0x3, 0x7, 0xF])


@cocotb.test(timeout_time=25, timeout_unit="us")
async def test_failed_request_fields(dut):
    """UR and CA completions carry the Byte Count and Lower Address of their request type."""
    rng = random.Random(14)
    settings = Settings(max_payload=0)
    bench = RxBench(dut, settings, rng, reject_ready_p=0.6)
    await bench.start()
    window = settings.bridge_mem_base
    tlps = []
    # reads of the own memory window, every length class and enable pattern, and the extremes
    for tag in range(96):
        length = rng.choice([1, 1, 1, 2, 2, 3, 5, 16, 31, 64, 200])
        address = window + rng.randrange(0, 0x1000 - 4 * length + 1, 4) + 0x1000 * rng.randrange(16)
        first_be, last_be = read_enables(rng, length, address)
        fmt = MRD64 if rng.random() < 0.3 else MRD32
        tlps.append(Tlp(fmt, length=length, tag=tag, address=address, first_be=first_be,
                        last_be=last_be, ep=int(rng.random() < 0.2)))
    tlps += [
        Tlp(MRD32, length=0, tag=0x60, address=window + 0x2000, first_be=0xF, last_be=0xF),
        Tlp(MRD32, length=0, tag=0x61, address=window + 0x3000, first_be=0xE, last_be=0x1),
        Tlp(MRD32, length=1, tag=0x62, address=window + 0x7C, first_be=0x0),
        Tlp(MRD32, length=1, tag=0x63, address=window + 0x44, first_be=0x9),
        Tlp(MRD32, length=1, tag=0x64, address=window + 0x48, first_be=0x8, td=1, digest_bad=True),
        Tlp(MRD32, length=4, tag=0x65, address=0x1000_0074, first_be=0xC, last_be=0x3, td=1,
            digest_bad=True),
        Tlp(MRDLK32, length=2, tag=0x66, address=0x1000_0038, first_be=0x8, last_be=0x7),
        Tlp(MRDLK32, length=1, tag=0x67, address=0x1000_005C, first_be=0x6),
        Tlp(CFGRD0, length=1, tag=0x68, first_be=0x3),
        Tlp(CFGWR0, length=1, tag=0x69, first_be=0xC, payload=payload(rng, 1)),
        Tlp(IORD, length=1, tag=0x6A, address=0x0000_1004, first_be=0x2),
        Tlp(IOWR, length=1, tag=0x6B, address=0x0000_1008, first_be=0x8, payload=payload(rng, 1)),
        Tlp(IOWR, length=1, tag=0x6C, address=0x0000_100C, ep=1, payload=payload(rng, 1)),
    ]
    tag = 0x70
    for fmt, lengths in ((FETCHADD32, (1, 2)), (SWAP32, (1, 2)), (CAS32, (2, 4, 8))):
        for length in lengths:
            for four in (0, 0x20):
                address = 0x1000_0000 + 0x40 * tag
                tlps.append(Tlp(fmt | four, length=length, tag=tag, address=address, first_be=0,
                                last_be=0, payload=payload(rng, length)))
                tag += 1
    packets = [Packet(tlp, gap=rng.choice([0, 0, 1, 3])) for tlp in tlps]
    for packet in packets:
        action, _ = classify(packet.tlp, settings, set())
        assert action in ("reject_ur", "reject_ca"), (action, packet.tlp)
    await bench.send(pack(packets, rng, idle_beat_p=0.1))
    await bench.wait_idle()
    expect = expect_all(packets, settings, set())
    assert len(expect.rejects) == len(tlps)
    bench.check(expect)

    # spot values from the field rules, so a slip in the model cannot hide one in the design
    by_tag = {entry[0]: entry[3:5] for entry in bench.got["rejects"]}
    assert by_tag[0x60] == (0, 0x00), by_tag[0x60]          # 4096 bytes
    assert by_tag[0x61] == (4092, 0x01), by_tag[0x61]
    assert by_tag[0x62] == (1, 0x7C), by_tag[0x62]          # zero-length read
    assert by_tag[0x63] == (4, 0x44), by_tag[0x63]
    assert by_tag[0x64] == (1, 0x4B), by_tag[0x64]
    assert by_tag[0x65] == (12, 0x76), by_tag[0x65]
    assert by_tag[0x66] == (4, 0x3B), by_tag[0x66]
    assert by_tag[0x67] == (2, 0x5D), by_tag[0x67]
    for tag in range(0x68, 0x6D):
        assert by_tag[tag] == (4, 0), (hex(tag), by_tag[tag])
    sizes = [4, 4, 8, 8, 4, 4, 8, 8, 4, 4, 8, 8, 16, 16]
    for offset, size in enumerate(sizes):
        assert by_tag[0x70 + offset] == (size, 0), (hex(0x70 + offset), by_tag[0x70 + offset])


def failing_pair(rng, settings, index):
    """Two short TLPs that both fail."""
    window = settings.bridge_mem_base + 0x100 * index
    choices = [
        lambda tag: Tlp(UNKNOWN_TYPE, length=0, address=0, requester_id=0x0500 + tag),
        lambda tag: Tlp(MRD32, length=1, tag=tag, address=window, first_be=0x3),
        lambda tag: Tlp(CFGRD0, length=1, tag=tag, requester_id=0x0600 + tag),
        lambda tag: Tlp(MRD32, length=2, tag=tag, address=window + 8, ep=1, last_be=0xF),
        lambda tag: Tlp(MSG_ROOT, length=0, msg_code=0x18, requester_id=0x0700 + tag),
        lambda tag: Tlp(MRD32, length=1, tag=tag, address=0x1000_0040, td=1, digest_bad=True),
    ]
    first, second = rng.sample(choices, 2)
    return first(2 * index), second(2 * index + 1)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_two_failures_per_beat(dut):
    """Both failing TLPs of a beat are logged in arrival order, and a run of such beats follows the
    held-report rule."""
    rng = random.Random(15)
    settings = Settings()
    bench = RxBench(dut, settings, rng)
    await bench.start()

    # pairs apart: every header is logged
    apart = []
    for index in range(12):
        first, second = failing_pair(rng, settings, index)
        apart += [Packet(first, align=0), Packet(second), Packet(mwr(rng, 4), align=0),
                  Packet(mwr(rng, 4), align=0)]
    beats = pack(apart)
    assert all(len(beat.stop) <= 2 for beat in beats)
    await bench.send(beats)
    await bench.wait_idle()
    expect = expect_all(apart, settings, set())
    assert len(expect.errors) == 24
    assert bench.got["errors"] == expect.errors, [(k, hex(h)) for k, h in bench.got["errors"]]
    bench.check(expect)

    # pairs in back-to-back beats, then pairs with one idle beat between them
    for spacing in (0, 1):
        bench.got = {key: ([] if isinstance(item, list) else set()) for key, item in bench.got.items()}
        run = []
        per_cycle = []
        for index in range(12, 20):
            first, second = failing_pair(rng, settings, index)
            run += [Packet(first, align=0), Packet(second)]
            expected = [classify(tlp, settings, set())[1] for tlp in (first, second)]
            per_cycle.append([(kind, tlp.header_wire()) for kind, tlp in zip(expected, (first, second))])
            per_cycle += [[]] * spacing
        beats = [beat for beat in pack(run) if beat.start or beat.stop]
        assert len(beats) == 8 and all(len(beat.stop) == 2 for beat in beats)
        if spacing:
            beats = [item for beat in beats for item in (beat, type(beat)(valid=0))]
        await bench.send(beats)
        await bench.wait_idle()
        expect = expect_all(run, settings, set())
        logged = error_reports(per_cycle)
        assert len(logged) == (9 if spacing == 0 else 16), len(logged)
        assert bench.got["errors"] == logged, [(k, hex(h)) for k, h in bench.got["errors"]]
        bench.check(expect, credits=False)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_th_read_enables(dut):
    """Memory reads with TH set carry ST[7:0] in the byte-enable field and are read whole."""
    rng = random.Random(16)
    settings = Settings(max_payload=0)
    bench = RxBench(dut, settings, rng)
    await bench.start()
    window = settings.bridge_mem_base
    tlps = []
    # ST values that the byte-enable rules would take as malformed or as a narrower read
    steering = [0x10, 0xF0, 0x0F, 0x30, 0x00, 0x81, 0x5A, 0xC3]
    tag = 0
    for fmt in (MRD32, MRD64):
        for length in (1, 2, 3, 16, 0):
            for inside in (True, False):
                st = steering[tag % len(steering)]
                base = window if inside else 0x1000_0000
                address = base + 0x1000 * (tag % 4) + (0x40 + 4 * (tag % 3) if length != 0 else 0)
                tlps.append(Tlp(fmt, length=length, tag=tag, address=address, th=1,
                                first_be=st & 0xF, last_be=st >> 4))
                tag += 1
    packets = [Packet(tlp, gap=rng.choice([0, 0, 1, 2])) for tlp in tlps]
    for packet in packets:
        action, _ = classify(packet.tlp, settings, set())
        assert action in ("read", "reject_ur"), (action, packet.tlp)
    await bench.send(pack(packets, rng))
    await bench.wait_idle()
    bench.check(expect_all(packets, settings, set()))

    # reads are forwarded with the implied enables, whole DWs from the first to the last
    inside = [tlp for tlp in tlps if tlp.address >= window]
    outside = [tlp for tlp in tlps if tlp.address < window]
    assert len(bench.read_enables) == len(outside)
    for tlp, enables in zip(outside, bench.read_enables):
        assert enables == (0xF, 0 if tlp.length_dw == 1 else 0xF), (hex(tlp.tag), enables)

    # a failed read covers its whole length from the DW address
    by_tag = {entry[0]: entry[3:5] for entry in bench.got["rejects"]}
    assert sorted(by_tag) == sorted(tlp.tag for tlp in inside)
    for tlp in inside:
        count = (4 * tlp.length_dw) % 4096
        assert by_tag[tlp.tag] == (count, tlp.address & 0x7C), (hex(tlp.tag), by_tag[tlp.tag])


# CREDITS PAST THE ADVERTISED LIMITS
async def stretches(bench, name, rng, until, hold_cycles, ready_cycles):
    """Hold a consumer in random stretches until the event is set, then let it run."""
    while not until.is_set():
        bench.hold[name] = True
        await ClockCycles(bench.dut.clk, rng.randint(*hold_cycles))
        bench.hold[name] = False
        await ClockCycles(bench.dut.clk, rng.randint(*ready_cycles))


def record(packet, settings):
    """The one entry a kept TLP leaves at the consumer side, as (list name, entry)."""
    expect = expect_all([packet], settings, set())
    for name in ("writes", "reads", "rejects"):
        entries = getattr(expect, name)
        if entries:
            return name, entries[0]
    raise AssertionError(f"no consumer entry for {packet.tlp}")


def check_overflow(bench, packets, settings, received):
    """TLPs sent within the advertised credits arrive once and in order, the others may be dropped
    as receiver overflows, and the credits of every TLP received so far have come back."""
    missing = []
    for packet in packets:
        name, entry = record(packet, settings)
        want = entry if name != "writes" else entry[:2] + ([] if entry[3] else entry[2],) + entry[3:]
        if want not in bench.got[name]:
            missing.append(packet)
    late = [hex(packet.tlp.address) for packet in missing if bench.within[id(packet)]]
    assert not late, f"TLPs within the advertised credits never arrived: {late}"
    assert missing, "no TLP exceeded the credits"
    expect = expect_all([packet for packet in packets if packet not in missing], settings, set())
    expect.errors = []
    for packet in packets:
        if packet in missing:
            expect.errors.append((ERR_RX_OVERFLOW, packet.tlp.header_wire()))
        else:
            expect.errors += expect_all([packet], settings, set()).errors
    bench.check(expect, credits=False)
    bench.check_credits(expect_all(received, settings, set()))
    return len(missing)


@cocotb.test(timeout_time=60, timeout_unit="us")
async def test_posted_overflow_continues(dut):
    """Writes sent past the posted header and data credits are dropped, every write within them
    is written once and in order, while the write port stalls in stretches."""
    rng = random.Random(18)
    settings = Settings(max_payload=2)
    bench = RxBench(dut, settings, rng, write_ready_p=1.0)
    await bench.start()
    p_hdr, p_data, _, _ = bench.initial
    received = []
    # short writes run out of header credits, long ones out of data credits
    for lengths, count, hold in (((1, 2), 300, (20, 120)), ((64, 128), p_data // 12 + 40, (50, 400))):
        bench.got = {key: ([] if isinstance(item, list) else set()) for key, item in bench.got.items()}
        done = cocotb.triggers.Event()
        holder = cocotb.start_soon(stretches(bench, "write", rng, done, hold, (4, 40)))
        packets = [Packet(mwr(rng, rng.choice(lengths)), gap=rng.choice([0, 0, 0, 1, 9]))
                   for _ in range(count)]
        await bench.send(pack(packets, rng, idle_beat_p=0.05), respect_credits=False)
        done.set()
        await holder
        bench.hold["write"] = False
        await bench.wait_idle()
        received += packets
        dropped = check_overflow(bench, packets, settings, received)
        dut._log.info(f"{dropped} of {count} writes of {lengths} DWs dropped past "
                      f"{p_hdr} header and {p_data} data credits")


@cocotb.test(timeout_time=60, timeout_unit="us")
async def test_np_overflow_continues(dut):
    """Reads and I/O writes sent past the NP header and data credits are dropped, every request
    within them is answered once and in order, while both consumers stall in stretches."""
    rng = random.Random(19)
    settings = Settings()
    bench = RxBench(dut, settings, rng, read_ready_p=1.0, reject_ready_p=1.0)
    await bench.start()
    done = cocotb.triggers.Event()
    holders = [cocotb.start_soon(stretches(bench, name, rng, done, (30, 300), (4, 30)))
               for name in ("read", "reject")]
    packets = []
    for tag in range(400):
        if rng.random() < 0.6:
            tlp = Tlp(MRD32, length=rng.choice([1, 16, 64]), tag=tag, address=0x1000_0000 + 0x1000 * tag,
                      first_be=0xF, last_be=0xF)
            if tlp.length == 1:
                tlp.last_be = 0
        else:
            tlp = Tlp(IOWR, length=1, tag=tag, address=0x1000 + 4 * tag, first_be=0xF,
                      payload=payload(rng, 1))
        packets.append(Packet(tlp, gap=rng.choice([0, 0, 0, 2, 11])))
    await bench.send(pack(packets, rng, idle_beat_p=0.05), respect_credits=False)
    done.set()
    for holder in holders:
        await holder
    bench.hold["read"] = False
    bench.hold["reject"] = False
    await bench.wait_idle()
    dropped = check_overflow(bench, packets, settings, packets)
    dut._log.info(f"{dropped} of {len(packets)} NP requests dropped past {bench.initial[2]} header and "
                  f"{bench.initial[3]} data credits")


@cocotb.test(timeout_time=10, timeout_unit="us")
async def test_advertised_credits(dut):
    """After reset the unit advertises what its queues and posted ring hold."""
    rng = random.Random(20)
    bench = RxBench(dut, Settings(), rng)
    await bench.start()
    await FallingEdge(dut.clk)
    got = (value(dut.credit_p_hdr), value(dut.credit_p_data), value(dut.credit_np_hdr),
           value(dut.credit_np_data))
    assert got == bench.initial, f"advertised {got}, the {bench.config} holds {bench.initial}"
    assert value(dut.credit_cpl_inf) == 3


@cocotb.test(timeout_time=40, timeout_unit="us")
async def test_reads_within_credits(dut):
    """60 reads of 256 bytes sent as the NP credits allow all reach the read port in order."""
    rng = random.Random(21)
    settings = Settings()
    bench = RxBench(dut, settings, rng, read_ready_p=0.2)
    await bench.start()
    packets = [Packet(Tlp(MRD32, length=64, tag=tag, address=0x1000_0000 + 0x100 * tag, first_be=0xF,
                          last_be=0xF)) for tag in range(60)]
    await bench.send(pack(packets, rng))
    await bench.wait_idle()
    bench.check(expect_all(packets, settings, set()))


@cocotb.test(timeout_time=40, timeout_unit="us")
async def test_writes_within_credits(dut):
    """A stream of 4-byte writes sent as the posted credits allow is written in order while the
    write port stalls in stretches."""
    rng = random.Random(22)
    settings = Settings()
    bench = RxBench(dut, settings, rng, write_ready_p=1.0)
    await bench.start()
    done = cocotb.triggers.Event()
    holder = cocotb.start_soon(stretches(bench, "write", rng, done, (10, 200), (2, 30)))
    packets = [Packet(mwr(rng, 1)) for _ in range(600)]
    await bench.send(pack(packets, rng))
    done.set()
    await holder
    bench.hold["write"] = False
    await bench.wait_idle()
    bench.check(expect_all(packets, settings, set()))


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_wide_atomic_credits(dut):
    """AtomicOps whose length takes up to every NP data credit are answered with UR and give all
    their data credits back."""
    rng = random.Random(23)
    settings = Settings()
    bench = RxBench(dut, settings, rng, reject_ready_p=0.5)
    await bench.start()
    packets = []
    for tag, (fmt, length) in enumerate([(FETCHADD32, 16), (SWAP32, 32), (CAS32, 64), (FETCHADD32, 3),
                                         (CAS32, 12), (SWAP32, 64)] * 4):
        # each starts a fresh beat, so the credit wait never holds back the end of the one before
        packets.append(Packet(Tlp(fmt, length=length, tag=tag, address=0x1000_0000 + 0x100 * tag,
                                  first_be=0, last_be=0, payload=payload(rng, length)), align=0))
    await bench.send(pack(packets, rng))
    await bench.wait_idle()
    expect = expect_all(packets, settings, set())
    assert len(expect.rejects) == len(packets)
    bench.check(expect)
