import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])

from common.runner import BUILD, run  # noqa: E402

SOURCES = [
    "rtl/lrc_pkg.sv",
    "rtl/common/lrc_reset_seen.sv",
    "rtl/ctrl/lrc_ctrl_pkg.sv",
    "rtl/ctrl/lrc_cfg.sv",
    "rtl/ctrl/lrc_regs.sv",
    "rtl/ctrl/lrc_err.sv",
    "dv/unit/ctrl/lrc_ctrl_tb.sv",
]


@pytest.mark.parametrize("module", ["cocotb_ctrl", "cocotb_ctrl_err"])
def test_ctrl(module):
    run(toplevel="lrc_ctrl_tb",
        test_module=module,
        build_name="lrc_ctrl",
        sources=SOURCES,
        test_dir=BUILD / f"lrc_ctrl_{module}")
