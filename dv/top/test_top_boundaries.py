import pytest

from top_runner import run_top

KNOWN = {}

TESTS = [
    "posted_stream_link_stalls_256b",
    "posted_stream_link_stalls_64b",
    "posted_stream_replay_link_stalls",
    "receive_line_rate_64b",
    "receive_queue_full_small_writes",
    "ordering_behind_late_b_sweep",
    "disable_request_cut_points",
    "bus_master_enable_boundary",
    "msi_window_boundary",
]


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN[name], strict=True)) if name in KNOWN else name
    for name in TESTS])
def test_top_boundaries(testcase):
    run_top("cocotb_top_boundaries", testcase)
