#!/usr/bin/env python3
"""Word-length study: node maxima over the run-time range and fraction bits one node at a time."""

import os

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import argparse
import math
import multiprocessing
import sys
import time

import numpy as np

import dmn_double
import dmn_model
import gen_job
import roc
import scenario

SWEEPS = 6

# Formats of the datapath chapter, from the bit-accurate model: integer bits
# (sign included for signed nodes) and fraction bits. Reciprocals carry a
# 32-bit mantissa.
def node_formats():
    model = dmn_model
    t_width = model.SY_W + model.B_W + 2 + 7
    return {
        "sigma_inv": ("Σ⁻¹", True, model.SI_W - model.SI_F, model.SI_F),
        "b": ("b", True, model.B_W - model.B_F, model.B_F),
        "c": ("c", True, model.B_W - model.B_F + 8, model.C_F),
        "t": ("Σ_y·b row sum t", True, t_width - model.B_F, model.B_F),
        "q_terms": ("q row term", True, None, model.Q_F),
        "q": ("q", True, model.Q_W - model.Q_F, model.Q_F),
        "inv_c2": ("1/c²", False, None, 32),
        "e": ("e", True, model.E_W - model.E_F, model.E_F),
        "d": ("d", True, model.E_W - model.E_F, model.E_F),
        "gamma": ("γ̂", False, model.GAMMA_W - model.GAMMA_F, model.GAMMA_F),
        "d_c": ("1 + dc", True, None, model.E_F + model.C_F),
        "inv_d": ("1/(1 + dc)", False, None, 32),
        "g": ("g", True, model.G_W - model.G_F, model.G_F),
        "h": ("h", True, model.H_W - model.H_F, model.H_F),
    }


FORMATS = node_formats()
MODEL_PREFIXES = {"b": "B", "h": "H", "g": "G", "q": "Q"}


def use_formats(items):
    """Formats such as b=8.22 (integer and fraction bits) for the bit-accurate model."""
    global FORMATS
    for item in items:
        node, _, text = item.partition("=")
        integer, fraction = (int(part) for part in text.split("."))
        dmn_model.set_format(MODEL_PREFIXES[node], integer + fraction, fraction)
    FORMATS = node_formats()


# Nodes that are rounded in the datapath, and the fraction bits tried for each
FRACTION_NODES = ("sigma_inv", "b", "h", "q_terms", "e", "gamma", "g", "inv_c2", "inv_d")
FRACTION_STEPS = (-8, -4, 0, 4)

RANGE_SHAPES = [(k, l, m) for k in (256, 2048) for l in (32, 100, 128) for m in (16, 196, 256)]
DEFAULT_SHAPE = (2048, 100, 196)
AGC_TARGETS = (8.0, 16.0, 32.0, 64.0)
RANGE_SEED = 2000
PARTS = ("maxima", "range", "fractions", "scaling")
NOTICEABLE = 1.02
MAX_PROCESSES = 3

# Corners of the run-time range at the default activity and SNR
CORNER_SHAPES = [(k, l) for k in (256, 2048) for l in (32, 100, 128)]
CORNER_ANTENNAS = 196
CORNER_TRIALS = 50
SCAN_SHAPES = ((256, 100), (256, 128))
SCAN_STEPS = (-4, -2, 0)
SCAN_TRIALS = 20


def maxima_job(task):
    shape, seed = task
    num_users, sig_len, num_antennas = shape
    job = scenario.generate(seed, num_users, sig_len, num_antennas)
    model = dmn_double.DoubleModel(job.codes, job.sigma_y_float, job.noise_power, watch=True)
    minima = {"inv_c2": math.inf, "d_c": math.inf, "inv_d": math.inf}
    original = model._node

    def node(name, value):
        if name in minima and np.ndim(value) == 0 and value > 0:
            minima[name] = min(minima[name], float(value))
        return original(name, value)

    model._node = node
    model.run(SWEEPS)
    return shape, model.maxima, minima, 1.0 / job.noise_power


def eer_job(task):
    seed, quant = task
    job = scenario.generate(seed)
    model = dmn_double.DoubleModel(job.codes, job.sigma_y_float, job.noise_power, quant=quant)
    gamma, _ = model.run(SWEEPS)
    return gamma / job.noise_power, job.active


