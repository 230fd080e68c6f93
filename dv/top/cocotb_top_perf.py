from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge

from env.axi import LANES
from env.link_model import LinkConfig
from env.ltssm import signal_bit
from env.tlp import decode
from model.refmodel import OKAY
from model.scoreboard import ExactlyOnce
from tb import BAR2_PCIE, BAR2_SIZE, MEM64_WINDOW, Testbench, measure

WINDOW_CYCLES = 8000
WARMUP = 2000
HOST64 = 0x2_0000_0000
TARGET = 48.0
DLLP_RETURN = 533             # 1 us


def queue_cpu_writes(tb, count, first=0, size=256):
    for index in range(first, first + count):
        offset = (index * size) % BAR2_SIZE
        tb.cpu.master.init_write(MEM64_WINDOW + offset, bytes([index & 0xFF]) * size, awid=index % 16)


def queue_device_writes(tb, count, first=0, size=256):
    for index in range(first, first + count):
        tb.device_write(HOST64 + index * size, bytes([(index * 7) & 0xFF]) * size)


def transmit_bytes(tb):
    return tb.link.stats["rx_payload_bytes"]


def receive_bytes(tb):
    return sum(len(write.data) for write in tb.host.writes if write.done_cycle is not None)


async def measure_window(tb, counters):
    await tb.cycles(WARMUP)
    start = [counter(tb) for counter in counters]
    await tb.cycles(WINDOW_CYCLES)
    return [(counter(tb) - begin) / WINDOW_CYCLES for counter, begin in zip(counters, start)]


@cocotb.test()
async def throughput_transmit(dut):
    """256-byte CPU writes, 64-bit addresses, over 8,000 cycles."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1)
    queue_cpu_writes(tb, 2800)
    rate, = await measure_window(tb, [transmit_bytes])
    measure(tb.log, "throughput_transmit", rate, "B/cycle", f">= {TARGET}")
    assert rate >= TARGET, f"transmit {rate:.1f} B/cycle"
    tb.check(require_answers=False)


# SHORT CPU WRITES
def short_write_data(index, size):
    return bytes((index * 29 + byte * 7) & 0xFF for byte in range(size))


async def count_idle_offers(tb, idle):
    """Cycles with AWVALID or WVALID low, which would make the figure the master's and not the design's."""
    dut = tb.dut
    while True:
        await RisingEdge(dut.clk)
        if not signal_bit(dut.s_axi_awvalid) or not signal_bit(dut.s_axi_wvalid):
            idle[0] += 1


async def short_write_rate(tb, name, size):
    """Back-to-back CPU writes of size bytes, one AW each, with enough queued to keep AW and W busy."""
    count = (WARMUP + WINDOW_CYCLES) * LANES // size

    # Lift the master's limit of two queued AWs and two W beats, because a held AW would otherwise stop W too
    write = tb.cpu.master.write_if
    write.aw_channel.queue_occupancy_limit = -1
    write.w_channel.queue_occupancy_limit = -1

    first = len(tb.port.received)
    first_aw = len(tb.monitor.aw_log)
    expected = {}
    for index in range(count):
        address = MEM64_WINDOW + index * size
        data = short_write_data(index, size)
        tb.cpu.master.init_write(address, data, awid=index % 16)
        expected.update(tb.outbound.expected_write_bytes(address, data, [1] * size))

    # rate over the window
    await tb.cycles(WARMUP)
    idle = [0]
    watch = cocotb.start_soon(count_idle_offers(tb, idle))
    start_bytes, start_aws = transmit_bytes(tb), len(tb.monitor.aw_log)
    await tb.cycles(WINDOW_CYCLES)
    watch.cancel()
    rate = (transmit_bytes(tb) - start_bytes) / WINDOW_CYCLES
    aw_rate = (len(tb.monitor.aw_log) - start_aws) / WINDOW_CYCLES
    measure(tb.log, name, rate, "B/cycle", "report")
    measure(tb.log, f"{name}_aw", aw_rate, "AW/cycle", "report")
    errors = []
    taken = len(tb.monitor.aw_log) - first_aw
    if idle[0] or taken >= count:
        errors.append(f"master left AWVALID or WVALID low on {idle[0]} window cycles, {taken} of {count} AWs taken")

    # data and order at the device
    await tb.within(tb.cpu.master.wait_write(), 200000, "CPU writes answered")

    # A posted write gets its B before its TLP leaves, so the link is waited on as well
    for _ in range(1000):
        if sum(1 for _, raw in tb.port.received[first:] if decode(raw).is_mem) >= count:
            break
        await tb.cycles(100)
    tlps = [raw for _, raw in tb.port.received[first:] if decode(raw).is_mem and decode(raw).has_data]
    errors += tb.outbound.check_write_tlps(tlps, expected)
    accepted = [tb.outbound.decode(address).address for _, _, address in tb.monitor.aw_log[first_aw:]]
    if [decode(raw).address for raw in tlps] != accepted:
        errors.append("CPU writes left in another order than their AW handshakes")
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:12])


@cocotb.test()
async def throughput_transmit_64b(dut):
    """64-byte CPU writes back to back, 64-bit addresses, over 8,000 cycles (reported)."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1)
    await short_write_rate(tb, "throughput_transmit_64b", 64)


