import random
from dataclasses import replace

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from cocotb_top_errors import release_containment
from env.link_model import LinkConfig
from env.ltssm import LtssmDelays, signal_bit
from env.tlp import (ASSERT_INTX, CPL_SC, CPL_UR, DEASSERT_INTX, MSG_ROUTE_LOCAL, decode, mrd_tlp, msg_tlp,
                     mwr_tlp)
from model.refmodel import OKAY, InboundModel
from model.rules import expected_initfc, named_config
from tb import (CLOCK_PS, DEVICE_ID, HOST_BUFFER, MEM64_WINDOW, MEM_WINDOW, MSI_ADDRESS, Testbench,
                measure)

QUICK_RETURN = 40             # device ACK and UpdateFC turnaround, so that neither limits the root port
HOST64 = 0x2_0000_0000
ADVERTISED = expected_initfc(named_config("LRC_DEFAULT_CONFIG"))


def edge_cycle():
    """Index of the rising edge at the current simulation time, as LinkDriver counts them."""
    return int(get_sim_time("ps")) // CLOCK_PS


def stream_data(index, size):
    return bytes((index * 53 + byte * 11 + (byte >> 5)) & 0xFF for byte in range(size))


def credits_left(link, fc_class):
    """Credits the device may still use, from the root port's last advertisement."""
    limit, consumed = link.fc_limit[fc_class], link.fc_consumed[fc_class]
    return (limit[0] - consumed[0]) % 256, (limit[1] - consumed[1]) % 4096


async def quiet_errors(tb, allowed=0):
    errors = []
    status = await tb.read_reg("LRC_VSEC_ERR_STATUS")
    if status & ~allowed:
        errors.append(f"ERR_STATUS {status:#x}")
    contain = await tb.read_reg("LRC_CONTAIN_STATUS")
    if contain:
        errors.append(f"CONTAIN_STATUS {contain:#x}")
    if any(value for _, value in tb.disable_log[1:]):
        errors.append(f"link_disable_req rose after link up: {tb.disable_log}")
    return errors


# TRANSMIT STREAM
PENDING_FLOOR = 2048          # posted bytes taken on W and not yet at the device, at least one whole TLP


class TransmitWatch:
    """link_tx against the posted bytes the block holds, edge by edge."""

    def __init__(self, tb):
        self.tb = tb
        self.w_bytes = 0
        self.ready_cycles = 0
        self.beats = 0
        self.bubbles = []             # (edge, bytes held) with link_tx_ready high and no beat
        self.refused = 0              # edges with WVALID high and WREADY low
        self.most_held = 0
        self.running = True
        cocotb.start_soon(self._run())

    def held(self):
        return self.w_bytes - self.tb.link.stats["rx_payload_bytes"]

    async def _run(self):
        dut = self.tb.dut
        while self.running:
            await RisingEdge(dut.clk)
            if signal_bit(dut.s_axi_wvalid):
                if signal_bit(dut.s_axi_wready):
                    self.w_bytes += bin(int(dut.s_axi_wstrb.value)).count("1")
                else:
                    self.refused += 1
            self.most_held = max(self.most_held, self.held())
            if not signal_bit(dut.link_tx_ready) or not self.tb.link.active:
                continue
            self.ready_cycles += 1
            if signal_bit(dut.link_tx_valid):
                self.beats += 1
            elif self.held() >= PENDING_FLOOR:
                self.bubbles.append((edge_cycle(), self.held()))


async def stall_link(tb, seed, log):
    """link_tx_ready held low in short and long stretches, the long ones past a full W path."""
    rng = random.Random(seed)
    while True:
        await tb.cycles(rng.randrange(20, 200))
        length = rng.randrange(150, 300) if rng.random() < 0.3 else rng.randrange(1, 7)
        log.append((tb.cycle, length))
        tb.driver.hold_ready_low = True
        await tb.cycles(length)
        tb.driver.hold_ready_low = False


