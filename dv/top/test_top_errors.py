import pytest

from top_runner import run_top

KNOWN = {}

TESTS = [
    "reset_mid_traffic",
    "containment_err_fatal",
    "dr1_posted_ring_full_with_bad_tlps",
    "dr3_np_credits_withheld_past_timeout",
    "dr5_hot_reset_with_requests_outstanding",
    "dr7_timeout_storm_answer_bound",
    "dr8_small_reads_completions_two_per_beat",
    "dr13_config_write_with_tags_exhausted",
    "dr6_three_headers_in_one_beat",
    "dr2_ecc_double_bit_each_ram",
    "dr15_posted_credit_withheld",
    "dr15_aw_deadline_w_refused",
    "dr15_aw_deadline_head_moving",
    "dr16_late_completion_after_timeout",
    "dr19_completion_behind_cpu_write_with_ido",
    "completer_abort_read_header_logged",
]


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN[name], strict=False)) if name in KNOWN else name
    for name in TESTS])
def test_top_errors(testcase):
    run_top("cocotb_top_errors", testcase)
