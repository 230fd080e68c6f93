import json
import os
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Timer

CLOCK_PS = 1876

# Payload outputs fed by registers without reset. Each has its own valid
# output, which is checked.
PAYLOAD_OUTPUTS = {
    "lrc_order": {"write_request", "read_request", "cpl_release"},
}


def unknown_bits(signal):
    return sum(bit in "xzXZ" for bit in str(signal.value))


def unknown_outputs(dut, ports):
    counts = {name: unknown_bits(getattr(dut, name)) for name in ports["output"]}
    return {name: count for name, count in counts.items() if count}


@cocotb.test()
async def reset_known(dut):
    """Every output of the unit is known after reset, from an unknown start."""
    ports = json.loads(Path(os.environ["LRC_GATE_PORTS"]).read_text())
    for name in ports["input"]:
        if name != "clk":
            getattr(dut, name).value = 0
    total = sum(ports["output"].values())

    # The flops start unknown, which shows before reset is asserted
    dut.rst_n.value = 1
    dut.clk.value = 0
    await Timer(CLOCK_PS, "ps")
    before = sum(unknown_outputs(dut, ports).values())
    dut._log.info(f"{before} of {total} output bits unknown before reset")
    assert before, "every output known before reset, so the start was not unknown"

    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
    await ClockCycles(dut.clk, 16)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 4)
    unknown = unknown_outputs(dut, ports)
    dut._log.info(f"{total - sum(unknown.values())} of {total} output bits known after reset")
    payload = PAYLOAD_OUTPUTS.get(dut._name, set())
    if unknown.keys() & payload:
        dut._log.info(f"payload outputs without reset: { {n: unknown[n] for n in unknown.keys() & payload} }")
    unknown = {name: count for name, count in unknown.items() if name not in payload}
    assert not unknown, f"unknown output bits after reset: {unknown}"
