import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from ctrl_env import (CtrlBench, LINK_DOWN, LINK_TRAINING, LINK_UP, LINK_DISABLED, DL_ACTIVE,
                      SEV_COR, SEV_NONFATAL, SEV_FATAL)

NUM_KINDS = 18
OWN_BUS = 0x3A


class ErrorModel:
    """Reference for the vendor capability error registers and Device Status."""

    def __init__(self, regs):
        self.r = regs
        self.correctable = regs.ERR_CORRECTABLE_MASK
        self.status = 0
        self.mask = 0
        self.severity = regs.ERR_SEVERITY_RESET
        self.first_valid = False
        self.first_kind = 0
        self.header_valid = False
        self.header = [0, 0, 0, 0]
        self.root_status = 0
        self.source_cor = 0
        self.source_uncor = 0
        self.device_status = 0
        self.device_control = 0
        self.command_serr = False
        self.own_id = OWN_BUS << 8

    def enabled(self, bit):
        return bool(self.device_control & bit)

    def reports(self, reports):
        """reports: list of (kind set, log kind or None, header bytes), lowest index first."""
        r = self.r
        reported = 0
        for kinds, _, _ in reports:
            reported |= kinds
        self.status |= reported
        uncorrectable = reported & ~self.correctable
        if reported & self.correctable:
            self.device_status |= r.CFG_DEVSTA_COR_DETECTED
        if uncorrectable & ~self.severity:
            self.device_status |= r.CFG_DEVSTA_NONFATAL_DETECTED
        if uncorrectable & self.severity:
            self.device_status |= r.CFG_DEVSTA_FATAL_DETECTED
        if reported >> r.ERR_UNSUPPORTED & 1:
            self.device_status |= r.CFG_DEVSTA_UR_DETECTED

        if not self.first_valid:
            for kinds, log_kind, header in reports:
                eligible = kinds & ~self.mask & ~self.correctable
                if log_kind is not None and eligible >> log_kind & 1:
                    self.first_valid, self.first_kind, self.header_valid = True, log_kind, True
                    self.header = [int.from_bytes(header[4 * n:4 * n + 4], "big")
                                   for n in range(4)]
                    break
                if eligible:
                    lowest = (eligible & -eligible).bit_length() - 1
                    self.first_valid, self.first_kind, self.header_valid = True, lowest, False
                    break

        reportable = reported & ~self.mask
        if not self.enabled(r.CFG_DEVCTL_UR_REPORT):
            reportable &= ~(1 << r.ERR_UNSUPPORTED)
        cor = self.enabled(r.CFG_DEVCTL_COR_REPORT) and bool(reportable & self.correctable)
        nonfatal = (self.enabled(r.CFG_DEVCTL_NONFATAL_REPORT) or self.command_serr) and \
            bool(reportable & ~self.correctable & ~self.severity)
        fatal = (self.enabled(r.CFG_DEVCTL_FATAL_REPORT) or self.command_serr) and \
            bool(reportable & ~self.correctable & self.severity)
        if cor:
            self.root_event(SEV_COR, self.own_id)
        if nonfatal or fatal:
            self.root_event(SEV_FATAL if fatal else SEV_NONFATAL, self.own_id)
            if nonfatal:
                self.root_status |= r.VSEC_ROOT_STA_NONFATAL
            if fatal:
                self.root_status |= r.VSEC_ROOT_STA_FATAL

    def message(self, severity, source):
        self.root_event(severity, source)
        if severity == SEV_NONFATAL:
            self.root_status |= self.r.VSEC_ROOT_STA_NONFATAL
        if severity == SEV_FATAL:
            self.root_status |= self.r.VSEC_ROOT_STA_FATAL

    def root_event(self, severity, source):
        r = self.r
        if severity == SEV_COR:
            if self.root_status & r.VSEC_ROOT_STA_COR:
                self.root_status |= r.VSEC_ROOT_STA_MULTI_COR
            else:
                self.root_status |= r.VSEC_ROOT_STA_COR
                self.source_cor = source
        else:
            if self.root_status & r.VSEC_ROOT_STA_UNCOR:
                self.root_status |= r.VSEC_ROOT_STA_MULTI_UNCOR
            else:
                self.root_status |= r.VSEC_ROOT_STA_UNCOR
                self.root_status &= ~r.VSEC_ROOT_STA_FIRST_FATAL
                if severity == SEV_FATAL:
                    self.root_status |= r.VSEC_ROOT_STA_FIRST_FATAL
                self.source_uncor = source

    def clear_status(self, bits):
        self.status &= ~bits
        if self.first_valid and bits >> self.first_kind & 1:
            self.first_valid = False
            self.header_valid = False


