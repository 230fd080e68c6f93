import random

import cocotb

from cocotb_top_errors import contain_status
from cocotb_top_receive import reduced_testbench, status_errors
from env.link_model import tlp_credits
from env.tlp import decode
from model.refmodel import BURST_INCR
from model.rules import (PAGE, device_capabilities, expected_initfc, max_payload_supported, named_config,
                         payload_code, posted_data_credits)
from tb import HOST_BUFFER, Testbench

BEAT_SIZE = 6                   # AWSIZE of a 64-byte beat
PAYLOAD_FIELD = 0x7             # Max_Payload_Size Supported in Device Capabilities
QUICK_B = 10
LATE_B = 3000
RANDOM_LATE_B = 200
LAP_SIZES = (16,) + (4096,) * 7 + (4048, 16)
LAP_BASE = HOST_BUFFER + 0x10_0000
RANDOM_SLOT = 1024
RANDOM_MPS = 512


# HOST AND DEVICE
class HostB:
    """Gives every B of the host memory model delay() cycles after its write's last W beat."""

    def __init__(self, host, delay):
        self.delay = delay
        timed = set()
        advance = host._advance

        def advance_with_b_delay():
            advance()
            for write in host.b_queue:
                if id(write) not in timed:
                    timed.add(id(write))
                    write.b_due = write.done_cycle + self.delay()

        host._advance = advance_with_b_delay


class DeviceWrites:
    """Device MWrs in the order sent, each matched to the AXI write of the same position."""

    def __init__(self, tb, seed):
        self.tb = tb
        self.rng = random.Random(seed)
        self.tlps = []

    def send(self, address, size):
        self.tlps.append(self.tb.device_write(address, self.rng.randbytes(size)))

    def waiting(self):
        return sum(1 for _, raw, _ in self.tb.link.tx_app if tlp_credits(raw)[0] == "P")

    def done(self):
        tb = self.tb
        writes = tb.host.writes
        return (len(writes) >= len(self.tlps) and all(write.b_cycle is not None for write in writes)
                and tb.link.outstanding() == 0 and tb.host.idle())

    def progress(self):
        tb = self.tb
        answered = sum(write.b_cycle is not None for write in tb.host.writes)
        return (f"{len(tb.host.writes)} AXI writes of {len(self.tlps)} device writes, {answered} answered, "
                f"{self.waiting()} waiting for posted credit and {len(tb.link.replay_buffer)} unacknowledged "
                f"at the device")

    async def wait(self, cycles, what):
        await self.tb.wait_for(self.done, cycles, lambda: f"{what}: {self.progress()}")

    def errors(self):
        tb = self.tb
        writes = tb.host.writes
        errors = []
        if len(writes) != len(self.tlps):
            errors.append(f"{len(writes)} AXI writes for {len(self.tlps)} device writes")
        for index, (raw, write) in enumerate(zip(self.tlps, writes)):
            header = decode(raw)
            name = f"write {index} ({len(tb.inbound.host_write(raw))} bytes at {header.address:#x})"
            address, beats, data = tb.inbound.host_write_burst(raw)
            got = (write.address, write.beats, write.size, write.burst, write.axi_id)
            if got != (address, beats, BEAT_SIZE, BURST_INCR, 0):
                errors.append(f"{name}: AW address {write.address:#x}, {write.beats} beats, size {write.size}, "
                              f"burst {write.burst}, ID {write.axi_id}, expected {address:#x} and {beats} beats")
            if write.data != data:
                wrong = sorted(byte for byte in set(data) | set(write.data) if write.data.get(byte) != data.get(byte))
                errors.append(f"{name}: {len(wrong)} bytes differ from its payload or strobes, "
                              f"{wrong[0]:#x} to {wrong[-1]:#x}")
        return errors


async def quiet_errors(tb, since):
    """No error logged, no containment and no disable request after link up."""
    errors = await status_errors(tb)
    contain = await contain_status(tb)
    if contain:
        errors.append(f"CONTAIN_STATUS {contain:#x}")
    raised = [cycle for cycle, value in tb.disable_log if value and cycle > since]
    if raised:
        errors.append(f"link_disable_req raised at cycle {raised[0]}")
    return errors


async def set_payload(tb, code):
    tb.bridge.mps_code = code
    await tb.write_reg("LRC_CFG_DEVICE_CONTROL", code << tb.reg("LRC_CFG_DEVCTL_MPS_SHIFT")
                       | 2 << tb.reg("LRC_CFG_DEVCTL_MRRS_SHIFT"))


