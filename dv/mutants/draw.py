#!/usr/bin/env python3
"""Draw the RTL lines for the mutant run and write the mutant table.

Lines are drawn once with shuf, whose random source is a byte stream made
from a named seed string, so the same RTL and seed give the same draw. A
later draw (--add) keeps every row and appends new ones.
"""

import argparse
import collections
import hashlib
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED = "dominica-aud mutants, first draw"
PER_CLASS = 15

# Units: every rtl/dmn_*.sv except the package and the wiring of core and top
EXCLUDED_UNITS = {"dmn_pkg", "dmn_core", "dmn_top_covariance"}

COLUMNS = ["id", "file", "old", "new", "unit", "class", "test", "operator", "waiver"]

HEADER = """\
# Mutant table of the RTL. Every row is a deliberate test bug: its new text
# replaces the old line in a copy of the RTL, and the copy is run against the
# named test. No row is ever applied to the RTL of the product. The rows are
# drawn by dv/mutants/draw.py and run by dv/mutants/run.py. Rows are never
# edited or removed after the draw, except that a waiver reason may be filled
# in. A row whose line is gone or whose copy does not build is left out of the
# score, and later draws only add rows.
"""

# Fixed operator list. Each drawn line takes the first operator that applies,
# starting from a position in this list chosen by a hash of the line.
OPERATORS = [
    "eq_ne",            # == and != swapped
    "lt_le",            # < and <= swapped
    "gt_ge",            # > and >= swapped
    "land_lor",         # && and || swapped
    "and_or",           # & and | swapped
    "add_sub",          # + and - swapped
    "invert_if",        # if (x) becomes if (!(x))
    "const_flip",       # 1'b1 and 1'b0 swapped
    "literal_off_by_one",  # a numeric literal plus one, or minus one at its maximum
    "drop_tilde",       # a ~ removed
]

# Classification: a line is control when the signal it drives, or for an if
# the signals it tests, has one of these words in its name. Every other line
# is datapath (arithmetic, rounding, saturation and muxing of data).
CONTROL_WORDS = {
    "state", "ctrl", "status", "events", "valid", "ready", "en", "enable",
    "count", "cnt", "ptr", "busy", "done", "start", "req", "ack", "accept",
    "last", "first", "err", "error", "pslverr", "abort", "aborted", "flush",
    "irq", "wrap", "full", "empty", "pending", "index", "addr", "sel", "grant",
    "fire", "free", "found", "stall", "hold", "tag", "beat", "beats", "len",
    "burst", "head", "tail", "id", "flag", "flags", "written", "clear", "stop",
    "sweep", "sweeps", "user", "wordline", "issue", "take", "seen", "idle",
    "halt", "halted", "reset", "rst", "sync", "step", "pass", "token", "mode",
    "fused", "legal", "check", "fetch", "ring", "cq", "cpl", "work", "running",
    "failed", "complete", "ok", "wait", "waiting", "draining", "emit", "hit",
    "phase", "client", "active", "overflow", "push", "pop", "credit",
    "outstanding", "cycle", "cycles", "limit", "run", "exit", "write", "read",
    "we", "load", "launch", "finish", "shift", "role", "present", "setup",
    "access",
}
CONTROL_SUFFIXES = ("ready", "valid", "fire", "done", "busy", "empty", "full")

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|input|output|inout|localparam|parameter|"
    r"typedef|genvar|function|task|module|import|automatic|const|var|enum|struct|"
    r"always_ff|always_comb|always_latch|always|initial|final|for|while|case|"
    r"unique|priority|default|endcase|begin|end|else\s*begin|assert|assume|cover|"
    r"property|sequence|`)\b")
SYSTEM_TASK = re.compile(r"\$(error|fatal|warning|info|display|write|finish|stop)\b")
TOKEN = re.compile(
    r"(?P<sized>\d+\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)"
    r"|(?P<unsized>'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xzXZ])"
    r"|(?P<number>\d[\d_]*(\.\d+)?)"
    r"|(?P<name>[A-Za-z_$][\w$]*)"
    r"|(?P<op>===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|->|\+:|-:|::|~&|~\||~\^|\^~|\*\*|\+\+|--|.)"
)


