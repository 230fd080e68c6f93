import pytest

from top_runner import run_top

TESTS = [
    "sparse_write_64_beats_smallest_timeout",
    "sparse_write_256_beats_smallest_timeout",
    "sparse_write_64_beats_timeout_4096",
]

REDUCED_TESTS = [f"reduced_random_strobe_writes_s{seed}" for seed in (121, 122, 123)]


@pytest.mark.parametrize("testcase", TESTS)
def test_top_sparse(testcase):
    run_top("cocotb_top_sparse", testcase)


@pytest.mark.parametrize("testcase", REDUCED_TESTS)
def test_top_sparse_reduced(testcase):
    run_top("cocotb_top_sparse", testcase, config="formal")