# RING LAP
@cocotb.test()
async def posted_ring_lap_default(dut):
    """MPS 4,096. A 4-byte write with B at once, then 16 bytes, seven of 4,096, 4,048 and 16 bytes with
    every B 3,000 cycles after the last W beat. Again after an 8-byte write, so the second lap is shifted."""
    config = named_config("LRC_DEFAULT_CONFIG")
    assert max_payload_supported(config) == 4096, "the default configuration does not support MPS 4,096"
    tb = Testbench(dut, seed=81)
    await tb.bring_up(mps_code=payload_code(4096))
    tb.track_inbound()
    since = tb.cycle
    credits = sum((size + 15) // 16 for size in LAP_SIZES)
    tb.log.info("one lap takes %d data credits, %d advertised by the rule, %s by the root port",
                credits, posted_data_credits(config), tb.link.peer_initfc.get("P"))

    rng = random.Random(81)

    def quick():
        return rng.randint(0, QUICK_B)

    host_b = HostB(tb.host, quick)
    writes = DeviceWrites(tb, 81)
    for lap, lead in enumerate((4, 8)):
        base = LAP_BASE + lap * 0x10_0000
        host_b.delay = quick
        writes.send(base, lead)
        await writes.wait(4000, f"lead write of lap {lap}")

        host_b.delay = lambda: LATE_B
        for index, size in enumerate(LAP_SIZES):
            writes.send(base + PAGE * (index + 1), size)
        await writes.wait(40000, f"lap {lap}")

    errors = writes.errors()
    errors += await quiet_errors(tb, since)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


async def random_writes(dut, seed, count):
    tb, _ = reduced_testbench(dut, seed)
    await tb.bring_up(mps_code=payload_code(RANDOM_MPS))
    tb.track_inbound()
    since = tb.cycle
    rng = random.Random(seed)
    HostB(tb.host, lambda: rng.randint(0, RANDOM_LATE_B))
    writes = DeviceWrites(tb, seed)
    for index in range(count):
        size = rng.randint(1, RANDOM_MPS)
        offset = rng.randrange(RANDOM_SLOT - size + 1)

        # An unaligned start adds a DW, which must stay within MPS
        size = min(size, RANDOM_MPS - offset % 4)
        writes.send(HOST_BUFFER + RANDOM_SLOT * index + offset, size)
    await writes.wait(150 * count, f"{count} random writes")
    tb.log.info("%d random writes done at cycle %d", count, tb.cycle)

    errors = writes.errors()
    errors += await quiet_errors(tb, since)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


@cocotb.test()
async def posted_ring_random_s91(dut):
    """LRC_FORMAL_CONFIG, MPS 512, 120 writes of 1 to 512 bytes, B up to 200 cycles late."""
    await random_writes(dut, 91, 120)


@cocotb.test()
async def posted_ring_random_s92(dut):
    """As posted_ring_random_s91 on another seed."""
    await random_writes(dut, 92, 120)


@cocotb.test()
async def posted_ring_random_s94(dut):
    """As posted_ring_random_s91 on another seed."""
    await random_writes(dut, 94, 120)


# MAX_PAYLOAD_SIZE SUPPORTED
async def payload_supported(tb, config, count, seed):
    """Device Capabilities and the posted InitFC against the model, then writes of the size that
    Device Capabilities reports, with Device Control MPS set to it as software would."""
    await tb.bring_up()
    tb.track_inbound()
    since = tb.cycle
    errors = []
    capabilities = await tb.read_reg("LRC_CFG_DEVICE_CAP")
    if capabilities != device_capabilities(config):
        errors.append(f"Device Capabilities {capabilities:#010x}, expected {device_capabilities(config):#010x}")
    posted = tb.link.peer_initfc.get("P")
    if posted != expected_initfc(config)["P"]:
        errors.append(f"InitFC P {posted}, expected {expected_initfc(config)['P']}")

    code = capabilities & PAYLOAD_FIELD
    size = 128 << code
    if posted is None or posted[1] * 16 < size:
        errors.append(f"InitFC P {posted} does not cover the {size}-byte Max_Payload_Size Supported")
    await set_payload(tb, code)
    writes = DeviceWrites(tb, seed)
    for index in range(count):
        writes.send(HOST_BUFFER + PAGE * index, size)
    try:
        await writes.wait(20000, f"{count} writes of {size} bytes")
    except AssertionError as stuck:
        errors.append(str(stuck))
    else:
        errors += writes.errors()
    errors += await quiet_errors(tb, since)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:16])


@cocotb.test()
async def payload_supported_reduced(dut):
    """LRC_FORMAL_CONFIG: Device Capabilities gives 512 bytes, InitFC covers it, and eight writes of
    that size reach the host."""
    tb, config = reduced_testbench(dut, 95)
    await payload_supported(tb, config, 8, 95)


@cocotb.test()
async def payload_supported_default(dut):
    """As payload_supported_reduced in the default configuration, with four writes of 4,096 bytes."""
    tb = Testbench(dut, seed=96)
    await payload_supported(tb, named_config("LRC_DEFAULT_CONFIG"), 4, 96)