async def check_registers(tb, model, note):
    r = tb.regs
    got = {
        "status": await tb.read(r.VSEC_ERR_STATUS),
        "mask": await tb.read(r.VSEC_ERR_MASK),
        "severity": await tb.read(r.VSEC_ERR_SEVERITY),
        "root": await tb.read(r.VSEC_ROOT_ERR_STATUS),
        "source": await tb.read(r.VSEC_ERR_SOURCE_ID),
        "device": (await tb.read(r.CFG_DEVICE_CONTROL)) & 0x000F0000,
    }
    first = await tb.read(r.VSEC_FIRST_ERR)
    want = {
        "status": model.status,
        "mask": model.mask,
        "severity": model.severity,
        "root": model.root_status,
        "source": model.source_uncor << 16 | model.source_cor,
        "device": model.device_status,
    }
    for name, value in want.items():
        assert got[name] == value, f"{note}: {name} {got[name]:#x} != {value:#x}"
    valid = bool(first & r.VSEC_FIRST_ERR_VALID)
    assert valid == model.first_valid, f"{note}: first valid {first:#x}"
    if valid:
        assert first & r.VSEC_FIRST_ERR_PTR_MASK == model.first_kind, f"{note}: first {first:#x}"
    assert bool(first & r.VSEC_FIRST_ERR_HDR_VALID) == model.header_valid, f"{note}: {first:#x}"
    if model.header_valid:
        logs = [await tb.read(r.VSEC_HEADER_LOG0 + 4 * n) for n in range(4)]
        assert logs == model.header, f"{note}: header log {logs} != {model.header}"


async def pulse_reports(tb, reports):
    """Drive reporters 1 and 2 of the bench in one cycle."""
    dut = tb.dut
    await RisingEdge(dut.clk)
    for unit, (kinds, log_kind, header) in enumerate(reports):
        prefix = f"report{unit}_"
        getattr(dut, prefix + "set").value = kinds
        getattr(dut, prefix + "log_valid").value = int(log_kind is not None)
        getattr(dut, prefix + "log_kind").value = log_kind or 0
        getattr(dut, prefix + "log_hdr").value = int.from_bytes(header, "little")
    await RisingEdge(dut.clk)
    for unit in range(2):
        getattr(dut, f"report{unit}_set").value = 0
        getattr(dut, f"report{unit}_log_valid").value = 0
    await tb.cycles(3)


async def link_up_after_reset(tb):
    await tb.reset()
    tb.set_link(up=True, state=LINK_UP, dl=DL_ACTIVE)
    await tb.cycles(2)


