"""Reads the cocotb results of one run and fails on a failed test or a missing or unreadable file."""

import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


class ResultsError(Exception):
    pass


def outcomes(path: Path):
    """Name and outcome (pass, FAIL or skipped) of every test case in a results file."""
    if not path.is_file():
        raise ResultsError(f"{path}: no results file")
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError as error:
        raise ResultsError(f"{path}: cannot be parsed ({error})") from error

    rows = []
    for case in root.iter("testcase"):
        outcome = "pass"
        if case.find("failure") is not None or case.find("error") is not None:
            outcome = "FAIL"
        elif case.find("skipped") is not None:
            outcome = "skipped"
        rows.append((case.get("name"), outcome))
    if not rows:
        raise ResultsError(f"{path}: no test ran")
    return rows


def check_folder(folder: Path) -> int:
    """Exit status of a simulator run folder: its exit.code, then every case of its results.xml."""
    status = 0
    exit_file = folder / "exit.code"
    if not exit_file.exists():
        print(f"{folder}: no exit code")
        status = 1
    elif exit_file.read_text().strip() != "0":
        print(f"{folder}: the simulator exited {exit_file.read_text().strip()}")
        status = 1

    try:
        rows = outcomes(folder / "results.xml")
    except ResultsError as error:
        print(error)
        return 1
    for name, outcome in rows:
        # A skipped test counts as a failure, because nothing was checked
        print(f"{name}: {outcome if outcome != 'skipped' else 'skipped, counted as a failure'}")
        if outcome != "pass":
            status = 1
    return status


if __name__ == "__main__":
    if len(sys.argv) != 2:
        print("usage: results.py RUN_FOLDER")
        sys.exit(2)
    sys.exit(check_folder(Path(sys.argv[1])))
