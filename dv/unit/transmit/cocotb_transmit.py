"""Tests of lrc_tx_tl and lrc_axi_in together, checked against the reference rules."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from unit.transmit.transmit_env import DL_ACTIVE, Env
from unit.transmit.transmit_model import (AXI_DECERR, AXI_SLVERR, CPL_CA, CPL_UR, ERR_COMPLETER_ABORT, ERR_FC_PROTOCOL,
                                          ERR_UNCORRECTABLE_INT, FT_CFGWR0, FT_CPL, FT_MRD32, Header,
                                          check_read_completions, credit_fits, data_credits, length_dw,
                                          write_byte_mask)

REQUESTER = 0x0010


def cpu_read(tag, address=0x1000, length=1, **extra):
    return Header(fmt_type=FT_MRD32, length=length, requester_id=REQUESTER, tag=tag, first_be=0xF,
                  last_be=0xF if length > 1 else 0, address=address, **extra)


def ur_completion(tag, ro=0, ido=0):
    return Header(fmt_type=FT_CPL, requester_id=0x0300, completer_id=REQUESTER, tag=tag, status=CPL_UR,
                  byte_count=4, ro=ro, ido=ido)


def check_order(env):
    """Every NP and Cpl left behind the posted TLPs accepted before it, unless RO let a Cpl pass."""
    kinds = [env.kind_of(t.hdr) for t in env.sink.tlps]
    for tlp in env.sink.tlps:
        kind = env.kind_of(tlp.hdr)
        if kind == "p" or (kind == "cpl" and tlp.hdr.status != CPL_UR):
            continue
        source = env.np.accepted if kind == "np" else env.cpl.accepted
        match = [t for t in source if t.hdr.tag == tlp.hdr.tag]
        assert match, f"unknown {kind} TLP {tlp.hdr}"
        origin = match[0]
        if kind == "cpl" and origin.hdr.ro:
            continue
        assert tlp.p_out_before >= origin.p_before, (kind, tlp.hdr, tlp.p_out_before, origin.p_before, kinds)


def check_stream(source_tlps, sent, kind):
    """Per class, TLPs leave in arrival order with their payload."""
    got = [t for t in sent if Env.kind_of(t.hdr) == kind]
    assert len(got) == len(source_tlps), (kind, len(got), len(source_tlps))
    for expected, actual in zip(source_tlps, got):
        assert actual.hdr.wire() == expected.hdr.wire(), (expected.hdr, actual.hdr)
        if kind == "p":
            assert actual.payload == expected.payload[:len(actual.payload)]
        assert not actual.bad


@cocotb.test()
async def cpu_traffic_and_round_robin(dut):
    """P, NP and UR completions with backpressure: order per class, stamps, fairness."""
    env = Env(dut, seed=11)
    env.sink.busy = 0.7
    await env.start()
    from unit.transmit.transmit_env import Tlp
    for index in range(60):
        length = env.rng.choice([1, 2, 7, 16, 17, 33, 64])
        hdr = env.posted_write(0x2000 + 0x100 * index, length, tag=0)
        env.p.queue.append(Tlp(hdr, env.rng.randbytes(4 * length), "p"))
        env.np.queue.append(Tlp(cpu_read(index), b"", "np"))
        env.cpl.queue.append(Tlp(ur_completion(index), b"", "cpl"))
    total = 180
    # np_sent follows the first beat of its TLP by a cycle
    await env.wait(lambda: len(env.sink.tlps) == total and len(env.sink.np_sent) == 60, 6000, "CPU traffic")
    check_stream(env.p.accepted, env.sink.tlps, "p")
    check_stream(env.np.accepted, env.sink.tlps, "np")
    check_stream(env.cpl.accepted, env.sink.tlps, "cpl")
    check_order(env)
    assert env.sink.np_sent == [t.hdr.tag for t in env.np.accepted]

    # fairness with every head ready: completions take every other turn
    env.sink.tlps.clear()
    env.sink.busy = 1.0
    env.limits = {"p": [0, 0], "np": [0, 0], "cpl": [0, 0]}
    env.infinite = 0
    await env.cycles(4)
    for index in range(20):
        env.p.queue.append(Tlp(env.posted_write(0x8000, 1), b"\x01\x02\x03\x04", "p"))
        env.np.queue.append(Tlp(cpu_read(100 + index), b"", "np"))
        env.cpl.queue.append(Tlp(ur_completion(100 + index, ro=1), b"", "cpl"))
    await env.cycles(60)
    assert not env.sink.tlps, "left without credit"
    env.infinite = 0x3F
    await env.wait(lambda: len(env.sink.tlps) == 60, 2000, "fairness traffic")
    kinds = [env.kind_of(t.hdr) for t in env.sink.tlps][:36]
    for position in range(0, 36, 2):
        pair = kinds[position:position + 2]
        assert "cpl" in pair and pair != ["cpl", "cpl"], kinds
    cpu = [k for k in kinds if k != "cpl"][:16]
    assert abs(cpu.count("p") - cpu.count("np")) <= 1, cpu


@cocotb.test()
async def credit_gating(dut):
    """Header and data credits per class, modular wrap, infinite, and no class blocking another."""
    from unit.transmit.transmit_env import Tlp
    env = Env(dut, seed=12)
    env.limits = {"p": [3, 8], "np": [2, 0], "cpl": [0, 0]}
    env.infinite = 0x08
    await env.start()
    # three headers and eight data credits, two per write of 8 DW
    for index in range(6):
        env.p.queue.append(Tlp(env.posted_write(0x4000 + 64 * index, 8), env.rng.randbytes(32), "p"))
    await env.cycles(80)
    sent = [t for t in env.sink.tlps if env.kind_of(t.hdr) == "p"]
    assert len(sent) == 3, len(sent)
    env.limits["p"] = [6, 12]
    await env.cycles(60)
    sent = [t for t in env.sink.tlps if env.kind_of(t.hdr) == "p"]
    assert len(sent) == 6, len(sent)

    # a class out of credit never blocks another: NP has no header credit left
    for index in range(4):
        env.np.queue.append(Tlp(cpu_read(index), b"", "np"))
    await env.cycles(40)
    assert len([t for t in env.sink.tlps if env.kind_of(t.hdr) == "np"]) == 2
    env.p.queue.append(Tlp(env.posted_write(0x5000, 4), env.rng.randbytes(16), "p"))
    env.limits["p"] = [7, 13]
    await env.cycles(40)
    assert len([t for t in env.sink.tlps if env.kind_of(t.hdr) == "p"]) == 7

    # completions have infinite credits here
    env.infinite = 0x38
    for index in range(3):
        env.cpl.queue.append(Tlp(ur_completion(index), b"", "cpl"))
    await env.cycles(40)
    assert len([t for t in env.sink.tlps if env.kind_of(t.hdr) == "cpl"]) == 3

    # header credits wrap at 256: the limit walks forward 40 credits at a time
    def np_sent():
        return len([t for t in env.sink.tlps if env.kind_of(t.hdr) == "np"])

    for index in range(300):
        env.np.queue.append(Tlp(cpu_read(10 + index % 200), b"", "np"))
    total = np_sent() + 2 + 300
    limit = 4
    while np_sent() < total:
        env.limits["np"][0] = limit & 0xFF
        allowed = min(total, max(n for n in range(limit + 1) if credit_fits(limit & 0xFF, (n - 1) & 0xFF, 1, 8)))
        await env.wait(lambda: np_sent() == allowed, 400, "reads under the header limit")
        await env.cycles(10)
        assert np_sent() == allowed, (np_sent(), limit)
        limit += 40
    assert total == len(env.np.accepted) == 304

    # data credits wrap at 4096: limits are raised in steps of at most 2048
    def p_sent():
        return len([t for t in env.sink.tlps if env.kind_of(t.hdr) == "p"])

    for index in range(17):
        env.p.queue.append(Tlp(env.posted_write(0x10000 + 4096 * index, 1024), env.rng.randbytes(4096), "p"))
    data_limit = 13 + 2000
    env.limits["p"] = [7 + 100, data_limit & 0xFFF]
    await env.wait(lambda: p_sent() == 7 + 7, 8000, "4 KB writes")
    await env.cycles(100)
    assert p_sent() == 7 + 7
    data_limit = 13 + 7 * 256 + 2048
    env.limits["p"][1] = data_limit & 0xFFF
    await env.wait(lambda: p_sent() == 7 + 15, 8000, "4 KB writes")
    await env.cycles(100)
    assert p_sent() == 7 + 15
    data_limit += 512
    env.limits["p"][1] = data_limit & 0xFFF
    await env.wait(lambda: p_sent() == 7 + 17, 3000, "last 4 KB writes")
    check_stream(env.p.accepted, env.sink.tlps, "p")
    assert data_credits(env.p.accepted[-1].hdr) == 256


@cocotb.test()
async def credit_exact_back_to_back(dut):
    """One-beat writes of one class granted in consecutive cycles stop exactly at the data limit."""
    from unit.transmit.transmit_env import Tlp
    env = Env(dut, seed=14)
    env.limits = {"p": [0, 10], "np": [0, 0], "cpl": [0, 0]}
    env.infinite = 0x01
    await env.start()
    # four credits a write, so two fit and the third must wait
    for index in range(6):
        env.p.queue.append(Tlp(env.posted_write(0x6000 + 64 * index, 16), env.rng.randbytes(64), "p"))
    await env.cycles(60)
    assert len(env.sink.tlps) == 2, len(env.sink.tlps)
    env.limits["p"] = [0, 22]
    await env.cycles(60)
    assert len(env.sink.tlps) == 5, len(env.sink.tlps)
    env.limits["p"] = [0, 26]
    await env.wait(lambda: len(env.sink.tlps) == 6, 200, "last write")
    check_stream(env.p.accepted, env.sink.tlps, "p")


@cocotb.test()
async def ordering_stamps(dut):
    """NP and Cpl wait for earlier P; RO lets a completion pass, IDO does not."""
    from unit.transmit.transmit_env import Tlp
    env = Env(dut, seed=13)
    env.limits = {"p": [0, 0], "np": [0, 0], "cpl": [0, 0]}
    env.infinite = 0x3C
    await env.start(relaxed=1)
    env.np.queue.append(Tlp(cpu_read(1), b"", "np"))
    env.cpl.queue.append(Tlp(ur_completion(1), b"", "cpl"))
    await env.cycles(20)
    assert len(env.sink.tlps) == 2, "requests with no earlier posted write must leave"
    env.p.queue.append(Tlp(env.posted_write(0x3000, 2), b"12345678", "p"))
    await env.cycles(10)
    env.np.queue.append(Tlp(cpu_read(2), b"", "np"))
    env.np.queue.append(Tlp(Header(fmt_type=FT_CFGWR0, length=1, requester_id=REQUESTER, tag=3, first_be=0xF),
                            b"\xaa\xbb\xcc\xdd", "np"))
    env.cpl.queue.append(Tlp(ur_completion(4, ro=1), b"", "cpl"))
    env.cpl.queue.append(Tlp(ur_completion(2), b"", "cpl"))
    env.cpl.queue.append(Tlp(ur_completion(3, ido=1), b"", "cpl"))
    await env.cycles(60)
    tags = [(env.kind_of(t.hdr), t.hdr.tag) for t in env.sink.tlps[2:]]
    assert tags == [("cpl", 4)], tags
    env.limits["p"] = [1, 1]
    await env.wait(lambda: len(env.sink.tlps) == 8, 200, "ordered release")
    check_order(env)
    kinds = [(env.kind_of(t.hdr), t.hdr.tag) for t in env.sink.tlps]
    assert kinds.index(("p", 0)) < kinds.index(("np", 2))
    assert kinds.index(("p", 0)) < kinds.index(("cpl", 3)), "IDO must not pass on transmit"
    assert kinds.index(("cpl", 4)) < kinds.index(("p", 0)), "RO completion should pass"
    cfg = [t for t in env.sink.tlps if t.hdr.tag == 3 and env.kind_of(t.hdr) == "np"][0]
    assert cfg.payload[:4] == b"\xaa\xbb\xcc\xdd"

    # without the enable the RO completion waits as well
    dut.relaxed_ordering_enable.value = 0
    env.limits["p"] = [1, 1]
    env.p.queue.append(Tlp(env.posted_write(0x3000, 1), b"1234", "p"))
    await env.cycles(10)
    env.cpl.queue.append(Tlp(ur_completion(5, ro=1), b"", "cpl"))
    await env.cycles(40)
    assert len(env.sink.tlps) == 8
    env.limits["p"] = [2, 2]
    await env.wait(lambda: len(env.sink.tlps) == 10, 200, "RO completion behind P")
    assert env.kind_of(env.sink.tlps[8].hdr) == "p"


@cocotb.test()
async def expired_tag_cancelled(dut):
    """A request whose tag expired while queued is dropped and reported."""
    from unit.transmit.transmit_env import Tlp
    env = Env(dut, seed=14)
    env.limits = {"p": [0, 0], "np": [0, 0], "cpl": [0, 0]}
    env.infinite = 0x33
    await env.start()
    for tag in (5, 6, 7):
        env.np.queue.append(Tlp(cpu_read(tag), b"", "np"))
    await env.cycles(20)
    dut.tag_expired.value = 1 << 5 | 1 << 7
    await env.cycles(5)
    assert env.sink.np_cancel == [5]
    env.limits["np"] = [2, 0]
    await env.cycles(20)
    dut.tag_expired.value = 0
    assert [t.hdr.tag for t in env.sink.tlps] == [6]
    assert env.sink.np_sent == [6]
    env.limits["np"] = [3, 0]
    await env.cycles(20)
    assert env.sink.np_cancel == [5, 7]
    assert [t.hdr.tag for t in env.sink.tlps] == [6]


@cocotb.test()
async def posted_progress_timer(dut):
    """A posted head starved of credit past the timeout raises a flow control protocol error."""
    from unit.transmit.transmit_env import Tlp
    env = Env(dut, seed=15)
    env.limits = {"p": [0, 0], "np": [0, 0], "cpl": [0, 0]}
    env.infinite = 0x3C
    await env.start(timeout=200)
    env.p.queue.append(Tlp(env.posted_write(0x3000, 2), b"12345678", "p"))
    await env.cycles(150)
    assert not env.tx_errors >> ERR_FC_PROTOCOL & 1
    await env.cycles(100)
    assert env.tx_errors >> ERR_FC_PROTOCOL & 1
    assert dut.transmit_empty.value == 0
    # drain discards the queue and answers the input
    dut.drain_drain.value = 1
    env.p.queue.append(Tlp(env.posted_write(0x3000, 40), env.rng.randbytes(160), "p"))
    await env.wait(lambda: not env.p.queue, 100, "input accepted under drain")
    await env.cycles(4)
    assert dut.transmit_empty.value == 1
    dut.drain_link_reset.value = 1
    await env.cycles(1)
    dut.drain_link_reset.value = 0
    dut.drain_drain.value = 0
    # lrc_axi_out registers the drain as this unit does, so it sends again a
    # cycle after the drain falls
    await env.cycles(1)
    assert not env.sink.tlps
    env.limits["p"] = [1, 1]
    env.p.queue.append(Tlp(env.posted_write(0x3000, 1), b"abcd", "p"))
    await env.wait(lambda: len(env.sink.tlps) == 1, 50, "traffic after drain")


@cocotb.test()
async def latency_and_link_state(dut):
    """Nothing leaves before DL_Active, and a header-only request takes two cycles."""
    from unit.transmit.transmit_env import Tlp
    env = Env(dut, seed=16)
    await env.start()
    dut.dl_state.value = 1
    env.np.queue.append(Tlp(cpu_read(9), b"", "np"))
    await env.cycles(30)
    assert not env.sink.tlps
    dut.dl_state.value = DL_ACTIVE
    await env.wait(lambda: env.sink.tlps, 20, "first TLP")
    env.np.queue.append(Tlp(cpu_read(10), b"", "np"))
    await env.wait(lambda: len(env.sink.tlps) == 2, 20, "second TLP")
    tlp = env.sink.tlps[1]
    origin = env.np.accepted[1]
    assert tlp.out_cycle - origin.in_cycle == 2, (origin.in_cycle, tlp.out_cycle)


@cocotb.test()
async def posted_data_ecc(dut):
    """An uncorrectable line in the posted data FIFO nullifies its TLP."""
    from unit.transmit.transmit_env import Tlp
    env = Env(dut, seed=17)
    await env.start()
    dut.inject_tx_posted.value = 1
    await env.cycles(1)
    dut.inject_tx_posted.value = 0
    env.p.queue.append(Tlp(env.posted_write(0x3000, 16), env.rng.randbytes(64), "p"))
    env.p.queue.append(Tlp(env.posted_write(0x3040, 16), env.rng.randbytes(64), "p"))
    await env.wait(lambda: len(env.sink.tlps) == 2, 100, "TLPs")
    assert env.sink.tlps[0].bad and not env.sink.tlps[1].bad
    assert env.tx_errors >> ERR_UNCORRECTABLE_INT & 1


async def run_writes(env, cases):
    expected = bytearray(env.host.memory)
    for address, length, first_be, last_be in cases:
        hdr, payload = env.device_write(address, length, first_be, last_be)
        for byte_address in write_byte_mask(address, length, first_be, last_be if length > 1 else 0):
            offset = byte_address - address
            expected[byte_address % env.host.size] = payload[offset]
    await env.wait(lambda: env.order.retired == len(cases) and not env.order.writes, 40 * len(cases) + 4000,
                   "write retirement")
    await env.wait(lambda: dut_idle(env), 500, "manager idle")
    return expected


def dut_idle(env):
    return int(env.dut.manager_idle.value) == 1


@cocotb.test()
async def device_writes_every_alignment(dut):
    """DMA writes of every size and alignment land with the right strobes and retire in order."""
    env = Env(dut, seed=18)
    await env.start()
    cases = []
    for length in list(range(1, 35)) + [48, 63, 64, 65, 100, 128, 256]:
        for lane in range(16):
            if length > 40 and lane % 5:
                continue
            address = 0x10000 + 0x2000 * (len(cases) % 40) + 4 * lane
            if address // 4096 != (address + 4 * length - 1) // 4096:
                address = (address // 4096) * 4096 + 4 * lane
            first_be = env.rng.choice([0xF, 0xE, 0xC, 0x8, 0x1, 0x3, 0x6])
            last_be = env.rng.choice([0xF, 0x1, 0x3, 0x7])
            if length == 1:
                first_be = env.rng.choice([0xF, 0x1, 0x2, 0x4, 0x8, 0x6, 0x0])
            cases.append((address, length, first_be, last_be))
    env.rng.shuffle(cases)
    cases = cases[:260]
    # a 64-bit address and a 4 KB write
    cases.append(((1 << 36) + 0x3000, 1024, 0xF, 0xF))
    cases.append(((1 << 33) + 0x44, 5, 0x2, 0x4))
    expected = await run_writes(env, cases)
    if env.host.memory != expected:
        wrong = [a for a in range(env.host.size) if env.host.memory[a] != expected[a]]
        hit = [c for c in cases if c[0] % env.host.size <= wrong[0] < c[0] % env.host.size + 4 * c[1]]
        assert False, f"host memory differs at {len(wrong)} bytes, first {wrong[0]:#x}, case {hit}"
    assert int(dut.ring_free_ptr.value) == env.ring.tail % (1 << 14)
    assert not env.in_errors


@cocotb.test()
async def device_writes_no_write_and_msi(dut):
    """Dropped writes retire in turn without AXI traffic, and the own MSI is written."""
    env = Env(dut, seed=19)
    await env.start()
    env.device_write(0x1000, 4)
    env.device_write(0x2000, 4, no_write=True)
    env.device_write(0x3000, 4)
    env.msi.append((0xFEE00000 % (1 << 20) + 0x40, 0x12345678))
    await env.wait(lambda: env.order.retired == 3 and not env.msi and dut_idle(env), 500, "retirement")
    await env.cycles(20)
    assert env.host.aw_count == 3
    base = (0xFEE00000 + 0x40) % (1 << 20)
    assert bytes(env.host.memory[base:base + 4]) == (0x12345678).to_bytes(4, "little")
    assert 0x2000 not in env.host.writes_applied


@cocotb.test()
async def strict_posted_mode(dut):
    """In strict mode a write waits for the B of the one before it."""
    env = Env(dut, seed=20)
    env.host.b_delay = (10, 30)
    await env.start(strict=1)
    cases = [(0x4000 + 0x100 * index, 16, 0xF, 0xF) for index in range(12)]
    expected = await run_writes(env, cases)
    assert env.host.memory == expected
    assert env.host.max_open_writes == 1
    env2_open = env.host.max_open_writes
    dut.strict_posted.value = 0
    env.host.b_delay = (20, 30)
    cases = [(0x8000 + 0x100 * index, 16, 0xF, 0xF) for index in range(12)]
    await run_writes(env, cases)
    assert env.host.max_open_writes > env2_open


@cocotb.test()
async def ring_ecc_stops_writes(dut):
    """An uncorrectable ring line zeroes strobes from that beat on and stops retirement."""
    env = Env(dut, seed=21)
    await env.start()
    for index in range(3):
        env.device_write(0x1000 + 0x100 * index, 32)
    await env.wait(lambda: env.order.retired == 3, 400, "good writes")
    before = bytearray(env.host.memory)
    hdr, payload = env.device_write(0x6000, 64)
    bad_line = ((env.ring.tail - 64) % 8192 + 16) // 16 % 512
    env.ring.bad_lines.add(bad_line)
    env.device_write(0x7000, 8)
    await env.cycles(300)
    assert env.order.retired == 3
    assert env.in_errors >> ERR_UNCORRECTABLE_INT & 1
    # the beat before the failing one lands, nothing from the failing beat on does, nor later writes
    assert bytes(env.host.memory[0x6000:0x6040]) == payload[:64]
    for address in range(0x6000 + 64, 0x6000 + 256):
        assert env.host.memory[address] == before[address], hex(address)
    assert env.host.memory[0x7000:0x7020] == before[0x7000:0x7020]
    # drain collects everything, then a link reset brings the bridge back
    dut.drain_drain.value = 1
    await env.wait(lambda: dut_idle(env), 300, "idle under drain")
    dut.drain_link_reset.value = 1
    await env.cycles(1)
    dut.drain_link_reset.value = 0
    dut.drain_drain.value = 0
    env.ring.bad_lines.clear()
    env.order.writes.clear()
    env.ring.tail = 0
    retired = env.order.retired
    env.device_write(0x9000, 4)
    await env.wait(lambda: env.order.retired == retired + 1, 200, "write after link reset")


async def run_reads(env, requests, mps_bytes, completer=REQUESTER):
    for request in requests:
        env.order.reads.append(request)
    await env.wait(lambda: not env.order.reads, 60 * len(requests) + 3000, "reads released")

    def done():
        tags = {t.hdr.tag for t in env.sink.tlps if env.kind_of(t.hdr) == "cpl"}
        return all(r.tag in tags for r in requests) and dut_idle(env) and int(env.dut.transmit_empty.value)

    await env.wait(done, 60 * len(requests) + 3000, "completions")
    for request in requests:
        completions = [(t.hdr, t.payload) for t in env.sink.tlps
                       if env.kind_of(t.hdr) == "cpl" and t.hdr.tag == request.tag]
        start = request.address & ~3
        lines = range(start // 64, (start + 4 * length_dw(request.length) + 63) // 64)
        failed = any(line in env.host.error_lines for line in lines)
        check_read_completions(request, completions, lambda a: env.host.memory[a % env.host.size], mps_bytes,
                               completer, error=failed)
        assert all(not t.bad for t in env.sink.tlps)
    assert env.order.credit_returns == len(env.order.released_reads)


def random_reads(env, count, first_tag=0):
    requests = []
    for index in range(count):
        length = env.rng.choice([1, 1, 2, 3, 15, 16, 17, 31, 32, 33, 64, 65, 100, 128, 255, 256, 512, 1024])
        address = 0x20000 + 0x1000 * (index % 64) + 4 * env.rng.randrange(0, 64)
        if address // 4096 != (address + 4 * length - 1) // 4096:
            address = address // 4096 * 4096 + 4 * env.rng.randrange(0, 16)
            if length == 1024:
                address = address // 4096 * 4096
        first_be = env.rng.choice([0xF, 0xE, 0xC, 0x8]) if length > 1 else env.rng.choice([0xF, 0x1, 0x6, 0x0, 0x9])
        last_be = env.rng.choice([0xF, 0x1, 0x3, 0x7])
        requests.append(env.device_read(address, length, first_be, last_be, tag=first_tag + index,
                                        ro=env.rng.randrange(2), tc=env.rng.randrange(8)))
    env.order.reads.clear()
    return requests


@cocotb.test()
async def device_reads_mps_128(dut):
    """Reads of every size and alignment give completions of at most 128 bytes cut at 64 bytes."""
    env = Env(dut, seed=22)
    env.sink.busy = 0.8
    await env.start(mps=0, requester_id=0x00A8)
    requests = random_reads(env, 80)
    await run_reads(env, requests, 128, completer=0x00A8)


@cocotb.test()
async def device_reads_mps_256(dut):
    """The same at 256-byte MPS, with DW-by-DW alignment sweeps."""
    env = Env(dut, seed=23)
    await env.start(mps=1)
    requests = random_reads(env, 60)
    for lane in range(16):
        for length in (1, 5, 16, 20, 60):
            requests.append(env.device_read(0x40000 + 0x200 * lane + 4 * lane, length, tag=100 + 5 * lane +
                                            [1, 5, 16, 20, 60].index(length)))
    env.order.reads.clear()
    await run_reads(env, requests, 256)


@cocotb.test()
async def device_read_axi_error(dut):
    """An AXI error response turns the rest of the request into one CA completion."""
    env = Env(dut, seed=24)
    await env.start(mps=0)
    env.host.error_lines = {(0x30000 + 0x200) // 64, 0x31000 // 64}
    requests = [
        env.device_read(0x30000, 256, tag=1),      # error in its third piece
        env.device_read(0x31000, 4, tag=2),        # error in its only piece
        env.device_read(0x32000, 200, tag=3),      # clean
    ]
    env.order.reads.clear()
    await run_reads(env, requests, 128)
    first = [t for t in env.sink.tlps if t.hdr.tag == 1]
    assert first[-1].hdr.status == CPL_CA and len(first) == 5
    # each CA completion is reported as completer abort with the header of its read
    check_abort_reports(env, requests, 2)

    # aborts back to back while the completions wait, 64-bit addresses among them
    env.sink.tlps.clear()
    env.in_reports.clear()
    env.sink.busy = 0.4
    failing = []
    for index in range(12):
        address = (0x7_0000_0000 if index % 3 == 0 else 0) + 0x34000 + 0x1000 * index + 4 * index
        length = 1 + 7 * index
        env.host.error_lines.add(address // 64)
        failing.append(env.device_read(address, length, first_be=0xF, last_be=0x7, tag=100 + index,
                                       ro=index & 1, ido=index >> 1 & 1, tc=index % 8))
    env.order.reads.clear()
    await run_reads(env, failing, 128)
    check_abort_reports(env, failing, len(failing))

    # slots are all back: a full set of reads still completes
    env.sink.busy = 1.0
    more = random_reads(env, 40, first_tag=10)
    env.host.error_lines = set()
    await run_reads(env, more, 128)


def check_abort_reports(env, requests, count):
    """One completer abort report per CA completion, in completion order, logging its read's header."""
    by_tag = {request.tag: request for request in requests}
    aborts = [t for t in env.sink.tlps if t.hdr.status == CPL_CA]
    assert len(aborts) == count, len(aborts)
    assert len(env.in_reports) == count, env.in_reports
    for abort, (_, errors, logged, kind, header) in zip(aborts, env.in_reports):
        expected = by_tag[abort.hdr.tag].wire()
        assert errors == 1 << ERR_COMPLETER_ABORT, hex(errors)
        assert logged and kind == ERR_COMPLETER_ABORT, (logged, kind)
        assert header == expected, (abort.hdr.tag, hex(header), hex(expected))