async def posted_stream(tb, name, size, count, seed, reject_every=0):
    """CPU writes of size bytes offered back to back while the link stalls and resumes."""
    rejected = set()

    def reject(seq, tlp, slot, total):
        if seq % reject_every != reject_every - 1 or seq in rejected:
            return False
        rejected.add(seq)
        return True

    if reject_every:
        tb.link.reject_in = reject

    # A held AW would otherwise stop W too
    write = tb.cpu.master.write_if
    write.aw_channel.queue_occupancy_limit = -1
    write.w_channel.queue_occupancy_limit = -1

    first = len(tb.port.received)
    first_aw = len(tb.monitor.aw_log)
    answers = len(tb.monitor.b_log)
    expected = {}
    for index in range(count):
        address = MEM64_WINDOW + index * size
        data = stream_data(index, size)
        tb.cpu.master.init_write(address, data, awid=index % 16)
        expected.update(tb.outbound.expected_write_bytes(address, data, [1] * size))

    # stream with stalls
    watch = TransmitWatch(tb)
    stalls = []
    stalling = cocotb.start_soon(stall_link(tb, seed, stalls))
    await tb.wait_for(lambda: len(tb.monitor.b_log) - answers >= count, 400000, "CPU writes answered")
    stalling.cancel()
    tb.driver.hold_ready_low = False
    await tb.wait_for(lambda: sum(1 for _, raw in tb.port.received[first:] if decode(raw).is_mem) >= count,
                      40000, "MWrs at the device")
    watch.running = False
    tb.link.reject_in = None

    rate = tb.link.stats["rx_payload_bytes"] / max(watch.ready_cycles, 1)
    tb.log.info("%s: %d stalls (%d long), %d ready cycles, %d beats, W refused on %d edges, at most %d bytes "
                "held, %d NAKs", name, len(stalls), sum(length >= 150 for _, length in stalls),
                watch.ready_cycles, watch.beats, watch.refused, watch.most_held, tb.link.stats["naks_sent"])
    measure(tb.log, f"{name}_bubbles", len(watch.bubbles), "cycles", "report" if reject_every else "0")
    measure(tb.log, f"{name}_per_ready_cycle", rate, "B/cycle", "report")

    errors = []
    if not any(length >= 150 for _, length in stalls) or watch.most_held < PENDING_FLOOR:
        errors.append(f"the stalls never filled the W path ({watch.most_held} bytes held at most)")
    if reject_every and not tb.link.stats["naks_sent"]:
        errors.append("no NAK was sent, so no replay ran")
    tlps = [raw for _, raw in tb.port.received[first:] if decode(raw).is_mem and decode(raw).has_data]
    errors += tb.outbound.check_write_tlps(tlps, expected)
    accepted = [tb.outbound.decode(address).address for _, _, address in tb.monitor.aw_log[first_aw:]]
    if [decode(raw).address for raw in tlps] != accepted:
        errors.append("CPU writes left in another order than their AW handshakes")

    # Replay restarts idle the link for a few cycles, which no figure of ours limits
    if watch.bubbles and not reject_every:
        errors.append(f"{len(watch.bubbles)} edges with link_tx_ready high and no beat while the block held "
                      f"{PENDING_FLOOR} or more posted bytes, first (edge, bytes) {watch.bubbles[:6]}")
    errors += await quiet_errors(tb)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:12])


@cocotb.test()
async def posted_stream_link_stalls_256b(dut):
    """256-byte CPU writes at the full W rate: a beat in every ready cycle through stalls at a full W path."""
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=3, turnaround=QUICK_RETURN))
    await tb.bring_up(mps_code=1)
    await posted_stream(tb, "posted_stream_link_stalls_256b", 256, 1200, seed=31)


@cocotb.test()
async def posted_stream_link_stalls_64b(dut):
    """As the 256-byte stream with 64-byte writes, so that beats carry the ends and starts of two TLPs."""
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=3, turnaround=QUICK_RETURN))
    await tb.bring_up(mps_code=1)
    await posted_stream(tb, "posted_stream_link_stalls_64b", 64, 3000, seed=37)


@cocotb.test()
async def posted_stream_replay_link_stalls(dut):
    """The 256-byte stream with every 61st TLP rejected by the device, so that replays meet the stalls."""
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=3, turnaround=QUICK_RETURN))
    await tb.bring_up(mps_code=1)
    await posted_stream(tb, "posted_stream_replay_link_stalls", 256, 700, seed=41, reject_every=61)


# RECEIVE AT LINE RATE
CREDIT_SETTLE = 400           # cycles for the last UpdateFC after the traffic drains


class CreditWatch:
    """Edges at which the device has a TLP to send and no credit for it."""

    def __init__(self, tb):
        self.tb = tb
        self.starved = []
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        link = self.tb.link
        while self.running:
            await RisingEdge(self.tb.dut.clk)
            if link.active and link.tx_app and not link._peer_credit_ok(link.tx_app[0][1]):
                self.starved.append(edge_cycle())


