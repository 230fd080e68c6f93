import pytest

from top_runner import run_top

TESTS = [
    "refused_fixed_read_256",
    "refused_bursts_and_limits",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_top_refused(testcase):
    run_top("cocotb_top_refused", testcase)
