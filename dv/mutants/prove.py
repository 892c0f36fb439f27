"""Proves the survivors marked proved-equivalent in survivors.csv equal to the original design."""

import argparse
import csv
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

from run import DESIGN_LIST, ROOT, TABLE, apply, copy_design, survivor_resolutions

HARNESS_FOLDER = Path(__file__).resolve().parent / "harness"
MACRO_STUBS = ROOT / "syn" / "ram_macros.sv"  # RAM macros of the synthesis view, as black boxes

# Mutants that simulation kills, checked the same ways as the survivors, to show that each kind
# of check can fail
CONTROLS = {
    "42": ("equivalence: ytd_egress_engine", "different"),
    "12": ("induction: ytd_scheduler_commit_harness commit.drop commit.valid commit.drop", "not proved"),
}

VERDICTS = {0: "equivalent", 1: "different"}

# Yosys proof of a mutant that only changes a register nobody reads while its valid bit is low.
# Both copies get the register and its valid bit ANDed under one name, and the mutated register is
# renamed in the mutated copy so that it is not matched. Only ports, register outputs and that net
# keep their names, so no internal net that may differ while the valid bit is low is compared.
# Logic that is the same in both copies is merged first, which proves everything outside the
# fan-out of the mutated register, and the rest is proved by induction from the matched nets of
# the cycle before. A check that ends in "cycles N" first tries each remaining net over N cycles
# one by one, which is faster where every cycle loads the register again. The $equiv cells are kept through the merge, because opt_clean would
# otherwise drop those that nothing reads, and with them their proof.
# The RAM macros are cut out, their inputs compared and their outputs shared.
INDUCTION_SCRIPT = """read_slang --allow-toplevel-iface-ports -D SYNTHESIS --top {top} {original}
hierarchy -top {top}
proc
flatten
rename {top} gold
select -set state t:$*ff* %co:+[Q] w:* %i
rename -hide w:* x:* %d @state %d w:*proof_masked %d
design -stash gold
read_slang --allow-toplevel-iface-ports -D SYNTHESIS --top {top} {mutated}
hierarchy -top {top}
proc
flatten
rename {top} gate
cd gate
rename {net} {net}_mutated
cd ..
select -set state t:$*ff* %co:+[Q] w:* %i
rename -hide w:* x:* %d @state %d w:*proof_masked %d
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
read_verilog -sv -lib {stubs}
expose -evert gold/t:fakeregfile_* gold/t:fakeram* gate/t:fakeregfile_* gate/t:fakeram*
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
setattr -set keep 1 t:$equiv
opt_merge
opt_clean
equiv_status
{unrolled}equiv_induct -seq 2
equiv_status -assert
"""

# Only a finished check counts. A control must end on unproven cells or a difference, never on a crash.
UNPROVEN = re.compile(r"Found (\d+) unproven \$equiv cells")


def design_files(design_list, base):
    """Files of a design list below base, the top level left out, and the harnesses."""
    files = []
    for line in design_list.read_text().splitlines():
        path = line.split("//")[0].split("#")[0].strip()
        if path and not path.endswith("ytd_top.sv"):
            files.append(str(base / path))
    return [str(MACRO_STUBS)] + files + [str(path) for path in sorted(HARNESS_FOLDER.glob("*.sv"))]


def add_mask(path, register, valid):
    lines = path.read_text().split("\n")
    end = max(index for index, line in enumerate(lines) if line.startswith("endmodule"))
    lines[end:end] = ["  (* keep *) logic proof_masked;", f"  assign proof_masked = {valid} && {register};", ""]
    path.write_text("\n".join(lines))