def host_errors(tb, sent):
    """Every device write once at the host with its bytes."""
    errors = []
    if len(tb.host.writes) != len(sent):
        errors.append(f"{len(tb.host.writes)} AXI writes for {len(sent)} device writes")
    wrong = [index for index, (address, data) in enumerate(sent) if tb.host.dump(address, len(data)) != data]
    if wrong:
        errors.append(f"{len(wrong)} device writes differ in host memory, first {wrong[0]} at {sent[wrong[0]][0]:#x}")
    return errors


async def credit_errors(tb):
    """Once the traffic has drained, the device must see every advertised credit free again."""
    wanted = {fc_class: ADVERTISED[fc_class] for fc_class in ("P", "NP")}
    for _ in range(CREDIT_SETTLE // 10):
        if all(credits_left(tb.link, fc_class) == value for fc_class, value in wanted.items()):
            return []
        await tb.cycles(10)
    return [f"{fc_class} credits free after the traffic: {credits_left(tb.link, fc_class)}, advertised {value}"
            for fc_class, value in wanted.items() if credits_left(tb.link, fc_class) != value]


@cocotb.test()
async def receive_line_rate_64b(dut):
    """64-byte device writes at line rate with the host always ready: the device never waits for credit."""
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=5, turnaround=QUICK_RETURN))
    await tb.bring_up(mps_code=1)
    tb.track_inbound()
    count = 1500
    sent = []
    for index in range(count):
        address = HOST64 + 64 * index
        sent.append((address, stream_data(index + 7, 64)))
        tb.device_write(address, sent[-1][1])
    credits = CreditWatch(tb)
    start = tb.cycle
    await tb.wait_for(lambda: tb.link.outstanding() == 0 and len(tb.host.writes) >= count and tb.host.idle(),
                      40000, "device writes at the host")
    credits.running = False

    # 64-bit MWr of 64 bytes: 4 header, 16 payload, framing and LCRC DWs
    line_rate = tb.link.config.bytes_per_cycle * 16 / 22
    cycles = max(write.done_cycle for write in tb.host.writes) - start
    measure(tb.log, "receive_line_rate_64b", 64 * count / cycles, "B/cycle", f"report, line rate {line_rate:.1f}")
    measure(tb.log, "receive_line_rate_64b_starved", len(credits.starved), "cycles", "0")
    errors = []
    if credits.starved:
        errors.append(f"device waited for posted credit on {len(credits.starved)} edges, first "
                      f"{credits.starved[:8]}")
    errors += host_errors(tb, sent)
    errors += await credit_errors(tb)
    errors += await quiet_errors(tb)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:12])


async def hold_host_channels(tb, seed, log):
    """AW, W and B held in turn, each long enough for the posted credits to run out."""
    rng = random.Random(seed)
    while True:
        for channel in ("aw", "w", "b"):
            await tb.cycles(rng.randrange(100, 400))
            length = rng.randrange(250, 450)
            tb.host.held.add(channel)
            await tb.cycles(length)

            # TLPs the device got in, less the AXI writes issued for them
            log.append((tb.cycle, channel, tb.link.stats["tx_tlp"] - len(tb.host.writes),
                        bool(tb.link.tx_app) and not tb.link._peer_credit_ok(tb.link.tx_app[0][1])))
            tb.host.held.discard(channel)


@cocotb.test()
async def receive_queue_full_small_writes(dut):
    """Device writes of 4 to 64 bytes at line rate against a host that holds AW, W and B in turn."""
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=7, turnaround=QUICK_RETURN))
    await tb.bring_up(mps_code=1)
    tb.track_inbound()
    rng = random.Random(71)
    tb.host.ready_probability = {"aw": 0.9, "w": 0.8, "ar": 1.0}
    count = 2400

    # 32-bit and 64-bit headers mixed, so that headers straddle beats between two new starts
    sent = []
    for index in range(count):
        size = rng.choice((4, 8, 12, 16, 28, 32, 60, 64))
        base = HOST64 if rng.random() < 0.5 else 0x0040_0000
        address = base + index * 128 + 4 * rng.randrange(0, (64 - size) // 4 + 1)
        sent.append((address, stream_data(index + 3, size)))
        tb.device_write(address, sent[-1][1])
    holds = []
    holding = cocotb.start_soon(hold_host_channels(tb, 73, holds))
    await tb.wait_for(lambda: tb.link.outstanding() == 0 and len(tb.host.writes) >= count, 200000,
                      "device writes at the host")
    holding.cancel()
    tb.host.held.clear()
    tb.host.ready_probability = {"aw": 1.0, "w": 1.0, "ar": 1.0}
    await tb.wait_for(lambda: tb.host.idle(), 4000, "host idle")

    tb.log.info("holds (edge at release, channel, TLPs inside, device out of credit): %s", holds)
    errors = []
    aw_holds = [hold for hold in holds if hold[1] == "aw"]
    if not aw_holds or not all(starved for *_, starved in aw_holds):
        errors.append(f"an AW hold ended before the device ran out of posted credit: {aw_holds}")
    short = [hold for hold in aw_holds if hold[2] < ADVERTISED["P"][0]]
    if short:
        errors.append(f"with AW held the device ran out of credit with fewer than the {ADVERTISED['P'][0]} "
                      f"advertised posted headers inside: {short}")
    if aw_holds:
        measure(tb.log, "receive_queue_full_small_writes_inside", min(hold[2] for hold in aw_holds), "TLPs",
                f">= {ADVERTISED['P'][0]}")
    errors += host_errors(tb, sent)
    errors += await credit_errors(tb)
    errors += await quiet_errors(tb)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:12])


