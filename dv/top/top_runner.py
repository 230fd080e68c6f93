import os
import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from common.runner import BUILD, run, usable_cores  # noqa: E402

FILELISTS = ["rtl/lrc.f", "rtl/sim/sim.f"]
SOURCES = ["dv/top/lrc_tb_top.sv", "dv/top/lrc_cover.sv"]
BUILD_NAME = os.environ.get("LRC_TOP_BUILD", "top")

# Seeds of Verilator's random initial state run beside the default seed 1
INITIAL_STATE_SEEDS = (11, 23)


# Build name suffix and lrc_tb_top parameters of each configuration
CONFIGS = {
    "default": ("", {}),
    "formal": ("_formal", {"FORMAL_CONFIG": 1}),
}


def run_top(module, testcase, seed=1, config="default"):
    """Run one cocotb test of the top level; the DUT is compiled once for all of them.

    A seed other than 1 gets its own run folder, so that the same test can run
    on several seeds of the random initial state at once. A configuration other
    than the default is a model of its own, built under its own name.
    """
    suffix, parameters = CONFIGS[config]
    build_name = BUILD_NAME + suffix
    BUILD.mkdir(exist_ok=True)
    run_dir = BUILD / (f"{build_name}_{testcase}" if seed == 1 else f"{build_name}_{testcase}_init{seed}")
    run_dir.mkdir(exist_ok=True)
    # Every other top-level test waits for this model, so its compile takes every core
    run(toplevel="lrc_tb_top", test_module=module, testcase=testcase, filelists=FILELISTS,
        sources=SOURCES, build_name=build_name, parameters=parameters, seed=seed, test_dir=run_dir,
        build_jobs=usable_cores())
