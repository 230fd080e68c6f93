"""Elaboration of lrc_top against the configuration rules of lrc_pkg."""

import shutil
import subprocess
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[2]
SOURCES = ["-F", "rtl/lrc.f", "-F", "rtl/sim/sim.f", "scripts/lrc_lint_formal.sv"]
TOP = "lrc_lint_formal"

NUM_TAGS = "lrc_top: 48 tags, not a power of two"
READ_TAGS = "lrc_top: 30 read tags, a 4 KB read takes 32"
CPL_RING = "lrc_top: 4096-byte completion ring with 2 non-posted tags, too small for a 4 KB read"
CPL_QUEUE = "lrc_top: 64 completion queue entries, tags draw 126"
CPL_RING_NP = "lrc_top: 8192-byte completion ring with 49 non-posted tags, too small for a 4 KB read"

# Non-posted tags reserve a DW each past the reservation limit, and 48 leave the spare ring line free
NP_TAGS = {"NUM_TAGS": 128, "CPL_HDR_DEPTH": 256}

# sizes of LRC_FORMAL_CONFIG before the rules, which break all three
OLD_SIZES = {"NUM_TAGS": 8, "CPL_RING_BYTES": 1024, "CPL_HDR_DEPTH": 8}
OLD_MESSAGES = ["lrc_top: 6 read tags, a 4 KB read takes 32",
                "lrc_top: 1024-byte completion ring with 2 non-posted tags, too small for a 4 KB read",
                "lrc_top: 8 completion queue entries, tags draw 14"]
ALL_MESSAGES = [NUM_TAGS, READ_TAGS, CPL_RING, CPL_QUEUE, CPL_RING_NP] + OLD_MESSAGES


def tool(name):
    path = shutil.which(name)
    assert path, f"{name} is not on PATH"
    return path


def slang(parameters):
    command = [tool("slang"), "-q", *SOURCES, "--top", TOP]
    for name, value in parameters.items():
        command += ["-G", f"{name}={value}"]
    return subprocess.run(command, cwd=REPO, capture_output=True, text=True, timeout=300)


def check(result, expected):
    output = result.stdout + result.stderr
    errors = []
    if expected and result.returncode == 0:
        errors.append("elaboration passed")
    if not expected and result.returncode != 0:
        errors.append(f"elaboration failed with code {result.returncode}")
    errors += [f"missing: {message}" for message in expected if message not in output]
    errors += [f"unexpected: {message}" for message in ALL_MESSAGES
               if message in output and message not in expected]
    assert not errors, "\n".join(errors) + "\n" + output[-3000:]


@pytest.mark.parametrize("parameters,expected", [
    pytest.param({}, [], id="formal_config"),
    pytest.param({"NUM_TAGS": 48}, [NUM_TAGS], id="num_tags"),
    pytest.param({"NUM_TAGS": 32}, [READ_TAGS], id="read_tags"),
    pytest.param({"CPL_RING_BYTES": 4096}, [CPL_RING], id="cpl_ring"),
    pytest.param({"CPL_HDR_DEPTH": 64}, [CPL_QUEUE], id="cpl_queue"),
    pytest.param({**NP_TAGS, "NP_WRITE_TAGS": 48}, [], id="np_tags_within_margin"),
    pytest.param({**NP_TAGS, "NP_WRITE_TAGS": 49}, [CPL_RING_NP], id="np_tags_past_margin"),
    pytest.param(OLD_SIZES, OLD_MESSAGES, id="old_formal_sizes"),
])
def test_config_rules_slang(parameters, expected):
    check(slang(parameters), expected)


def test_config_rules_verilator():
    """Verilator stops on the old sizes with every rule's message."""
    command = [tool("verilator"), "--lint-only", *SOURCES, "--top-module", TOP]
    command += [f"-G{name}={value}" for name, value in OLD_SIZES.items()]
    result = subprocess.run(command, cwd=REPO, capture_output=True, text=True, timeout=600)
    check(result, OLD_MESSAGES)