# ORDERING BEHIND A LATE B
async def release_w_after_aw(tb, writes_before, hold):
    await tb.wait_for(lambda: len(tb.host.writes) > writes_before, 4000, "AW of the device write")
    await tb.cycles(hold)
    tb.host.held.discard("w")


@cocotb.test()
async def ordering_behind_late_b_sweep(dut):
    """A device write, then MSI, completion, INTx and a read of the same bytes, with W held and B late
    by every delay up to 20 cycles."""
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=9, turnaround=QUICK_RETURN))
    await tb.bring_up(mps_code=1)
    tb.track_inbound()
    tb.port.swallow_requests = True
    errors = []
    level = 0
    cases = [(w_hold, b_delay) for w_hold in (0, 2, 7) for b_delay in range(21)]
    for case, (w_hold, b_delay) in enumerate(cases):
        name = f"case {case} (W held {w_hold}, B delay {b_delay})"
        axi_id = case % 8
        cpu_address = MEM_WINDOW + 0x1000 + 0x40 * case
        read = cocotb.start_soon(tb.cpu.read(cpu_address, 32, axi_id=axi_id))
        await tb.wait_for(lambda: tb.port.swallowed, 4000, f"{name}: MRd at the device")
        mrd = tb.port.swallowed.pop()[1]

        tb.host.b_delay = b_delay
        writes_before = len(tb.host.writes)
        reads_before = len(tb.host.read_log)
        changes_before = len(tb.intx_log)
        r_before = len(tb.monitor.first_r_cycles)
        if w_hold:
            tb.host.held.add("w")
            cocotb.start_soon(release_w_after_aw(tb, writes_before, w_hold))

        # back to back on the link
        target = HOST_BUFFER + 0x100 * case
        data = stream_data(case, 64)
        tb.device_write(target, data)
        msi_stamp = tb.ordering.stamp()
        tb.device_write(MSI_ADDRESS + 4 * (case % 64), (0x100 + case).to_bytes(4, "little"))
        cpl_stamp = tb.complete_request(mrd, lambda address: (address * 7 + case) & 0xFF)
        intx_stamp = tb.ordering.stamp()
        level ^= 1
        tb.device_send(msg_tlp(ASSERT_INTX if level else DEASSERT_INTX, requester_id=DEVICE_ID,
                               routing=MSG_ROUTE_LOCAL))
        _, read_stamp = tb.device_read(target, 64, tag=case % 256)

        result = await tb.within(read, 4000, f"{name}: CPU read")
        await tb.wait_for(lambda: tb.port.direct_completions and tb.host.idle()
                          and len(tb.intx_log) > changes_before, 4000, f"{name}: traffic drained")

        # each event against the B it must follow
        pcie = tb.outbound.decode(cpu_address).address
        if result.resp != OKAY or bytes(result.data) != bytes(((pcie + k) * 7 + case) & 0xFF for k in range(32)):
            errors.append(f"{name}: CPU read resp {int(result.resp)} or data differs")
        msi = [write for write in tb.host.writes[writes_before:] if write.address & ~0xFFF == MSI_ADDRESS]
        if len(msi) != 1:
            errors.append(f"{name}: {len(msi)} MSI writes")
        else:
            tb.ordering.msi_aw(msi[0].aw_cycle, msi_stamp)
        tb.ordering.completion_to_r(tb.monitor.first_r_cycles[r_before][0], cpl_stamp)
        tb.ordering.intx_change(tb.intx_log[changes_before][0], intx_stamp)
        reads = tb.host.read_log[reads_before:]
        if not reads:
            errors.append(f"{name}: no AXI read for the device read")
        else:
            tb.ordering.device_ar(reads[0].ar_cycle, read_stamp)
        completion = tb.port.direct_completions.pop()[1]
        tb.port.direct_completions.clear()
        header = decode(completion)
        if completion[header.header_bytes:header.header_bytes + 64] != data:
            errors.append(f"{name}: device read returned other bytes than the write before it")
        tb.log.info("%s: write AW %d B %d, MSI AW %s, R %d, INTx %d, AR %s", name,
                    tb.host.writes[writes_before].aw_cycle, tb.host.writes[writes_before].b_cycle,
                    msi[0].aw_cycle if msi else None, tb.monitor.first_r_cycles[r_before][0],
                    tb.intx_log[changes_before][0], reads[0].ar_cycle if reads else None)
    checked = dict(tb.ordering.checked)
    if any(checked.get(kind, 0) < len(cases) for kind in ("MSI write", "completion R", "INTx change",
                                                          "device read")):
        errors.append(f"ordering checks made: {checked}")
    errors += await quiet_errors(tb)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:12])


