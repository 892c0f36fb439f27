"""Draws one-line faults from the RTL units into dv/mutants/table.csv."""

import argparse
import csv
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

from run import locate

ROOT = Path(__file__).resolve().parent.parent.parent
UNIT_FOLDER = ROOT / "rtl" / "unit"
TABLE = Path(__file__).resolve().parent / "table.csv"
SURVIVORS = Path(__file__).resolve().parent / "survivors.csv"
COLUMNS = ["id", "file", "line", "unit", "kind", "old", "new", "test"]
SURVIVOR_COLUMNS = ["id", "resolution", "check", "reason"]
DEFAULT_SEED = "ytd-mutants-draw-1"
TABLE_ROWS = 30
CONTROL_ROWS = 15

# UNITS AND TESTS
# Each file belongs to the unit instanced at the top level, and its test is the most direct one
# that passes on the unmutated design.
FILE_UNIT = {
    "ytd_cell_buffer": "cell_buffer",
    "ytd_cell_buffer_free_list": "cell_buffer",
    "ytd_cell_buffer_reader": "cell_buffer",
    "ytd_queue_manager": "queue_manager",
    "ytd_queue_manager_accounting": "queue_manager",
    "ytd_queue_manager_ready_lists": "queue_manager",
    "ytd_scheduler": "scheduler",
    "ytd_scheduler_min_tree": "scheduler",
    "ytd_result_writer": "result_writer",
    "ytd_result_writer_admission": "result_writer",
    "ytd_result_writer_burst_buffer": "result_writer",
    "ytd_result_writer_data_stage": "result_writer",
    "ytd_result_writer_fifo": "result_writer",
    "ytd_result_writer_issue": "result_writer",
    "ytd_result_writer_outstanding": "result_writer",
    "ytd_result_writer_row_engine": "result_writer",
    "ytd_ingress_port": "ingress_port",
    "ytd_tile_tracker": "tile_tracker",
    "ytd_tile_tracker_admit": "tile_tracker",
    "ytd_tile_tracker_pool": "tile_tracker",
    "ytd_tile_tracker_slots": "tile_tracker",
    "ytd_tile_tracker_state": "tile_tracker",
    "ytd_tile_tracker_timer": "tile_tracker",
    "ytd_dispatcher": "dispatcher",
    "ytd_egress_engine": "egress_engine",
    "ytd_frame_sequencer": "frame_sequencer",
    "ytd_frame_sequencer_records": "frame_sequencer",
    "ytd_regs": "regs",
    "ytd_regs_counters": "regs",
}

FILE_TEST = {
    "ytd_cell_buffer": "cbqm:test_line_rate_integrity",
    "ytd_cell_buffer_free_list": "cbqm:test_late_drops_and_fill",
    "ytd_cell_buffer_reader": "cbqm:test_line_rate_integrity",
    "ytd_queue_manager": "cbqm:test_line_rate_integrity",
    "ytd_queue_manager_accounting": "cbqm:test_reservation_edges",
    "ytd_queue_manager_ready_lists": "cbqm:test_one_entry_list",
    "ytd_scheduler": "sched:test_dwrr_order",
    "ytd_scheduler_min_tree": "sched:test_least_slack_order",
    "ytd_result_writer": "writer:test_surfaces_random_geometry",
    "ytd_result_writer_admission": "writer:test_stale_and_late_results",
    "ytd_result_writer_burst_buffer": "writer:test_surfaces_random_geometry",
    "ytd_result_writer_data_stage": "writer:test_surfaces_random_geometry",
    "ytd_result_writer_fifo": "writer:test_surfaces_random_geometry",
    "ytd_result_writer_issue": "writer:test_surfaces_random_geometry",
    "ytd_result_writer_outstanding": "writer:test_records_interleaved",
    "ytd_result_writer_row_engine": "writer:test_edge_tiles_odd_offsets",
    "ytd_ingress_port": "top:test_header_checks_and_malformed",
    "ytd_tile_tracker": "top:test_random_traffic",
    "ytd_tile_tracker_admit": "top:test_class_limits_and_room",
    "ytd_tile_tracker_pool": "top:test_random_traffic",
    "ytd_tile_tracker_slots": "top:test_random_traffic",
    "ytd_tile_tracker_state": "top:test_random_traffic",
    "ytd_tile_tracker_timer": "faults:test_random_timeouts",
    "ytd_dispatcher": "top:test_random_traffic",
    "ytd_egress_engine": "top:test_random_traffic",
    "ytd_frame_sequencer": "top:test_s1_window_restart",
    "ytd_frame_sequencer_records": "seq:test_records_under_outcome_stream",
    "ytd_regs": "top:test_registers_after_reset",
    "ytd_regs_counters": "top:test_class_limits_and_room",
}

