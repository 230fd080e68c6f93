import cocotb

from unit.outbound.outbound_env import OKAY, SECONDARY, Tb

ECAM = 0x7000_0000
CFGRD = (0b00100, 0b00101)


def ecam(bus, device=0, function=0, register=0):
    return ECAM + (bus << 20) + (device << 15) + (function << 12) + 4 * register


async def config_read(tb, address, size, bdf):
    """One configuration read, answered before it returns. Gives the CfgRd TLPs it took."""
    sent = len(tb.np_log)
    tb.read(address, 1, 1, size)
    await tb.drain_all()
    return sum(1 for h in tb.np_log[sent:] if h["type"] in CFGRD and h.get("target_id") == bdf)


@cocotb.test(timeout_time=40, timeout_unit="us")
async def test_crs_visible_vendor_id(dut):
    """With CRS Software Visibility enabled, a read of both Vendor ID bytes ended by CRS returns 0001h
    there and all-ones in its other bytes, without a re-issue. Other reads keep the re-issue."""
    retries = 2
    tb = Tb(dut, seed=213, crs_retry_count=retries, bad_rate=0.0, duplicate_rate=0.0)
    await tb.start()
    type0 = SECONDARY << 8
    type1 = (3 << 8) | (1 << 3)
    dut.crs_visible.value = 1
    tb.model.crs_visible = True
    tb.device.crs[type0] = 1000
    tb.device.crs[type1] = 1000

    # both Vendor ID bytes: one CfgRd each
    for address, size, bdf in ((ecam(SECONDARY), 2, type0), (ecam(SECONDARY), 1, type0),
                               (ecam(3, 1), 2, type1)):
        count = await config_read(tb, address, size, bdf)
        tb.check(count == 1, f"Vendor ID read at {address:#x} size {size} sent {count} times")

    # one Vendor ID byte, another register: the re-issue as before
    for address, size in ((ecam(SECONDARY), 0), (ecam(SECONDARY) + 1, 0), (ecam(SECONDARY) + 2, 1),
                          (ecam(SECONDARY, register=1), 2), (ecam(SECONDARY, register=0x10), 2)):
        count = await config_read(tb, address, size, type0)
        tb.check(count == retries + 1, f"read at {address:#x} size {size} sent {count} times")

    # a device that stops answering CRS after one
    tb.device.crs[type0] = 1
    count = await config_read(tb, ecam(SECONDARY), 2, type0)
    tb.check(count == 1, f"Vendor ID read sent {count} times")
    count = await config_read(tb, ecam(SECONDARY), 2, type0)
    tb.check(count == 1, f"Vendor ID read of a ready device sent {count} times")

    # visibility off: re-issued, then all-ones
    dut.crs_visible.value = 0
    tb.model.crs_visible = False
    tb.device.crs[type0] = 1000
    count = await config_read(tb, ecam(SECONDARY), 2, type0)
    tb.check(count == retries + 1, f"Vendor ID read without visibility sent {count} times")

    bad = [r for r in tb.r_log if r["resp"] != OKAY]
    tb.check(not bad, f"{len(bad)} configuration reads not OKAY")
    tb.finish()
