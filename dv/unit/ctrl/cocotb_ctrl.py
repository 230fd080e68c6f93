import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from cocotbext.pcie.core.bridge import RootPort
from cocotbext.pcie.core.caps import MsiCapability
from cocotbext.pcie.core.port import SimPort

from ctrl_env import CtrlBench, LINK_DOWN, LINK_TRAINING, LINK_UP, LINK_DISABLED, DL_ACTIVE

# Read-only values where the port describes itself (x8, 32 GT/s, 10-bit tags,
# programmable completion timeout, its own INTA): DW index -> (bits, value).
SELF_DESCRIPTION = {
    0x0F: (0x0000FF00, 0x00000100),  # Interrupt Pin INTA
    0x15: (0xFFFFFFFF, 0x00180085),  # Link Capabilities
    0x1B: (0xFFFFFFFF, 0x00030017),  # Device Capabilities 2
    0x1D: (0xFFFFFFFF, 0x0000003E),  # Link Capabilities 2
}

# Registers whose write behaviour follows the model, with the bits compared.
# Bits left out are read-only here: BIST start, PM data select and scale,
# Read Completion Boundary, and the optional Device Control 2 and Link
# Control 2 features the port does not implement.
WRITE_COMPARE = {
    0x01: 0xFFFFFFFF, 0x03: 0xBFFFFFFF, 0x06: 0xFFFFFFFF, 0x07: 0xFFFFFFFF,
    0x08: 0xFFFFFFFF, 0x09: 0xFFFFFFFF, 0x0A: 0xFFFFFFFF, 0x0B: 0xFFFFFFFF,
    0x0C: 0xFFFFFFFF, 0x0F: 0xFFFF00FF, 0x11: 0x00000003, 0x14: 0xFFFFFFFF,
    0x16: 0xFFFFFFF7, 0x19: 0xFFFFFFFF, 0x1C: 0x0000131F, 0x1E: 0x0000003F,
    0x21: 0xFFFFFFFF, 0x22: 0xFFFFFFFF, 0x23: 0xFFFFFFFF, 0x24: 0xFFFFFFFF,
}

# Smallest and largest completion timeout in cycles, as the register map states them
CPL_TIMEOUT_FLOOR = 1024
CPL_TIMEOUT_CEILING = 0x7FFFFFFF


def cpl_timeout_value(value):
    if 0 < value < CPL_TIMEOUT_FLOOR:
        return CPL_TIMEOUT_FLOOR
    return min(value, CPL_TIMEOUT_CEILING)


def root_port_model():
    # The model's downstream port starts link traffic at once, so it gets a
    # peer that is otherwise unused.
    port = RootPort()
    port.downstream_port.connect(SimPort())
    msi = MsiCapability()
    msi.msi_64bit_address_capable = True
    port.register_capability(msi)
    return port


async def model_read(port, index):
    value = await port.read_config_register(index)
    return 0 if value is None else value & 0xFFFFFFFF


async def expected_reset(port, index):
    value = await model_read(port, index)
    if index in SELF_DESCRIPTION:
        bits, ours = SELF_DESCRIPTION[index]
        value = (value & ~bits) | ours
    return value