# Within the scheduler a line that names one rule goes to the test of that rule
SCHEDULER_TESTS = [
    (r"deficit|quantum|weight|balance", "sched:test_dwrr_order"),
    (r"slack|estimate", "sched:test_least_slack_order"),
    (r"late|drop|closed", "sched:test_late_drop"),
    (r"affinity", "sched:test_affinity"),
    (r"credit|cells", "sched:test_hold_large_tile"),
    (r"flush", "sched:test_flushing"),
]

# LINE SELECTION
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|shortint|longint|genvar|localparam|parameter|typedef|"
    r"input|output|inout|import|export|package|endpackage|module|endmodule|function|endfunction|"
    r"task|endtask|interface|endinterface|struct|enum|union|const|automatic|static|string|"
    r"default_nettype|timescale|include|define|ifdef|ifndef|else\b(?!\s*if)|endif)\b")
SKIPPED = re.compile(r"^(for|foreach|while|repeat|initial|final|assert|assume|cover|property|endproperty|"
                     r"sequence|endsequence|bind|generate|endgenerate|begin|end|endcase|join)\b")
CONTROL_WORDS = re.compile(
    r"state|valid|ready|count|credit|busy|full|empty|pending|head|tail|ptr|pointer|enable|grant|request|"
    r"req\b|ack|last|done|stall|hold|flush|drop|free|open|close|start|stop|idle|drain|allow|accept|take|"
    r"pop|push|fire|load|go\b|turn|select|winner|owner|wrap|phase|error|abort|late|stale|limit|room|"
    r"deficit|missing|outstanding|left|fits|hit|match|next|found|discard|final|emit|access|taken|give|ok\b",
    re.IGNORECASE)
ASSIGNMENT = re.compile(r"^(assign\s+)?([A-Za-z_][\w.]*(\s*\[[^\]]*\])*(\.\w+)*)\s*(<=|=)(?!=)")
CONDITION = re.compile(r"^(end\s+)?(if|else\s+if|case|unique\s+case|priority\s+case|unique0\s+case)\b")


def strip_comments(lines):
    """Code part of every line, with block and line comments removed."""
    code = []
    in_block = False
    for line in lines:
        text = ""
        index = 0
        while index < len(line):
            if in_block:
                end = line.find("*/", index)
                if end < 0:
                    index = len(line)
                else:
                    in_block = False
                    index = end + 2
            elif line.startswith("/*", index):
                in_block = True
                index += 2
            elif line.startswith("//", index):
                break
            else:
                text += line[index]
                index += 1
        code.append(text.rstrip())
    return code


