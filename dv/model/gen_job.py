#!/usr/bin/env python3
"""Writes one detection job and the model's expected results for the testbench."""

import os

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import argparse
import sys
import time

import numpy as np

import dmn_model
import scenario
import stream

DEFAULT_SHAPES = {"small": (64, 16, 32), "full": (2048, 100, 196)}

# Decision threshold in units of σ², near the equal-error point of the
# default scenario (make roc)
DECISION_SNR = 0.9

STATUS_STREAM_ERROR = 4

FIELD_ALIASES = {
    "K": "num_users",
    "L": "sig_len",
    "M": "num_antennas",
    "sweeps": "sweep_limit",
    "pitch": "sy_pitch",
    "tag": "job_tag",
}


def number(text):
    return int(text, 0)


def parse_arguments(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", choices=sorted(dmn_model.BUILDS), default="small")
    parser.add_argument("--seed", type=number, default=1)
    parser.add_argument("--K", type=number)
    parser.add_argument("--L", type=number)
    parser.add_argument("--M", type=number)
    parser.add_argument("--sweeps", type=number, default=6)
    parser.add_argument("--activity", type=float, default=0.1)
    parser.add_argument("--snr", type=float, default=10.0, help="mean user SNR in dB")
    parser.add_argument("--shadowing", type=float, default=scenario.SHADOWING_DB,
                        help="spread of the user SNR in dB")
    parser.add_argument("--agc-rms", type=float, default=scenario.AGC_RMS,
                        help="sample RMS per part after the AGC, in LSB")
    parser.add_argument("--exit-threshold", type=number, default=0, help="U17.22")
    parser.add_argument("--exit-from-sweep", type=number, metavar="N",
                        help="early-exit threshold from sweep N's largest |d| in a first run")
    parser.add_argument("--exit-offset", type=number, default=0,
                        help="added to the threshold that --exit-from-sweep picks")
    parser.add_argument("--decision-threshold", type=number, help="U17.22")
    parser.add_argument("--list-capacity", type=number, help="in users, K/S if not given")
    parser.add_argument("--sigs-per-user", type=number, choices=(1, 2, 4, 8), default=1,
                        help="signatures per user S; log2 S goes into the descriptor")
    parser.add_argument("--two-signature-users", type=number, default=0, metavar="N",
                        help="the first N active users also send the signature of their "
                             "data value with the lowest bit flipped, at the same power")
    parser.add_argument("--tie", action="store_true",
                        help="signatures 0 and 1, both of user 0, sent at equal power on an "
                             "otherwise silent Σ_y, so that their γ̂ end equal")
    parser.add_argument("--tag", type=number)
    parser.add_argument("--sig-tag", type=number)
    parser.add_argument("--desc-addr", type=number, default=0x1000)
    parser.add_argument("--desc-index", type=number, default=0)
    parser.add_argument("--desc-wrap", type=number, default=0)
    parser.add_argument("--sig-base", type=number)
    parser.add_argument("--sy-base", type=number)
    parser.add_argument("--pitch", type=number)
    parser.add_argument("--list-base", type=number)
    parser.add_argument("--conv-base", type=number)
    parser.add_argument("--no-active", action="store_true")
    parser.add_argument("--nonpsd", action="store_true")
    parser.add_argument("--big", action="store_true")
    parser.add_argument("--override", action="append", default=[], metavar="FIELD=VALUE")
    parser.add_argument("--no-trace", action="store_true")
    sample = parser.add_argument_group("sample variant")
    sample.add_argument("--variant", choices=("covariance", "sample"), default="covariance")
    sample.add_argument("--sample-shift", type=number, default=0,
                        help="descriptor sample shift")
    sample.add_argument("--encode-shift", type=number,
                        help="shift the stream parts are encoded for, if not the descriptor's")
    sample.add_argument("--saturate-samples", type=number, default=0,
                        help="stream parts pushed past the S9 range")
    sample.add_argument("--early-tlast", type=number, help="tlast on this beat (from 1)")
    sample.add_argument("--missing-tlast", action="store_true",
                        help="no tlast on beat M·L")
    sample.add_argument("--extra-beats", type=number, default=0,
                        help="beats after beat M·L, the last with tlast")
    cell = parser.add_argument_group("cell-free jobs")
    cell.add_argument("--aps", type=number, help="B access points, 1 to 4; an ordinary job "
                                                  "if not given")
    cell.add_argument("--banks", type=number, default=dmn_model.NBANKS,
                      help="NBANKS of the build")
    cell.add_argument("--cluster-min", type=number, default=1, help="fewest APs of a user")
    cell.add_argument("--cluster-max", type=number, help="most APs of a user, B if not given")
    cell.add_argument("--beta-one", action="store_true", help="every cluster β is 1.0")
    cell.add_argument("--beta-above", type=number, default=0, metavar="N",
                      help="N β words of 1.0 written as 0x8001 to 0xffff")
    cell.add_argument("--weights", choices=("antennas", "random", "one"), default="antennas",
                      help="ω_b: M_b / max M, random, or 1.0")
    cell.add_argument("--empty-users", type=number, default=0, metavar="N",
                      help="N users with no AP, taken first among those that the ordinary "
                           "job on the same inputs lists")
    cell.add_argument("--ap-antennas", help="M_b of each AP, comma-separated")
    cell.add_argument("--ap-from-descriptor", action="store_true",
                      help="one AP with the descriptor's M, 1/M, 1/σ² and Σ_y, so that the job "
                           "equals the ordinary job on the same inputs")
    cell.add_argument("--ap-table", type=number, help="AP table address (32-byte aligned)")
    cell.add_argument("--beta-base", type=number, help="β table base")
    cell.add_argument("--ap-word-b", type=number, help="B written in the AP word, if not B")
    cell.add_argument("--ap-override", action="append", default=[], metavar="AP:FIELD=VALUE",
                      help="AP record field written as given")
    return parser.parse_args(argv)


def next_region(address, size, align=0x1000):
    end = address + size
    return (end + align - 1) // align * align


def nonpsd_sigma_y(rng, codes, noise):
    """Hermitian Σ_y from overloaded users, some with negative power."""
    num_users, sig_len = codes.shape
    count = max(4, (5 * sig_len) // 4)
    chosen = rng.choice(num_users, size=min(count, num_users), replace=False)
    chips = scenario.chips(codes[chosen])
    power = rng.uniform(-0.2, 1.0, size=chosen.size) * (16000.0 / chosen.size)
    matrix = (chips.T * power) @ chips.conj() + noise * np.eye(sig_len)
    return np.round(matrix.real), np.round(matrix.imag)


def tie_inputs(args, job, sweeps):
    """Σ_y of two signatures of user 0 at equal power, and 1/σ².

    Signature 1 takes the chips of signature 0 with half of them negated, so
    the two are orthogonal. With 1/σ² = 0.5, b of either is an exact multiple
    of its chips, and every rounding treats the two alike, so their γ̂ stay
    equal through the sweeps. The Σ_y noise is below σ², so that every other
    signature ends at zero. The power is raised until the model confirms the
    tie above the default decision threshold.
    """
    sig_len = job.codes.shape[1]
    rng = np.random.default_rng([args.seed, 13])
    negate = np.zeros(sig_len, dtype=np.int64)
    negate[rng.permutation(sig_len)[:sig_len // 2]] = 2
    job.codes[1] = (job.codes[0] + negate) & 3
    chips = scenario.chips(job.codes[:2])
    outer = np.outer(chips[0], chips[0].conj()) + np.outer(chips[1], chips[1].conj())
    inv_sigma2 = 1 << 28
    noise = 1
    decision = int(round(DECISION_SNR * 2 * 2 ** dmn_model.GAMMA_F))

    for power in range(16, 64):
        sigma_y = noise * np.eye(sig_len) + power * outer
        sy_re = np.round(sigma_y.real).astype(np.int64)
        sy_im = np.round(sigma_y.imag).astype(np.int64)
        engine = dmn_model.Engine(job.codes, sy_re, sy_im, inv_sigma2)
        dmn_model.run_engine(engine, sweeps, 0, decision)
        if engine.gamma[0] == engine.gamma[1] > decision:
            break
    else:
        raise SystemExit("--tie found no power that keeps signatures 0 and 1 equal")

    job.active[:] = False
    job.active[:2] = True
    job.users_active[:] = False
    job.users_active[0] = True
    job.data[:] = 0
    return sy_re, sy_im, inv_sigma2


def make_inputs(args, num_users, sig_len, num_antennas):
    """Signatures, 16-bit Σ_y parts as written to memory, and 1/σ²."""
    rng = np.random.default_rng([args.seed, 7])
    job = scenario.generate(args.seed, num_users, sig_len, num_antennas, args.activity,
                            args.snr, shadowing_db=args.shadowing, no_active=args.no_active,
                            agc_rms=args.agc_rms, sigs_per_user=args.sigs_per_user,
                            two_signature_users=args.two_signature_users)
    sy_re = job.sigma_y.real.astype(np.int64)
    sy_im = job.sigma_y.imag.astype(np.int64)
    inv_sigma2 = job.inv_sigma2

    if args.tie:
        sy_re, sy_im, inv_sigma2 = tie_inputs(args, job, args.sweeps)

    if args.nonpsd:
        noise = 8.0
        real, imag = nonpsd_sigma_y(rng, job.codes, noise)
        sy_re = np.clip(real, -16384, 16383).astype(np.int64)
        sy_im = np.clip(imag, -16384, 16383).astype(np.int64)
        inv_sigma2 = int(round(2 ** 29 / noise))

    if args.big:
        # Σ_y at full scale with a few words beyond S15, 1/σ² near 8
        scale = 16383.0 / max(1.0, float(np.max(np.abs(job.sigma_y.real.diagonal()))))
        sy_re = np.round(job.sigma_y.real * scale).astype(np.int64)
        sy_im = np.round(job.sigma_y.imag * scale).astype(np.int64)
        for _ in range(max(2, sig_len // 8)):
            row, column = sorted(rng.integers(0, sig_len, size=2))
            sy_re[row, column] = int(rng.choice([-1, 1])) * int(rng.integers(16384, 32768))
            if row != column:
                sy_im[row, column] = int(rng.choice([-1, 1])) * int(rng.integers(16384, 32768))
        inv_sigma2 = (1 << 32) - 1 - int(rng.integers(0, 1 << 20))

    return job, sy_re, sy_im, inv_sigma2, rng


# Cell-free memory map: each AP's Σ_y 64 KB above the last, the AP table
# above the records and the β table above the AP table
AP_SY_STRIDE = 0x10000
AP_TABLE_OFFSET = 0x10000
BETA_OFFSET = 0x1000
BETA_MIN_LOG2 = -6


def draw_clusters(args, rng, users, num_aps):
    """β words, one row a user. A cluster's strongest AP gets exactly 1.0."""
    low = args.cluster_min
    high = args.cluster_max if args.cluster_max is not None else num_aps
    if not 0 <= low <= high <= num_aps:
        raise SystemExit(f"cluster sizes {low} to {high} do not fit {num_aps} APs")
    beta = np.zeros((users, num_aps), dtype=np.int64)
    for user in range(users):
        size = int(rng.integers(low, high + 1))
        members = rng.permutation(num_aps)[:size]
        for position, ap in enumerate(members):
            if args.beta_one or position == 0:
                beta[user, ap] = dmn_model.BETA_ONE
            else:
                scale = 2.0 ** rng.uniform(BETA_MIN_LOG2, 0)
                beta[user, ap] = int(round(dmn_model.BETA_ONE * scale))
    return beta


def ordinary_twin(codes, sy_re, sy_im, inv_sigma2, sweeps, sigs_per_user, threshold):
    """Largest γ̂ of every user in the ordinary job on the same inputs."""
    engine = dmn_model.Engine(codes, sy_re, sy_im, inv_sigma2)
    dmn_model.run_engine(engine, sweeps, 0, threshold)
    return dmn_model.group_users(engine.gamma, sigs_per_user, threshold).largest


def ap_covariances(args, job, beta, antennas, rng):
    """Σ_y of every AP from the scenario's users, their power scaled by β.

    Each AP has its own noise level, and one AGC gain serves all of them, so
    that γ keeps the scenario's units (the user's power at its strongest AP).
    Returns the Σ_y parts, 1/M and 1/σ² of every AP and the unit noise power.
    """
    num_aps = beta.shape[1]
    sig_len = job.codes.shape[1]
    index = np.flatnonzero(job.active)
    relative = job.gamma[index] / job.noise_power
    rows = index // args.sigs_per_user
    noise_scale = rng.uniform(0.5, 2.0, size=num_aps)
    chips = scenario.chips(job.codes[index]).T
    received = []
    for ap in range(num_aps):
        shape = (index.size, antennas[ap])
        fading = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2.0)
        noise = (rng.standard_normal((sig_len, antennas[ap]))
                 + 1j * rng.standard_normal((sig_len, antennas[ap]))) / np.sqrt(2.0)
        gains = np.sqrt(relative * beta[rows, ap] / dmn_model.BETA_ONE)
        received.append(chips @ (gains[:, None] * fading) + np.sqrt(noise_scale[ap]) * noise)

    energy = sum(float(np.sum(np.abs(part) ** 2)) for part in received)
    count = sum(part.size for part in received)
    gain = args.agc_rms / np.sqrt(energy / count / 2.0)
    result = []
    for ap, part in enumerate(received):
        scaled = part * gain
        samples = (np.clip(np.floor(scaled.real + 0.5), scenario.SAMPLE_MIN, scenario.SAMPLE_MAX)
                   + 1j * np.clip(np.floor(scaled.imag + 0.5), scenario.SAMPLE_MIN,
                                  scenario.SAMPLE_MAX))
        sigma_y, inv_m, _ = scenario.build_sigma_y(samples, antennas[ap])
        inv_sigma2 = int(min(max(round(2.0 ** 29 / (noise_scale[ap] * gain * gain)), 1),
                             (1 << 32) - 1))
        result.append((sigma_y.real.astype(np.int64), sigma_y.imag.astype(np.int64), inv_m,
                       inv_sigma2))
    return result, gain * gain


def apply_ap_overrides(records, items):
    for item in items:
        ap, _, rest = item.partition(":")
        name, _, value = rest.partition("=")
        ap = int(ap, 0)
        if not 0 <= ap < len(records) or name not in records[ap]:
            raise SystemExit(f"unknown AP record field {item}")
        records[ap][name] = int(value, 0)


def cell_free_job(args, job, fields, memory, sy_re, sy_im, inv_sigma2, out):
    """AP table, β table and Σ_y of every AP, written into the model's memory.

    Returns what job.txt reports about the APs. The descriptor's AP word is
    set here; its own M, 1/σ², sample shift and Σ_y stay in place unused.
    """
    rng = np.random.default_rng([args.seed, 17])
    num_aps = args.aps
    num_users = fields["num_users"]
    users = num_users // args.sigs_per_user
    sig_len = fields["sig_len"]
    if not 1 <= num_aps <= dmn_model.NBANKS:
        raise SystemExit(f"--aps {num_aps} is outside 1 to {dmn_model.NBANKS}")
    if args.variant != "covariance":
        raise SystemExit("cell-free sample jobs need one frame per AP, which this generator "
                         "does not write")

    # Clusters, then the users with no AP
    if args.ap_from_descriptor:
        if num_aps != 1:
            raise SystemExit("--ap-from-descriptor needs --aps 1")
        beta = np.full((users, 1), dmn_model.BETA_ONE, dtype=np.int64)
    else:
        beta = draw_clusters(args, rng, users, num_aps)
    empty = []
    largest = None
    if args.empty_users:
        threshold = fields["decision_threshold"]
        largest = ordinary_twin(job.codes, sy_re, sy_im, inv_sigma2, fields["sweep_limit"],
                                args.sigs_per_user, threshold)
        listed = [int(user) for user in np.flatnonzero(largest > threshold)]
        others = [int(user) for user in rng.permutation(users) if largest[user] <= threshold]
        empty = (listed + others)[:args.empty_users]
        beta[empty, :] = 0

    # Per-AP inputs
    antennas = ([int(value, 0) for value in args.ap_antennas.split(",")] if args.ap_antennas
                else [int(rng.integers(16, max(16, fields["num_antennas"]) + 1))
                      for _ in range(num_aps)])
    if len(antennas) != num_aps:
        raise SystemExit("--ap-antennas needs one M_b per AP")
    pitch = fields["sy_pitch"]
    records = []
    triangles = []
    if args.ap_from_descriptor:
        triangles.append((sy_re, sy_im))
        records.append({"num_antennas": fields["num_antennas"], "inv_m": fields["inv_m"],
                        "inv_sigma2": fields["inv_sigma2"], "sample_shift": fields["sample_shift"],
                        "sy_base": fields["sy_base"], "sy_pitch": pitch})
        unit_noise = None
    else:
        inputs, unit_noise = ap_covariances(args, job, beta, antennas, rng)
        for ap, (ap_re, ap_im, inv_m, ap_inv_sigma2) in enumerate(inputs):
            triangles.append((ap_re, ap_im))
            records.append({"num_antennas": antennas[ap], "inv_m": inv_m,
                            "inv_sigma2": ap_inv_sigma2, "sample_shift": args.sample_shift,
                            "sy_base": fields["sy_base"] + AP_SY_STRIDE * ap, "sy_pitch": pitch})
    largest_m = max(record["num_antennas"] for record in records)
    for record in records:
        if args.weights == "one":
            record["weight"] = dmn_model.WEIGHT_ONE
        elif args.weights == "random":
            record["weight"] = int(rng.integers(0x400, dmn_model.WEIGHT_ONE + 1))
        else:
            record["weight"] = max(1, int(round(dmn_model.WEIGHT_ONE * record["num_antennas"]
                                                / largest_m)))
        record["reserved_0b"] = int(rng.integers(0, 1 << 8))
        record["reserved_0c"] = int(rng.integers(0, 1 << 32))
        record["reserved_18"] = int(rng.integers(0, 1 << 63))
    apply_ap_overrides(records, args.ap_override)

    # Decision threshold in the cell-free job's own noise units
    if args.decision_threshold is None and unit_noise is not None:
        fields["decision_threshold"] = min(int(round(DECISION_SNR * unit_noise * 2 ** 22)),
                                           dmn_model.GAMMA_MAX)

    # Empty-cluster users whose γ̂ in the ordinary job would be listed here
    stale = 0
    if largest is not None:
        stale = int(np.sum(largest[empty] > fields["decision_threshold"]))

    # Tables in memory
    table = args.ap_table if args.ap_table is not None else fields["conv_base"] + AP_TABLE_OFFSET
    if table % dmn_model.AP_TABLE_ALIGN:
        raise SystemExit(f"AP table {table:#x} is not 32-byte aligned")
    beta_base = args.beta_base if args.beta_base is not None else table + BETA_OFFSET
    header = bytearray(rng.integers(0, 256, size=dmn_model.AP_HEADER_BYTES, dtype=np.uint8))
    header[0:4] = beta_base.to_bytes(4, "little")
    memory.write(table, bytes(header))
    for ap, record in enumerate(records):
        memory.write(table + dmn_model.AP_HEADER_BYTES + dmn_model.AP_RECORD_BYTES * ap,
                     dmn_model.pack_ap_record(record))
    words = beta.copy()
    ones = np.argwhere(words == dmn_model.BETA_ONE)
    for user, ap in ones[rng.permutation(len(ones))[:args.beta_above]]:
        words[user, ap] = int(rng.integers(dmn_model.BETA_ONE + 1, 1 << 16))
    for ap in range(num_aps):
        memory.write(beta_base + 2 * users * ap, words[:, ap].astype("<u2").tobytes())
    for ap, (ap_re, ap_im) in enumerate(triangles):
        if not (args.ap_from_descriptor and ap == 0):
            write_sigma_y(memory, rng, records[ap]["sy_base"], pitch, ap_re, ap_im)
        if not dmn_model.antenna_errors("", records[ap], sig_len):
            full_re, full_im, _ = dmn_model.load_sigma_y(memory, records[ap]["sy_base"], pitch,
                                                         sig_len)
            stream.write_triangle(os.path.join(out, f"sigma_y_ap{ap}.txt"), np.triu(full_re),
                                  np.triu(full_im, 1))

    word_b = args.ap_word_b if args.ap_word_b is not None else num_aps
    fields["ap_word"] = table | word_b
    sizes = np.sum(beta > 0, axis=1)
    summary = {
        "aps": num_aps,
        "ap_word": f"0x{fields['ap_word']:08x}",
        "ap_table": f"0x{table:08x}",
        "beta_base": f"0x{beta_base:08x}",
        "cluster_sizes": ",".join(str(int(np.sum(sizes == size))) for size in range(num_aps + 1)),
        "empty_users": ",".join(str(user) for user in empty) or "-",
        "empty_stale": stale,
        "beta_above": min(args.beta_above, len(ones)),
    }
    for ap, record in enumerate(records):
        for name in ("num_antennas", "inv_m", "inv_sigma2", "weight", "sy_base", "sy_pitch"):
            summary[f"ap{ap}_{name}"] = (f"0x{record[name]:08x}" if name.startswith("sy_base")
                                           else record[name])
    return summary


def identity_check(fields, memory, build, desc_index, desc_wrap):
    """A cell-free job of one AP with ω = β = 1.0 on the descriptor's own inputs
    must give the ordinary job's outputs bit for bit. Runs both in the model
    on a copy of the memory and stops the generator if they differ."""
    twin = dmn_model.Memory()
    twin.beats = {address: bytearray(line) for address, line in memory.beats.items()}
    table = 0x7FFF_0000
    beta_base = table + BETA_OFFSET
    users = fields["num_users"] >> fields["log2_sigs"]
    record = {"num_antennas": fields["num_antennas"], "inv_m": fields["inv_m"],
              "inv_sigma2": fields["inv_sigma2"], "weight": dmn_model.WEIGHT_ONE,
              "sample_shift": fields["sample_shift"], "sy_base": fields["sy_base"],
              "sy_pitch": fields["sy_pitch"]}
    twin.write(table, beta_base.to_bytes(4, "little") + bytes(28))
    twin.write(table + dmn_model.AP_HEADER_BYTES, dmn_model.pack_ap_record(record))
    twin.write(beta_base, np.full(users, dmn_model.BETA_ONE, dtype="<u2").tobytes())

    ordinary = dict(fields, ap_word=0)
    cell_free = dict(fields, ap_word=table | 1)
    first = dmn_model.run_job(dmn_model.pack_descriptor(ordinary), twin, build, desc_index,
                              desc_wrap, keep_trace=True)
    second = dmn_model.run_job(dmn_model.pack_descriptor(cell_free), twin, build, desc_index,
                               desc_wrap, keep_trace=True)
    same = (first.status == second.status and first.completion == second.completion
            and first.list_entries == second.list_entries and first.records == second.records)
    if first.status == dmn_model.STATUS_OK and same:
        same = (np.array_equal(first.gamma, second.gamma)
                and [(u.d, u.g, u.e, u.c, u.q) for u in first.trace]
                == [(u.d, u.g[0], u.e, u.c[0], u.q[0]) for u in second.trace])
    if not same:
        raise SystemExit("identity check failed: a cell-free job of one AP with ω = β = 1.0 "
                         "differs from the ordinary job")
    return "passed" if first.status == dmn_model.STATUS_OK else "passed (parameter error)"


def sample_frame(args, job, fields, memory, out):
    """Frame file of a sample job, and Σ_y as the sample variant forms it.

    The Σ_y words go into the model's memory after the image is written, so
    the design finds no Σ_y in memory.
    """
    rng = np.random.default_rng([args.seed, 11])
    shift = fields["sample_shift"]
    encode_shift = args.encode_shift if args.encode_shift is not None else min(shift, 7)
    samples = np.stack([job.samples.real, job.samples.imag]).astype(np.int64)
    parts = stream.encode_parts(samples, encode_shift, rng, args.saturate_samples)
    beats = stream.frame_beats(parts[0], parts[1], args.early_tlast, args.missing_tlast,
                               args.extra_beats, rng)
    stream.write_frame(os.path.join(out, "frame.txt"), beats)
    sample = {
        "frame_beats": len(beats),
        "frame_error": int(args.early_tlast is not None or args.missing_tlast
                           or args.extra_beats > 0),
        "sample_saturated": 0,
        "sigma_y_saturated": 0,
        "triangle": None,
    }
    if shift > stream.SHIFT_MAX:
        return sample

    y_re, y_im, sample["sample_saturated"] = stream.scale_samples(parts[0], parts[1], shift)
    sy_re, sy_im, sample["sigma_y_saturated"] = stream.sigma_y(y_re, y_im, fields["inv_m"])
    sample["triangle"] = (sy_re, sy_im)

    # The scenario's own Σ_y must agree when nothing differs from it
    if (fields["inv_m"] == job.inv_m and encode_shift == shift and not args.saturate_samples
            and job.sigma_y.shape == sy_re.shape):
        if not (np.array_equal(np.triu(job.sigma_y.real), sy_re)
                and np.array_equal(np.triu(job.sigma_y.imag, 1), sy_im)):
            raise SystemExit("Σ_y from the stream differs from scenario.build_sigma_y")

    for row, words in enumerate(stream.sigma_y_words(sy_re, sy_im, sy_re.shape[0])):
        memory.write(fields["sy_base"] + row * fields["sy_pitch"], words.tobytes())
    return sample


def sample_outcome(result, sample, fields, desc_index, desc_wrap):
    """Completion of a sample job: stream error, or the sample and Σ_y clamps."""
    if result.status != dmn_model.STATUS_OK:
        return result
    if sample["frame_error"]:
        result.status = STATUS_STREAM_ERROR
        result.completion = dmn_model.completion_entry(fields["job_tag"], desc_index, desc_wrap,
                                                       STATUS_STREAM_ERROR)
        result.gamma = None
        result.list_entries = []
        result.records = []
        result.flags = 0
        result.sweeps = 0
        result.active_count = 0
        return result
    if sample["sample_saturated"] or sample["sigma_y_saturated"]:
        result.flags |= dmn_model.FLAG_SATURATED
    result.sigma_y_saturated = bool(sample["sigma_y_saturated"])
    result.completion = dmn_model.completion_entry(
        fields["job_tag"], desc_index, desc_wrap, dmn_model.STATUS_OK, result.flags,
        result.sweeps, result.active_count, len(result.list_entries))
    return result


def write_signatures(memory, rng, base, codes):
    num_users, sig_len = codes.shape
    padded = rng.integers(0, 4, size=(num_users, 128), dtype=np.int64)
    padded[:, :sig_len] = codes
    packed = np.zeros((num_users, 32), dtype=np.uint8)
    for byte in range(32):
        chunk = padded[:, 4 * byte:4 * byte + 4]
        packed[:, byte] = chunk[:, 0] | chunk[:, 1] << 2 | chunk[:, 2] << 4 | chunk[:, 3] << 6
    memory.write(base, packed.tobytes())


def write_sigma_y(memory, rng, base, pitch, sy_re, sy_im):
    """Row-major Σ_y words. The upper triangle carries the values; the lower
    triangle, the diagonal imaginary parts and the columns past L hold other
    data that the loader must ignore."""
    sig_len = sy_re.shape[0]
    columns = (4 * sig_len + 15) // 16 * 4
    for row in range(sig_len):
        real = np.zeros(columns, dtype=np.int64)
        imag = np.zeros(columns, dtype=np.int64)
        real[row:sig_len] = sy_re[row, row:]
        imag[row + 1:sig_len] = sy_im[row, row + 1:]
        real[:row] = np.clip(sy_re[:row, row], -16384, 16383)
        imag[:row] = np.clip(-sy_im[:row, row], -16384, 16383)
        imag[row] = rng.integers(-16384, 16384)
        real[sig_len:] = rng.integers(-32768, 32768, size=columns - sig_len)
        imag[sig_len:] = rng.integers(-32768, 32768, size=columns - sig_len)
        words = (real & 0xFFFF) | (imag & 0xFFFF) << 16
        memory.write(base + row * pitch, words.astype("<u4").tobytes())


def apply_overrides(fields, overrides):
    for item in overrides:
        name, _, value = item.partition("=")
        name = FIELD_ALIASES.get(name, name)
        if name not in fields:
            raise SystemExit(f"unknown descriptor field {name}")
        fields[name] = int(value, 0)


def record_largest(record):
    return (int.from_bytes(record, "little") >> 32) & dmn_model.GAMMA_MAX


def probe_exit_threshold(args, fields, memory, build, image_path):
    """Runs the job once without early exit and sets the threshold from one
    sweep's largest |d|. The descriptor is rewritten in the memory and in the
    image, whose other beats stay as written."""
    if not 1 <= args.exit_from_sweep <= fields["sweep_limit"]:
        raise SystemExit(f"--exit-from-sweep {args.exit_from_sweep} is outside the sweep limit")
    fields["exit_threshold"] = 0
    probe = dmn_model.run_job(dmn_model.pack_descriptor(fields), memory, build,
                              args.desc_index, args.desc_wrap)
    if probe.status != dmn_model.STATUS_OK:
        raise SystemExit("--exit-from-sweep needs a job that runs")
    # A sweep with no move meets a zero threshold, so the first run may stop
    # before sweep N; the last sweep it ran then gives the threshold
    largest = record_largest(probe.records[min(args.exit_from_sweep, len(probe.records)) - 1])
    fields["exit_threshold"] = max(0, largest + args.exit_offset)
    descriptor = dmn_model.pack_descriptor(fields)
    memory.write(args.desc_addr, descriptor)

    replaced = {args.desc_addr + offset: descriptor[offset:offset + 16]
                for offset in range(0, len(descriptor), 16)}
    lines = []
    with open(image_path) as image:
        for line in image:
            address = int(line.split()[0], 16)
            if address in replaced:
                value = int.from_bytes(replaced[address], "little")
                line = f"{address:08x} {value:032x}\n"
            lines.append(line)
    with open(image_path, "w") as image:
        image.writelines(lines)
    return descriptor, largest


def user_outcome(result, job):
    """Users of the job as listed against what they sent.

    Returns the summary keys and the lines of users.txt: user, sent (1 when
    active), sent data value, and for a listed user its data value, count,
    largest and second largest γ̂.
    """
    keys = {"users_above": 0, "listed": len(result.list_entries), "missed": 0,
            "wrong_data": 0, "false_alarms": 0, "multi_count": 0, "tie": 0, "tie_listed": 0}
    lines = []
    users = result.users
    if result.status != dmn_model.STATUS_OK or users is None:
        return keys, lines
    listed = np.zeros(users.largest.size, dtype=bool)
    listed[[int.from_bytes(entry[:2], "little") for entry in result.list_entries]] = True
    tie = (users.second == users.largest) & (users.largest > 0)
    keys.update(users_above=int(np.sum(users.above)),
                multi_count=int(np.sum(listed & (users.count >= 2))),
                tie=int(np.sum(tie)),
                tie_listed=int(np.sum(tie & listed)))

    # An override of log2 S groups the signatures otherwise than they were sent
    if users.largest.size != job.users_active.size:
        keys.update(missed="-", wrong_data="-", false_alarms="-")
        return keys, lines
    active = job.users_active
    keys.update(missed=int(np.sum(active & ~listed)),
                wrong_data=int(np.sum(listed & active & (users.data != job.data))),
                false_alarms=int(np.sum(listed & ~active)))
    for user in range(users.largest.size):
        line = f"{user} {int(active[user])} {int(job.data[user])}"
        if listed[user]:
            line += (f" {int(users.data[user])} {int(users.count[user])} "
                     f"{int(users.largest[user]):010x} {int(users.second[user]):010x}")
        lines.append(line + "\n")
    return keys, lines


def pending_all_points(trace, num_aps, limit=8):
    """γ̂ writes n, from sweep 2 on, after which every bank of the job holds a
    pending update and still does after write n + 1. An abort that lands
    between the two finds a correction pending in every bank. Users with an
    empty cluster are not written after sweep 1."""
    if not trace:
        return "-"
    pending = [False] * num_aps
    writes = 0
    full_before = False
    marks = []
    for update in trace:
        if not update.cluster and update.sweep > 1:
            continue
        writes += 1
        for position, ap in enumerate(update.cluster):
            pending[ap] = update.g[position] != 0
        full = all(pending)
        if full and full_before and update.sweep >= 2:
            marks.append(writes - 1)
        full_before = full
    return ",".join(str(mark) for mark in marks[:limit]) or "-"


def main(argv=None):
    args = parse_arguments(argv)
    start = time.time()
    build = dmn_model.BUILDS[args.build]
    default_k, default_l, default_m = DEFAULT_SHAPES[args.build]
    num_users = args.K if args.K is not None else default_k
    sig_len = args.L if args.L is not None else default_l
    num_antennas = args.M if args.M is not None else default_m
    log2_sigs = args.sigs_per_user.bit_length() - 1
    if args.two_signature_users and args.sigs_per_user == 1:
        raise SystemExit("--two-signature-users needs two or more signatures per user")
    if args.tie and (args.sigs_per_user == 1 or sig_len % 2 or args.variant != "covariance"
                     or args.nonpsd or args.big):
        raise SystemExit("--tie needs two or more signatures per user, an even L and the "
                         "covariance variant's own Σ_y")
    os.makedirs(args.out, exist_ok=True)

    job, sy_re, sy_im, inv_sigma2, rng = make_inputs(args, num_users, sig_len, num_antennas)

    # memory map
    pitch = args.pitch if args.pitch is not None else (4 * sig_len + 15) // 16 * 16
    sig_base = args.sig_base if args.sig_base is not None else 0x10000
    sy_base = args.sy_base if args.sy_base is not None else next_region(sig_base, 32 * num_users)
    list_base = (args.list_base if args.list_base is not None
                 else next_region(sy_base, pitch * sig_len))
    conv_base = (args.conv_base if args.conv_base is not None
                 else next_region(list_base, 16 * num_users))

    noise_power = 2.0 ** 29 / inv_sigma2
    if args.decision_threshold is not None:
        decision = args.decision_threshold
    else:
        decision = min(int(round(DECISION_SNR * noise_power * 2 ** 22)), dmn_model.GAMMA_MAX)

    # Byte 0x27 was reserved and drawn at random here. The draw stays, so that
    # every later draw and with it every existing job is unchanged.
    rng.integers(0, 256)
    # The same holds for the AP word at 0x2c, once a reserved word: the draw
    # stays and the word is written as zero, an ordinary job
    rng.integers(0, 1 << 32)
    fields = {
        "job_tag": args.tag if args.tag is not None else (0x5A000000 | (args.seed & 0xFFFFFF)),
        "num_users": num_users,
        "sig_len": sig_len,
        "sweep_limit": args.sweeps,
        "num_antennas": num_antennas,
        "inv_m": min(int(round(65536 / num_antennas)), 0xFFFF),
        "inv_sigma2": inv_sigma2,
        "sig_tag": args.sig_tag if args.sig_tag is not None else 0x51600000 | (args.seed & 0xFFFF),
        "sig_base": sig_base,
        "sy_base": sy_base,
        "sy_pitch": pitch,
        "list_base": list_base,
        "list_capacity": (args.list_capacity if args.list_capacity is not None
                          else num_users // args.sigs_per_user),
        "sample_shift": args.sample_shift,
        "log2_sigs": log2_sigs,
        "conv_base": conv_base,
        "ap_word": 0,
        "exit_threshold": args.exit_threshold,
        "decision_threshold": decision,
    }

    # memory image
    memory = dmn_model.Memory()
    write_signatures(memory, rng, sig_base, job.codes)
    if args.variant == "covariance":
        write_sigma_y(memory, rng, sy_base, pitch, sy_re, sy_im)
    ap_summary = {}
    if args.aps is not None:
        ap_summary = cell_free_job(args, job, fields, memory, sy_re, sy_im, inv_sigma2, args.out)
    apply_overrides(fields, args.override)
    descriptor = dmn_model.pack_descriptor(fields)
    memory.write(args.desc_addr, descriptor)
    with open(os.path.join(args.out, "image.hex"), "w") as image:
        for address in sorted(memory.beats):
            value = int.from_bytes(memory.beats[address], "little")
            image.write(f"{address:08x} {value:032x}\n")

    # Σ_y triangle the design must form before the sweeps
    triangle = None
    if args.variant == "sample":
        sample = sample_frame(args, job, fields, memory, args.out)
        triangle = sample["triangle"]
    elif fields["ap_word"] == 0 and not dmn_model.descriptor_errors(fields, build):
        full_re, full_im, _ = dmn_model.load_sigma_y(memory, fields["sy_base"],
                                                     fields["sy_pitch"], fields["sig_len"])
        triangle = (np.triu(full_re), np.triu(full_im, 1))
    if triangle is not None:
        stream.write_triangle(os.path.join(args.out, "sigma_y.txt"), *triangle)

    probed = None
    if args.exit_from_sweep is not None:
        descriptor, probed = probe_exit_threshold(args, fields, memory, build,
                                                  os.path.join(args.out, "image.hex"))

    result = dmn_model.run_job(descriptor, memory, build, args.desc_index, args.desc_wrap,
                               keep_trace=not args.no_trace, nbanks=args.banks)
    if args.aps is not None:
        if dmn_model.descriptor_errors(dict(fields, ap_word=0), build):
            ap_summary["identity_check"] = "skipped (descriptor fields out of range)"
        else:
            ap_summary["identity_check"] = identity_check(fields, memory, build, args.desc_index,
                                                          args.desc_wrap)
        if result.status == dmn_model.STATUS_OK:
            ap_summary["bank_updates"] = ",".join(map(str, result.engine.bank_updates))
            ap_summary["bank_writes"] = ",".join(map(str, result.engine.bank_writes))
            ap_summary["pending_all"] = pending_all_points(result.trace, args.aps)
    if args.variant == "sample":
        result = sample_outcome(result, sample, fields, args.desc_index, args.desc_wrap)

    with open(os.path.join(args.out, "expect.hex"), "w") as expect:
        expect.write(f"completion 0 {int.from_bytes(result.completion, 'little'):032x}\n")
        for index, entry in enumerate(result.list_entries):
            expect.write(f"list {index} {int.from_bytes(entry, 'little'):032x}\n")
        for index, record in enumerate(result.records):
            expect.write(f"record {index} {int.from_bytes(record, 'little'):032x}\n")
        if result.gamma is not None:
            for user, value in enumerate(result.gamma):
                expect.write(f"gamma {user} {int(value):010x}\n")

    with open(os.path.join(args.out, "trace.txt"), "w") as trace:
        if args.aps is not None:
            trace.write("# sweep step user aps c q e d g gamma_old gamma_new rejected "
                        "saturated; per-AP values joined by ':'\n")
        else:
            trace.write("# sweep step user c q e d g gamma_old gamma_new rejected saturated\n")
        for update in result.trace:
            if args.aps is not None:
                rejected = ("-", "c", "dc")[update.rejected]
                joined = [":".join(map(str, values)) or "-"
                          for values in (update.cluster, update.c, update.q, update.g)]
                trace.write(f"{update.sweep} {update.step} {update.user} {joined[0]} {joined[1]} "
                            f"{joined[2]} {update.e} {update.d} {joined[3]} {update.gamma_old} "
                            f"{update.gamma_new} {rejected} "
                            f"{dmn_model.saturation_names(update.saturated)}\n")
                continue
            rejected = ("-", "c", "dc")[update.rejected]
            trace.write(f"{update.sweep} {update.step} {update.user} {update.c} {update.q} "
                        f"{update.e} {update.d} {update.g} {update.gamma_old} "
                        f"{update.gamma_new} {rejected} "
                        f"{dmn_model.saturation_names(update.saturated)}\n")

    outcome, user_lines = user_outcome(result, job)
    with open(os.path.join(args.out, "users.txt"), "w") as users_file:
        users_file.write("# user sent sent_data [data count largest second, when listed]\n")
        users_file.writelines(user_lines)

    hits = result.hits or {}
    summary = {
        "build": args.build,
        "seed": args.seed,
        "desc_addr": f"0x{args.desc_addr:08x}",
        "desc_index": args.desc_index,
        "desc_wrap": args.desc_wrap,
        "job_tag": f"0x{fields['job_tag']:08x}",
        "sig_tag": f"0x{fields['sig_tag']:08x}",
        "sig_base": f"0x{fields['sig_base']:08x}",
        "sy_base": f"0x{fields['sy_base']:08x}",
        "pitch": fields["sy_pitch"],
        "list_base": f"0x{fields['list_base']:08x}",
        "list_capacity": fields["list_capacity"],
        "conv_base": f"0x{fields['conv_base']:08x}",
        "K": fields["num_users"],
        "L": fields["sig_len"],
        "M": fields["num_antennas"],
        "sweep_limit": fields["sweep_limit"],
        "sweeps": result.sweeps,
        "updates": len(result.trace),
        "status": result.status,
        "param_errors": ",".join(result.errors) or "-",
        "flags": result.flags,
        "active_count": result.active_count,
        "num_list": len(result.list_entries),
        "num_records": len(result.records),
        "true_active": int(np.sum(job.active)),
        "sigma_y_saturated": int(result.sigma_y_saturated),
        "gamma_to_zero": hits.get("gamma_to_zero", 0),
        "rejected_dc": hits.get("rejected_dc", 0),
        "rejected_c": hits.get("rejected_c", 0),
        "q_saturated": hits.get("q_saturated", 0),
        "list_overflow": int(bool(result.flags & dmn_model.FLAG_LIST_OVERFLOW)),
        "variant": args.variant,
        "sample_shift": fields["sample_shift"],
        "inv_m": fields["inv_m"],
        "frame_beats": sample["frame_beats"] if args.variant == "sample" else 0,
        "sample_saturated": int(sample["sample_saturated"]) if args.variant == "sample" else 0,
        "exit_threshold": fields["exit_threshold"],
        "early_exit": int(bool(result.flags & dmn_model.FLAG_EARLY_EXIT)),
        "largest_d": ",".join(str(record_largest(record)) for record in result.records) or "-",
        "exit_probe_sweep": args.exit_from_sweep or 0,
        "exit_probe_largest": probed if probed is not None else "-",
        "exit_at_probe": int(probed is not None and result.sweeps == args.exit_from_sweep),
        "sigs_per_user": args.sigs_per_user,
        "log2_sigs": fields["log2_sigs"],
        "users": num_users // args.sigs_per_user,
        "active_users": int(np.sum(job.users_active)),
        **outcome,
        "empty_cluster": hits.get("empty_cluster", 0),
        **ap_summary,
        "model_seconds": f"{time.time() - start:.2f}",
    }
    with open(os.path.join(args.out, "job.txt"), "w") as job_file:
        for key, value in summary.items():
            job_file.write(f"{key}={value}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
