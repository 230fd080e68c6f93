import pytest

from top_runner import run_top

KNOWN = {}

TESTS = [
    "contain_split_read_err_fatal",
    "contain_split_read_ring_ecc",
    "contain_split_read_cpl_at_trigger",
    "write_deadline_4k_smallest_timeout",
    "parked_np_write_tags_quarantined",
    "timeout_answer_bound_single_beat_reads",
    "trigger_latency_err_fatal",
    "trigger_latency_uncorrectable",
    "trigger_latency_storm",
    "trigger_latency_quarantine",
    "trigger_latency_surprise_down",
    "trigger_latency_write_deadline",
    "trigger_latency_posted_progress",
    "trigger_latency_storm_queued",
    "trigger_latency_quarantine_queued",
    "trigger_latency_storm_queued_slow",
    "trigger_latency_quarantine_queued_slow",
    "write_deadline_aw_in_decode_s11",
    "write_deadline_aw_in_decode_s23",
    "write_deadline_aw_in_decode_s37",
    "write_deadline_w_held_by_host",
]


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN[name], strict=False)) if name in KNOWN else name
    for name in TESTS])
def test_top_contain(testcase):
    run_top("cocotb_top_contain", testcase)