def statement_lines(lines):
    """(line number, code, expression start) of each statement line in a module body."""
    code = strip_comments(lines)
    result = []
    in_header = False
    in_instance = False
    in_declaration = False
    depth = 0
    for number, text in enumerate(code, start=1):
        stripped = text.strip()
        if not stripped:
            continue

        # Module header up to the closing parenthesis of the port list
        if re.match(r"^module\b", stripped):
            in_header = True
            depth = 0
        if in_header:
            depth += stripped.count("(") - stripped.count(")")
            if depth <= 0 and stripped.endswith(");"):
                in_header = False
            continue

        # Instances: parameter and port connections
        if re.match(r"^[A-Za-z_]\w*\s*(#\s*\(|[A-Za-z_]\w*\s*\()", stripped) and not re.match(
                r"^(if|case|assign|always\w*|for|function|task|else|unique|priority)\b", stripped):
            in_instance = True
        if in_instance or stripped.startswith("."):
            if stripped.endswith(");"):
                in_instance = False
            continue

        # Declarations that run over several lines end at their semicolon
        if in_declaration:
            if stripped.endswith(";"):
                in_declaration = False
            continue
        if CONDITION.match(stripped):
            pass
        elif DECLARATION.match(stripped) or re.match(r"^[a-z_]\w*_t\b", stripped):
            in_declaration = not stripped.endswith(";") and not stripped.startswith(("function", "task"))
            continue
        elif SKIPPED.match(stripped) or '"' in stripped or stripped.startswith(("$", "`")):
            continue
        if re.match(r"^always\w*\b", stripped) and not re.search(r"\b(begin)\s*$", stripped):
            # A one-line always block keeps its statement after the event control
            pass
        elif re.match(r"^always\w*\b", stripped):
            continue

        # Expression start: after the assignment operator, after a keyword, or the whole line
        start = 0
        assignment = ASSIGNMENT.match(stripped)
        condition = CONDITION.match(stripped)
        label = re.match(r"^(default|[A-Z_][A-Z0-9_]*|\d+'[bdh][0-9a-fA-F_]+|'\w+)\s*(,\s*[A-Z_]\w*\s*)*:(?!:)", stripped)
        if condition:
            start = condition.end()
        elif assignment:
            start = assignment.end()
        elif label:
            rest = stripped[label.end():].strip()
            inner = ASSIGNMENT.match(rest) if rest else None
            if not inner:
                continue
            start = label.end() + (len(stripped[label.end():]) - len(stripped[label.end():].lstrip())) + inner.end()
        offset = len(text) - len(text.lstrip())
        result.append((number, text, offset + start))
    return result


def classify(text, expression_start):
    """Control for conditions and for lines that drive state, handshakes, counters and flags."""
    stripped = text.strip()
    if CONDITION.match(stripped):
        return "control"
    target = text[:expression_start]
    if CONTROL_WORDS.search(target):
        return "control"
    if re.search(r"&&|\|\||[!=]=|[<>]", text[expression_start:]):
        return "control"
    return "data"


# FAULT OPERATORS
def find_outside_brackets(text, pattern, start):
    """First match of pattern at or after start that is not inside a bit select."""
    for match in re.finditer(pattern, text[start:]):
        position = start + match.start()
        if text[:position].count("[") == text[:position].count("]"):
            return position, match.end() - match.start()
    return None


def replace_first(pattern, new):
    def operator(text, start):
        found = find_outside_brackets(text, pattern, start)
        if not found:
            return None
        position, length = found
        return text[:position] + new + text[position + length:]
    return operator


def bump_constant(text, start):
    """Sized literal or plain decimal made one larger, a one-bit literal flipped."""
    pattern = r"(?<![\w'.$])(\d+)'([bdh])([0-9a-fA-F_]+)\b|(?<![\w'.$])(\d+)(?![\w'.])"
    found = find_outside_brackets(text, pattern, start)
    if not found:
        return None
    position, length = found
    literal = text[position:position + length]
    sized = re.match(r"(\d+)'([bdh])([0-9a-fA-F_]+)", literal)
    if sized:
        width, base, digits = int(sized.group(1)), sized.group(2), sized.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
        value = (value + 1) % (1 << width)
        digits = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        new = f"{width}'{base}{digits}"
    else:
        new = str(int(literal) + 1)
    return text[:position] + new + text[position + length:]


def drop_negation(text, start):
    found = find_outside_brackets(text, r"!(?!=)|~(?![&|^])", start)
    if not found:
        return None
    position, _ = found
    return text[:position] + text[position + 1:]


def swap_ternary(text, start):
    """Swap the arms of the first ternary whose condition, arms and end lie on this line."""
    question = text.find("?", start)
    if question < 0:
        return None
    depth = 0
    colon = None
    index = question + 1
    while index < len(text):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                break
            depth -= 1
        elif char == "?" and depth == 0:
            return None
        elif char == ":" and depth == 0 and colon is None:
            colon = index
        elif char in ",;" and depth == 0:
            break
        index += 1
    if colon is None:
        return None
    first = text[question + 1:colon]
    second = text[colon + 1:index]
    if not first.strip() or not second.strip():
        return None
    return f"{text[:question + 1]} {second.strip()} :{first.rstrip()}{' ' if second.endswith(' ') else ''}{text[index:]}"