@cocotb.test()
async def test_error_logging_random(dut):
    """Status, mask, severity, first error pointer, header log and root status against a model."""
    tb = CtrlBench(dut, cycle_limit=200000)
    r = tb.regs
    await link_up_after_reset(tb)
    model = ErrorModel(r)
    await tb.write(r.CFG_BUS, OWN_BUS)
    await check_registers(tb, model, "reset")
    rng = random.Random(21)
    for step in range(120):
        choice = rng.random()
        if choice < 0.45:
            reports = []
            for _ in range(2):
                kinds = 0
                for _ in range(rng.randrange(0, 3)):
                    kinds |= 1 << rng.randrange(NUM_KINDS)
                log_kind = None
                if kinds and rng.random() < 0.6:
                    log_kind = rng.choice([k for k in range(NUM_KINDS) if kinds >> k & 1])
                reports.append((kinds, log_kind, rng.randbytes(16)))
            await pulse_reports(tb, reports)
            model.reports(reports)
        elif choice < 0.55:
            severity = rng.choice([SEV_COR, SEV_NONFATAL, SEV_FATAL])
            source = rng.getrandbits(16)
            await tb.message(severity, source)
            model.message(severity, source)
            await tb.cycles(2)
        elif choice < 0.65:
            bits = rng.getrandbits(NUM_KINDS) | (1 << model.first_kind if rng.random() < 0.5 else 0)
            await tb.write(r.VSEC_ERR_STATUS, bits)
            model.clear_status(bits)
        elif choice < 0.72:
            value = rng.getrandbits(NUM_KINDS)
            await tb.write(r.VSEC_ERR_MASK, value)
            model.mask = value
        elif choice < 0.78:
            value = rng.getrandbits(NUM_KINDS)
            await tb.write(r.VSEC_ERR_SEVERITY, value)
            model.severity = value & ~r.ERR_CORRECTABLE_MASK
        elif choice < 0.86:
            bits = rng.getrandbits(7)
            await tb.write(r.VSEC_ROOT_ERR_STATUS, bits)
            model.root_status &= ~bits
        elif choice < 0.89:
            value = rng.getrandbits(4)
            await tb.write(r.CFG_DEVICE_CONTROL, value | 0x2810)
            model.device_control = value
        elif choice < 0.92:
            model.command_serr = not model.command_serr
            await tb.write(r.CFG_COMMAND, r.CFG_COMMAND_SERR_EN if model.command_serr else 0, 0x3)
        else:
            bits = rng.getrandbits(4) << 16
            await tb.write(r.CFG_DEVICE_CONTROL, bits | 0x2810 | model.device_control, 0xF)
            model.device_status &= ~bits
        await check_registers(tb, model, f"step {step}")


