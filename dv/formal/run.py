"""Run every proof of dv/formal and print one line per property."""

import argparse
import concurrent.futures
import configparser
import pathlib
import os
import re
import signal
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ASSERT_CELL = re.compile(r"^\s*cell \$assert (\S+)")


def options(sby):
    """Mode and depth from the [options] section of a .sby file."""
    text = sby.read_text()
    section = text.split("[options]", 1)[1].split("\n[", 1)[0]
    parser = configparser.ConfigParser(delimiters=(" ",))
    parser.read_string("[options]\n" + section)
    mode = parser.get("options", "mode")
    depth = parser.getint("options", "depth", fallback=20)
    return mode, depth


def short(name):
    """Property name below its checker instance."""
    return re.sub(r"^.*checker\.", "", name.lstrip("\\"))


def properties(work):
    """Names of every assertion in the prepared design."""
    names = []
    for line in (work / "model" / "design_prep.il").read_text().splitlines():
        match = ASSERT_CELL.match(line)
        if match:
            names.append(short(match.group(1)))
    return names


def run(sby, build, timeout):
    work = build / sby.stem
    start = time.monotonic()
    # The solvers run in a session of their own, so that a time-out ends them with sby
    process = subprocess.Popen(
        ["sby", "-f", "-d", str(work), sby.name],
        cwd=HERE, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
        start_new_session=True,
    )
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        output = "TIMEOUT"
    seconds = time.monotonic() - start
    status_file = work / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    if output == "TIMEOUT":
        status = "TIMEOUT"
    failed = {short(name) for name in re.findall(r"failed assertion (\S+) at", output)}
    return sby, work, status, seconds, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per proof")
    parser.add_argument("proofs", nargs="*", help="proof names, all when none")
    args = parser.parse_args()
    args.build = args.build.resolve()

    sbys = sorted(HERE.glob("*.sby"))
    if args.proofs:
        sbys = [HERE / f"{name}.sby" for name in args.proofs]
    missing = [sby.name for sby in sbys if not sby.exists()]
    if missing or not sbys:
        print(f"formal: no proof file {' '.join(missing)}")
        return 1
    args.build.mkdir(parents=True, exist_ok=True)

    passed = failed = 0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run, sby, args.build, args.timeout) for sby in sbys]
        for job in jobs:
            sby, work, status, seconds, failures = job.result()
            mode, depth = options(sby)
            try:
                names = properties(work)
            except OSError:
                names = []
            if not names:
                print(f"{sby.stem:12s} {'(none)':36s} ERROR    no assertion in the design")
                failed += 1
                continue
            for name in names:
                if status == "PASS" and mode == "prove":
                    result = "PROVED"
                elif status == "PASS" and mode == "bmc":
                    result = f"BOUNDED  depth {depth}"
                elif name in failures:
                    result = "FAILED"
                elif status == "FAIL":
                    result = "UNDECIDED"  # the solver stopped at another failure
                else:
                    result = status
                good = status == "PASS"
                passed += good
                failed += not good
                print(f"{sby.stem:12s} {name:36s} {result:24s} {seconds:6.0f} s")
    total = time.monotonic() - start
    print(f"formal: {passed} properties held, {failed} not, {total:.0f} s")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
