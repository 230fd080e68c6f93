import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi.axi_channels import AxiAWTransaction, AxiWTransaction

from unit.outbound.outbound_env import OKAY, SLVERR, Tb, beat_addresses, leave_drain, raise_drain

MEM32 = 0x4000_0000
TARGET32 = 0x8000_0000
TIMEOUT = 1024  # the register's floor


class CaptureTb(Tb):
    """Keeps the address of every MWr and can stop posted credits after a count."""

    def __init__(self, dut, **kwargs):
        super().__init__(dut, **kwargs)
        self.mwr_addresses = []
        self.posted_limit = None

    def posted(self, h, payload):
        self.mwr_addresses.append(h["address"])
        super().posted(h, payload)
        if self.posted_limit is not None and len(self.mwr_addresses) >= self.posted_limit:
            self.p_ready_rate = 0.0


class WriteWatch:
    """Cycle numbers of AW and last W handshakes, WVALID-low cycles and write_stalled, on one count."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.aw = []
        self.w_last = []
        self.w_idle = []
        self.stalls = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
                self.aw.append(self.cycle)
            if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value) and int(dut.s_axi_wlast.value):
                self.w_last.append(self.cycle)
            if not int(dut.s_axi_wvalid.value):
                self.w_idle.append(self.cycle)
            if int(dut.u_tag_tracker.write_stalled.value):
                self.stalls.append(self.cycle)

    def paused(self, start, end):
        """WVALID-low cycles strictly between start and end."""
        return sum(1 for c in self.w_idle if start < c < end)


def send_aw(tb, address, beats, ident, size=6, burst=1):
    tb.aw_source.send_nowait(AxiAWTransaction(awid=ident, awaddr=address, awlen=beats - 1, awsize=size,
                                              awburst=burst))


def send_w(tb, beats, ends=True):
    for n, (data, strobe) in enumerate(beats):
        last = ends and n == len(beats) - 1
        tb.w_source.send_nowait(AxiWTransaction(wdata=data, wstrb=strobe, wlast=int(last)))


def full_beats(tb, address, beats, size, burst):
    """Random data with every strobe of each beat's own bytes set."""
    out = []
    for a in beat_addresses(address, beats, size, burst):
        nbytes = 1 << size
        first = (a & ~(nbytes - 1)) % 64
        out.append((tb.rng.getrandbits(512), ((1 << nbytes) - 1) << first))
    return out


