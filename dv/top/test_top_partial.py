import pytest

from top_runner import run_top

KNOWN = {}

TESTS = [
    "partial_read_at_deadline",
    "partial_read_deadline_sweep",
    "partial_read_deadline_sweep_rready",
    "partial_read_freed_before_deadline",
]


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN[name], strict=False)) if name in KNOWN else name
    for name in TESTS])
def test_top_partial(testcase):
    run_top("cocotb_top_partial", testcase)
