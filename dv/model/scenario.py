"""Random-access scenario: signatures, activity, antenna samples and Σ_y."""

import os

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

from dataclasses import dataclass

import numpy as np

SAMPLE_MIN = -256
SAMPLE_MAX = 255
SIGMA_Y_MAX = (1 << 14) - 1
INV_SIGMA2_FRAC = 29
AGC_RMS = 16.0
SHADOWING_DB = 3.0


@dataclass
class Scenario:
    codes: np.ndarray          # K x L chip codes, a = j**code
    active: np.ndarray         # K booleans
    gamma: np.ndarray          # true γ of every user, in sample units
    samples: np.ndarray        # L x M complex integers after AGC, S9.0
    samples_float: np.ndarray  # the same before rounding and saturation
    sigma_y: np.ndarray        # L x L complex integers, S15.0, as the sample variant builds it
    sigma_y_float: np.ndarray  # Y·Yᴴ/M of the unrounded samples
    noise_power: float         # σ² in sample units
    inv_sigma2: int            # U3.29
    inv_m: int                 # U0.16
    sample_saturated: bool
    sigma_y_saturated: bool
    sigs_per_user: int = 1
    users_active: np.ndarray = None  # U booleans
    data: np.ndarray = None          # U data values, the signature each user sends


def chips(codes):
    return (1j) ** codes


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def build_sigma_y(samples, num_antennas):
    """Σ_y as the sample variant forms it: exact sum, one scale by 1/M, S15 clamp."""
    inv_m = int(round(65536 / num_antennas))
    y_re = samples.real.astype(np.int64)
    y_im = samples.imag.astype(np.int64)

    # acc = Σ_m y_r·conj(y_j)
    acc_re = y_re @ y_re.T + y_im @ y_im.T
    acc_im = y_im @ y_re.T - y_re @ y_im.T

    part_re = rnd(acc_re * inv_m, 16)
    part_im = rnd(acc_im * inv_m, 16)
    saturated = bool(np.any(part_re > SIGMA_Y_MAX) or np.any(part_re < -SIGMA_Y_MAX - 1)
                     or np.any(part_im > SIGMA_Y_MAX) or np.any(part_im < -SIGMA_Y_MAX - 1))
    part_re = np.clip(part_re, -SIGMA_Y_MAX - 1, SIGMA_Y_MAX)
    part_im = np.clip(part_im, -SIGMA_Y_MAX - 1, SIGMA_Y_MAX)
    np.fill_diagonal(part_im, 0)
    return part_re + 1j * part_im, inv_m, saturated


def user_gains(rng, num_users, snr_db, power_model, shadowing_db):
    """Per-user received power γ_k/σ² for a user that is active."""
    snr = 10.0 ** (snr_db / 10.0)
    if power_model == "equal":
        return np.full(num_users, snr)
    if power_model == "shadowed":
        # Log-normal spread around a 10 dB mean (in dB), as left over by
        # open-loop power control.
        spread = rng.normal(0.0, shadowing_db, num_users)
        return snr * 10.0 ** (spread / 10.0)
    raise ValueError(f"unknown power model {power_model}")


def sent_signatures(rng, num_users, sigs_per_user, activity, snr_db, power_model,
                    shadowing_db, no_active, two_signature_users):
    """Activity and power of every signature when users own several.

    Each active user sends the signature that its random data value picks.
    The first two_signature_users active users also send the one of the data
    value with the lowest bit flipped, at the same power.
    """
    users = num_users // sigs_per_user
    users_active = rng.random(users) < activity
    if no_active:
        users_active[:] = False
    relative = user_gains(rng, users, snr_db, power_model, shadowing_db)
    data = rng.integers(0, sigs_per_user, size=users)

    active = np.zeros(num_users, dtype=bool)
    gamma_rel = np.zeros(num_users)
    senders = np.flatnonzero(users_active)
    chosen = senders * sigs_per_user + data[senders]
    active[chosen] = True
    gamma_rel[chosen] = relative[senders]
    extra = senders[:two_signature_users]
    second = extra * sigs_per_user + (data[extra] ^ 1)
    active[second] = True
    gamma_rel[second] = relative[extra]
    return active, gamma_rel, users_active, data


def generate(seed, num_users=2048, sig_len=100, num_antennas=196, activity=0.1,
             snr_db=10.0, power_model="shadowed", shadowing_db=SHADOWING_DB,
             no_active=False, agc_rms=AGC_RMS, sigs_per_user=1, two_signature_users=0):
    """One job of num_users signatures; with sigs_per_user above 1 the activity
    applies to the num_users / sigs_per_user users."""
    rng = np.random.default_rng(seed)

    codes = rng.integers(0, 4, size=(num_users, sig_len), dtype=np.int64)
    if sigs_per_user == 1:
        active = rng.random(num_users) < activity
        if no_active:
            active[:] = False
        relative = user_gains(rng, num_users, snr_db, power_model, shadowing_db)
        gamma_rel = np.where(active, relative, 0.0)
        users_active = active.copy()
        data = np.zeros(num_users, dtype=np.int64)
    else:
        active, gamma_rel, users_active, data = sent_signatures(
            rng, num_users, sigs_per_user, activity, snr_db, power_model, shadowing_db,
            no_active, two_signature_users)

    # received signal, σ² = 1 before the AGC
    index = np.flatnonzero(active)
    fading = (rng.standard_normal((index.size, num_antennas))
              + 1j * rng.standard_normal((index.size, num_antennas))) / np.sqrt(2.0)
    noise = (rng.standard_normal((sig_len, num_antennas))
             + 1j * rng.standard_normal((sig_len, num_antennas))) / np.sqrt(2.0)
    received = chips(codes[index]).T @ (np.sqrt(gamma_rel[index])[:, None] * fading) + noise

    # block AGC to a fixed RMS per part
    rms = np.sqrt(np.mean(received.real ** 2 + received.imag ** 2) / 2.0)
    gain = agc_rms / rms
    scaled = received * gain
    quant_re = np.floor(scaled.real + 0.5)
    quant_im = np.floor(scaled.imag + 0.5)
    sample_saturated = bool(np.any(quant_re > SAMPLE_MAX) or np.any(quant_re < SAMPLE_MIN)
                            or np.any(quant_im > SAMPLE_MAX) or np.any(quant_im < SAMPLE_MIN))
    samples = (np.clip(quant_re, SAMPLE_MIN, SAMPLE_MAX)
               + 1j * np.clip(quant_im, SAMPLE_MIN, SAMPLE_MAX))

    sigma_y, inv_m, sigma_y_saturated = build_sigma_y(samples, num_antennas)
    noise_power = gain * gain
    inv_sigma2 = int(min(max(round(2.0 ** INV_SIGMA2_FRAC / noise_power), 1), (1 << 32) - 1))

    return Scenario(
        codes=codes,
        active=active,
        gamma=gamma_rel * noise_power,
        samples=samples,
        samples_float=scaled,
        sigma_y=sigma_y,
        sigma_y_float=scaled @ scaled.conj().T / num_antennas,
        noise_power=noise_power,
        inv_sigma2=inv_sigma2,
        inv_m=inv_m,
        sample_saturated=sample_saturated,
        sigma_y_saturated=sigma_y_saturated,
        sigs_per_user=sigs_per_user,
        users_active=users_active,
        data=data,
    )
