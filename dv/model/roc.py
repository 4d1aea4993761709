#!/usr/bin/env python3
"""Equal-error probability of the bit-accurate model against the double model, for
activity alone, for joint activity and data detection and for cell-free combining."""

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

# Joint figure: 512 users of four signatures at the default load of about
# 205 active users
JOINT_SIGS_PER_USER = 4
JOINT_ACTIVITY = 0.4
JOINT_MIN_ERRORS = 100

# Cell-free figure: the default cell-free scenario, seeds of their own
CELLFREE_ACTIVITY = 0.1
CELLFREE_MIN_ERRORS = 100
CELLFREE_SEED_BASE = 5000
CELLFREE_MODELS = {
    "fixed": "bit-accurate",
    "double": "double, step",
    "exact": "double, exact minimum",
    "strongest": "double, strongest AP alone",
}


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


def run_joint_trial(index, agc_rms=scenario.AGC_RMS, shadowing_db=scenario.SHADOWING_DB):
    """One job of the joint figure. Every model's γ̂ is grouped per user, and
    the user's score is its largest γ̂ in units of σ²."""
    job = scenario.generate(trial_seed(index), activity=JOINT_ACTIVITY,
                            sigs_per_user=JOINT_SIGS_PER_USER, agc_rms=agc_rms,
                            shadowing_db=shadowing_db)
    started = time.time()

    sy_re = job.sigma_y.real.astype(np.int64)
    sy_im = job.sigma_y.imag.astype(np.int64)
    engine = dmn_model.Engine(job.codes, sy_re, sy_im, job.inv_sigma2)
    dmn_model.run_engine(engine, SWEEPS, 0, dmn_model.GAMMA_MAX)
    users = dmn_model.group_users(engine.gamma, JOINT_SIGS_PER_USER, dmn_model.GAMMA_MAX)
    noise_fixed = 2.0 ** dmn_model.INV_SIGMA2_F / job.inv_sigma2
    scale = 2.0 ** dmn_model.GAMMA_F * noise_fixed
    fixed_seconds = time.time() - started

    trial = {
        "active": job.users_active,
        "sent": job.data,
        "fixed": users.largest / scale,
        "fixed_data": users.data,
        "fixed_signatures": engine.gamma / scale,
        "saturated": engine.saturated,
        "rejected": engine.rejected,
        "sample_saturated": job.sample_saturated,
        "sigma_y_saturated": job.sigma_y_saturated,
        "fixed_seconds": fixed_seconds,
    }
    for name, quantized in (("double", False), ("double_quantized_input", True)):
        gamma, _ = dmn_double.run_scenario(job, SWEEPS, quantized_input=quantized)
        gamma = gamma / job.noise_power
        largest, data, _, _ = dmn_double.group_users(gamma, JOINT_SIGS_PER_USER, np.inf)
        trial[name] = largest
        trial[name + "_data"] = data
        trial[name + "_signatures"] = gamma
    return trial


def joint_scores(trial, name):
    """Scores for equal_error: an active user with the wrong data value is
    missed at every threshold."""
    wrong = trial["active"] & (trial[name + "_data"] != trial["sent"])
    return np.where(wrong, -np.inf, trial[name])


def joint_errors(trials, name, threshold):
    """Missed, wrong-data and false-alarm users over all trials at one threshold,
    and listed users with two or more signatures above it."""
    missed = wrong = alarms = uncertain = 0
    for trial in trials:
        listed = trial[name] > threshold
        active = trial["active"]
        missed += int(np.sum(active & ~listed))
        wrong += int(np.sum(active & listed & (trial[name + "_data"] != trial["sent"])))
        alarms += int(np.sum(~active & listed))
        _, _, _, count = dmn_double.group_users(trial[name + "_signatures"],
                                                JOINT_SIGS_PER_USER, threshold)
        uncertain += int(np.sum(listed & (count >= 2)))
    return missed, wrong, alarms, uncertain


def report_activity(trials, args, elapsed, jobs):
    """The activity figure at S = 1. Returns True when the target is met."""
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
        return False
    if ratio > TARGET_RATIO:
        print(f"MISSED: bit-accurate equal-error probability is {ratio:.4f} times the double model")
        return False
    print("met")
    return True