def induction(row, check, build, timeout):
    """Yosys induction on the mutated register, given as top, register, valid bit and flattened net."""
    top, register, valid, net = check.split()[1:5]
    words = check.split()
    unrolled = f"equiv_simple -seq {words[words.index('cycles') + 1]}\n" if "cycles" in words else ""
    folder = build / row["id"]
    start = time.monotonic()
    sides = {}
    for side in ("original", "mutated"):
        design = copy_design(folder / side)
        note = ""
        if side == "mutated":
            try:
                note = apply(row, folder / side)
            except LookupError as error:
                return "line gone" if str(error) in ("line gone", "file gone") else "invalid", str(error), 0
        add_mask(folder / side / row["file"], register, valid)
        sides[side] = " ".join(design_files(design, Path("/")))
    script = folder / "induction.ys"
    script.write_text(INDUCTION_SCRIPT.format(top=top, net=net, stubs=MACRO_STUBS, unrolled=unrolled, **sides))
    with (folder / "induction.log").open("w") as log:
        try:
            code = subprocess.run(["yosys", "-q", "-l", str(folder / "yosys.log"), str(script)], cwd=folder,
                                  stdout=log, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "no answer", f"wall-clock time-out after {timeout} s", round(time.monotonic() - start)
    text = (folder / "yosys.log").read_text(errors="replace") if (folder / "yosys.log").exists() else ""
    summary = [line.strip() for line in text.splitlines() if "are proven and" in line or "ERROR" in line]
    reason = f"exit {code}: {summary[-1][:160] if summary else 'no output'}"
    if note:
        reason += f" ({note})"
    if code == 0 and "Equivalence successfully proven!" in text:
        verdict = "equivalent"
    elif code != 0 and UNPROVEN.search(summary[-1] if summary else ""):
        verdict = "not proved"
    else:
        verdict = "no answer"
    return verdict, reason, round(time.monotonic() - start)


def prove(row, top, checker, build, timeout):
    folder = build / row["id"]
    start = time.monotonic()
    mutated = copy_design(folder / "copy")
    try:
        note = apply(row, folder / "copy")
    except LookupError as error:
        return "line gone" if str(error) in ("line gone", "file gone") else "invalid", str(error), 0

    original_list = folder / "original.f"
    mutated_list = folder / "mutated.f"
    original_list.write_text("\n".join(design_files(DESIGN_LIST, ROOT)) + "\n")
    mutated_list.write_text("\n".join(design_files(mutated, Path("/"))) + "\n")

    command = shlex.split(checker) + [top, str(original_list), str(mutated_list), str(folder / "check")]
    with (folder / "check.log").open("w") as log:
        try:
            code = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "no answer", f"wall-clock time-out after {timeout} s", round(time.monotonic() - start)
    verdict = VERDICTS.get(code, "no answer")
    lines = (folder / "check.log").read_text(errors="replace").strip().splitlines()
    reason = f"exit {code}: {lines[-1][:160] if lines else 'no output'}"
    if note:
        reason += f" ({note})"
    return verdict, reason, round(time.monotonic() - start)


def check_one(row, check, checker, build, timeout):
    """Verdict, reason and seconds of one check named as in survivors.csv."""
    if check.startswith("induction:"):
        return induction(row, check, build, timeout)
    if checker is None:
        return "no answer", "no equivalence checker given", 0
    return prove(row, check.split()[-1], checker, build, timeout)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids, all proved ones and the controls when none given")
    parser.add_argument("--checker", required=True, help="command taking top, original list, mutated list, folder")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants-prove")
    parser.add_argument("--units", help="comma-separated units whose proofs and controls run")
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock limit of one check in seconds")
    args = parser.parse_args()

    with TABLE.open(newline="") as handle:
        table = {row["id"]: row for row in csv.DictReader(handle)}
    checks = []
    for identifier, resolution in survivor_resolutions().items():
        if resolution["resolution"] == "proved-equivalent":
            checks.append((identifier, resolution["check"], "equivalent"))
    checks += [(identifier, check, expected) for identifier, (check, expected) in CONTROLS.items()]
    if args.ids:
        checks = [check for check in checks if check[0] in args.ids]
    if args.units:
        units = set(args.units.split(","))
        checks = [check for check in checks if table[check[0]]["unit"] in units]
    if not checks:
        print("no mutant selected")
        return 1

    failures = []
    for identifier, check, expected in checks:
        verdict, reason, seconds = check_one(table[identifier], check, args.checker, args.build.resolve(),
                                             args.timeout)
        role = "survivor" if expected == "equivalent" else "control"
        print(f"{identifier} ({role}, {check}): {verdict}, {reason} [{seconds} s]", flush=True)
        if verdict != expected:
            failures.append(identifier)
    print(f"{len(checks)} checked, {len(checks) - len(failures)} as expected")
    if failures:
        print("not as expected: " + " ".join(failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
