"""Collects the cocotb results of every bench on each simulator and fails on any gap."""

import argparse
import sys
from pathlib import Path

from results import ResultsError, outcomes


def benches():
    names = []
    for line in Path(__file__).with_name("benches.txt").read_text().splitlines():
        if line.strip() and not line.lstrip().startswith("#"):
            names.append(line.split()[0])
    return names


def known_failures():
    """Reason of every (bench, test) of known_failures.txt."""
    known = {}
    for line in Path(__file__).with_name("known_failures.txt").read_text().splitlines():
        if line.strip() and not line.lstrip().startswith("#"):
            bench, test, reason = line.split(maxsplit=2)
            known[(bench, test)] = reason
    return known


def main(build: Path, sim_benches) -> int:
    passed = failed = 0
    problems = []
    notes = []
    known = known_failures()
    unknown = sorted(set(sim_benches) - set(benches()))
    if unknown:
        print(f"not in benches.txt: {' '.join(unknown)}")
        return 1
    # Every bench runs on Verilator, and the listed ones on the simulator too
    for simulator, names in (("verilator", benches()), ("sim", sim_benches)):
        for bench in names:
            folder = build / simulator / bench
            try:
                rows = outcomes(folder / "results.xml")
            except ResultsError as error:
                problems.append(f"{simulator}/{bench}: {error}")
                continue
            known_here = 0
            excused = True
            for name, outcome in rows:
                if outcome == "pass":
                    passed += 1
                    if (bench, name) in known:
                        notes.append(f"{simulator}/{bench}/{name}: passes, take it off known_failures.txt")
                    continue
                failed += 1
                if (bench, name) in known and outcome == "FAIL":
                    notes.append(f"{simulator}/{bench}/{name}: FAIL, known issue ({known[(bench, name)]})")
                    known_here += 1
                    continue
                excused = False
                if outcome == "skipped":
                    problems.append(f"{simulator}/{bench}/{name}: skipped, counted as a failure")
                else:
                    problems.append(f"{simulator}/{bench}/{name}: FAIL")

            # The Verilator runner exits 1 on any failed test, so a run that failed only by its
            # known failures is excused there. The simulator exits 0 on a failed Python test.
            exit_file = folder / "exit.code"
            code = exit_file.read_text().strip() if exit_file.exists() else "missing"
            excused = excused and known_here and code == "1" and simulator == "verilator"
            if code != "0" and not excused:
                problems.append(f"{simulator}/{bench}: run exit code {code}")
    for line in notes + problems:
        print(line)
    print(f"{passed} passed, {failed} failed")
    if notes:
        print(f"{len([note for note in notes if 'known issue' in note])} of the failures are known issues")
    return 1 if problems else 0


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("build", type=Path)
    parser.add_argument("--sim", default="", help="benches run on the simulator, separated by spaces")
    args = parser.parse_args()
    sys.exit(main(args.build, args.sim.split()))
