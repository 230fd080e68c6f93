import pytest

from top_runner import run_top

TESTS = [
    "reduced_cpl_queue_six_reads",
    "reduced_cpl_queue_every_read_tag",
    "reduced_read_thirteen_beats",
    "reduced_read_4kb",
    "reduced_read_thirteen_beats_slow_device",
    "reduced_4kb_reads_every_id",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_top_reduced(testcase):
    run_top("cocotb_top_reduced", testcase, config="formal")