@cocotb.test()
async def throughput_transmit_128b(dut):
    """128-byte CPU writes back to back, 64-bit addresses, over 8,000 cycles (reported)."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1)
    await short_write_rate(tb, "throughput_transmit_128b", 128)


@cocotb.test()
async def throughput_receive(dut):
    """256-byte device writes, 64-bit addresses, over 8,000 cycles, root port DLLPs acting 1 us late."""
    tb = Testbench(dut, link_config=LinkConfig(name="device", seed=1, dllp_return=DLLP_RETURN))
    await tb.bring_up(mps_code=1)
    tb.track_inbound()
    queue_device_writes(tb, 2800)
    rate, = await measure_window(tb, [receive_bytes])
    measure(tb.log, "throughput_receive", rate, "B/cycle", f">= {TARGET}")
    assert rate >= TARGET, f"receive {rate:.1f} B/cycle"
    tb.check(require_answers=False)


async def peak_host_reads(tb, peak):
    """Most reads that the host has accepted and not yet answered with their last beat."""
    while True:
        await RisingEdge(tb.dut.clk)
        peak[0] = max(peak[0], len(tb.host.reads))


async def dma_read_rate(tb, mps_code):
    await tb.write_reg("LRC_CFG_DEVICE_CONTROL", mps_code << tb.reg("LRC_CFG_DEVCTL_MPS_SHIFT"))
    tb.host.r_latency = 533
    for index in range(1600):
        tb.device_read(HOST64 + 512 * index, 512, tag=index % 256)
    start_bytes = lambda tb: sum(4 * decode(raw).payload_dw for _, raw in tb.port.direct_completions)
    peak = [0]
    watch = cocotb.start_soon(peak_host_reads(tb, peak))
    rate, = await measure_window(tb, [start_bytes])
    watch.cancel()
    await tb.wait_for(lambda: tb.link.outstanding() == 0, 100000, "device reads drained")
    await tb.wait_for(lambda: not tb.host.reads, 100000, "host reads drained")
    await tb.cycles(2000)
    return rate, peak[0]


@cocotb.test()
async def throughput_dma_read(dut):
    """Device reads of 512 bytes against 1 us memory latency, MPS 128 and 256 (reported)."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=0)
    for mps_code in (0, 1):
        rate, outstanding = await dma_read_rate(tb, mps_code)
        measure(tb.log, f"throughput_dma_read_mps{128 << mps_code}", rate, "B/cycle", "report")
        measure(tb.log, f"throughput_dma_read_mps{128 << mps_code}_outstanding", outstanding, "reads", "report")
    tb.check(require_answers=False)


def delivery_counts(sent, received):
    """Received keys against the order they were sent in, each duplicate and late arrival counted once."""
    position = {key: index for index, key in enumerate(sent)}
    seen = Counter()
    latest = -1
    late = 0
    for key in received:
        seen[key] += 1
        if seen[key] > 1 or key not in position:
            continue
        if position[key] < latest:
            late += 1
        latest = max(latest, position[key])
    return {"sent": len(sent), "received": len(received),
            "lost": sum(1 for key in sent if not seen[key]),
            "duplicated": sum(count - 1 for count in seen.values()),
            "out_of_order": late,
            "unexpected": sum(count for key, count in seen.items() if key not in position)}


