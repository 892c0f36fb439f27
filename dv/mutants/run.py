"""Runs the mutants of dv/mutants/table.csv, each on its own copy of rtl/, and judges every row with its answer."""

import argparse
import csv
import os
import shutil
import itertools
import queue
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import Future, ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent
TABLE = HERE / "table.csv"
SURVIVORS = HERE / "survivors.csv"
RESULTS = ROOT / "build" / "mutants" / "results.csv"
RESULT_COLUMNS = ["id", "unit", "kind", "test", "result", "reason", "answer", "answer_result", "answer_reason",
                  "verdict", "rtl", "seconds"]
MAX_WAIVERS = 2
DESIGN_LIST = ROOT / "rtl" / "ytd.f"
BENCH_LIST = ROOT / "dv" / "benches.txt"

# A failed assertion stops the simulator before cocotb writes a result
ASSERTION_MESSAGES = ("Assertion failed", "%Error: ", "$stop", "$fatal")


def bench_builds():
    """Toplevel and extra sources of each bench, which together decide its build."""
    builds = {}
    for line in BENCH_LIST.read_text().splitlines():
        if line.strip() and not line.lstrip().startswith("#"):
            name, toplevel, _module, _python_dir, *extra = line.split()
            builds[name] = (toplevel, tuple(extra))
    return builds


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


# JOB QUEUE
class JobQueue:
    """Worker threads that take the most urgent queued job first (lowest priority number, then the oldest).

    A job can wait for other jobs and is queued only once they have ended, so that it never holds a
    worker while it waits."""

    def __init__(self, workers):
        self.jobs = queue.PriorityQueue()
        self.order = itertools.count()
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(workers)]
        for thread in self.threads:
            thread.start()

    def submit(self, priority, function, *args, future=None):
        future = future or Future()
        self.jobs.put((priority, next(self.order), future, function, args))
        return future

    def after(self, waits, priority, function, *args):
        future = Future()
        waits = list(waits)
        left = [len(waits)]
        lock = threading.Lock()

        def one_done(_):
            with lock:
                left[0] -= 1
                ready = left[0] == 0
            if ready:
                self.submit(priority, function, *args, future=future)

        if not waits:
            self.submit(priority, function, *args, future=future)
        for wait in waits:
            wait.add_done_callback(one_done)
        return future

    def work(self):
        while True:
            _, _, future, function, args = self.jobs.get()
            if function is None:
                return
            if not future.set_running_or_notify_cancel():
                continue
            try:
                future.set_result(function(*args))
            except BaseException as error:
                future.set_exception(error)

    def close(self):
        for _ in self.threads:
            self.jobs.put((float("inf"), next(self.order), None, None, None))
        for thread in self.threads:
            thread.join()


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


def locate(row, base):
    """Line number of the row's old line below base, or LookupError when it has no single place."""
    path = base / row["file"]
    if not path.exists():
        raise LookupError("file gone")
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1] == row["old"]:
        return number, lines
    # Edits above the line move it, so an exact match of the whole line elsewhere still counts
    matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
    if len(matches) != 1:
        raise LookupError("line gone" if not matches else f"line found {len(matches)} times")
    return matches[0], lines


def apply(row, folder):
    """Replace the row's old line in the copy. Returns a note, or raises LookupError when the line is gone."""
    number, lines = locate(row, folder)
    note = f"line moved to {number}" if number != int(row["line"]) else ""
    lines[number - 1] = row["new"]
    (folder / row["file"]).write_text("\n".join(lines))
    return note


# JUDGE ONE RUN
def first_assertion(log):
    """Checker file, line and message of the first failed assertion in a simulator log."""
    text = log.read_text(errors="replace") if log.exists() else ""
    for line in text.splitlines():
        if any(message in line for message in ASSERTION_MESSAGES):
            return line.split("%Error: ")[-1].strip()[:160]
    return ""


def judge(run_folder, bench, toplevel, test):
    """Result of one test in a run folder whose benches share their builds."""
    bench_folder = run_folder / bench
    if not any((run_folder / "sim_builds").glob(f"{toplevel}-*/{toplevel}")):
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


def warm_up(bench, timeout, build, build_jobs=2):
    """Builds one bench on the unmutated design so that the mutants' builds find its objects."""
    folder = build / "warm"
    folder.mkdir(parents=True, exist_ok=True)
    command = [sys.executable, str(ROOT / "dv" / "run.py"), "--bench", bench, "--build", str(folder), "--share",
               "--build-only", "--object-cache", str(build / "objects"), "--build-jobs", str(build_jobs)]
    start = time.monotonic()
    finished = run_command(command, folder / f"{bench}.log", timeout)
    code = (folder / bench / "exit.code").read_text().strip() if (folder / bench / "exit.code").exists() else ""
    return finished and code == "0", round(time.monotonic() - start)


