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


# Cell-free layout: a unit square with one AP at the centre of each quadrant
AP_POSITIONS = np.array([[0.25, 0.25], [0.75, 0.25], [0.25, 0.75], [0.75, 0.75]])
PATH_LOSS_EXPONENT = 3.7
BETA_ONE = 1 << 15
OMEGA_ONE = 1 << 15


@dataclass
class CellFreeScenario:
    codes: np.ndarray          # K x L chip codes
    active: np.ndarray         # K booleans (signatures sent)
    gamma: np.ndarray          # true γ of every signature at its user's strongest AP
    beta: np.ndarray           # B x U cluster gains as the host supplies them, 0 outside C_k
    beta_words: np.ndarray     # the same in U1.15 words
    beta_true: np.ndarray      # B x U path-loss ratios the samples were made with
    omega: np.ndarray          # B AP weights M_b / max M
    omega_words: np.ndarray    # the same in U1.15 words
    num_antennas: np.ndarray   # B values of M_b
    samples: list              # per AP, L x M_b complex S9.0 samples
    sigma_y: list              # per AP, L x L complex integers, S15.0
    sigma_y_float: list        # per AP, Y·Yᴴ/M_b of the unrounded samples
    inv_m: list                # per AP, U0.16
    noise_power: float         # σ² in sample units, the same at every AP
    inv_sigma2: int            # U3.29
    sample_saturated: bool
    sigma_y_saturated: bool
    sigs_per_user: int = 1
    users_active: np.ndarray = None
    data: np.ndarray = None

    @property
    def num_aps(self):
        return self.beta.shape[0]

    def cluster(self, signature):
        return np.flatnonzero(self.beta[:, signature // self.sigs_per_user] > 0)


def path_loss_ratios(rng, users, ap_positions, exponent):
    """Gain of every AP relative to each user's strongest, for users placed
    uniformly in the unit square."""
    position = rng.random((users, 2))
    distance = np.linalg.norm(position[None, :, :] - ap_positions[:, None, :], axis=2)
    gain = distance ** -exponent
    return gain / gain.max(axis=0)


def cluster_betas(ratios, cluster_size, empty_users=0, rng=None):
    """β of the host: the cluster_size strongest APs keep their ratio, the
    others are zero. cluster_size may also give one size a user. empty_users
    users, chosen at random, get no AP."""
    num_aps, users = ratios.shape
    sizes = np.broadcast_to(np.asarray(cluster_size), (users,))
    order = np.argsort(-ratios, axis=0, kind="stable")
    beta = np.zeros_like(ratios)
    for rank in range(num_aps):
        rows = order[rank]
        keep = rank < sizes
        beta[rows[keep], np.flatnonzero(keep)] = ratios[rows[keep], np.flatnonzero(keep)]
    words = np.minimum(np.floor(beta * BETA_ONE + 0.5), BETA_ONE).astype(np.int64)
    # A tiny ratio rounds to zero; such an AP leaves the cluster in both forms
    beta = np.where(words > 0, words / BETA_ONE, 0.0)
    if empty_users:
        chosen = rng.choice(users, size=min(empty_users, users), replace=False)
        beta[:, chosen] = 0.0
        words[:, chosen] = 0
    return beta, words


def generate_cellfree(seed, num_users=2048, sig_len=100, num_antennas=(49, 49, 49, 49),
                      activity=0.1, snr_db=10.0, power_model="shadowed",
                      shadowing_db=SHADOWING_DB, cluster_size=2, sigs_per_user=1,
                      agc_rms=AGC_RMS, exponent=PATH_LOSS_EXPONENT, ap_positions=None,
                      empty_users=0, no_active=False, beta_override=None, codes=None):
    """One cell-free job. Every AP receives every active user with its true
    path loss, and the host's β keeps only the cluster_size strongest APs.
    One AGC gain serves all APs, so they share σ² and γ keeps the units of
    the strongest AP. beta_override (B x U words) replaces the host's β, and
    codes, when given, the drawn signatures."""
    rng = np.random.default_rng([seed, 0xCF])
    num_antennas = np.asarray(num_antennas, dtype=np.int64)
    num_aps = num_antennas.size
    if ap_positions is None:
        ap_positions = AP_POSITIONS[:num_aps]
    users = num_users // sigs_per_user

    drawn = rng.integers(0, 4, size=(num_users, sig_len), dtype=np.int64)
    codes = drawn if codes is None else np.asarray(codes, dtype=np.int64)
    if sigs_per_user == 1:
        active = rng.random(num_users) < activity
        if no_active:
            active[:] = False
        gamma_rel = np.where(active, user_gains(rng, num_users, snr_db, power_model,
                                                shadowing_db), 0.0)
        users_active = active.copy()
        data = np.zeros(num_users, dtype=np.int64)
    else:
        active, gamma_rel, users_active, data = sent_signatures(
            rng, num_users, sigs_per_user, activity, snr_db, power_model, shadowing_db,
            no_active, 0)

    ratios = path_loss_ratios(rng, users, np.asarray(ap_positions, dtype=float), exponent)
    beta, beta_words = cluster_betas(ratios, cluster_size, empty_users, rng)
    if beta_override is not None:
        beta_words = np.asarray(beta_override, dtype=np.int64)
        beta = np.minimum(beta_words, BETA_ONE) / BETA_ONE
    omega_words = np.floor(num_antennas / num_antennas.max() * OMEGA_ONE + 0.5).astype(np.int64)

    # received signal of every AP, σ² = 1 before the AGC
    index = np.flatnonzero(active)
    received = []
    for ap in range(num_aps):
        power = gamma_rel[index] * ratios[ap, index // sigs_per_user]
        fading = (rng.standard_normal((index.size, num_antennas[ap]))
                  + 1j * rng.standard_normal((index.size, num_antennas[ap]))) / np.sqrt(2.0)
        noise = (rng.standard_normal((sig_len, num_antennas[ap]))
                 + 1j * rng.standard_normal((sig_len, num_antennas[ap]))) / np.sqrt(2.0)
        received.append(chips(codes[index]).T @ (np.sqrt(power)[:, None] * fading) + noise)

    # one block AGC over the APs together
    every = np.concatenate([part.reshape(-1) for part in received])
    rms = np.sqrt(np.mean(every.real ** 2 + every.imag ** 2) / 2.0)
    gain = agc_rms / rms
    samples, sigma_y, sigma_y_float, inv_m = [], [], [], []
    sample_saturated = sigma_y_saturated = False
    for ap in range(num_aps):
        scaled = received[ap] * gain
        quant_re = np.floor(scaled.real + 0.5)
        quant_im = np.floor(scaled.imag + 0.5)
        sample_saturated |= bool(np.any(quant_re > SAMPLE_MAX) or np.any(quant_re < SAMPLE_MIN)
                                 or np.any(quant_im > SAMPLE_MAX) or np.any(quant_im < SAMPLE_MIN))
        quantized = (np.clip(quant_re, SAMPLE_MIN, SAMPLE_MAX)
                     + 1j * np.clip(quant_im, SAMPLE_MIN, SAMPLE_MAX))
        matrix, ap_inv_m, saturated = build_sigma_y(quantized, int(num_antennas[ap]))
        sigma_y_saturated |= saturated
        samples.append(quantized)
        sigma_y.append(matrix)
        sigma_y_float.append(scaled @ scaled.conj().T / num_antennas[ap])
        inv_m.append(ap_inv_m)
    noise_power = gain * gain
    inv_sigma2 = int(min(max(round(2.0 ** INV_SIGMA2_FRAC / noise_power), 1), (1 << 32) - 1))

    return CellFreeScenario(
        codes=codes, active=active, gamma=gamma_rel * noise_power, beta=beta,
        beta_words=beta_words, beta_true=ratios, omega=omega_words / OMEGA_ONE,
        omega_words=omega_words, num_antennas=num_antennas, samples=samples,
        sigma_y=sigma_y, sigma_y_float=sigma_y_float, inv_m=inv_m, noise_power=noise_power,
        inv_sigma2=inv_sigma2, sample_saturated=sample_saturated,
        sigma_y_saturated=sigma_y_saturated, sigs_per_user=sigs_per_user,
        users_active=users_active, data=data)


def strongest_only(job):
    """β of the same job with each user's cluster cut to its strongest AP."""
    strongest = np.argmax(job.beta_true, axis=0)
    users = job.beta.shape[1]
    beta = np.zeros_like(job.beta)
    keep = job.beta[strongest, np.arange(users)] > 0
    beta[strongest[keep], np.flatnonzero(keep)] = 1.0
    return beta


def small_cellfree(seed, num_aps=2, cluster_size=2, sigs_per_user=1, num_users=64, sig_len=16,
                   num_antennas=None, activity=0.2, empty_users=0, mixed=False, **options):
    """Small cell-free job for the generators: K = 64, L = 16, B APs with M_b
    of 16 to 48, clusters of cluster_size APs (of 1 to cluster_size with
    mixed) and some users with none."""
    rng = np.random.default_rng([seed, 0x5C])
    if num_antennas is None:
        num_antennas = rng.integers(16, 49, size=num_aps)
    if mixed:
        cluster_size = rng.integers(1, cluster_size + 1, size=num_users // sigs_per_user)
    corners = AP_POSITIONS if num_aps <= 4 else rng.random((num_aps, 2))
    return generate_cellfree(seed, num_users, sig_len, num_antennas, activity,
                             cluster_size=cluster_size, sigs_per_user=sigs_per_user,
                             ap_positions=corners[:num_aps], empty_users=empty_users,
                             **options)
