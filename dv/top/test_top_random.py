import pytest

from top_runner import INITIAL_STATE_SEEDS, run_top

SEEDS = (11, 23, 37, 41)
KINDS = ("random_traffic", "random_errors", "random_request_errors", "random_reset")
KNOWN = {}


# The traffic seed is part of the test name. The simulator keeps the
# top-level seed for its random initial state, like the other top-level tests.
@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN[name], strict=False)) if name in KNOWN else name
    for name in (f"{kind}_s{seed}" for kind in KINDS for seed in SEEDS)])
def test_top_random(testcase):
    run_top("cocotb_top_random", testcase)


# A few tests of every group beside the random ones, each on the other seeds
# of the random initial state.
INITIAL_STATE_TESTS = [("cocotb_top_random", f"random_traffic_s{seed}") for seed in SEEDS] + [
    ("cocotb_top_basic", "bring_up"),
    ("cocotb_top_basic", "window_miss"),
    ("cocotb_top_mmio", "mmio_write_then_read_same_address"),
    ("cocotb_top_dma", "dma_write_then_read_same_address"),
    ("cocotb_top_errors", "containment_err_fatal"),
    ("cocotb_top_link", "release_first_cycle"),
]


@pytest.mark.parametrize("module, testcase, seed", [
    pytest.param(module, name, seed, id=f"{name}-init{seed}")
    for seed in INITIAL_STATE_SEEDS for module, name in INITIAL_STATE_TESTS])
def test_top_initial_state(module, testcase, seed):
    run_top(module, testcase, seed=seed)
