import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cocotb_top_dma import fill, settle
from cocotb_top_mmio import pattern, read_and_check, write_and_check
from env.pcie_adapter import describe_peer, enumerate_ecam, peer_tree
from tb import BAR2_SIZE, BAR_SIZE, HOST_BUFFER, MEM_WINDOW, MSI_ADDRESS, Testbench

# Outputs that must be known from the first cycle after reset
CONTROL_OUTPUTS = [
    "s_axi_awready", "s_axi_wready", "s_axi_bvalid", "s_axi_arready", "s_axi_rvalid",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
    "apb_pready", "apb_pslverr",
    "intx", "err_cor", "err_nonfatal", "err_fatal",
    "link_tx_valid", "link_retrain_req", "link_hot_reset_req", "link_disable_req",
]


def unknown_controls(dut):
    return [name for name in CONTROL_OUTPUTS if any(bit in "xzXZ" for bit in str(getattr(dut, name).value))]


@cocotb.test()
async def reset_known(dut):
    """Every control output is known after reset, from an unknown start."""
    tb = Testbench(dut)
    await tb.start()
    for _ in range(200):
        unknown = unknown_controls(dut)
        assert not unknown, f"unknown after reset at cycle {tb.cycle}: {unknown}"
        await RisingEdge(dut.clk)


@cocotb.test()
async def smoke(dut):
    """Enumeration, one MMIO write and read, one DMA write and one MSI."""
    tb = Testbench(dut)
    await tb.start()
    unknown = unknown_controls(dut)
    assert not unknown, f"unknown after reset: {unknown}"
    await tb.link_active()
    await tb.configure(subordinate_bus=0xFF)
    tb.track_inbound()

    # ENUMERATION
    async def read32(bus, device, function, register):
        return await tb.ecam_read(bus, device, function, register)

    async def write32(bus, device, function, register, value):
        await tb.ecam_write(bus, device, function, register, value)

    def order(entry):
        return (entry["bus"], entry["device"], entry["function"])

    found, _ = await enumerate_ecam(read32, write32, root_bus=0, secondary_bus=1)
    peer = peer_tree("endpoint", bar_sizes=(BAR_SIZE,), prefetchable_bar=BAR2_SIZE)
    await peer.enumerate()
    found = sorted(found, key=order)
    expected = sorted(describe_peer(peer), key=order)
    assert found == expected, f"\nECAM:  {found}\npeer:  {expected}"
    tb.setup_endpoints()

    # MMIO
    await write_and_check(tb, MEM_WINDOW + 0x100, pattern(3, 64))
    await read_and_check(tb, MEM_WINDOW + 0x100, 64)

    # DMA AND MSI
    data = fill(5, 128)
    tb.device_write(HOST_BUFFER, data)
    tb.device_write(MSI_ADDRESS, (0x41).to_bytes(4, "little"))
    await settle(tb)
    written = bytes(tb.host.read_byte(HOST_BUFFER + index) for index in range(len(data)))
    assert written == data, "DMA write differs in host memory"
    msi = [write for write in tb.host.writes if write.address & ~0xFFF == MSI_ADDRESS]
    assert len(msi) == 1, f"{len(msi)} MSI writes at the host"
    assert tb.host.read_byte(MSI_ADDRESS) == 0x41

    await ClockCycles(dut.clk, 100)
    tb.check()
