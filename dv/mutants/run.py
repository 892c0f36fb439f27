"""Runs the mutants of dv/mutants/table.csv, each on its own copy of rtl/, and writes results.csv."""

import argparse
import csv
import os
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent
TABLE = HERE / "table.csv"
SURVIVORS = HERE / "survivors.csv"
RESULTS = HERE / "results.csv"
RESULT_COLUMNS = ["id", "result", "reason", "test", "rtl", "seconds"]
DESIGN_LIST = ROOT / "rtl" / "ytd.f"
BENCH_LIST = ROOT / "dv" / "benches.txt"

# A failed assertion stops the simulator before cocotb writes a result
ASSERTION_MESSAGES = ("Assertion failed", "%Error: ", "$stop", "$fatal")


def bench_toplevels():
    toplevels = {}
    for line in BENCH_LIST.read_text().splitlines():
        if line.strip() and not line.lstrip().startswith("#"):
            name, toplevel, *_ = line.split()
            toplevels[name] = toplevel
    return toplevels


def survivor_resolutions():
    """Resolution of every survivor of an earlier run, by mutant id."""
    if not SURVIVORS.exists():
        return {}
    with SURVIVORS.open(newline="") as handle:
        return {row["id"]: row for row in csv.DictReader(handle)}


def rtl_version():
    """Commit of rtl/, marked when the working tree differs from it."""
    commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT, capture_output=True,
                            text=True).stdout.strip() or "unknown"
    changed = subprocess.run(["git", "status", "--porcelain", "--", "rtl"], cwd=ROOT, capture_output=True,
                             text=True).stdout.strip()
    return f"{commit}+changes" if changed else commit


# COPY AND MUTATE
def copy_design(folder):
    """Copy of rtl/ and a design list naming the copied files."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    lines = []
    for line in DESIGN_LIST.read_text().splitlines():
        path = line.split("//")[0].split("#")[0].strip()
        if path:
            lines.append(str((folder / path).resolve()))
    design = folder / "ytd.f"
    design.write_text("\n".join(lines) + "\n")
    return design


def apply(row, folder):
    """Replace the row's old line in the copy. Returns a note, or raises LookupError when the line is gone."""
    path = folder / row["file"]
    if not path.exists():
        raise LookupError("file gone")
    lines = path.read_text().split("\n")
    number = int(row["line"])
    note = ""
    if not (0 < number <= len(lines) and lines[number - 1] == row["old"]):
        # Edits above the line move it, so an exact match of the whole line elsewhere still counts
        matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        if len(matches) != 1:
            raise LookupError("line gone" if not matches else f"line found {len(matches)} times")
        note = f"line moved to {matches[0]}"
        number = matches[0]
    lines[number - 1] = row["new"]
    path.write_text("\n".join(lines))
    return note


# JUDGE ONE RUN
def first_assertion(log):
    """Checker file, line and message of the first failed assertion in a simulator log."""
    text = log.read_text(errors="replace") if log.exists() else ""
    for line in text.splitlines():
        if any(message in line for message in ASSERTION_MESSAGES):
            return line.split("%Error: ")[-1].strip()[:160]
    return ""


def judge(bench_folder, toplevel, test):
    executable = bench_folder / "sim_build" / toplevel
    if not executable.exists():
        executable = bench_folder / "sim_build" / "Vtop"
    if not executable.exists():
        return "invalid", "build error"

    part = bench_folder / f"results_{test}.xml"
    if part.exists():
        cases = list(ElementTree.parse(part).getroot().iter("testcase"))
        if cases:
            failures = [child for case in cases for child in case if child.tag in ("failure", "error")]
            if failures:
                assertion = first_assertion(bench_folder / f"sim_{test}.log")
                if assertion:
                    return "killed", f"assertion: {assertion}"
                message = (failures[0].get("message") or failures[0].text or "failed").strip().splitlines()
                return "killed", f"test failed: {message[0][:120] if message else 'failed'}"
            if any(child.tag == "skipped" for case in cases for child in case):
                return "invalid", "test skipped"
            return "survived", "test passed"

    assertion = first_assertion(bench_folder / f"sim_{test}.log")
    if assertion:
        return "killed", f"assertion: {assertion}"
    return "invalid", "no result from the simulator"


def run_command(command, log_path, timeout):
    """False when the wall-clock limit ends the run, which takes its whole process group down."""
    with log_path.open("w") as log:
        process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return False
    return True


