import pytest

from top_runner import run_top

KNOWN = {}

TESTS = [
    "rx_overflow_posted",
    "rx_overflow_np_reads",
    "serr_enable_poisoned_write",
    "serr_enable_correctable_unreported",
    "reduced_initfc_fits_buffers",
    "reduced_device_reads",
    "reduced_device_writes",
    "reduced_cpu_reads",
    "link_down_mid_tlp",
    "link_down_cut_first_beat",
    "link_down_cut_middle_beat",
    "link_down_cut_before_last_beat",
]

# Run on the build of lrc_top with LRC_FORMAL_CONFIG
REDUCED = {name for name in TESTS if name.startswith("reduced_")}


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN[name], strict=False)) if name in KNOWN else name
    for name in TESTS])
def test_top_receive(testcase):
    run_top("cocotb_top_receive", testcase, config="formal" if testcase in REDUCED else "default")