@cocotb.test()
async def read_slots_exhausted(dut):
    """More reads than slots with a slow link: every slot comes back, nothing is lost."""
    env = Env(dut, seed=25)
    env.sink.busy = 0.3
    await env.start(mps=1)
    requests = [env.device_read(0x50000 + 0x1000 * (index % 16), 1024, tag=index) for index in range(12)]
    env.order.reads.clear()
    await run_reads(env, requests, 256)


@cocotb.test()
async def drain_mid_traffic(dut):
    """Drain with reads and writes in flight: the manager goes idle, then traffic resumes."""
    env = Env(dut, seed=26)
    env.sink.busy = 0.5
    await env.start(mps=1)
    for index in range(20):
        env.device_write(0x60000 + 0x200 * index, 64)
        env.device_read(0x70000 + 0x1000 * index, 512, tag=index)
    await env.cycles(120)
    dut.drain_drain.value = 1
    await env.wait(lambda: dut_idle(env) and int(dut.transmit_empty.value), 2000, "idle under drain")
    dut.drain_link_reset.value = 1
    await env.cycles(1)
    dut.drain_link_reset.value = 0
    dut.drain_drain.value = 0
    env.order.writes.clear()
    env.order.reads.clear()
    await env.cycles(5)
    env.sink.tlps.clear()
    env.sink.current = None
    env.ring.tail = 0
    retired = env.order.retired
    env.order.credit_returns = 0
    env.order.released_reads = []
    expected = await run_writes_after(env, retired)
    assert bytes(env.host.memory[0x90000:0x90100]) == bytes(expected)
    requests = random_reads(env, 10, first_tag=200)
    await run_reads(env, requests, 256)


