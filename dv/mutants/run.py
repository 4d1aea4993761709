#!/usr/bin/env python3
"""Run every mutant of the mutant table against its test, each in a copy of the tree.

A mutant is killed when its test fails and the testbench, a checker or a
bus model has reported. A copy that does not elaborate, or a line that is no
longer in its file, is left out of the score. A wall-clock time-out, or a
simulator stop before the testbench reported anything, is no kill. The
simulator commands come from the environment as for dv/run_tests.py.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
PROVED = "equivalent, proved by eqy"
COLUMNS = ["id", "file", "old", "new", "unit", "class", "test", "operator", "waiver"]
TOP = "dmn_top_covariance"
TOP_LIST = "rtl/dmn_top_covariance.f"
WAIVERS_MAX = 2

# Wall-clock limit of one mutant run: a multiple of the unmutated run, at least
# the floor, so that a slow but live simulation is not cut short
TIMEOUT_FACTOR = 10
TIMEOUT_FLOOR = 300

# Lines that only the testbench, its checkers and bus models print. A failed
# run without any of them is no kill: the simulator stopped before them.
TESTBENCH_OUTPUT = re.compile(
    r"^(TEST (PASSED|FAILED)|\d+ passed, \d+ failed|PASS |FAIL |ERROR \[|MEASURE )"
    r"|\b(tb|dmn)_\w+: |\bwatchdog\b", re.MULTILINE)
UNIT_COUNT = re.compile(r"^([A-Za-z_]+: )?[1-9][0-9]* passed, 0 failed$")


def read_table(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) < len(COLUMNS) - 1:
            raise ValueError(f"{path}: short row {fields[0]}")
        rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def unit_runs(root):
    """Unit runs of the Makefile: name -> (bench, build, generator, plusargs)."""
    text = os.environ.get("UNIT_RUNS")
    if not text:
        makefile = (root / "Makefile").read_text()
        match = re.search(r"^define UNIT_RUNS\n(.*?)^endef", makefile, re.MULTILINE | re.DOTALL)
        if not match:
            raise ValueError("no UNIT_RUNS in the Makefile")
        text = match.group(1)
    runs = {}
    for line in text.splitlines():
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 5 or not fields[0]:
            continue
        runs[fields[0]] = tuple(fields[1:])
    return runs


def top_tests(root):
    tests = {}
    for line in (root / "dv" / "tests" / "tests.txt").read_text().splitlines():
        fields = [field.strip() for field in line.split("|")]
        if line.strip().startswith("#") or len(fields) != 6:
            continue
        tests[fields[0]] = fields[1].split(",")[0].strip()
    return tests


def copy_tree(source, target, skip):
    def ignore(folder, names):
        ignored = {name for name in names if name in (".git", "__pycache__")}
        for name in names:
            path = (Path(folder) / name).resolve()
            if path in skip:
                ignored.add(name)
        return ignored

    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(source, target, ignore=ignore, symlinks=True)


def run_command(command, log, cwd, timeout, env=None):
    """Exit status of command, or None after a wall-clock time-out."""
    with open(log, "a") as handle:
        handle.write(f"$ {command}\n")
        handle.flush()
        process = subprocess.Popen(command, shell=True, cwd=cwd, stdout=handle,
                                   stderr=subprocess.STDOUT, env=env, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"wall-clock time-out after {timeout} s\n")
            return None


def fill(template, **fields):
    text = template
    for key, value in fields.items():
        text = text.replace("{" + key + "}", str(value))
    return text


def builds(tree, build, log):
    defines = "-D DMN_SMALL " if build == "small" else ""
    command = f"slang --quiet --top {TOP} {defines}-f {TOP_LIST}"
    return run_command(command, log, tree, 600) == 0


def run_test(tree, test, folder, timeout, context):
    """Outcome of one test in one tree: pass, fail, no-run, timeout or error."""
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "mutant.log"
    if test in context["top"]:
        output = folder / "out"
        command = (f"{shlex.quote(sys.executable)} dv/run_tests.py --list dv/tests/tests.txt "
                   f"--only {shlex.quote('^' + re.escape(test) + '$')} "
                   f"--build-dir {shlex.quote(str(output))} -j 1")
        status = run_command(command, log, tree, timeout)
        if status is None:
            return "timeout", ""
        text = log.read_text(errors="replace")
        counts = re.findall(r"^(\d+) passed, (\d+) failed$", text, re.MULTILINE)
        if not counts:
            return "error", "no closing count from the test runner"
        passed, failed = (int(value) for value in counts[-1])
        if status == 0 and passed == 1 and failed == 0:
            return "pass", ""
        sim_log = output / test / "run.log"
        sim_text = sim_log.read_text(errors="replace") if sim_log.exists() else ""
        reason = next((line for line in text.splitlines() if line.startswith("FAIL ")), "")
        if "job generator failed" in reason:
            return "error", reason
        if not TESTBENCH_OUTPUT.search(sim_text):
            return "no-run", reason
        return "fail", reason

    bench, build, generator, plusargs = context["units"][test]
    output = (folder / "unit").resolve()
    output.mkdir(parents=True, exist_ok=True)
    files = output / "files.f"
    lines = ["+define+DMN_SMALL"] if build == "small" else []
    lines += (tree / "dv" / "unit" / f"{bench}.f").read_text().split()
    files.write_text("\n".join(lines) + "\n")
    generator = generator.replace("{out}", str(output))
    plusargs = plusargs.replace("{out}", str(output))
    if generator.strip():
        status = run_command(f"{shlex.quote(sys.executable)} {generator}",
                             output / "vectors.log", tree, timeout)
        if status != 0:
            return "error", "vector generator failed"
    sim_run = os.environ.get("DMN_SIM_RUN", "")
    if not sim_run:
        return "error", "DMN_SIM_RUN is not set"
    command = fill(sim_run, filelist=files, top=bench, seed=1, plusargs=plusargs, build=output)
    sim_log = output / "sim.log"
    status = run_command(command, sim_log, tree, timeout)
    if status is None:
        return "timeout", ""
    text = sim_log.read_text(errors="replace")
    tail = text.splitlines()[-20:]
    if status == 0 and any(UNIT_COUNT.match(line) for line in tail):
        return "pass", ""
    counts = [line for line in tail if re.search(r"\d+ passed, \d+ failed", line)]
    reason = counts[-1] if counts else f"simulator exit status {status}"
    if not TESTBENCH_OUTPUT.search(text):
        return "no-run", reason
    return "fail", reason


def test_build(test, context):
    if test in context["top"]:
        return context["top"][test]
    return context["units"][test][1]


def run_baseline(test, snapshot, build_dir, context):
    started = time.time()
    outcome, reason = run_test(snapshot, test, build_dir / "baseline" / test, 3600, context)
    return outcome, reason, time.time() - started


def mutate(text, row):
    """The text with the row's one old line replaced, its line index and the match count."""
    lines = text.splitlines(keepends=True)
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if len(matches) != 1:
        return None, None, len(matches)
    index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    ending = "\n" if lines[index].endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    return "".join(lines), index, 1


