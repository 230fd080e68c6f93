import pytest

from top_runner import run_top

KNOWN = {}

TESTS = [
    "throughput_transmit",
    "throughput_transmit_64b",
    "throughput_transmit_128b",
    "throughput_receive",
    "throughput_dma_read",
    "error_recovery",
    "r_rate_after_unaligned_completion",
    "r_rate_after_aligned_completion",
    "r_rate_interleaved_completions",
    "r_back_to_back_releases_aligned",
    "r_back_to_back_releases_unaligned",
]


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN[name], strict=False)) if name in KNOWN else name
    for name in TESTS])
def test_top_perf(testcase):
    run_top("cocotb_top_perf", testcase)
