#!/usr/bin/env python3
"""Writes a random stream of detection jobs and the events the testbench applies to them."""

import os

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import argparse
import sys

import numpy as np

import dmn_model
import gen_job

# Memory map shared with the testbench: the descriptor ring, then one region
# a job and one a signature set
RING_BASE = 0x0000_1000
JOB_REGION = 0x1000_0000
JOB_STRIDE = 0x0008_0000
SY_OFFSET = 0x0001_0000
LIST_OFFSET = 0x0005_0000
CONV_OFFSET = 0x0006_0000
SET_REGION = 0x8000_0000
SET_STRIDE = 0x0001_0000

GAMMA_MAX = (1 << 39) - 1

# Bus errors: channel, AXI ID and the most bursts of that ID to let pass first
ERROR_KINDS = (("read", 0, 0), ("read", 1, 3), ("read", 2, 4), ("write", 0, 3))


def illegal_values(build, num_users, sig_len, users=None):
    """Descriptor fields just outside their legal values, as (field, value).

    With users given (jobs with several signatures per user) the list capacity
    is counted in users, and illegal log2 S values join the catalogue.
    """
    spec = dmn_model.BUILDS[build]
    short_pitch = (4 * sig_len - 1) // 16 * 16
    odd_pitch = 4 * sig_len if sig_len % 4 else 4 * sig_len + 4
    extra = []
    if users is not None:
        extra = [("log2_sigs", 4), ("log2_sigs", 128), ("log2_sigs", 255)]
    return extra + [
        ("num_users", spec.k_min // 2), ("num_users", spec.k_min - 1),
        ("num_users", spec.k_min + 1), ("num_users", spec.k_max - 1),
        ("num_users", spec.k_max + 1), ("num_users", spec.k_max * 2),
        ("sig_len", spec.l_min - 1), ("sig_len", spec.l_max + 1),
        ("sweep_limit", 0),
        ("num_antennas", 15), ("num_antennas", 257),
        ("inv_sigma2", 0),
        ("sig_base", 16), ("sy_base", 8), ("list_base", 8), ("conv_base", 4),
        ("sy_pitch", short_pitch), ("sy_pitch", odd_pitch),
        ("list_capacity", (num_users if users is None else users) + 1),
        ("sample_shift", 8),
        ("exit_threshold", 1 << 39), ("exit_threshold", 1 << 63),
        ("decision_threshold", 1 << 39), ("decision_threshold", 1 << 63),
    ]


def parse_arguments(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", choices=sorted(dmn_model.BUILDS), default="small")
    parser.add_argument("--variant", choices=("covariance", "sample"), default="covariance")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=40)
    parser.add_argument("--ring", type=int, help="ring size, random 2-8 if not given")
    parser.add_argument("--cq", type=int, help="completion-queue size, random 1-8 if not given")
    parser.add_argument("--window", type=int, help="jobs in flight, random up to the ring size")
    parser.add_argument("--max-users", type=int, default=256)
    parser.add_argument("--min-len", type=int, default=0,
                        help="shortest L, the build's least if below it")
    parser.add_argument("--max-len", type=int, default=16)
    parser.add_argument("--max-sweeps", type=int, default=6)
    parser.add_argument("--abort-rate", type=float, default=0.12)
    parser.add_argument("--error-rate", type=float, default=0.10)
    parser.add_argument("--halt-rate", type=float, default=0.03)
    parser.add_argument("--param-rate", type=float, default=0.06)
    parser.add_argument("--hold-rate", type=float, default=0.2)
    parser.add_argument("--stall-max", type=int, default=40)
    parser.add_argument("--reuse-rate", type=float, default=0.4,
                        help="share of jobs that take an earlier signature set")
    parser.add_argument("--error-kinds", choices=("any", "record", "own"), default="any",
                        help="record: bus errors only on one record write of the job, "
                             "so that they fail that job alone with two jobs in flight; "
                             "own: on one kind of the job's own transfers, named in the plan")
    parser.add_argument("--random-sigs", action="store_true",
                        help="draw S, the signatures per user, for every job from 1, 2, 4 "
                             "and 8, and add illegal log2 S to the parameter errors")
    parser.add_argument("--frame-error-rate", type=float, default=0.0,
                        help="sample variant: share of frames with an early tlast or "
                             "extra beats; such a job runs alone")
    return parser.parse_args(argv)


def update_cycles(build, sig_len):
    """Rough cycles of one coordinate update, for the abort delays only."""
    return 3 * sig_len + 20 if build == "small" else sig_len + 90


def pick_set(rng, args, spec, sets):
    """A signature set: (seed, K, L, tag, base). Reuse keeps the seed, K and L,
    so the chips in memory are the same."""
    if sets and rng.random() < args.reuse_rate:
        chosen = sets[int(rng.integers(len(sets)))]
        choice = rng.random()
        if choice < 0.15:
            # same chips under another tag: must reload
            chosen = dict(chosen, tag=0x5E70_0000 + len(sets) * 16 + int(rng.integers(1, 16)))
        elif choice < 0.25:
            # same tag and base with another L: must reload, and the chips change
            lengths = [length for length in range(max(spec.l_min, args.min_len),
                                                  min(spec.l_max, args.max_len) + 1)
                       if length != chosen["L"]]
            chosen["L"] = int(rng.choice(lengths))
        return chosen, False
    k_values = [k for k in (64, 128, 256, 512, 1024, 2048)
                if spec.k_min <= k <= min(spec.k_max, args.max_users)]
    sig_len = int(rng.integers(max(spec.l_min, args.min_len), min(spec.l_max, args.max_len) + 1))
    chosen = {
        "seed": args.seed * 1000 + len(sets),
        "K": int(rng.choice(k_values)),
        "L": sig_len,
        "tag": 0x5E70_0000 + len(sets) * 16,
        "base": SET_REGION + SET_STRIDE * len(sets),
    }
    sets.append(chosen)
    return chosen, True


def job_arguments(rng, args, index, ring, chosen, spec):
    num_users = chosen["K"]
    sig_len = chosen["L"]
    slot = index % ring
    region = JOB_REGION + JOB_STRIDE * index
    sweeps = int(rng.integers(1, args.max_sweeps + 1))
    pitch = (4 * sig_len + 15) // 16 * 16 + 16 * int(rng.integers(0, 4))
    num_antennas = int(rng.integers(16, 257))
    job = ["--build", args.build, "--seed", str(chosen["seed"]),
           "--desc-index", str(slot), "--desc-wrap", str((index // ring) % 2),
           "--desc-addr", hex(RING_BASE + 64 * slot),
           "--sig-base", hex(chosen["base"]), "--sig-tag", hex(chosen["tag"]),
           "--sy-base", hex(region + SY_OFFSET), "--pitch", str(pitch),
           "--list-base", hex(region + LIST_OFFSET), "--conv-base", hex(region + CONV_OFFSET),
           "--tag", hex(0x5D00_0000 + (args.seed % 256) * 0x10000 + index),
           "--K", str(num_users), "--L", str(sig_len),
           "--M", str(num_antennas),
           "--activity", f"{rng.uniform(0.0, 0.35):.3f}",
           "--snr", f"{rng.uniform(5.0, 15.0):.2f}",
           "--agc-rms", f"{rng.uniform(8.0, 32.0):.2f}",
           "--no-trace"]
    if args.variant != "covariance":
        job += ["--variant", args.variant]
    if rng.random() < 0.1:
        job.append("--no-active")

    # Users of the job; S is drawn only on request, so other streams keep their draws
    users = num_users
    if args.random_sigs:
        sigs_per_user = 1 << int(rng.integers(0, 4))
        users = num_users // sigs_per_user
        job += ["--sigs-per-user", str(sigs_per_user)]

    illegal = None
    if rng.random() < args.param_rate:
        catalogue = illegal_values(args.build, num_users, sig_len,
                                   users if args.random_sigs else None)
        field, value = catalogue[int(rng.integers(len(catalogue)))]
        if field.endswith("_base"):
            default = {"sig_base": chosen["base"], "sy_base": region + SY_OFFSET,
                       "list_base": region + LIST_OFFSET, "conv_base": region + CONV_OFFSET}
            value += default[field]
        illegal = (field, value)
        job += ["--override", f"{field}={value}"]

    # Sweep limit and early exit; a job that is not run has no sweeps to probe
    choice = rng.random()
    if illegal and choice < 0.2:
        choice = 1.0
    if choice < 0.03 and num_users <= 128:
        job += ["--sweeps", "255", "--exit-from-sweep", str(int(rng.integers(1, 4)))]
    elif choice < 0.2:
        job += ["--sweeps", str(sweeps), "--exit-from-sweep", str(int(rng.integers(1, sweeps + 1))),
                "--exit-offset", str(int(rng.choice([-1, 0, 0, 1])))]
    elif choice < 0.25:
        job += ["--sweeps", str(sweeps), "--exit-threshold", hex(GAMMA_MAX)]
    elif choice < 0.35:
        job += ["--sweeps", str(sweeps), "--exit-threshold", hex(int(rng.integers(0, 1 << 32)))]
    else:
        job += ["--sweeps", str(sweeps)]

    # Decision threshold, list capacity and 1/σ²
    choice = rng.random()
    if choice < 0.05:
        job += ["--decision-threshold", "0"]
    elif choice < 0.08:
        job += ["--decision-threshold", hex(GAMMA_MAX)]
    elif choice < 0.5:
        job += ["--decision-threshold", hex(int(2 ** rng.uniform(20, 36)))]
    choice = rng.random()
    if choice < 0.15:
        job += ["--list-capacity", "0"]
    elif choice < 0.4:
        job += ["--list-capacity", str(int(rng.integers(0, users + 1)))]
    if rng.random() < 0.1:
        job += ["--override", f"inv_sigma2={int(2 ** rng.uniform(0, 32)) & 0xFFFFFFFF or 1}"]

    # A frame of the wrong length, on a job that passes its checks
    frame_error = False
    if args.variant == "sample" and args.frame_error_rate > 0 and not illegal and \
            rng.random() < args.frame_error_rate:
        frame_error = True
        if rng.random() < 0.5:
            job += ["--early-tlast", str(int(rng.integers(1, num_antennas * sig_len)))]
        else:
            job += ["--extra-beats", str(int(rng.integers(1, 40)))]
    return job, illegal, frame_error


def own_error(rng, args, info):
    """A bus error on one kind of the job's own transfers, by name. Signature
    reads may be shared, so the testbench charges them to the job that loads."""
    kinds = ["descriptor"]
    if info["status"] != "1":
        kinds.append("signatures")
        if args.variant == "covariance":
            kinds.append("sigma_y")
        if int(info["sweeps"]) > 0:
            kinds.append("record")
        if int(info["num_list"]) > 0:
            kinds.append("list")
    kind = kinds[int(rng.integers(len(kinds)))]
    if kind == "record":
        return {"error": kind, "error_id": 0, "error_skip": int(rng.integers(0, int(info["sweeps"])))}
    if kind == "list":
        return {"error": kind, "error_id": 0, "error_skip": int(rng.integers(0, int(info["num_list"])))}
    return {"error": kind, "error_id": {"descriptor": 0, "signatures": 1, "sigma_y": 2}[kind],
            "error_skip": 0}


def pick_events(rng, args, cycles, sweeps, quiet, info=None):
    """Events of one job: abort delay and stale flag, bus error, CQ hold, stalls.

    A quiet job gets no abort or error. With record errors, the error fails
    the write of one sweep's record, which the model's job reaches."""
    events = {"abort": -1, "stale": 0, "error": "none", "error_id": 0, "error_skip": 0}
    choice = 1.0 if quiet else rng.random()
    if choice < args.abort_rate:
        events["abort"] = int(rng.integers(0, int(1.3 * cycles) + 1))
        events["stale"] = int(rng.random() < 0.25)
    elif choice < args.abort_rate + args.error_rate and args.error_kinds == "own":
        events.update(own_error(rng, args, info))
    elif choice < args.abort_rate + args.error_rate and args.error_kinds == "record":
        if sweeps > 0:
            events.update(error="write", error_id=0, error_skip=int(rng.integers(0, sweeps)))
    elif choice < args.abort_rate + args.error_rate:
        channel, error_id, skip = ERROR_KINDS[int(rng.integers(len(ERROR_KINDS)))]
        events.update(error=channel, error_id=error_id, error_skip=int(rng.integers(0, skip + 1)))
    elif choice < args.abort_rate + args.error_rate + args.halt_rate:
        events.update(error="completion", error_id=1)
    events["hold"] = int(rng.integers(200, 40000)) if rng.random() < args.hold_rate else 0
    events["stall"] = int(rng.integers(0, args.stall_max + 1)) if rng.random() < 0.5 else \
        int(rng.integers(0, 11))
    events["latency"] = int(rng.integers(1, 31))
    return events


def read_info(folder):
    info = {}
    with open(os.path.join(folder, "job.txt")) as handle:
        for line in handle:
            key, _, value = line.strip().partition("=")
            info[key] = value
    return info


def main(argv=None):
    args = parse_arguments(argv)
    rng = np.random.default_rng([args.seed, 0x5E])
    spec = dmn_model.BUILDS[args.build]
    ring = args.ring or int(rng.integers(2, 9))
    window = args.window or int(rng.integers(1, ring + 1))
    # The queue fills only when it is no larger than the window
    cq_size = args.cq or int(rng.integers(1, window + 1) if rng.random() < 0.75 else
                             rng.integers(window + 1, 9))
    if not 1 <= window <= ring:
        raise SystemExit("the window must be between 1 and the ring size")
    os.makedirs(args.out, exist_ok=True)

    sets = []
    contents = {}
    lines = []
    outcomes = {}
    for index in range(args.count):
        chosen, _ = pick_set(rng, args, spec, sets)
        job, illegal, frame_error = job_arguments(rng, args, index, ring, chosen, spec)
        folder = os.path.join(args.out, f"job{index}")
        if gen_job.main(job + ["--out", folder]) != 0:
            raise SystemExit(f"job {index} could not be generated")
        info = read_info(folder)
        with open(os.path.join(folder, "args.txt"), "w") as handle:
            handle.write(" ".join(job) + "\n")
        outcomes[info["status"]] = outcomes.get(info["status"], 0) + 1

        # A set base whose chips change must not be loaded while an earlier
        # job may still read it, so the testbench drains the queue first
        content = (chosen["seed"], chosen["K"], chosen["L"])
        barrier = int(contents.get(chosen["base"], content) != content or frame_error)
        contents[chosen["base"]] = content

        cycles = 200 + 3 * chosen["K"] + chosen["K"] * max(1, int(info["sweeps"])) * \
            update_cycles(args.build, chosen["L"])
        events = pick_events(rng, args, cycles, int(info["sweeps"]), frame_error, info)
        lines.append(f"job {index} stall {events['stall']} latency {events['latency']} "
                     f"hold {events['hold']} abort {events['abort']} stale {events['stale']} "
                     f"error {events['error']} {events['error_id']} {events['error_skip']} "
                     f"barrier {barrier}\n")
        comment = f"# job {index}: K={chosen['K']} L={chosen['L']} sweeps={info['sweeps']} " \
                  f"status={info['status']} flags={info['flags']}"
        if args.random_sigs:
            comment += f" S={info['sigs_per_user']}"
        if illegal:
            comment += f" {illegal[0]}={illegal[1]:#x}"
        if frame_error:
            comment += " frame_error"
        lines.append(comment + "\n")

    with open(os.path.join(args.out, "stream.txt"), "w") as plan:
        plan.write(f"stream jobs {args.count} ring {ring} cq {cq_size} window {window}\n")
        plan.writelines(lines)
    print(f"{args.count} jobs, ring {ring}, queue {cq_size}, window {window}, {len(sets)} "
          f"signature sets, status counts {dict(sorted(outcomes.items()))}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
