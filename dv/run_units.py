#!/usr/bin/env python3
"""Run the unit testbench runs of the Makefile's UNIT_RUNS.

A run passes only if its vectors are written, the simulator succeeds and its
closing count, in the last 20 lines of its log, shows checks and no failure.
Every unit testbench under dv/unit needs a run.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from job_slots import JobSlots  # noqa: E402
from run_tests import ROOT, fill, run  # noqa: E402

PASSED = re.compile(r"^([A-Za-z_]+: )?[1-9][0-9]* passed, 0 failed$")
DEFINES = {"small": ["+define+DMN_SMALL"], "full1": ["+define+DMN_ONE_CONTEXT"],
           "small1": ["+define+DMN_SMALL", "+define+DMN_ONE_CONTEXT"]}


def parse_runs(text):
    runs = []
    for line in text.splitlines():
        fields = [field.strip() for field in line.split("|")]
        if len(fields) == 5 and fields[0]:
            runs.append(dict(zip(("name", "bench", "build", "generator", "plusargs"), fields)))
    return runs


def write_filelist(unit, folder):
    files = DEFINES.get(unit["build"], []) + \
        (ROOT / "dv" / "unit" / f"{unit['bench']}.f").read_text().split()
    (folder / "files.f").write_text("\n".join(files) + "\n")
    return folder / "files.f"


def run_unit(unit, build_dir, shared, timeout):
    """Whether the run passed, and its time. A run whose bench and build have a
    shared file list uses it, so that the simulator keeps one compiled image for
    all of them in that list's folder."""
    out = build_dir / unit["name"]
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    started = time.time()
    files = shared.get((unit["bench"], unit["build"])) or write_filelist(unit, out)
    generator = unit["generator"].replace("{out}", str(out))
    plusargs = unit["plusargs"].replace("{out}", str(out))
    if generator.strip():
        command = " ".join(shlex.quote(word) for word in [sys.executable] + shlex.split(generator))
        if run(command, out / "vectors.log", ROOT, 3600) != 0:
            return False, time.time() - started
    command = fill(os.environ["DMN_SIM_RUN"], filelist=files, top=unit["bench"], seed=1,
                   plusargs=plusargs, build=files.parent, folder=out)
    status = run(command, out / "sim.log", ROOT, timeout)
    tail = (out / "sim.log").read_text(errors="replace").splitlines()[-20:]
    return status == 0 and any(PASSED.match(line) for line in tail), time.time() - started


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build-dir", default="build/unit")
    parser.add_argument("-j", "--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds a run")
    options = parser.parse_args()
    if not os.environ.get("DMN_SIM_RUN") or "UNIT_RUNS" not in os.environ:
        print("FAIL unit runs: UNIT_RUNS and DMN_SIM_RUN are not set (run make test)")
        print("0 passed, 1 failed")
        return 1
    build_dir = Path(options.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    units = parse_runs(os.environ["UNIT_RUNS"])

    passed = failed = 0
    for bench in sorted(path.stem for path in (ROOT / "dv" / "unit").glob("tb_*.f")):
        if not any(unit["bench"] == bench for unit in units):
            print(f"FAIL unit {bench}: no run in UNIT_RUNS")
            failed += 1

    shared = {}
    for unit in units:
        key = (unit["bench"], unit["build"])
        if key not in shared and sum((other["bench"], other["build"]) == key for other in units) > 1:
            folder = build_dir / f"sim-{unit['bench']}-{unit['build']}"
            folder.mkdir(exist_ok=True)
            shared[key] = write_filelist(unit, folder)

    # Full-build runs take three times as long, so they start first
    order = sorted(units, key=lambda unit: not unit["build"].startswith("full"))
    slots = JobSlots(options.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = {unit["name"]: pool.submit(slots.run, run_unit, unit, build_dir, shared,
                                             options.timeout) for unit in order}
    for unit in units:
        try:
            ok, elapsed = futures[unit["name"]].result()
        except Exception as error:  # a crash of the runner fails the run
            print(f"FAIL unit {unit['name']}: runner error: {error}")
            failed += 1
            continue
        if ok:
            passed += 1
            print(f"PASS unit {unit['name']} ({elapsed:.0f} s)")
        else:
            failed += 1
            print(f"FAIL unit {unit['name']} (see {build_dir / unit['name']})")
    print(f"units: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