@cocotb.test()
async def error_recovery(dut):
    """1 TLP in 500 corrupted each way: nothing lost, duplicated or reordered, 70 % of clean."""
    tb = Testbench(dut)
    await tb.bring_up(mps_code=1)
    tb.track_inbound()
    cpu_writes = ExactlyOnce("CPU writes at the device", ordered=False)
    rates = {}
    stats = {}
    count = 2400
    for phase, every in (("clean", 0), ("corrupted", 500)):
        stats[phase] = dict(tb.link.stats)
        tb.link.config.corrupt_out_every = every
        tb.link.config.corrupt_in_every = every
        first = 0 if phase == "clean" else count
        queue_cpu_writes(tb, count, first)
        queue_device_writes(tb, count, first)
        rates[phase] = await measure_window(tb, [transmit_bytes, receive_bytes])
        await tb.wait_for(lambda: tb.link.outstanding() == 0 and tb.host.idle(), 200000, f"{phase} traffic drained")
        await tb.within(tb.cpu.master.wait_write(), 200000, "CPU writes answered")
    tb.link.config.corrupt_out_every = tb.link.config.corrupt_in_every = 0

    # posted writes get their B before their TLP leaves, so wait for the link
    def delivered():
        return sum(1 for _, raw in tb.port.received if decode(raw).is_mem) >= 2 * count
    for _ in range(1000):
        if delivered():
            break
        await tb.cycles(100)

    for index in range(2 * count):
        cpu_writes.expect(BAR2_PCIE + (index * 256) % BAR2_SIZE)
    sent = []
    for _, raw in tb.port.received:
        header = decode(raw)
        if header.is_mem and header.has_data:
            cpu_writes.observe(header.address)
            sent.append(header.address)
    errors = cpu_writes.final_errors()
    accepted = [tb.outbound.decode(address).address for _, _, address in tb.monitor.aw_log]
    if sent != accepted[:len(sent)]:
        errors.append("CPU writes left in another order than their AW handshakes")
    for index in range(2 * count):
        if tb.host.dump(HOST64 + index * 256, 256) != bytes([(index * 7) & 0xFF]) * 256:
            errors.append(f"device write {index} wrong in host memory")
            break
    assert tb.link.stats["naks_sent"] > 0 and tb.link.stats["naks_received"] > 0, tb.link.stats
    for direction, column in (("transmit", 0), ("receive", 1)):
        clean, corrupted = rates["clean"][column], rates["corrupted"][column]
        ratio = corrupted / clean if clean else 0.0
        measure(tb.log, f"error_recovery_{direction}", 100 * ratio, "%", ">= 70")
        if ratio < 0.7:
            errors.append(f"{direction}: {corrupted:.1f} B/cycle with errors against {clean:.1f} clean")

    # TLP counts of both phases
    # The link model's rx_bad counts the root port's TLPs it rejected, and
    # tx_corrupted the device's TLPs it sent with a bad LCRC.
    device_writes = [HOST64 + index * 256 for index in range(2 * count)]
    counts = {"transmit": delivery_counts(accepted, sent),
              "receive": delivery_counts(device_writes, [write.address for write in tb.host.writes])}
    counts["transmit"]["corrupted"] = tb.link.stats["rx_bad"] - stats["corrupted"]["rx_bad"]
    counts["receive"]["corrupted"] = tb.link.stats["tx_corrupted"] - stats["corrupted"]["tx_corrupted"]
    for direction, figures in counts.items():
        tb.log.info("%s TLPs: %s", direction, figures)
        for what in ("sent", "received", "lost", "duplicated", "out_of_order", "unexpected", "corrupted"):
            target = "report" if what in ("sent", "received", "corrupted") else "0"
            measure(tb.log, f"error_recovery_{direction}_{what}", figures[what], "TLPs", target)
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:12])