# Fixed list of operators, each applied at the first place on the line where it fits
OPERATORS = [
    ("eq_to_ne", replace_first(r"==", "!=")),
    ("ne_to_eq", replace_first(r"!=", "==")),
    ("lt_to_le", replace_first(r"(?<![<=!])<(?![<=])", "<=")),
    ("le_to_lt", replace_first(r"(?<![<=!>])<=", "<")),
    ("gt_to_ge", replace_first(r"(?<![>=-])>(?![>=])", ">=")),
    ("ge_to_gt", replace_first(r"(?<![>=])>=", ">")),
    ("and_to_or", replace_first(r"&&", "||")),
    ("or_to_and", replace_first(r"\|\|", "&&")),
    ("bitand_to_bitor", replace_first(r"(?<![&~])&(?![&=])", "|")),
    ("bitor_to_bitand", replace_first(r"(?<![|~])\|(?![|=])", "&")),
    ("plus_to_minus", replace_first(r"(?<![-+\s(,{:?=<>&|!~^*/%])\s*\+(?![+:=])", " -")),
    ("minus_to_plus", replace_first(r"(?<![-+\s(,{:?=<>&|!~^*/%])\s*-(?![-:=>])", " +")),
    ("constant_plus_one", bump_constant),
    ("drop_negation", drop_negation),
    ("swap_ternary", swap_ternary),
]


def mutate(text, start, name):
    for operator_name, operator in OPERATORS:
        if operator_name == name:
            new = operator(text, start)
            return new if new is not None and new != text else None
    raise KeyError(name)


def candidates(files):
    rows = []
    for path in files:
        lines = path.read_text().splitlines()
        for number, code, start in statement_lines(lines):
            # A line that occurs twice has no single place to apply the fault
            if lines.count(lines[number - 1]) > 1:
                continue
            fitting = [name for name, _ in OPERATORS if mutate(code, start, name)]
            if fitting:
                rows.append((path, number, lines[number - 1], code, start, fitting))
    return rows


# DRAW
def random_stream(seed, size=1 << 20):
    """Reproducible byte stream for shuf, so that the same seed gives the same draw."""
    stream = tempfile.NamedTemporaryFile(prefix="ytd_draw_", delete=False)
    stream.write(hashlib.shake_256(seed.encode()).digest(size))
    stream.close()
    return stream.name


def shuffle(keys, count, seed):
    source = random_stream(seed)
    try:
        output = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                                input="\n".join(keys) + "\n", capture_output=True, text=True, check=True).stdout
    finally:
        Path(source).unlink()
    return output.splitlines()


def known_stem(stem):
    """The file itself, or for a file split off later the longest known file name it extends."""
    if stem in FILE_UNIT:
        return stem
    parents = [known for known in FILE_UNIT if stem.startswith(known + "_")]
    return max(parents, key=len) if parents else None


def test_for(stem, code):
    if stem == "ytd_scheduler":
        for pattern, test in SCHEDULER_TESTS:
            if re.search(pattern, code, re.IGNORECASE):
                return test
    return FILE_TEST[known_stem(stem)]


# TOP-UP
def line_state(row):
    """None while the row's old line has one place, as the runner finds it, else why it has none."""
    try:
        locate(row, ROOT)
    except LookupError as error:
        return str(error)
    return None