def run_one(row, checks, timeout, builds, build):
    """Runs checks (bench:test) on one copy of the design, mutated unless the row has no new line."""
    start = time.monotonic()
    identifier = str(row["id"])
    folder = build / identifier
    design = copy_design(folder)

    note = ""
    if row.get("new") is not None:
        try:
            note = apply(row, folder)
        except LookupError as error:
            # A vanished line is a table matter, never a pass
            result = "line gone" if str(error) in ("line gone", "file gone") else "invalid"
            return dict(id=identifier, verdicts={check: (result, str(error)) for check in checks}, note="",
                        seconds=0)

    # Benches with the same toplevel and sources share one build
    groups = {}
    for check in checks:
        bench, test = check.split(":")
        groups.setdefault(builds[bench], {}).setdefault(bench, []).append(test)

    verdicts = {}
    for (toplevel, _extra), benches in groups.items():
        for bench, tests in benches.items():
            command = [sys.executable, str(ROOT / "dv" / "run.py"), "--bench", bench, "--design", str(design),
                       "--build", str(folder / "run"), "--share", "--object-cache", str(build / "objects")]
            for test in tests:
                command += ["--test", test]
            remaining = timeout - (time.monotonic() - start)
            if remaining > 0 and run_command(command, folder / f"run_{bench}.log", remaining):
                verdicts.update({f"{bench}:{test}": judge(folder / "run", bench, toplevel, test) for test in tests})
            else:
                verdicts.update({f"{bench}:{test}": ("invalid", f"wall-clock time-out after {timeout} s")
                                 for test in tests})

    # The builds must have read the mutated copy and not the file in rtl/
    if row.get("new") is not None:
        sources = " ".join(path.read_text() for path in (folder / "run" / "sim_builds").glob("*/*__ver.d"))
        if str((folder / row["file"]).resolve()) not in sources:
            for check, verdict in verdicts.items():
                if verdict[0] != "invalid":
                    verdicts[check] = ("invalid", "the build did not read the mutated copy")

    # The simulator builds are large, so only the logs stay
    shutil.rmtree(folder / "run" / "sim_builds", ignore_errors=True)
    shutil.rmtree(folder / "rtl", ignore_errors=True)
    return dict(id=identifier, verdicts=verdicts, note=note, seconds=round(time.monotonic() - start))


# JUDGE A ROW
def own_result(row, verdicts):
    """Result of a row against the tests of its own table entry: killed when any of them kills it."""
    results = [verdicts[check] for check in row["test"].split()]
    for wanted in ("killed", "line gone", "invalid"):
        for result in results:
            if result[0] == wanted:
                return result
    return results[0]


def verdict_of(row, own, resolution, answer):
    """Final verdict of a row and whether it is settled."""
    if own[0] in ("line gone", "invalid"):
        return own[0], False
    if resolution is None:
        return ("killed", True) if own[0] == "killed" else ("survived, no answer", False)
    kind = resolution["resolution"]
    if own[0] == "killed":
        # A proof of equivalence for a mutant that a test kills means the proof or the test is wrong
        if kind == "proved-equivalent" and answer and answer[0] == "equivalent":
            return "killed, yet proved equivalent", False
        return "killed", True
    if kind == "killed-by":
        return ("killed by its answer", True) if answer[0] == "killed" else ("answer did not kill", False)
    if kind == "proved-equivalent":
        return ("proved equivalent", True) if answer[0] == "equivalent" else ("proof failed", False)
    if kind == "waived":
        return "waived", True
    return f"unknown resolution {kind}", False


def read_table():
    with TABLE.open(newline="") as handle:
        return list(csv.DictReader(handle))


def select_rows(args):
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.units:
        units = set(args.units.split(","))
        rows = [row for row in rows if row["unit"] in units]
    return rows


def write_results(path, lines):
    """Later runs replace the rows of the same mutants and keep the others."""
    previous = {}
    if path.exists():
        with path.open(newline="") as handle:
            previous = {line["id"]: line for line in csv.DictReader(handle)}
    for line in lines:
        previous[str(line["id"])] = line
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=RESULT_COLUMNS, extrasaction="ignore")
        writer.writeheader()
        for identifier in sorted(previous, key=int):
            writer.writerow(previous[identifier])