# R RATE AFTER A COMPLETION
RATE_BASE = MEM64_WINDOW + 0x10000
RATE_BYTES = 4096
RING_LINE_DW = 16


def ring_position(tb):
    """Completion ring DW position, from every completion with data taken since link reset."""
    return sum(decode(info[3]).payload_dw for _, info in tb.driver.rx_ends
               if info and info[0] == "tlp" and not info[2] and decode(info[3]).is_cpl)


class RBurst:
    """Cycles of one burst on R: first RVALID, every beat and any cycle with RREADY low."""

    def __init__(self, tb, axi_id):
        self.tb = tb
        self.axi_id = axi_id
        self.first_valid = None
        self.beats = []
        self.ready_low = 0

    async def run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk)
            if not signal_bit(dut.s_axi_rvalid) or int(dut.s_axi_rid.value) != self.axi_id:
                if self.first_valid is not None and not signal_bit(dut.s_axi_rready):
                    self.ready_low += 1
                continue
            if self.first_valid is None:
                self.first_valid = self.tb.cycle
            if not signal_bit(dut.s_axi_rready):
                self.ready_low += 1
                continue
            self.beats.append(self.tb.cycle)
            if signal_bit(dut.s_axi_rlast):
                return


async def move_ring(tb, first_bytes, address):
    """A read of first_bytes in DW beats, answered by the endpoint, moves the completion ring by as many DWs."""
    # DW beats, because a 64-byte beat would read its whole beat from the device
    first = await tb.within(tb.cpu.read(address, first_bytes, axi_id=0, size=2), 20000, "first read")
    expected = tb.device_bytes(tb.outbound.decode(address).address, first_bytes)
    assert first.resp == OKAY and bytes(first.data) == expected, \
        f"{first_bytes}-byte read: resp {int(first.resp)} or data differs"
    await tb.cycles(200)
    place = ring_position(tb) % RING_LINE_DW
    assert place == (first_bytes // 4) % RING_LINE_DW, f"ring at DW {place} of its line after the first read"
    return place


def rate_pattern(length):
    return bytes((index * 37 + (index >> 6)) & 0xFF for index in range(length))


async def r_rate_after_completion(tb, name, first_bytes):
    """A read of first_bytes in DW beats, then a 4 KB read on the same ID with RREADY held high."""
    pcie = tb.outbound.decode(RATE_BASE).address
    tb.set_device_bytes(pcie, rate_pattern(2 * RATE_BYTES))
    place = await move_ring(tb, first_bytes, RATE_BASE + RATE_BYTES)

    # the 4 KB read
    burst = RBurst(tb, axi_id=0)
    watcher = cocotb.start_soon(burst.run())
    tb.driver.rx_ends.clear()
    result = await tb.within(tb.cpu.read(RATE_BASE, RATE_BYTES, axi_id=0), 20000, "4 KB read")
    await tb.within(watcher, 100, "last R beat seen")
    assert result.resp == OKAY and bytes(result.data) == tb.device_bytes(pcie, RATE_BYTES), \
        f"4 KB read: resp {int(result.resp)} or data differs"
    assert burst.ready_low == 0, f"RREADY low on {burst.ready_low} cycles of the burst"
    assert len(burst.beats) == RATE_BYTES // 64, f"{len(burst.beats)} R beats"

    data_ends = [cycle for cycle, info in tb.driver.rx_ends if info and info[0] == "tlp"
                 and decode(info[3]).is_cpl and decode(info[3]).payload_dw]
    cycles = burst.beats[-1] - burst.first_valid + 1
    rate = RATE_BYTES / cycles
    gaps = [index for index in range(1, len(burst.beats)) if burst.beats[index] - burst.beats[index - 1] > 1]
    tb.log.info("%s: ring at DW %d, last completion end %d, first RVALID %d, last R beat %d, gap before beats %s",
                name, place, max(data_ends), burst.first_valid, burst.beats[-1], gaps)
    measure(tb.log, f"{name}_cycles", cycles, "cycles", "report")
    measure(tb.log, name, rate, "B/cycle", f">= {TARGET}")
    tb.check()
    assert rate >= TARGET, f"4 KB read on R in {cycles} cycles, {rate:.1f} B/cycle"


@cocotb.test()
async def r_rate_after_unaligned_completion(dut):
    """A 60-byte read leaves the completion ring off a line boundary, then a 4 KB read on the same ID."""
    tb = Testbench(dut)
    tb.driver.log_rx_ends = True
    await tb.bring_up()
    await r_rate_after_completion(tb, "r_rate_after_unaligned_completion", 60)


@cocotb.test()
async def r_rate_after_aligned_completion(dut):
    """As r_rate_after_unaligned_completion with a 64-byte first read, which keeps the ring aligned."""
    tb = Testbench(dut)
    tb.driver.log_rx_ends = True
    await tb.bring_up()
    await r_rate_after_completion(tb, "r_rate_after_aligned_completion", 64)


# INTERLEAVED AND BACK-TO-BACK COMPLETIONS
INTERLEAVED_READS = 3
CPL_TO_R_TARGET = 12


def device_data(tb):
    return lambda address: tb.device_bytes(address, 1)[0]


async def captured_mrds(tb, reads):
    """MRd of each (address, length) read once all of them have reached the device."""
    pieces = sum(length // 128 for _, length in reads)
    await tb.wait_for(lambda: len(tb.port.swallowed) >= pieces, 4000, "MRds at the device")
    mrds = [[] for _ in reads]
    for _, raw in tb.port.swallowed:
        address = decode(raw).address
        for index, (axi_address, length) in enumerate(reads):
            start = tb.outbound.decode(axi_address).address
            if start <= address < start + length:
                mrds[index].append(raw)
    tb.port.swallowed.clear()
    return mrds


def r_beat_cycles(tb, first, ids):
    return [cycle for cycle, axi_id, *_ in tb.monitor.r_beats[first:] if axi_id in ids]


async def watch_rready_low(tb, cycles):
    while True:
        await RisingEdge(tb.dut.clk)
        if not signal_bit(tb.dut.s_axi_rready):
            cycles.append(tb.monitor.cycle)


def held_between(cycles, first, last):
    return sum(first <= cycle <= last for cycle in cycles)


@cocotb.test()
async def r_rate_interleaved_completions(dut):
    """After a 60-byte read, three 4 KB reads on three IDs answered in 64-byte completions taken in turn."""
    tb = Testbench(dut)
    tb.driver.log_rx_ends = True
    await tb.bring_up()
    pcie = tb.outbound.decode(RATE_BASE).address
    tb.set_device_bytes(pcie, rate_pattern((INTERLEAVED_READS + 1) * RATE_BYTES))
    place = await move_ring(tb, 60, RATE_BASE + INTERLEAVED_READS * RATE_BYTES)
    tb.port.swallow_requests = True

    reads = [(RATE_BASE + RATE_BYTES * index, RATE_BYTES) for index in range(INTERLEAVED_READS)]
    tasks = [cocotb.start_soon(tb.cpu.read(address, length, axi_id=index))
             for index, (address, length) in enumerate(reads)]
    mrds = await captured_mrds(tb, reads)
    first = len(tb.monitor.r_beats)
    ready_low = []
    cocotb.start_soon(watch_rready_low(tb, ready_low))
    sent = tb.complete_interleaved(mrds, device_data(tb))
    errors = []
    for index, task in enumerate(tasks):
        result = await tb.within(task, 20000, f"4 KB read on ID {index}")
        if result.resp != OKAY or bytes(result.data) != tb.device_bytes(pcie + RATE_BYTES * index, RATE_BYTES):
            errors.append(f"4 KB read on ID {index}: resp {int(result.resp)} or data differs")

    beats = r_beat_cycles(tb, first, range(INTERLEAVED_READS))
    cycles = beats[-1] - beats[0] + 1
    rate = INTERLEAVED_READS * RATE_BYTES / cycles
    ends = [tb.rx_end(completions[-1]) for completions in sent]
    gaps = [index for index in range(1, len(beats)) if beats[index] - beats[index - 1] > 1]
    tb.log.info("ring at DW %d, last completion ends %s, first R beat %d, last %d, %d gaps, first before beats %s",
                place, ends, beats[0], beats[-1], len(gaps), gaps[:12])
    measure(tb.log, "r_rate_interleaved_completions_cycles", cycles, "cycles", "report")
    measure(tb.log, "r_rate_interleaved_completions", rate, "B/cycle", f">= {TARGET}")
    if len(beats) != INTERLEAVED_READS * RATE_BYTES // 64:
        errors.append(f"{len(beats)} R beats")
    if held_between(ready_low, beats[0], beats[-1]):
        errors.append(f"RREADY low on {held_between(ready_low, beats[0], beats[-1])} cycles of the bursts")
    if rate < TARGET:
        errors.append(f"three 4 KB reads on R in {cycles} cycles, {rate:.1f} B/cycle")
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:12])


