import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from env.ltssm import signal_bit
from env.pcie_adapter import describe_peer, enumerate_ecam, peer_tree
from model.refmodel import DECERR, OKAY, SLVERR
from model.rules import expected_initfc, named_config
from tb import BAR2_SIZE, BAR_SIZE, ECAM_WINDOW, HOLE, MEM_WINDOW, Testbench


@cocotb.test()
async def build_only(dut):
    """Elaboration check used to compile the shared build once."""
    await cocotb.triggers.Timer(1, "ns")


@cocotb.test()
async def bring_up(dut):
    """Reset: ports quiet, disable request until link down, FC init values, DL_Active."""
    tb = Testbench(dut)
    await tb.start(reset_cycles=1)
    dut.rst_n.value = 0
    quiet = {"s_axi_awready": 0, "s_axi_wready": 0, "s_axi_arready": 0, "apb_pready": 0, "link_tx_valid": 0}
    dut.s_axi_awvalid.value = 0
    for _ in range(20):
        await RisingEdge(dut.clk)
        for name in quiet:
            quiet[name] |= signal_bit(getattr(dut, name), default=1)
    assert not any(quiet.values()), f"ports active in reset: {quiet}"

    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 3)
    assert signal_bit(dut.link_disable_req, default=0) == 1, "link_disable_req low after reset"
    await tb.link_active()
    assert tb.driver.ltssm.downs == 0 and tb.driver.ltssm.ups == 1
    expected = expected_initfc(named_config("LRC_DEFAULT_CONFIG"))
    assert tb.link.peer_initfc == expected, tb.link.peer_initfc

    value = await tb.read_reg("LRC_ID")
    assert value == tb.reg("LRC_ID_RESET"), f"ID {value:#x}"
    status = await tb.read_reg("LRC_LINK_STATUS")
    assert status & tb.reg("LRC_LINK_STATUS_UP"), f"LINK_STATUS {status:#x}"
    assert (status & tb.reg("LRC_LINK_STATUS_DL_MASK")) >> tb.reg("LRC_LINK_STATUS_DL_SHIFT") == 3
    await tb.cycles(3000)
    tb.check()


@cocotb.test()
async def window_miss(dut):
    """Accesses that hit no enabled window get DECERR without a TLP."""
    tb = Testbench(dut)
    await tb.bring_up()
    before = len(tb.port.received)
    write = await tb.within(tb.cpu.write(HOLE + 0x40, bytes(range(64))), 2000, "write to hole")
    assert write.resp == DECERR, write.resp
    read = await tb.within(tb.cpu.read(HOLE + 0x1000, 128), 2000, "read from hole")
    assert read.resp == DECERR, read.resp

    # a disabled window misses as well
    window = tb.outbound.windows[0]
    window.enable = False
    await tb.program_window(0, window)
    read = await tb.within(tb.cpu.read(MEM_WINDOW, 4), 2000, "read from disabled window")
    assert read.resp == DECERR, read.resp
    await tb.cycles(1000)
    assert len(tb.port.received) == before, "a window miss reached the link"
    tb.check()


@cocotb.test()
async def ecam_local_and_device(dut):
    """ECAM reads and writes: own configuration space, device, nothing behind."""
    tb = Testbench(dut)
    await tb.bring_up()

    ids = await tb.ecam_read(0, 0, 0, 0x000)
    assert ids == 0x00021234, f"root port IDs {ids:#x}"
    apb_view = await tb.read_reg("LRC_CFG_ID")
    assert apb_view == ids
    await tb.ecam_write(0, 0, 0, 0x03C, 0x5A)
    line = await tb.read_reg("LRC_CFG_BRIDGE_CONTROL")
    assert line & 0xFF == 0x5A, f"interrupt line {line:#x}"

    endpoint = tb.endpoints[0]
    ids = await tb.ecam_read(1, 0, 0, 0x000)
    assert ids == endpoint.vendor_id | (endpoint.device_id << 16), f"device IDs {ids:#x}"
    await tb.ecam_write(1, 0, 0, 0x03C, 0x33)
    assert endpoint.interrupt_line == 0x33

    for bus, device in ((1, 1), (0, 3), (9, 0)):
        before = len(tb.port.received)
        value = await tb.ecam_read(bus, device, 0, 0)
        assert value == 0xFFFFFFFF, f"{bus}:{device} read {value:#x}"
        assert len(tb.port.received) == before, f"{bus}:{device} reached the link"

    read = await tb.within(tb.cpu.read(ECAM_WINDOW | (1 << 20), 4, size=2), 100000, "ECAM read")
    assert read.resp == OKAY
    wide = await tb.within(tb.cpu.read(ECAM_WINDOW | (1 << 20), 4), 100000, "full-width ECAM read")
    assert wide.resp == SLVERR, f"full-width configuration read answered {wide.resp}"

    tb.check()


async def enumerate_against_peer(dut, tree, options):
    tb = Testbench(dut, tree=tree)
    await tb.bring_up(subordinate_bus=0xFF)

    async def read32(bus, device, function, register):
        return await tb.ecam_read(bus, device, function, register)

    async def write32(bus, device, function, register, value):
        await tb.ecam_write(bus, device, function, register, value)

    found, last_bus = await enumerate_ecam(read32, write32, root_bus=0, secondary_bus=1)
    peer = peer_tree(tree, **options)
    await peer.enumerate()
    expected = describe_peer(peer)

    # The peer lists functions depth first, the ECAM scan bus by bus
    def order(entry):
        return (entry["bus"], entry["device"], entry["function"])

    found = sorted(found, key=order)
    expected = sorted(expected, key=order)
    assert found == expected, f"\nECAM:  {found}\npeer:  {expected}"
    tb.check()


@cocotb.test()
async def enumerate_endpoint(dut):
    """ECAM enumeration of one endpoint, compared with the cocotbext-pcie root complex."""
    await enumerate_against_peer(dut, "endpoint", dict(bar_sizes=(BAR_SIZE,), prefetchable_bar=BAR2_SIZE))


@cocotb.test()
async def enumerate_switch(dut):
    """ECAM enumeration of a switch with two endpoints, compared with the peer."""
    await enumerate_against_peer(dut, "switch", dict(count=2))
