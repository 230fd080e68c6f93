import pytest

from top_runner import run_top

KNOWN = {
    "sparse_write_credits_stop": "KI-126: B past timeout + 64 after a stall between the MWrs of a beat",
    "sparse_write_credits_stop_late": "KI-126: B past timeout + 64 after a stall between the MWrs of a beat",
}

TESTS = [
    "sparse_write_64_beats_smallest_timeout",
    "sparse_write_256_beats_smallest_timeout",
    "sparse_write_64_beats_timeout_4096",
    "sparse_write_credits_stop",
    "sparse_write_credits_stop_late",
    "dense_write_credits_stop",
]

REDUCED_TESTS = [f"reduced_random_strobe_writes_s{seed}" for seed in (121, 122, 123)]


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN[name], strict=False)) if name in KNOWN else name
    for name in TESTS])
def test_top_sparse(testcase):
    run_top("cocotb_top_sparse", testcase)


@pytest.mark.parametrize("testcase", REDUCED_TESTS)
def test_top_sparse_reduced(testcase):
    run_top("cocotb_top_sparse", testcase, config="formal")