@cocotb.test()
async def test_reset_and_first_access(dut):
    """PREADY low in reset, disable request held until link down, access in the first cycle."""
    tb = CtrlBench(dut)
    tb.set_link(up=True, state=LINK_UP)
    dut.psel.value = 1
    dut.penable.value = 0
    for phase in range(6):
        await RisingEdge(dut.clk)
        dut.penable.value = phase & 1
        await ReadOnly()
        assert int(dut.pready.value) == 0, "PREADY high in reset"
        assert int(dut.ecam_ready.value) == 0, "ECAM ready high in reset"
        assert int(dut.link_disable_req.value) == 1, "disable request low in reset"
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.rst_n.value = 1

    # APB and ECAM accesses in the first cycle after reset
    ecam = cocotb.start_soon(tb.ecam(tb.regs.CFG_ID // 4, align=False))
    data, error, _ = await tb.apb(tb.regs.ID, align=False)
    assert (data, error) == (tb.regs.ID_RESET, 0), f"ID {data:#x}"
    assert await ecam == 0x00021234

    # disable request held while the link stays up
    for _ in range(40):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.link_disable_req.value) == 1, "disable request dropped with link up"
    await RisingEdge(dut.clk)
    tb.set_link(up=False, state=LINK_DISABLED)
    await tb.wait_for(lambda: int(dut.link_disable_req.value) == 0, 8, "disable request drop")
    assert int(dut.drain_link_reset.value) == 0


@cocotb.test()
async def test_config_reset_values(dut):
    """Every DW of the header and capabilities against the cocotbext-pcie root port."""
    tb = CtrlBench(dut)
    await tb.reset()
    port = root_port_model()
    for index in range(0x00, 0x30):
        expected = await expected_reset(port, index)
        apb_value = await tb.read(index * 4)
        ecam_value = await tb.ecam(index)
        assert apb_value == expected, f"APB DW {index:#x}: {apb_value:#010x} != {expected:#010x}"
        assert ecam_value == expected, f"ECAM DW {index:#x}: {ecam_value:#010x} != {expected:#010x}"

    # the vendor capability, and unimplemented space reads zero
    assert await tb.read(tb.regs.VSEC) == tb.regs.VSEC_CAP_RESET
    assert await tb.read(tb.regs.VSEC_HEADER) == tb.regs.VSEC_HEADER_RESET
    assert await tb.read(tb.regs.VSEC_ERR_SEVERITY) == tb.regs.ERR_SEVERITY_RESET
    assert await tb.read(tb.regs.VSEC_STORM_THRESHOLD) == tb.regs.STORM_THRESHOLD_RESET
    assert await tb.read(tb.regs.VSEC_STORM_WINDOW) == tb.regs.STORM_WINDOW_RESET
    for address in (0x0C0, 0x0FC, 0x144, 0x800, 0xFFC):
        data, error, _ = await tb.apb(address)
        assert (data, error) == (0, 0), f"{address:#x} reads {data:#x} error {error}"


@cocotb.test()
async def test_config_writes_vs_model(dut):
    """Random writes with random byte enables, RTL and model read back alike."""
    tb = CtrlBench(dut, cycle_limit=40000)
    await tb.reset()
    port = root_port_model()
    rng = random.Random(7)
    for _ in range(160):
        index = rng.choice(sorted(WRITE_COMPARE))
        data = rng.getrandbits(32)
        enable = rng.randrange(1, 16)
        # keep the hot reset and disable requests quiet in this test
        if index == 0x0F:
            data &= ~(1 << 22)
        if index == 0x16:
            data &= ~(1 << 4)
        await port.write_config_register(index, data, enable)
        if rng.random() < 0.5:
            await tb.write(index * 4, data, enable)
        else:
            await tb.ecam(index, True, data, enable)
        expected = await model_read(port, index)
        if index in SELF_DESCRIPTION:
            bits, ours = SELF_DESCRIPTION[index]
            expected = (expected & ~bits) | ours
        got = await tb.read(index * 4)
        compare = WRITE_COMPARE[index]
        assert got & compare == expected & compare, \
            f"DW {index:#x} after write {data:#010x}/{enable:#x}: {got:#010x} != {expected:#010x}"


@cocotb.test()
async def test_config_controls(dut):
    """Settings, link requests and link status driven by configuration registers."""
    tb = CtrlBench(dut)
    await tb.reset()
    regs = tb.regs

    await tb.write(regs.CFG_BUS, 0x00050201)
    await tb.write(regs.CFG_COMMAND, regs.CFG_COMMAND_MEM_EN | regs.CFG_COMMAND_BUS_MASTER)
    await tb.write(regs.CFG_DEVICE_CONTROL, (2 << regs.CFG_DEVCTL_MPS_SHIFT) |
                   (3 << regs.CFG_DEVCTL_MRRS_SHIFT))
    await tb.write(regs.CFG_DEVICE_CONTROL2, regs.CFG_DEVCTL2_TEN_BIT_TAG |
                   regs.CFG_DEVCTL2_IDO_REQUEST | 0x2)
    await tb.write(regs.CFG_MEM_BASE_LIMIT, 0xC010C000)
    await tb.cycles(3)
    assert int(dut.settings_requester_id.value) == 0x0100
    assert int(dut.settings_secondary_bus.value) == 2
    assert int(dut.settings_subordinate_bus.value) == 5
    assert int(dut.settings_mem_enable.value) == 1
    assert int(dut.settings_bus_master_enable.value) == 1
    assert int(dut.settings_max_payload.value) == 2
    assert int(dut.settings_max_read_request.value) == 3
    assert int(dut.settings_ten_bit_tag_enable.value) == 1
    assert int(dut.settings_ido_request_enable.value) == 1
    assert int(dut.settings_bridge_mem_base.value) == 0xC0000000
    assert int(dut.settings_bridge_mem_limit.value) == 0xC01FFFFF
    assert int(dut.settings_cpl_timeout_cycles.value) == 2_665_000

    # completion timeout override and disable
    await tb.write(regs.CPL_TIMEOUT, 1234)
    await tb.cycles(3)
    assert int(dut.settings_cpl_timeout_cycles.value) == 1234
    await tb.write(regs.CPL_TIMEOUT, 0)
    await tb.write(regs.CFG_DEVICE_CONTROL2, regs.CFG_DEVCTL2_CTO_DISABLE)
    await tb.cycles(3)
    assert int(dut.settings_cpl_timeout_cycles.value) == CPL_TIMEOUT_CEILING

    # retrain is a one-cycle request
    monitor = cocotb.start_soon(count_high(dut.link_retrain_req, 12))
    await tb.write(regs.CFG_LINK_CONTROL, regs.CFG_LINKCTL_RETRAIN)
    pulses = await monitor
    assert pulses == 1, f"retrain request lasted {pulses} cycles"
    assert await tb.read(regs.CFG_LINK_CONTROL) & regs.CFG_LINKCTL_RETRAIN == 0

    # secondary bus reset holds the hot reset request
    await tb.write(regs.CFG_BRIDGE_CONTROL, regs.CFG_BRIDGE_SEC_BUS_RESET)
    await ReadOnly()
    assert int(dut.link_hot_reset_req.value) == 1
    await RisingEdge(dut.clk)
    await tb.write(regs.CFG_BRIDGE_CONTROL, 0)
    await ReadOnly()
    assert int(dut.link_hot_reset_req.value) == 0
    await RisingEdge(dut.clk)

    # link disable holds the disable request
    await tb.write(regs.CFG_LINK_CONTROL, regs.CFG_LINKCTL_DISABLE)
    await ReadOnly()
    assert int(dut.link_disable_req.value) == 1
    await RisingEdge(dut.clk)
    await tb.write(regs.CFG_LINK_CONTROL, 0)
    await ReadOnly()
    assert int(dut.link_disable_req.value) == 0
    await RisingEdge(dut.clk)

    # link status follows the LTSSM and DL state
    tb.set_link(up=False, state=LINK_TRAINING)
    status = await tb.read(regs.CFG_LINK_CONTROL) >> 16
    assert status == (regs.CFG_LINKSTA_TRAINING >> 16), f"{status:#x}"
    tb.set_link(up=True, state=LINK_UP, dl=DL_ACTIVE)
    value = await tb.read(regs.CFG_LINK_CONTROL)
    assert (value & regs.CFG_LINKSTA_SPEED_MASK) >> regs.CFG_LINKSTA_SPEED_SHIFT == 5
    assert (value & regs.CFG_LINKSTA_WIDTH_MASK) >> regs.CFG_LINKSTA_WIDTH_SHIFT == 8
    assert value & regs.CFG_LINKSTA_DL_ACTIVE
    link = await tb.read(regs.LINK_STATUS)
    assert link == regs.LINK_STATUS_UP | (LINK_UP << regs.LINK_STATUS_STATE_SHIFT) | \
        (DL_ACTIVE << regs.LINK_STATUS_DL_SHIFT), f"{link:#x}"


def bridge_register_table(regs):
    """(offset, reset, writable, fixed ones) of every RW bridge register."""
    table = [
        (regs.CONTROL, 0, regs.CONTROL_STRICT_POSTED | regs.CONTROL_ECRC_CHECK, 0),
        (regs.CPL_TIMEOUT, 0, 0xFFFFFFFF, 0),
        (regs.CRS_RETRY, regs.CRS_RETRY_RESET, regs.CRS_RETRY_MASK, 0),
        (regs.REPLAY_TIMER, 0, regs.DL_TIMER_MASK, 0),
        (regs.ACKNAK_LATENCY, 0, regs.DL_TIMER_MASK, 0),
        (regs.UPDATEFC_PERIOD, 0, regs.DL_TIMER_MASK, 0),
        (regs.MSI_BASE_LO, regs.MSI_BASE_LO_RESET, regs.GRANULE_MASK, 0),
        (regs.MSI_BASE_HI, regs.MSI_BASE_HI_RESET, 0xFFFFFFFF, 0),
        (regs.MSI_LIMIT_LO, regs.MSI_LIMIT_LO_RESET, regs.GRANULE_MASK, 0xFFF),
        (regs.MSI_LIMIT_HI, 0, 0xFFFFFFFF, 0),
        (regs.STORM_THRESHOLD, regs.STORM_THRESHOLD_RESET, regs.STORM_THRESHOLD_MASK, 0),
        (regs.STORM_WINDOW, regs.STORM_WINDOW_RESET, 0xFFFFFFFF, 0),
    ]
    for n in range(regs.NUM_WINDOWS):
        table += [
            (regs.WIN_CTRL(n), 0, regs.WIN_CTRL_ENABLE | regs.WIN_CTRL_KIND_MASK, 0),
            (regs.WIN_BASE_LO(n), 0, regs.GRANULE_MASK, 0),
            (regs.WIN_BASE_HI(n), 0, 0xFFFFFFFF, 0),
            (regs.WIN_LIMIT_LO(n), regs.WIN_LIMIT_LO_RESET, regs.GRANULE_MASK, 0xFFF),
            (regs.WIN_LIMIT_HI(n), 0, 0xFFFFFFFF, 0),
            (regs.WIN_TARGET_LO(n), 0, regs.GRANULE_MASK, 0),
            (regs.WIN_TARGET_HI(n), 0, 0xFFFFFFFF, 0),
        ]
    return table


def strobe_merge(old, data, strobe):
    mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
    return (old & ~mask) | (data & mask)


@cocotb.test()
async def test_bridge_registers(dut):
    """Reset value, byte-strobed writes and read back of every bridge register."""
    tb = CtrlBench(dut, cycle_limit=60000)
    await tb.reset()
    regs = tb.regs
    rng = random.Random(11)
    table = bridge_register_table(regs)
    shadow = {}
    for offset, reset, writable, ones in table:
        value = await tb.read(offset)
        assert value == reset, f"{offset:#06x} resets to {value:#x}, header says {reset:#x}"
        shadow[offset] = reset
    assert await tb.read(regs.ID) == regs.ID_RESET
    for offset in [regs.ECC_STATUS(ram) for ram in range(regs.NUM_RAMS)] + \
            [regs.ECC_INJECT(ram) for ram in range(regs.NUM_RAMS)] + \
            [regs.CONTAIN_STATUS, regs.CONTAIN_CONTROL, regs.LINK_STATUS]:
        assert await tb.read(offset) == 0, f"{offset:#06x} not zero after reset"

    for _ in range(3):
        for offset, reset, writable, ones in rng.sample(table, len(table)):
            if offset == regs.STORM_THRESHOLD:
                continue
            data = rng.getrandbits(32)
            strobe = rng.randrange(1, 16)
            await tb.write(offset, data, strobe)
            shadow[offset] = (strobe_merge(shadow[offset], data, strobe) & writable) | ones
            if offset == regs.CPL_TIMEOUT:
                shadow[offset] = cpl_timeout_value(shadow[offset])
        for offset, reset, writable, ones in table:
            value = await tb.read(offset)
            assert value == shadow[offset], \
                f"{offset:#06x} reads {value:#x}, expected {shadow[offset]:#x}"

    # the containment view is the vendor capability
    assert await tb.read(regs.VSEC_STORM_WINDOW) == shadow[regs.STORM_WINDOW]
    await tb.write(regs.VSEC_STORM_WINDOW, 0x1234)
    assert await tb.read(regs.STORM_WINDOW) == 0x1234
    shadow[regs.STORM_WINDOW] = 0x1234

    # settings follow the registers
    await tb.cycles(3)
    for n in range(regs.NUM_WINDOWS):
        ctrl = shadow[regs.WIN_CTRL(n)]
        base = shadow[regs.WIN_BASE_HI(n)] << 32 | shadow[regs.WIN_BASE_LO(n)]
        limit = shadow[regs.WIN_LIMIT_HI(n)] << 32 | shadow[regs.WIN_LIMIT_LO(n)]
        target = shadow[regs.WIN_TARGET_HI(n)] << 32 | shadow[regs.WIN_TARGET_LO(n)]
        assert (int(dut.settings_window_enable.value) >> n) & 1 == ctrl & regs.WIN_CTRL_ENABLE
        kind = (ctrl & regs.WIN_CTRL_KIND_MASK) >> regs.WIN_CTRL_KIND_SHIFT
        assert (int(dut.settings_window_kind.value) >> (2 * n)) & 3 == kind
        assert (int(dut.settings_window_base.value) >> (64 * n)) & (2**64 - 1) == base
        assert (int(dut.settings_window_limit.value) >> (64 * n)) & (2**64 - 1) == limit
        assert (int(dut.settings_window_target.value) >> (64 * n)) & (2**64 - 1) == target
    msi_base = shadow[regs.MSI_BASE_HI] << 32 | shadow[regs.MSI_BASE_LO]
    msi_limit = shadow[regs.MSI_LIMIT_HI] << 32 | shadow[regs.MSI_LIMIT_LO]
    assert int(dut.settings_msi_base.value) == msi_base
    assert int(dut.settings_msi_limit.value) == msi_limit
    control = shadow[regs.CONTROL]
    assert int(dut.settings_strict_posted.value) == bool(control & regs.CONTROL_STRICT_POSTED)
    assert int(dut.settings_ecrc_check_enable.value) == bool(control & regs.CONTROL_ECRC_CHECK)
    assert int(dut.settings_crs_retry_count.value) == shadow[regs.CRS_RETRY]
    assert int(dut.settings_replay_timer_limit.value) == shadow[regs.REPLAY_TIMER]
    assert int(dut.settings_acknak_latency_limit.value) == shadow[regs.ACKNAK_LATENCY]
    assert int(dut.settings_updatefc_period.value) == shadow[regs.UPDATEFC_PERIOD]

    # unmapped addresses give PSLVERR and change nothing
    for address in (0x1030, 0x103C, 0x1050, 0x107C, 0x1098, 0x10BC, 0x10D8, 0x111C, 0x11FC,
                    0x1200, 0x2000, 0xFFFC):
        for write in (False, True):
            data, error, _ = await tb.apb(address, write, 0xFFFFFFFF)
            assert error == 1, f"no PSLVERR at {address:#06x} write={write}"
    for offset, reset, writable, ones in table:
        assert await tb.read(offset) == shadow[offset]


@cocotb.test()
async def test_cpl_timeout_floor(dut):
    """CPL_TIMEOUT raises a nonzero write below the floor, lowers one above the ceiling and keeps the rest."""
    tb = CtrlBench(dut, cycle_limit=20000)
    await tb.reset()
    regs = tb.regs
    assert regs.CPL_TIMEOUT_MIN == CPL_TIMEOUT_FLOOR
    assert regs.CPL_TIMEOUT_MAX == CPL_TIMEOUT_CEILING

    # below the floor, at it, above it, at and above the ceiling, and zero for Device Control 2
    for value in (1, 2, 80, 104, CPL_TIMEOUT_FLOOR - 1, CPL_TIMEOUT_FLOOR, CPL_TIMEOUT_FLOOR + 1,
                  1234, CPL_TIMEOUT_CEILING, CPL_TIMEOUT_CEILING + 1, 0xFFFFFFFF, 0):
        await tb.write(regs.CPL_TIMEOUT, value)
        expected = cpl_timeout_value(value)
        assert await tb.read(regs.CPL_TIMEOUT) == expected, f"write of {value}"
        await tb.cycles(3)
        cycles = int(dut.settings_cpl_timeout_cycles.value)
        assert cycles == (expected if expected else 5_330_000), f"write of {value}: {cycles} cycles"

    # a byte write that leaves a small value is raised too
    await tb.write(regs.CPL_TIMEOUT, 0x00000450)
    await tb.write(regs.CPL_TIMEOUT, 0x00000000, 0b0010)
    assert await tb.read(regs.CPL_TIMEOUT) == CPL_TIMEOUT_FLOOR


@cocotb.test()
async def test_ecc_status_and_inject(dut):
    """Corrected counts, uncorrectable flags, W1C and one-cycle injection requests."""
    tb = CtrlBench(dut)
    await tb.reset()
    regs = tb.regs
    for ram in range(regs.NUM_RAMS):
        for _ in range(ram + 2):
            await RisingEdge(dut.clk)
            dut.ecc_corrected.value = 1 << ram
            await RisingEdge(dut.clk)
            dut.ecc_corrected.value = 0
    await RisingEdge(dut.clk)
    dut.ecc_uncorrectable.value = 1 << 3
    await RisingEdge(dut.clk)
    dut.ecc_uncorrectable.value = 0
    for ram in range(regs.NUM_RAMS):
        value = await tb.read(regs.ECC_STATUS(ram))
        expected = (ram + 2) | (regs.ECC_STATUS_UNCORRECTABLE if ram == 3 else 0)
        assert value == expected, f"RAM {ram}: {value:#x} != {expected:#x}"
    status = await tb.read(regs.VSEC_ERR_STATUS)
    assert status == (1 << regs.ERR_CORRECTED_INT) | (1 << regs.ERR_UNCORRECTABLE_INT), \
        f"ECC events logged as {status:#x}"
    await tb.write(regs.ECC_STATUS(3), regs.ECC_STATUS_UNCORRECTABLE)
    assert await tb.read(regs.ECC_STATUS(3)) == 5
    await tb.write(regs.ECC_STATUS(2), 1)
    assert await tb.read(regs.ECC_STATUS(2)) == 0
    assert await tb.read(regs.ECC_STATUS(4)) == 6

    # one-cycle injection requests
    for ram in range(regs.NUM_RAMS):
        request = regs.ECC_INJECT_DOUBLE if ram & 1 else regs.ECC_INJECT_SINGLE
        monitor = cocotb.start_soon(count_inject(dut, 12))
        await tb.write(regs.ECC_INJECT(ram), request)
        seen = await monitor
        expected = request << (2 * ram)
        assert seen == [expected], f"RAM {ram}: injection pulses {seen}"
        assert await tb.read(regs.ECC_INJECT(ram)) == 0


async def count_high(signal, cycles):
    high = 0
    for _ in range(cycles):
        await RisingEdge(cocotb.top.clk)
        await ReadOnly()
        high += int(signal.value)
    return high


async def count_inject(dut, cycles):
    seen = []
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        value = int(dut.settings_ecc_inject.value)
        if value:
            seen.append(value)
    return seen


@cocotb.test()
async def test_ecam_apb_serialization(dut):
    """APB goes first when both arrive in one cycle; each access completes before the next."""
    tb = CtrlBench(dut)
    await tb.reset()
    regs = tb.regs
    index = regs.CFG_PREF_BASE_UPPER // 4

    async def both(apb_write, apb_data, ecam_write, ecam_data):
        # The APB request reaches lrc_cfg one cycle after its access phase
        # starts, so ECAM is raised in that cycle to meet it.
        await RisingEdge(dut.clk)
        dut.psel.value = 1
        dut.pwrite.value = int(apb_write)
        dut.paddr.value = index * 4
        dut.pwdata.value = apb_data
        dut.pstrb.value = 0xF
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        await RisingEdge(dut.clk)
        dut.ecam_valid.value = 1
        dut.ecam_write.value = int(ecam_write)
        dut.ecam_dw_index.value = index
        dut.ecam_byte_enable.value = 0xF
        dut.ecam_wdata.value = ecam_data
        apb_value = ecam_value = None
        ecam_accepted = False
        for step in range(20):
            await ReadOnly()
            if step == 0:
                assert int(dut.ecam_ready.value) == 0, "ECAM accepted in the APB cycle"
            if int(dut.ecam_answer_valid.value):
                ecam_value = int(dut.ecam_answer_rdata.value)
            if int(dut.pready.value):
                apb_value = int(dut.prdata.value)
            ready = int(dut.ecam_ready.value)
            await RisingEdge(dut.clk)
            if ready and not ecam_accepted:
                ecam_accepted = True
                dut.ecam_valid.value = 0
            if apb_value is not None:
                dut.psel.value = 0
                dut.penable.value = 0
            if apb_value is not None and ecam_value is not None:
                return apb_value, ecam_value
        raise AssertionError("serialized accesses did not finish")

    await tb.write(index * 4, 0x11111111)
    _, ecam_value = await both(True, 0x22222222, False, 0)
    assert ecam_value == 0x22222222, f"ECAM read {ecam_value:#x} did not see the APB write"
    apb_value, _ = await both(False, 0, True, 0x33333333)
    assert apb_value == 0x22222222, f"APB read {apb_value:#x} saw the later ECAM write"
    assert await tb.read(index * 4) == 0x33333333

    # ECAM read right after an ECAM write, and an APB read after it
    await tb.ecam(index, True, 0x44444444)
    assert await tb.ecam(index) == 0x44444444
    assert await tb.read(index * 4) == 0x44444444


@cocotb.test()
async def test_apb_wait_states(dut):
    """Wait states of each kind of APB access, alone and next to ECAM accesses."""
    tb = CtrlBench(dut)
    await tb.reset()
    regs = tb.regs
    bridge, config = 2, 4
    cases = [
        ("bridge read", regs.CRS_RETRY, False, bridge),
        ("bridge write", regs.CRS_RETRY, True, bridge),
        ("window write", regs.WIN_BASE_LO(3), True, bridge),
        ("PSLVERR read", 0x1030, False, bridge),
        ("PSLVERR write", 0x1030, True, bridge),
        ("configuration read", regs.CFG_BUS, False, config),
        ("configuration write", regs.CFG_BUS, True, config),
        ("containment read", regs.STORM_THRESHOLD, False, config),
    ]
    for name, address, write, expected in cases:
        _, _, waits = await tb.apb(address, write, 0x00000005)
        assert waits == expected, f"{name} at {address:#06x}: {waits} wait states, expected {expected}"

    # back-to-back transfers, the next setup phase in the cycle after PREADY
    for address in (regs.REPLAY_TIMER, regs.CFG_BUS, regs.ACKNAK_LATENCY):
        _, _, waits = await tb.apb(address, align=False)
        assert waits == (config if address == regs.CFG_BUS else bridge), f"{address:#06x}: {waits}"

    # ECAM accesses from four cycles before to four after the setup phase
    for lead in range(-4, 5):
        await tb.cycles(4)
        if lead >= 0:
            ecam = cocotb.start_soon(tb.ecam(regs.CFG_BUS // 4, align=False))
            await tb.cycles(lead)
            _, _, waits = await tb.apb(regs.CFG_BUS, align=False)
        else:
            apb = cocotb.start_soon(tb.apb(regs.CFG_BUS, align=False))
            await tb.cycles(-lead)
            ecam = cocotb.start_soon(tb.ecam(regs.CFG_BUS // 4, align=False))
            _, _, waits = await apb
        await ecam
        assert waits == config, f"ECAM {lead} cycles ahead: {waits} wait states"


@cocotb.test()
async def test_intx_virtual_wires(dut):
    """Assert and Deassert messages drive intx, Interrupt Disable masks, link down clears."""
    tb = CtrlBench(dut)
    await tb.reset()
    regs = tb.regs
    tb.set_link(up=True, state=LINK_UP)
    rng = random.Random(3)
    wires = 0

    async def send(code):
        await RisingEdge(dut.clk)
        dut.intx_valid.value = 1
        dut.intx_code.value = code
        await RisingEdge(dut.clk)
        dut.intx_valid.value = 0

    for _ in range(40):
        line = rng.randrange(4)
        assert_it = rng.random() < 0.5
        await send((0x20 if assert_it else 0x24) + line)
        wires = (wires | (1 << line)) if assert_it else (wires & ~(1 << line))
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.intx.value) == wires, f"intx {int(dut.intx.value):#x} != {wires:#x}"
        await RisingEdge(dut.clk)

    await send(0x20)
    await send(0x22)
    await tb.write(regs.CFG_COMMAND, regs.CFG_COMMAND_INTX_DISABLE)
    await ReadOnly()
    assert int(dut.intx.value) == 0
    await RisingEdge(dut.clk)
    await tb.write(regs.CFG_COMMAND, 0)
    await ReadOnly()
    assert int(dut.intx.value) == 0x5 | wires
    await RisingEdge(dut.clk)

    # other message codes leave the wires alone
    await send(0x30)
    await ReadOnly()
    assert int(dut.intx.value) == 0x5 | wires
    await RisingEdge(dut.clk)

    tb.set_link(up=False, state=LINK_DOWN)
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.intx.value) == 0, "INTx wires not cleared on link down"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset during APB and ECAM traffic returns every register to reset; first-cycle access."""
    tb = CtrlBench(dut, cycle_limit=20000)
    await tb.reset()
    regs = tb.regs
    rng = random.Random(5)

    async def apb_traffic():
        while True:
            await tb.apb(rng.choice([regs.CFG_BUS, regs.WIN_BASE_LO(0), regs.CPL_TIMEOUT,
                                     regs.VSEC_ERR_MASK, regs.CFG_MSI_DATA]),
                         rng.random() < 0.7, rng.getrandbits(32))

    async def ecam_traffic():
        while True:
            await tb.ecam(rng.choice([0x06, 0x0A, 0x14, 0x43]), rng.random() < 0.7,
                          rng.getrandbits(32))

    await tb.write(regs.CFG_BUS, 0x00030201)
    dut.ecc_corrected.value = 1
    tasks = [cocotb.start_soon(apb_traffic()), cocotb.start_soon(ecam_traffic())]
    await tb.cycles(57)
    dut.ecc_corrected.value = 0
    for task in tasks:
        task.cancel()
    dut.rst_n.value = 0
    for _ in range(4):
        await ReadOnly()
        assert int(dut.pready.value) == 0 and int(dut.ecam_ready.value) == 0
        assert int(dut.ecam_answer_valid.value) == 0
        assert int(dut.link_disable_req.value) == 1
        assert int(dut.drain_drain.value) == 0 and int(dut.drain_link_reset.value) == 0
        await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.ecam_valid.value = 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    # configuration space through APB and ECAM in the first cycle after reset
    ecam = cocotb.start_soon(tb.ecam(0x0A, align=False))
    data, error, _ = await tb.apb(regs.CFG_BUS, align=False)
    assert (data, error) == (0, 0), f"bus numbers {data:#x} after reset"
    assert await ecam == 0

    tb.set_link(up=False, state=LINK_DOWN)
    for offset, reset, _, _ in bridge_register_table(regs):
        value = await tb.read(offset)
        assert value == reset, f"{offset:#06x} reads {value:#x} after reset"
    assert await tb.read(regs.ECC_STATUS(0)) == 0
    assert await tb.read(regs.VSEC_ERR_MASK) == 0
    assert await tb.read(regs.CFG_MSI_DATA) == 0
    assert await tb.read(regs.CFG_DEVICE_CONTROL) == 0x00002810
