"""Merges the Verilator coverage of every bench and checks it against the targets."""

import argparse
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run  # noqa: E402

DESIGN_LIST = ROOT / "rtl" / "ytd.f"
EXCLUSIONS = ROOT / "dv" / "cover" / "exclusions.txt"
PLAN = ROOT / "doc" / "test_plan.rst"

# Coverage target of the requirements, for lines and for branches
TARGET = 90.0

# Units named by the longest matching file prefix, the rest by folder
UNITS = ("cell_buffer", "dispatcher", "egress_engine", "frame_sequencer", "ingress_port", "queue_manager", "regs",
         "result_writer", "scheduler", "tile_tracker")

POINT = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")


class CoverageError(Exception):
    pass


def read_list(path):
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].split("#")[0].strip()
        if line:
            files.append(line)
    return files


def relative(path):
    """A source path as the repository names it, whatever folder the build ran in."""
    parts = Path(path).parts
    for anchor in ("rtl", "dv"):
        if anchor in parts:
            index = len(parts) - 1 - parts[::-1].index(anchor)
            return "/".join(parts[index:])
    return path


def unit_of(path):
    stem = Path(path).stem.removeprefix("ytd_")
    matches = [unit for unit in UNITS if stem == unit or stem.startswith(unit + "_")]
    if matches:
        return max(matches, key=len)
    return Path(path).parent.name


# DATA FILES
def data_files(build):
    """Every test's data file, one per test of each bench, each with a results file."""
    files = []
    for name, _toplevel, module, python_dir, _extra in run.benches():
        folder = build / name
        for test in run.test_names(python_dir, module) or ["all"]:
            data = folder / "coverage" / f"{test}.dat"
            part = folder / f"results_{test}.xml"
            if not data.exists():
                raise CoverageError(f"{name}/{test}: no coverage data in {folder}")
            if not part.exists() or ElementTree.parse(part).getroot().find(".//testcase") is None:
                raise CoverageError(f"{name}/{test}: no test result in {folder}")
            files.append(data)
    return files


def merge(files, merged):
    merged.parent.mkdir(parents=True, exist_ok=True)
    command = ["verilator_coverage", "--write", str(merged)] + [str(path) for path in files]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        raise CoverageError(f"merge failed: {result.stdout}{result.stderr}")


def annotate(merged, folder):
    command = ["verilator_coverage", "--annotate", str(folder), "--annotate-min", "1", str(merged)]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise CoverageError(f"annotation failed: {result.stdout}{result.stderr}")


def read_points(path):
    if not path.exists():
        raise CoverageError(f"no coverage file {path}")
    points = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = POINT.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: cannot parse '{line[:80]}'")
        fields = {}
        for field in match["key"].split("\x01")[1:]:
            name, separator, value = field.partition("\x02")
            if not separator:
                raise CoverageError(f"{path}:{number}: cannot parse field '{field[:40]}'")
            fields[name] = value
        for name in ("t", "f", "l"):
            if name not in fields:
                raise CoverageError(f"{path}:{number}: no field '{name}'")
        fields["count"] = int(match["count"])
        points.append(fields)
    if not points:
        raise CoverageError(f"{path}: no coverage points")
    return points


# EXCLUSIONS
def read_exclusions(path, design):
    """Each exclusion names a file and the text of exactly one of its lines, whose points all leave the figures."""
    if not path.exists():
        raise CoverageError(f"no exclusion list {path}")
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            raise CoverageError(f"{path}:{number}: expected 'file | source text | reason'")
        source, text, _reason = fields
        if source not in design:
            raise CoverageError(f"{path}:{number}: {source} is not in the design list")
        found = [index for index, content in enumerate((ROOT / source).read_text().splitlines(), 1)
                 if text in content]
        if len(found) != 1:
            raise CoverageError(f"{path}:{number}: '{text}' found on {len(found)} lines of {source}")
        exclusions.append((source, found[0]))
    return exclusions


def lines_of(point):
    """First line of a point and the lines of its block."""
    lines = {int(point["l"])}
    for span in point.get("S", "").split(","):
        if span:
            first, _, last = span.partition("-")
            lines.update(range(int(first), int(last or first) + 1))
    return lines


