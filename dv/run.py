"""Builds and runs the cocotb benches of dv/benches.txt on Verilator."""

import argparse
import fcntl
import hashlib
import multiprocessing
import os
import re
import sys
import time
import traceback
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

from results import ResultsError, outcomes

ROOT = Path(__file__).resolve().parent.parent
DESIGN_LIST = ROOT / "rtl" / "ytd.f"
ASSERT_LIST = ROOT / "rtl" / "ytd_assert.f"
RTL_FOLDERS = ("pkg", "if", "ram", "unit", "top")

# Verilator warnings are the lint target's job, so a warning here must not stop the build.
# Every register and memory starts from a random value drawn from the test seed.
BUILD_ARGS = ["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique"]

# Line and branch coverage of the design, and the covergroups of dv/cover
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVER_LIST = ROOT / "dv" / "cover" / "cover.f"
OBJECT_CACHE_WRAPPER = ROOT / "dv" / "object_cache.py"


def read_list(path):
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].split("#")[0].strip()
        if line:
            files.append(str(ROOT / line))
    return files


def design_sources(design_list=DESIGN_LIST):
    if design_list.exists():
        files = read_list(design_list)
        if ASSERT_LIST.exists():
            files += read_list(ASSERT_LIST)
        return files

    # Before the file lists exist, take every RTL file in dependency order
    files = []
    for folder in RTL_FOLDERS:
        files += sorted(str(path) for path in (ROOT / "rtl" / folder).glob("*.sv"))
    return files


def cover_sources():
    if not COVER_LIST.exists():
        raise FileNotFoundError(f"no cover list {COVER_LIST}")
    return read_list(COVER_LIST)


def benches():
    rows = []
    for line in (ROOT / "dv" / "benches.txt").read_text().splitlines():
        if line.strip() and not line.lstrip().startswith("#"):
            name, toplevel, module, python_dir, *extra = line.split()
            rows.append((name, toplevel, module, python_dir, extra))
    return rows


def test_names(python_dir, module):
    """Tests of a module in file order, so that each runs in a simulator of its own."""
    text = (ROOT / python_dir / f"{module}.py").read_text()
    pattern = r"@(?:cocotb|pyuvm)\.test\([^)]*\)\s*\n(?:async def|class) (\w+)"
    return re.findall(pattern, text)


def merge_results(names, parts, results):
    suites = ElementTree.Element("testsuites")
    suite = ElementTree.SubElement(suites, "testsuite", name="all")
    for name, part in zip(names, parts):
        try:
            cases = list(ElementTree.parse(part).getroot().iter("testcase"))
        except (OSError, ElementTree.ParseError):
            cases = []
        if name and not cases:
            # A test that left no readable result stays in the merged file as an error
            case = ElementTree.SubElement(suite, "testcase", name=name)
            ElementTree.SubElement(case, "error", message="no result from the simulator")
        for case in cases:
            suite.append(case)
    ElementTree.ElementTree(suites).write(results)


BENCH_SETTINGS = {}


def take_slot(folder, count):
    """One of count lock files shared by every run of the build folder, held while a simulator runs.

    The lock goes with the process, so a crashed run never keeps its slot."""
    folder.mkdir(parents=True, exist_ok=True)
    while True:
        for index in range(count):
            handle = (folder / f"{index}.lock").open("w")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                return handle
            except BlockingIOError:
                handle.close()
        time.sleep(0.5)


def run_one(name, part):
    """One test in a simulator of its own, with the bench settings of the forking process."""
    settings = BENCH_SETTINGS
    slot = take_slot(settings["slot_folder"], settings["slots"]) if settings["slots"] else None
    try:
        return run_test(name, part, settings)
    finally:
        if slot:
            slot.close()


def start_seed(name, seed):
    """Seed of the random start state: the bench seed, or N for a test whose name ends in _stateN.

    Tests that differ only in that suffix start from different power-up states."""
    match = re.search(r"_state(\d+)$", name or "")
    return int(match.group(1)) if match else seed


def run_test(name, part, settings):
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{start_seed(name, settings['seed'])}"]
    if settings["coverage"]:
        # Tests of a bench run side by side, so each writes a data file of its own
        data = settings["folder"] / "coverage" / f"{name or 'all'}.dat"
        plusargs.append(f"+verilator+coverage+file+{data}")
    try:
        settings["runner"].test(
            test_module=settings["module"],
            hdl_toplevel=settings["toplevel"],
            build_dir=settings["build_dir"],
            test_dir=settings["folder"],
            results_xml=str(part),
            testcase=name,
            seed=settings["seed"],
            plusargs=plusargs,
            waves=settings["waves"],
            log_file=settings["folder"] / f"sim_{name or 'all'}.log",
        )
    except SystemExit as error:
        return error.code if isinstance(error.code, int) else 1
    except Exception as error:
        print(f"{name}: {error}")
        return 1
    return 0


def shared_build(build, toplevel, sources, build_args):
    """Build folder shared by every bench of one toplevel, sources and options."""
    key = hashlib.sha1("\n".join([toplevel] + sources + build_args).encode())
    name = f"{toplevel}-{key.hexdigest()[:12]}"
    # A changed source makes the stamp stale, so the build is redone
    for source in sources:
        key.update(Path(source).read_bytes())
    return build / "sim_builds" / name, key.hexdigest()