# CUT POINTS OF THE DISABLE REQUEST
TX_START_READY_CYCLES = 24    # ready cycles after the rise in which a TLP may still start on link_tx
RX_END_GRACE = 2              # a TLP ending later than this after the rise never takes effect
SLOW_DISABLE = LtssmDelays(disable=300)
CUT_BASE = HOST_BUFFER + 0x20_0000
CUT_READS = 12


class DisableWatch:
    """Rises of link_disable_req, TLP starts on link_tx and ready cycles, edge by edge."""

    def __init__(self, tb):
        self.tb = tb
        self.rises = []
        self.tlp_starts = []
        self.ready = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        level = 1
        while True:
            await RisingEdge(dut.clk)
            cycle = edge_cycle()
            now = signal_bit(dut.link_disable_req, default=level)
            if now and not level:
                self.rises.append(cycle)
            level = now
            ready = signal_bit(dut.link_tx_ready)
            if ready:
                self.ready.append(cycle)
            if ready and signal_bit(dut.link_tx_valid):
                if int(dut.link_tx_start.value) & ~int(dut.link_tx_start_dllp.value) & 3:
                    self.tlp_starts.append(cycle)

    def ready_after(self, rise, cycle):
        """Ready edges after the rise up to and including cycle."""
        return sum(rise < edge <= cycle for edge in self.ready)


class CutStream:
    """A device write or read every third cycle, slow enough that none waits inside the block, and the
    completions of held CPU reads once released."""

    def __init__(self, tb, first):
        self.tb = tb
        self.index = first
        self.writes = []
        self.reads = []
        self.completions = []         # (completion, CPU read task)
        self.cpu_reads = []
        self.complete = False
        self.running = False

    def start(self):
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        while self.running:
            address = CUT_BASE + 0x40 * self.index
            if self.index % 3 == 2:
                raw, _ = tb.device_read(address, 4, tag=self.index % 256)
                self.reads.append((address, raw))
            else:
                self.writes.append((address, tb.device_write(address, self.index.to_bytes(4, "little"))))
            if self.complete and self.cpu_reads:
                mrd, task = self.cpu_reads.pop(0)
                tb.complete_request(mrd, lambda byte: 0x5A)
                self.completions.append((tb.port.direct_requests[-1][1], task))
            self.index += 1
            await tb.cycles(3)


