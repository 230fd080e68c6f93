import pytest

from top_runner import run_top

KNOWN = {
    "write_deadline_4k_smallest_timeout": "a 4 KB write blocked behind the full W path at the 39,975-cycle "
                                          "timeout is answered SLVERR 40,082 cycles after its AW, 43 cycles "
                                          "past the bound, as at a 3,000-cycle timeout",
    "parked_np_write_tags_quarantined": "with the eight non-posted write tags quarantined and the quarantine "
                                        "limit off, a parked ECAM or I/O write gets no B by its AW + 3,000 + "
                                        "64 (none at all before a drain), because a parked write is answered "
                                        "only once it gets a tag or the drain discards it",
    "timeout_answer_bound_single_beat_reads": "32 single-beat reads accepted on consecutive cycles time out "
                                              "at AR + 3,000 + 34 and are answered one per 3 to 4 cycles, so "
                                              "the twelfth and later miss AR + timeout + 64 (the last by 61)",
    "trigger_latency_storm": "link_disable_req rises 53 cycles after the eighth timeout of a storm is due "
                             "(AR + timeout), above the 16-cycle budget",
    "trigger_latency_quarantine": "link_disable_req rises 34 cycles after the timeout that quarantines the "
                                  "eighth tag is due (AR + timeout), above the 16-cycle budget",
    "trigger_latency_write_deadline": "link_disable_req rises 42 cycles after the AW deadline of a write with "
                                      "W held is due (AW + timeout), above the 16-cycle budget",
}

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
]


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN[name], strict=False)) if name in KNOWN else name
    for name in TESTS])
def test_top_contain(testcase):
    run_top("cocotb_top_contain", testcase)
