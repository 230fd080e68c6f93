import pytest

from top_runner import run_top

KNOWN = {}

TESTS = [
    "posted_ring_lap_default",
    "posted_ring_random_s91",
    "posted_ring_random_s92",
    "posted_ring_random_s94",
    "payload_supported_reduced",
    "payload_supported_default",
]

# Run on the build of lrc_top with LRC_FORMAL_CONFIG
REDUCED = {name for name in TESTS if "_random_" in name or name.endswith("_reduced")}


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN[name], strict=False)) if name in KNOWN else name
    for name in TESTS])
def test_top_posted_ring(testcase):
    run_top("cocotb_top_posted_ring", testcase, config="formal" if testcase in REDUCED else "default")
