import pytest

from top_runner import run_top

KNOWN = {
    "r_rate_after_unaligned_completion":
        "KI-54: R runs at half rate for data whose completion ring lines are not aligned to the AXI beat",
}

TESTS = [
    "throughput_transmit",
    "throughput_receive",
    "throughput_dma_read",
    "error_recovery",
    "r_rate_after_unaligned_completion",
    "r_rate_after_aligned_completion",
]


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN[name], strict=False)) if name in KNOWN else name
    for name in TESTS])
def test_top_perf(testcase):
    run_top("cocotb_top_perf", testcase)