def run_mutant(row, snapshot, build_dir, context, timeout):
    started = time.time()
    folder = build_dir / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    tree = folder / "tree"
    copy_tree(snapshot, tree, set())
    path = tree / row["file"]
    if not path.exists():
        return "line gone", "file gone", time.time() - started
    mutated, index, matches = mutate(path.read_text(), row)
    if mutated is None:
        return "line gone", f"{matches} matches", time.time() - started
    path.write_text(mutated)
    (folder / "line.txt").write_text(f"{row['file']}:{index + 1}\n- {row['old']}\n+ {row['new']}\n")

    build = test_build(row["test"], context)
    if not builds(tree, build, folder / "build.log"):
        return "no-build", "elaboration failed", time.time() - started
    outcome, reason = run_test(tree, row["test"], folder, timeout, context)
    elapsed = time.time() - started
    if outcome == "pass":
        return "survived", "", elapsed
    if outcome == "fail":
        return "killed", reason, elapsed
    if outcome == "no-run":
        return "no-run", f"the simulator stopped before the testbench reported: {reason}", elapsed
    return outcome, reason, elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--build-dir", default="build/mutants")
    parser.add_argument("--only", action="append", default=[], help="mutant id to run")
    parser.add_argument("-j", "--jobs", type=int, default=1, help="parallel mutants, at most 2")
    options = parser.parse_args()

    started = time.time()
    rows = read_table(options.table)
    if options.only:
        rows = [row for row in rows if row["id"] in options.only]
    if not rows:
        print("no mutants selected")
        print("0 passed, 1 failed")
        return 1
    table = read_table(options.table)
    proved_rows = [row for row in table if row["waiver"].strip().startswith(PROVED)]
    waived_rows = [row for row in table
                   if row["waiver"].strip() and row not in proved_rows]

    build_dir = Path(options.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    snapshot = build_dir / "snapshot"
    copy_tree(ROOT, snapshot, {(ROOT / "build").resolve(), build_dir})
    context = {"top": top_tests(snapshot), "units": unit_runs(snapshot)}
    unknown = sorted({row["test"] for row in rows} - set(context["top"]) - set(context["units"]))
    if unknown:
        print(f"unknown tests in the table: {', '.join(unknown)}")
        print("0 passed, 1 failed")
        return 1

    # Unmutated tree: it must elaborate, and a test must pass on it before
    # it can kill
    workers = max(1, min(options.jobs, 2))
    tests = sorted({row["test"] for row in rows})
    elaborates = {}
    for build in sorted({test_build(test, context) for test in tests}):
        elaborates[build] = builds(snapshot, build, build_dir / f"unmutated_{build}.log")
        print(f"unmutated {build} build: {'elaborates' if elaborates[build] else 'does not elaborate'}")
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        baseline = dict(zip(tests, pool.map(
            lambda test: run_baseline(test, snapshot, build_dir, context), tests)))
    for test in tests:
        outcome, reason, elapsed = baseline[test]
        print(f"unmutated {test}: {outcome} in {elapsed:.0f} s {reason}".rstrip())

    def one(row):
        outcome, reason, elapsed = baseline[row["test"]]
        if not elaborates[test_build(row["test"], context)]:
            return "error", "the unmutated tree does not elaborate", 0.0
        if outcome != "pass":
            return "error", f"{row['test']} fails without the mutant", 0.0
        timeout = max(TIMEOUT_FLOOR, int(TIMEOUT_FACTOR * elapsed))
        try:
            result = run_mutant(row, snapshot, build_dir, context, timeout)
        except Exception as error:  # a crash of this script fails the mutant
            result = ("error", f"runner error: {error}", 0.0)
        print(f"  {row['id']} {result[0]}", file=sys.stderr, flush=True)
        return result

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        results = list(pool.map(one, rows))

    counts = {}
    failed = 0
    for row, (outcome, reason, elapsed) in zip(rows, results):
        waiver = row["waiver"].strip()
        note = f" [waived: {waiver}]" if waiver and outcome == "survived" else ""
        detail = f": {reason}" if reason else ""
        print(f"{row['id']} {outcome} ({row['test']}, {row['file']}, {row['class']}, "
              f"{elapsed:.0f} s){detail}{note}")
        counts[outcome] = counts.get(outcome, 0) + 1
        if outcome in ("survived", "timeout", "no-run", "error") and not note:
            failed += 1
    summary = ", ".join(f"{name} {counts[name]}" for name in sorted(counts))
    scored = len(rows) - counts.get("no-build", 0) - counts.get("line gone", 0)
    print(f"{summary}; {scored} scored; {len(waived_rows)} waived in the table; "
          f"{time.time() - started:.0f} s")
    if len(waived_rows) > WAIVERS_MAX:
        print(f"more than {WAIVERS_MAX} waivers in the table")
        failed += 1

    # Survivors claimed equivalent are proved again on every run
    for row in proved_rows:
        if options.only and row["id"] not in options.only:
            continue
        if not prove_equivalent(row, snapshot, build_dir):
            print(f"{row['id']} equivalence not proved")
            failed += 1
        else:
            print(f"{row['id']} equivalence proved by eqy")
    print(f"{counts.get('killed', 0)} passed, {failed} failed")
    return 1 if failed else 0


def prove_equivalent(row, snapshot, build_dir):
    """Runs the row's eqy proof of the mutated file against the product."""
    folder = build_dir / "eqy" / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    config = snapshot / "dv" / "mutants" / "eqy" / f"{row['id']}.eqy"
    if not config.exists():
        return False
    for path in (config.parent).glob("*.sv"):
        shutil.copy(path, folder / path.name)
    shutil.copy(snapshot / "rtl" / "dmn_pkg.sv", folder / "dmn_pkg.sv")
    source = (snapshot / row["file"]).read_text()
    mutated, _, _ = mutate(source, row)
    if mutated is None:
        return False
    (folder / "gold.sv").write_text(source)
    (folder / "gate.sv").write_text(mutated)
    shutil.copy(config, folder / config.name)
    log = folder / "eqy.log"
    with open(log, "w") as handle:
        status = subprocess.run(["eqy", "-f", config.name], cwd=folder, stdout=handle,
                                stderr=subprocess.STDOUT, timeout=1800).returncode
    return status == 0 and "DONE (PASS" in log.read_text(errors="replace")


if __name__ == "__main__":
    sys.exit(main())