async def cut_round(tb, watch, round_, offset):
    """Traffic both ways, a software trigger, and the TLPs on each side of the rise."""
    stream = CutStream(tb, round_ * 4000)
    since = tb.cycle
    for index in range(120):
        address = MEM64_WINDOW + 0x10000 * round_ + 64 * index
        tb.cpu.master.init_write(address, stream_data(index, 64), awid=index % 4)
    swallowed = len(tb.port.swallowed)
    tasks = [cocotb.start_soon(tb.cpu.read(MEM_WINDOW + 0x2000 + 0x40 * index, 4, axi_id=8 + index))
             for index in range(CUT_READS)]
    await tb.wait_for(lambda: len(tb.port.swallowed) >= swallowed + CUT_READS, 4000, "MRds at the device")
    mrds = {decode(raw).address: raw for _, raw in tb.port.swallowed[swallowed:]}
    stream.cpu_reads = [(mrds[tb.outbound.decode(MEM_WINDOW + 0x2000 + 0x40 * index).address], task)
                        for index, task in enumerate(tasks)]
    stream.start()
    await tb.cycles(150 + offset)

    # completions released from a few cycles before the trigger
    stream.complete = True
    await tb.cycles(4)
    rises = len(watch.rises)
    await tb.write_reg("LRC_CONTAIN_CONTROL", tb.reg("LRC_CONTAIN_CTL_TRIGGER"))
    await tb.wait_for(lambda: len(watch.rises) > rises, 200, "link_disable_req")
    rise = watch.rises[rises]
    await tb.cycles(60)
    stream.running = False
    await tb.cycles(SLOW_DISABLE.disable)
    await tb.wait_for(lambda: all(task.done() for task in tasks), 20000, "CPU reads answered")

    errors = []
    facts = {"start": None, "end": None}

    # transmit starts
    after = [(watch.ready_after(rise, cycle), cycle) for cycle in watch.tlp_starts if cycle >= rise]
    if after:
        facts["start"] = max(count for count, _ in after)
    late = [cycle for count, cycle in after if count > TX_START_READY_CYCLES]
    if late:
        errors.append(f"round {round_}: TLP starts on link_tx at {late[:4]}, past the {TX_START_READY_CYCLES}th "
                      f"ready cycle after link_disable_req rose at {rise}")

    # receive ends
    landed = set()
    for write in tb.host.writes:
        landed.update(write.data)
    read_lines = {read.address & ~0x3F for read in tb.host.read_log}
    outcomes = [(tb.rx_end(raw, since), "write", address in landed) for address, raw in stream.writes]
    outcomes += [(tb.rx_end(raw, since), "read", address in read_lines) for address, raw in stream.reads]
    outcomes += [(tb.rx_end(raw, since), "completion", task.result().resp == OKAY)
                 for raw, task in stream.completions]
    for end, kind, taken in outcomes:
        if end is None:
            errors.append(f"round {round_}: a device {kind} never ended on link_rx")
        elif taken and end > rise + RX_END_GRACE:
            errors.append(f"round {round_}: device {kind} ending {end - rise} cycles after link_disable_req "
                          f"rose took effect")
    taken = [end - rise for end, _, effect in outcomes if effect and end is not None]
    facts["end"] = max(taken) if taken else None
    near = sorted((end - rise, kind, effect) for end, kind, effect in outcomes
                  if end is not None and abs(end - rise) <= 12)
    tb.log.info("round %d: rise %d, TLP starts after it (ready cycles) %s, TLPs ending near it "
                "(offset, kind, took effect) %s", round_, rise, [count for count, _ in after], near)
    if not any(kind == "completion" and abs(offset) <= 12 for offset, kind, _ in near):
        errors.append(f"round {round_}: no completion ended near the rise")
    return errors, facts


@cocotb.test()
async def disable_request_cut_points(dut):
    """Software trigger in mid-traffic: no TLP starts on link_tx past 24 ready cycles after the disable
    request, and nothing ending on link_rx more than 2 cycles after it writes, reads or completes."""
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=11, turnaround=QUICK_RETURN), ltssm=SLOW_DISABLE)
    await tb.bring_up(mps_code=1)
    tb.driver.log_rx_ends = True
    tb.port.swallow_requests = True
    write = tb.cpu.master.write_if
    write.aw_channel.queue_occupancy_limit = -1
    write.w_channel.queue_occupancy_limit = -1
    watch = DisableWatch(tb)
    errors = []
    starts, ends = [], []
    for round_, offset in enumerate((0, 1, 2, 3, 5, 8)):
        more, facts = await cut_round(tb, watch, round_, offset)
        errors += more
        starts.append(facts["start"])
        ends.append(facts["end"])
        await tb.wait_for(lambda: not tb.responses.outstanding(), 20000, "every CPU request answered")
        await release_containment(tb)
        await tb.link_active(20000)
        await tb.cycles(200)
    measure(tb.log, "disable_request_last_tx_start", max(s for s in starts if s is not None), "ready cycles",
            f"<= {TX_START_READY_CYCLES}")
    measure(tb.log, "disable_request_last_rx_effect", max(e for e in ends if e is not None), "cycles",
            f"<= {RX_END_GRACE}")

    # Device writes dropped by the drain never get an AW, so arrival order is not checked here
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:12])


# SETTING CHANGES AGAINST TLPS IN FLIGHT
BME_MARGIN = 20               # cycles either side of the Command write in which either value may apply
MSI_OLD_MARGIN = 16           # a TLP ending this long before the MSI window write keeps the old class
BME_BASE = HOST_BUFFER + 0x30_0000
MSI_B_DELAY = 60              # so that a write that waits for B stands out
MSI_WIDE_LIMIT = MSI_ADDRESS + 0x1FFF
MSI_EDGE = MSI_ADDRESS + 0x1000   # inside the wide window only


