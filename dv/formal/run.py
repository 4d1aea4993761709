#!/usr/bin/env python3
"""Run every SymbiYosys task under dv/formal side by side.

A task passes only if its status file says PASS. A failed, undecided,
errored or timed-out task fails the run, and so does a task that leaves no
status.
"""

import argparse
import concurrent.futures
import os
import signal
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
from job_slots import JobSlots  # noqa: E402

# Tasks that took a minute or more, slowest first. They start ahead of the
# rest, which follow in name order, so that no long task starts late.
SLOW_TASKS = [
    "dmn_list_scan:entry_bounded",
    "dmn_list_scan:control_depth32",
    "dmn_list_scan:control",
    "dmn_cov_builder:cover",
    "dmn_list_scan:entry_s8",
    "dmn_engine_isolation:cover",
    "dmn_axi_dma_rd:last",
    "dmn_job_ctrl_contexts:cover",
    "dmn_job_ctrl:bound_cover",
    "dmn_job_ctrl:cover",
    "dmn_job_ctrl_contexts:bound_cover",
    "dmn_axi_dma_rd_contexts:client",
    "dmn_axi_dma_wr_contexts:client",
    "dmn_stream_rx:two",
    "dmn_stream_rx:two_end",
    "dmn_list_scan:cover",
    "dmn_stream_rx:one",
    "dmn_list_scan:entry_s4",
]


def tasks_of(sby):
    listing = subprocess.run(["sby", "--dumptasks", sby.name], cwd=HERE, check=True,
                             capture_output=True, text=True).stdout.split()
    return listing or [None]


def option(sby, task, name):
    """Value of one [options] entry as the task sees it, or None."""
    command = ["sby", "--dumpcfg", sby.name] + ([task] if task else [])
    text = subprocess.run(command, cwd=HERE, check=True, capture_output=True,
                          text=True).stdout
    section = None
    for line in text.splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
        elif section == "[options]" and line.split()[:1] == [name]:
            return line.split()[1]
    return None


def descendants(pid):
    """Every process below pid. sby starts its solvers in process groups of
    their own, so a time-out must find them one by one."""
    children = {}
    for entry in Path("/proc").iterdir():
        if entry.name.isdigit():
            try:
                fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
            except OSError:
                continue
            children.setdefault(int(fields[1]), []).append(int(entry.name))
    found = []
    pending = [pid]
    while pending:
        for child in children.get(pending.pop(), []):
            found.append(child)
            pending.append(child)
    return found


def run_task(sby, task, build, timeout):
    name = sby.stem + (f":{task}" if task else "")
    workdir = build / (f"{sby.stem}_{task}" if task else sby.stem)
    command = ["sby", "-f", "-d", str(workdir), sby.name] + ([task] if task else [])
    mode = option(sby, task, "mode") or "?"
    depth = option(sby, task, "depth")
    kind = f"bmc, depth {depth or 20}" if mode == "bmc" else mode
    # Yosys's ABC can hang under a long TMPDIR when TERM is unset
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()
    log = build / f"{name.replace(':', '_')}.log"
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=HERE, env=env, stdout=out,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        # wait4 gives the CPU time of sby and of every solver it waited for
        while True:
            pid, wait_status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                status_file = workdir / "status"
                status = status_file.read_text().split()[0] if status_file.exists() \
                    else "NO_STATUS"
                break
            if time.monotonic() - start > timeout:
                for pid in [process.pid] + descendants(process.pid):
                    try:
                        os.kill(pid, signal.SIGKILL)
                    except ProcessLookupError:
                        pass
                # The killed solvers are no longer sby's children, so their time is unknown
                _, wait_status, usage = os.wait4(process.pid, 0)
                status = "TIMEOUT"
                break
            time.sleep(0.5)
        process.returncode = os.waitstatus_to_exitcode(wait_status)
    seconds = time.monotonic() - start
    cpu = None if status == "TIMEOUT" else usage.ru_utime + usage.ru_stime
    return name, status, kind, seconds, cpu, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default="build/formal")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900, help="seconds a task")
    parser.add_argument("--only", default="", help="run the .sby files whose name holds this")
    args = parser.parse_args()

    build = Path(args.build_dir).resolve()
    build.mkdir(parents=True, exist_ok=True)
    jobs = [(sby, task) for sby in sorted(HERE.glob("*.sby")) if args.only in sby.stem
            for task in tasks_of(sby)]
    rank = {name: position for position, name in enumerate(SLOW_TASKS)}
    jobs.sort(key=lambda job: rank.get(job[0].stem + (f":{job[1]}" if job[1] else ""),
                                       len(rank)))
    if not jobs:
        print("FAIL formal: no .sby file found")
        return 1

    passed = failed = 0
    start = time.monotonic()
    slots = JobSlots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(slots.run, run_task, sby, task, build, args.timeout)
                   for sby, task in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, status, kind, seconds, cpu, log = future.result()
            if status == "PASS":
                passed += 1
                print(f"PASS formal {name} ({kind}, {seconds:.0f} s, {cpu:.0f} s CPU)",
                      flush=True)
            else:
                failed += 1
                cpu_text = "" if cpu is None else f", {cpu:.0f} s CPU"
                print(f"FAIL formal {name}: {status} ({kind}, {seconds:.0f} s{cpu_text}, "
                      f"see {log})", flush=True)
    print(f"formal: {passed} passed, {failed} failed in {time.monotonic() - start:.0f} s")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
