import pytest

from top_runner import run_top

KNOWN = {}

TESTS = [
    "wrap_write_page_end",
    "wrap_write_narrow_page_end",
    "wrap_read_page_end_32b",
    "wrap_read_page_end_8b",
    "wrap_read_page_end_256b",
    "late_w_data_single_beat",
    "late_w_data_second_beat",
    "write_deadline_w_offered_credits_trickled",
    "cpl_timeout_readback",
    *[f"timeout_ceiling_{case}" for case in ("disable", "ffff0000", "ffffffff", "80000000", "disable_range_1",
                                             "disable_range_a")],
    *[f"posted_b_at_trigger_d{delay}" for delay in (20, 40, 60)],
    "crs_visible_vendor_id",
    "crs_hidden_vendor_id",
    "crs_visible_other_bytes",
]


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN[name], strict=False)) if name in KNOWN else name
    for name in TESTS])
def test_top_outbound(testcase):
    run_top("cocotb_top_outbound", testcase)
