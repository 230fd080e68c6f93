import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from common.runner import BUILD, run  # noqa: E402

FILES = ["lrc_pkg.sv", "common/lrc_reset_seen.sv", "common/lrc_fifo.sv", "common/lrc_regfile.sv",
         "sim/fakeregfile_32x46.sv", "sim/fakeregfile_64x64.sv", "sim/fakeregfile_128x64.sv"] + [
    f"outbound/{name}" for name in (Path(__file__).resolve().parents[3] / "rtl/outbound/outbound.f")
    .read_text().split()]


@pytest.mark.parametrize("module", [
    "cocotb_outbound", "cocotb_outbound_errors", "cocotb_outbound_replay", "cocotb_outbound_order",
    "cocotb_outbound_answer", "cocotb_outbound_read_write", "cocotb_outbound_tags", "cocotb_outbound_narrow",
    "cocotb_outbound_storm", "cocotb_outbound_load", "cocotb_outbound_expiry",
    "cocotb_outbound_bypass", "cocotb_outbound_write", "cocotb_outbound_wrap", "cocotb_outbound_crs",
    "cocotb_outbound_ceiling", "cocotb_outbound_partial",
    pytest.param("cocotb_outbound_known", marks=pytest.mark.xfail(
        reason="a released copy of a piece for a freed and reused tag of the same shape is taken as its data",
        strict=False)),
])
def test_outbound(module):
    run("tb_outbound", f"unit.outbound.{module}", "outbound",
        sources=[f"rtl/{name}" for name in FILES] + ["dv/unit/outbound/tb_outbound.sv"],
        test_dir=BUILD / f"outbound_{module.removeprefix('cocotb_')}")


@pytest.mark.parametrize("testcase", [
    "test_older_ready_while_pick_waits", "test_older_behind_short_read", "test_pick_rule_storm",
    "test_pick_rule_mixed",
])
def test_outbound_pick(testcase):
    run("tb_outbound", "unit.outbound.cocotb_outbound_pick", "outbound",
        sources=[f"rtl/{name}" for name in FILES] + ["dv/unit/outbound/tb_outbound.sv"], testcase=testcase,
        test_dir=BUILD / f"outbound_pick_{testcase.removeprefix('test_')}")


@pytest.mark.parametrize("testcase", [
    "test_alternate_bytes_full_beats", "test_alternate_bytes_narrow_beats", "test_alternate_bytes_behind_owed_beats",
    "test_full_narrow_beats_behind_owed_beats", "test_random_strobes_slow_posted_queue",
    "test_alternate_bytes_trickled_credits_expire",
])
def test_outbound_sparse(testcase):
    run("tb_outbound", "unit.outbound.cocotb_outbound_sparse", "outbound",
        sources=[f"rtl/{name}" for name in FILES] + ["dv/unit/outbound/tb_outbound.sv"], testcase=testcase,
        test_dir=BUILD / f"outbound_sparse_{testcase.removeprefix('test_')}")


@pytest.mark.parametrize("testcase", [
    "test_fixed_storm_narrow", "test_fixed_storm_wide", "test_fixed_storm_one_id",
    "test_fixed_storm_spare_tags", "test_incr_storm_same_pieces", "test_incr_storm_crossing",
])
def test_outbound_fixed_storm(testcase):
    run("tb_outbound", "unit.outbound.cocotb_outbound_fixed_storm", "outbound",
        sources=[f"rtl/{name}" for name in FILES] + ["dv/unit/outbound/tb_outbound.sv"], testcase=testcase,
        test_dir=BUILD / f"outbound_fixed_storm_{testcase.removeprefix('test_')}")


def test_outbound_reduced():
    run("tb_outbound", "unit.outbound.cocotb_outbound_reduced", "outbound_reduced",
        sources=[f"rtl/{name}" for name in FILES] + ["dv/unit/outbound/tb_outbound.sv"],
        parameters={"REDUCED": 1}, test_dir=BUILD / "outbound_reduced_run")


@pytest.mark.parametrize("testcase, reduced", [
    ("test_ring_behind_own_record", False),
    ("test_ring_behind_own_record_reduced", True),
    ("test_records_behind_late_tag", False),
])
def test_outbound_reserve(testcase, reduced):
    run("tb_outbound", "unit.outbound.cocotb_outbound_reserve", "outbound_reduced" if reduced else "outbound",
        sources=[f"rtl/{name}" for name in FILES] + ["dv/unit/outbound/tb_outbound.sv"],
        parameters={"REDUCED": 1} if reduced else None, testcase=testcase,
        test_dir=BUILD / f"outbound_reserve_{testcase.removeprefix('test_')}")


def test_outbound_illegal():
    run("tb_outbound", "unit.outbound.cocotb_outbound_illegal", "outbound",
        sources=[f"rtl/{name}" for name in FILES] + ["dv/unit/outbound/tb_outbound.sv"],
        test_dir=BUILD / "outbound_illegal")


# The reduced ring leaves no room for a 4 KB read behind dead reads that hold
# all but 24 read tags, so a read cannot be partly issued there.
def test_outbound_reduced_partial():
    run("tb_outbound", "unit.outbound.cocotb_outbound_partial", "outbound_reduced",
        sources=[f"rtl/{name}" for name in FILES] + ["dv/unit/outbound/tb_outbound.sv"],
        parameters={"REDUCED": 1}, testcase="test_read_longer_than_the_tags",
        test_dir=BUILD / "outbound_reduced_partial")
