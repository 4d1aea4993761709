#!/usr/bin/env python3
"""Checks Σ⁻¹ of the double model against a direct inverse after every update."""

import os

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
import tempfile

import numpy as np

import dmn_double
import dmn_model
import gen_job
import scenario

TOLERANCE = 1e-9
SMALL_JOB = dict(num_users=64, sig_len=16, num_antennas=32, activity=0.2)
SMALL_SEED = 11
DEFAULT_SEED = 1000
SWEEPS = 6


class InverseCheck:
    def __init__(self, model):
        self.chips = model.chips
        self.worst = 0.0
        self.first_failure = None
        self.updates = 0

    def __call__(self, model, user, d):
        self.updates += 1
        active = model.gamma > 0
        chips = self.chips[active]
        covariance = (model.noise_power * np.eye(model.sig_len)
                      + (chips.T * model.gamma[active]) @ chips.conj())
        direct = np.linalg.inv(covariance)
        error = np.linalg.norm(model.inverse - direct) / np.linalg.norm(direct)
        self.worst = max(self.worst, error)
        if error > TOLERANCE and self.first_failure is None:
            self.first_failure = (self.updates, user, error)


def run_small(sign):
    job = scenario.generate(SMALL_SEED, **SMALL_JOB)
    model = dmn_double.DoubleModel(job.codes, job.sigma_y_float, job.noise_power, sign=sign)
    check = InverseCheck(model)
    model.after_update = check
    model.run(SWEEPS)
    return check, model


def printed_sign_growth():
    """Update of sweep 1 at which the printed sign takes |Σ⁻¹| past 2^20 (default job)."""
    job = scenario.generate(DEFAULT_SEED)
    model = dmn_double.DoubleModel(job.codes, job.sigma_y_float, job.noise_power, sign=+1)
    for step, user in enumerate(dmn_double.sweep_order(model.num_users, 1)):
        model.update(int(user))
        if np.max(np.abs(model.inverse)) > 2.0 ** 20:
            return step + 1
    return None


CELL_FREE_TOLERANCE = 1e-3
CELL_FREE_ARGS = ["--build", "small", "--K", "64", "--L", "16", "--M", "32", "--seed", "5",
                  "--aps", "4", "--cluster-min", "0", "--no-trace"]


def cell_free_errors(folder):
    """Every bank's Σ⁻¹ in the bit-accurate model after a cell-free job, against
    the direct inverse of σ_b²·I + Σ_k γ̂_k·β_kb·a_k·a_kᴴ, and against the same
    without β (which must miss, or the check has no power)."""
    if gen_job.main(CELL_FREE_ARGS + ["--out", folder]) != 0:
        raise SystemExit("the cell-free job could not be generated")
    memory = dmn_model.Memory()
    with open(os.path.join(folder, "image.hex")) as image:
        for line in image:
            address, value = line.split()
            memory.write(int(address, 16), int(value, 16).to_bytes(16, "little"))
    descriptor = memory.read(0x1000, dmn_model.DESCRIPTOR_BYTES)
    result = dmn_model.run_job(descriptor, memory, "small")
    engine = result.engine
    gamma = engine.gamma / 2.0 ** dmn_model.GAMMA_F
    errors = []
    for ap, bank in enumerate(engine.banks):
        # The last pending update of each bank is dropped with the job
        if bank.pending_g:
            bank._apply_pending()
        estimate = (bank.s_re + 1j * bank.s_im) / 2.0 ** dmn_model.SI_F
        noise = 2.0 ** dmn_model.INV_SIGMA2_F / result.aps[ap]["inv_sigma2"]
        chips = scenario.chips(bank.codes)
        beta = np.repeat(np.array(engine.beta[ap]) / dmn_model.BETA_ONE, engine.sigs_per_user)
        pair = []
        for scale in (beta, beta > 0):
            covariance = noise * np.eye(bank.sig_len) + (chips.T * (gamma * scale)) @ chips.conj()
            direct = np.linalg.inv(covariance)
            pair.append(np.linalg.norm(estimate - direct) / np.linalg.norm(direct))
        errors.append(pair)
    return errors


def main():
    failures = 0

    check, model = run_small(-1)
    print(f"minus sign: {check.updates} updates, worst relative error {check.worst:.2e}, "
          f"{int(np.sum(model.gamma > 0))} users with a non-zero estimate")
    if check.first_failure is not None or check.updates == 0:
        updates, user, error = check.first_failure or (0, -1, float("nan"))
        print(f"FAIL: minus sign misses the direct inverse at update {updates} "
              f"(user {user}), relative error {error:.2e}")
        failures += 1

    check, _ = run_small(+1)
    if check.first_failure is None:
        print("FAIL: the printed plus sign passed the inverse check, so the check has no power")
        failures += 1
    else:
        updates, user, error = check.first_failure
        print(f"plus sign: fails at update {updates} (user {user}), "
              f"relative error {error:.2e}, as it must")

    step = printed_sign_growth()
    if step is None:
        print("plus sign, default job: |Sigma^-1| stays below 2^20 in sweep 1")
    else:
        print(f"plus sign, default job: |Sigma^-1| passes 2^20 at update {step} of sweep 1")

    with tempfile.TemporaryDirectory() as folder:
        errors = cell_free_errors(folder)
    for ap, (error, unscaled) in enumerate(errors):
        print(f"cell-free bank {ap}: relative error {error:.2e}, {unscaled:.2e} without β")
        if not error <= CELL_FREE_TOLERANCE:
            print(f"FAIL: bank {ap} misses the direct inverse of its own covariance")
            failures += 1
        if not unscaled > 10 * CELL_FREE_TOLERANCE:
            print(f"FAIL: bank {ap} also matches the covariance without β, so the check "
                  "has no power")
            failures += 1

    print("inverse check " + ("failed" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