def fixed_job(task):
    seed, agc_rms = task
    job = scenario.generate(seed, agc_rms=agc_rms)
    engine = dmn_model.Engine(job.codes, job.sigma_y.real.astype(np.int64),
                              job.sigma_y.imag.astype(np.int64), job.inv_sigma2)
    dmn_model.run_engine(engine, SWEEPS, 0, dmn_model.GAMMA_MAX)
    noise = 2.0 ** dmn_model.INV_SIGMA2_F / job.inv_sigma2
    reference, _ = dmn_double.run_scenario(job, SWEEPS)
    rounded_input, _ = dmn_double.run_scenario(job, SWEEPS, quantized_input=True)
    return (engine.gamma / 2.0 ** dmn_model.GAMMA_F / noise, reference / job.noise_power,
            job.active, engine.saturated, job.sample_saturated,
            rounded_input / job.noise_power, engine.rejected, job.sigma_y_saturated)


def range_fixed_job(task):
    shape, seed = task
    num_users, sig_len, num_antennas = shape
    job = scenario.generate(seed, num_users, sig_len, num_antennas)
    engine = dmn_model.Engine(job.codes, job.sigma_y.real.astype(np.int64),
                              job.sigma_y.imag.astype(np.int64), job.inv_sigma2,
                              keep_trace=True)
    dmn_model.run_engine(engine, SWEEPS, 0, dmn_model.GAMMA_MAX)
    bits = 0
    for update in engine.trace:
        bits |= update.saturated
    rejected = sum(1 for update in engine.trace if update.rejected)
    return (shape, engine.peak_h / 2.0 ** dmn_model.H_F, engine.peak_g / 2.0 ** dmn_model.G_F,
            bits, rejected)


def corner_job(task):
    shape, seed = task
    num_users, sig_len = shape
    started = time.time()
    job = scenario.generate(seed, num_users, sig_len, CORNER_ANTENNAS)
    engine = dmn_model.Engine(job.codes, job.sigma_y.real.astype(np.int64),
                              job.sigma_y.imag.astype(np.int64), job.inv_sigma2,
                              keep_trace=True)
    dmn_model.run_engine(engine, SWEEPS, 0, dmn_model.GAMMA_MAX)
    noise = 2.0 ** dmn_model.INV_SIGMA2_F / job.inv_sigma2
    fixed = engine.gamma / 2.0 ** dmn_model.GAMMA_F / noise
    reference, _ = dmn_double.run_scenario(job, SWEEPS)
    reference = reference / job.noise_power

    threshold = gen_job.DECISION_SNR
    wrong = int(np.sum((fixed > threshold) != (reference > threshold)))
    bits = 0
    for update in engine.trace:
        bits |= update.saturated
    rejected = sum(1 for update in engine.trace if update.rejected)
    peaks = (engine.peak_b / 2.0 ** dmn_model.B_F, engine.peak_h / 2.0 ** dmn_model.H_F,
             engine.peak_g / 2.0 ** dmn_model.G_F)
    return (shape, fixed, reference, job.active, wrong, rejected, bits, peaks,
            time.time() - started)


def scan_job(task):
    """Decisions of the double model on the rounded Σ_y, with one node rounded if asked."""
    shape, seed, quant = task
    num_users, sig_len = shape
    job = scenario.generate(seed, num_users, sig_len, CORNER_ANTENNAS)
    gamma, model = dmn_double.run_scenario(job, SWEEPS, quantized_input=True, quant=quant)
    return gamma > gen_job.DECISION_SNR * job.noise_power, model.rejected


# Cell-free step: the node, the fraction bits of the bit-accurate model (the
# mantissa bits for the reciprocals) and the name of the table
def cellfree_formats():
    model = dmn_model
    return {
        "n_terms": ("N (ωβ(q − c) terms)", model.C_F),
        "h_terms": ("H (ωβ²c terms)", model.C_F),
        "inv_h": ("1/H", 32),
        "beta": ("β", 15),
        "omega": ("ω", 15),
        "d_beta": ("dβ_b", model.E_F),
        "inv_den": ("1/(1 + dβ_b c_b)", 32),
        "g": ("g_b", model.G_F),
    }


CELLFREE_TRIALS = 4
CELLFREE_COARSE_STEP = 8


def cellfree_job(task):
    """γ̂ of the step model in units of σ², with exact β and ω and one node rounded."""
    seed, quant = task
    job = scenario.generate_cellfree(seed)
    beta = np.where(job.beta > 0, job.beta_true, 0.0)
    omega = job.num_antennas / job.num_antennas.max()
    gamma, model = dmn_double.run_cellfree(job, SWEEPS, beta=beta, omega=omega, quant=quant)
    return gamma, job.active, model.rejected


