"""Unit tests of lrc_tx_tl and lrc_axi_in."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from common.runner import run  # noqa: E402

FILELIST = "dv/unit/transmit/transmit_tb.f"
QUEUE_FILELIST = "dv/unit/transmit/tx_queue_tb.f"


def test_transmit():
    run("lrc_transmit_tb", "unit.transmit.cocotb_transmit", "transmit", filelists=[FILELIST])


# flops, one row of 32-deep register files, the 128-deep register files of the piece queue
@pytest.mark.parametrize("width,depth", [(16, 4), (140, 32), (76, 128)])
def test_tx_queue(width, depth):
    run("lrc_tx_queue_tb", "unit.transmit.cocotb_tx_queue", f"tx_queue_{width}x{depth}",
        filelists=[QUEUE_FILELIST], parameters={"WIDTH": width, "DEPTH": depth})