async def run_writes_after(env, retired):
    hdr, payload = env.device_write(0x90000, 64)
    await env.wait(lambda: env.order.retired == retired + 1, 400, "write after drain")
    return payload


# lrc_tx_tl stage of the latency budget, input beat to first beat at lrc_dl_tx
TX_TL_BUDGET = 2


@cocotb.test()
async def posted_write_latency(dut):
    """Posted writes of one and four payload beats meet the two-cycle stage budget, with the right data."""
    from unit.transmit.transmit_env import Tlp
    env = Env(dut, seed=27)
    await env.start()
    await env.cycles(4)
    sent = []
    for length in (16, 64, 1, 40):
        tlp = Tlp(env.posted_write(0x3000 + 0x400 * len(sent), length), env.rng.randbytes(4 * length), "p")
        sent.append(tlp)
        env.p.queue.append(tlp)
        await env.wait(lambda: len(env.sink.tlps) == len(sent), 40, "posted write")
        await env.cycles(3)
        beats = (length + 15) // 16
        latency = env.sink.tlps[-1].out_cycle - env.p.accepted[-1].in_cycle - (beats - 1)
        dut._log.info("posted write of %d payload beats: %d cycles from its last input beat", beats, latency)
        assert latency <= TX_TL_BUDGET, (length, latency)
    check_stream(sent, env.sink.tlps, "p")