def study_cellfree(pool, seeds, nodes):
    """Smallest width of each node of the cell-free step that keeps the ratio
    within NOTICEABLE, searched downwards from the model's width in coarse steps
    and then bit by bit. Assumes the ratio does not improve as bits are taken
    away. Returns the number of nodes over the limit at their own width."""
    formats = cellfree_formats()
    base = pool.map(cellfree_job, [(seed, {}) for seed in seeds], chunksize=1)
    actives = [item[1] for item in base]
    reference, threshold = roc.equal_error([item[0] for item in base], actives)
    missed, alarms = roc.count_errors([item[0] for item in base], actives, threshold)
    print(f"Cell-free step, one node rounded at a time in the double model with exact beta "
          f"and omega, default cell-free scenario, {len(seeds)} trials "
          f"(seeds {seeds[0]}..{seeds[-1]})")
    print(f"double model equal-error probability {reference:.5f}, {missed} missed and "
          f"{alarms} false alarms at its threshold", flush=True)
    if reference <= 0:
        print("MISSED: the double model made no error, so no ratio can be formed")
        return len(nodes)

    measured = {}

    def ratio_at(name, bits):
        if bits not in measured:
            result = pool.map(cellfree_job, [(seed, {name: bits}) for seed in seeds],
                              chunksize=1)
            probability, _ = roc.equal_error([item[0] for item in result], actives)
            changed = sum(int(np.sum((item[0] > threshold) != (first[0] > threshold)))
                          for item, first in zip(result, base))
            measured[bits] = (probability / reference, sum(item[2] for item in result))
            print(f"  {formats[name][0]:20s} {bits:3d} bits: ratio {measured[bits][0]:.3f}, "
                  f"{changed} decisions changed at the reference threshold, "
                  f"{measured[bits][1]} rejected updates", flush=True)
        return measured[bits][0]

    antennas = scenario.generate_cellfree(seeds[0]).num_antennas
    rows = []
    narrow = 0
    for name in nodes:
        label, used = formats[name]
        measured = {}
        if name == "omega" and np.all(antennas == antennas.max()):
            print(f"{label}: every AP has the same M_b, so omega is 1.0 and no rounding "
                  f"changes it; not measured in this scenario", flush=True)
            rows.append((label, used, None, False, None))
            continue

        # Two coarse steps down, then bisection below the first width over the
        # limit. A node still within it two steps down is reported as at most
        # that width, to keep the run short.
        passing, failing = used, None
        for steps in (1, 2):
            width = used - steps * CELLFREE_COARSE_STEP
            if width < 1:
                break
            if ratio_at(name, width) <= NOTICEABLE:
                passing = width
            else:
                failing = width
                break
        if failing is not None and passing == used and ratio_at(name, used) > NOTICEABLE:
            smallest = None
        else:
            while failing is not None and passing - failing > 1:
                middle = (passing + failing) // 2
                if ratio_at(name, middle) <= NOTICEABLE:
                    passing = middle
                else:
                    failing = middle
            smallest = passing
        if smallest is None:
            narrow += 1
        rows.append((label, used, smallest, failing is None and smallest > 1, measured))

    print(f"{'node':22s} {'used':>5s} {'smallest':>9s} {'margin':>7s}  ratio at smallest, "
          f"at one bit fewer (limit {NOTICEABLE})")
    for label, used, smallest, bound, measured in rows:
        if measured is None:
            print(f"{label:22s} {used:5d} {'-':>9s} {'-':>7s}  not measured")
            continue
        if smallest is None:
            print(f"{label:22s} {used:5d} {'none':>9s} {'-':>7s}  over the limit at its width: "
                  f"{measured[used][0]:.3f}")
            continue
        at = measured.get(smallest)
        below = measured.get(smallest - 1)
        at_text = f"{at[0]:.3f}" if at else "not run"
        below_text = f"{below[0]:.3f}" if below else "not run"
        prefix = "<= " if bound else ""
        margin_prefix = ">= " if bound else ""
        print(f"{label:22s} {used:5d} {prefix + str(smallest):>9s} "
              f"{margin_prefix + str(used - smallest):>7s}  {at_text}, {below_text}")
    return narrow


def integer_bits(peak, signed):
    if peak <= 0:
        return 1 if signed else 0
    bits = math.floor(math.log2(peak)) + 1
    return bits + 1 if signed else bits


