"""Collects the cocotb results of every bench on each simulator and fails on any gap."""

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def benches():
    names = []
    for line in Path(__file__).with_name("benches.txt").read_text().splitlines():
        if line.strip() and not line.lstrip().startswith("#"):
            names.append(line.split()[0])
    return names


def main(build: Path, sim_benches) -> int:
    passed = failed = 0
    problems = []
    unknown = sorted(set(sim_benches) - set(benches()))
    if unknown:
        print(f"not in benches.txt: {' '.join(unknown)}")
        return 1
    # Every bench runs on Verilator, and the listed ones on the simulator too
    for simulator, names in (("verilator", benches()), ("sim", sim_benches)):
        for bench in names:
            folder = build / simulator / bench
            exit_file = folder / "exit.code"
            if exit_file.exists() and exit_file.read_text().strip() != "0":
                problems.append(f"{simulator}/{bench}: simulator exited {exit_file.read_text().strip()}")
            results = folder / "results.xml"
            if not results.exists():
                problems.append(f"{simulator}/{bench}: no results file")
                continue
            cases = ElementTree.parse(results).getroot().iter("testcase")
            count = 0
            for case in cases:
                count += 1
                name = f"{simulator}/{bench}/{case.get('name')}"
                if case.find("failure") is not None or case.find("error") is not None:
                    failed += 1
                    problems.append(f"{name}: FAIL")
                elif case.find("skipped") is not None:
                    failed += 1
                    problems.append(f"{name}: skipped, counted as a failure")
                else:
                    passed += 1
            if count == 0:
                problems.append(f"{simulator}/{bench}: no test ran")
    for problem in problems:
        print(problem)
    print(f"{passed} passed, {failed} failed")
    return 1 if problems else 0


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("build", type=Path)
    parser.add_argument("--sim", default="", help="benches run on the simulator, separated by spaces")
    args = parser.parse_args()
    sys.exit(main(args.build, args.sim.split()))
