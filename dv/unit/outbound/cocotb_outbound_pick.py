import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from unit.outbound.cocotb_outbound_order import expected_order
from unit.outbound.outbound_env import OKAY, SLVERR, Tb, dead_storm

MEM32 = 0x4000_0000
PCIE32 = 0x8000_0000  # where the first memory window lands on the link
WINDOW = 3  # cycles a read may be eligible before a younger one is loaded
EARLY = 8  # a read expires this many cycles and its beats before the timeout
FIT_MARGIN = 8  # load rule: beats plus this must be less than the oldest open read's time to expiry
FIT_LAG = 4  # reads this close to the load rule's limit are not counted as eligible
REFERENCE_LAG = 4  # cycles a loaded read stays the load rule's oldest open read, also once retired


class PassMonitor:
    """Flags every read load that passes an older read eligible for WINDOW cycles or more.

    A read is eligible while it is ready, fits the load rule, is not in the
    planner, and either has no older read of its ID left or the read ahead of it
    is eligible or is a ready request in the planner. A read fits the load rule
    when it is the oldest read not yet loaded, has expired, or ends its burst
    before that read expires. A read stays that reference for REFERENCE_LAG
    cycles after its load, also when it retires within them. Age, ID, length
    and deadline come from the AR log of the testbench.
    """

    def __init__(self, tb):
        self.tb = tb
        self.order = tb.dut.u_tag_tracker.u_read.u_order
        self.plan = tb.dut.u_tag_tracker.u_read.u_plan
        self.ticket = {}  # slot: AR index
        self.since = {}  # slot: first cycle of its current eligible run
        self.loaded_at = {}  # slot: cycle of its last load
        self.retired = {}  # AR index: load cycle, of retired reads still within REFERENCE_LAG of their load
        self.loads = 0
        self.passes = []  # (cycle, loaded AR, passed AR, cycles eligible)
        cocotb.start_soon(self.run())

    def deadline(self, index):
        ar = self.tb.ar_log[index]
        return ar["cycle"] + self.tb.timeout - EARLY - ar["beats"]

    def fits(self, slot, oldest, cycle):
        index = self.ticket[slot]
        if index == oldest or cycle >= self.deadline(index) + 2:
            return True
        gap = self.deadline(oldest) - cycle
        return self.tb.ar_log[index]["beats"] + FIT_MARGIN + FIT_LAG < gap

    def eligible(self, ready, busy_slot, busy_ready, busy_waiting, cycle):
        self.retired = {index: load for index, load in self.retired.items() if load >= cycle - REFERENCE_LAG}
        open_reads = [index for slot, index in self.ticket.items() if slot != busy_slot or busy_waiting or
                      self.loaded_at.get(slot, cycle - REFERENCE_LAG - 1) >= cycle - REFERENCE_LAG]
        open_reads += list(self.retired)
        oldest = min(open_reads) if open_reads else None
        chains = {}
        for slot, index in sorted(self.ticket.items(), key=lambda item: item[1]):
            chains.setdefault(self.tb.ar_log[index]["id"], []).append(slot)
        out = set()
        for chain in chains.values():
            ahead_ok = True
            for slot in chain:
                if slot == busy_slot:
                    ahead_ok = busy_ready
                    continue
                ok = ahead_ok and bool((ready >> slot) & 1) and self.fits(slot, oldest, cycle)
                if ok:
                    out.add(slot)
                ahead_ok = ok
        return out

    async def run(self):
        order, plan = self.order, self.plan
        accepted = 0
        while True:
            await RisingEdge(self.tb.dut.clk)
            await ReadOnly()
            if not int(self.tb.dut.rst_n.value):
                self.ticket.clear()
                self.since.clear()
                accepted = 0
                continue
            cycle = self.tb.cycle
            busy_slot = int(order.busy_slot.value) if int(order.busy_valid.value) else None
            eligible = self.eligible(int(order.ready.value), busy_slot, int(order.busy_ready.value),
                                     int(order.busy_waiting.value), cycle)
            for slot in list(self.since):
                if slot not in eligible:
                    del self.since[slot]
            for slot in eligible:
                self.since.setdefault(slot, cycle)

            loaded = None
            if int(plan.direct_take.value):
                loaded = int(plan.direct_slot.value)
            elif int(plan.load.value):
                loaded = int(order.offer_slot.value)
            if loaded is not None:
                self.loaded_at[loaded] = cycle
            if loaded is not None and loaded in self.ticket:
                self.loads += 1
                for slot, first in self.since.items():
                    if self.ticket[slot] < self.ticket[loaded] and cycle - first >= WINDOW:
                        self.passes.append((cycle, self.ticket[loaded], self.ticket[slot], cycle - first))

            if int(order.retire_valid.value):
                slot = int(order.retire_slot.value)
                index = self.ticket.pop(slot, None)
                if index is not None and slot in self.loaded_at:
                    self.retired[index] = self.loaded_at[slot]
            if int(order.ticket_valid.value) and int(order.ticket_ready.value):
                self.ticket[int(order.tail.value)] = accepted
                accepted += 1

    def check(self):
        self.tb.dut._log.info("%d loads, %d passes of a read eligible for %d cycles", self.loads,
                              len(self.passes), WINDOW)
        self.tb.check(self.loads > 0, "no load seen")
        for cycle, loaded, passed, cycles in self.passes[:5]:
            self.tb.check(False, f"cycle {cycle}: read {loaded} loaded while older read {passed} "
                                 f"had been eligible for {cycles} cycles")