# FIGURES
def design_figures(points, design, exclusions):
    """Hit and total of lines and branches of the shipped RTL, by unit and for the design.

    Points are summed over instances and benches. A line counts as hit when
    every block that holds it ran, and a branch when it was taken once. The
    branches are both arms of each if and each ?:, and each case item, which
    Verilator gives as a line point.
    """
    merged = {}
    for point in points:
        kind = point["t"]
        source = relative(point["f"])
        if kind not in ("line", "branch") or source not in design:
            continue
        key = (source, kind, point["l"], point.get("n"), point.get("o"))
        count, lines = merged.get(key, (0, lines_of(point)))
        merged[key] = (count + point["count"], lines)

    excluded = set(exclusions)
    lines = {}
    branches = {}
    for (source, kind, *place), (count, span) in merged.items():
        if (source, int(place[0])) in excluded:
            continue
        if kind == "line":
            for line in span:
                if (source, line) not in excluded:
                    lines[(source, line)] = lines.get((source, line), True) and count > 0
        if kind == "branch" or place[-1] == "case":
            branches[(source, *place)] = count > 0

    table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for kind, results in (("line", lines), ("branch", branches)):
        for (source, *_), hit in results.items():
            for group in (unit_of(source), "design"):
                table[group][kind][0] += hit
                table[group][kind][1] += 1
    return table


def percent(hit, total):
    return 100.0 * hit / total


# COVER POINTS
def planned_covergroups(plan):
    if not plan.exists():
        raise CoverageError(f"no test plan {plan}")
    text = plan.read_text()
    heading = re.search(r"\nCover points\n-+\n", text)
    if not heading:
        raise CoverageError(f"{plan}: no Cover points section")
    section = re.split(r"\n[^\n]+\n-{3,}\n", text[heading.end():], maxsplit=1)[0]
    names = set(re.findall(r"``(cg_\w+)``", section))
    if not names:
        raise CoverageError(f"{plan}: no covergroup in the Cover points section")
    return names


def cover_bins(points):
    bins = {}
    for point in points:
        if point["t"] != "covergroup":
            continue
        group = point.get("page", "").removeprefix("v_covergroup/")
        name = point.get("h", point.get("bin", ""))
        bins[(group, name)] = bins.get((group, name), 0) + point["count"]
    return bins


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True, help="Verilator test folder with one folder per bench")
    parser.add_argument("--merged", type=Path, required=True, help="merged data file to write")
    parser.add_argument("--report", type=Path, help="figures written as text")
    parser.add_argument("--annotate", type=Path, help="folder for the annotated sources")
    args = parser.parse_args()

    design = set(read_list(DESIGN_LIST))
    try:
        merge(data_files(args.build), args.merged)
        if args.annotate:
            annotate(args.merged, args.annotate)
        points = read_points(args.merged)
        exclusions = read_exclusions(EXCLUSIONS, design)
        planned = planned_covergroups(PLAN)
    except CoverageError as error:
        print(f"coverage: {error}")
        return 1

    table = design_figures(points, design, exclusions)
    if not table:
        print("coverage: no line or branch point of the design in the data")
        return 1
    failures = []
    report = [f"{'unit':<16} {'lines':>17} {'branches':>17}"]
    for group in sorted(table, key=lambda name: (name == "design", name)):
        cells = []
        for kind in ("line", "branch"):
            hit, total = table[group][kind]
            if not total:
                cells.append(f"{'none':>17}")
                continue
            value = percent(hit, total)
            cells.append(f"{hit:>5}/{total:<5} {value:5.1f}%")
            if value < TARGET:
                failures.append(f"{group}: {kind} coverage {value:.1f}% under {TARGET:.0f}%")
        report.append(f"{group:<16} {cells[0]:>17} {cells[1]:>17}")
    report.append(f"{len(exclusions)} exclusions in {EXCLUSIONS.relative_to(ROOT)}")

    bins = cover_bins(points)
    groups = {group for group, _ in bins}
    for group in sorted(planned - groups):
        failures.append(f"{group}: in the test plan but not in the data")
    missed = sorted(f"{group} {name}" for (group, name), count in bins.items() if count == 0)
    failures += [f"{name}: cover point not hit" for name in missed]
    report.append(f"cover points: {len(bins) - len(missed)} of {len(bins)} hit in {len(groups)} covergroups")

    text = "\n".join(report)
    print(text)
    if args.report:
        args.report.write_text(text + "\n")
    for failure in failures:
        print(failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
