import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])

from common.runner import BUILD, run  # noqa: E402

SOURCES = [
    "rtl/lrc_pkg.sv",
    "rtl/common/lrc_reset_seen.sv",
    "rtl/common/lrc_crc32_lane.sv",
    "rtl/common/lrc_dllp_crc.sv",
    "rtl/dl_rx/lrc_dl_rx_pkg.sv",
    "rtl/dl_rx/lrc_dl_rx_frame.sv",
    "rtl/dl_rx/lrc_dl_rx_check.sv",
    "rtl/dl_rx/lrc_dl_rx_dllp.sv",
    "rtl/receive/lrc_receive_pkg.sv",
    "rtl/receive/lrc_rx_segments.sv",
    "rtl/receive/lrc_rx_lookup.sv",
    "rtl/dl_rx/lrc_dl_rx.sv",
    "dv/unit/dl_rx/lrc_dl_rx_tb.sv",
]


def test_dl_rx_tlp():
    run(toplevel="lrc_dl_rx_tb", test_module="cocotb_dl_rx", build_name="lrc_dl_rx",
        sources=SOURCES, test_dir=BUILD / "lrc_dl_rx_tlp")


def test_dl_rx_fc():
    run(toplevel="lrc_dl_rx_tb", test_module="cocotb_dl_rx_fc", build_name="lrc_dl_rx",
        sources=SOURCES, test_dir=BUILD / "lrc_dl_rx_fc")
