import cocotb
from cocotb.triggers import RisingEdge

from unit.outbound.outbound_env import OKAY, SLVERR, Tb, beat_addresses, leave_drain

MEM32 = 0x4000_0000
TARGET32 = 0x8000_0000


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