def collect_maxima(results):
    peak = {name: (0.0, None) for name in FORMATS}
    low = {"inv_c2": (math.inf, None), "d_c": (math.inf, None), "inv_d": (math.inf, None)}
    inv_sigma2 = (math.inf, 0.0)
    for shape, maxima, minima, inverse_noise in results:
        inv_sigma2 = (min(inv_sigma2[0], inverse_noise), max(inv_sigma2[1], inverse_noise))
        for name, value in maxima.items():
            if name in peak and value > peak[name][0]:
                peak[name] = (value, shape)
        for name, value in minima.items():
            if value < low[name][0]:
                low[name] = (value, shape)
    return peak, low, inv_sigma2


def study_maxima(pool, range_seed, default_seeds):
    tasks = [(shape, range_seed) for shape in RANGE_SHAPES]
    tasks += [(DEFAULT_SHAPE, seed) for seed in default_seeds]
    results = pool.map(maxima_job, tasks, chunksize=1)
    range_peak, range_low, range_noise = collect_maxima(results[:len(RANGE_SHAPES)])
    default_peak, default_low, default_noise = collect_maxima(results[len(RANGE_SHAPES):])

    print(f"Node maxima of the double model: {len(RANGE_SHAPES)} shapes of the run-time range "
          f"(K 256, 2048; L 32, 100, 128; M 16, 196, 256; one job each), and "
          f"{len(default_seeds)} default-scenario jobs")
    print(f"1/sigma2 from {range_noise[0]:.4f} to {range_noise[1]:.4f} over the range, "
          f"{default_noise[0]:.4f} to {default_noise[1]:.4f} in the default scenario")
    print(f"{'node':20s} {'range max':>12s} {'at K,L,M':>12s} {'bits':>5s} "
          f"{'default max':>12s} {'bits':>5s} {'spec':>5s}")
    for name, (label, signed, spec, _) in FORMATS.items():
        value, shape = range_peak[name]
        default_value, _ = default_peak[name]
        where = ",".join(map(str, shape)) if shape else "-"
        spec_text = "-" if spec is None else str(spec)
        print(f"{label:20s} {value:12.5g} {where:>12s} {integer_bits(value, signed):5d} "
              f"{default_value:12.5g} {integer_bits(default_value, signed):5d} {spec_text:>5s}")
    for name in range_low:
        value, shape = range_low[name]
        where = ",".join(map(str, shape)) if shape else "-"
        print(f"smallest {FORMATS[name][0]:11s} {value:12.5g} {where:>12s} {'':5s} "
              f"{default_low[name][0]:12.5g}")
    return range_peak, default_peak


def study_range_fixed(pool, range_seed):
    results = pool.map(range_fixed_job, [(shape, range_seed) for shape in RANGE_SHAPES],
                       chunksize=1)
    print()
    print(f"Bit-accurate model over the run-time range, one job a shape (seed {range_seed})")
    print(f"{'K,L,M':>12s} {'max h':>10s} {'max g':>12s} {'rejected':>9s}  saturated nodes")
    for shape, peak_h, peak_g, bits, rejected in results:
        where = ",".join(map(str, shape))
        print(f"{where:>12s} {peak_h:10.4g} {peak_g:12.6g} {rejected:9d}  "
              f"{dmn_model.saturation_names(bits)}")
    peak_h = max(item[1] for item in results)
    peak_g = max(item[2] for item in results)
    print(f"largest h {peak_h:.4g} ({integer_bits(peak_h, True)} bits), "
          f"largest g {peak_g:.6g} ({integer_bits(peak_g, True)} bits)")