def baseline(rows, resolutions, args, builds):
    """Every test of the table and of survivors.csv on the unmutated design, one build per toplevel."""
    checks = {check for row in rows for check in row["test"].split()}
    for row in rows:
        resolution = resolutions.get(row["id"])
        if resolution and resolution["resolution"] == "killed-by":
            checks.update(resolution["check"].split())
    if args.test:
        checks = set(args.test.split())
    groups = {}
    for check in sorted(checks):
        groups.setdefault(builds[check.split(":")[0]], []).append(check)
    runs = [({"id": f"baseline-{key[0]}", "new": None}, group) for key, group in groups.items()]
    with ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run_one, row, group, args.timeout, builds, args.build.resolve())
                   for row, group in runs]
        failing = []
        for future in futures:
            outcome = future.result()
            for check, (result, reason) in sorted(outcome["verdicts"].items()):
                print(f"{check}: {'passed' if result == 'survived' else result} ({reason}) [{outcome['seconds']} s]",
                      flush=True)
                if result != "survived":
                    failing.append(check)
    for check in failing:
        print(f"{check} does not pass on the unmutated design")
    return 1 if failing else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids, all when none given")
    parser.add_argument("--jobs", type=int, default=2, help="runs and proofs at once")
    parser.add_argument("--timeout", type=int, default=1200,
                        help="wall-clock limit of one mutant's runs in seconds")
    parser.add_argument("--proof-timeout", type=int, default=1800, help="wall-clock limit of one proof in seconds")
    parser.add_argument("--checker", help="equivalence command taking top, original list, mutated list, folder")
    parser.add_argument("--baseline", action="store_true",
                        help="run every test of the table and of survivors.csv on the unmutated design instead")
    parser.add_argument("--units", help="comma-separated units whose mutants run")
    parser.add_argument("--test", help="bench:test to run instead of the table's test, with no answers")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants", help="folder of the runs")
    parser.add_argument("--results", type=Path, default=RESULTS, help="results file")
    args = parser.parse_args()
    args.jobs = max(1, args.jobs)

    begin = time.monotonic()
    rows = select_rows(args)
    if not rows:
        print("no mutant selected")
        return 1
    builds = bench_builds()
    resolutions = {} if args.test else survivor_resolutions()
    if args.test:
        rows = [dict(row, test=args.test) for row in rows]
    if args.baseline:
        return baseline(rows, resolutions, args, builds)

    # A row without a single place for its line fails the run before anything is built
    misplaced = []
    for row in rows:
        try:
            locate(row, ROOT)
        except LookupError as error:
            misplaced.append(f"row {row['id']}: {error} in {row['file']} ({row['old'].strip()})")
    if misplaced:
        print("\n".join(misplaced))
        print("such a row leaves the table, and make mutants-draw retires it and tops the table up")
        return 1
    removed = [row["id"] for row in rows if resolutions.get(row["id"], {}).get("resolution") == "removed"]
    if removed:
        print(f"rows {' '.join(removed)} are marked removed in survivors.csv but are still in the table")
        return 1

    # prove.py imports this file
    import prove
    answered = [row for row in rows if row["id"] in resolutions]
    controls = [] if args.ids or args.units or args.test else list(prove.CONTROLS.items())
    if not args.checker and (controls or any(resolutions[row["id"]]["resolution"] == "proved-equivalent"
                                             for row in answered)):
        print("--checker is needed for the proofs of survivors.csv and their controls")
        return 1

    # Each row runs its own test and the test that answers it on one copy. Proofs and the top-level
    # builds go first, because they take longest.
    runs = []
    for row in rows:
        checks = row["test"].split()
        resolution = resolutions.get(row["id"])
        if resolution and resolution["resolution"] == "killed-by":
            checks += [check for check in resolution["check"].split() if check not in checks]
        runs.append((row, checks))
    proofs = [(row, resolutions[row["id"]]["check"]) for row in answered
              if resolutions[row["id"]]["resolution"] == "proved-equivalent"]
    runs.sort(key=lambda run: not any(builds[check.split(":")[0]][0] == "ytd_tb_top" for check in run[1]))
    version = rtl_version()
    proof_build = args.build.resolve() / "proofs"
    control_build = args.build.resolve() / "controls"
    table = {row["id"]: row for row in read_table()}
    missing = [identifier for identifier, _ in controls if identifier not in table]
    if missing:
        print(f"control rows {' '.join(missing)} have left the table, and prove.py needs other killed rows")
        return 1

    # One unmutated build per toplevel fills the object cache, and a row is queued once the builds of
    # its benches have ended. The queue runs the longest chain first: the top-level build and then its
    # rows. The proofs come next, because the longest take as long as that chain, then the other builds
    # and the unit rows.
    warm_benches = {}
    for _row, checks in runs:
        for check in checks:
            warm_benches.setdefault(builds[check.split(":")[0]], check.split(":")[0])
    objects = args.build.resolve() / "objects"
    shutil.rmtree(objects, ignore_errors=True)
    top_keys = [key for key in warm_benches if key[0] == "ytd_tb_top"]
    proof_checks = [("proof", row["id"], row, check, None) for row, check in proofs]
    proof_checks += [("control", identifier, table[identifier], check, expected)
                     for identifier, (check, expected) in controls]
    build_jobs = max(2, args.jobs // 2)

    jobs = JobQueue(args.jobs)
    try:
        warm = {key: jobs.submit(0 if key in top_keys else 3, warm_up, warm_benches[key], args.timeout,
                                 args.build.resolve(), build_jobs) for key in warm_benches}
        check_futures = []
        for item in proof_checks:
            folder = proof_build if item[0] == "proof" else control_build
            check_futures.append((item, jobs.submit(2, prove.check_one, item[2], item[3], args.checker, folder,
                                                    args.proof_timeout)))
        run_futures = []
        for row, row_checks in runs:
            keys = {builds[check.split(":")[0]] for check in row_checks}
            priority = 1 if any(key in top_keys for key in keys) else 4
            run_futures.append((row, jobs.after([warm[key] for key in keys], priority, run_one, row, row_checks,
                                                args.timeout, builds, args.build.resolve())))

        for key, future in warm.items():
            built, seconds = future.result()
            print(f"unmutated build of {key[0]}: {'done' if built else 'FAILED'} [{seconds} s]", flush=True)

        # A control must fail its check on a finished run, which shows that the check can fail
        answers = {}
        failed_controls = []
        for (role, identifier, _row, check, expected), future in check_futures:
            verdict, reason, seconds = future.result()
            print(f"{identifier} {role} ({check}): {verdict}, {reason} [{seconds} s]", flush=True)
            if role == "proof":
                answers[identifier] = (verdict, reason, seconds)
            elif verdict != expected:
                failed_controls.append(f"{identifier} ({verdict}, expected {expected})")

        lines = []
        for row, future in run_futures:
            outcome = future.result()
            resolution = resolutions.get(row["id"])
            own = own_result(row, outcome["verdicts"])
            answer = answers.get(row["id"])
            if resolution and resolution["resolution"] == "killed-by":
                answer = own_result({"test": resolution["check"]}, outcome["verdicts"])
            verdict, settled = verdict_of(row, own, resolution, answer)
            note = f" ({outcome['note']})" if outcome["note"] else ""
            answer_text = ""
            if resolution:
                answer_text = f"; {resolution['resolution']} {resolution['check']}"
                answer_text += f": {answer[0]}, {answer[1]}" if answer else ""
            print(f"{row['id']}: {verdict} [{row['test']}: {own[0]}, {own[1]}{note}{answer_text}, "
                  f"{outcome['seconds']} s]", flush=True)
            lines.append(dict(id=row["id"], unit=row["unit"], kind=row["kind"], test=row["test"], result=own[0],
                              reason=own[1] + note, answer=f"{resolution['resolution']} {resolution['check']}"
                              if resolution else "", answer_result=answer[0] if answer else "",
                              answer_reason=answer[1] if answer else "", verdict=verdict, rtl=version,
                              seconds=outcome["seconds"], settled=settled))
    finally:
        jobs.close()

    write_results(args.results, lines)

    # Summary of the whole table
    counts = {name: sum(line["verdict"] == name for line in lines)
              for name in ("killed", "killed by its answer", "proved equivalent", "waived")}
    unsettled = [line for line in lines if not line["settled"]]
    print(f"{len(lines)} rows: {counts['killed']} killed by their own test, "
          f"{counts['killed by its answer']} by the test that answers them, "
          f"{counts['proved equivalent']} proved equivalent, {counts['waived']} waived, {len(unsettled)} open")
    failed = False
    if unsettled:
        print("open: " + ", ".join(f"{line['id']} ({line['verdict']})" for line in unsettled))
        failed = True
    gone = [line["id"] for line in lines if line["verdict"] == "line gone"]
    if gone:
        print(f"line gone in the RTL: {' '.join(gone)}; such a row leaves the table")
    if counts["waived"] > MAX_WAIVERS:
        print(f"{counts['waived']} waivers, at most {MAX_WAIVERS} are allowed")
        failed = True
    if controls:
        print(f"{len(controls)} controls, {len(controls) - len(failed_controls)} failed their check as they must")
    if failed_controls:
        print("control not as expected: " + ", ".join(failed_controls))
        failed = True
    print(f"wall time {round(time.monotonic() - begin)} s at {args.jobs} jobs")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