@cocotb.test()
async def test_error_lines_and_root_interrupt(dut):
    """Error lines follow Root Control; root interrupts go out as INTA or as MSI."""
    tb = CtrlBench(dut)
    r = tb.regs
    await link_up_after_reset(tb)
    await tb.write(r.VSEC_ERR_MASK, r.ERR_KINDS_MASK)

    # lines stay low without the Root Control enables
    await tb.message(SEV_COR, 0x0100)
    await tb.message(SEV_NONFATAL, 0x0200)
    await tb.cycles(3)
    assert (int(dut.err_cor.value), int(dut.err_nonfatal.value), int(dut.err_fatal.value)) == \
        (0, 0, 0)
    await tb.write(r.CFG_ROOT_CONTROL, r.CFG_ROOTCTL_SERR_COR | r.CFG_ROOTCTL_SERR_NONFATAL |
                   r.CFG_ROOTCTL_SERR_FATAL)
    await tb.cycles(2)
    assert (int(dut.err_cor.value), int(dut.err_nonfatal.value), int(dut.err_fatal.value)) == \
        (1, 1, 0)
    await tb.write(r.VSEC_ROOT_ERR_STATUS, r.VSEC_ROOT_STA_COR)
    await tb.cycles(2)
    assert int(dut.err_cor.value) == 0 and int(dut.err_nonfatal.value) == 1
    await tb.write(r.VSEC_ROOT_ERR_STATUS, 0x7F)
    await tb.cycles(2)
    assert int(dut.err_nonfatal.value) == 0

    # own error with Device Control fatal reporting, source is the own ID
    await tb.write(r.CFG_BUS, OWN_BUS)
    await tb.write(r.CFG_DEVICE_CONTROL, 0x2810 | r.CFG_DEVCTL_FATAL_REPORT)
    await tb.write(r.VSEC_ERR_MASK, r.ERR_KINDS_MASK & ~(1 << r.ERR_SURPRISE_DOWN))
    await tb.report(1, [r.ERR_SURPRISE_DOWN])
    await tb.cycles(3)
    assert int(dut.err_fatal.value) == 1
    source = await tb.read(r.VSEC_ERR_SOURCE_ID)
    assert source >> 16 == OWN_BUS << 8, f"source {source:#x}"
    await tb.write(r.VSEC_ROOT_ERR_STATUS, 0x7F)

    # Command SERR# Enable reports own non-fatal errors, never correctable ones
    await tb.write(r.CFG_DEVICE_CONTROL, 0x2810)
    await tb.write(r.CFG_COMMAND, r.CFG_COMMAND_SERR_EN, 0x3)
    await tb.write(r.VSEC_ERR_MASK, r.ERR_KINDS_MASK & ~(1 << r.ERR_CPL_TIMEOUT) & ~(1 << r.ERR_BAD_TLP))
    await tb.report(1, [r.ERR_BAD_TLP])
    await tb.cycles(3)
    assert (int(dut.err_cor.value), int(dut.err_nonfatal.value)) == (0, 0)
    await tb.report(1, [r.ERR_CPL_TIMEOUT])
    await tb.cycles(3)
    assert (int(dut.err_cor.value), int(dut.err_nonfatal.value)) == (0, 1)
    await tb.write(r.CFG_COMMAND, 0, 0x3)
    await tb.write(r.VSEC_ROOT_ERR_STATUS, 0x7F)
    await tb.report(1, [r.ERR_CPL_TIMEOUT])
    await tb.cycles(3)
    assert int(dut.err_nonfatal.value) == 0, "own non-fatal error reported with every enable clear"

    # INTA while MSI is disabled
    await tb.write(r.VSEC_ROOT_ERR_COMMAND, r.VSEC_ROOT_CMD_COR_INT)
    await tb.message(SEV_COR, 0x0300)
    await tb.cycles(3)
    assert int(dut.intx.value) & 1 == 1, "no INTA for the root interrupt"
    status = await tb.read(r.CFG_COMMAND)
    assert status & r.CFG_STATUS_INTX
    await tb.write(r.VSEC_ROOT_ERR_STATUS, 0x7F)
    await tb.cycles(2)
    assert int(dut.intx.value) & 1 == 0

    # MSI once per event, held until msi_ready
    await tb.write(r.CFG_MSI_ADDRESS_LO, 0xFEE01004)
    await tb.write(r.CFG_MSI_ADDRESS_HI, 0x00000001)
    await tb.write(r.CFG_MSI_DATA, 0x4321)
    await tb.write(r.CFG_MSI_CAP, r.CFG_MSI_CAP_ENABLE | (1 << r.CFG_MSI_CAP_MME_SHIFT))
    await tb.write(r.CFG_COMMAND, r.CFG_COMMAND_BUS_MASTER)
    dut.msi_ready.value = 0
    await tb.message(SEV_COR, 0x0400)
    await tb.wait_for(lambda: int(dut.msi_valid.value) == 1, 10, "MSI request")
    assert int(dut.msi_address.value) == 0x1_FEE01004
    assert int(dut.msi_data.value) == 0x4320
    assert int(dut.intx.value) == 0, "INTA asserted while MSI is enabled"
    for _ in range(5):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.msi_valid.value) == 1
    await RisingEdge(dut.clk)
    dut.msi_ready.value = 1
    count = 0
    for _ in range(20):
        await ReadOnly()
        count += int(dut.msi_valid.value)
        await RisingEdge(dut.clk)
    assert count == 1, f"{count} MSI handshakes for one event"


class Ltssm:
    """Link model: reports link down a set delay after the disable request, retrains after."""

    def __init__(self, tb, down_delay, up_delay=12):
        self.tb = tb
        self.down_delay = down_delay
        self.up_delay = up_delay
        self.retrain = True
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        waited = 0
        while self.tb.alive:
            await RisingEdge(dut.clk)
            await ReadOnly()
            disable = int(dut.link_disable_req.value)
            state = int(dut.link_state.value)
            await RisingEdge(dut.clk)
            if disable and state in (LINK_UP, LINK_TRAINING):
                waited += 2
                if waited >= self.down_delay:
                    self.tb.set_link(up=False, state=LINK_DISABLED)
                    waited = 0
            elif not disable and state in (LINK_DOWN, LINK_DISABLED) and self.retrain:
                waited += 2
                if waited >= self.up_delay:
                    self.tb.set_link(up=True, state=LINK_UP, dl=DL_ACTIVE)
                    waited = 0
            else:
                waited = 0


