import os
import re
import subprocess
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
BUILD = REPO / "build" / "formal"

PKG = ["rtl/lrc_pkg.sv"]
FIFO = ["rtl/common/lrc_reset_seen.sv", "rtl/common/lrc_fifo.sv"]
RING = PKG + ["rtl/common/lrc_secded_pkg.sv", "rtl/common/lrc_secded_enc.sv", "rtl/common/lrc_secded_dec.sv",
              "rtl/common/lrc_secded_line.sv", "rtl/common/lrc_reset_seen.sv", "rtl/common/lrc_ram.sv",
              "rtl/common/lrc_regfile.sv", "rtl/common/lrc_ring_pairs.sv", "rtl/common/lrc_ring.sv"]
TAGS = PKG + FIFO + ["rtl/common/lrc_regfile.sv", "rtl/outbound/lrc_outbound_pkg.sv",
                     "rtl/outbound/lrc_tag_table_free.sv", "rtl/outbound/lrc_tag_table_lookup.sv",
                     "rtl/outbound/lrc_tag_table_release.sv", "rtl/outbound/lrc_tag_table_records.sv",
                     "rtl/outbound/lrc_tag_table_decide.sv", "rtl/outbound/lrc_tag_table_finish.sv",
                     "rtl/outbound/lrc_tag_table_query.sv", "rtl/outbound/lrc_tag_table.sv"]
ORDER = PKG + ["rtl/common/lrc_reset_seen.sv", "rtl/receive/lrc_receive_pkg.sv", "rtl/receive/lrc_order.sv"]
REPLAY = PKG + ["rtl/common/lrc_secded_pkg.sv", "rtl/common/lrc_secded_enc.sv", "rtl/common/lrc_secded_dec.sv",
                "rtl/common/lrc_secded_line.sv", "rtl/common/lrc_reset_seen.sv", "rtl/common/lrc_ram.sv",
                "rtl/dl_tx/lrc_dl_tx_replay.sv"]

# name, harness with its parameters, sources, cycles
HARNESSES = [
    pytest.param("fifo_depth4", "lrc_fifo_formal#(.DEPTH(4))", FIFO + ["dv/formal/lrc_fifo_formal.sv"],
                 200000, id="fifo_depth4"),
    pytest.param("fifo_depth5", "lrc_fifo_formal#(.DEPTH(5))", FIFO + ["dv/formal/lrc_fifo_formal.sv"],
                 200000, id="fifo_depth5"),
    pytest.param("ring", "lrc_ring_formal", RING + ["dv/formal/lrc_ring_formal.sv"], 100000, id="ring"),
    pytest.param("ring_pairs", "lrc_ring_formal#(.PAIRS(1))", RING + ["dv/formal/lrc_ring_formal.sv"], 100000,
                 id="ring_pairs"),
    pytest.param("order", "lrc_order_formal", ORDER + ["dv/formal/lrc_order_formal.sv"], 200000,
                 id="order"),
    pytest.param("tag_table", "lrc_tag_table_formal#(.SEND_AT_TIMEOUT(0))",
                 TAGS + ["dv/formal/lrc_tag_table_formal.sv"], 100000, id="tag_table"),
    pytest.param("tag_table_send_at_timeout", "lrc_tag_table_formal#(.SEND_AT_TIMEOUT(1))",
                 TAGS + ["dv/formal/lrc_tag_table_formal.sv"], 100000, id="tag_table_send_at_timeout"),
    pytest.param("dl_tx_replay", "lrc_dl_tx_replay_formal", REPLAY + ["dv/formal/lrc_dl_tx_replay_formal.sv"],
                 200000, id="dl_tx_replay"),
    pytest.param("dl_tx_seq", "lrc_dl_tx_seq_formal",
                 REPLAY + ["rtl/sim/fakeram7_2048x39.sv", "dv/formal/lrc_dl_tx_seq_formal.sv"], 200000,
                 id="dl_tx_seq"),
]


def build(name, harness, sources):
    work = BUILD / f"sim_{name}"
    work.mkdir(parents=True, exist_ok=True)
    command = [
        "verilator", "--binary", "--assert", "--timing",
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-assign", "unique", "--x-initial", "unique",
        "-O2", "-j", "1",
        f"-DFORMAL_HARNESS={harness}",
        "--top-module", "formal_sim",
        "--Mdir", str(work / "obj"),
        *[str(REPO / source) for source in sources],
        str(HERE / "formal_sim.sv"),
    ]
    result = subprocess.run(command, cwd=work, capture_output=True, text=True)
    (work / "build.log").write_text(result.stdout + result.stderr)
    assert result.returncode == 0, f"Verilator build of {name} failed, see {work / 'build.log'}"
    return work / "obj" / "Vformal_sim"


@pytest.mark.parametrize("name,harness,sources,cycles", HARNESSES)
def test_harness(name, harness, sources, cycles):
    binary = build(name, harness, sources)
    seed = int(os.environ.get("LRC_SEED", 1))
    result = subprocess.run(
        [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+cycles={cycles}"],
        cwd=binary.parent.parent, capture_output=True, text=True, timeout=600)
    output = result.stdout + result.stderr
    (binary.parent.parent / "run.log").write_text(output)
    assert result.returncode == 0 and "Assertion failed" not in output, output[-3000:]
    assert f"formal_sim done {cycles} cycles" in output, output[-3000:]

    # the main property has to have been exercised, not only vacuously held
    checks = re.search(r"formal_sim checks (\d+)", output)
    assert checks and int(checks.group(1)) > 0, output[-3000:]
