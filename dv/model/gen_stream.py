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
import scenario
import stream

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


# AP-record fields and AP-word values just outside their legal values; the
# Σ_y base is an offset from the AP's own
AP_ILLEGAL = (("weight", 0), ("weight", 0x8001), ("num_antennas", 15), ("num_antennas", 257),
              ("inv_sigma2", 0), ("sample_shift", 8), ("sy_base", 8), ("sy_pitch", 16),
              ("ap_word_b", 5), ("ap_word_b", 0), ("beta_base", 8))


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
    parser.add_argument("--random-aps", action="store_true",
                        help="make about half the jobs cell-free, drawing B, the cluster "
                             "sizes and the weights, and add AP-record and AP-word errors "
                             "to the parameter errors")
    parser.add_argument("--max-aps", type=int, default=dmn_model.NBANKS,
                        help="largest B that --random-aps draws in a sample stream")
    parser.add_argument("--frame-error-rate", type=float, default=0.0,
                        help="sample variant: share of frames with an early tlast or "
                             "extra beats; such a job runs alone")
    parser.add_argument("--job", action="append", default=[], metavar="KIND:KEY=VALUE,...",
                        help="a listed job in place of the random stream, in ring order; "
                             "KIND is ordinary or cellfree (keys in cellfree_job)")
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

    # Cell-free jobs are drawn only on request, so other streams keep their draws
    num_aps = 0
    if args.random_aps and rng.random() < 0.5:
        num_aps = int(rng.integers(1, dmn_model.NBANKS + 1))
        job += ["--aps", str(num_aps), "--cluster-min", str(int(rng.integers(0, 2))),
                "--weights", str(rng.choice(["antennas", "random", "one"]))]

    illegal = None
    if num_aps and rng.random() < args.param_rate / 2:
        field, value = AP_ILLEGAL[int(rng.integers(len(AP_ILLEGAL)))]
        ap = int(rng.integers(num_aps))
        if field == "ap_word_b":
            job += ["--ap-word-b", str(value)]
        elif field == "beta_base":
            job += ["--beta-base", hex(region + CONV_OFFSET + 0x11008)]
        else:
            if field in ("sy_base", "sy_pitch"):
                value += {"sy_base": region + SY_OFFSET + 0x10000 * ap, "sy_pitch": 0}[field]
            job += ["--ap-override", f"{ap}:{field}={value}"]
        illegal = (f"ap{ap}_{field}", value)
    elif rng.random() < args.param_rate:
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


# Cell-free jobs: AP table and β table inside the job's region, and each
# AP's Σ_y area (written in the covariance variant only)
AP_TABLE_OFFSET = 0x0000_0100
BETA_OFFSET = 0x0000_1000
AP_SY_STRIDE = 0x0000_8000
STATUS_STREAM_ERROR = 4


def parse_job_spec(text):
    kind, _, rest = text.partition(":")
    if kind not in ("ordinary", "cellfree"):
        raise SystemExit(f"--job {text}: the kind is ordinary or cellfree")
    keys = {}
    for item in filter(None, rest.split(",")):
        key, _, value = item.partition("=")
        keys[key] = value
    return kind, keys


def set_of(number, keys):
    """Signature set of a listed job: base and tag of set number N."""
    return {"base": SET_REGION + SET_STRIDE * number, "tag": 0x5E70_0000 + 16 * number,
            "K": int(keys.get("K", 64)), "L": int(keys.get("L", 16))}


def read_image(path):
    memory = dmn_model.Memory()
    with open(path) as image:
        for line in image:
            address, value = line.split()
            memory.write(int(address, 16), int(value, 16).to_bytes(16, "little"))
    return memory