def run_one(row, timeout, toplevels, version, build):
    start = time.monotonic()
    identifier = row["id"]
    folder = build / str(identifier)
    bench = row["test"].split(":")[0]
    tests = [entry.split(":")[1] for entry in row["test"].split()]
    design = copy_design(folder)

    note = ""
    if row.get("new") is not None:
        try:
            note = apply(row, folder)
        except LookupError as error:
            # A vanished line is a table matter, never a pass
            result = "line gone" if str(error) in ("line gone", "file gone") else "invalid"
            return dict(id=identifier, result=result, reason=str(error), test=row["test"], rtl=version,
                        seconds=0)

    command = [sys.executable, str(ROOT / "dv" / "run.py"), "--bench", bench, "--design", str(design), "--build",
               str(folder / "run")]
    for test in tests:
        command += ["--test", test]
    if run_command(command, folder / "run.log", timeout):
        verdicts = [judge(folder / "run" / bench, toplevels[bench], test) for test in tests]
        result, reason = verdicts[0]
        if len(tests) > 1:
            passed = all(verdict[0] == "survived" for verdict in verdicts)
            result = "passed" if passed else "failed"
            reason = "; ".join(f"{test} {verdict[1]}" for test, verdict in zip(tests, verdicts))
    else:
        result, reason = "invalid", f"wall-clock time-out after {timeout} s"

    # The build must have read the mutated copy and not the file in rtl/
    if not result.startswith("invalid") and row.get("new") is not None:
        sources = " ".join(path.read_text() for path in (folder / "run" / bench / "sim_build").glob("*__ver.d"))
        if str((folder / row["file"]).resolve()) not in sources:
            result, reason = "invalid", "the build did not read the mutated copy"

    # The simulator builds are large, so only the logs stay
    shutil.rmtree(folder / "run" / bench / "sim_build", ignore_errors=True)
    shutil.rmtree(folder / "rtl", ignore_errors=True)
    if note:
        reason = f"{reason} ({note})"
    return dict(id=identifier, result=result, reason=reason, test=row["test"], rtl=version,
                seconds=round(time.monotonic() - start))


def select_rows(args):
    with TABLE.open(newline="") as handle:
        rows = list(csv.DictReader(handle))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.units:
        units = set(args.units.split(","))
        rows = [row for row in rows if row["unit"] in units]

    # Survivors run against the test that kills them, and proved or waived ones are only listed
    skipped = []
    if args.resolved:
        resolutions = survivor_resolutions()
        selected = []
        for row in rows:
            resolution = resolutions.get(row["id"])
            if resolution is None:
                selected.append(row)
            elif resolution["resolution"] == "killed-by":
                selected.append(dict(row, test=resolution["check"]))
            else:
                skipped.append(f"{row['id']}: {resolution['resolution']} ({resolution['check']})")
        rows = selected
    if args.test:
        rows = [dict(row, test=args.test) for row in rows]
    return rows, skipped


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids, all when none given")
    parser.add_argument("--jobs", type=int, default=2, help="mutants run at once, at most 4")
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock limit of one run in seconds")
    parser.add_argument("--baseline", action="store_true",
                        help="run every test of the table on the unmutated design instead")
    parser.add_argument("--units", help="comma-separated units whose mutants run")
    parser.add_argument("--test", help="bench:test to run instead of the table's test")
    parser.add_argument("--resolved", action="store_true",
                        help="run each survivor against its killing test from survivors.csv")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants", help="folder of the runs")
    parser.add_argument("--results", type=Path, default=RESULTS, help="results file")
    args = parser.parse_args()

    rows, skipped = select_rows(args)
    for line in skipped:
        print(f"not run, {line}")
    if not rows:
        print("no mutant selected")
        return 1

    if args.baseline:
        # One build per bench runs every test that the table names on it
        tests = sorted({test for row in rows for test in row["test"].split()})
        benches = sorted({test.split(":")[0] for test in tests})
        rows = [{"id": f"baseline-{bench}", "test": " ".join(test for test in tests if test.startswith(bench + ":")),
                 "new": None} for bench in benches]

    toplevels = bench_toplevels()
    version = rtl_version()
    jobs = max(1, min(args.jobs, 4))
    build = args.build.resolve()
    with ThreadPoolExecutor(jobs) as pool:
        futures = [pool.submit(run_one, row, args.timeout, toplevels, version, build) for row in rows]
        outcomes = []
        for future in futures:
            outcome = future.result()
            outcomes.append(outcome)
            print(f"{outcome['id']}: {outcome['result']} ({outcome['reason']}) [{outcome['test']}, "
                  f"{outcome['seconds']} s]", flush=True)

    if args.baseline:
        failing = [outcome for outcome in outcomes if outcome["result"] not in ("passed", "survived")]
        for outcome in failing:
            print(f"{outcome['id']} does not pass on the unmutated design")
        return 1 if failing else 0

    # Later runs replace the rows of the same mutants and keep the others
    previous = {}
    if args.results.exists():
        with args.results.open(newline="") as handle:
            previous = {row["id"]: row for row in csv.DictReader(handle)}
    for outcome in outcomes:
        previous[str(outcome["id"])] = outcome
    args.results.parent.mkdir(parents=True, exist_ok=True)
    with args.results.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=RESULT_COLUMNS)
        writer.writeheader()
        for identifier in sorted(previous, key=int):
            writer.writerow(previous[identifier])

    killed = [outcome["id"] for outcome in outcomes if outcome["result"] == "killed"]
    survivors = [outcome["id"] for outcome in outcomes if outcome["result"] == "survived"]
    gone = [outcome["id"] for outcome in outcomes if outcome["result"] == "line gone"]
    invalid = [outcome["id"] for outcome in outcomes if outcome["result"] == "invalid"]
    print(f"{len(outcomes)} run, {len(killed)} killed, {len(survivors)} survived, {len(gone)} line gone, "
          f"{len(invalid)} invalid")
    if gone:
        print(f"line gone in the RTL: {' '.join(gone)}; such a row leaves the table")
    if len(killed) != len(outcomes):
        print("not killed: " + " ".join(o["id"] for o in outcomes if o["result"] != "killed"))
    return 1 if len(killed) != len(outcomes) else 0

if __name__ == "__main__":
    sys.exit(main())