def report_joint(trials, args, elapsed, jobs):
    """The joint activity and data figure at S = 4. Returns True when the
    target is met and the double model made enough errors to judge it."""
    actives = [trial["active"] for trial in trials]
    labels = {"fixed": "bit-accurate",
              "double": "double",
              "double_quantized_input": "double, quantized Sigma_y"}
    results = {}
    for name in labels:
        probability, threshold = equal_error([joint_scores(trial, name) for trial in trials],
                                             actives)
        results[name] = (probability, threshold) + joint_errors(trials, name, threshold)

    users = trials[0]["active"].size
    active_users = sum(int(a.sum()) for a in actives)
    print(f"joint activity and data detection: K=2048 L=100 M=196, S={JOINT_SIGS_PER_USER}, "
          f"{users} users, activity {JOINT_ACTIVITY:g}, {SWEEPS} sweeps, mean SNR 10 dB, "
          f"shadowing {args.shadowing} dB, AGC to {args.agc_rms:g} LSB RMS")
    print(f"trials {len(trials)} (seeds {trial_seed(0)}..{trial_seed(len(trials) - 1)}), "
          f"{active_users} active users of {users * len(trials)}, {jobs} processes, "
          f"{elapsed:.0f} s")
    print(f"{'model':28s} {'equal-error':>12s} {'threshold':>10s} {'missed':>7s} "
          f"{'wrong data':>11s} {'false alarm':>12s} {'errors':>7s} {'count >= 2':>11s}")
    for name, label in labels.items():
        probability, threshold, missed, wrong, alarms, uncertain = results[name]
        print(f"{label:28s} {probability:12.5f} {threshold:10.3f} {missed:7d} {wrong:11d} "
              f"{alarms:12d} {missed + wrong + alarms:7d} {uncertain:11d}")
    print(f"jobs with SATURATED {sum(t['saturated'] for t in trials)}, "
          f"with REJECTED {sum(t['rejected'] for t in trials)}, "
          f"with clipped samples {sum(t['sample_saturated'] for t in trials)}, "
          f"with clipped Sigma_y {sum(t['sigma_y_saturated'] for t in trials)}")

    fixed = results["fixed"][0]
    double = results["double"][0]
    double_errors = sum(results["double"][2:5])
    ratio = fixed / double if double > 0 else float("inf")
    print(f"joint ratio {ratio:.4f}, target {TARGET_RATIO:.2f}; double model errors "
          f"{double_errors}, at least {JOINT_MIN_ERRORS} needed")
    met = True
    if double_errors < JOINT_MIN_ERRORS:
        print(f"MISSED: the double model made {double_errors} errors, too few to judge the ratio")
        met = False
    if ratio > TARGET_RATIO:
        print(f"MISSED: bit-accurate joint equal-error probability is {ratio:.4f} times the "
              f"double model")
        met = False
    if met:
        print("met")
    return met


def cellfree_seed(index):
    return CELLFREE_SEED_BASE + index


def bit_accurate_cellfree(job):
    """γ̂ of the bit-accurate cell-free model in units of σ², and its engine."""
    banks = [dmn_model.Engine(job.codes, matrix.real.astype(np.int64),
                              matrix.imag.astype(np.int64), job.inv_sigma2)
             for matrix in job.sigma_y]
    beta = np.minimum(job.beta_words, dmn_model.BETA_ONE)
    engine = dmn_model.CellFreeEngine(banks, beta, job.omega_words, job.sigs_per_user)
    dmn_model.run_engine(engine, SWEEPS, 0, dmn_model.GAMMA_MAX)
    noise_fixed = 2.0 ** dmn_model.INV_SIGMA2_F / job.inv_sigma2
    return engine.gamma / 2.0 ** dmn_model.GAMMA_F / noise_fixed, engine


def run_cellfree_trial(index, activity=CELLFREE_ACTIVITY):
    """One job of the cell-free figures, every model on the same Σ̂_b."""
    job = scenario.generate_cellfree(cellfree_seed(index), activity=activity)
    trial = {"active": job.active, "sample_saturated": job.sample_saturated,
             "sigma_y_saturated": job.sigma_y_saturated, "seconds": {}}
    started = time.time()
    trial["fixed"], engine = bit_accurate_cellfree(job)
    trial["saturated"] = engine.saturated
    trial["rejected"] = engine.rejected
    trial["seconds"]["fixed"] = time.time() - started
    for name, options in (("double", {}), ("exact", {"exact": True}),
                          ("strongest", {"beta": scenario.strongest_only(job)})):
        started = time.time()
        trial[name], model = dmn_double.run_cellfree(job, SWEEPS, **options)
        trial[name + "_rejected"] = model.rejected
        trial["seconds"][name] = time.time() - started
    return trial


