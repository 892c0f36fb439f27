#!/usr/bin/env python3
"""Compiler wrapper that reuses the object of a translation unit already compiled with the same input."""

import hashlib
import os
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path


def output_and_source(arguments):
    """Object file and source of a compile command, or None for any other command."""
    if "-c" not in arguments:
        return None
    sources = [argument for argument in arguments if argument.endswith((".cpp", ".cc", ".c"))]
    if len(sources) != 1:
        return None
    if "-o" in arguments:
        output = arguments[arguments.index("-o") + 1]
    else:
        output = Path(sources[0]).with_suffix(".o").name
    return output, sources[0]


def key_of(arguments, output, source):
    """Digest of the command, the source and every header of the build folder.

    Any changed header of the build folder misses every object of that build, which keeps the key
    simple and never reuses an object across a header change. Headers outside the build folder
    come from the installed simulator and compiler and do not change during a run.
    """
    digest = hashlib.sha256()
    digest.update("\0".join(argument if argument != output else "OUTPUT" for argument in arguments).encode())
    digest.update(Path(source).read_bytes())
    for header in sorted(Path(".").glob("*.h")):
        digest.update(header.name.encode())
        digest.update(header.read_bytes())
    return digest.hexdigest()


def store(path, target):
    """Copy into the cache through a temporary file, because builds run side by side."""
    handle, temporary = tempfile.mkstemp(dir=target.parent)
    os.close(handle)
    shutil.copyfile(path, temporary)
    os.replace(temporary, target)


def main():
    arguments = sys.argv[1:]
    cache = os.environ.get("YTD_OBJECT_CACHE")
    found = output_and_source(arguments)
    if not cache or not found:
        os.execvp(arguments[0], arguments)

    output, source = found
    dependencies = Path(output).with_suffix(".d")
    key = key_of(arguments, output, source)
    folder = Path(cache)
    folder.mkdir(parents=True, exist_ok=True)
    cached_object = folder / f"{key}.o"
    cached_dependencies = folder / f"{key}.d"

    # HIT
    if cached_object.exists() and cached_dependencies.exists():
        shutil.copyfile(cached_object, output)
        shutil.copyfile(cached_dependencies, dependencies)
        return 0

    # MISS
    code = subprocess.run(arguments).returncode
    if code == 0 and Path(output).exists() and dependencies.exists():
        store(output, cached_object)
        store(dependencies, cached_dependencies)
    return code


if __name__ == "__main__":
    sys.exit(main())
