import cocotb
from cocotb.triggers import RisingEdge

from unit.outbound.cocotb_outbound_errors import ecam
from unit.outbound.outbound_env import OKAY, SECONDARY, SLVERR, Tb

MEM32 = 0x4000_0000
PCIE32 = 0x8000_0000  # where the first memory window lands on the link


def expected_order(requests):
    """R order from the rule: each ID in AR order, and the oldest ready ID head whenever R is free.

    requests: dicts with id, ready (cycle all its data is present) and beats, in AR order.
    Returns the request indices in the order their RLAST is expected.
    """
    done = [False] * len(requests)
    order = []
    now = 0
    while len(order) < len(requests):
        heads = []
        for n, request in enumerate(requests):
            if done[n]:
                continue
            older = [m for m in range(n) if not done[m] and requests[m]["id"] == request["id"]]
            if not older:
                heads.append(n)
        ready = [n for n in heads if requests[n]["ready"] <= now]
        if not ready:
            now = min(requests[n]["ready"] for n in heads)
            continue
        pick = min(ready)
        done[pick] = True
        order.append(pick)
        now += requests[pick]["beats"]
    return order


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_slow_id_does_not_block(dut):
    """A read answered late on one ID; the reads of other IDs behind it leave first, each ID in order."""
    slow = 800
    tb = Tb(dut, seed=81, cpl_latency=(30, 30), split_rate=0.0, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    tb.slow_ranges = [(PCIE32 + 0x10_0000, PCIE32 + 0x10_1000, slow)]
    plan = [
        {"id": 1, "address": MEM32 + 0x10_0000, "beats": 4},  # A, late
        {"id": 2, "address": MEM32 + 0x2000, "beats": 2},  # B
        {"id": 3, "address": MEM32 + 0x3040, "beats": 1},  # C
        {"id": 1, "address": MEM32 + 0x4000, "beats": 2},  # A again, behind the late one
        {"id": 2, "address": MEM32 + 0x5040, "beats": 3},  # B again, two tags
        {"id": 4, "address": MEM32 + 0x6000, "beats": 8},  # D, four tags
    ]
    for request in plan:
        tb.read(request["address"], request["beats"], request["id"], 6)
    await tb.drain_all(5000)
    tb.check(len(tb.ar_log) == len(plan), f"{len(tb.ar_log)} ARs accepted")

    # ready once the device has answered every tag
    requests = []
    for request, ar in zip(plan, tb.ar_log):
        late = slow if request["address"] >= MEM32 + 0x10_0000 else 0
        requests.append({"id": request["id"], "beats": request["beats"], "ready": ar["cycle"] + 40 + late})
    expect = [plan[n]["id"] for n in expected_order(requests)]
    got = [r["id"] for r in tb.r_log]
    dut._log.info("R order %s, model %s", got, expect)
    tb.check(got == expect, f"R order {got}, expected {expect}")
    for r in tb.r_log:
        tb.check(r["resp"] == OKAY, f"ID {r['id']} answered {r['resp']}")
    first_slow = [r for r in tb.r_log if r["id"] == 1][0]
    tb.check(first_slow["cycle"] - first_slow["start"] >= slow, "late read answered before its data")
    tb.finish()


@cocotb.test(timeout_time=85, timeout_unit="us")
async def test_timeout_storm_many_ids(dut):
    """Dead reads on eight IDs among live reads on 24 others: timeout plus 64 holds and live IDs pass."""
    timeout = 3000
    tb = Tb(dut, seed=83, timeout=timeout, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    dead_low, dead_high = MEM32 + 0x20_0000, MEM32 + 0x24_0000
    tb.model.dead_ranges = [(dead_low, dead_high)]
    tb.slow_ranges = [(PCIE32 + 0x20_0000, PCIE32 + 0x24_0000, timeout + 1500)]
    dead_ids = set(range(8))
    for n in range(900):
        if tb.ar_source.count() < 2:
            ident = tb.rng.randint(0, 31)
            beats = tb.rng.choice([1, 1, 2, 4, 8])
            if ident in dead_ids:
                address = dead_low + 0x1000 * (n % 64)
            else:
                address = MEM32 + 0x1000 * (n % 32) + 0x40 * tb.rng.randint(0, 8)
            tb.read(address, beats, ident, 6)
        await RisingEdge(dut.clk)
    await tb.drain_all(4 * timeout)

    worst = max(r["cycle"] - r["start"] for r in tb.r_log)
    live = [r["cycle"] - r["start"] for r in tb.r_log if r["id"] not in dead_ids]
    dut._log.info("%d reads, worst %d cycles against %d, worst live ID %d", len(tb.r_log), worst,
                  timeout + 64, max(live))
    for r in tb.r_log:
        tb.check(r["cycle"] - r["start"] <= timeout + 64, f"read answered after {r['cycle'] - r['start']} cycles")
        tb.check(r["resp"] == (SLVERR if r["id"] in dead_ids else OKAY), f"ID {r['id']} answered {r['resp']}")
    tb.check(len([r for r in tb.r_log if r["id"] in dead_ids]) > 20, "too few dead reads")
    tb.check(max(live) < timeout // 2, f"a live read waited {max(live)} cycles")
    await tb.cycles(2 * timeout)
    tb.check(int(dut.quarantine_count.value) == 0, f"{int(dut.quarantine_count.value)} tags still quarantined")
    tb.finish()


MEM64 = 0x5000_0000
IO_BASE = 0x6000_0000
MISS = 0x1000_0000  # outside every window


def dw_write(address, value, be=0xF):
    """One narrow beat writing the DW that holds address."""
    lane = (address % 64) // 4
    return [(value << (32 * lane), be << (4 * lane))]


@cocotb.test(timeout_time=30, timeout_unit="us")
async def test_stalled_config_write_many_ids(dut):
    """A configuration write waits for a slow completion on one ID; posted writes on 31 other IDs get their B."""
    slow = 1500
    tb = Tb(dut, seed=85, cpl_latency=(20, 30), bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    tb.slow_config[SECONDARY << 8] = slow
    stalled = 5
    tb.write(ecam(SECONDARY, 0, 0, 4), dw_write(ecam(SECONDARY, 0, 0, 4), 0x1234_5678), stalled, 2)
    # behind it on its own ID: a miss, so an answer that overtakes shows in the response
    tb.write(MISS, tb.random_write_beats(MISS, 1, 6, 1), stalled)
    for n in range(96):
        ident = n % 32
        if n % 7 == 3:
            tb.write(MISS + 0x40 * n, tb.random_write_beats(MISS, 1, 6, 1), ident)
        else:
            address = MEM64 + 0x100 * n
            tb.write(address, tb.random_write_beats(address, tb.rng.randint(1, 4), 6, 1), ident)
    await tb.cycles(600)

    others = [b for b in tb.b_log if b["id"] != stalled]
    own = [b for b in tb.b_log if b["id"] == stalled]
    tb.check(len(others) == 93, f"{len(others)} of 93 B on the other IDs while the configuration write waits")
    tb.check(len(own) == 0, f"{len(own)} B on the stalled ID before its configuration write")
    if others:
        worst = max(b["cycle"] - b["start"] for b in others)
        dut._log.info("worst B on the other IDs %d cycles", worst)
        tb.check(worst < 300, f"a posted write waited {worst} cycles for its B")
    await tb.drain_all(4000)
    own = [b for b in tb.b_log if b["id"] == stalled]
    tb.check(len(own) == 5, f"{len(own)} of 5 B on the stalled ID")
    tb.check(own[0]["cycle"] - own[0]["start"] >= slow, "configuration write answered before its completion")
    tb.check(tb.device.config.get((SECONDARY << 8, 4)) == 0x1234_5678, "configuration write lost")
    tb.compare_memory()
    tb.finish()


@cocotb.test(timeout_time=60, timeout_unit="us")
async def test_b_order_per_id(dut):
    """Every kind of write on four IDs with BREADY toggling: each ID answered in AW order."""
    tb = Tb(dut, seed=87, cpl_latency=(20, 200))
    await tb.start()
    tb.b_sink.set_pause_generator(iter(lambda: tb.rng.random() < 0.3, None))
    for n in range(300):
        ident = tb.rng.randint(0, 3)
        kind = tb.rng.choice(["posted", "posted", "posted", "miss", "wide", "local", "ones", "device", "io"])
        if kind == "posted":
            address = MEM32 + 0x10_0000 + 0x100 * n
            tb.write(address, tb.random_write_beats(address, tb.rng.randint(1, 4), 6, 1, 0.1), ident)
        elif kind == "miss":
            tb.write(MISS, tb.random_write_beats(MISS, 2, 6, 1), ident)
        elif kind == "wide":
            address = ecam(SECONDARY, 0, 0, 8)
            tb.write(address, tb.random_write_beats(address, 1, 6, 1), ident)
        elif kind == "local":
            tb.write(ecam(0, 0, 0, 0x20), dw_write(ecam(0, 0, 0, 0x20), 0x55, 0x1), ident, 2)
        elif kind == "ones":
            tb.write(ecam(SECONDARY, 3, 0, 4), dw_write(ecam(SECONDARY, 3, 0, 4), 0x66), ident, 2)
        elif kind == "device":
            register = ecam(SECONDARY, 0, 0, 16 + n % 8)
            tb.write(register, dw_write(register, n), ident, 2)
        else:
            tb.write(IO_BASE + 0x40 + 4 * (n % 4), dw_write(IO_BASE + 0x40 + 4 * (n % 4), n), ident, 2)
        if tb.rng.random() < 0.2:
            await tb.cycles(tb.rng.randint(1, 30))
    await tb.drain_all(30000)
    tb.check(len(tb.b_log) == 300, f"{len(tb.b_log)} of 300 B")
    for ident in range(4):
        resps = [b["resp"] for b in tb.b_log if b["id"] == ident]
        tb.check(len(set(resps)) > 1, f"ID {ident} saw one response kind only")
    tb.compare_memory()
    tb.finish()


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_b_rate_one_id(dut):
    """One-beat posted writes on one ID: B keeps pace with AW, and a backlog leaves one B per cycle."""
    tb = Tb(dut, seed=89, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()

    # one write alone: cycles from its done event to BVALID
    address = MEM32 + 0x1F_0000
    tb.write(address, tb.random_write_beats(address, 1, 6, 1), 7)
    done = None
    for cycle in range(200):
        await RisingEdge(dut.clk)
        if done is None and int(dut.write_done_valid.value) and int(dut.write_done_ready.value):
            done = cycle
        if int(dut.s_axi_bvalid.value):
            break
    tb.check(done is not None and cycle - done == 4, f"done event to BVALID {cycle - (done or 0)} cycles")
    await tb.drain_all()
    tb.b_log.clear()

    count = 64
    for n in range(count):
        address = MEM32 + 0x20_0000 + 0x40 * n
        tb.write(address, tb.random_write_beats(address, 1, 6, 1), 7)
    await tb.drain_all()
    tb.check(len(tb.b_log) == count, f"{len(tb.b_log)} of {count} B")
    span = tb.b_log[-1]["cycle"] - tb.b_log[0]["cycle"]
    aw_span = tb.b_log[-1]["start"] - tb.b_log[0]["start"]
    dut._log.info("%d B in %d cycles, their AW in %d cycles", count, span, aw_span)
    tb.check(span <= aw_span + 8, f"{count} B took {span} cycles against {aw_span} for their AW")

    # BREADY low until every write slot holds a finished write
    tb.b_sink.pause = True
    for n in range(40):
        address = MEM32 + 0x21_0000 + 0x40 * n
        tb.write(address, tb.random_write_beats(address, 1, 6, 1), 7)
    await tb.cycles(400)
    tb.check(len(tb.b_log) == count, "B while BREADY was low")
    tb.b_sink.pause = False
    await tb.drain_all()
    backlog = [b["cycle"] for b in tb.b_log[count:count + 32]]
    dut._log.info("32 waiting B in %d cycles", backlog[-1] - backlog[0] + 1)
    tb.check(backlog[-1] - backlog[0] == 31, f"32 waiting B took {backlog[-1] - backlog[0] + 1} cycles")
    tb.check(len(tb.b_log) == count + 40, f"{len(tb.b_log)} of {count + 40} B")
    tb.compare_memory()
    tb.finish()
