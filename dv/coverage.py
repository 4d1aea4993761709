#!/usr/bin/env python3
"""Line, branch and cover-point coverage of both tops under Verilator.

Runs the tests and unit runs of a coverage plan on images built once each,
merges their coverage data per top and reports it.
"""

import argparse
import concurrent.futures
import functools
import os
import re
import shlex
import sys
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402
from job_slots import JobSlots  # noqa: E402

ROOT = run_tests.ROOT
TOPS = {"covariance": "dv/tests/tests.txt", "sample": "dv/tests/tests_sample.txt"}
UNIT_PASS = re.compile(r"^([A-Za-z_]+: )?[1-9][0-9]* passed, 0 failed$", re.MULTILINE)
RECORD = re.compile(r"^C '(.*)' (\d+)$")
BRANCH_ARMS = ("if", "else", "elsif", "case", "cond_then", "cond_else")


# Plan and unit runs

def parse_plan(path):
    """Lines of 'covariance NAME', 'sample NAME' or 'unit NAME'."""
    plan = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) != 2 or words[0] not in ("covariance", "sample", "unit"):
            raise ValueError(f"{path}:{number}: expected 'covariance|sample|unit NAME'")
        plan.append((words[0], words[1]))
    return plan


def parse_unit_runs(text):
    runs = {}
    for line in text.splitlines():
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 5 or not fields[0]:
            continue
        name, bench, build, generator, plusargs = fields
        runs[name] = {"bench": bench, "build": build, "generator": generator,
                      "plusargs": plusargs}
    return runs


def list_entries(path):
    return [entry for entry in (ROOT / path).read_text().split()]


def unit_tops(bench):
    """Tops whose file list holds every RTL file of a unit testbench."""
    design = {entry for entry in list_entries(f"dv/unit/{bench}.f") if entry.startswith("rtl/")}
    tops = []
    for variant, (top, top_list, _) in run_tests.TOPS.items():
        if design <= set(list_entries(top_list)):
            tops.append(variant)
    return tops


def unit_filelist(bench, build):
    lines = {"small": ["+define+DMN_SMALL"], "one": ["+define+DMN_ONE_CONTEXT"]}.get(build, [])
    for entry in list_entries(f"dv/unit/{bench}.f"):
        lines.append(entry if entry.startswith("+") else str(ROOT / entry))
    return lines


# Build and run

def run_unit(name, run, image, build_dir):
    folder = build_dir / "unit" / name
    folder.mkdir(parents=True, exist_ok=True)
    for stale in folder.glob("*"):
        if stale.is_file():
            stale.unlink()
    log = folder / "sim.log"
    started = time.time()
    generator = run["generator"].replace("{out}", str(folder))
    if generator.strip():
        command = " ".join([shlex.quote(sys.executable)] +
                           [shlex.quote(word) for word in shlex.split(generator)])
        if run_tests.run(command, folder / "vectors.log", ROOT, 3600) != 0:
            return "fail", "vector generator failed", time.time() - started
    plusargs = run["plusargs"].replace("{out}", str(folder))
    command = run_tests.fill(os.environ["DMN_SIM_RUN"], build=image, top=run["bench"], seed=1,
                             plusargs=plusargs, folder=folder, filelist="")
    status = run_tests.run(command, log, ROOT, run_tests.RUN_TIMEOUT)
    text = log.read_text(errors="replace")
    tail = "\n".join(text.splitlines()[-20:])
    if status == 0 and UNIT_PASS.search(tail):
        return "pass", "", time.time() - started
    return "fail", run_tests.first_error(text) or f"exit status {status}", time.time() - started


