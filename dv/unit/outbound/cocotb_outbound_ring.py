import cocotb
from cocotb.triggers import RisingEdge

from unit.outbound.outbound_env import OKAY, Tb

MEM32 = 0x4000_0000


class RingProbe:
    """Cycles in which a direct load's second line is refused, and the fullest ring read queue."""

    def __init__(self, tb):
        self.tb = tb
        self.second_refused = 0
        self.direct_reads = 0
        self.queue_peak = 0
        cocotb.start_soon(self.run())

    async def run(self):
        read = self.tb.dut.u_tag_tracker.u_read
        while True:
            await RisingEdge(self.tb.dut.clk)
            self.second_refused += int(read.second_left.value)
            self.direct_reads += int(read.direct_read.value) >> 9
            self.queue_peak = max(self.queue_peak, int(read.u_ring_queue.count.value))


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_ring_refusals_around_direct_loads(dut):
    """A busy ring refuses reads of direct loads and of the planner: data stays with its beat."""
    tb = Tb(dut, seed=223, cpl_latency=(10, 40), bad_rate=0.0, duplicate_rate=0.0)
    tb.ring_ready_rate = 0.4
    await tb.start()
    probe = RingProbe(tb)

    # first beats at every DW offset, so that many span two ring lines
    n = 0
    for _ in range(8):
        for offset in range(0, 0x80, 0x0C):
            for beats, size in ((1, 6), (2, 6), (4, 5), (8, 4)):
                n += 1
                tb.read(MEM32 + 0x1000 * (n % 64) + offset, beats, n % 4, size)
                if n % 3 == 0:
                    tb.r_pause(False)
                    await tb.drain_all()
                tb.r_pause(tb.rng.random() < 0.3)
                await tb.cycles(tb.rng.randint(0, 6))
    tb.r_pause(False)
    await tb.drain_all()

    tb.check(all(r["resp"] == OKAY for r in tb.r_log), "a read was not answered OKAY")
    tb.check(probe.direct_reads > 0, "no direct load read the ring")
    tb.check(probe.second_refused > 0, "no second line of a direct load was refused")
    tb.check(probe.queue_peak == 2, f"the ring read queue peaked at {probe.queue_peak}")
    dut._log.info("%d reads, %d direct ring reads, %d refused second lines, queue peak %d",
                  len(tb.ar_log), probe.direct_reads, probe.second_refused, probe.queue_peak)
    tb.finish()