def retire(rows):
    """Rows whose line has no single place leave the table and are marked removed in survivors.csv."""
    with SURVIVORS.open(newline="") as handle:
        survivors = list(csv.DictReader(handle))
    answers = {line["id"]: line for line in survivors}
    for row, state in rows:
        earlier = answers.get(row["id"])
        reason = f"Its line is gone from {Path(row['file']).name} so the row left the table."
        if state != "line gone" and state != "file gone":
            reason = f"Its line is {state.replace('line ', '')} in {Path(row['file']).name} so the fault has " \
                     "no single place. The row left the table."
        if earlier:
            reason += f" It had been answered as {earlier['resolution']} ({earlier['check']})."
        entry = {"id": row["id"], "resolution": "removed", "check": "none", "reason": reason}
        if earlier:
            survivors[survivors.index(earlier)] = entry
        else:
            survivors.append(entry)
        print(f"row {row['id']} leaves the table: {state} ({row['file']}: {row['old'].strip()})")
    survivors.sort(key=lambda line: int(line["id"]))
    with SURVIVORS.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=SURVIVOR_COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(survivors)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--control", type=int, default=15, help="lines drawn from control logic")
    parser.add_argument("--data", type=int, default=15, help="lines drawn from the rest")
    parser.add_argument("--seed", default=DEFAULT_SEED)
    parser.add_argument("--add", action="store_true", help="append a later draw to the existing table")
    parser.add_argument("--top-up", action="store_true",
                        help=f"retire rows whose line is gone and add rows up to {TABLE_ROWS}, "
                             f"{CONTROL_ROWS} of them in control logic")
    parser.add_argument("--list", action="store_true", help="print the candidates and draw nothing")
    args = parser.parse_args()

    files = sorted(path for path in UNIT_FOLDER.glob("*.sv") if known_stem(path.stem))
    unknown = sorted(path.name for path in UNIT_FOLDER.glob("*.sv")
                     if not known_stem(path.stem) and not path.stem.endswith("_pkg"))
    if unknown:
        print(f"no unit for {', '.join(unknown)}", file=sys.stderr)
        return 1

    existing = []
    if TABLE.exists():
        if not (args.add or args.top_up):
            print("the table exists, and a later draw only adds rows (--add or --top-up)", file=sys.stderr)
            return 1
        with TABLE.open(newline="") as handle:
            existing = list(csv.DictReader(handle))
    every_row = list(existing)
    leaving = []
    if args.top_up:
        if not existing:
            print("--top-up needs a table", file=sys.stderr)
            return 1
        leaving = [(row, line_state(row)) for row in existing if line_state(row)]
        if leaving:
            retire(leaving)
        existing = [row for row in existing if not line_state(row)]
        controls = sum(row["kind"] == "control" for row in existing)
        args.control = max(0, CONTROL_ROWS - controls)
        args.data = max(0, TABLE_ROWS - len(existing) - args.control)
        print(f"{len(existing)} rows with {controls} in control logic, drawing {args.control} control "
              f"and {args.data} data lines")
    taken = {(row["file"], row["old"].strip()) for row in existing}

    pool = {"control": {}, "data": {}}
    for path, number, line, code, start, fitting in candidates(files):
        relative = path.relative_to(ROOT).as_posix()
        if (relative, line.strip()) in taken:
            continue
        pool[classify(code, start)][f"{relative}:{number}"] = (path, number, line, code, start, fitting)

    if args.list:
        for kind, entries in pool.items():
            for key, entry in entries.items():
                print(f"{kind}\t{key}\t{entry[2].strip()}\t{','.join(entry[5])}")
        return 0

    # A later draw gets a seed of its own, so that it does not repeat the lines of the first. A top-up
    # takes the next free id into its seed, because the row count alone can repeat after rows leave.
    seed = args.seed if not existing else f"{args.seed}-{len(existing)}"
    next_id = 1 + max((int(row["id"]) for row in every_row), default=0)
    if args.top_up:
        seed = f"{args.seed}-id{next_id}"
    rows = []
    for kind, count in (("control", args.control), ("data", args.data)):
        keys = sorted(pool[kind], key=lambda key: (key.split(":")[0], int(key.split(":")[1])))
        if len(keys) < count:
            print(f"only {len(keys)} {kind} lines to draw from", file=sys.stderr)
            return 1
        for key in shuffle(keys, count, f"{seed}-{kind}"):
            path, number, line, code, start, fitting = pool[kind][key]
            chooser = random.Random(f"{seed}:{key}")
            operator = chooser.choice(fitting)
            new_code = mutate(code, start, operator)
            new_line = new_code + line[len(code):] if line.startswith(code) else new_code
            rows.append({
                "id": next_id,
                "file": path.relative_to(ROOT).as_posix(),
                "line": number,
                "unit": FILE_UNIT[known_stem(path.stem)],
                "kind": kind,
                "old": line,
                "new": new_line,
                "test": test_for(path.stem, code),
            })
            next_id += 1

    if not rows and not leaving:
        print(f"{TABLE.relative_to(ROOT)} is unchanged")
        return 0
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(existing + rows)
    print(f"{len(rows)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