async def stopped_r_order(tb, plan, resume_at):
    """Issue plan with R stopped until resume_at cycles later; return R order and the rule's order."""
    tb.r_pause(True)
    start = tb.cycle
    for request in plan:
        tb.read(request["address"], request["beats"], request["id"], 6)
    await tb.cycles(resume_at)
    tb.r_pause(False)
    await tb.drain_all(5000)
    answers = tb.r_log[-len(plan):]
    accepted = tb.ar_log[-len(plan):]

    # Every read is ready before R resumes, so the rule serves oldest ready first from there. A
    # completion comes 30 cycles after its MRd, which leaves about 40 after the AR.
    requests = []
    for request, ar in zip(plan, accepted):
        ready = ar["cycle"] + 40 + request.get("late", 0)
        tb.check(ready + 50 < start + resume_at, "a read is not ready when R resumes")
        requests.append({"id": request["id"], "beats": request["beats"], "ready": 0})
    expect = [plan[n]["name"] for n in expected_order(requests)]
    names = {}
    for request in plan:
        names.setdefault(request["id"], []).append(request["name"])
    got = [names[r["id"]].pop(0) for r in answers]
    return got, expect


@cocotb.test(timeout_time=30, timeout_unit="us")
async def test_older_ready_while_pick_waits(dut):
    """An older read turns ready while a younger one waits as the pick for a busy planner."""
    tb = Tb(dut, seed=91, cpl_latency=(30, 30), split_rate=0.0, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    monitor = PassMonitor(tb)
    late = 300
    tb.slow_ranges = [(PCIE32 + 0x31_0000, PCIE32 + 0x31_1000, late)]
    for round_ in range(3):
        plan = [
            {"name": "long", "id": 1, "address": MEM32 + 0x30_0000, "beats": 8},
            {"name": "older", "id": 2, "address": MEM32 + 0x31_0000, "beats": 1 + 3 * round_, "late": late},
            {"name": "younger", "id": 3, "address": MEM32 + 0x32_0000, "beats": 4},
        ]
        got, expect = await stopped_r_order(tb, plan, 600)
        dut._log.info("R order %s, rule %s", got, expect)
        tb.check(got == expect, f"R order {got}, expected {expect}")
    for r in tb.r_log:
        tb.check(r["resp"] == OKAY, f"ID {r['id']} answered {r['resp']}")
    monitor.check()
    tb.finish()


@cocotb.test(timeout_time=40, timeout_unit="us")
async def test_older_behind_short_read(dut):
    """An older read behind a short read of its own ID, and a younger read of another ID, all ready."""
    tb = Tb(dut, seed=93, cpl_latency=(30, 30), split_rate=0.0, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    monitor = PassMonitor(tb)
    tb.slow_ranges = [(PCIE32 + 0x41_0000, PCIE32 + 0x41_1000, 150),
                      (PCIE32 + 0x43_0000, PCIE32 + 0x43_1000, 250)]
    for ahead in (1, 2, 4):
        plan = [
            {"name": "long", "id": 1, "address": MEM32 + 0x40_0000, "beats": 8},
            {"name": "ahead", "id": 2, "address": MEM32 + 0x41_0000, "beats": ahead, "late": 150},
            {"name": "older", "id": 2, "address": MEM32 + 0x42_0000, "beats": 1},
            {"name": "younger", "id": 3, "address": MEM32 + 0x43_0000, "beats": 2, "late": 250},
        ]
        got, expect = await stopped_r_order(tb, plan, 600)
        dut._log.info("read ahead of %d beats: R order %s, rule %s", ahead, got, expect)
        tb.check(got == expect, f"R order {got}, expected {expect}")
    for r in tb.r_log:
        tb.check(r["resp"] == OKAY, f"ID {r['id']} answered {r['resp']}")
    monitor.check()
    tb.finish()


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_pick_rule_mixed(dut):
    """Live and dead reads on eight IDs with RREADY toggling: no read passes one eligible for three cycles."""
    timeout = 2000
    tb = Tb(dut, seed=95, timeout=timeout, cpl_latency=(20, 300), bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    monitor = PassMonitor(tb)
    dead_low, dead_high = MEM32 + 0x50_0000, MEM32 + 0x54_0000
    tb.model.dead_ranges = [(dead_low, dead_high)]
    tb.slow_ranges = [(PCIE32 + 0x50_0000, PCIE32 + 0x54_0000, timeout + 1500)]
    tb.r_sink.set_pause_generator(iter(lambda: tb.rng.random() < 0.3, None))
    for n in range(3000):
        if tb.ar_source.count() < 2:
            ident = tb.rng.randint(0, 7)
            beats = tb.rng.choice([1, 1, 2, 3, 4, 8, 16])
            if ident < 2 and tb.rng.random() < 0.5:
                address = dead_low + 0x1000 * (n % 64)
            else:
                address = MEM32 + 0x1000 * (n % 32) + 0x40 * tb.rng.randint(0, 8)
            tb.read(address, beats, ident, 6)
        await RisingEdge(dut.clk)
    tb.r_sink.set_pause_generator(None)
    tb.r_pause(False)
    await tb.drain_all(4 * timeout)
    dead = [r for r in tb.r_log if r["resp"] == SLVERR]
    dut._log.info("%d reads, %d timed out", len(tb.r_log), len(dead))
    tb.check(len(dead) > 10, "too few reads timed out")
    monitor.check()
    await tb.cycles(2 * timeout)
    tb.finish()


@cocotb.test(timeout_time=80, timeout_unit="us")
async def test_pick_rule_storm(dut):
    """Dead device with the traffic of test_timeout_storm_73: no read passes one eligible for three cycles."""
    timeout = 3000
    tb = Tb(dut, seed=73, timeout=timeout)
    await tb.start()
    monitor = PassMonitor(tb)
    await dead_storm(tb, MEM32 + 0x20_0000)
    worst = max(r["cycle"] - r["start"] for r in tb.r_log)
    dut._log.info("worst answer %d cycles against %d", worst, timeout + 64)
    tb.check(worst <= timeout + 64, f"a read answered after {worst} cycles")
    monitor.check()
    await tb.cycles(2 * timeout)
    tb.finish()
