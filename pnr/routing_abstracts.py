#!/usr/bin/env python3
"""Copy macro LEF views with M4 blocked over the whole macro, for routing."""
import re
import sys
from pathlib import Path

BLOCKED_LAYER = "M4"
SIZE = re.compile(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", re.MULTILINE)
LAYER = re.compile(r"^\s*LAYER\s+(\S+)\s*;")
RECT = re.compile(r"^(\s*)RECT\s")


def blocked_copy(text, name):
    size = SIZE.search(text)
    if not size:
        raise ValueError(f"{name}: no SIZE")
    width, height = size.groups()

    lines = text.splitlines(keepends=True)
    in_obstruction = False
    layer = None
    replaced = 0
    for index, line in enumerate(lines):
        stripped = line.strip()
        if stripped == "OBS":
            in_obstruction = True
            continue
        if in_obstruction and stripped == "END":
            in_obstruction = False
            continue
        if not in_obstruction:
            continue
        match = LAYER.match(line)
        if match:
            layer = match.group(1)
            continue
        match = RECT.match(line)
        if match and layer == BLOCKED_LAYER:
            lines[index] = f"{match.group(1)}RECT 0 0 {width} {height} ;\n"
            replaced += 1
    if replaced != 1:
        raise ValueError(f"{name}: {replaced} {BLOCKED_LAYER} obstructions, expected one")
    return "".join(lines)


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: routing_abstracts.py OUT_FOLDER LEF..")
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    for source in map(Path, sys.argv[2:]):
        try:
            text = blocked_copy(source.read_text(), source.name)
        except (OSError, ValueError) as error:
            sys.exit(f"routing_abstracts.py: {error}")
        (out / source.name).write_text(text)


if __name__ == "__main__":
    main()