def ordinary_listed_job(args, keys, index, ring, folder, sets):
    """An ordinary job of a listed stream, written by the job generator with AP word 0."""
    number = int(keys.get("set", index))
    chosen = set_of(number, keys)
    region = JOB_REGION + JOB_STRIDE * index
    # The seed draws the chips, so jobs on one set share it
    seed = int(keys.get("seed", args.seed * 1000 + number))
    job = ["--build", args.build, "--seed", str(seed), "--variant", args.variant,
           "--desc-index", str(index % ring), "--desc-wrap", str((index // ring) % 2),
           "--desc-addr", hex(RING_BASE + 64 * (index % ring)),
           "--sig-base", hex(chosen["base"]), "--sig-tag", hex(chosen["tag"]),
           "--sy-base", hex(region + SY_OFFSET), "--list-base", hex(region + LIST_OFFSET),
           "--conv-base", hex(region + CONV_OFFSET),
           "--tag", hex(0x5D00_0000 + (args.seed % 256) * 0x10000 + index),
           "--K", str(chosen["K"]), "--L", str(chosen["L"]), "--M", keys.get("M", "32"),
           "--sweeps", keys.get("sweeps", "6"), "--activity", keys.get("activity", "0.2"),
           "--sample-shift", keys.get("shift", "0"), "--no-trace",
           "--override", "ap_word=0"]
    if "S" in keys:
        job += ["--sigs-per-user", keys["S"]]
    if "override" in keys:
        job += ["--override", keys["override"].replace(":", "=")]
    if gen_job.main(job + ["--out", folder]) != 0:
        raise SystemExit(f"job {index} could not be generated")
    codes = dmn_model.load_signatures(read_image(os.path.join(folder, "image.hex")),
                                      chosen["base"], chosen["K"], chosen["L"])
    if number in sets and not np.array_equal(sets[number], codes):
        raise SystemExit(f"job {index} writes other chips into signature set {number}")
    sets[number] = codes
    return job


def tlast_faults(text, frame_lengths):
    """AP index -> frame fault from FRAME:early:BEAT, FRAME:missing or FRAME:extra:COUNT."""
    faults = {}
    for item in filter(None, text.split("/")):
        words = item.split(":")
        frame = int(words[0])
        if words[1] == "missing":
            faults[frame] = ("missing",)
        elif words[1] in ("early", "extra"):
            faults[frame] = (words[1], int(words[2]))
        else:
            raise SystemExit(f"unknown tlast fault {item}")
        if not 0 <= frame < len(frame_lengths):
            raise SystemExit(f"tlast fault on frame {frame} of a job of {len(frame_lengths)}")
    return faults


def cellfree_job(args, keys, index, ring, folder, sets, listed):
    """A cell-free sample or covariance job and the model's results.

    Keys: aps (B, also above NBANKS), cluster (cluster size), mixed=1 (sizes
    drawn from 1 to cluster), empty (users with no AP), K, L, S, M (every AP, drawn from 16 to 48 if not given),
    shift (every AP, drawn if not given), sweeps, activity, seed, set
    (signature set number, shared with the job that wrote it first), twin (an
    ordinary job of this stream whose samples one AP with ω = β = 1 takes, and
    whose results the job must equal), unused=illegal (the descriptor's own
    M, 1/σ², shift and Σ_y fields out of range), desc=FIELD:VALUE (a
    descriptor field), record=AP:FIELD:VALUE (an AP record field), beta_base
    (added to the β base, to misalign it), tlast=FRAME:KIND[:N]/... (frame
    faults, see tlast_faults). With aps=0 the AP word keeps its table address.
    """
    os.makedirs(folder, exist_ok=True)
    seed = int(keys.get("seed", args.seed * 1000 + index))
    rng = np.random.default_rng([seed, 0xCF, 11])
    number = int(keys.get("set", index))
    chosen = set_of(number, keys)
    num_users, sig_len = chosen["K"], chosen["L"]
    sigs_per_user = int(keys.get("S", 1))
    num_aps = int(keys.get("aps", 2))
    region = JOB_REGION + JOB_STRIDE * index
    twin = listed[int(keys["twin"])] if "twin" in keys else None

    # Samples of every AP
    frames_aps = max(num_aps, 1)
    if twin is not None:
        twin_args = gen_job.parse_arguments(twin + ["--out", folder])
        plain = scenario.generate(twin_args.seed, num_users, sig_len, twin_args.M,
                                  twin_args.activity, twin_args.snr,
                                  shadowing_db=twin_args.shadowing, agc_rms=twin_args.agc_rms,
                                  sigs_per_user=sigs_per_user)
        samples = [plain.samples]
        num_antennas = [twin_args.M]
        shifts = [twin_args.sample_shift]
        beta_words = np.full((1, num_users // sigs_per_user), dmn_model.BETA_ONE, dtype=np.int64)
        omega_words = [dmn_model.WEIGHT_ONE]
        inv_sigma2 = plain.inv_sigma2
        codes = plain.codes
        encode_rngs = [np.random.default_rng([twin_args.seed, 11])]
        sampled = plain
    else:
        if "M" in keys:
            antennas = [int(keys["M"])] * frames_aps
        else:
            antennas = None
        sampled = scenario.small_cellfree(
            seed, num_aps=frames_aps, cluster_size=int(keys.get("cluster", min(frames_aps, 2))),
            sigs_per_user=sigs_per_user, num_users=num_users, sig_len=sig_len,
            num_antennas=antennas, activity=float(keys.get("activity", 0.2)),
            empty_users=int(keys.get("empty", 0)), mixed=keys.get("mixed") == "1",
            codes=sets.get(number))
        samples = sampled.samples
        num_antennas = [int(value) for value in sampled.num_antennas]
        if "shift" in keys:
            shifts = [int(keys["shift"])] * frames_aps
        else:
            shifts = [int(value) for value in rng.integers(0, 8, size=frames_aps)]
        beta_words = sampled.beta_words
        omega_words = [int(value) for value in sampled.omega_words]
        inv_sigma2 = sampled.inv_sigma2
        codes = sampled.codes
        encode_rngs = [rng] * frames_aps
    if number in sets and not np.array_equal(sets[number], codes):
        raise SystemExit(f"job {index} writes other chips into signature set {number}")
    sets[number] = codes

    # Frames and AP records in AP order
    pitch = (4 * sig_len + 15) // 16 * 16
    frames = []
    records = []
    for ap in range(frames_aps):
        parts = np.stack([samples[ap].real, samples[ap].imag]).astype(np.int64)
        parts = stream.encode_parts(parts, shifts[ap], encode_rngs[ap])
        frames.append((parts[0], parts[1]))
        inv_m = min(int(round(65536 / num_antennas[ap])), 0xFFFF)
        records.append({"num_antennas": num_antennas[ap], "inv_m": inv_m,
                        "inv_sigma2": inv_sigma2, "weight": omega_words[ap],
                        "sample_shift": shifts[ap], "reserved_0b": int(rng.integers(0, 256)),
                        "reserved_0c": int(rng.integers(0, 1 << 32)),
                        "sy_base": region + SY_OFFSET + AP_SY_STRIDE * ap, "sy_pitch": pitch,
                        "reserved_18": int(rng.integers(0, 1 << 63))})
    if "record" in keys:
        ap, field, value = keys["record"].split(":")
        records[int(ap)][field] = int(value, 0)

    # Each AP's Σ_y as the sample variant forms it, with the shift and 1/M of
    # its record, so that a record override reaches Σ_y as it does the engine
    triangles = []
    clamped = saturated = False
    for (parts_re, parts_im), record in zip(frames, records):
        y_re, y_im, sample_clamped = stream.scale_samples(parts_re, parts_im,
                                                          record["sample_shift"])
        sy_re, sy_im, sy_clamped = stream.sigma_y(y_re, y_im, record["inv_m"])
        clamped |= sample_clamped
        saturated |= sy_clamped
        triangles.append((sy_re, sy_im))

    faults = tlast_faults(keys.get("tlast", ""), frames)
    beats, frame_lengths = stream.cellfree_beats(frames, faults, rng)
    stream.write_frame(os.path.join(folder, "frame.txt"), beats)

    # Descriptor: the fields a cell-free job does not use differ from AP 0's
    table = region + AP_TABLE_OFFSET
    beta_base = region + BETA_OFFSET + int(keys.get("beta_base", "0"), 0)
    # B = 0 keeps the table address, which is a parameter error
    ap_word = (num_aps & 0x1F) | table
    noise_power = 2.0 ** 29 / inv_sigma2
    decision = min(int(round(gen_job.DECISION_SNR * noise_power * 2 ** 22)),
                   dmn_model.GAMMA_MAX)
    fields = {
        "job_tag": 0x5C00_0000 + (args.seed % 256) * 0x10000 + index,
        "num_users": num_users, "sig_len": sig_len,
        "sweep_limit": int(keys.get("sweeps", 6)),
        "num_antennas": 16 if num_antennas[0] != 16 else 17,
        "inv_m": 0x0F0F, "inv_sigma2": inv_sigma2 ^ 0x5555 | 1,
        "sig_tag": chosen["tag"], "sig_base": chosen["base"],
        "sy_base": region + SY_OFFSET + 0x4_0000, "sy_pitch": pitch + 16,
        "list_base": region + LIST_OFFSET, "list_capacity": num_users // sigs_per_user,
        "sample_shift": (shifts[0] + 3) % 8, "log2_sigs": sigs_per_user.bit_length() - 1,
        "conv_base": region + CONV_OFFSET, "ap_word": ap_word,
        "exit_threshold": 0, "decision_threshold": decision,
    }
    if keys.get("unused") == "illegal":
        fields.update(num_antennas=0, inv_m=0, inv_sigma2=0, sample_shift=8,
                      sy_base=region + SY_OFFSET + 8, sy_pitch=4)
    if "desc" in keys:
        field, value = keys["desc"].split(":")
        fields[gen_job.FIELD_ALIASES.get(field, field)] = int(value, 0)

    # Memory image: descriptor, signatures, AP table, β columns
    memory = dmn_model.Memory()
    desc_index = index % ring
    desc_wrap = (index // ring) % 2
    desc_addr = RING_BASE + 64 * desc_index
    descriptor = dmn_model.pack_descriptor(fields)
    memory.write(desc_addr, descriptor)
    gen_job.write_signatures(memory, rng, chosen["base"], codes)
    reserved = bytes(rng.integers(0, 256, size=dmn_model.AP_HEADER_BYTES - 4, dtype=np.uint8))
    memory.write(table, dmn_model.pack_ap_table(beta_base, records, reserved))
    users = num_users // sigs_per_user
    words = np.asarray(beta_words, dtype=np.int64)
    if num_aps and twin is None:
        # Entries above 1.0 read as 1.0, so some are written above it
        above = (words == dmn_model.BETA_ONE) & (rng.random(words.shape) < 0.3)
        words = np.where(above, rng.integers(dmn_model.BETA_ONE, 1 << 16, size=words.shape),
                         words)
    for ap in range(words.shape[0]):
        memory.write(beta_base + 2 * users * ap, words[ap].astype("<u2").tobytes())
    if args.variant == "covariance":
        for record, (sy_re, sy_im) in zip(records, triangles):
            full_re = sy_re + np.triu(sy_re, 1).T
            full_im = sy_im - sy_im.T
            gen_job.write_sigma_y(memory, rng, record["sy_base"], record["sy_pitch"], full_re,
                                  full_im)
    with open(os.path.join(folder, "image.hex"), "w") as image:
        for address in sorted(memory.beats):
            value = int.from_bytes(memory.beats[address], "little")
            image.write(f"{address:08x} {value:032x}\n")

    for ap, triangle in enumerate(triangles):
        stream.write_triangle(os.path.join(folder, f"sigma_y_ap{ap}.txt"), *triangle)
    stream.write_triangle(os.path.join(folder, "sigma_y.txt"), *triangles[0])

    # The sample variant's Σ_y comes from each AP's frame, not from memory
    result = dmn_model.run_job(descriptor, memory, args.build, desc_index, desc_wrap,
                               sigma_y=triangles if args.variant == "sample" else None,
                               keep_trace=True)
    pending_all = gen_job.pending_all_points(result.trace, num_aps) \
        if result.status == dmn_model.STATUS_OK else "-"
    frame_error = bool(faults)
    if result.status == dmn_model.STATUS_OK:
        if frame_error:
            result.status = STATUS_STREAM_ERROR
            result.completion = dmn_model.completion_entry(fields["job_tag"], desc_index,
                                                           desc_wrap, STATUS_STREAM_ERROR)
            result.gamma = None
            result.list_entries = []
            result.records = []
            result.sweeps = 0
            result.flags = 0
            result.active_count = 0
        elif args.variant == "sample" and (clamped or saturated):
            result.flags |= dmn_model.FLAG_SATURATED
            result.completion = dmn_model.completion_entry(
                fields["job_tag"], desc_index, desc_wrap, dmn_model.STATUS_OK, result.flags,
                result.sweeps, result.active_count, len(result.list_entries))
    with open(os.path.join(folder, "expect.hex"), "w") as expect:
        expect.write(f"completion 0 {int.from_bytes(result.completion, 'little'):032x}\n")
        for position, entry in enumerate(result.list_entries):
            expect.write(f"list {position} {int.from_bytes(entry, 'little'):032x}\n")
        for position, record in enumerate(result.records):
            expect.write(f"record {position} {int.from_bytes(record, 'little'):032x}\n")
        if result.gamma is not None:
            for user, value in enumerate(result.gamma):
                expect.write(f"gamma {user} {int(value):010x}\n")

    clusters = (np.asarray(beta_words) > 0).sum(axis=0)
    summary = {
        "build": args.build, "seed": seed, "desc_addr": f"0x{desc_addr:08x}",
        "desc_index": desc_index, "desc_wrap": desc_wrap,
        "job_tag": f"0x{fields['job_tag']:08x}", "sig_tag": f"0x{fields['sig_tag']:08x}",
        "sig_base": f"0x{fields['sig_base']:08x}", "sy_base": f"0x{fields['sy_base']:08x}",
        "pitch": fields["sy_pitch"], "list_base": f"0x{fields['list_base']:08x}",
        "list_capacity": fields["list_capacity"], "conv_base": f"0x{fields['conv_base']:08x}",
        "K": num_users, "L": sig_len, "M": fields["num_antennas"],
        "sweep_limit": fields["sweep_limit"], "sweeps": result.sweeps, "updates": 0,
        "status": result.status, "param_errors": ",".join(result.errors) or "-",
        "flags": result.flags, "active_count": result.active_count,
        "num_list": len(result.list_entries), "num_records": len(result.records),
        "true_active": int(np.sum(sampled.active)),
        "sigma_y_saturated": int(saturated), "variant": args.variant,
        "sample_shift": fields["sample_shift"], "inv_m": fields["inv_m"],
        "frame_beats": len(beats), "frames": len(frame_lengths),
        "frame_lengths": ",".join(str(length) for length in frame_lengths),
        "frame_error": int(frame_error), "sample_saturated": int(clamped),
        "sigs_per_user": sigs_per_user, "log2_sigs": fields["log2_sigs"], "users": users,
        "num_aps": num_aps, "ap_word": f"0x{ap_word:08x}", "ap_table": f"0x{table:08x}",
        "beta_base": f"0x{beta_base:08x}", "beta_bytes": 2 * users * words.shape[0],
        "ap_M": ",".join(str(value) for value in num_antennas),
        "ap_shift": ",".join(str(value) for value in shifts),
        "ap_weight": ",".join(f"0x{value:04x}" for value in omega_words),
        "pending_all": pending_all,
        "cluster_sizes": ",".join(str(int(np.sum(clusters == size))) for size in range(5))
                         if num_aps else "-",
        "exit_threshold": 0, "early_exit": int(bool(result.flags & dmn_model.FLAG_EARLY_EXIT)),
    }
    with open(os.path.join(folder, "job.txt"), "w") as job_file:
        for key, value in summary.items():
            job_file.write(f"{key}={value}\n")
    return summary, result


def check_twin(folder, twin_folder):
    """A cell-free job of one AP with ω = β = 1 must give the ordinary job's
    γ̂, list and records."""
    def lines(path):
        with open(os.path.join(path, "expect.hex")) as expect:
            return [line for line in expect if not line.startswith("completion")]

    if lines(folder) != lines(twin_folder):
        raise SystemExit(f"{folder}: results differ from the ordinary job {twin_folder}")


def drawn_listed_jobs(rng, args):
    """Job list of a random sample stream with cell-free jobs. B, the cluster
    sizes, users with no AP and ordinary jobs are drawn, on two signature sets,
    and AP weights of zero join the parameter errors."""
    specs = []
    for _ in range(args.count):
        number = int(rng.integers(0, 2))
        sweeps = int(rng.integers(1, args.max_sweeps + 1))
        if rng.random() < 0.4:
            specs.append(f"ordinary:M={int(rng.integers(16, 49))},sweeps={sweeps},set={number}")
            continue
        aps = int(rng.integers(1, args.max_aps + 1))
        keys = [f"aps={aps}", f"cluster={int(rng.integers(1, aps + 1))}", "mixed=1",
                f"sweeps={sweeps}", f"set={number}", f"activity={rng.choice([0.1, 0.2, 0.3])}"]
        if rng.random() < 0.3:
            keys.append(f"empty={int(rng.integers(1, 5))}")
        if rng.random() < args.param_rate:
            keys.append(f"record={int(rng.integers(aps))}:weight:0")
        specs.append("cellfree:" + ",".join(keys))
    return specs


def listed_stream(args, rng=None):
    """The jobs of --job in order, for tests that name each job. Their events
    are quiet unless rng is given, which draws them as for a random stream."""
    ring = args.ring or 16
    os.makedirs(args.out, exist_ok=True)
    sets = {}
    listed = {}
    lines = []
    specs = [parse_job_spec(text) for text in args.job]

    # Ordinary jobs first, so that a cell-free job on the same signature set
    # takes their chips
    for index, (kind, keys) in enumerate(specs):
        if kind == "ordinary":
            folder = os.path.join(args.out, f"job{index}")
            listed[index] = ordinary_listed_job(args, keys, index, ring, folder, sets)
    for index, (kind, keys) in enumerate(specs):
        text = args.job[index]
        folder = os.path.join(args.out, f"job{index}")
        if kind == "ordinary":
            info = read_info(folder)
            comment = f"# job {index}: ordinary K={info['K']} L={info['L']} status={info['status']}"
        else:
            info, _ = cellfree_job(args, keys, index, ring, folder, sets, listed)
            if "twin" in keys:
                check_twin(folder, os.path.join(args.out, f"job{keys['twin']}"))
            comment = (f"# job {index}: cellfree B={info['num_aps']} K={info['K']} L={info['L']} "
                       f"frames={info['frame_lengths']} status={info['status']} "
                       f"clusters={info['cluster_sizes']}")
        with open(os.path.join(folder, "args.txt"), "w") as handle:
            handle.write(text + "\n")
        if rng is None:
            lines.append(f"job {index} stall 0 latency 1 hold 0 abort -1 stale 0 error none 0 0 "
                         f"barrier 0\n")
        else:
            frames = max(1, int(info.get("num_aps", 0)))
            cycles = 200 + 3 * int(info["K"]) + int(info["K"]) * frames * \
                max(1, int(info["sweeps"])) * update_cycles(args.build, int(info["L"])) + \
                frames * int(info.get("M", 32)) * int(info["L"])
            events = pick_events(rng, args, cycles, int(info["sweeps"]),
                                 int(info["status"]) != 0, info)
            lines.append(f"job {index} stall {events['stall']} latency {events['latency']} "
                         f"hold {events['hold']} abort {events['abort']} stale {events['stale']} "
                         f"error {events['error']} {events['error_id']} {events['error_skip']} "
                         f"barrier 0\n")
        lines.append(comment + "\n")
    with open(os.path.join(args.out, "stream.txt"), "w") as plan:
        plan.write(f"stream jobs {len(args.job)} ring {ring} cq {args.cq or 16} "
                   f"window {args.window or ring}\n")
        plan.writelines(lines)
    print("".join(line for line in lines if line.startswith("#")), end="")
    return 0


def main(argv=None):
    args = parse_arguments(argv)
    if args.job:
        return listed_stream(args)
    rng = np.random.default_rng([args.seed, 0x5E])

    # The random generator writes one frame a job, so cell-free sample jobs
    # come from the listed path
    if args.random_aps and args.variant == "sample":
        args.job = drawn_listed_jobs(rng, args)
        return listed_stream(args, rng)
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
        if args.random_aps:
            comment += f" B={info.get('aps', 0)}"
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
