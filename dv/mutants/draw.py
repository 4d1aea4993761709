#!/usr/bin/env python3
"""Append rows drawn from the RTL to the mutant table.

shuf orders the eligible lines with a byte stream made from a named seed, so
the same RTL and seed give the same draw. Rows are only ever appended, and a
top-up draw (here 2 control and 1 datapath rows in named units) takes a seed
of its own:
  dv/mutants/draw.py --add 2 1 --units dmn_dma_request --seed "dominica-aud mutants, DMA top-up"
With --since, only lines added or changed after that revision are drawn.
"""

import argparse
import collections
import hashlib
import itertools
import re
import shlex
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
EXCLUDED_UNITS = r"dmn_(pkg|core|top_\w+)$"
COLUMNS = ["id", "file", "old", "new", "unit", "class", "test", "operator", "waiver"]


def off_by_one(literal):
    """A literal plus one, or minus one at the top of its width."""
    sized = re.fullmatch(r"(\d+)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)", literal)
    if not sized:
        return str(int(literal) + 1)
    width, signed, base, digits = sized.groups()
    radix, letter = {"b": (2, "b"), "d": (10, "d"), "h": (16, "x")}[base.lower()]
    value = int(digits.replace("_", ""), radix)
    value += 1 if value + 1 < 1 << int(width) else -1
    return f"{width}'{signed}{base}{value:0{len(digits)}{letter}}"


# Fixed operator list. The first place in the condition or right-hand side
# that the pattern matches is changed, outside ranges, cast widths and
# replication counts.
OPERATORS = [
    ("eq_ne", r"(?<![=!<>])(==|!=)(?!=)", lambda text: {"==": "!=", "!=": "=="}[text]),
    ("lt_le", r"(?<![<])<=?(?![<])", lambda text: {"<": "<=", "<=": "<"}[text]),
    ("gt_ge", r"(?<![>-])>=?(?![>])", lambda text: {">": ">=", ">=": ">"}[text]),
    ("land_lor", r"&&|\|\|", lambda text: {"&&": "||", "||": "&&"}[text]),
    ("and_or", r"(?<![&|~^])[&|](?![&|])", lambda text: {"&": "|", "|": "&"}[text]),
    ("add_sub", r"(?<![+\-])[+\-](?![+\-:])", lambda text: {"+": "-", "-": "+"}[text]),
    ("invert_if", None, None),
    ("const_flip", r"\b1'[bB][01]\b", lambda text: text[:-1] + str(1 - int(text[-1]))),
    ("literal_off_by_one", r"\b\d+'[sS]?[bBdDhH][0-9a-fA-F_]+\b|(?<![\w'.#])\d+\b(?!\.\d|\s*['{])",
     off_by_one),
    ("drop_tilde", r"~", lambda text: ""),
]

# A line is control logic when a word of the name it drives (for an if, of
# its condition) is one of these, and datapath logic otherwise
CONTROL_WORDS = set("""
state ctrl status events valid ready en enable count cnt ptr busy done start req ack accept
last first err error pslverr abort aborted flush irq wrap full empty pending index addr sel
grant fire free found stall hold tag beat beats len burst head tail id flag flags written
clear stop sweep sweeps user wordline issue take seen idle halt halted reset rst sync step
pass token mode fused legal check fetch ring cq cpl work running failed complete ok wait
waiting draining emit hit phase client active overflow push pop credit outstanding cycle
cycles limit run exit write read we load launch finish shift role present setup access
ctx context drain live holds job request fill own older quiet""".split())
CONTROL_SUFFIXES = ("ready", "valid", "fire", "done", "busy", "empty", "full")

# First test named for a row, by unit and class: a unit run where the unit has one
TESTS = [(r"dmn_(scalar|divider|multiplier) ", "scalar_full"),
         (r"dmn_(axi_dma|dma_|fifo|rr_arbiter)", "axi_dma"), (r"dmn_regs ", "registers"),
         (r"dmn_reset_sync ", "reset_mid_traffic"),
         (r"dmn_(job_ctrl|job_fetch|job_seq|job_cpl|sig_store) ", "job_ctrl_2"),
         (r"dmn_(engine|sequencer|pass_arbiter) ", "engine_16_k64"),
         (r"dmn_cov_loader ", "cov_loader"), (r"dmn_(result_writer|list_scan) ", "result_writer"),
         (r"dmn_stream_rx ", "stream_16"), (r"dmn_(cov_builder|stream_skid) ", "sample_bitexact_a"),
         (r"dmn_power_ctrl ", "idle_after_two_jobs"), (r"", "datapath_pair_16_16")]

IF_HEADER = re.compile(r"(end\s+)?(else\s+)?if\s*\((?P<region>.*)\)(\s*begin)?")
ASSIGNMENT = re.compile(r"(assign\s+)?([A-Z][A-Z0-9_]*\s*:\s*)?"
                        r"(?P<driven>\{[^}]*\}|[A-Za-z_]\w*(\[[^\]]*\]|\.\w+)*)"
                        r"\s*<?=(?!=)\s*(?P<region>[^;]*);")


def mutant(file, line, code, match, is_if):
    """Operator and new code of a line: the first operator that applies,
    starting at a place in the list chosen by a hash of the line."""
    start, end = match.span("region")
    masked = re.sub(r"\[[^\[\]]*:[^\[\]]*\]|\([^()]*\)(?=\s*['{])",
                    lambda width: " " * len(width.group()), code[start:end])
    offset = int(hashlib.sha256(f"{file}:{line}".encode()).hexdigest(), 16)
    for step in range(len(OPERATORS)):
        name, pattern, change = OPERATORS[(offset + step) % len(OPERATORS)]
        if name == "invert_if" and is_if:
            return name, f"{code[:start]}!({code[start:end]}){code[end:]}"
        found = pattern and re.search(pattern, masked)
        if found:
            first, last = start + found.start(), start + found.end()
            return name, code[:first] + change(code[first:last]) + code[last:]
    return None, None


