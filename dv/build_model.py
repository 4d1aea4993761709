#!/usr/bin/env python3
"""Build a Verilator model with the design's code optimized and the test code not.

The testbench's test tasks become one C++ function of some 60 MB, which the
compiler cannot optimize in reasonable time. We undo Verilator's grouping of
the generated files and build every fast-path file above --large-mb at
--large-opt, the other fast-path files at --fast-opt and slow-path code at -O0.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path


def class_list(text, name):
    """Entries of a 'NAME += \\' list in Verilator's class make include."""
    match = re.search(rf"^{name} \+= \\\n((?:  \S+ \\\n)*)", text, re.MULTILINE)
    if not match:
        raise ValueError(f"no {name} list")
    return match.group(1).replace("\\", " ").split()


def ungroup(folder, classes):
    """Each grouping file replaced by the files it includes."""
    files = []
    for name in classes:
        if "_vm_classes_" in name:
            text = (folder / f"{name}.cpp").read_text()
            files += [Path(include).stem for include in re.findall(r'^#include "(.+)"$', text,
                                                                   re.MULTILINE)]
        else:
            files.append(name)
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", help="Verilator's output folder (-Mdir)")
    parser.add_argument("--prefix", required=True, help="model prefix, V and the top's name")
    parser.add_argument("-j", "--jobs", type=int, default=1)
    parser.add_argument("--fast-opt", default="-O1")
    parser.add_argument("--large-opt", default="-O0")
    parser.add_argument("--large-mb", type=float, default=16.0)
    options = parser.parse_args()

    folder = Path(options.folder).resolve()
    text = (folder / f"{options.prefix}_classes.mk").read_text()
    fast = ungroup(folder, class_list(text, "VM_CLASSES_FAST"))
    slow = ungroup(folder, class_list(text, "VM_CLASSES_SLOW"))
    large = [name for name in fast
             if (folder / f"{name}.cpp").stat().st_size > options.large_mb * 1e6]

    # Per-file optimization overrides the level given on the command line
    lines = [f"include {options.prefix}.mk"]
    for name in large:
        lines.append(f"{name}.o: override OPT_FAST := {options.large_opt}")
        # The precompiled header was built at the fast level, which this file does not use
        lines.append(f"{name}.o: override VK_PCH_I_FAST :=")
    (folder / "split.mk").write_text("\n".join(lines) + "\n")
    print(f"build_model: {len(fast)} fast files, {len(slow)} slow, "
          f"{len(large)} built at {options.large_opt}: {' '.join(large) or 'none'}", flush=True)

    command = ["make", "-C", str(folder), "-f", "split.mk", "-j", str(options.jobs),
               f"OPT_FAST={options.fast_opt}", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1",
               "VM_CLASSES_FAST=" + " ".join(fast), "VM_CLASSES_SLOW=" + " ".join(slow)]

    # Verilator writes the generated main() but does not list it among the user classes
    main_file = folder / f"{options.prefix}__main.cpp"
    user = re.search(r"^VM_USER_CLASSES = \\\n((?:  \S+ \\\n)*)",
                     (folder / f"{options.prefix}.mk").read_text(), re.MULTILINE)
    user = user.group(1).replace("\\", " ").split() if user else []
    if main_file.exists() and main_file.stem not in user:
        command.append("VM_USER_CLASSES=" + " ".join(user + [main_file.stem]))
    return subprocess.run(command).returncode


if __name__ == "__main__":
    sys.exit(main())
