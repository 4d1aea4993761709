#!/usr/bin/env python3
"""Run the top-level testbench over a test list.

Each test generates its jobs with the bit-accurate model's job generator and
then runs the simulator. The simulator commands come from the environment:
DMN_SIM_COMPILE (may be empty) and DMN_SIM_RUN, with the fields {filelist},
{top}, {seed}, {plusargs}, {build} and {folder} (the test's own folder) filled
in here. Tests marked for a
random start state add DMN_SIM_RANDOM_INIT (fields {seed} and {top}).
"""

import argparse
import collections
import concurrent.futures
import fcntl
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from job_slots import JobSlots  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
TOP = "tb_top"
TOPS = {"covariance": ("dmn_top_covariance", "rtl/dmn_top_covariance.f", []),
        "sample": ("dmn_top_sample", "rtl/dmn_top_sample.f", ["+define+DMN_SAMPLE_TOP"])}

# Memory map shared with the testbench
RING_BASE = 0x0000_1000
JOB_REGION = 0x1000_0000
JOB_STRIDE = 0x0100_0000
SIG_OFFSET = 0x0000_0000
SY_OFFSET = 0x0004_0000
LIST_OFFSET = 0x0008_0000
CONV_OFFSET = 0x000C_0000

RUN_TIMEOUT = 4 * 3600

# A file list that stands in for the top's RTL and the checkers
DESIGN_LIST = None


class Test:
    def __init__(self, name, build, seed, jobs, plusargs, known, random_init, line,
                 variant="covariance", one_context=False):
        self.name = name
        self.one_context = one_context
        self.variant = variant
        self.build = build
        self.seed = seed
        self.jobs = jobs
        self.plusargs = plusargs
        self.known = known
        self.random_init = random_init
        self.line = line

    @property
    def target(self):
        """Build, top and context count, which share one compiled image."""
        target = self.build if self.variant == "covariance" else f"{self.build}-{self.variant}"
        return f"{target}-one-context" if self.one_context else target


def parse_list(path):
    tests = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 6:
            raise ValueError(f"{path}:{number}: expected 6 fields separated by '|'")
        name, build_field, seed, jobs, plusargs, known = fields
        build_words = [word.strip() for word in build_field.split(",")]
        build = build_words[0]
        if build not in ("small", "full"):
            raise ValueError(f"{path}:{number}: build must be small or full")
        random_init = "random-init" in build_words[1:]
        variant = "sample" if "sample" in build_words[1:] else "covariance"
        one_context = "one-context" in build_words[1:]
        unknown = [word for word in build_words[1:]
                   if word not in ("random-init", "sample", "one-context")]
        if unknown:
            raise ValueError(f"{path}:{number}: unknown build option {unknown}")
        job_args = [shlex.split(job) for job in jobs.split(";")] if jobs else []
        tests.append(Test(name, build, int(seed), job_args, shlex.split(plusargs),
                          known, random_init, number, variant, one_context))
    return tests


def plusarg(plusargs, name, default):
    for arg in plusargs:
        if arg.startswith(f"+{name}="):
            return int(arg.split("=", 1)[1], 0)
    return default


def has_option(args, option):
    return any(arg == option or arg.startswith(option + "=") for arg in args)


def option_value(args, option):
    for position, arg in enumerate(args):
        if arg == option and position + 1 < len(args):
            return args[position + 1]
        if arg.startswith(option + "="):
            return arg.split("=", 1)[1]
    return None


def split_corners(args):
    """Take the runner's own --expect-corner options out of a job's arguments."""
    kept = []
    corners = []
    position = 0
    while position < len(args):
        if args[position] == "--expect-corner" and position + 1 < len(args):
            corners.append(args[position + 1])
            position += 2
            continue
        kept.append(args[position])
        position += 1
    return kept, corners


def corner_reached(info, name):
    """A corner is a key the model reports non-zero, or KEY=VALUE for an exact value."""
    if "=" in name:
        key, value = name.split("=", 1)
        return info.get(key) == value
    return info.get(name, "0") not in ("0", "", "False")


