"""Tests of lrc_tx_queue against a plain list."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from unit.common.common_models import cycle_watchdog, reset, start_clock

# A head that leaves right after an entry was stored may leave the head empty
# for this many cycles while the register file is read.
REFILL_CYCLES = 2


@cocotb.test()
async def random_push_pop_flush(dut):
    start_clock(dut)
    cocotb.start_soon(cycle_watchdog(dut.clk, 30_000))
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    rng = random.Random(57)
    dut.flush.value = 0
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.in_data.value = 0
    await reset(dut)

    model = []
    pushes = pops = flushes = full_cycles = follows = 0
    waiting = 0
    for cycle in range(20_000):
        phase = (cycle // 500) % 4
        push_rate, pop_rate = [(0.8, 0.3), (0.3, 0.8), (0.6, 0.6), (1.0, 1.0)][phase]
        await FallingEdge(dut.clk)
        assert int(dut.count.value) == len(model), cycle
        assert bool(dut.in_ready.value) == (len(model) < depth), cycle
        out_valid = bool(dut.out_valid.value)
        if out_valid:
            assert model, cycle
            assert int(dut.out_data.value) == model[0], cycle
        waiting = waiting + 1 if model and not out_valid else 0
        assert waiting <= REFILL_CYCLES, cycle
        if len(model) == depth:
            full_cycles += 1

        flush = rng.random() < 0.004
        in_valid = rng.random() < push_rate
        out_ready = rng.random() < pop_rate
        data = rng.getrandbits(width)
        dut.flush.value = flush
        dut.in_valid.value = in_valid
        dut.in_data.value = data
        dut.out_ready.value = out_ready
        if flush:
            model.clear()
            flushes += 1
            continue
        push = in_valid and len(model) < depth
        after = model + [data] if push else list(model)

        # the follower is the entry behind the head, or the head to come
        await ReadOnly()
        if bool(dut.follow_valid.value):
            position = 1 if out_valid else 0
            assert len(after) > position, cycle
            assert int(dut.follow_data.value) == after[position], cycle
            follows += 1

        if out_ready and out_valid:
            after.pop(0)
            pops += 1
        if push:
            pushes += 1
        model = after
    assert pushes > 1000 and pops > 1000 and flushes > 10 and full_cycles > 100 and follows > 1000
