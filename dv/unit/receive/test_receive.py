"""pytest entry for the receive unit testbenches."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])

from common.runner import BUILD, run  # noqa: E402

PACKAGES = ["rtl/lrc_pkg.sv", "rtl/receive/lrc_receive_pkg.sv"]
RECEIVE = [line.strip() for line in (HERE.parents[2] / "rtl/receive/receive.f").read_text().split()]


def test_order():
    run(toplevel="lrc_order_tb",
        test_module="cocotb_order",
        build_name="lrc_order",
        sources=PACKAGES + ["rtl/common/lrc_reset_seen.sv", "rtl/receive/lrc_order.sv", "dv/unit/receive/lrc_order_tb.sv"])


COMMON = ["rtl/common/lrc_reset_seen.sv", "rtl/common/lrc_secded_pkg.sv", "rtl/common/lrc_secded_enc.sv",
          "rtl/common/lrc_secded_dec.sv", "rtl/common/lrc_secded_line.sv", "rtl/common/lrc_ram.sv",
          "rtl/common/lrc_fifo.sv", "rtl/common/lrc_crc32_lane.sv", "rtl/common/lrc_regfile.sv",
          "rtl/common/lrc_ring_pairs.sv", "rtl/common/lrc_ring.sv"]


RX_TL_SOURCES = PACKAGES[:1] + COMMON + ["rtl/receive/" + name for name in RECEIVE] + ["dv/unit/receive/lrc_receive_tb.sv"]


def test_rx_tl():
    run(toplevel="lrc_receive_tb",
        test_module="cocotb_rx_tl",
        build_name="lrc_rx_tl",
        filelists=["rtl/sim/sim.f"],
        sources=RX_TL_SOURCES)


# the credit and buffer tests, with the queues and rings of LRC_FORMAL_CONFIG
REDUCED_TESTS = ["test_advertised_credits", "test_reads_within_credits", "test_writes_within_credits",
                 "test_posted_overflow_continues", "test_np_overflow_continues"]


@pytest.mark.parametrize("testcase", REDUCED_TESTS)
def test_rx_tl_reduced(testcase):
    run_dir = BUILD / f"lrc_rx_tl_reduced_{testcase}"
    run_dir.mkdir(parents=True, exist_ok=True)
    run(toplevel="lrc_receive_tb",
        test_module="cocotb_rx_tl",
        build_name="lrc_rx_tl_reduced",
        filelists=["rtl/sim/sim.f"],
        sources=RX_TL_SOURCES,
        parameters={"REDUCED": 1},
        testcase=testcase,
        test_dir=run_dir)


QUEUE_SOURCES = ["rtl/lrc_pkg.sv"] + COMMON + ["rtl/receive/lrc_rx_queue.sv", "dv/unit/receive/lrc_rx_queue_tb.sv"]


# the completion queue, the posted queue in register file macros, a small flop queue with a mark and a late field
@pytest.mark.parametrize("name,parameters", [
    ("cpl", {"WIDTH": 228, "DEPTH": 512, "MARK_BIT": 0, "LATE_LSB": 215, "LATE_BITS": 13}),
    ("posted", {"WIDTH": 216, "DEPTH": 128}),
    ("small", {"WIDTH": 52, "DEPTH": 8, "MARK_BIT": 3, "LATE_LSB": 40, "LATE_BITS": 12}),
])
def test_rx_queue(name, parameters):
    run(toplevel="lrc_rx_queue_tb",
        test_module="cocotb_rx_queue",
        build_name=f"lrc_rx_queue_{name}",
        filelists=["rtl/sim/sim.f"],
        sources=QUEUE_SOURCES,
        parameters=parameters)
