#!/usr/bin/env python3
"""Equal-error probability of the bit-accurate model against the double model."""

import os

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import argparse
import functools
import multiprocessing
import sys
import time

import numpy as np

import dmn_double
import dmn_model
import scenario

TARGET_RATIO = 1.10
SWEEPS = 6


def equal_error(scores, actives):
    """Equal-error point of one threshold shared by every trial.

    Returns (probability, threshold). p_md and p_fa are averaged over the
    trials as ratios, and the crossing is interpolated between the two
    neighbouring thresholds.
    """
    trials = len(scores)
    values = np.concatenate(scores)
    miss_weight = np.concatenate([a / max(1, a.sum()) / trials for a in actives])
    alarm_weight = np.concatenate([~a / max(1, (~a).sum()) / trials for a in actives])

    order = np.argsort(values, kind="stable")
    values = values[order]
    # a user is declared active when its score is above the threshold
    p_md = np.cumsum(miss_weight[order])
    p_fa = alarm_weight.sum() - np.cumsum(alarm_weight[order])
    last = np.append(values[1:] != values[:-1], True)
    values, p_md, p_fa = values[last], p_md[last], p_fa[last]
    values = np.concatenate(([-np.inf], values))
    p_md = np.concatenate(([0.0], p_md))
    p_fa = np.concatenate(([alarm_weight.sum()], p_fa))

    cross = int(np.argmax(p_md >= p_fa))
    if cross == 0:
        return float(p_md[0]), float(values[0])
    gap_before = p_fa[cross - 1] - p_md[cross - 1]
    gap_after = p_md[cross] - p_fa[cross]
    weight = gap_before / (gap_before + gap_after) if gap_before + gap_after > 0 else 0.0
    probability = p_md[cross - 1] + weight * (p_md[cross] - p_md[cross - 1])
    if np.isfinite(values[cross - 1]):
        threshold = values[cross - 1] + weight * (values[cross] - values[cross - 1])
    else:
        threshold = values[cross]
    return float(probability), float(threshold)


def trial_seed(index):
    return 1000 + index


def run_trial(index, agc_rms=scenario.AGC_RMS, shadowing_db=scenario.SHADOWING_DB):
    job = scenario.generate(trial_seed(index), agc_rms=agc_rms, shadowing_db=shadowing_db)
    started = time.time()

    sy_re = job.sigma_y.real.astype(np.int64)
    sy_im = job.sigma_y.imag.astype(np.int64)
    engine = dmn_model.Engine(job.codes, sy_re, sy_im, job.inv_sigma2)
    dmn_model.run_engine(engine, SWEEPS, 0, dmn_model.GAMMA_MAX)
    noise_fixed = 2.0 ** dmn_model.INV_SIGMA2_F / job.inv_sigma2
    fixed = engine.gamma / 2.0 ** dmn_model.GAMMA_F / noise_fixed
    fixed_seconds = time.time() - started

    reference, _ = dmn_double.run_scenario(job, SWEEPS)
    quantized_input, _ = dmn_double.run_scenario(job, SWEEPS, quantized_input=True)
    return {
        "active": job.active,
        "fixed": fixed,
        "double": reference / job.noise_power,
        "double_quantized_input": quantized_input / job.noise_power,
        "saturated": engine.saturated,
        "rejected": engine.rejected,
        "sample_saturated": job.sample_saturated,
        "sigma_y_saturated": job.sigma_y_saturated,
        "fixed_seconds": fixed_seconds,
    }


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=100)
    parser.add_argument("--jobs", type=int, default=min(3, os.cpu_count() or 1))
    parser.add_argument("--shadowing", type=float, default=scenario.SHADOWING_DB,
                        help="spread of the user SNR in dB; 0 gives equal power")
    parser.add_argument("--agc-rms", type=float, default=scenario.AGC_RMS,
                        help="sample RMS per part after the AGC, in LSB")
    parser.add_argument("--save", help="write every trial's estimates to this .npz file")
    args = parser.parse_args(argv)
    jobs = max(1, min(3, args.jobs))

    started = time.time()
    with multiprocessing.Pool(jobs) as pool:
        task = functools.partial(run_trial, agc_rms=args.agc_rms, shadowing_db=args.shadowing)
        trials = pool.map(task, range(args.trials), chunksize=1)
    elapsed = time.time() - started

    actives = [trial["active"] for trial in trials]
    if args.save:
        np.savez_compressed(args.save, **{
            name: np.array([trial[name] for trial in trials])
            for name in ("active", "fixed", "double", "double_quantized_input", "saturated",
                         "rejected")})
    results = {}
    for name in ("fixed", "double", "double_quantized_input"):
        results[name] = equal_error([trial[name] for trial in trials], actives)

    fixed, _ = results["fixed"]
    double, _ = results["double"]
    ratio = fixed / double if double > 0 else float("inf")
    active_users = sum(int(a.sum()) for a in actives)

    print(f"default scenario: K=2048 L=100 M=196, {SWEEPS} sweeps, "
          f"activity 0.1, mean SNR 10 dB, shadowing {args.shadowing} dB, "
          f"AGC to {args.agc_rms:g} LSB RMS")
    print(f"trials {args.trials} (seeds {trial_seed(0)}..{trial_seed(args.trials - 1)}), "
          f"{active_users} active users, {jobs} processes, {elapsed:.0f} s")
    print(f"{'model':28s} {'equal-error probability':>24s} {'threshold (x sigma2)':>21s}")
    labels = {"fixed": "bit-accurate",
              "double": "double",
              "double_quantized_input": "double, quantized Sigma_y"}
    for name, label in labels.items():
        probability, threshold = results[name]
        print(f"{label:28s} {probability:24.5f} {threshold:21.3f}")
    print(f"jobs with SATURATED {sum(t['saturated'] for t in trials)}, "
          f"with REJECTED {sum(t['rejected'] for t in trials)}, "
          f"with clipped samples {sum(t['sample_saturated'] for t in trials)}, "
          f"with clipped Sigma_y {sum(t['sigma_y_saturated'] for t in trials)}")
    clean = [index for index, trial in enumerate(trials) if not trial["saturated"]]
    if 0 < len(clean) < len(trials):
        clean_actives = [actives[index] for index in clean]
        clean_fixed, _ = equal_error([trials[index]["fixed"] for index in clean], clean_actives)
        clean_double, _ = equal_error([trials[index]["double"] for index in clean], clean_actives)
        if clean_double > 0:
            print(f"without the SATURATED jobs: bit-accurate {clean_fixed:.5f}, "
                  f"double {clean_double:.5f}, ratio {clean_fixed / clean_double:.4f}")
    print(f"bit-accurate model time per job {np.mean([t['fixed_seconds'] for t in trials]):.2f} s")
    print(f"ratio {ratio:.4f}, target {TARGET_RATIO:.2f}")
    if double <= 0:
        print("MISSED: the double model made no error, so the ratio is undefined")
        return 1
    if ratio > TARGET_RATIO:
        print(f"MISSED: bit-accurate equal-error probability is {ratio:.4f} times the double model")
        return 1
    print("met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
