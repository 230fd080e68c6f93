import argparse
import json
import os
import re
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
BUILD = REPO / "build"
WORK = BUILD / "gate"
UNITS = ["lrc_axi_in", "lrc_dl_tx", "lrc_tx_tl", "lrc_rx_tl", "lrc_tag_tracker", "lrc_axi_out",
         "lrc_dl_rx", "lrc_order", "lrc_err", "lrc_regs", "lrc_cfg"]


def netlist(design):
    return BUILD / "syn" / design / "results" / "asap7" / design / "base" / "1_2_yosys.v"


def cell_models():
    folder = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    if len(models) < 6 or not all(model.exists() for model in models):
        sys.exit(f"gate: ASAP7 cell models not found in {folder}")
    return [str(model) for model in models]


def ports_of(path, module):
    """Widths of the ports of one netlist module, by direction."""
    text = Path(path).read_text()
    start = re.search(rf"^module {module}\(", text, re.M)
    if not start:
        sys.exit(f"gate: module {module} not found in {path}")
    body = text[start.start():text.index("endmodule", start.start())]
    ports = {"input": {}, "output": {}}
    for direction, high, low, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);", body, re.M):
        ports[direction][name] = int(high) - int(low) + 1 if high else 1
    if not ports["input"] or not ports["output"]:
        sys.exit(f"gate: no ports read from {module} in {path}")
    return ports


def top_wrapper():
    """The testbench wrapper of dv/top, with lrc_top left as a black box.

    Yosys writes it out as plain Verilog, so that Icarus needs none of the
    package types and the struct fields sit exactly where slang packs them.
    """
    text = (REPO / "rtl" / "top" / "lrc_top.sv").read_text()
    header = text[text.index("module lrc_top"):]
    header = header[:header.index("\n);") + 3]
    # A black box takes no type parameters, and the netlist has no parameters.
    # CFG stays, because the testbench passes it, and the netlist is of its default.
    header = re.sub(r"#\(.*?\)\s*\(", "#(\n    parameter lrc_config_t CFG = LRC_DEFAULT_CONFIG\n) (", header,
                    count=1, flags=re.S)
    WORK.mkdir(parents=True, exist_ok=True)
    ports = WORK / "lrc_top_ports.sv"
    ports.write_text(header + "\nendmodule\n")
    wrapper = WORK / "lrc_gate_top.v"
    script = (f"read_slang --top lrc_tb_top --blackboxed-module lrc_top {REPO / 'rtl' / 'lrc_pkg.sv'} "
              f"{ports} {REPO / 'dv' / 'top' / 'lrc_tb_top.sv'}; hierarchy -top lrc_tb_top; "
              f"write_verilog -noattr -selected {wrapper}")
    subprocess.run(["yosys", "-q", "-l", str(WORK / "wrapper.log"), "-p", script], check=True,
                   env={**os.environ, "TMPDIR": "/tmp"})
    # The netlist of lrc_top takes no parameter, so the override goes again
    text, count = re.subn(r"lrc_top #\(\s*\.CFG\([^)]*\)\s*\) u_top", "lrc_top u_top", wrapper.read_text())
    if count != 1:
        sys.exit("gate: the CFG override of u_top was not found in the wrapper")
    wrapper.write_text(text)
    return wrapper


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", help="one unit netlist alone instead of the full design")
    parser.add_argument("--testcase", help="one cocotb test instead of all of them")
    parser.add_argument("--rtl", action="store_true",
                        help="the same tests on the RTL in Verilator, to check the tests themselves")
    args = parser.parse_args()

    # The simulator's Python takes its search path from this one
    for folder in ("gate", "top", ""):
        sys.path.insert(0, str(REPO / "dv" / folder))

    if args.rtl:
        from common.runner import run
        run(toplevel="lrc_tb_top", test_module="cocotb_gate", build_name="gate_rtl",
            filelists=["rtl/lrc.f", "rtl/sim/sim.f"], sources=["dv/top/lrc_tb_top.sv"],
            testcase=args.testcase, test_dir=BUILD / "gate_rtl_run")
        print("gate: the tests passed on the RTL")
        return

    designs = [args.unit] if args.unit else ["lrc_top", *UNITS]
    missing = [str(netlist(design)) for design in designs if not netlist(design).exists()]
    if missing:
        sys.exit("gate: FAILED, netlists missing (make synth writes them):\n  " + "\n  ".join(missing))

    # LINK
    if args.unit:
        toplevel = args.unit
        sources = [str(netlist(args.unit))]
        ports = ports_of(netlist(args.unit), args.unit)
        module = "cocotb_gate_unit"
    else:
        toplevel = "lrc_tb_top"
        sources = [str(top_wrapper())] + [str(netlist(design)) for design in designs]
        ports = ports_of(netlist("lrc_top"), "lrc_top")
        module = "cocotb_gate"
    # Netlists first: the cell models set their own timescale, which would
    # otherwise carry over to the files after them.
    sources += sorted(str(model) for model in (REPO / "rtl" / "sim").glob("fake*.sv"))
    sources += cell_models()
    build_dir = WORK / toplevel
    build_dir.mkdir(parents=True, exist_ok=True)
    ports_file = build_dir / "ports.json"
    ports_file.write_text(json.dumps(ports, indent=1))

    # RUN
    from cocotb_tools.runner import get_results, get_runner
    runner = get_runner("icarus")
    start = time.monotonic()
    runner.build(sources=sources, hdl_toplevel=toplevel, build_dir=build_dir, timescale=("1ps", "1ps"),
                 build_args=["-Wno-timescale"], always=True)
    print(f"gate: {toplevel} compiled in {time.monotonic() - start:.0f} s", flush=True)
    start = time.monotonic()
    results = runner.test(hdl_toplevel=toplevel, test_module=module, build_dir=build_dir,
                          test_dir=build_dir, testcase=args.testcase,
                          extra_env={"LRC_GATE_PORTS": str(ports_file)})
    print(f"gate: {toplevel} simulated in {time.monotonic() - start:.0f} s", flush=True)
    total, failed = get_results(results)
    if total == 0 or failed:
        sys.exit(f"gate: FAILED, {failed} of {total} tests failed on {toplevel}")
    print(f"gate: {total} tests passed on the netlist of {toplevel}")


if __name__ == "__main__":
    main()
