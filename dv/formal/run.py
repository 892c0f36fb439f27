"""Run every proof of dv/formal with its covers and its control, and print one line per property."""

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
ROOT = HERE.parent.parent
ASSERT_CELL = re.compile(r"^\s*cell \$assert (\S+)")
CHECK_CELL = re.compile(r"^\s*cell \$check (\S+)")

# CONTROLS
# Deliberate test bugs: each proof is run once more on a copy of its sources with lines of one
# unit replaced, and must fail on one of the properties named. A pass, a time-out or an error is
# no kill. Each line must occur exactly once in its file.
CONTROL_DEPTH = 20

# The witness converter stops with an error on the bmc3 trace of the pool wrapper, so its control
# runs on the SMT engine, which writes its own trace.
CONTROL_ENGINES = {"pool": "smtbmc yices"}

CONTROLS = {
    "free_list": (
        "rtl/unit/ytd_cell_buffer_free_list.sv",
        [("        fresh <= fresh + 1'b1;",
          "        fresh <= fresh;")],
        "p_row_once p_row_one_place p_row_not_repeated",
    ),
    "pool": (
        "rtl/unit/ytd_tile_tracker_pool.sv",
        [("      return_count <= return_count + BUFFER_COUNT_W'(return_valid) - BUFFER_COUNT_W'(take_return);",
          "      return_count <= return_count + BUFFER_COUNT_W'(return_valid);")],
        "p_tag_one_owner",
    ),
    "state": (
        "rtl/unit/ytd_tile_tracker_state.sv",
        [("  assign same_gen = (current.gen == b_gen);",
          "  assign same_gen = 1'b1;")],
        "p_stale_refused p_stale_no_write p_stale_no_end",
    ),
    "ready_list": (
        "rtl/unit/ytd_queue_manager_ready_lists.sv",
        [("    assign queued[stream] = count[stream] != '0;",
          "    assign queued[stream] = count[stream] > TAG_COUNT_W'(1);")],
        "p_list_queued",
    ),
    "outstanding": (
        "rtl/unit/ytd_result_writer_outstanding.sv",
        [("  assign retire = head_valid && head.token && (end_free || !head_tile.send_end) &&",
          "  assign retire = head_valid && (end_free || !head_tile.send_end) &&")],
        "p_done_after_responses p_done_pushed",
    ),
    "credit": (
        "rtl/unit/ytd_dispatcher.sv",
        [("        job_base = job_over ? job_limit[acc] : JOB_COUNT_W'(job_sum);",
          "        job_base = JOB_COUNT_W'(job_sum);")],
        "p_job_credits_advertised p_cell_credits_advertised p_room",
    ),
    "cells": (
        "rtl/unit/ytd_cell_buffer.sv",
        [("        free_pop[writer_quarter[port]] = 1'b1;",
          "        free_pop[writer_quarter[port]] = 1'b0;")],
        "p_cell_take_free p_cell_head_free",
    ),
    "progress": (
        "rtl/unit/ytd_scheduler_slack.sv",
        [("              && (CELL_COUNT_W'(snap_cells[stream]) <= mark_cells)",
          "              && (CELL_COUNT_W'(snap_cells[stream]) < mark_cells)")],
        "p_dispatch_within_bound",
    ),
    "records": (
        "rtl/unit/ytd_frame_sequencer.sv",
        [("    assign ctx_quiet[c] = ctx_state[c] == CTX_CLOSING && ctx_in_flight[c] == '0 &&",
          "    assign ctx_quiet[c] = ctx_state[c] == CTX_CLOSING &&")],
        "p_record_after_outcomes",
    ),
    "order": (
        "rtl/unit/ytd_frame_sequencer_records.sv",
        [("          frame: rec_slots_frame,",
          "          frame: rec_slots_frame ^ FRAME_W'(1),")],
        "p_record_frame_order",
    ),
    "handover": (
        "rtl/unit/ytd_queue_manager.sv",
        [("  assign drop_push = commit.valid && commit.drop;",
          "  assign drop_push = commit.valid;")],
        "p_handover_walk_once",
    ),
}


def options(sby):
    """Mode and depth from the [options] section of a .sby file."""
    text = sby.read_text()
    section = text.split("[options]", 1)[1].split("\n[", 1)[0]
    parser = configparser.ConfigParser(delimiters=(" ",))
    parser.read_string("[options]\n" + section)
    mode = parser.get("options", "mode")
    depth = parser.getint("options", "depth", fallback=20)
    return mode, depth


def sections(text):
    """The text of a .sby file before its [files] section, the entries of it, and the rest."""
    head, rest = text.split("[files]\n", 1)
    files, _, tail = rest.partition("\n[")
    return head, files.split(), ("[" + tail) if tail else ""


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


def covers(work):
    """Names of every cover statement in the design, before a bounded proof drops them."""
    names = []
    cell = None
    for line in (work / "model" / "design.il").read_text().splitlines():
        match = CHECK_CELL.match(line)
        if match:
            cell = match.group(1)
        elif cell and line.strip() == 'parameter \\FLAVOR "cover"':
            names.append(short(cell))
            cell = None
        elif line.strip() == "end":
            cell = None
    return names


def reach_sby(sby, build):
    """A copy of a bounded proof in cover mode at the same depth, with absolute source paths."""
    _, depth = options(sby)
    head, files, tail = sections(sby.read_text())
    head = re.sub(r"(?m)^mode \S+", "mode cover", head)
    head = re.sub(r"(?m)^depth \S+", f"depth {depth}", head)
    head = re.sub(r"(?s)\[engines\]\n.*?\n\n", "[engines]\nsmtbmc yices\n\n", head)
    entries = [str((HERE / entry).resolve()) for entry in files]
    folder = build / "reach" / f"{sby.stem}-source"
    folder.mkdir(parents=True, exist_ok=True)
    reach = folder / sby.name
    reach.write_text(head + "[files]\n" + "\n".join(entries) + "\n\n" + tail)
    return reach