@cocotb.test()
async def dma_completion_latency(dut):
    """A DMA read completion from dma_cpl handshake to its first beat at lrc_dl_tx (figure for the unit notes)."""
    env = Env(dut, seed=35)
    await env.start(mps=1)
    handshakes = []

    def watch():
        if int(dut.dma_cpl_valid.value) and int(dut.dma_cpl_ready.value):
            handshakes.append(env.cycle)

    env.hooks.append(watch)
    request = env.device_read(0x22000, 16, tag=5)
    await env.wait(lambda: env.sink.tlps, 400, "completion")
    latency = env.sink.tlps[0].out_cycle - handshakes[0]
    dut._log.info("DMA completion: %d cycles from dma_cpl handshake to first beat", latency)
    completions = [(t.hdr, t.payload) for t in env.sink.tlps]
    check_read_completions(request, completions, lambda a: env.host.memory[a % env.host.size], 256, REQUESTER)


@cocotb.test()
async def write_error_response_reported(dut):
    """A refused write retires in turn and is reported as completer abort with its header; a refused own MSI without."""
    env = Env(dut, seed=36)
    await env.start()
    cases = [(0x1000 + 0x200 * index, 4 + 9 * index) for index in range(8)]
    refused = {2: AXI_SLVERR, 5: AXI_DECERR}
    for index, resp in refused.items():
        env.host.refused[cases[index][0]] = resp
    expected_headers = []
    for index, (address, length) in enumerate(cases):
        hdr, _ = env.device_write(address, length)
        if index in refused:
            expected_headers.append(hdr.wire())
    await env.wait(lambda: env.order.retired == len(cases) and dut_idle(env), 2000, "retirement")
    await env.cycles(5)
    assert env.host.writes_refused == [cases[index][0] for index in refused]
    reports = [r for r in env.in_reports if r[1] >> ERR_COMPLETER_ABORT & 1]
    assert len(reports) == len(refused), reports
    for (cycle, errors, logged, kind, header), expected in zip(reports, expected_headers):
        assert errors == 1 << ERR_COMPLETER_ABORT, hex(errors)
        assert logged and kind == ERR_COMPLETER_ABORT, (logged, kind)
        assert header == expected, (hex(header), hex(expected))
    assert len(env.in_reports) == len(refused)
    # the own MSI refused: reported without a header
    env.host.refused[0x8000] = AXI_SLVERR
    env.msi.append((0x8000 + 0x10, 0x5A5A0001))
    env.device_write(0x9000, 4)
    await env.wait(lambda: not env.msi and env.order.retired == len(cases) + 1 and dut_idle(env), 500, "MSI")
    await env.cycles(5)
    assert len(env.in_reports) == len(refused) + 1, env.in_reports
    cycle, errors, logged, kind, header = env.in_reports[-1]
    assert errors == 1 << ERR_COMPLETER_ABORT and not logged, env.in_reports[-1]