def build_and_run(plan, build_dir, image_dir, jobs):
    """Returns the coverage files of each top and the number of failures."""
    unit_runs = parse_unit_runs(os.environ.get("UNIT_RUNS", ""))
    tests = {variant: {test.name: test for test in run_tests.parse_list(ROOT / path)}
             for variant, path in TOPS.items()}
    selected = []
    for kind, name in plan:
        if kind == "unit":
            if name not in unit_runs:
                raise ValueError(f"unit run {name} is not in UNIT_RUNS")
            selected.append(("unit", unit_runs[name] | {"name": name}))
        else:
            if name not in tests[kind]:
                raise ValueError(f"test {name} is not in {TOPS[kind]}")
            selected.append((kind, tests[kind][name]))

    # One image per top and build, and one per unit bench and build
    # Unit benches may have a compile command of their own
    templates = {"top": os.environ["DMN_SIM_COMPILE"],
                 "unit": os.environ.get("DMN_SIM_UNIT_COMPILE") or os.environ["DMN_SIM_COMPILE"]}

    def folder_of(key):
        template = templates["unit" if key.startswith("unit-") else "top"]
        return run_tests.image_folder(image_dir, key, template), template

    images = {}
    runs = defaultdict(list)
    for kind, item in selected:
        if kind == "unit":
            key = f"unit-{item['bench']}-{item['build']}"
            if key not in images:
                images[key] = (unit_filelist(item["bench"], item["build"]), item["bench"])
        else:
            key = item.target
            if key not in images:
                probe = run_tests.Test(f"sim-{key}", item.build, 1, [], [], "", False, 0,
                                       item.variant)
                images[key] = (run_tests.filelist_lines(probe), run_tests.TOP)
        runs[key].append((kind, item))
    threads = max(1, -(-jobs // max(1, len(images))))
    slots = JobSlots(jobs)

    def build(key):
        lines, top = images[key]
        folder, template = folder_of(key)
        started = time.time()
        status, kept = run_tests.build_image(template, lines, top, folder, slots, threads)
        return status, kept, time.time() - started

    # The testbench images take longest, so they start first. The runs of each
    # image start as soon as it is built, the longest first.
    generator = ROOT / "dv" / "model" / "gen_job.py"
    failures = 0
    data = defaultdict(list)
    results = {}
    pending = {}
    order = sorted(images, key=lambda key: key.startswith("unit-"))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs + len(images)) as pool:
        builds = {pool.submit(build, key): key for key in order}
        for future in concurrent.futures.as_completed(builds):
            key = builds[future]
            folder = folder_of(key)[0]
            status, kept, elapsed = future.result()
            if status != 0:
                failures += 1
                print(f"FAIL build {key} (see {folder}/compile.log)", flush=True)
                for kind, item in runs[key]:
                    label = f"unit {item['name']}" if kind == "unit" else f"{kind} {item.name}"
                    results[label] = ("fail", "image not built", 0.0)
                continue
            print(f"{'KEPT' if kept else 'BUILT'} {key} ({elapsed:.0f} s)", flush=True)
            ordered = sorted(runs[key], key=lambda run: (0,) if run[0] == "unit"
                             else run_tests.expected_length(run[1]))
            for kind, item in ordered:
                if kind == "unit":
                    label = f"unit {item['name']}"
                    task = pool.submit(slots.run, run_unit, item["name"], item, folder, build_dir)
                    pending[task] = (label, build_dir / "unit" / item["name"],
                                     unit_tops(item["bench"]))
                else:
                    label = f"{kind} {item.name}"
                    compiled = {item.target: folder / "files.f"}
                    task = pool.submit(slots.run, run_tests.run_test, item, build_dir, compiled,
                                       generator)
                    pending[task] = (label, build_dir / item.name, [item.variant])
        for future in concurrent.futures.as_completed(pending):
            label, folder, tops = pending[future]
            try:
                outcome = future.result()
            except Exception as error:  # a crash of the runner fails the run
                outcome = ("fail", f"runner error: {error}", [], 0.0)
            results[label] = (outcome[0], outcome[1], outcome[-1])
            print(f"{'done' if outcome[0] == 'pass' else 'FAIL'} {label} ({outcome[-1]:.0f} s)",
                  flush=True)
            dat = folder / "coverage.dat"
            if outcome[0] == "pass":
                if dat.exists():
                    for top in tops:
                        data[top].append(dat)
                else:
                    results[label] = ("fail", "no coverage data", outcome[-1])
    for label in sorted(results):
        outcome, reason, elapsed = results[label]
        if outcome == "pass":
            print(f"PASS {label} ({elapsed:.0f} s)")
        else:
            failures += 1
            print(f"FAIL {label}: {reason}")
    return data, failures


def merge(data, build_dir):
    merged = {}
    template = os.environ["COVERAGE_MERGE"]
    for top, files in sorted(data.items()):
        out = build_dir / f"{top}.dat"
        if out.exists():
            out.unlink()
        command = run_tests.fill(template, out=out,
                                 inputs=" ".join(shlex.quote(str(path)) for path in files))
        if run_tests.run(command, build_dir / "merge.log", ROOT, 3600) != 0 or not out.exists():
            raise RuntimeError(f"merge of {top} failed (see {build_dir}/merge.log)")
        merged[top] = out
    return merged


# Report

def read_records(path):
    records = []
    for number, line in enumerate(Path(path).read_text(errors="strict").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = RECORD.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = {}
        for pair in match.group(1).split("\x01")[1:]:
            key, _, value = pair.partition("\x02")
            fields[key] = value
        for key in ("f", "l", "t", "h"):
            if key not in fields:
                raise ValueError(f"{path}:{number}: record without '{key}'")
        records.append((fields, int(match.group(2))))
    return records


@functools.lru_cache(maxsize=None)
def relative(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return path


def span_lines(fields):
    lines = set()
    for part in fields.get("S", "").split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def parse_waivers(path):
    """Lines of 'FILE LINES KIND TEXT | reason'.

    LINES is one line or FIRST-LAST, KIND is line, branch or all, and TEXT
    must still stand on the first line, so a waiver fails once its lines move.
    """
    waivers = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        head, bar, reason = raw.partition("|")
        words = head.split(None, 3)
        if not bar or not reason.strip() or len(words) != 4 or \
                words[2] not in ("line", "branch", "all") or \
                not re.fullmatch(r"\d+(-\d+)?", words[1]):
            raise ValueError(f"{path}:{number}: expected 'FILE LINES KIND TEXT | reason'")
        first, _, last = words[1].partition("-")
        first = int(first)
        last = int(last or first)
        source = (ROOT / words[0]).read_text().splitlines()
        if last > len(source) or words[3].strip() not in source[first - 1]:
            raise ValueError(f"{path}:{number}: {words[0]} line {first} no longer reads "
                             f"'{words[3].strip()}'")
        waivers.append({"file": words[0], "first": first, "last": last, "kind": words[2],
                        "row": number, "used": False})
    return waivers


def waived(waivers, file, line, kind):
    for waiver in waivers:
        if waiver["file"] == file and waiver["first"] <= line <= waiver["last"] and \
                waiver["kind"] in (kind, "all"):
            waiver["used"] = True
            return True
    return False


def summarize(records, design_files, waivers):
    """Per file: line and branch hit sets, over every instance and run."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    for fields, count in records:
        if fields["t"] not in ("line", "branch"):
            continue
        file = relative(fields["f"])
        if file not in design_files:
            continue
        for line in span_lines(fields) or {int(fields["l"])}:
            if waived(waivers, file, line, "line"):
                continue
            lines[file][line] = lines[file].get(line, False) or count > 0
        if fields["t"] == "branch" or fields.get("o") in BRANCH_ARMS:
            key = (int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            if waived(waivers, file, key[0], "branch"):
                continue
            branches[file][key] = branches[file].get(key, False) or count > 0
    return lines, branches


def cover_points(records):
    """User cover points and covergroup bins: hits summed over every instance."""
    points = defaultdict(int)
    for fields, count in records:
        if fields["t"] == "user":
            name = fields.get("o", "")
        elif fields["t"] == "covergroup":
            name = fields["h"]
        else:
            continue
        points[(relative(fields["f"]), int(fields["l"]), name)] += count
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def ratio(hit, total):
    text = f"{percent(hit, total):6.1f}" if total else f"{'-':>6}"
    return f"{hit:>7}/{total:<8} {text}"


def report(merged, waiver_path, target):
    failures = 0
    waivers = parse_waivers(waiver_path)
    for top, (_, top_list, _) in sorted(run_tests.TOPS.items()):
        if top not in merged:
            print(f"FAIL {top}: no coverage data")
            failures += 1
            continue
        design = {entry for entry in list_entries(top_list)
                  if entry.startswith("rtl/") and not entry.startswith("rtl/macros/")}
        records = read_records(merged[top])
        lines, branches = summarize(records, design, waivers)
        print(f"\nCoverage of {top} (rtl/ without rtl/macros/)")
        print(f"{'file':32} {'lines':>16} {'%':>6}  {'branches':>16} {'%':>6}")
        line_hit = line_total = branch_hit = branch_total = 0
        for file in sorted(design):
            hit_l = sum(lines[file].values())
            total_l = len(lines[file])
            hit_b = sum(branches[file].values())
            total_b = len(branches[file])
            line_hit += hit_l
            line_total += total_l
            branch_hit += hit_b
            branch_total += total_b
            low = "  below target" if (total_l and percent(hit_l, total_l) < target) or \
                (total_b and percent(hit_b, total_b) < target) else ""
            if total_l == 0 and total_b == 0:
                print(f"{Path(file).name:32} {'no procedural code':>16}")
                continue
            print(f"{Path(file).name:32} {ratio(hit_l, total_l)}  {ratio(hit_b, total_b)}{low}")
        line_percent = percent(line_hit, line_total)
        branch_percent = percent(branch_hit, branch_total)
        print(f"{'total ' + top:32} {ratio(line_hit, line_total)}  {ratio(branch_hit, branch_total)}")
        if line_total == 0 or branch_total == 0:
            print(f"FAIL {top}: no line or branch points in the data")
            failures += 1
        if line_percent < target or branch_percent < target:
            print(f"FAIL {top}: below {target:g}% of lines or branches")
            failures += 1

        points = cover_points(records)
        print(f"\nCover points of {top}: {len(points)}")
        for (file, line, name), hits in sorted(points.items()):
            print(f"{'MISS' if hits == 0 else 'hit '} {hits:>10} {file}:{line} {name}")
            if hits == 0:
                failures += 1
        if not points:
            print("(no cover point in the data)")

        missed = [(file, line) for file in sorted(design) for line, hit in sorted(lines[file].items())
                  if not hit]
        with open(merged[top].with_suffix(".missed.txt"), "w") as handle:
            for file, line in missed:
                handle.write(f"{file}:{line}\n")
            for file in sorted(design):
                for (line, column, kind), hit in sorted(branches[file].items()):
                    if not hit:
                        handle.write(f"{file}:{line} branch {kind} column {column}\n")
    for waiver in waivers:
        if not waiver["used"]:
            print(f"FAIL waiver in row {waiver['row']} ({waiver['file']}) matches no coverage point")
            failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--plan", default=str(ROOT / "dv" / "tests" / "coverage.txt"))
    parser.add_argument("--waivers", default=str(ROOT / "dv" / "coverage_waivers.txt"))
    parser.add_argument("--build-dir", default="build/coverage")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and branches")
    parser.add_argument("-j", "--jobs", type=int, default=1)
    parser.add_argument("--image-dir",
                        help="folder of the compiled images, which other runners may share "
                             "(the build folder when not given)")
    parser.add_argument("--report-only", action="store_true",
                        help="report the merged data of an earlier run")
    options = parser.parse_args()
    build_dir = Path(options.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)

    try:
        failures = collect_and_report(options, build_dir)
    except (OSError, ValueError, RuntimeError) as error:
        print(f"FAIL {error}")
        failures = 1
    print(f"\ncoverage: {'FAIL' if failures else 'PASS'} ({failures} failures)")
    return 1 if failures else 0


def collect_and_report(options, build_dir):
    failures = 0
    if options.report_only:
        merged = {top: build_dir / f"{top}.dat" for top in TOPS
                  if (build_dir / f"{top}.dat").exists()}
    else:
        for name in ("DMN_SIM_COMPILE", "DMN_SIM_RUN", "COVERAGE_MERGE"):
            if not os.environ.get(name):
                raise RuntimeError(f"{name} is not set")
        image_dir = Path(options.image_dir).resolve() if options.image_dir else build_dir
        data, failures = build_and_run(parse_plan(options.plan), build_dir, image_dir,
                                       options.jobs)
        merged = merge(data, build_dir)
    return failures + report(merged, options.waivers, options.target)


if __name__ == "__main__":
    sys.exit(main())