def run_bench(bench, build, testcase, seed, waves, design_list=DESIGN_LIST, reuse=False, jobs=1, coverage=False,
              share=False, object_cache=None, build_only=False, slots=0):
    name, toplevel, module, python_dir, extra = bench
    folder = build / name
    folder.mkdir(parents=True, exist_ok=True)
    exit_file = folder / "exit.code"
    results = folder / "results.xml"
    for stale in (exit_file, results):
        if stale.exists():
            stale.unlink()

    runner = get_runner("verilator")
    code = 0
    lock = None
    try:
        sources = design_sources(design_list) + [str(ROOT / path) for path in extra]
        build_args = BUILD_ARGS + (["--trace-fst", "--trace-structs"] if waves else [])
        if coverage:
            sources += cover_sources()
            build_args += COVERAGE_ARGS
        build_dir = folder / "sim_build"
        stamp = digest = None
        if share:
            # Benches that run side by side wait here for the first one's compile
            build_dir, digest = shared_build(build, toplevel, sources, build_args)
            build_dir.mkdir(parents=True, exist_ok=True)
            lock = (build_dir / "build.lock").open("w")
            fcntl.flock(lock, fcntl.LOCK_EX)
            stamp = build_dir / "build.done"
            reuse = stamp.exists() and stamp.read_text() == digest
        elif reuse:
            reuse = (build_dir / toplevel).exists()
        if reuse:
            # Keep the runner's bookkeeping but skip the compile
            runner._execute = lambda commands, cwd: None
        if object_cache:
            # The C++ compiler runs through the wrapper, which takes an object unchanged since an earlier build
            os.environ["OBJCACHE"] = f"{sys.executable} {OBJECT_CACHE_WRAPPER}"
            os.environ["YTD_OBJECT_CACHE"] = str(object_cache)
        runner.build(
            sources=sources,
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            build_args=build_args,
            waves=waves,
            always=True,
            log_file=None if reuse else folder / "build.log",
        )
        runner.__dict__.pop("_execute", None)
        if share:
            if not reuse:
                stamp.write_text(digest)
            fcntl.flock(lock, fcntl.LOCK_UN)
        if build_only:
            exit_file.write_text("0\n")
            return 0
        # The runner hands its own module path to the simulator's Python
        for path in (str(ROOT / "dv"), str(ROOT / "dv" / "unit"), str(ROOT / python_dir)):
            if path not in sys.path:
                sys.path.insert(0, path)
        # A failed assertion stops the simulator, so every test gets a run of its own
        # Tests the pattern does not find, such as generated ones, run together in one simulator
        names = testcase or test_names(python_dir, module) or [None]
        parts = [folder / f"results_{name or 'all'}.xml" for name in names]
        data = [folder / "coverage" / f"{name or 'all'}.dat" for name in names]
        for stale in parts + data:
            if stale.exists():
                stale.unlink()
        if coverage:
            (folder / "coverage").mkdir(exist_ok=True)

        # Tests run in forked workers, each with its own copy of the runner
        BENCH_SETTINGS.update(runner=runner, module=module, toplevel=toplevel, folder=folder, seed=seed,
                              waves=waves, coverage=coverage, build_dir=build_dir, slots=slots,
                              slot_folder=build / "slots")
        context = multiprocessing.get_context("fork")
        with context.Pool(max(1, min(jobs, len(names)))) as pool:
            codes = pool.starmap(run_one, zip(names, parts))
        # The simulator ends cleanly after a test fails in Python, so each results file decides
        for name, part, test_code in zip(names, parts, codes):
            code = code or test_code
            try:
                rows = outcomes(part)
            except ResultsError as error:
                print(f"{name}: {error}")
                code = 1
                continue
            for case, outcome in rows:
                if outcome != "pass":
                    print(f"{case}: {outcome}")
                    code = 1
        merge_results(names, parts, results)
    except SystemExit as error:
        code = error.code if isinstance(error.code, int) else 1
    except Exception:
        traceback.print_exc()
        code = 1
    finally:
        if lock:
            lock.close()
    if not results.exists():
        code = code or 1
    exit_file.write_text(f"{code}\n")
    return code


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "test" / "verilator")
    parser.add_argument("--bench", action="append", help="bench name from dv/benches.txt")
    parser.add_argument("--test", action="append", help="test name within the bench")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--waves", action="store_true")
    parser.add_argument("--design", type=Path, default=DESIGN_LIST, help="design file list")
    parser.add_argument("--reuse", action="store_true", help="run the existing build of each bench")
    parser.add_argument("--jobs", type=int, default=1, help="tests run at once")
    parser.add_argument("--coverage", action="store_true", help="build with coverage and keep each test's data")
    parser.add_argument("--share", action="store_true", help="one build for the benches of one toplevel")
    parser.add_argument("--build-jobs", type=int, default=2, help="C++ compile jobs of a build")
    parser.add_argument("--object-cache", type=Path, help="folder of compiled objects shared between builds")
    parser.add_argument("--build-only", action="store_true", help="build the benches and run no test")
    parser.add_argument("--slots", type=int, default=0,
                        help="simulators at once over every run that shares the build folder, no limit when 0")
    args = parser.parse_args()
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = args.build_jobs

    selected = [bench for bench in benches() if not args.bench or bench[0] in args.bench]
    if not selected:
        print("no bench selected")
        return 1

    failures = 0
    for bench in selected:
        code = run_bench(bench, args.build.resolve(), args.test, args.seed, args.waves, args.design.resolve(),
                         args.reuse, args.jobs, args.coverage, args.share,
                         args.object_cache.resolve() if args.object_cache else None, args.build_only, args.slots)
        print(f"{bench[0]}: exit {code}")
        failures += code != 0
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