class DrainMonitor:
    """Checks every link_reset pulse against the drain rule, cycle by cycle."""

    def __init__(self, tb):
        self.tb = tb
        self.pulses = []
        self.errors = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        previous = None
        down_after_disable = False
        while self.tb.alive:
            await RisingEdge(dut.clk)
            await ReadOnly()
            now = {name: int(getattr(dut, name).value) for name in (
                "link_disable_req", "link_up", "link_state", "outbound_answered", "manager_idle",
                "drain_link_reset", "drain_drain", "rst_n")}
            if not now["rst_n"]:
                previous, down_after_disable = None, False
                continue
            if now["drain_link_reset"]:
                assert previous is not None
                assert previous["outbound_answered"] and previous["manager_idle"], \
                    "link_reset before every outbound request was answered and the manager idle"
                assert down_after_disable, "link_reset before the LTSSM reported link down"
                assert now["link_disable_req"], "disable request dropped before link_reset"
                self.pulses.append(self.tb.cycle)
            if previous is not None and previous["drain_link_reset"]:
                assert not now["drain_link_reset"], "link_reset wider than one cycle"
                if now["link_disable_req"]:
                    self.errors.append(f"disable request held after link_reset, cycle {self.tb.cycle}")
            link_down = not now["link_up"] and now["link_state"] in (LINK_DOWN, LINK_DISABLED)
            if not now["link_disable_req"]:
                down_after_disable = False
            elif previous is not None and previous["link_disable_req"] and link_down:
                down_after_disable = True
            if now["drain_drain"]:
                assert now["link_disable_req"], "drain without the disable request"
            previous = now


async def hold_outbound(tb, answered_after, idle_after):
    dut = tb.dut
    dut.outbound_answered.value = 0
    dut.manager_idle.value = 0
    for cycle in range(max(answered_after, idle_after) + 1):
        if cycle == answered_after:
            dut.outbound_answered.value = 1
        if cycle == idle_after:
            dut.manager_idle.value = 1
        await RisingEdge(dut.clk)


@cocotb.test()
async def test_drain_on_link_down(dut):
    """Link down: drain held until answered, idle and link down; fast and slow reports."""
    tb = CtrlBench(dut, cycle_limit=20000)
    monitor = DrainMonitor(tb)
    await link_up_after_reset(tb)
    ltssm = Ltssm(tb, down_delay=1)
    ltssm.retrain = False

    # surprise down masked, so only the drain follows, with requests outstanding
    await tb.write(tb.regs.VSEC_ERR_MASK, 1 << tb.regs.ERR_SURPRISE_DOWN)
    dut.outbound_answered.value = 0
    dut.manager_idle.value = 0
    tb.set_link(up=False, state=LINK_DOWN)
    await tb.wait_for(lambda: int(dut.drain_drain.value) == 1, 4, "drain after link down")
    assert int(dut.link_disable_req.value) == 1
    assert int(dut.drain_contain.value) == 0
    await hold_outbound(tb, 30, 60)
    await tb.wait_for(lambda: len(monitor.pulses) == 1, 20, "link_reset")
    assert int(dut.link_disable_req.value) == 0, "disable request held after link_reset"
    tb.set_link(up=True, state=LINK_UP, dl=DL_ACTIVE)
    await tb.cycles(4)
    assert len(monitor.pulses) == 1

    # hot reset with a late link-down report
    ltssm.down_delay = 150
    await tb.write(tb.regs.CFG_BRIDGE_CONTROL, tb.regs.CFG_BRIDGE_SEC_BUS_RESET)
    tb.set_link(up=False, state=LINK_TRAINING)
    start = tb.cycle
    await tb.cycles(40)
    assert int(dut.drain_drain.value) == 1 and int(dut.drain_link_reset.value) == 0
    await tb.wait_for(lambda: len(monitor.pulses) == 2, 300, "link_reset")
    assert tb.cycle - start >= 150, "link_reset before the slow link-down report"
    await tb.write(tb.regs.CFG_BRIDGE_CONTROL, 0)
    assert len(monitor.pulses) == 2
    assert not monitor.errors