def changed_lines(revision):
    """Numbers of the lines of rtl/ in the working tree that were added or
    changed after the revision, by file."""
    diff = subprocess.run(["git", "diff", "-U0", "--no-color", "--no-renames", revision, "--",
                           "rtl/"], cwd=ROOT, capture_output=True, text=True, check=True).stdout
    changed = collections.defaultdict(set)
    file = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            file = None if line == "+++ /dev/null" else line[len("+++ b/"):]
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk and file:
            first, count = int(hunk[1]), int(hunk[2] if hunk[2] is not None else 1)
            changed[file].update(range(first, first + count))
    return changed


def candidates(units, left_out=(), since=None):
    """Lines holding one if header or one assignment, that occur once in
    their file and take an operator. A line in a generate branch that no
    build elaborates is not told apart, so its row survives until proved
    equivalent."""
    found = []
    changed = changed_lines(since) if since else None
    for path in sorted((ROOT / "rtl").glob("dmn_*.sv")):
        if re.match(EXCLUDED_UNITS, path.stem) or (units and path.stem not in units) \
                or path.stem in left_out:
            continue
        file = path.relative_to(ROOT).as_posix()
        lines = [line.strip() for line in path.read_text().splitlines()]
        counts = collections.Counter(lines)
        for number, line in enumerate(lines, 1):
            if changed is not None and number not in changed[file]:
                continue
            code = line.split("//")[0].rstrip()
            match = IF_HEADER.fullmatch(code) or ASSIGNMENT.fullmatch(code)
            if not match or counts[line] != 1:
                continue
            # A lint sink is read by nothing, so a fault there cannot be seen
            if match.re is ASSIGNMENT and re.match(r"\w*_unused\b", match["driven"]):
                continue
            region = match["region"]
            depth = [0, *itertools.accumulate((char == "(") - (char == ")") for char in region)]
            if min(depth) < 0 or depth[-1]:
                continue
            is_if = match.re is IF_HEADER
            operator, new = mutant(file, line, code, match, is_if)
            if not operator:
                continue
            driven = re.sub(r"\[.*?\]", "", match.group("region" if is_if else "driven"))
            words = {word.lower() for word in re.split(r"\W|_", driven) if word}
            control = words & CONTROL_WORDS or any(word.endswith(CONTROL_SUFFIXES)
                                                   for word in words)
            kind = "control" if control else "datapath"
            test = next(test for key, test in TESTS if re.match(key, f"{path.stem} {kind}"))
            found.append({"file": file, "line": number, "old": line, "new": new + line[len(code):],
                          "unit": path.stem, "class": kind, "test": test, "operator": operator})
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--add", nargs=2, type=int, required=True, metavar=("CONTROL", "DATAPATH"),
                        help="rows of control and of datapath logic to append")
    parser.add_argument("--units", nargs="+", default=[], help="draw only in these units or files")
    parser.add_argument("--leave-out", nargs="+", default=[], help="units or files not drawn from")
    parser.add_argument("--since", help="draw only lines added or changed after this revision")
    parser.add_argument("--seed", required=True, help="seed string of this draw, used once")
    parser.add_argument("--table", type=Path, default=TABLE)
    options = parser.parse_args()

    text = options.table.read_text()
    existing = [dict(zip(COLUMNS, line.split("\t"))) for line in text.splitlines()
                if line and not line.startswith(("#", "id\t"))]
    if f"--seed {shlex.quote(options.seed)}" in text:
        sys.exit(f"the seed {options.seed!r} was used by an earlier draw")
    pool = {f"{row['file']}:{row['line']}": row
            for row in candidates({Path(name).stem for name in options.units},
                                  {Path(name).stem for name in options.leave_out}, options.since)}

    # shuf reads its random bytes from a file, here a SHA-256 chain of the seed
    with tempfile.NamedTemporaryFile() as source:
        source.write(b"".join(hashlib.sha256(f"{options.seed}/{block}".encode()).digest()
                              for block in range(1 << 15)))
        source.flush()
        order = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(pool),
                               capture_output=True, text=True, check=True).stdout.split()

    taken = {(row["file"], row["old"]) for row in existing}
    drawn = []
    for kind, count in zip(("control", "datapath"), options.add):
        picked = [pool[key] for key in order if pool[key]["class"] == kind
                  and (pool[key]["file"], pool[key]["old"]) not in taken][:count]
        if len(picked) < count:
            sys.exit(f"only {len(picked)} eligible {kind} lines left")
        drawn += picked

    # The draw's own command heads its rows, so that it can be made again
    first = 1 + max(int(row["id"][1:]) for row in existing)
    command = ["dv/mutants/draw.py", "--add", *map(str, options.add), "--seed", options.seed]
    command += ["--since", options.since] if options.since else []
    command += ["--units", *options.units] if options.units else []
    command += ["--leave-out", *options.leave_out] if options.leave_out else []
    lines = [f"# M{first:02d} to M{first + len(drawn) - 1:02d}: {shlex.join(command)}"]
    lines += ["\t".join([f"M{number:02d}"] + [row[column] for column in COLUMNS[1:-1]] + [""])
              for number, row in enumerate(drawn, first)]
    with open(options.table, "a") as table:
        table.write("\n".join(lines) + "\n")
    classes = collections.Counter(row["class"] for row in existing + drawn)
    print(f"{len(drawn)} rows appended; the table has {classes['control']} control and "
          f"{classes['datapath']} datapath rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
