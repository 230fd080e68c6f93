import pytest

from top_runner import run_top

TESTS = [
    "fixed_reads_dead_device",
    "one_beat_piece_reads_dead_device",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_top_fixed(testcase):
    run_top("cocotb_top_fixed", testcase)
