#!/usr/bin/env python3
"""Run every row of the mutant table on its own copy of the tree, against its test.

A mutant is killed when its test fails after the testbench, a checker or a
bus model has reported, as a cycle watchdog does. A wall-clock time-out, or a
simulator stop before the testbench reported, is no kill. A row whose line is
gone or whose copy does not build is not scored. The unit runs and the
simulator commands come from the environment, which make mutants sets.
"""

import argparse
import collections
import concurrent.futures
import os
import re
import shutil
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from job_slots import JobSlots  # noqa: E402
from run_tests import fill, parse_list, run_logged  # noqa: E402

COLUMNS = ["id", "file", "old", "new", "unit", "class", "test", "operator", "waiver"]
PROVED = "equivalent, proved by eqy"
WAIVERS_MAX = 2

# Only the testbench, its checkers and bus models print these
TESTBENCH_OUTPUT = re.compile(
    r"^(TEST (PASSED|FAILED)|\d+ passed, \d+ failed|PASS |FAIL |ERROR \[|MEASURE )"
    r"|\b(tb|dmn)_\w+: |\bwatchdog\b", re.MULTILINE)
UNIT_PASSED = re.compile(r"([A-Za-z_]+: )?[1-9][0-9]* passed, 0 failed")


def run(command, log, cwd, timeout):
    """Exit status of the command, or None after a wall-clock time-out. The log is cut
    in the middle as the test runner cuts its own."""
    return run_logged(command, log, cwd, timeout)


def copy_tree(source, target, skip=()):
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(source, target, symlinks=True, ignore=lambda folder, names: {
        name for name in names
        if name in (".git", "__pycache__") or (Path(folder) / name).resolve() in skip})


def apply(text, row):
    """The text with the row's old line replaced, or None unless it occurs exactly once."""
    lines = text.splitlines(keepends=True)
    found = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if len(found) != 1:
        return None
    line = lines[found[0]]
    indent = line[:len(line) - len(line.lstrip())]
    lines[found[0]] = indent + row["new"] + "\n" * line.endswith("\n")
    return "".join(lines)


def defines(build):
    """Macros of a build as the Makefile names it: small or full, with a 1 for one context."""
    return ["DMN_SMALL"] * build.startswith("small") + ["DMN_ONE_CONTEXT"] * build.endswith("1")


def builds(tree, build, log, file=None):
    """Whether every top whose file list names the file (or every top) elaborates."""
    macros = "".join(f"-D {macro} " for macro in defines(build))
    return all(run(f"slang --quiet --top {top.stem} {macros}-f rtl/{top.name}", log, tree, 600) == 0
               for top in sorted((tree / "rtl").glob("dmn_top_*.f"))
               if file is None or file in top.read_text().split())


def run_test(tree, test, folder, timeout, units, lists):
    """pass, fail, no-run, timeout or error, with a reason."""
    folder.mkdir(parents=True, exist_ok=True)
    if test in units:
        bench, build, generator, plusargs = (field.replace("{out}", str(folder))
                                             for field in units[test])
        files = [f"+define+{macro}" for macro in defines(build)] + \
            (tree / "dv" / "unit" / f"{bench}.f").read_text().split()
        (folder / "files.f").write_text("\n".join(files) + "\n")
        if generator.strip() and \
                run(f"{sys.executable} {generator}", folder / "vectors.log", tree, timeout) != 0:
            return "error", "vector generator failed"
        log = folder / "sim.log"
        status = run(fill(os.environ["DMN_SIM_RUN"], filelist=folder / "files.f", top=bench,
                          seed=1, plusargs=plusargs, build=folder), log, tree, timeout)
        output = log.read_text(errors="replace")
        tail = output.splitlines()[-20:]
        passed = status == 0 and any(UNIT_PASSED.fullmatch(line) for line in tail)
        counts = [line for line in tail if re.search(r"\d+ passed, \d+ failed", line)]
        reason = counts[-1] if counts else f"simulator exit status {status}"
    else:
        log = folder / "runner.log"
        status = run(f"{sys.executable} dv/run_tests.py --list {lists[test]} --only '^{test}$' "
                     f"--build-dir {folder} -j 1", log, tree, timeout)
        summary = log.read_text(errors="replace")
        counts = re.findall(r"^(\d+) passed, (\d+) failed$", summary, re.MULTILINE)
        simulation = folder / test / "run.log"
        output = simulation.read_text(errors="replace") if simulation.exists() else ""
        passed = status == 0 and counts[-1:] == [("1", "0")]
        reason = next((line for line in summary.splitlines() if line.startswith("FAIL ")), "")
        if status is not None and (not counts or "job generator failed" in reason):
            return "error", reason or "no closing count from the test runner"
    if status is None:
        return "timeout", f"no result after {timeout} s"
    if passed:
        return "pass", ""
    return ("fail", reason) if TESTBENCH_OUTPUT.search(output) else \
        ("no-run", f"the simulator stopped before the testbench reported: {reason}")