class TimedStream:
    """Device TLPs from a builder, one every period cycles."""

    def __init__(self, tb, period=1):
        self.tb = tb
        self.period = period
        self.sent = []                # (kind, address, TLP)
        self.running = False

    def start(self, build):
        self.running = True
        cocotb.start_soon(self._run(build))

    async def _run(self, build):
        index = 0
        while self.running:
            kind, address, raw = build(index)
            self.sent.append((kind, address, raw))
            self.tb.port.send_direct(raw)
            index += 1
            await self.tb.cycles(self.period)


async def apb_write_edge(tb, name, value):
    """APB write, and the edge at which PREADY completed it."""
    await tb.write_reg(name, value)
    return edge_cycle()


def side_of(end, change, before, after):
    """Value that applies to a TLP ending at end: old, new, or None where either may."""
    if end - change > after:
        return "new"
    if change - end > before:
        return "old"
    return None


def switch_offset(outcomes, new_value):
    """Earliest end, from the change, at and after which every outcome shows the new value."""
    offsets = sorted(outcomes)
    for position, (offset, _) in enumerate(offsets):
        if all(value == new_value for _, value in offsets[position:]):
            return offset
    return None


@cocotb.test()
async def bus_master_enable_boundary(dut):
    """Bus Master Enable cleared and set under a stream of device writes and reads, three times."""
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=13, turnaround=QUICK_RETURN))
    await tb.bring_up(mps_code=1)
    tb.driver.log_rx_ends = True
    enabled = tb.reg("LRC_CFG_COMMAND_MEM_EN") | tb.reg("LRC_CFG_COMMAND_IO_EN") \
        | tb.reg("LRC_CFG_COMMAND_BUS_MASTER")
    disabled = enabled & ~tb.reg("LRC_CFG_COMMAND_BUS_MASTER")
    tb.host.load(BME_BASE, bytes(range(256)) * 64)
    stream = TimedStream(tb)

    def build(index):
        address = BME_BASE + 0x40 * index
        if index % 4 == 3:
            return "read", address, mrd_tlp(address, 4, requester_id=DEVICE_ID, tag=(index // 4) % 256)
        return "write", address + 0x8_0000, mwr_tlp(address + 0x8_0000, index.to_bytes(4, "little"),
                                                    requester_id=DEVICE_ID)

    stream.start(build)
    changes = []
    for round_ in range(3):
        await tb.cycles(90 + 7 * round_)
        changes.append((await apb_write_edge(tb, "LRC_CFG_COMMAND", disabled), "off"))
        await tb.cycles(90 + 5 * round_)
        changes.append((await apb_write_edge(tb, "LRC_CFG_COMMAND", enabled), "on"))
    await tb.cycles(90)
    stream.running = False
    await tb.cycles(10)
    await tb.wait_for(lambda: tb.link.outstanding() == 0 and tb.host.idle(), 20000, "device traffic drained")
    await tb.cycles(200)

    landed = set()
    for write in tb.host.writes:
        landed.update(write.data)
    read_lines = {read.address & ~0x3F for read in tb.host.read_log}
    statuses = {}
    for _, raw in tb.port.direct_completions:
        header = decode(raw)
        statuses.setdefault(header.tag, []).append(header.status)
    errors = []
    outcomes = {change: [] for change, _ in changes}
    for kind, address, raw in stream.sent:
        end = tb.rx_end(raw)
        if end is None:
            errors.append(f"{kind} at {address:#x} never ended on link_rx")
            continue
        taken = address in landed if kind == "write" else address in read_lines
        if kind == "read":
            wanted = CPL_SC if taken else CPL_UR
            got = statuses.get(decode(raw).tag, [])
            if not got or any(status != wanted for status in got):
                errors.append(f"read at {address:#x} ending at {end}, {'taken' if taken else 'refused'}, "
                              f"completion status {got}")

        # the value in force is that of the last change before the end, unless one is within the margin
        state, either = "on", False
        for change, value in changes:
            side = side_of(end, change, BME_MARGIN, BME_MARGIN)
            if side == "new":
                state = value
            elif side is None:
                either = True
                outcomes[change].append((end - change, taken == (value == "on")))
        if not either and taken != (state == "on"):
            nearest = min(changes, key=lambda change: abs(end - change[0]))
            errors.append(f"{kind} at {address:#x} ending {end - nearest[0]} cycles from the Command write that "
                          f"turned Bus Master Enable {nearest[1]} was {'taken' if taken else 'refused'}")
    switches = [switch_offset(found, True) for found in outcomes.values()]
    tb.log.info("Bus Master Enable changes %s, first TLP end handled by the new value %s", changes, switches)
    if None in switches:
        errors.append(f"a Bus Master Enable change was not seen within {BME_MARGIN} cycles: {switches}")
    else:
        measure(tb.log, "bus_master_enable_switch", min(switches), "cycles",
                f"report, within -{BME_MARGIN} to +{BME_MARGIN}")
    errors += await quiet_errors(tb, allowed=1 << tb.reg("LRC_ERR_UNSUPPORTED"))
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:12])