@cocotb.test()
async def msi_in_drain(dut):
    """The own MSI is written during a drain, whether taken before or during it, and holds the drain until its B."""
    env = Env(dut, seed=37)
    await env.start()
    offered_while_idle = []

    def watch():
        if env.msi_on and int(dut.manager_idle.value):
            offered_while_idle.append(env.cycle)

    env.hooks.append(watch)
    # after a ring ECC stop the MSI is still written with its strobes
    env.device_write(0x1000, 32)
    await env.wait(lambda: env.order.retired == 1, 400, "first write")
    env.device_write(0x2000, 64)
    env.ring.bad_lines.add((env.ring.tail - 64) % 8192 // 16)
    env.device_write(0x3000, 8)
    await env.cycles(100)
    assert env.order.retired == 1 and env.in_errors >> ERR_UNCORRECTABLE_INT & 1
    before = bytearray(env.host.memory)
    env.msi.append((0x5000, 0x11110001))
    await env.wait(lambda: not env.msi and env.host.b_count == env.host.aw_count, 200, "MSI after ECC stop")
    await env.cycles(10)
    assert bytes(env.host.memory[0x5000:0x5004]) == (0x11110001).to_bytes(4, "little")
    assert env.host.memory[0x3000:0x3020] == before[0x3000:0x3020]
    dut.drain_drain.value = 1
    await env.wait(lambda: dut_idle(env), 300, "idle under drain")
    dut.drain_link_reset.value = 1
    await env.cycles(1)
    dut.drain_link_reset.value = 0
    dut.drain_drain.value = 0
    env.ring.bad_lines.clear()
    env.order.writes.clear()
    env.ring.tail = 0
    retired = env.order.retired
    # an MSI queued behind writes when the drain starts, and one offered during it
    env.host.stall = 1.0
    aws = env.host.aw_count
    for index in range(3):
        env.device_write(0x10000 + 0x400 * index, 64)
    await env.cycles(20)
    env.msi.append((0x6000, 0x22220002))
    await env.wait(lambda: not env.msi, 50, "MSI taken")
    await env.cycles(5)
    assert env.host.aw_count == aws
    dut.drain_drain.value = 1
    await env.cycles(10)
    env.msi.append((0x6040, 0x33330003))
    await env.cycles(10)
    assert not dut_idle(env)
    env.host.stall = 0.3
    await env.wait(lambda: not env.msi and dut_idle(env), 500, "idle under drain with MSIs")
    await env.cycles(3)
    assert bytes(env.host.memory[0x6000:0x6004]) == (0x22220002).to_bytes(4, "little")
    assert bytes(env.host.memory[0x6040:0x6044]) == (0x33330003).to_bytes(4, "little")
    assert env.order.retired == retired
    assert env.host.b_count == env.host.aw_count
    assert not offered_while_idle, offered_while_idle
    dut.drain_link_reset.value = 1
    await env.cycles(1)
    dut.drain_link_reset.value = 0
    dut.drain_drain.value = 0
    env.order.writes.clear()
    env.ring.tail = 0
    payload = await run_writes_after(env, env.order.retired)
    assert bytes(env.host.memory[0x90000:0x90100]) == bytes(payload)


@cocotb.test()
async def read_buffer_ecc(dut):
    """An uncorrectable line in the read buffer nullifies the completion that carries it."""
    env = Env(dut, seed=28)
    await env.start(mps=1)
    dut.inject_read_buffer.value = 1
    await env.cycles(1)
    dut.inject_read_buffer.value = 0
    request = env.device_read(0x12000, 16, tag=1)
    await env.wait(lambda: env.sink.tlps, 400, "completion")
    assert env.sink.tlps[0].hdr.tag == request.tag and env.sink.tlps[0].bad
    await env.cycles(3)
    assert env.tx_errors >> ERR_UNCORRECTABLE_INT & 1
    # the next completion from the same slot position is clean
    env.device_read(0x12000, 16, tag=2)
    await env.wait(lambda: len(env.sink.tlps) == 2, 400, "second completion")
    assert not env.sink.tlps[1].bad


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with traffic on every port: no input is taken in reset, and the first cycle after works."""
    from unit.transmit.transmit_env import Tlp
    env = Env(dut, seed=29)
    env.sink.busy = 0.5
    await env.start(mps=0)
    for index in range(10):
        env.device_write(0x60000 + 0x200 * index, 40)
        env.device_read(0x70000 + 0x1000 * index, 256, tag=index)
        env.p.queue.append(Tlp(env.posted_write(0x3000 + 0x100 * index, 20), env.rng.randbytes(80), "p"))
        env.np.queue.append(Tlp(cpu_read(index), b"", "np"))
    await env.cycles(150)
    dut.rst_n.value = 0
    await env.cycles(1)
    readies = ["p_ready", "np_ready", "cpl_request_ready", "write_ready", "read_ready", "msi_ready", "m_axi_bready",
               "m_axi_rready"]
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in readies:
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        assert int(dut.tlp_valid.value) == 0 and int(dut.m_axi_awvalid.value) == 0
        assert int(dut.m_axi_arvalid.value) == 0 and int(dut.m_axi_wvalid.value) == 0
    # models restart with the design
    await RisingEdge(dut.clk)
    fresh = Env(dut, seed=30)
    env.agents[:] = fresh.agents
    env.p, env.np, env.sink, env.ring, env.order, env.host = (fresh.p, fresh.np, fresh.sink, fresh.ring,
                                                              fresh.order, fresh.host)
    for agent in env.agents:
        agent.env = env
    env.cpl = fresh.cpl
    env.p.queue.append(Tlp(env.posted_write(0x3000, 4), b"abcdefghijklmnop", "p"))
    env.np.queue.append(Tlp(cpu_read(40), b"", "np"))
    hdr, payload = env.device_write(0x5000, 8)
    request = env.device_read(0x6000, 32, tag=41)
    dut.rst_n.value = 1
    await env.wait(lambda: len(env.sink.tlps) >= 3 and env.order.retired == 1, 300, "traffic after reset")
    assert bytes(env.host.memory[0x5000:0x5020]) == payload
    completions = [(t.hdr, t.payload) for t in env.sink.tlps if env.kind_of(t.hdr) == "cpl"]
    check_read_completions(request, completions, lambda a: env.host.memory[a % env.host.size], 128, REQUESTER)


async def mixed_traffic(dut, seed, mps):
    from unit.transmit.transmit_env import Tlp
    env = Env(dut, seed=seed)
    env.sink.busy = 0.6
    env.host.stall = 0.4
    env.ring.busy = 0.6
    await env.start(mps=mps)
    rng = env.rng
    expected = bytearray(env.host.memory)
    for index in range(60):
        length = rng.choice([1, 2, 5, 16, 17, 31, 64, 100])
        address = 0xA0000 + 0x400 * index + 4 * rng.randrange(16)
        first_be = rng.choice([0xF, 0x1, 0xE, 0x8])
        last_be = rng.choice([0xF, 0x1, 0x7])
        hdr, payload = env.device_write(address, length, first_be, last_be)
        for byte_address in write_byte_mask(address, length, first_be, last_be if length > 1 else 0):
            expected[byte_address] = payload[byte_address - address]
    requests = random_reads(env, 50)
    env.order.reads.extend(requests)
    for index in range(40):
        length = rng.choice([1, 16, 33])
        env.p.queue.append(Tlp(env.posted_write(0x2000 + 0x100 * index, length), rng.randbytes(4 * length), "p"))
        env.np.queue.append(Tlp(cpu_read(500 + index), b"", "np"))
        env.cpl.queue.append(Tlp(ur_completion(500 + index, ro=rng.randrange(2)), b"", "cpl"))

    def done():
        tags = {t.hdr.tag for t in env.sink.tlps if env.kind_of(t.hdr) == "cpl"}
        return (env.order.retired == 60 and all(r.tag in tags for r in requests) and len(env.sink.tlps) >= 120
                and dut_idle(env) and int(dut.transmit_empty.value))

    await env.wait(done, 30000, "mixed traffic")
    assert env.host.memory[0xA0000:0xA0000 + 0x400 * 60] == expected[0xA0000:0xA0000 + 0x400 * 60]
    for request in requests:
        completions = [(t.hdr, t.payload) for t in env.sink.tlps
                       if env.kind_of(t.hdr) == "cpl" and t.hdr.tag == request.tag]
        check_read_completions(request, completions, lambda a: env.host.memory[a % env.host.size],
                               128 if mps == 0 else 256, REQUESTER)
    check_stream(env.p.accepted, env.sink.tlps, "p")
    check_stream(env.np.accepted, env.sink.tlps, "np")
    check_order(env)


@cocotb.test()
async def mixed_traffic_mps_128(dut):
    """Device writes, device reads and CPU traffic together under backpressure on every port."""
    await mixed_traffic(dut, 100, 0)


@cocotb.test()
async def mixed_traffic_mps_256(dut):
    """The same mix at 256-byte MPS with another seed."""
    await mixed_traffic(dut, 101, 1)


@cocotb.test()
async def dma_completion_ordering(dut):
    """A DMA read completion waits for an earlier CPU posted write unless it carries RO."""
    from unit.transmit.transmit_env import Tlp
    env = Env(dut, seed=31)
    env.limits = {"p": [0, 0], "np": [0, 0], "cpl": [0, 0]}
    env.infinite = 0x3C
    await env.start(mps=1, relaxed=1)
    env.p.queue.append(Tlp(env.posted_write(0x3000, 4), b"abcdefghijklmnop", "p"))
    await env.cycles(10)
    env.device_read(0x12000, 8, tag=1, ro=0)
    env.device_read(0x13000, 8, tag=2, ro=0)
    await env.cycles(200)
    assert not env.sink.tlps, "completion passed a posted write"
    env.limits["p"] = [1, 1]
    await env.wait(lambda: len(env.sink.tlps) == 3, 200, "completions after the write")
    assert env.kind_of(env.sink.tlps[0].hdr) == "p"
    env.limits["p"] = [1, 1]
    env.p.queue.append(Tlp(env.posted_write(0x3000, 4), b"abcdefghijklmnop", "p"))
    await env.cycles(10)
    env.device_read(0x14000, 8, tag=3, ro=1)
    await env.wait(lambda: len(env.sink.tlps) == 4, 300, "RO completion")
    assert env.sink.tlps[3].hdr.tag == 3 and env.sink.tlps[3].hdr.ro == 1


@cocotb.test()
async def posted_throughput(dut):
    """256-byte posted writes stream at no less than 48 bytes per cycle through both units."""
    from unit.transmit.transmit_env import Tlp
    env = Env(dut, seed=32)
    env.host.stall = 0.0
    env.ring.busy = 1.0
    await env.start(mps=1)
    count = 100
    for index in range(count):
        env.p.queue.append(Tlp(env.posted_write(0x100000 + 256 * index, 64), env.rng.randbytes(256), "p"))
        env.device_write(0x40000 + 256 * index, 64)
    await env.wait(lambda: len(env.sink.tlps) == count and env.order.retired == count, 4000, "posted streams")
    transmit = 256 * count / (env.sink.beat_cycles[-1] - env.sink.beat_cycles[0] + 1)
    inbound = 256 * count / (env.host.w_cycles[-1] - env.host.w_cycles[0] + 1)
    dut._log.info("posted writes: %.1f B/cycle to lrc_dl_tx, %.1f B/cycle on AXI W", transmit, inbound)
    assert transmit >= 48 and inbound >= 48, (transmit, inbound)


@cocotb.test()
async def read_completion_throughput(dut):
    """256-byte device reads at 256-byte MPS: completion payload rate towards lrc_dl_tx."""
    env = Env(dut, seed=33)
    env.host.stall = 0.0
    await env.start(mps=1)
    count = 100
    requests = [env.device_read(0x20000 + 256 * index, 64, tag=index) for index in range(count)]
    env.order.reads.clear()
    env.order.reads.extend(requests)
    await env.wait(lambda: len(env.sink.tlps) == count, 4000, "completions")
    rate = 256 * count / (env.sink.beat_cycles[-1] - env.sink.beat_cycles[0] + 1)
    dut._log.info("read completions: %.1f B/cycle to lrc_dl_tx", rate)
    assert rate >= 48, rate


@cocotb.test()
async def drain_with_output_stalled(dut):
    """Drain while lrc_dl_tx holds ready low in the middle of a TLP: everything is dropped."""
    from unit.transmit.transmit_env import Tlp
    env = Env(dut, seed=34)
    await env.start()
    for index in range(4):
        env.p.queue.append(Tlp(env.posted_write(0x3000 + 0x400 * index, 256), env.rng.randbytes(1024), "p"))
        env.np.queue.append(Tlp(cpu_read(index), b"", "np"))
    await env.wait(lambda: env.sink.beat_cycles, 100, "first beat")
    env.sink.busy = 0.0
    await env.cycles(20)
    assert int(dut.transmit_empty.value) == 0
    dut.drain_drain.value = 1
    await env.cycles(3)
    assert int(dut.tlp_valid.value) == 0 and int(dut.transmit_empty.value) == 1
    dut.drain_link_reset.value = 1
    await env.cycles(1)
    dut.drain_link_reset.value = 0
    dut.drain_drain.value = 0
    # lrc_axi_out registers the drain as this unit does, so it sends again a
    # cycle after the drain falls
    await env.cycles(1)
    env.sink.busy = 1.0
    env.sink.current = None
    sent = len(env.sink.tlps)
    env.np.queue.append(Tlp(cpu_read(20), b"", "np"))
    await env.wait(lambda: len(env.sink.tlps) == sent + 1, 50, "request after drain")
    assert env.sink.tlps[-1].hdr.tag == 20
