"""Build and run one cocotb testbench on Verilator."""

import fcntl
import hashlib
import json
import os
from contextlib import contextmanager
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
BUILD = REPO / "build"
COVERAGE_DIR = BUILD / "coverage"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


def coverage_enabled():
    return os.environ.get("LRC_COVERAGE", "0") != "0"


def read_filelist(path):
    """Expand a -F/-f file list into (sources, include_dirs)."""
    path = Path(path)
    sources, includes = [], []
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-F") or line.startswith("-f"):
            sub = (path.parent / line[2:].strip()).resolve()
            more_src, more_inc = read_filelist(sub)
            sources += more_src
            includes += more_inc
        elif line.startswith("+incdir+"):
            includes.append(str((path.parent / line[len("+incdir+"):]).resolve()))
        else:
            sources.append(str((path.parent / line).resolve()))
    return sources, includes


def usable_cores():
    """Cores this process may run on, which taskset and CI runners can limit below os.cpu_count()."""
    return len(os.sched_getaffinity(0))


def build_jobs(default=4):
    """C++ compile jobs of one Verilator build."""
    return max(1, int(os.environ.get("LRC_BUILD_JOBS", min(default, usable_cores()))))


class Model:
    """One Verilator model: toplevel, sources and every option that changes the binary."""

    def __init__(self, toplevel, build_name, filelists=(), sources=(), parameters=None,
                 defines=None, extra_build_args=(), waves=False, jobs=4):
        all_sources, includes = [], []
        for filelist in filelists:
            more_src, more_inc = read_filelist(REPO / filelist)
            all_sources += more_src
            includes += more_inc
        all_sources += [str(REPO / s) for s in sources]
        self.toplevel = toplevel
        self.sources = list(dict.fromkeys(all_sources))
        self.includes = includes
        self.inputs = self.sources + [str(REPO / f) for f in filelists]
        for folder in includes:
            self.inputs += [str(p) for p in sorted(Path(folder).glob("*")) if p.is_file()]
        self.parameters = dict(parameters or {})
        self.defines = dict(defines or {})
        self.waves = bool(waves or os.environ.get("LRC_WAVES"))
        self.build_args = [
            "--assert",
            "-Wno-fatal",
            "-Werror-USERERROR",
            "-Werror-USERFATAL",
            "-Wno-lint",
            "-Wno-style",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-O2",
            *extra_build_args,
        ]
        if self.waves:
            self.build_args += ["--trace-fst", "--trace-structs"]
        if coverage_enabled():
            self.build_args += COVERAGE_ARGS
        self.build_dir = BUILD / build_name
        self.jobs = jobs
        self.key = hashlib.sha256(json.dumps(
            [toplevel, self.sources, self.includes, sorted(self.parameters.items()),
             sorted(self.defines.items()), self.build_args], default=str).encode()).hexdigest()

    def contents(self):
        """Digest of the build settings and of every input file as it is now."""
        digest = hashlib.sha256(self.key.encode())
        for source in self.inputs:
            digest.update(Path(source).read_bytes())
        return digest.hexdigest()

    # The stamp holds the digest taken before the build started, so an input
    # edited while the model compiles makes the next run build again.
    def fresh(self):
        binary = self.build_dir / self.toplevel
        stamp = self.build_dir / "model.key"
        return binary.exists() and stamp.exists() and stamp.read_text().strip() == self.contents()

    def compile(self):
        from cocotb_tools import runner as cocotb_runner

        stamp = self.build_dir / "model.key"
        stamp.unlink(missing_ok=True)
        contents = self.contents()
        failed = BUILD / f"{self.build_dir.name}.build_failed"
        failed.unlink(missing_ok=True)
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = build_jobs(self.jobs)
        try:
            cocotb_runner.get_runner("verilator").build(
                sources=self.sources,
                includes=self.includes,
                hdl_toplevel=self.toplevel,
                build_dir=self.build_dir,
                parameters=self.parameters,
                defines=self.defines,
                build_args=self.build_args,
                always=False,
                waves=self.waves,
            )
        except BaseException:
            # The mutant runs read this to tell a build error from a failing test
            failed.write_text(f"{self.toplevel}\n")
            raise
        stamp.write_text(f"{contents}\n")

    @contextmanager
    def ready(self):
        """Compile the model unless an identical one is built, and hold it while in use.

        Parallel workers share the build folder. It is compiled under an
        exclusive lock, and tests run under a shared one, so no rebuild starts
        while another worker still runs the binary.
        """
        BUILD.mkdir(exist_ok=True)
        with open(BUILD / f"{self.build_dir.name}.lock", "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_SH)
            if not self.fresh():
                fcntl.flock(lock, fcntl.LOCK_EX)
                # Another worker may have built it while this one waited
                if not self.fresh():
                    self.compile()
                fcntl.flock(lock, fcntl.LOCK_SH)
            yield self.build_dir


def run(toplevel, test_module, build_name, filelists=(), sources=(),
        parameters=None, seed=1, defines=None, testcase=None,
        extra_build_args=(), plusargs=(), waves=False, test_dir=None, build_jobs=4):
    """Run the cocotb module on toplevel, compiled once per configuration.

    Runs that share a build folder need their own test_dir. Raises
    AssertionError when any cocotb test fails.
    """
    from cocotb_tools.runner import get_results, get_runner

    model = Model(toplevel, build_name, filelists=filelists, sources=sources,
                  parameters=parameters, defines=defines, extra_build_args=extra_build_args,
                  waves=waves, jobs=build_jobs)
    build_dir = model.build_dir

    # A mutant run skips the models that do not contain the mutated file
    mutated = os.environ.get("LRC_MUTATED_FILE")
    if mutated and str(REPO / mutated) not in model.sources:
        import pytest

        pytest.skip(f"{mutated} is not in this model")

    seed = int(os.environ.get("LRC_SEED", seed))
    run_plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs]

    # Every run writes its own data file, named after its folder and case
    data_file = None
    if coverage_enabled():
        run_name = Path(test_dir or build_dir).name
        if testcase and not run_name.endswith(testcase):
            run_name += f"_{testcase}"
        COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
        data_file = COVERAGE_DIR / f"{run_name}.dat"
        data_file.unlink(missing_ok=True)
        data_file.with_suffix(".failed").unlink(missing_ok=True)
        run_plusargs.append(f"+verilator+coverage+file+{data_file}")
    total = failed = None
    with model.ready():
        try:
            results = get_runner("verilator").test(
                hdl_toplevel=toplevel,
                hdl_toplevel_lang="verilog",
                test_module=test_module,
                build_dir=build_dir,
                test_dir=test_dir or build_dir,
                testcase=testcase,
                seed=seed,
                plusargs=run_plusargs,
                extra_env={"PYTHONPATH": os.pathsep.join([str(REPO / "dv"), os.environ.get("PYTHONPATH", "")])},
            )
            total, failed = get_results(results)
        finally:
            # Only passing runs count, so a failing run keeps its data aside
            if data_file and data_file.exists() and (not total or failed):
                data_file.replace(data_file.with_suffix(".failed"))
    assert total > 0, f"{test_module}: no cocotb test ran"
    assert failed == 0, f"{test_module}: {failed} of {total} cocotb tests failed"