@cocotb.test()
async def test_surprise_down_contains(dut):
    """An unrequested link down is logged as surprise down and contains the port; a requested one is not."""
    tb = CtrlBench(dut, cycle_limit=20000)
    DrainMonitor(tb)
    r = tb.regs
    await link_up_after_reset(tb)
    ltssm = Ltssm(tb, down_delay=1)
    ltssm.retrain = False
    surprise = 1 << r.ERR_SURPRISE_DOWN

    # hot reset with a late link-down report, after the request is cleared
    ltssm.down_delay = 150
    await tb.write(r.CFG_BRIDGE_CONTROL, r.CFG_BRIDGE_SEC_BUS_RESET)
    await tb.write(r.CFG_BRIDGE_CONTROL, 0)
    await tb.cycles(200)
    tb.set_link(up=False, state=LINK_DOWN)
    await tb.cycles(10)
    assert not await tb.read(r.VSEC_ERR_STATUS) & surprise, "hot reset logged as surprise down"
    assert int(dut.drain_contain.value) == 0
    tb.set_link(up=True, state=LINK_UP, dl=DL_ACTIVE)
    await tb.wait_for(lambda: int(dut.drain_drain.value) == 0, 400, "drain end")
    await tb.cycles(4)

    # surprise down
    tb.set_link(up=False, state=LINK_DOWN)
    await tb.wait_for(lambda: int(dut.drain_contain.value) == 1, 6, "containment on surprise down")
    assert await tb.read(r.VSEC_ERR_STATUS) & surprise
    first = await tb.read(r.VSEC_FIRST_ERR)
    assert first & r.VSEC_FIRST_ERR_VALID and first & r.VSEC_FIRST_ERR_PTR_MASK == r.ERR_SURPRISE_DOWN, \
        f"first error {first:#x}"
    status = await tb.read(r.CONTAIN_STATUS)
    assert status & r.CONTAIN_STA_ACTIVE and status & 0xF00 == 0x100, f"containment status {status:#x}"
    assert int(dut.link_disable_req.value) == 1


@cocotb.test()
async def test_reset_with_slow_link_down(dut):
    """The block leaves reset with the disable request and drops it only on link down."""
    tb = CtrlBench(dut)
    DrainMonitor(tb)
    tb.set_link(up=True, state=LINK_UP, dl=DL_ACTIVE)
    Ltssm(tb, down_delay=300)
    await tb.cycles(3)
    dut.rst_n.value = 1
    start = tb.cycle
    await tb.wait_for(lambda: int(dut.link_disable_req.value) == 0, 400, "disable drop")
    elapsed = tb.cycle - start
    assert elapsed >= 250, f"disable request dropped after {elapsed} cycles"
    assert int(dut.drain_drain.value) == 0
    await tb.wait_for(lambda: int(dut.link_up.value) == 1, 100, "retrain")
    assert await tb.read(tb.regs.ID) == tb.regs.ID_RESET


async def cycles_until(tb, condition, limit):
    for count in range(limit):
        await RisingEdge(tb.dut.clk)
        await ReadOnly()
        if condition():
            await RisingEdge(tb.dut.clk)
            return count + 1
    raise AssertionError("condition not reached")


async def release(tb, expect_accept):
    r = tb.regs
    await tb.write(r.CONTAIN_CONTROL, r.CONTAIN_CTL_RELEASE)
    await tb.cycles(2)
    status = await tb.read(r.CONTAIN_STATUS)
    if expect_accept:
        assert not status & r.CONTAIN_STA_ACTIVE, f"release not accepted, status {status:#x}"
    else:
        assert status & r.CONTAIN_STA_ACTIVE and status & r.CONTAIN_STA_REFUSED, \
            f"early release not refused, status {status:#x}"
        await tb.write(r.CONTAIN_STATUS, r.CONTAIN_STA_REFUSED)
        assert not await tb.read(r.CONTAIN_STATUS) & r.CONTAIN_STA_REFUSED
    return status