@cocotb.test()
async def msi_window_boundary(dut):
    """MSI_LIMIT_LO widened and narrowed under a stream of writes to the edge of the window, at every
    phase of the stream: each write classified by the window in force as the rule gives it."""
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=17, turnaround=QUICK_RETURN))
    await tb.bring_up(mps_code=1)
    tb.driver.log_rx_ends = True
    tb.host.b_delay = MSI_B_DELAY
    narrow = InboundModel(replace(tb.bridge))
    wide = InboundModel(replace(tb.bridge, msi_limit=MSI_WIDE_LIMIT))
    sent = []
    rounds = []
    for round_ in range(8):
        stream = TimedStream(tb, period=2)

        # Plain writes and candidates take turns, so that each candidate has a write just before it
        def build(index, round_=round_):
            number = round_ * 1000 + index
            if index % 2:
                return "candidate", MSI_EDGE + 4 * (128 * round_ + index // 2), mwr_tlp(
                    MSI_EDGE + 4 * (128 * round_ + index // 2), number.to_bytes(4, "little"), requester_id=DEVICE_ID)
            return "write", HOST_BUFFER + 0x40 * number, mwr_tlp(
                HOST_BUFFER + 0x40 * number, number.to_bytes(4, "little"), requester_id=DEVICE_ID)

        stream.start(build)
        await tb.cycles(60 + round_ // 2)
        window = "wide" if round_ % 2 == 0 else "narrow"
        limit = MSI_WIDE_LIMIT if window == "wide" else MSI_ADDRESS + 0xFFF
        change = await apb_write_edge(tb, "LRC_MSI_LIMIT_LO", limit & 0xFFFFFFFF)
        await tb.cycles(40)
        stream.running = False
        sent += stream.sent
        await tb.wait_for(lambda: sum(write.b_cycle is not None for write in tb.host.writes) >= len(sent),
                          40000, "device writes answered")
        rounds.append((change, window, stream.sent))

    # A candidate handled as MSI waits for the B of the write before it, a plain write does not
    errors = []
    by_address = {}
    for write in tb.host.writes:
        for address in write.data:
            if address % 4 == 0:
                by_address.setdefault(address, []).append(write)
    for kind, address, raw in sent:
        found = by_address.get(address, [])
        if len(found) != 1 or found[0].data.get(address) != raw[-4]:
            errors.append(f"{kind} at {address:#x}: {len(found)} AXI writes or wrong data")
    switches = []
    for change, window, tlps in rounds:
        before, after = (narrow, wide) if window == "wide" else (wide, narrow)
        outcomes = []
        for position, (kind, address, raw) in enumerate(tlps):
            if kind != "candidate" or position == 0:
                continue
            end = tb.rx_end(raw)
            mine = by_address.get(address, [])
            theirs = by_address.get(tlps[position - 1][1], [])
            if end is None or len(mine) != 1 or len(theirs) != 1:
                continue
            handled = "msi" if mine[0].aw_cycle >= theirs[0].b_cycle else "write"
            outcomes.append((end - change, handled == after.classify(raw)[0]))
            side = side_of(end, change, MSI_OLD_MARGIN - 1, 0)
            if side is None:
                continue
            expected = (before if side == "old" else after).classify(raw)[0]
            if handled != expected:
                errors.append(f"candidate at {address:#x} ending {end - change} cycles from the MSI_LIMIT_LO write "
                              f"({window}) handled as {handled}, model {expected}")
        switches.append(switch_offset(outcomes, True))
        tb.log.info("window %s at %d: (offset, new class) %s", window, change,
                    [outcome for outcome in sorted(outcomes) if abs(outcome[0]) <= 24])
    if None in switches:
        errors.append(f"an MSI window change was not seen: {switches}")
    else:
        measure(tb.log, "msi_window_switch", min(switches), "cycles",
                f"report, within -{MSI_OLD_MARGIN - 1} to +1")
    errors += await quiet_errors(tb)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:12])