def job_arguments(test, index, ring_size):
    """Generator arguments of one job, with the addresses the testbench expects."""
    args, _ = split_corners(test.jobs[index])
    extra = ["--build", test.build]
    if test.variant != "covariance" and not has_option(args, "--variant"):
        extra += ["--variant", test.variant]
    if not has_option(args, "--seed"):
        extra += ["--seed", str(test.seed * 100 + index)]
    if has_option(args, "--desc-index"):
        ring_index = int(option_value(args, "--desc-index"), 0)
    else:
        ring_index = index % ring_size
        extra += ["--desc-index", str(ring_index)]
    if not has_option(args, "--desc-wrap"):
        extra += ["--desc-wrap", str((index // ring_size) % 2)]
    if not has_option(args, "--desc-addr"):
        extra += ["--desc-addr", hex(RING_BASE + 64 * ring_index)]
    region = JOB_REGION + JOB_STRIDE * index
    for option, offset in (("--sig-base", SIG_OFFSET), ("--sy-base", SY_OFFSET),
                           ("--list-base", LIST_OFFSET), ("--conv-base", CONV_OFFSET)):
        if not has_option(args, option):
            extra += [option, hex(region + offset)]
    if not has_option(args, "--tag"):
        extra += ["--tag", hex(0x5A00_0000 + (test.seed % 0x1000) * 0x100 + index)]
    return extra + args


def read_job_info(folder):
    info = {}
    path = folder / "job.txt"
    for line in path.read_text().splitlines():
        if "=" in line:
            key, value = line.split("=", 1)
            info[key.strip()] = value.strip()
    return info


def count_pending_writes(folder):
    """Updates whose fused pass has a non-zero rank-1 term, from the model's trace.

    The term left by update u is applied in update u + 1 of the same job. It is
    non-zero when u was not rejected and its g is non-zero.
    """
    path = folder / "trace.txt"
    lines = [line for line in path.read_text().splitlines() if line.strip()]
    header = None
    rows = []
    for line in lines:
        words = line.replace(",", " ").split()
        if header is None and line.lstrip().startswith("#"):
            header = line.lstrip("# ").replace(",", " ").split()
            continue
        if header is None and not re.match(r"^-?\d", words[0]):
            header = words
            continue
        rows.append(words)
    if header is None or "g" not in header:
        raise ValueError(f"{path}: no header with a g column")
    g_column = header.index("g")
    rejected_column = header.index("rejected") if "rejected" in header else None
    count = 0
    pending = False
    for words in rows:
        if pending:
            count += 1
        g_value = int(words[g_column], 0)
        rejected = rejected_column is not None and words[rejected_column] not in ("-", "0")
        pending = g_value != 0 and not rejected
    return count


def filelist(test, folder):
    path = folder / "files.f"
    path.write_text("\n".join(filelist_lines(test)) + "\n")
    return path


def filelist_lines(test):
    lines = []
    if test.build == "small":
        lines.append("+define+DMN_SMALL")
    if test.one_context:
        lines.append("+define+DMN_ONE_CONTEXT")
    lines += TOPS[test.variant][2]
    checkers = sorted((ROOT / "dv" / "checkers").glob("*.sv"))
    if DESIGN_LIST:
        # A netlist has none of the modules that the binds and the probes
        # reach into, so only the checkers that the testbench places itself
        if not DESIGN_LIST.exists():
            raise FileNotFoundError(f"{DESIGN_LIST} is missing")
        lines.append("+define+DMN_TB_NO_PROBES")
        lines += DESIGN_LIST.read_text().split()
        checkers = [path for path in checkers
                    if not re.search(r"^\s*bind\s", path.read_text(), re.MULTILINE)]
    else:
        path = ROOT / TOPS[test.variant][1]
        if not path.exists():
            raise FileNotFoundError(f"{TOPS[test.variant][1]} is missing")
        for entry in path.read_text().split():
            lines.append(str(ROOT / entry) if not entry.startswith("+") else entry)
    lines += [str(path) for path in checkers]
    for entry in (ROOT / "dv" / "tb" / "tb_top.f").read_text().split():
        if entry.startswith("+incdir+"):
            lines.append("+incdir+" + str(ROOT / entry[len("+incdir+"):]))
        else:
            lines.append(str(ROOT / entry))
    for line in lines:
        if not line.startswith("+") and not Path(line).exists():
            raise FileNotFoundError(f"{line} is missing")
    return lines


def sources_digest(lines, command):
    """Digest of every file that an image is built from: the file list's entries, the
    files of its include folders and the other files that the command names."""
    paths = []
    for entry in lines:
        if entry.startswith("+incdir+"):
            paths += sorted(path for path in Path(entry[len("+incdir+"):]).glob("*")
                            if path.is_file())
        elif not entry.startswith("+"):
            paths.append(Path(entry))
    paths += [ROOT / word for word in shlex.split(command)
              if (ROOT / word).is_file() and not word.endswith(".f")]
    digest = hashlib.sha256()
    for path in paths:
        digest.update(str(path).encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()


def image_folder(image_dir, key, template):
    """Folder of one image. Its name holds a digest of the compile command, so that
    runners with the same command share the image and others keep their own."""
    return image_dir / f"{key}-{hashlib.sha256(template.encode()).hexdigest()[:10]}"


def build_image(template, lines, top, folder, slots, threads=1):
    """Compiles one image into its folder, or keeps the image there when the same
    command built it from the same sources. Returns the exit status and whether the
    image was kept.

    The folder is locked while the image is built, so that a runner that needs the
    same image waits for the one that builds it. It takes a job slot only once it
    holds the lock, to avoid idling a slot while it waits."""
    folder.mkdir(parents=True, exist_ok=True)
    files = folder / "files.f"
    text = "\n".join(lines) + "\n"
    command = fill(template, filelist=files, top=top, build=folder, seed=1, plusargs="")
    with open(folder / "lock", "w") as lock:
        try:
            fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
        except BlockingIOError:
            # Another runner builds the image, and our own slot would idle meanwhile
            lent = slots.lend()
            try:
                fcntl.flock(lock, fcntl.LOCK_EX)
            finally:
                if lent:
                    slots.reclaim()
        stamp = folder / "stamp"
        expected = command + "\n" + sources_digest(lines, command) + "\n"
        if stamp.exists() and stamp.read_text() == expected and files.exists() \
                and files.read_text() == text:
            return 0, True
        if stamp.exists():
            stamp.unlink()
        files.write_text(text)
        log = folder / "compile.log"
        if log.exists():
            log.unlink()
        status = slots.run(run, command.replace("{threads}", str(threads)), log, ROOT, 3600)
        if status == 0:
            stamp.write_text(expected)
        return status, False


# A log keeps the first LOG_HEAD and the last LOG_TAIL bytes of a command's output,
# so that a fault that prints in every cycle cannot fill the disk
LOG_HEAD = 16 << 20
LOG_TAIL = 4 << 20


def run_logged(command, log, cwd, timeout):
    """Exit status of the command, or None after a wall-clock time-out, which kills its
    process group. The output is appended to the log, cut in the middle past
    LOG_HEAD + LOG_TAIL bytes with a line that says how much was left out."""
    with open(log, "ab") as handle:
        handle.write(f"$ {command}\n".encode())
        handle.flush()
        process = subprocess.Popen(command, shell=True, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        tail = collections.deque()
        kept = {"head": 0, "tail": 0, "left out": 0}

        def drain():
            for chunk in iter(lambda: process.stdout.read(1 << 16), b""):
                room = LOG_HEAD - kept["head"]
                if room > 0:
                    handle.write(chunk[:room])
                    kept["head"] += min(room, len(chunk))
                    chunk = chunk[room:]
                if chunk:
                    tail.append(chunk)
                    kept["tail"] += len(chunk)
                    while kept["tail"] - len(tail[0]) >= LOG_TAIL:
                        kept["tail"] -= len(tail[0])
                        kept["left out"] += len(tail.popleft())

        reader = threading.Thread(target=drain)
        reader.start()
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
        reader.join()
        process.stdout.close()
        if kept["left out"]:
            handle.write(f"\n[{kept['left out']} bytes of output left out here]\n".encode())
        handle.write(b"".join(tail))
        if status is None:
            handle.write(f"wall-clock time-out after {timeout} s\n".encode())
    return status


def run(command, log, cwd, timeout):
    """Exit status, or 124 after a wall-clock time-out."""
    status = run_logged(command, log, cwd, timeout)
    return 124 if status is None else status


def fill(template, **fields):
    text = template
    for key, value in fields.items():
        text = text.replace("{" + key + "}", str(value))
    return text


def generate_stream(test, folder, log):
    """Jobs and plan of a random job stream; returns the number of jobs, 0 on failure."""
    command = " ".join(shlex.quote(part) for part in
                       [sys.executable, str(ROOT / "dv" / "model" / "gen_stream.py")] +
                       test.jobs[0][1:] + ["--build", test.build, "--seed", str(test.seed),
                                           "--variant", test.variant, "--out", str(folder)])
    if run(command, log, ROOT, 3600) != 0:
        return 0
    try:
        words = (folder / "stream.txt").read_text().split()
        return int(words[words.index("jobs") + 1])
    except (OSError, ValueError, IndexError):
        return 0


def run_test(test, build_dir, compiled, generator):
    folder = build_dir / test.name
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    log = folder / "run.log"
    started = time.time()

    # Jobs from the model
    ring_size = plusarg(test.plusargs, "RING_SIZE", 16)
    extra_plusargs = []
    job_count = len(test.jobs)
    stream = bool(test.jobs) and test.jobs[0][:1] == ["stream"]
    if stream:
        job_count = generate_stream(test, folder, log)
        if job_count <= 0:
            return "fail", "stream generator failed", [], time.time() - started
    for index in range(0 if stream else len(test.jobs)):
        job_folder = folder / f"job{index}"
        args = job_arguments(test, index, ring_size)
        command = " ".join(shlex.quote(part) for part in
                           [sys.executable, str(generator)] + args +
                           ["--out", str(job_folder)])
        if run(command, log, ROOT, 3600) != 0:
            return "fail", "job generator failed", [], time.time() - started
        _, corners = split_corners(test.jobs[index])
        if corners:
            try:
                info = read_job_info(job_folder)
            except OSError as error:
                return "fail", f"job.txt unreadable: {error}", [], time.time() - started
            missed = [name for name in corners if not corner_reached(info, name)]
            if missed:
                return "fail", f"job {index} did not reach {', '.join(missed)}", [], \
                    time.time() - started
        if test.name.startswith("perf") or "+TEST=perf" in test.plusargs:
            try:
                extra_plusargs.append(f"+EXPECT_WRITES={count_pending_writes(job_folder)}")
            except (OSError, ValueError) as error:
                return "fail", f"trace unreadable: {error}", [], time.time() - started

    # Simulation
    sim_run = os.environ.get("DMN_SIM_RUN", "")
    if not sim_run:
        return "fail", "DMN_SIM_RUN is not set", [], time.time() - started
    try:
        files = compiled.get(test.target) or filelist(test, folder)
    except FileNotFoundError as error:
        return "fail", str(error), [], time.time() - started
    image = Path(files).parent if test.target in compiled else build_dir / f"sim-{test.target}"
    plusargs = [f"+CASE={folder}", f"+JOBS={job_count}"] + test.plusargs + extra_plusargs
    if DESIGN_LIST:
        # The Σ_y check reads the engine's write port through a probe
        plusargs.append("+SY_CHECK=0")
    command = fill(sim_run, filelist=files, top=TOP, seed=test.seed,
                   plusargs=" ".join(shlex.quote(arg) for arg in plusargs),
                   build=image, folder=folder)
    if test.random_init:
        random_init = os.environ.get("DMN_SIM_RANDOM_INIT", "")
        if not random_init:
            return "fail", "DMN_SIM_RANDOM_INIT is not set", [], time.time() - started
        command += " " + fill(random_init, seed=test.seed, top=TOPS[test.variant][0])
    idle = plusarg_text(test.plusargs, "TEST", "jobs") == "idle"
    if idle:
        command += " " + os.environ.get("DMN_SIM_VCD_ARRAYS", "")
    status = run(command, log, ROOT, RUN_TIMEOUT)
    if idle and status != 124 and count_idle_toggles(log) != 0:
        text = log.read_text(errors="replace")
        measures = re.findall(r"^MEASURE .*$", text, re.MULTILINE)
        return "fail", "idle window not measured or not quiet (see toggle_count)", measures, \
            time.time() - started
    text = log.read_text(errors="replace")
    measures = re.findall(r"^MEASURE .*$", text, re.MULTILINE)
    elapsed = time.time() - started
    if status == 124:
        return "fail", "wall-clock time-out", measures, elapsed
    if f"TEST PASSED {plusarg_text(test.plusargs, 'TEST', 'jobs')}" in text and status == 0 \
            and "TEST FAILED" not in text:
        return "pass", "", measures, elapsed
    reason = first_error(text) or f"simulator exit status {status}"
    return "fail", reason, measures, elapsed


def count_idle_toggles(log):
    """Counts the changes in the idle window the testbench dumped; 0 when there are none."""
    window = re.search(r"^MEASURE idle_window cycles=(\d+) file=(\S+)$",
                       log.read_text(errors="replace"), re.MULTILINE)
    if not window:
        with open(log, "a") as handle:
            handle.write("toggle_count: the testbench reported no idle window\n")
        return 1
    command = " ".join(shlex.quote(part) for part in
                       [sys.executable, str(ROOT / "dv" / "toggle_count.py"),
                        "--vcd", window.group(2), "--cycles", window.group(1)])
    return run(command, log, ROOT, 3600)


def plusarg_text(plusargs, name, default):
    for arg in plusargs:
        if arg.startswith(f"+{name}="):
            return arg.split("=", 1)[1]
    return default


def first_error(text):
    for line in text.splitlines():
        if re.search(r"error|TEST FAILED|fatal", line, re.IGNORECASE) and \
                not line.startswith("$ "):
            return line.strip()[:200]
    return ""


def expected_length(test):
    """Sort key that puts the longest tests first: full-build tests take minutes,
    streams and lists of several jobs longer than one small job."""
    stream = bool(test.jobs) and test.jobs[0][:1] == ["stream"]
    return test.build != "full", not stream, -len(test.jobs)


def compile_builds(tests, build_dir, image_dir, slots, jobs):
    """One file list for each target that has more than one test, in the folder of its
    image, so that its tests share one compiled image. With a separate compile step
    the targets' images are compiled side by side; the simulator of record keeps its
    compiled image in that folder by itself."""
    compiled = {}
    failures = []
    targets = {}
    for test in tests:
        targets.setdefault(test.target, []).append(test)
    template = os.environ.get("DMN_SIM_COMPILE", "").strip()
    if not template:
        for target, members in targets.items():
            if len(members) > 1:
                folder = build_dir / f"sim-{target}"
                folder.mkdir(parents=True, exist_ok=True)
                try:
                    compiled[target] = filelist(members[0], folder)
                except FileNotFoundError:
                    pass  # each test then fails with the missing file
        return compiled, failures

    def compile_target(target):
        first = targets[target][0]
        probe = Test(f"sim-{target}", first.build, 1, [], [], "", False, 0, first.variant,
                     first.one_context)
        folder = image_folder(image_dir, target, template) if image_dir \
            else build_dir / f"sim-{target}"
        try:
            lines = filelist_lines(probe)
        except FileNotFoundError as error:
            print(f"FAIL compile {target}: {error}", flush=True)
            return folder / "files.f", 1, False
        status, kept = build_image(template, lines, TOP, folder, slots,
                                   max(1, jobs // len(targets)))
        return folder / "files.f", status, kept

    with concurrent.futures.ThreadPoolExecutor(max_workers=len(targets)) as pool:
        results = dict(zip(sorted(targets), pool.map(compile_target, sorted(targets))))
    for target, (files, status, kept) in sorted(results.items()):
        if status != 0:
            failures.append(target)
        elif kept:
            print(f"image of {target} kept from an earlier build ({files.parent})", flush=True)
        compiled[target] = files
    return compiled, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", default=str(ROOT / "dv" / "tests" / "tests.txt"))
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--only", action="append", default=[],
                        help="run only tests whose name matches this pattern")
    parser.add_argument("-j", "--jobs", type=int, default=1, help="parallel tests")
    parser.add_argument("--generator", default=str(ROOT / "dv" / "model" / "gen_job.py"),
                        help="job generator")
    parser.add_argument("--design-list",
                        help="file list of a netlist with its cell and macro models, "
                             "run in place of the RTL without checkers or probes")
    parser.add_argument("--image-dir",
                        help="folder of compiled images shared with other runners, "
                             "for a simulator with a separate compile step")
    options = parser.parse_args()
    if options.design_list:
        global DESIGN_LIST
        DESIGN_LIST = Path(options.design_list).resolve()

    build_dir = Path(options.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    tests = parse_list(options.list)
    if options.only:
        tests = [test for test in tests
                 if any(re.search(pattern, test.name) for pattern in options.only)]
    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1

    slots = JobSlots(options.jobs)
    image_dir = Path(options.image_dir).resolve() if options.image_dir else None
    compiled, compile_failures = compile_builds(tests, build_dir, image_dir, slots, options.jobs)
    passed = 0
    failed = 0
    results = {}
    runnable = []
    for test in tests:
        if test.target in compile_failures:
            results[test.name] = ("fail", "compile failed", [], 0.0)
        else:
            runnable.append(test)
    workers = max(1, options.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {pool.submit(slots.run, run_test, test, build_dir, compiled,
                               Path(options.generator)): test
                   for test in sorted(runnable, key=expected_length)}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            try:
                results[test.name] = future.result()
            except Exception as error:  # a crash of the runner itself fails the test
                results[test.name] = ("fail", f"runner error: {error}", [], 0.0)

    for test in tests:
        outcome, reason, measures, elapsed = results[test.name]
        label = f"{test.name} ({test.target}, seed {test.seed}, {elapsed:.0f} s)"
        if outcome == "pass":
            passed += 1
            note = " (listed as a known issue; it can be taken off the list)" if test.known else ""
            print(f"PASS {label}{note}")
        elif test.known:
            print(f"KNOWN ISSUE {label}: {reason} [{test.known}]")
        else:
            failed += 1
            print(f"FAIL {label}: {reason}")
        for measure in measures:
            print(f"    {measure}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
