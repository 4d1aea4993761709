#!/usr/bin/env python3
"""Count value changes in an idle window dumped by the top-level testbench.

The testbench starts the dump of the design under test at the start of the
window and switches it off at the end. Every signal counts except the free
clock, the input ports of the top (the bus model may move its READY signals)
and every other name the dump gives these nets, the register file and the
bound checkers. The check fails unless the dump holds the window: definitions,
the initial values, the end marker, the given number of rising clock edges,
the input ports, the units of the core and the FIFO arrays.
"""

import argparse
import sys
from collections import defaultdict
from pathlib import Path

EXCLUDED_INSTANCES = ("u_regs",)
CHECKER_SUFFIX = "_checker"
REQUIRED_SCOPES = ("u_core", "u_power", "u_job_ctrl", "u_dma", "u_sig_store", "u_engine",
                   "u_result_writer")
ARRAY_PROBE = "fifo_mem_q["

# Input ports of both tops, from the interface specification; the stream port
# exists only in the sample top
INPUTS = ("rst_n", "test_mode", "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr",
          "apb_pwdata", "apb_pstrb", "apb_pprot", "axi_awready", "axi_wready", "axi_bid",
          "axi_bresp", "axi_bvalid", "axi_arready", "axi_rid", "axi_rdata", "axi_rresp",
          "axi_rlast", "axi_rvalid")
STREAM_INPUTS = ("smp_tvalid", "smp_tdata", "smp_tlast")


class DumpError(Exception):
    pass


def excluded(scope):
    return any(part in EXCLUDED_INSTANCES or part.endswith(CHECKER_SUFFIX) for part in scope)


def find_code(names, path):
    """The code of the variable whose full name ends in path, or None."""
    matches = [code for code, entries in names.items()
               if any(".".join(scope + (name,)).endswith(path) for scope, name in entries)]
    if len(matches) > 1:
        raise DumpError(f"{path} found {len(matches)} times")
    return matches[0] if matches else None


def read_dump(path, clock):
    """Return the names of every code, the initial values and the changes in the window."""
    names = defaultdict(list)
    scope = []
    initial = {}
    changes = defaultdict(int)
    last = {}
    clock_rises = 0
    clock_code = None
    section = "header"
    ended = False

    def value_change(word, code):
        nonlocal clock_rises
        if section == "dumpvars":
            initial[code] = word
            last[code] = word
            return
        if section != "window":
            return
        if code not in last:
            raise DumpError(f"change of {code} before its initial value")
        if word != last[code]:
            changes[code] += 1
            if code == clock_code and word == "1":
                clock_rises += 1
        last[code] = word

    with open(path) as handle:
        tokens = iter(handle.read().split())
    for token in tokens:
        if section == "header":
            if token == "$scope":
                next(tokens)
                scope.append(next(tokens))
                if next(tokens) != "$end":
                    raise DumpError("malformed $scope")
            elif token == "$upscope":
                scope.pop()
                next(tokens)
            elif token == "$var":
                words = []
                for word in tokens:
                    if word == "$end":
                        break
                    words.append(word)
                if len(words) < 4:
                    raise DumpError(f"malformed $var {' '.join(words)}")
                code, name = words[2], words[3]
                names[code].append((tuple(scope), name))
            elif token == "$enddefinitions":
                next(tokens)
                section = "time"
                clock_code = find_code(names, clock)
                if clock_code is None:
                    raise DumpError(f"clock {clock} not in the dump")
            continue
        if token.startswith("#"):
            continue
        if token == "$dumpvars":
            if initial:
                raise DumpError("second $dumpvars")
            section = "dumpvars"
        elif token == "$end":
            if section == "dumpvars":
                section = "window"
        elif token == "$dumpoff":
            if section != "window":
                raise DumpError("$dumpoff outside the window")
            ended = True
            break
        elif token in ("$dumpon", "$dumpall", "$comment"):
            raise DumpError(f"unexpected {token} in the window")
        elif token[0] in "01xzXZ":
            value_change(token[0].lower(), token[1:])
        elif token[0] in "bBrR":
            value_change(token[1:].lower(), next(tokens))
        else:
            raise DumpError(f"unparsed token {token!r}")
    if section == "header":
        raise DumpError("no $enddefinitions")
    if not initial:
        raise DumpError("no initial values")
    if not ended:
        raise DumpError("the dump ends before the end of the window")
    return names, changes, clock_code, clock_rises


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--vcd", required=True)
    parser.add_argument("--cycles", type=int, required=True, help="rising clock edges expected")
    parser.add_argument("--clock", default="dut.clk", help="free clock, by its name in the dump")
    parser.add_argument("--show", type=int, default=20, help="names listed")
    options = parser.parse_args()

    path = Path(options.vcd)
    try:
        if not path.is_file() or path.stat().st_size == 0:
            raise DumpError(f"{path} is missing or empty")
        names, changes, clock_code, clock_rises = read_dump(path, options.clock)
        if clock_rises != options.cycles:
            raise DumpError(f"{clock_rises} rising clock edges in the window, "
                            f"expected {options.cycles}")
        scopes = {part for entries in names.values() for scope, _ in entries for part in scope}
        missing = [name for name in REQUIRED_SCOPES if name not in scopes]
        if missing:
            raise DumpError(f"scopes missing from the dump: {', '.join(missing)}")
        if not any(name.startswith(ARRAY_PROBE) for entries in names.values()
                   for _, name in entries):
            raise DumpError("the dump holds no FIFO array words")
    except (DumpError, OSError, StopIteration, IndexError) as error:
        print(f"toggle_count: {error}")
        print("MEASURE idle_toggles status=error")
        return 1

    top = options.clock.rsplit(".", 1)[0]
    skipped = {clock_code}
    try:
        for port in INPUTS + STREAM_INPUTS:
            code = find_code(names, f"{top}.{port}")
            if code is None and port in INPUTS:
                raise DumpError(f"input port {top}.{port} not in the dump")
            skipped.add(code)
    except DumpError as error:
        print(f"toggle_count: {error}")
        print("MEASURE idle_toggles status=error")
        return 1

    counted = {}
    for code, entries in names.items():
        if code in skipped:
            continue
        kept = [".".join(scope + (name,)) for scope, name in entries if not excluded(scope)]
        if kept:
            counted[code] = kept
    toggles = sum(changes[code] for code in counted)
    busy = sorted(counted, key=lambda code: -changes[code])
    for code in busy[:options.show]:
        if changes[code] == 0:
            break
        print(f"toggle_count: {changes[code]} changes of {counted[code][0]}")
    print(f"MEASURE idle_toggles cycles={options.cycles} signals={len(counted)} "
          f"toggles={toggles}")
    return 0 if toggles == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