def study_fractions(pool, seeds, nodes=FRACTION_NODES):
    base = pool.map(eer_job, [(seed, {}) for seed in seeds], chunksize=1)
    actives = [active for _, active in base]
    reference, _ = roc.equal_error([gamma for gamma, _ in base], actives)

    rows = []
    for name in nodes:
        spec = FORMATS[name][3]
        for step in FRACTION_STEPS:
            bits = spec + step
            result = pool.map(eer_job, [(seed, {name: bits}) for seed in seeds], chunksize=1)
            probability, _ = roc.equal_error([gamma for gamma, _ in result], actives)
            rows.append((name, bits, spec, probability))

    combined = None
    if tuple(nodes) == FRACTION_NODES:
        every = {name: FORMATS[name][3] for name in FRACTION_NODES}
        every["d"] = FORMATS["d"][3]
        result = pool.map(eer_job, [(seed, every) for seed in seeds], chunksize=1)
        combined, _ = roc.equal_error([gamma for gamma, _ in result], actives)

    print()
    print(f"Fraction bits, one node quantized at a time, default scenario, {len(seeds)} trials "
          f"(seeds {seeds[0]}..{seeds[-1]})")
    print(f"double model equal-error probability {reference:.5f}")
    print(f"{'node':14s} {'frac bits':>9s} {'spec':>5s} {'equal error':>12s} {'ratio':>7s}")
    for name, bits, spec, probability in rows:
        ratio = probability / reference if reference > 0 else float("inf")
        mark = "" if ratio <= NOTICEABLE else "  worse"
        print(f"{FORMATS[name][0]:14s} {bits:9d} {spec:5d} {probability:12.5f} {ratio:7.3f}{mark}")
    if combined is not None:
        print(f"{'all at spec':14s} {'':9s} {'':5s} {combined:12.5f} "
              f"{combined / reference if reference > 0 else float('inf'):7.3f}")
    return reference, rows


def study_scaling(pool, seeds, targets=AGC_TARGETS):
    print()
    print(f"Input scaling: AGC target (RMS per part, LSB) against the bit-accurate model, "
          f"{len(seeds)} trials (seeds {seeds[0]}..{seeds[-1]})")
    print(f"{'AGC RMS':>8s} {'bit-accurate':>13s} {'double':>9s} {'rounded Sigma_y':>16s} "
          f"{'ratio':>7s} {'target':>7s} {'SATURATED':>10s} {'REJECTED':>9s} "
          f"{'clipped samples':>16s} {'clipped Sigma_y':>16s}")
    for target in targets:
        result = pool.map(fixed_job, [(seed, target) for seed in seeds], chunksize=1)
        actives = [item[2] for item in result]
        fixed, _ = roc.equal_error([item[0] for item in result], actives)
        double, _ = roc.equal_error([item[1] for item in result], actives)
        rounded, _ = roc.equal_error([item[5] for item in result], actives)
        ratio = fixed / double if double > 0 else float("inf")
        verdict = "met" if ratio <= roc.TARGET_RATIO else "missed"
        print(f"{target:8.0f} {fixed:13.5f} {double:9.5f} {rounded:16.5f} {ratio:7.3f} "
              f"{verdict:>7s} {sum(item[3] for item in result):10d} "
              f"{sum(item[6] > 0 for item in result):9d} "
              f"{sum(item[4] for item in result):16d} {sum(item[7] for item in result):16d}")


def study_corners(pool, seeds):
    print(f"Corners of the run-time range, M = {CORNER_ANTENNAS}, {SWEEPS} sweeps, "
          f"{len(seeds)} trials a corner (seeds {seeds[0]}..{seeds[-1]})")
    print(f"wrong decisions: users on the other side of {gen_job.DECISION_SNR} sigma2 "
          f"than in the double model")
    print(f"{'K':>5s} {'L':>4s} {'double':>8s} {'bit-acc.':>8s} {'ratio':>6s} {'wrong':>6s} "
          f"{'jobs':>5s} {'rejected':>9s} {'max b':>6s} {'max h':>6s} {'max g':>9s} "
          f"{'s/job':>6s}  saturated nodes  target")
    missed = 0
    for shape in CORNER_SHAPES:
        result = pool.map(corner_job, [(shape, seed) for seed in seeds], chunksize=1)
        actives = [item[3] for item in result]
        fixed, _ = roc.equal_error([item[1] for item in result], actives)
        double, _ = roc.equal_error([item[2] for item in result], actives)
        bits = 0
        for item in result:
            bits |= item[6]
        peaks = [max(item[7][index] for item in result) for index in range(3)]

        # With no error in the double model the target allows none either
        met = fixed <= roc.TARGET_RATIO * double
        missed += not met
        ratio = f"{fixed / double:6.3f}" if double > 0 else f"{'-':>6s}"
        print(f"{shape[0]:5d} {shape[1]:4d} {double:8.5f} {fixed:8.5f} {ratio} "
              f"{sum(item[4] for item in result):6d} "
              f"{sum(1 for item in result if item[4]):5d} "
              f"{sum(item[5] for item in result):9d} {peaks[0]:6.3g} {peaks[1]:6.3g} "
              f"{peaks[2]:9.4g} {np.mean([item[8] for item in result]):6.1f}  "
              f"{dmn_model.saturation_names(bits):15s}  {'met' if met else 'MISSED'}")
    return missed


