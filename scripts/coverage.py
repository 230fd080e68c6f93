#!/usr/bin/env python3
import argparse
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
DATA = REPO / "build" / "coverage"
OUT = REPO / "build" / "coverage_report"
EXCLUSIONS = REPO / "dv" / "coverage" / "exclusions.tsv"
COVER_POINTS = REPO / "dv" / "coverage" / "cover_points.tsv"
TEST_PLAN = REPO / "doc" / "verification.rst"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
POINT_KINDS = ("line", "branch", "both")
POINT_SOURCES = ("property", "record")


class CheckError(Exception):
    """The check cannot run."""


# DATA FILES
def parse_dat(path, only_user=False):
    """Yield one dict per coverage point of a Verilator .dat file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            if raw.startswith("#") or not raw.strip():
                continue
            if only_user and "\x01t\x02user" not in raw:
                continue
            match = re.match(r"C '(.*)' (\d+)\s*$", raw)
            if not match:
                raise CheckError(f"{path}:{number}: unparsed coverage record")
            point = {"count": int(match.group(2))}
            for field in match.group(1).split("\x01"):
                if field:
                    name, _, value = field.partition("\x02")
                    point[name] = value
            if "f" not in point or "l" not in point or "t" not in point:
                raise CheckError(f"{path}:{number}: coverage record without file, line or type")
            yield point


def span_lines(point):
    """Source lines of a point: its S ranges, or its own line."""
    spans = point.get("S")
    if not spans:
        return [int(point["l"])]
    lines = []
    for part in spans.split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def relative(path):
    try:
        return Path(path).resolve().relative_to(REPO).as_posix()
    except ValueError:
        return None


def merge(files):
    merged = OUT / "merged.dat"
    tool = shutil.which("verilator_coverage")
    if tool is None:
        raise CheckError("verilator_coverage is not on PATH")
    OUT.mkdir(parents=True, exist_ok=True)
    for command in ([tool, "--write", str(merged)] + [str(f) for f in files],
                    [tool, "--write-info", str(OUT / "merged.info"), str(merged)],
                    [tool, "--annotate", str(OUT / "annotated"), "--annotate-min", "1", str(merged)]):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            raise CheckError(f"{' '.join(command[:2])} failed: {result.stderr.strip()[-2000:]}")
    return merged


# RTL FILES
def rtl_sources():
    """Design files of rtl/lrc.f, without the RAM simulation models."""
    sys.path.insert(0, str(REPO / "dv"))
    from common.runner import read_filelist
    sources, _ = read_filelist(REPO / "rtl" / "lrc.f")
    files = [relative(source) for source in sources]
    return [f for f in files if f and f.startswith("rtl/") and not f.startswith("rtl/sim/")]


# EXCLUSIONS
def read_exclusions():
    """Rows of file, first line text, line count, point kind and reason."""
    if not EXCLUSIONS.exists():
        raise CheckError(f"{EXCLUSIONS.relative_to(REPO)} is missing")
    rows = []
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        where = f"{EXCLUSIONS.relative_to(REPO)}:{number}"
        fields = raw.split("\t")
        if len(fields) != 5:
            raise CheckError(f"{where}: expected 5 tab-separated fields, found {len(fields)}")
        file, text, count, kind, reason = (field.strip() for field in fields)
        if not (REPO / file).is_file():
            raise CheckError(f"{where}: no file {file}")
        if not count.isdigit() or int(count) < 1:
            raise CheckError(f"{where}: line count {count!r} is not a positive number")
        if kind not in POINT_KINDS:
            raise CheckError(f"{where}: kind {kind!r} is not one of {', '.join(POINT_KINDS)}")
        if len(reason.split()) < 3:
            raise CheckError(f"{where}: the reason must be a sentence")
        matches = [index for index, line in enumerate((REPO / file).read_text().splitlines(), 1)
                   if text and text in line]
        if len(matches) != 1:
            raise CheckError(f"{where}: {text!r} matches {len(matches)} lines of {file}, not exactly one")
        first = matches[0]
        rows.append({"where": where, "file": file, "lines": set(range(first, first + int(count))),
                     "kind": kind, "reason": reason, "used": False})
    return rows


def excluded(rows, file, line, kind):
    for row in rows:
        if row["file"] == file and line in row["lines"] and row["kind"] in (kind, "both"):
            row["used"] = True
            return True
    return False


# LINE AND BRANCH FIGURES
def figures(points, rows):
    """Per file: line counts by line number, branch counts by point."""
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    seen = set()
    for point in points:
        file = relative(point["f"])
        if not file or not file.startswith("rtl/") or file.startswith("rtl/sim/"):
            continue
        seen.add(file)
        if point["t"] == "line":
            for line in span_lines(point):
                if not excluded(rows, file, line, "line"):
                    lines[file][line] = max(lines[file][line], point["count"])
        # Case items are line points in Verilator, and count as branches here
        if point["t"] == "branch" or (point["t"] == "line" and point.get("o") == "case"):
            line = int(point["l"])
            if not excluded(rows, file, line, "branch"):
                branches[file][(line, point.get("n"), point.get("o"))] += point["count"]
    return lines, branches, seen


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# COVER POINTS
def read_cover_points():
    """Test and source of every cover point, in file order."""
    if not COVER_POINTS.exists():
        raise CheckError(f"{COVER_POINTS.relative_to(REPO)} is missing")
    wanted = {}
    for number, raw in enumerate(COVER_POINTS.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        where = f"{COVER_POINTS.relative_to(REPO)}:{number}"
        if (len(fields) != 3 or not re.fullmatch(r"cp_\w+", fields[0]) or not re.fullmatch(r"\w+", fields[1])
                or fields[2] not in POINT_SOURCES):
            raise CheckError(f"{where}: expected a cp_ name, a test name and one of {', '.join(POINT_SOURCES)}")
        if fields[0] in wanted:
            raise CheckError(f"{where}: {fields[0]} is listed twice")
        wanted[fields[0]] = (fields[1], fields[2])
    planned = set(re.findall(r"\bcp_\w+", TEST_PLAN.read_text())) if TEST_PLAN.exists() else set()
    if not planned:
        raise CheckError(f"no cover points found in {TEST_PLAN.relative_to(REPO)}")
    missing = sorted(planned - set(wanted))
    if missing:
        raise CheckError(f"cover points of the test plan not in {COVER_POINTS.name}: {', '.join(missing)}")
    return wanted


def own_run(path, test):
    """A run of the test itself, on any traffic seed (_s11) or initial state seed (_init11)."""
    return re.search(rf"(^|_){re.escape(test)}(_s\d+)?(_init\d+)?$", path.stem) is not None


def read_records(path, wanted):
    """Hits per cover point in the record that the testbench wrote beside a data file."""
    hits = defaultdict(int)
    record = path.with_suffix(".cover")
    if not record.exists():
        return hits
    for number, raw in enumerate(record.read_text().splitlines(), 1):
        fields = raw.split("\t")
        if len(fields) != 2 or not fields[1].isdigit():
            raise CheckError(f"{record}:{number}: expected a cover point and a cycle")
        name = fields[0]
        if name not in wanted:
            raise CheckError(f"{record}:{number}: {name} is not in {COVER_POINTS.name}")
        if wanted[name][1] != "record":
            raise CheckError(f"{record}:{number}: {name} is a cover property, not a record")
        hits[name] += 1
    return hits


def cover_hits(files, wanted):
    """Total hits per cover point, and hits in the runs of its own test.

    Records are read only beside counted data files, so that a failing run,
    whose data file was moved aside, never counts.
    """
    total = defaultdict(int)
    own = defaultdict(int)
    present = set()
    for path in files:
        hits = read_records(path, wanted)
        for point in parse_dat(path, only_user=True):
            name = point.get("o", "")
            if name in wanted and wanted[name][1] == "property":
                hits[name] += point["count"]
                present.add(name)
        for name, count in hits.items():
            total[name] += count
            if own_run(path, wanted[name][0]):
                own[name] += count
    return total, own, present


# REPORT
def report(files):
    merged = merge(files)
    rows = read_exclusions()
    wanted = read_cover_points()
    lines, branches, seen = figures(parse_dat(merged), rows)
    failures = []

    for row in rows:
        if not row["used"]:
            raise CheckError(f"{row['where']}: the exclusion matches no coverage point")

    print(f"Coverage of {len(files)} test runs, merged into {merged.relative_to(REPO)}")
    print(f"{'File':<42} {'Lines':>16} {'Branches':>16}")
    line_hit = line_total = branch_hit = branch_total = 0
    misses = []
    for file in rtl_sources():
        # Continuous assignments carry no coverage points, procedural blocks do
        if file not in lines and file not in branches:
            if file in seen:
                print(f"{file:<42} {'all excluded':>16}")
                continue
            if re.search(r"^\s*always", (REPO / file).read_text(), re.MULTILINE):
                raise CheckError(f"{file}: procedural code without coverage data")
            print(f"{file:<42} {'no points':>16}")
            continue
        hit = sum(1 for count in lines[file].values() if count)
        total = len(lines[file])
        bhit = sum(1 for count in branches[file].values() if count)
        btotal = len(branches[file])
        line_hit += hit
        line_total += total
        branch_hit += bhit
        branch_total += btotal
        misses.append((total - hit + btotal - bhit, file))
        print(f"{file:<42} {hit:>5}/{total:<5} {percent(hit, total):5.1f}% "
              f"{bhit:>5}/{btotal:<5} {percent(bhit, btotal):5.1f}%")

    line_figure = percent(line_hit, line_total)
    branch_figure = percent(branch_hit, branch_total)
    print(f"{'Total':<42} {line_hit:>5}/{line_total:<5} {line_figure:5.1f}% "
          f"{branch_hit:>5}/{branch_total:<5} {branch_figure:5.1f}%")
    print(f"Targets: lines {LINE_TARGET:.0f}%, branches {BRANCH_TARGET:.0f}%, "
          f"{sum(len(row['lines']) for row in rows)} source lines excluded in {len(rows)} rows")
    if line_figure < LINE_TARGET:
        failures.append(f"line coverage {line_figure:.1f}% is below {LINE_TARGET:.0f}%")
    if branch_figure < BRANCH_TARGET:
        failures.append(f"branch coverage {branch_figure:.1f}% is below {BRANCH_TARGET:.0f}%")
    if failures:
        worst = ", ".join(f"{file} ({count})" for count, file in sorted(misses, reverse=True)[:8] if count)
        print(f"Most missed lines and branches: {worst}")

    total, own, present = cover_hits(files, wanted)
    set_aside = sorted(DATA.glob("*.failed"))
    print()
    print(f"Cover points of {len(files)} counted runs; {len(set_aside)} failed runs and their records set aside")
    print(f"{'Cover point':<28} {'Test':<40} {'Source':<9} {'Hits':>8} {'In test':>8}")
    for name, (test, source) in wanted.items():
        state = ""
        if source == "property" and name not in present:
            state = "missing from the data"
        elif total[name] == 0:
            state = "unhit"
        elif own[name] == 0:
            state = "not hit by its test"
        print(f"{name:<28} {test:<40} {source:<9} {total[name]:>8} {own[name]:>8}  {state}".rstrip())
        if state:
            failures.append(f"{name} {state}")

    print()
    for failure in failures:
        print(f"FAIL {failure}")
    print("coverage: " + ("targets met" if not failures else f"{len(failures)} targets missed"))
    return 1 if failures else 0


# Exit status 1 is a missed target and 2 a check that could not run
def main():
    parser = argparse.ArgumentParser(description="Merge test coverage and check it against the targets.")
    parser.add_argument("files", nargs="*", type=Path, help="data files (default: build/coverage/*.dat)")
    args = parser.parse_args()
    try:
        files = args.files or sorted(DATA.glob("*.dat"))
        if not files:
            raise CheckError(f"no coverage data in {DATA.relative_to(REPO)}; run make test first")
        return report(files)
    except CheckError as error:
        print(f"coverage: cannot check: {error}", file=sys.stderr)
    except Exception as error:  # noqa: BLE001
        print(f"coverage: crashed: {error!r}", file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main())
