import cocotb
from cocotb.triggers import RisingEdge

from unit.outbound.outbound_env import SLVERR, Tb, contain_at_stall, leave_drain

MEM32 = 0x4000_0000


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_queued_write_deadline(dut):
    """Long writes accepted just behind a stalled burst are answered within timeout + 64."""
    timeout = 1500
    tb = Tb(dut, seed=211, timeout=timeout)
    await tb.start()
    # stalled burst (beats, size), then the writes queued behind it
    cases = [
        ((16, 6), [(256, 4)]),
        ((12, 6), [(64, 6), (64, 6)]),
        ((16, 6), [(256, 0)]),
        ((1, 6), [(256, 4), (1, 6)]),
    ]
    for case, (stalled_burst, queued) in enumerate(cases):
        tb.p_ready_rate = 0.0
        start = len(tb.b_log)
        address = MEM32 + 0x74_0000 + 0x8000 * case
        beats, size = stalled_burst
        tb.write(address, tb.random_write_beats(address, beats, size, 1), 3, size)
        for n, (beats, size) in enumerate(queued):
            queued_address = address + 0x1000 * (n + 1)
            tb.write(queued_address, tb.random_write_beats(queued_address, beats, size, 1), 4 + n, size)
        stalled = await contain_at_stall(tb, timeout + 200)
        tb.check(stalled is not None, f"case {case}: no stalled write reported")
        await tb.drain_all(2 * timeout)
        answers = tb.b_log[start:]
        tb.check(len(answers) == 1 + len(queued), f"case {case}: {len(answers)} B for {1 + len(queued)} writes")
        for b in answers:
            tb.check(b["resp"] == SLVERR, f"case {case}: B resp {b['resp']}")
            tb.check(b["cycle"] - b["start"] <= timeout + 64,
                     f"case {case}: B on ID {b['id']} after {b['cycle'] - b['start']} cycles")
        dut._log.info("case %d: B after %s cycles", case, [(b["id"], b["cycle"] - b["start"]) for b in answers])
        await leave_drain(tb)
    tb.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_queued_writes_healthy(dut):
    """Long writes queued back to back with posted credits free reach no deadline at a timeout of 1,500."""
    timeout = 1500
    tb = Tb(dut, seed=223, timeout=timeout)
    await tb.start()
    stalls = 0
    for case, bursts in enumerate([[(256, 4)] * 3, [(256, 0)] * 2, [(64, 6)] * 6, [(16, 6), (256, 4), (1, 6), (256, 4)]]):
        start = len(tb.b_log)
        for n, (beats, size) in enumerate(bursts):
            address = MEM32 + 0x78_0000 + 0x1000 * (4 * case + n)
            tb.write(address, tb.random_write_beats(address, beats, size, 1), n % 4, size)
        for _ in range(4 * timeout):
            await RisingEdge(dut.clk)
            stalls += int(dut.u_tag_tracker.write_stalled.value)
            if len(tb.b_log) - start == len(bursts):
                break
        answers = tb.b_log[start:]
        tb.check(len(answers) == len(bursts), f"case {case}: {len(answers)} B for {len(bursts)} writes")
        dut._log.info("case %d: B after %s cycles", case, [b["cycle"] - b["start"] for b in answers])
    tb.check(stalls == 0, f"write_stalled raised in {stalls} cycles")
    await tb.drain_all()
    tb.finish()