async def back_to_back_releases(tb, name, first_bytes):
    """A 4 KB read answered in 64 completions of 64 bytes sent back to back."""
    pcie = tb.outbound.decode(RATE_BASE).address
    tb.set_device_bytes(pcie, rate_pattern(2 * RATE_BYTES))
    place = await move_ring(tb, first_bytes, RATE_BASE + RATE_BYTES)
    tb.port.swallow_requests = True
    task = cocotb.start_soon(tb.cpu.read(RATE_BASE, RATE_BYTES, axi_id=0))
    mrds = await captured_mrds(tb, [(RATE_BASE, RATE_BYTES)])

    # The MRds' ACK and UpdateFC leave the link before the completions start
    await tb.cycles(600)
    first = len(tb.monitor.r_beats)
    ready_low = []
    cocotb.start_soon(watch_rready_low(tb, ready_low))
    completions, = tb.complete_interleaved(mrds, device_data(tb))
    result = await tb.within(task, 20000, "4 KB read")
    errors = []
    if result.resp != OKAY or bytes(result.data) != tb.device_bytes(pcie, RATE_BYTES):
        errors.append(f"4 KB read: resp {int(result.resp)} or data differs")

    beats = r_beat_cycles(tb, first, (0,))
    ends = [tb.rx_end(completion) for completion in completions]
    latency = beats[0] - ends[-1]
    bubbles = sum(later - earlier - 1 for earlier, later in zip(beats, beats[1:]))
    tb.log.info("%s: ring at DW %d, %d completions ending %d to %d, first R beat %d, last %d, bubbles %d", name,
                place, len(completions), ends[0], ends[-1], beats[0], beats[-1], bubbles)
    measure(tb.log, f"{name}_bubbles", bubbles, "cycles", "0")
    measure(tb.log, f"{name}_cpl_to_r", latency, "cycles", f"<= {CPL_TO_R_TARGET}")
    if len(beats) != RATE_BYTES // 64:
        errors.append(f"{len(beats)} R beats")
    if held_between(ready_low, beats[0], beats[-1]):
        errors.append(f"RREADY low on {held_between(ready_low, beats[0], beats[-1])} cycles of the burst")
    if bubbles:
        errors.append(f"{bubbles} cycles without an R beat after the first of 64, beats {beats[:4]}..{beats[-1]}")
    if latency > CPL_TO_R_TARGET:
        errors.append(f"last completion end {ends[-1]} to first RVALID {beats[0]}: {latency} cycles")
    errors += tb.final_errors()
    assert not errors, "\n".join(errors[:12])


@cocotb.test()
async def r_back_to_back_releases_aligned(dut):
    """64-byte completions of a 4 KB read back to back with the ring on a line boundary: no R bubble."""
    tb = Testbench(dut)
    tb.driver.log_rx_ends = True
    await tb.bring_up()
    await back_to_back_releases(tb, "r_back_to_back_releases_aligned", 64)


@cocotb.test()
async def r_back_to_back_releases_unaligned(dut):
    """As r_back_to_back_releases_aligned with the ring 15 DWs into a line after a 60-byte read."""
    tb = Testbench(dut)
    tb.driver.log_rx_ends = True
    await tb.bring_up()
    await back_to_back_releases(tb, "r_back_to_back_releases_unaligned", 60)