# Source reading

def strip_comments(lines):
    """Code part of every line, with line and block comments removed."""
    code = []
    in_block = False
    for line in lines:
        out = []
        position = 0
        in_string = False
        while position < len(line):
            if in_block:
                end = line.find("*/", position)
                if end < 0:
                    position = len(line)
                    continue
                in_block = False
                position = end + 2
                continue
            char = line[position]
            if in_string:
                out.append(char)
                if char == "\\":
                    out.append(line[position + 1:position + 2])
                    position += 2
                    continue
                if char == '"':
                    in_string = False
                position += 1
                continue
            if char == '"':
                in_string = True
            elif line.startswith("//", position):
                break
            elif line.startswith("/*", position):
                in_block = True
                position += 2
                continue
            out.append(char)
            position += 1
        code.append("".join(out).rstrip())
    return code


def balanced(text):
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < 0:
                return False
    return depth == 0


def ends_statement(code):
    text = code.strip()
    if not text:
        return None
    return bool(re.search(r"(;|\bbegin(\s*:\s*\w+)?|\bend(\s*:\s*\w+)?|\belse|\bendcase|"
                          r"\bendfunction|\bendgenerate|\)|:)$", text))


def split_if(text):
    """Condition span of a one-line if header, or None."""
    match = re.match(r"^(end\s+)?(else\s+)?if\s*\(", text)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for position in range(start, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                rest = text[position + 1:].strip()
                if rest in ("", "begin"):
                    return start + 1, position
                return None
    return None


def assignment_span(text):
    """Start of the right-hand side and the driven name of a one-line assignment."""
    if text.count(";") != 1 or not text.endswith(";"):
        return None
    body = text
    match = re.match(r"^return\b", body)
    if match:
        return match.end(), None
    match = re.match(r"^(assign\s+)?", body)
    offset = match.end()
    label = re.match(r"^[A-Z][A-Z0-9_]*(\s*,\s*[A-Z][A-Z0-9_]*)*\s*:\s*(?!:)", body[offset:])
    if label:
        offset += label.end()
    depth = 0
    position = offset
    while position < len(body):
        char = body[position]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0:
            if body.startswith("<=", position):
                lhs = body[offset:position]
                return position + 2, lhs
            if char == "=" and body[position - 1] not in "=!<>" and \
                    body[position + 1:position + 2] != "=":
                lhs = body[offset:position]
                return position + 1, lhs
        position += 1
    return None


# Operators

def tokens_of(text, start, end):
    """Tokens of text[start:end] with the context the operators need."""
    found = []
    for match in TOKEN.finditer(text, start, end):
        kind = match.lastgroup
        if kind == "op" and match.group().isspace():
            continue
        found.append([kind, match.group(), match.start(), match.end(), False])
    # Widths are left alone: part-selects and ranges ([a:b], [a+:b]), cast
    # widths ((a)'(x)) and replication counts ({(a){x}})
    stack = []
    for index, token in enumerate(found):
        following = found[index + 1][1] if index + 1 < len(found) else ""
        if token[1] in ("[", "("):
            stack.append([index, False])
        elif token[1] in (":", "+:", "-:") and stack and found[stack[-1][0]][1] == "[":
            stack[-1][1] = True
        elif token[1] in ("]", ")") and stack:
            opened, is_width = stack.pop()
            if token[1] == ")":
                is_width = following in ("'", "{")
            if is_width:
                for inner in found[opened:index + 1]:
                    inner[4] = True
    return found


def literal_value(token):
    match = re.match(r"(\d+)\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)$", token)
    if not match:
        return None
    width = int(match.group(1))
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
    value = int(match.group(4).replace("_", ""), base)
    return width, match.group(2), match.group(3), base, value, len(match.group(4))


def format_literal(width, signed, base_char, base, value, length):
    digits = {2: "b", 8: "o", 10: "d", 16: "x"}[base]
    return f"{width}'{signed}{base_char}{value:0{length}{digits}}"


def mutate(text, operator, region, is_if):
    """Text with operator applied at its first place in region, or None."""
    start, end = region
    if operator == "invert_if":
        if not is_if:
            return None
        return text[:start] + "!(" + text[start:end] + ")" + text[end:]
    found = tokens_of(text, start, end)
    for index, (kind, value, first, last, in_range) in enumerate(found):
        following = found[index + 1][1] if index + 1 < len(found) else ""
        previous = found[index - 1][1] if index > 0 else ""
        replacement = None
        if operator == "eq_ne" and value in ("==", "!="):
            replacement = "!=" if value == "==" else "=="
        elif operator == "lt_le" and value in ("<", "<="):
            replacement = "<=" if value == "<" else "<"
        elif operator == "gt_ge" and value in (">", ">="):
            replacement = ">=" if value == ">" else ">"
        elif operator == "land_lor" and value in ("&&", "||"):
            replacement = "||" if value == "&&" else "&&"
        elif operator == "and_or" and value in ("&", "|"):
            replacement = "|" if value == "&" else "&"
        elif operator == "add_sub" and value in ("+", "-") and not in_range:
            replacement = "-" if value == "+" else "+"
        elif operator == "const_flip" and kind == "sized" and \
                re.fullmatch(r"1'[bB][01]", value):
            replacement = value[:-1] + ("0" if value[-1] == "1" else "1")
        elif operator == "literal_off_by_one" and not in_range:
            if kind == "number" and "." not in value and following not in ("'", "{") \
                    and previous != "#":
                replacement = str(int(value.replace("_", "")) + 1)
            elif kind == "sized":
                parts = literal_value(value)
                if parts:
                    width, signed, base_char, base, number, length = parts
                    number = number + 1 if number + 1 < (1 << width) else number - 1
                    replacement = format_literal(width, signed, base_char, base, number,
                                                 length)
        elif operator == "drop_tilde" and value in ("~", "~&", "~|", "~^"):
            replacement = value[1:]
        if replacement is not None:
            return text[:first] + replacement + text[last:]
    return None


def line_seed(path, text):
    return int(hashlib.sha256(f"{path}:{text}".encode()).hexdigest(), 16)


def pick_operator(path, text, region, is_if):
    start = line_seed(path, text) % len(OPERATORS)
    for step in range(len(OPERATORS)):
        operator = OPERATORS[(start + step) % len(OPERATORS)]
        new = mutate(text, operator, region, is_if)
        if new is not None and new != text:
            return operator, new
    return None, None


# Elaborated lines

def elaborated_lines(root):
    """Lines of each file that the elaborated small and full builds contain."""
    result = {}
    with tempfile.TemporaryDirectory() as folder:
        for build, defines in (("small", ["-DDMN_SMALL"]), ("full", [])):
            output = Path(folder) / f"{build}.json"
            objects = Path(folder) / f"obj_{build}"
            command = ["verilator", "--json-only", "--json-only-output", str(output),
                       "-Mdir", str(objects), "-Wno-fatal", "-Wno-lint", "-Wno-style",
                       "--top-module", "dmn_top_covariance"] + defines + \
                      ["-f", "rtl/dmn_top_covariance.f"]
            completed = subprocess.run(command, cwd=root, capture_output=True, text=True)
            if completed.returncode != 0:
                sys.exit(f"elaboration of the {build} build failed:\n{completed.stderr}")
            metas = list(objects.glob("*.tree.meta.json"))
            if len(metas) != 1:
                sys.exit(f"no file table from the elaboration of the {build} build")
            files = json.loads(metas[0].read_text())["files"]
            lines = collections.defaultdict(set)
            text = output.read_text()
            for file_id, line in re.findall(r'"loc": ?"([a-z]+),(\d+):', text):
                if file_id in files:
                    lines[files[file_id]["filename"]].add(int(line))
            result[build] = lines
    return result


# Candidates. A line is eligible when it holds one whole statement (an
# assignment, a return or an if header), occurs once in its file, is
# elaborated in at least one build and takes an operator from the list.
# Declarations, generate headers, loops and system tasks are left out.

def candidates(root):
    elaborated = elaborated_lines(root)
    found = []
    units = sorted(path for path in (root / "rtl").glob("dmn_*.sv")
                   if path.stem not in EXCLUDED_UNITS)
    for path in units:
        relative = path.relative_to(root).as_posix()
        lines = path.read_text().splitlines()
        code = strip_comments(lines)
        counts = collections.Counter(line.strip() for line in lines)
        function_name = None
        previous_end = True
        for number, (line, text) in enumerate(zip(lines, code), 1):
            text = text.strip()
            if not text:
                continue
            starts = previous_end
            previous_end = ends_statement(text)
            declared = re.match(r"^function\b.*?(\w+)\s*\(", text)
            if declared:
                function_name = declared.group(1)
            if text.startswith("endfunction"):
                function_name = None
            if not starts or not re.match(r"^[A-Za-z_]", text) or not balanced(text):
                continue
            if DECLARATION.match(text) and not re.match(r"^end\s+else\s+if\b", text):
                continue
            if SYSTEM_TASK.search(text) or counts[line.strip()] != 1:
                continue
            in_small = number in elaborated["small"].get(relative, set())
            in_full = number in elaborated["full"].get(relative, set())
            if not (in_small or in_full):
                continue
            condition = split_if(text)
            if condition:
                if re.search(r"begin\s*:", text):
                    continue
                region = condition
                driven = text[condition[0]:condition[1]]
                is_if = True
            else:
                span = assignment_span(text)
                if not span:
                    continue
                region = (span[0], len(text) - 1)
                driven = span[1] if span[1] is not None else function_name or ""
                is_if = False
            operator, new_code = pick_operator(relative, line.strip(), region, is_if)
            if operator is None:
                continue
            if not line.strip().startswith(text):
                continue
            comment = line.strip()[len(text):]
            found.append({
                "file": relative,
                "line": number,
                "old": line.strip(),
                "new": new_code + comment,
                "unit": path.stem,
                "class": classify(driven),
                "operator": operator,
                "full_only": in_full and not in_small,
            })
    return found


def classify(driven):
    # Only the driven name counts, not its index expressions
    base = re.sub(r"\[[^\]]*\]", "", driven)
    words = set()
    for name in re.findall(r"[A-Za-z_]\w*", base):
        words.update(word.lower() for word in name.split("_") if word)
    if words & CONTROL_WORDS or any(word.endswith(CONTROL_SUFFIXES) for word in words):
        return "control"
    return "datapath"


# Catching test: the test most likely to reach the line, by unit and the
# words in the line. Lines that only the full build elaborates go to a perf
# test, because every other top-level test runs the small build.

ENGINE_UNITS = {"dmn_add_select", "dmn_adder_tree", "dmn_sum_tree", "dmn_mult_pipe",
                "dmn_mac_lane", "dmn_mac_array", "dmn_row_bcast", "dmn_lane_role",
                "dmn_tri_mem", "dmn_token_pipe", "dmn_engine", "dmn_sequencer",
                "dmn_ram_1rw", "dmn_ram_1r1w"}


def catching_test(row):
    unit = row["unit"]
    text = row["old"].lower()
    control = row["class"] == "control"
    if row["full_only"]:
        return "perf_access_l128"
    if unit in ("dmn_scalar", "dmn_divider", "dmn_multiplier"):
        return "scalar_full"
    if unit in ENGINE_UNITS:
        if "flush" in text or "abort" in text:
            return "abort_mid_sweep"
        if control and unit == "dmn_sequencer":
            return "back_to_back"
        return "bitexact_k64_l16_a"
    if unit in ("dmn_axi_dma", "dmn_axi_dma_rd", "dmn_axi_dma_wr", "dmn_fifo"):
        return "axi_dma"
    if unit == "dmn_regs":
        return "registers"
    if unit == "dmn_reset_sync":
        return "reset_mid_traffic"
    if unit == "dmn_job_ctrl":
        if "abort" in text:
            return "abort_mid_sweep"
        if "cq" in text or "cpl" in text:
            return "cq_full"
        if "ring" in text or "wrap" in text or "head" in text:
            return "ring_wrap"
        if "err" in text:
            return "bus_error_descriptor"
        return "back_to_back"
    if unit == "dmn_sig_store":
        if "err" in text:
            return "bus_error_old_tag"
        return "signature_reuse"
    if unit == "dmn_cov_loader":
        if "err" in text:
            return "bus_error_sigma_y"
        if "abort" in text or "flush" in text:
            return "abort_mid_load"
        return "bitexact_k64_l12" if control else "bitexact_k64_l16_a"
    if unit == "dmn_result_writer":
        if "err" in text:
            return "bus_error_results"
        if "list" in text or "overflow" in text or control:
            return "corner_list_overflow"
        return "bitexact_k64_l16_a"
    return "back_to_back"


# Draw

def random_source(seed, path, size=1 << 20):
    with open(path, "wb") as handle:
        block = 0
        written = 0
        while written < size:
            chunk = hashlib.sha256(f"{seed}/{block}".encode()).digest()
            handle.write(chunk)
            written += len(chunk)
            block += 1


def shuffled(keys, seed):
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "random"
        random_source(seed, source)
        completed = subprocess.run(["shuf", f"--random-source={source}"],
                                   input="\n".join(keys) + "\n", capture_output=True,
                                   text=True, check=True)
    return completed.stdout.splitlines()


def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", action="store_true",
                        help="print the eligible lines and draw nothing")
    parser.add_argument("--add", type=int, default=0,
                        help="append this many rows per class to an existing table")
    parser.add_argument("--add-control", type=int, help="rows of control logic to append")
    parser.add_argument("--add-datapath", type=int, help="rows of datapath logic to append")
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--table", default=str(TABLE))
    options = parser.parse_args()

    pool = candidates(ROOT)
    if options.list:
        for row in pool:
            flag = " full-only" if row["full_only"] else ""
            print(f"{row['class']:8} {row['file']}:{row['line']} [{row['operator']}]{flag} "
                  f"{row['old']}  =>  {row['new']}  -> {catching_test(row)}")
        counts = collections.Counter(row["class"] for row in pool)
        print(f"{len(pool)} eligible lines: {dict(counts)}")
        return 0

    table = Path(options.table)
    existing = read_table(table) if table.exists() else []
    adding = {"control": options.add, "datapath": options.add}
    if options.add_control is not None:
        adding["control"] = options.add_control
    if options.add_datapath is not None:
        adding["datapath"] = options.add_datapath
    if existing and not any(adding.values()):
        sys.exit(f"{table} exists; a later draw only adds rows (--add)")
    if any(adding.values()) and not existing:
        sys.exit("--add needs an existing table")
    wanted = adding if existing else {"control": PER_CLASS, "datapath": PER_CLASS}
    taken = {(row["file"], row["old"]) for row in existing}

    by_key = {f"{row['file']}:{row['line']}": row for row in pool}
    order = shuffled(sorted(by_key, key=lambda key: (key.split(":")[0],
                                                     int(key.split(":")[1]))), options.seed)
    drawn = []
    for kind in ("control", "datapath"):
        picked = [by_key[key] for key in order if by_key[key]["class"] == kind
                  and (by_key[key]["file"], by_key[key]["old"]) not in taken][:wanted[kind]]
        if len(picked) < wanted[kind]:
            sys.exit(f"only {len(picked)} eligible {kind} lines left")
        drawn += picked

    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    lines = [] if existing else [HEADER.rstrip("\n"), "\t".join(COLUMNS)]
    for row in drawn:
        fields = [f"M{next_id:02d}", row["file"], row["old"], row["new"], row["unit"],
                  row["class"], catching_test(row), row["operator"], ""]
        if any("\t" in field for field in fields):
            sys.exit(f"tab in {row['file']}:{row['line']}")
        lines.append("\t".join(fields))
        next_id += 1
    with open(table, "a") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{len(drawn)} rows written to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