def prove(row, snapshot, folder, jobs):
    """Runs the row's eqy proof of its mutated file against the product."""
    config = snapshot / "dv" / "mutants" / "eqy" / f"{row['id']}.eqy"
    source = (snapshot / row["file"]).read_text()
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    if not config.exists():
        return False
    # The other RTL files come along, for proofs that read a unit's submodules
    for path in [config, *(snapshot / "rtl").glob("dmn_*.sv"), *config.parent.glob("*.sv")]:
        if path.name != Path(row["file"]).name:
            shutil.copy(path, folder)
    (folder / "gold.sv").write_text(source)
    (folder / "gate.sv").write_text(apply(source, row))
    status = run(f"eqy -f -j {jobs} {config.name}", folder / "eqy.log", folder, 1800)
    return status == 0 and "DONE (PASS" in (folder / "eqy.log").read_text(errors="replace")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "mutants.tsv")
    parser.add_argument("--build-dir", type=Path, default=Path("build/mutants"))
    parser.add_argument("--only", action="append", default=[], help="mutant id to run")
    parser.add_argument("-j", "--jobs", type=int, default=1, help="mutants run in parallel")
    options = parser.parse_args()
    started = time.time()

    table = [dict(zip(COLUMNS, line.split("\t") + [""]))
             for line in options.table.read_text().splitlines()
             if line and not line.startswith(("#", "id\t"))]
    rows = [row for row in table if not options.only or row["id"] in options.only]
    waived = [row for row in table if row["waiver"] and not row["waiver"].startswith(PROVED)]
    build_dir = options.build_dir.resolve()
    snapshot = build_dir / "snapshot"
    # The whole build folder stays out, since other steps may write it meanwhile
    copy_tree(ROOT, snapshot, {(ROOT / "build").resolve(), build_dir, build_dir.parent})

    # Unit runs of the Makefile and top-level tests, with their builds and lists
    if "UNIT_RUNS" not in os.environ or "DMN_SIM_RUN" not in os.environ:
        sys.exit("UNIT_RUNS and the simulator commands are not set: run make mutants")
    units = {}
    for line in os.environ["UNIT_RUNS"].splitlines():
        fields = [field.strip() for field in line.split("|")]
        if len(fields) == 5 and fields[0]:
            units[fields[0]] = fields[1:]
    build_of = {name: fields[1] for name, fields in units.items()}
    lists = {}
    for path in sorted((snapshot / "dv" / "tests").glob("tests*.txt")):
        for test in parse_list(path):
            build_of[test.name] = test.build + "1" * test.one_context
            lists[test.name] = path.relative_to(snapshot).as_posix()

    # Each test must build and pass on the product before it can kill
    tests = sorted({row["test"] for row in rows} & set(build_of))
    elaborates = {build: builds(snapshot, build, build_dir / f"product_{build}.log")
                  for build in {build_of[test] for test in tests}}

    def product_run(test):
        begun = time.time()
        outcome, reason = run_test(snapshot, test, build_dir / "product" / test, 3600, units,
                                   lists)
        return outcome, reason, time.time() - begun

    product = {}

    def mutant(row):
        """Outcome and reason of one row."""
        test = row["test"]
        path = snapshot / row["file"]
        if test not in build_of:
            return "error", f"no test named {test}"
        if product[test][0] != "pass" or not elaborates[build_of[test]]:
            return "error", f"{test} does not build or pass on the product"
        mutated = apply(path.read_text(), row) if path.exists() else None
        if mutated is None:
            return "line gone", "" if path.exists() else "file gone"
        folder = build_dir / row["id"]
        copy_tree(snapshot, folder / "tree")
        (folder / "tree" / row["file"]).write_text(mutated)
        if not builds(folder / "tree", build_of[test], folder / "build.log", row["file"]):
            return "no-build", ""
        # Ten times the product's run, at least 300 s, so that a slow machine is no time-out
        timeout = max(300, int(10 * product[test][2]))
        outcome, reason = run_test(folder / "tree", test, folder / "run", timeout, units, lists)
        return {"pass": "survived", "fail": "killed"}.get(outcome, outcome), reason

    def proof(row):
        begun = time.time()
        try:
            return prove(row, snapshot, build_dir / "eqy" / row["id"], 1), time.time() - begun
        except OSError:
            return False, time.time() - begun

    def timed(row):
        """Outcome, reason and time of one row, then its proof where it claims one."""
        begun = time.time()
        try:
            outcome, reason = mutant(row)
        except Exception as error:  # a crash of the runner fails the mutant
            outcome, reason = "error", f"runner error: {error!r}"
        print(f"  {row['id']} {outcome}", file=sys.stderr, flush=True)
        elapsed = time.time() - begun
        claimed = row["waiver"].startswith(PROVED) and outcome in ("survived", "killed")
        return outcome, reason, elapsed, proof(row) if claimed else None

    # Every row starts as soon as its test has passed on the product, and its
    # proof, one solver process, right after it. Tests with the most rows run
    # first, so that the most rows can start early.
    rows_of = collections.defaultdict(list)
    for index, row in enumerate(rows):
        rows_of[row["test"]].append(index)
    slots = JobSlots(options.jobs)
    pending = {}
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        runs = {pool.submit(slots.run, product_run, test): test
                for test in sorted(tests, key=lambda test: -len(rows_of[test]))}
        for test in set(rows_of) - set(tests):
            for index in rows_of[test]:
                pending[index] = pool.submit(slots.run, timed, rows[index])
        for future in concurrent.futures.as_completed(runs):
            test = runs[future]
            product[test] = future.result()
            for index in rows_of[test]:
                pending[index] = pool.submit(slots.run, timed, rows[index])
        for test in tests:
            outcome, reason, elapsed = product[test]
            built = "" if elaborates[build_of[test]] else ", does not build"
            print(f"product {test} ({build_of[test]} build{built}): {outcome} in {elapsed:.0f} s "
                  f"{reason}".rstrip(), flush=True)
        outcomes = [pending[index].result() for index in range(len(rows))]
    results = [outcome[:3] for outcome in outcomes]

    # A kill passes. A survivor fails unless it is waived or proved equivalent.
    counts = collections.Counter(outcome for outcome, _, _ in results)
    failed = int(len(waived) > WAIVERS_MAX)
    for row, (outcome, reason, elapsed) in zip(rows, results):
        waiver = row["waiver"] if outcome == "survived" else ""
        print(f"{row['id']} {outcome} ({row['test']}, {row['file']}, {row['class']}, "
              f"{elapsed:.0f} s)" + (f": {reason}" if reason else "")
              + (f" [waived: {waiver}]" if waiver else ""))
        failed += outcome in ("survived", "timeout", "no-run", "error") and not waiver

    claimed = [(row, outcome[3]) for row, outcome in zip(rows, outcomes) if outcome[3]]
    for row, (proved, elapsed) in claimed:
        print(f"{row['id']} equivalence {'proved' if proved else 'not proved'} by eqy "
              f"({elapsed:.0f} s)")
        failed += not proved
    scored = len(rows) - counts["no-build"] - counts["line gone"]
    print(", ".join(f"{name} {counts[name]}" for name in sorted(counts))
          + f"; {scored} scored; {len(waived)} waived in the table, at most {WAIVERS_MAX}; "
          f"{time.time() - started:.0f} s")
    print(f"{counts['killed']} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