async def contained(tb, cause):
    r = tb.regs
    dut = tb.dut
    await ReadOnly()
    assert int(dut.drain_contain.value) == 1 and int(dut.drain_drain.value) == 1
    assert int(dut.link_disable_req.value) == 1
    await RisingEdge(dut.clk)
    status = await tb.read(r.CONTAIN_STATUS)
    assert status & r.CONTAIN_STA_ACTIVE
    assert status & 0xF00 == cause, f"cause bits {status:#x}"


async def recover(tb, slow):
    """Outbound answers come late; release is refused until the drain is complete."""
    dut = tb.dut
    r = tb.regs
    dut.outbound_answered.value = 0
    if slow:
        await release(tb, expect_accept=False)
    await tb.cycles(20)
    dut.outbound_answered.value = 1
    if slow:
        assert int(dut.link_up.value) == 1
        await release(tb, expect_accept=False)
    await tb.wait_for(lambda: int(dut.link_up.value) == 0, 400, "link down report")
    await tb.cycles(3)
    status = await tb.read(r.CONTAIN_STATUS)
    assert status & r.CONTAIN_STA_READY and status & r.CONTAIN_STA_LINK_DOWN, f"{status:#x}"
    await release(tb, expect_accept=True)
    await tb.wait_for(lambda: int(dut.link_up.value) == 1, 200, "retrain after release")


@cocotb.test()
async def test_containment(dut):
    """Every trigger contains within 16 cycles; release refused early, accepted after the drain."""
    tb = CtrlBench(dut, cycle_limit=40000)
    r = tb.regs
    monitor = DrainMonitor(tb)
    await link_up_after_reset(tb)
    ltssm = Ltssm(tb, down_delay=120)
    limit = 16

    # software trigger through the bridge view, timed from the APB setup phase
    await tb.write(r.STORM_THRESHOLD, 0)
    start = tb.cycle
    watch = cocotb.start_soon(cycles_until(tb, lambda: int(tb.dut.drain_contain.value) == 1,
                                           limit + 2))
    await tb.write(r.CONTAIN_CONTROL, r.CONTAIN_CTL_TRIGGER)
    count = await watch
    assert count <= limit, f"software trigger contained after {count} cycles"
    await contained(tb, r.CONTAIN_STA_CAUSE_SOFTWARE)
    await recover(tb, slow=True)
    assert await tb.read(r.CONTAIN_STATUS) & 0xF00 == 0, "causes not cleared by release"

    # unmasked fatal error (malformed TLP at its default severity)
    ltssm.down_delay = 1
    cocotb.start_soon(tb.report(0, [r.ERR_MALFORMED]))
    count = await cycles_until(tb, lambda: int(tb.dut.drain_contain.value) == 1, limit + 2)
    assert count <= limit, f"fatal error contained after {count} cycles"
    await contained(tb, r.CONTAIN_STA_CAUSE_FATAL)
    await recover(tb, slow=False)

    # uncorrectable ECC error, reported through lrc_regs
    await RisingEdge(tb.dut.clk)
    tb.dut.ecc_uncorrectable.value = 1 << 4
    count = await cycles_until(tb, lambda: int(tb.dut.drain_contain.value) == 1, limit + 2)
    tb.dut.ecc_uncorrectable.value = 0
    assert count <= limit, f"uncorrectable ECC error contained after {count} cycles"
    await contained(tb, r.CONTAIN_STA_CAUSE_FATAL)
    await recover(tb, slow=False)

    # masked fatal and unmasked nonfatal errors do not contain
    await tb.write(r.VSEC_ERR_MASK, 1 << r.ERR_MALFORMED)
    await tb.report(0, [r.ERR_MALFORMED, r.ERR_POISONED])
    await tb.cycles(20)
    assert int(tb.dut.drain_contain.value) == 0
    await tb.write(r.VSEC_ERR_MASK, 0)

    # received ERR_FATAL
    cocotb.start_soon(tb.message(SEV_FATAL, 0x0500))
    count = await cycles_until(tb, lambda: int(tb.dut.drain_contain.value) == 1, limit + 2)
    assert count <= limit, f"ERR_FATAL contained after {count} cycles"
    await contained(tb, r.CONTAIN_STA_CAUSE_MESSAGE)
    await recover(tb, slow=False)

    # completion timeout storm, spread out and then within the window
    ltssm.down_delay = 120
    await tb.write(r.STORM_THRESHOLD, 3)
    await tb.write(r.STORM_WINDOW, 50)
    for _ in range(3):
        await tb.report(1, [r.ERR_CPL_TIMEOUT])
        await tb.cycles(30)
    assert int(tb.dut.drain_contain.value) == 0, "storm contained outside its window"
    await tb.cycles(60)
    await tb.report(1, [r.ERR_CPL_TIMEOUT])
    await tb.cycles(10)
    await tb.report(0, [r.ERR_CPL_TIMEOUT])
    await tb.cycles(10)
    cocotb.start_soon(tb.report(1, [r.ERR_CPL_TIMEOUT]))
    count = await cycles_until(tb, lambda: int(tb.dut.drain_contain.value) == 1, limit + 2)
    assert count <= limit, f"storm contained after {count} cycles"
    await contained(tb, r.CONTAIN_STA_CAUSE_STORM)
    await recover(tb, slow=True)

    # a release without containment is ignored, the disable request stays low
    await tb.write(r.CONTAIN_CONTROL, r.CONTAIN_CTL_RELEASE)
    await tb.cycles(3)
    assert int(tb.dut.link_disable_req.value) == 0
    assert await tb.read(r.CONTAIN_STATUS) == 0
    assert len(monitor.pulses) == 5
    assert not monitor.errors, monitor.errors