@cocotb.test(timeout_time=60, timeout_unit="us")
async def test_wrap_page_end(dut):
    """WRAP writes and reads whose region ends at a 4 KB page end wrap to the region base."""
    tb = CaptureTb(dut, seed=301, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    page = 0

    # the 1 KB region 0x...1C00 to 0x...1FFF entered at 0x...1F40
    address = MEM32 + 0x3_1F40
    tb.write(address, full_beats(tb, address, 16, 6, 2), 1, 6, 2)
    await tb.drain_all()
    expected = [TARGET32 + a - MEM32 for a in beat_addresses(address, 16, 6, 2)]
    tb.check(tb.mwr_addresses == expected,
             "MWr addresses " + ", ".join(f"{a:#x}" for a in tb.mwr_addresses[:6]) +
             " expected " + ", ".join(f"{a:#x}" for a in expected[:6]))

    # every WRAP length and beat size whose region ends at a page end, entered past its base
    for size in range(2, 7):
        for beats in (2, 4, 8, 16):
            region = beats << size
            for step in range(1, beats):
                page += 1
                address = MEM32 + 0x10_0000 + 0x1000 * page - region + (step << size)
                start = len(tb.mwr_addresses)
                tb.write(address, full_beats(tb, address, beats, size, 2), page % 8, size, 2)
                await tb.drain_all()
                got = [a & ~3 for a in tb.mwr_addresses[start:]]
                want = [(TARGET32 + a - MEM32) & ~3 for a in beat_addresses(address, beats, size, 2)]
                tb.check(got == want, f"WRAP of {beats} x {1 << size} bytes at {address:#x}: MWr at "
                                      + ", ".join(f"{a:#x}" for a in got))

                # The MRd of a WRAP read cover the region from the start address
                # on. R data is not checked, because it comes from lrc_tag_tracker.
                sent = len(tb.np_log)
                tb.read(address, beats, page % 8, size, 2)
                while not tb.ar_log or tb.ar_log[-1]["address"] != address:
                    await RisingEdge(dut.clk)
                request = tb.expected_r[page % 8][-1]
                request["beats"] = type(request["beats"])((None, OKAY) for _ in request["beats"])
                await tb.drain_all()
                pieces = tb.np_log[sent:]
                covered = set()
                for h in pieces:
                    first = h["address"] + ((h["first_be"] & -h["first_be"]).bit_length() - 1)
                    covered |= set(range(first, h["address"] + 4 * h["length"]))
                base = (TARGET32 + address - MEM32) & ~(region - 1)
                tb.check(pieces and pieces[0]["address"] == (TARGET32 + address - MEM32) & ~3,
                         f"WRAP read at {address:#x}: first MRd at {pieces[0]['address'] if pieces else 0:#x}")
                tb.check(covered == set(range(base, base + region)),
                         f"WRAP read of {beats} x {1 << size} bytes at {address:#x}: MRd bytes "
                         f"{min(covered, default=0):#x} to {max(covered, default=0):#x}")
    await tb.drain_all()
    tb.compare_memory()
    tb.finish()


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_late_w_data(dut):
    """W data the host offers long after AW is waited for: no deadline, no containment, B OKAY."""
    tb = Tb(dut, seed=303, timeout=TIMEOUT, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    watch = WriteWatch(dut)

    # one 64-byte write, its W beat 3,000 cycles after AW
    address = MEM32 + 0x8_0000
    send_aw(tb, address, 1, 0)
    await tb.cycles(3000)
    send_w(tb, tb.random_write_beats(address, 1, 6, 1))
    await tb.drain_all(TIMEOUT)

    # a 16-beat write that stops after four beats, with a one-beat write accepted behind it
    address = MEM32 + 0x9_0000
    beats = tb.random_write_beats(address, 16, 6, 1)
    send_aw(tb, address, 16, 1)
    send_aw(tb, address + 0x1000, 1, 2)
    send_w(tb, beats[:4], ends=False)
    await tb.cycles(3000)
    send_w(tb, beats[4:])
    send_w(tb, tb.random_write_beats(address + 0x1000, 1, 6, 1))
    await tb.drain_all(TIMEOUT)

    tb.check(len(tb.b_log) == 3, f"{len(tb.b_log)} of 3 B")
    tb.check(all(b["resp"] == OKAY for b in tb.b_log), f"B {[b['resp'] for b in tb.b_log]}")
    tb.check(not watch.stalls, f"write_stalled at cycles {watch.stalls[:4]}")
    tb.check(tb.timeouts_seen == 0, f"{tb.timeouts_seen} timeout reports")

    # late W, then posted credits withheld: the deadline is AW + timeout + the WVALID-low cycles
    for beats_count, late in ((1, 700), (16, 500)):
        tb.p_ready_rate = 0.0
        address = MEM32 + 0xA_0000 + 0x1000 * beats_count
        aws = len(watch.aw)
        stalls = len(watch.stalls)
        send_aw(tb, address, beats_count, 3)
        await tb.cycles(late)
        send_w(tb, tb.random_write_beats(address, beats_count, 6, 1))
        for _ in range(2 * TIMEOUT):
            await RisingEdge(dut.clk)
            if len(watch.stalls) > stalls:
                break
        tb.check(len(watch.stalls) > stalls, f"{beats_count} beats: no stalled write reported")
        if len(watch.stalls) > stalls:
            accepted = watch.aw[aws]
            stalled = watch.stalls[stalls]
            done = [c for c in watch.w_last if c > accepted]
            paused = watch.paused(accepted, done[0] if done else stalled)
            deadline = accepted + TIMEOUT + min(0, 24 - 2 * beats_count) + paused
            dut._log.info("%d beats, W %d cycles late: %d paused, stall %d cycles after the deadline",
                          beats_count, late, paused, stalled - deadline)
            tb.check(paused >= late - 2, f"{beats_count} beats: {paused} paused cycles for a {late}-cycle delay")
            tb.check(deadline <= stalled <= deadline + 4,
                     f"{beats_count} beats: stall {stalled - deadline} cycles after the deadline")
        await raise_drain(tb)
        await tb.drain_all(2 * TIMEOUT)
        answer = tb.b_log[-1]
        tb.check(answer["resp"] == SLVERR, f"{beats_count} beats: B resp {answer['resp']}")
        tb.check(answer["cycle"] - answer["start"] <= TIMEOUT + 64 + late,
                 f"{beats_count} beats: B after {answer['cycle'] - answer['start']} cycles")
        await leave_drain(tb)
    tb.finish()


@cocotb.test(timeout_time=60, timeout_unit="us")
async def test_drain_b_held(dut):
    """B held by BREADY at the drain: only the B already on the channel keeps OKAY."""
    tb = CaptureTb(dut, seed=307, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()

    # every MWr handed over, then two handed over and four held at P
    for posted_limit in (None, 2):
        tb.b_sink.pause = True
        start = len(tb.b_log)
        tb.mwr_addresses = []
        tb.posted_limit = posted_limit
        for n in range(6):
            address = MEM32 + 0xC_0000 + 0x1000 * n
            tb.write(address, tb.random_write_beats(address, 1, 6, 1), n)
        await tb.cycles(200)
        tb.check(int(dut.s_axi_bvalid.value) == 1, "no B on the channel before the drain")
        presented = int(dut.s_axi_bid.value)

        # containment: every B not yet on the channel turns SLVERR
        for ident, queue in tb.expected_b.items():
            for k, write in enumerate(queue):
                if not (ident == presented and k == 0):
                    write["resp"] = SLVERR
        for write in tb.write_queue:
            write["resp"] = SLVERR
        tb.model.drain = True
        tb.reference.clear()
        dut.drain_drain.value = 1
        await tb.cycles(20 + tb.rng.randint(0, 40))
        tb.b_sink.pause = False
        await tb.drain_all()
        answers = tb.b_log[start:]
        dut._log.info("%d MWr sent, B %s", len(tb.mwr_addresses), [(b["id"], b["resp"]) for b in answers])
        tb.check(len(answers) == 6, f"{len(answers)} of 6 B")
        tb.check([b["resp"] for b in answers].count(OKAY) == 1, "OKAY for a B first presented in the drain")
        tb.p_ready_rate = 1.0
        tb.posted_limit = None
        await leave_drain(tb)
    tb.finish()