def run_reach(sby, build, timeout, names):
    """The proof's covers must all be reached within its depth, or the bound proves too little."""
    _, _, status, seconds, _ = run(reach_sby(sby, build), build / "reach", timeout)
    work = build / "reach" / sby.stem
    log = (work / "logfile.txt").read_text() if (work / "logfile.txt").exists() else ""
    reached = {short(name) for name in re.findall(r"(?<!un)reached cover statement (\S+)", log)}
    unreached = {short(name) for name in re.findall(r"unreached cover statement (\S+)", log)}
    missing = [name for name in names if name in unreached or name not in reached]
    verdict = "REACHED" if status == "PASS" and not missing else "NOT REACHED"
    return verdict, seconds, missing


def run(sby, build, timeout):
    work = build / sby.stem
    start = time.monotonic()
    # The solvers run in a session of their own, so that a time-out ends them with sby
    process = subprocess.Popen(
        ["sby", "-f", "-d", str(work), sby.name],
        cwd=sby.parent, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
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


def control_sby(sby, build):
    """A copy of the proof's .sby whose sources point at a copy with the control's lines replaced."""
    path, lines, _ = CONTROLS[sby.stem]
    text = (ROOT / path).read_text()
    for line, replacement in lines:
        if text.count(line + "\n") != 1:
            raise ValueError(f"a control line of {sby.stem} is not in {path} exactly once")
        text = text.replace(line + "\n", replacement + "\n")
    folder = build / "controls" / f"{sby.stem}-source"
    folder.mkdir(parents=True, exist_ok=True)
    mutated = folder / pathlib.Path(path).name
    mutated.write_text(text)

    head, files, tail = sections(sby.read_text())
    # The base case of an induction reaches only its own depth, so a proof by induction runs its
    # control as a bounded proof deep enough to reach the fault.
    if options(sby)[0] == "prove":
        head = re.sub(r"(?m)^depth \S+\n", "", head)
        head = re.sub(r"(?m)^mode \S+", f"mode bmc\ndepth {CONTROL_DEPTH}", head)
        head = re.sub(r"(?s)\[engines\]\n.*?\n\n", "[engines]\nabc bmc3\n\n", head)
    if sby.stem in CONTROL_ENGINES:
        head = re.sub(r"(?s)\[engines\]\n.*?\n\n", f"[engines]\n{CONTROL_ENGINES[sby.stem]}\n\n", head)
    entries = []
    for entry in files:
        source = (HERE / entry).resolve()
        entries.append(str(mutated if source == (ROOT / path).resolve() else source))
    if str(mutated) not in entries:
        raise ValueError(f"{path} is not a source of {sby.name}")
    control = folder / sby.name
    control.write_text(head + "[files]\n" + "\n".join(entries) + "\n\n" + tail)
    return control


def run_control(sby, build, timeout):
    expected = CONTROLS[sby.stem][2].split()
    try:
        control = control_sby(sby, build)
    except (OSError, ValueError) as error:
        return sby, "ERROR", 0.0, str(error)
    _, _, status, seconds, failed = run(control, build / "controls", timeout)
    caught = sorted(name for name in failed if name.split(".")[-1] in expected)
    if status == "FAIL" and caught:
        return sby, "KILLED", seconds, f"{' '.join(caught)} failed as required"
    return sby, "NOT KILLED", seconds, f"{status}, {' '.join(sorted(failed)) or 'no property failed'}"


def run_proof(sby, build, timeout):
    """The proof, then for a bounded one with covers, the covers at its depth."""
    result = run(sby, build, timeout)
    reach = None
    mode, _ = options(sby)
    try:
        names = covers(result[1])
    except OSError:
        names = []
    if mode == "bmc" and names:
        reach = run_reach(sby, build, timeout, names)
    return result + (reach,)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per proof")
    parser.add_argument("--no-controls", action="store_true", help="run the proofs only")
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
    uncontrolled = [sby.stem for sby in sbys if sby.stem not in CONTROLS]
    if uncontrolled and not args.no_controls:
        print(f"formal: no control for {' '.join(uncontrolled)}")
        return 1
    args.build.mkdir(parents=True, exist_ok=True)

    passed = failed = 0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_proof, sby, args.build, args.timeout) for sby in sbys]
        checks = [] if args.no_controls else [
            pool.submit(run_control, sby, args.build, args.timeout) for sby in sbys]
        for job in jobs:
            sby, work, status, seconds, failures, reach = job.result()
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
            if reach:
                verdict, reach_seconds, missing = reach
                good = verdict == "REACHED"
                passed += good
                failed += not good
                detail = f"  {' '.join(missing)}" if missing else ""
                print(f"{sby.stem:12s} {'covers':36s} {verdict:24s} {reach_seconds:6.0f} s{detail}")
        killed = 0
        for check in checks:
            sby, verdict, seconds, detail = check.result()
            killed += verdict == "KILLED"
            print(f"{sby.stem:12s} {'control':36s} {verdict:24s} {seconds:6.0f} s  {detail}")
    total = time.monotonic() - start
    print(f"formal: {passed} properties held, {failed} not, "
          f"{killed} of {len(checks)} controls killed, {total:.0f} s")
    return 0 if failed == 0 and killed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