def count_errors(scores, actives, threshold):
    missed = sum(int(np.sum(a & (s <= threshold))) for s, a in zip(scores, actives))
    alarms = sum(int(np.sum(~a & (s > threshold))) for s, a in zip(scores, actives))
    return missed, alarms


def save_cellfree(trials, path):
    arrays = {name: np.array([trial[name] for trial in trials])
              for name in ("active", *CELLFREE_MODELS, "saturated", "rejected",
                           "double_rejected", "exact_rejected", "strongest_rejected")}
    for name in CELLFREE_MODELS:
        arrays[name + "_seconds"] = np.array([trial["seconds"][name] for trial in trials])
    np.savez_compressed(path, **arrays)


def report_cellfree(trials, args, elapsed, jobs):
    """The three cell-free figures. Returns True when both targets are met."""
    actives = [trial["active"] for trial in trials]
    if args.save_cellfree:
        save_cellfree(trials, args.save_cellfree)
    results = {}
    for name in CELLFREE_MODELS:
        scores = [trial[name] for trial in trials]
        probability, threshold = equal_error(scores, actives)
        results[name] = (probability, threshold) + count_errors(scores, actives, threshold)

    active_users = sum(int(a.sum()) for a in actives)
    print(f"cell-free combining: K=2048 L=100, 4 APs of M=49 at the quadrant centres, "
          f"clusters of the two strongest, path-loss exponent {scenario.PATH_LOSS_EXPONENT}, "
          f"activity {args.cellfree_activity:g}, {SWEEPS} sweeps, mean SNR 10 dB at the "
          f"strongest AP, shadowing {scenario.SHADOWING_DB:g} dB")
    if args.cellfree_activity != CELLFREE_ACTIVITY:
        print(f"activity raised from {CELLFREE_ACTIVITY:g} to {args.cellfree_activity:g}")
    print(f"trials {len(trials)} (seeds {cellfree_seed(0)}..{cellfree_seed(len(trials) - 1)}), "
          f"{active_users} active users of {2048 * len(trials)}, {jobs} processes, "
          f"{elapsed:.0f} s")
    print(f"{'model':28s} {'equal-error':>12s} {'threshold':>10s} {'missed':>7s} "
          f"{'false alarm':>12s} {'errors':>7s} {'s per job':>10s}")
    for name in CELLFREE_MODELS:
        probability, threshold, missed, alarms = results[name]
        seconds = np.mean([trial["seconds"][name] for trial in trials])
        print(f"{CELLFREE_MODELS[name]:28s} {probability:12.5f} {threshold:10.3f} {missed:7d} "
              f"{alarms:12d} {missed + alarms:7d} {seconds:10.1f}")
    print(f"bit-accurate jobs with SATURATED {sum(t['saturated'] for t in trials)}, "
          f"with REJECTED {sum(t['rejected'] for t in trials)}")
    print(f"double jobs with a rejected update: step "
          f"{sum(t['double_rejected'] > 0 for t in trials)}, exact minimum "
          f"{sum(t['exact_rejected'] > 0 for t in trials)}; with clipped samples "
          f"{sum(t['sample_saturated'] for t in trials)}, with clipped Sigma_y "
          f"{sum(t['sigma_y_saturated'] for t in trials)}")

    met = True
    double = results["double"][0]
    double_errors = sum(results["double"][2:4])
    if double_errors < CELLFREE_MIN_ERRORS:
        print(f"MISSED: the double model made {double_errors} errors, fewer than "
              f"{CELLFREE_MIN_ERRORS}; raise the activity (--cellfree-activity)")
        met = False
    ratio = results["fixed"][0] / double if double > 0 else float("inf")
    print(f"(a) bit-accurate against double: ratio {ratio:.4f}, target {TARGET_RATIO:.2f}")
    if ratio > TARGET_RATIO:
        print(f"MISSED: bit-accurate equal-error probability is {ratio:.4f} times the "
              f"double model")
        met = False
    exact = results["exact"][0]
    ratio = double / exact if exact > 0 else float("inf")
    print(f"(b) step against exact minimum, both double: ratio {ratio:.4f}, "
          f"target {TARGET_RATIO:.2f}")
    if ratio > TARGET_RATIO:
        print(f"MISSED: the step's equal-error probability is {ratio:.4f} times the exact "
              f"minimum's")
        met = False
    strongest = results["strongest"][0]
    print(f"(c) strongest AP alone against the step, both double, for information: ratio "
          f"{strongest / double if double > 0 else float('inf'):.4f}")
    if met:
        print("met")
    return met


