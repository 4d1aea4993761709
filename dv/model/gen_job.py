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
        "reserved_2c": int(rng.integers(0, 1 << 32)),
        "exit_threshold": args.exit_threshold,
        "decision_threshold": decision,
    }
    apply_overrides(fields, args.override)

    # memory image
    memory = dmn_model.Memory()
    descriptor = dmn_model.pack_descriptor(fields)
    memory.write(args.desc_addr, descriptor)
    write_signatures(memory, rng, sig_base, job.codes)
    if args.variant == "covariance":
        write_sigma_y(memory, rng, sy_base, pitch, sy_re, sy_im)
    with open(os.path.join(args.out, "image.hex"), "w") as image:
        for address in sorted(memory.beats):
            value = int.from_bytes(memory.beats[address], "little")
            image.write(f"{address:08x} {value:032x}\n")

    # Σ_y triangle the design must form before the sweeps
    triangle = None
    if args.variant == "sample":
        sample = sample_frame(args, job, fields, memory, args.out)
        triangle = sample["triangle"]
    elif not dmn_model.descriptor_errors(fields, build):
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
                               keep_trace=not args.no_trace)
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
        trace.write("# sweep step user c q e d g gamma_old gamma_new rejected saturated\n")
        for update in result.trace:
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
        "model_seconds": f"{time.time() - start:.2f}",
    }
    with open(os.path.join(args.out, "job.txt"), "w") as job_file:
        for key, value in summary.items():
            job_file.write(f"{key}={value}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