def study_corner_scan(pool, seeds):
    seeds = seeds[:SCAN_TRIALS]
    print()
    print(f"One node rounded in the double model on the rounded Sigma_y, against the same "
          f"model unrounded, {len(seeds)} trials a corner")
    print(f"{'K':>5s} {'L':>4s} {'node':14s} {'frac bits':>9s} {'spec':>5s} "
          f"{'jobs wrong':>10s} {'wrong':>6s} {'rejected':>9s}")
    for shape in SCAN_SHAPES:
        reference = pool.map(scan_job, [(shape, seed, {}) for seed in seeds], chunksize=1)
        for name in FRACTION_NODES:
            spec = FORMATS[name][3]
            for step in SCAN_STEPS:
                tasks = [(shape, seed, {name: spec + step}) for seed in seeds]
                result = pool.map(scan_job, tasks, chunksize=1)
                wrong = [int(np.sum(item[0] != base[0])) for item, base in zip(result, reference)]
                print(f"{shape[0]:5d} {shape[1]:4d} {FORMATS[name][0]:14s} {spec + step:9d} "
                      f"{spec:5d} {sum(1 for count in wrong if count):10d} {sum(wrong):6d} "
                      f"{sum(item[1] for item in result):9d}")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int,
                        help=f"trials a study point; default 10, or {CORNER_TRIALS} a corner "
                             f"(at most {SCAN_TRIALS} in the scan)")
    parser.add_argument("--jobs", type=int, default=min(MAX_PROCESSES, os.cpu_count() or 1))
    parser.add_argument("--format", action="append", default=[], metavar="NODE=I.F",
                        help="another format for b, h, g or q in the bit-accurate model, "
                             "as integer.fraction bits (repeatable)")
    parser.add_argument("--corners", action="store_true",
                        help="bit-accurate against double model at the corners of the "
                             "run-time range")
    parser.add_argument("--scan", action="store_true",
                        help="one node at a time in the double model at the K = 256 corners")
    parser.add_argument("--cellfree", action="store_true",
                        help="one node of the cell-free step at a time, in the double model "
                             f"on the first trials of the cell-free figures (default "
                             f"{CELLFREE_TRIALS})")
    parser.add_argument("--cellfree-node", action="append",
                        choices=dmn_double.CELLFREE_NODES,
                        help="cell-free scan: only this node (repeatable)")
    parser.add_argument("--part", action="append", choices=PARTS,
                        help="run only this part of the study (repeatable); default all")
    parser.add_argument("--node", action="append", choices=FRACTION_NODES,
                        help="fraction part: only this node (repeatable)")
    parser.add_argument("--agc-rms", type=float, action="append",
                        help="scaling part: only this AGC target (repeatable)")
    args = parser.parse_args(argv)
    jobs = max(1, min(MAX_PROCESSES, args.jobs))
    corners = args.corners or args.scan
    trials = args.trials or (CORNER_TRIALS if corners else 10)
    seeds = [roc.trial_seed(index) for index in range(trials)]
    parts = args.part or ([] if corners or args.cellfree else PARTS)
    use_formats(args.format)

    started = time.time()
    missed = 0
    with multiprocessing.Pool(jobs, use_formats, (args.format,)) as pool:
        if args.cellfree:
            cellfree_seeds = [roc.cellfree_seed(index)
                              for index in range(args.trials or CELLFREE_TRIALS)]
            narrow = study_cellfree(pool, cellfree_seeds,
                                    args.cellfree_node or dmn_double.CELLFREE_NODES)
            if narrow:
                print(f"MISSED: {narrow} nodes of the cell-free step over {NOTICEABLE} at "
                      f"their own width")
                missed += narrow
        if args.corners:
            missed += study_corners(pool, seeds)
        if args.scan:
            study_corner_scan(pool, seeds)
        if "maxima" in parts:
            study_maxima(pool, RANGE_SEED, seeds)
        if "range" in parts:
            study_range_fixed(pool, RANGE_SEED)
        if "fractions" in parts:
            study_fractions(pool, seeds, tuple(args.node or FRACTION_NODES))
        if "scaling" in parts:
            study_scaling(pool, seeds, tuple(args.agc_rms or AGC_TARGETS))
    print(f"\n{jobs} processes, {time.time() - started:.0f} s")
    if missed:
        print(f"MISSED: {missed} corners above {roc.TARGET_RATIO} times the double model")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
