import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def main(folder: Path) -> int:
    exit_file = folder / "exit.code"
    results = folder / "results.xml"
    if not exit_file.exists() or exit_file.read_text().strip() != "0":
        print(f"{folder}: the simulator did not exit 0")
        return 1
    if not results.exists():
        print(f"{folder}: no results file")
        return 1
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    if not cases:
        print(f"{folder}: no test ran")
        return 1
    status = 0
    for case in cases:
        outcome = "pass"
        if case.find("failure") is not None or case.find("error") is not None:
            outcome = "FAIL"
        elif case.find("skipped") is not None:
            outcome = "skipped, counted as a failure"
        print(f"{case.get('name')}: {outcome}")
        if outcome != "pass":
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main(Path(sys.argv[1])))