def collect(results, count, deadline):
    """Trials of an imap in seed order, up to the deadline (wall-clock seconds)."""
    trials = []
    while len(trials) < count:
        try:
            if deadline is None:
                trials.append(next(results))
            else:
                trials.append(results.next(timeout=max(0.0, deadline - time.time())))
        except multiprocessing.TimeoutError:
            break
        print(f"cell-free trial {len(trials) - 1} done", file=sys.stderr, flush=True)
    return trials


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=100)
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1,
                        help="trials run side by side, the core count if not given")
    parser.add_argument("--figure", choices=("activity", "joint", "both", "cellfree", "all"),
                        default="all",
                        help="activity alone at S = 1, joint activity and data at S = 4, "
                             "both of these, the cell-free figures, or all")
    parser.add_argument("--cellfree-activity", type=float, default=CELLFREE_ACTIVITY,
                        help="activity of the cell-free scenario, raised only when the "
                             "double model makes too few errors")
    parser.add_argument("--shadowing", type=float, default=scenario.SHADOWING_DB,
                        help="spread of the user SNR in dB; 0 gives equal power")
    parser.add_argument("--agc-rms", type=float, default=scenario.AGC_RMS,
                        help="sample RMS per part after the AGC, in LSB")
    parser.add_argument("--save", help="write every activity trial's estimates to this .npz file")
    parser.add_argument("--save-cellfree",
                        help="write every cell-free trial's estimates to this .npz file")
    parser.add_argument("--stop-after", type=float, metavar="MINUTES",
                        help="report the cell-free figures over the trials finished by then, "
                             "in seed order, and count the run as missed")
    args = parser.parse_args(argv)
    jobs = max(1, args.jobs)
    options = {"agc_rms": args.agc_rms, "shadowing_db": args.shadowing}

    # The figures share one pool, and their wall-clock times overlap
    started = time.time()
    met = True
    with multiprocessing.Pool(jobs) as pool:
        pending = {}
        if args.figure in ("activity", "both", "all"):
            pending["activity"] = pool.map_async(functools.partial(run_trial, **options),
                                                 range(args.trials), chunksize=1)
        if args.figure in ("joint", "both", "all"):
            pending["joint"] = pool.map_async(functools.partial(run_joint_trial, **options),
                                              range(args.trials), chunksize=1)
        if args.figure in ("cellfree", "all"):
            pending["cellfree"] = pool.imap(
                functools.partial(run_cellfree_trial, activity=args.cellfree_activity),
                range(args.trials), chunksize=1)
        if "activity" in pending:
            trials = pending["activity"].get()
            met &= report_activity(trials, args, time.time() - started, jobs)
        if "joint" in pending:
            trials = pending["joint"].get()
            if "activity" in pending:
                print()
            met &= report_joint(trials, args, time.time() - started, jobs)
        if "cellfree" in pending:
            deadline = None if args.stop_after is None else started + 60.0 * args.stop_after
            trials = collect(pending["cellfree"], args.trials, deadline)
            if len(pending) > 1:
                print()
            elapsed = time.time() - started
            if len(trials) < args.trials:
                pool.terminate()
                print(f"STOPPED after {args.stop_after:g} minutes with {len(trials)} of "
                      f"{args.trials} cell-free trials")
                if trials:
                    print(f"all {args.trials} would need about "
                          f"{elapsed * args.trials / len(trials) / 60:.0f} minutes with "
                          f"{jobs} processes")
                met = False
            if trials:
                met &= report_cellfree(trials, args, elapsed, jobs)
    print(f"\n{args.figure}: {'met' if met else 'MISSED'}, {time.time() - started:.0f} s in all")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