async def empty_quarantine_at_link_reset(tb):
    """The tag tracker frees every quarantined tag at link_reset."""
    dut = tb.dut
    while tb.alive:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.drain_link_reset.value):
            await RisingEdge(dut.clk)
            dut.quarantine_count.value = 0


@cocotb.test()
async def test_quarantine_against_storm_threshold(dut):
    """Quarantined tags contain only when they cross the threshold outside a drain."""
    tb = CtrlBench(dut, cycle_limit=20000)
    r = tb.regs
    monitor = DrainMonitor(tb)
    await link_up_after_reset(tb)
    Ltssm(tb, down_delay=40)
    cocotb.start_soon(empty_quarantine_at_link_reset(tb))
    await tb.write(r.STORM_THRESHOLD, 8)

    # a link-down drain quarantines the reads it answers and still completes
    await tb.write(r.VSEC_ERR_MASK, 1 << r.ERR_SURPRISE_DOWN)
    dut.outbound_answered.value = 0
    dut.manager_idle.value = 0
    tb.set_link(up=False, state=LINK_DOWN)
    await tb.wait_for(lambda: int(dut.drain_drain.value) == 1, 4, "drain after link down")
    await tb.cycles(5)
    dut.quarantine_count.value = 8
    await hold_outbound(tb, 40, 20)
    await tb.wait_for(lambda: len(monitor.pulses) == 1, 200, "link_reset with tags in quarantine")
    await tb.wait_for(lambda: int(dut.link_up.value) == 1, 200, "retrain after the drain")
    assert await tb.read(r.CONTAIN_STATUS) == 0, "drain turned into containment"

    # outside a drain the crossing contains
    dut.quarantine_count.value = 7
    await tb.cycles(10)
    assert int(dut.drain_contain.value) == 0
    dut.quarantine_count.value = 8
    count = await cycles_until(tb, lambda: int(tb.dut.drain_contain.value) == 1, 18)
    assert count <= 16, f"quarantine crossing contained after {count} cycles"
    await contained(tb, r.CONTAIN_STA_CAUSE_STORM)
    await recover(tb, slow=False)
    await tb.cycles(20)
    assert int(dut.drain_contain.value) == 0, "contained again after the release"
    assert len(monitor.pulses) == 2
    assert not monitor.errors, monitor.errors
