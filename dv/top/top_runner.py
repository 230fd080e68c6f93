import fcntl
import os
import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from common.runner import BUILD, REPO, coverage_matches, read_filelist, run  # noqa: E402

FILELISTS = ["rtl/lrc.f", "rtl/sim/sim.f"]
SOURCES = ["dv/top/lrc_tb_top.sv", "dv/top/lrc_cover.sv"]
BUILD_NAME = os.environ.get("LRC_TOP_BUILD", "top")


def build_is_fresh():
    binary = BUILD / BUILD_NAME / "lrc_tb_top"
    if not binary.exists() or not coverage_matches(BUILD / BUILD_NAME):
        return False
    sources = [REPO / source for source in SOURCES]
    for filelist in FILELISTS:
        sources += [Path(p) for p in read_filelist(REPO / filelist)[0]]
        sources.append(REPO / filelist)
    return all(Path(source).stat().st_mtime < binary.stat().st_mtime for source in sources)


# Seeds of Verilator's random initial state run beside the default seed 1
INITIAL_STATE_SEEDS = (11, 23)


def run_top(module, testcase, seed=1):
    """Run one cocotb test of the top level; the DUT is compiled once for all of them.

    A seed other than 1 gets its own run folder, so that the same test can run
    on several seeds of the random initial state at once.
    """
    BUILD.mkdir(exist_ok=True)
    run_dir = BUILD / (f"{BUILD_NAME}_{testcase}" if seed == 1 else f"{BUILD_NAME}_{testcase}_init{seed}")
    options = dict(toplevel="lrc_tb_top", filelists=FILELISTS, sources=SOURCES, build_name=BUILD_NAME,
                   seed=seed, test_dir=run_dir)
    run_dir.mkdir(exist_ok=True)

    # Parallel workers share one build folder: it is compiled under an
    # exclusive lock, and tests run under a shared one so that no rebuild
    # starts while another worker is still using the folder.
    with open(BUILD / f"{BUILD_NAME}.lock", "w") as lock:
        if not build_is_fresh():
            fcntl.flock(lock, fcntl.LOCK_EX)
            # Another worker may have built it while this one waited
            if not build_is_fresh():
                run(test_module="cocotb_top_basic", testcase="build_only",
                    **{**options, "test_dir": BUILD / f"{BUILD_NAME}_build"})
        fcntl.flock(lock, fcntl.LOCK_SH)
        run(test_module=module, testcase=testcase, **options)
