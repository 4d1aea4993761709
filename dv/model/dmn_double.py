"""Double-precision coordinate descent, the reference for the fixed-point datapath."""

import numpy as np

# Nodes that the word-length study can quantize or watch. Reciprocals are
# quantized by mantissa bits, every other node by fraction bits.
NODES = ("sigma_inv", "b", "c", "t", "q", "inv_c2", "e", "d", "gamma",
         "inv_d", "g", "h", "q_terms", "d_c")
RELATIVE_NODES = ("inv_c2", "inv_d")

# Nodes of the cell-free step: the terms of N and H, 1/H, β and ω, and the
# g_b path (dβ_b, 1/(1 + dβ_b c_b) and g_b)
CELLFREE_NODES = ("n_terms", "h_terms", "inv_h", "beta", "omega", "d_beta", "inv_den", "g")
CELLFREE_RELATIVE_NODES = ("inv_h", "inv_den")


def quantize(value, frac_bits):
    scale = float(1 << frac_bits) if frac_bits >= 0 else 2.0 ** frac_bits
    if np.iscomplexobj(value):
        return (np.floor(value.real * scale + 0.5) + 1j * np.floor(value.imag * scale + 0.5)) / scale
    return np.floor(value * scale + 0.5) / scale


def quantize_mantissa(value, bits):
    if value <= 0:
        return value
    exponent = np.floor(np.log2(value))
    return quantize(value / 2.0 ** exponent, bits - 1) * 2.0 ** exponent


def sweep_order(num_users, sweep):
    step = 2 * sweep - 1
    return (step * np.arange(num_users)) % num_users


class DoubleModel:
    """Coordinate descent on floats.

    sign = -1 is the Sherman–Morrison correction; +1 reproduces the sign
    printed in the reference paper, for the inverse check only.
    """

    def __init__(self, codes, sigma_y, noise_power, sign=-1, quant=None, watch=False):
        self.codes = np.asarray(codes)
        self.num_users, self.sig_len = self.codes.shape
        self.chips = (1j) ** self.codes
        self.sigma_y = np.asarray(sigma_y, dtype=complex)
        self.noise_power = float(noise_power)
        self.sign = sign
        self.quant = dict(quant or {})
        self.watch = watch
        self.maxima = {name: 0.0 for name in NODES}
        self.inverse = np.eye(self.sig_len, dtype=complex) / self.noise_power
        self.diagonal = np.diag_indices(self.sig_len)
        self.gamma = np.zeros(self.num_users)
        self.rejected = 0
        self.after_update = None

    def _node(self, name, value):
        if self.watch:
            if np.iscomplexobj(value):
                peak = max(np.max(np.abs(np.real(value))), np.max(np.abs(np.imag(value))))
            else:
                peak = np.max(np.abs(value))
            if peak > self.maxima[name]:
                self.maxima[name] = float(peak)
        bits = self.quant.get(name)
        if bits is None:
            return value
        if name in RELATIVE_NODES:
            return quantize_mantissa(value, bits)
        return quantize(value, bits)

    def update(self, user):
        a = self.chips[user]

        # b and c
        b = self._node("b", self.inverse @ a)
        c = self._node("c", float(np.real(np.vdot(a, b))))

        # q, with the row sums of the Σ_y pass
        t = self._node("t", self.sigma_y @ b)
        terms = self._node("q_terms", np.real(np.conj(b) * t))
        q = self._node("q", float(np.sum(terms)))

        if c <= 0:
            self.rejected += 1
            return 0.0
        inv_c2 = self._node("inv_c2", 1.0 / (c * c))
        e = self._node("e", (q - c) * inv_c2)

        gamma_old = self.gamma[user]
        f = gamma_old + e
        if f >= 0:
            d = e
            gamma_new = f
        else:
            d = -gamma_old
            gamma_new = 0.0
        d = self._node("d", d)
        gamma_new = self._node("gamma", gamma_new)
        if d == 0:
            self.gamma[user] = gamma_new
            return 0.0

        # rank-1 correction of Σ⁻¹
        denominator = self._node("d_c", 1.0 + d * c)
        if denominator <= 0:
            self.rejected += 1
            return 0.0
        inv_d = self._node("inv_d", 1.0 / denominator)
        g = self._node("g", self.sign * d * inv_d)
        h = self._node("h", g * b)

        # The datapath forms the upper triangle and mirrors it, so a rounded
        # h still leaves Σ⁻¹ Hermitian. Do the same here.
        term = np.triu(np.outer(h, np.conj(b)))
        term = term + np.triu(term, 1).conj().T
        term[self.diagonal] = term[self.diagonal].real
        self.inverse = self._node("sigma_inv", self.inverse + term)
        self.gamma[user] = gamma_new
        return d

    def run(self, sweeps, exit_threshold=None):
        history = []
        for sweep in range(1, sweeps + 1):
            largest = 0.0
            for user in sweep_order(self.num_users, sweep):
                d = self.update(int(user))
                largest = max(largest, abs(d))
                if self.after_update is not None:
                    self.after_update(self, int(user), d)
            history.append(largest)
            if exit_threshold is not None and largest <= exit_threshold:
                break
        return self.gamma.copy(), history


def run_scenario(scenario, sweeps=6, quantized_input=False, **options):
    sigma_y = scenario.sigma_y if quantized_input else scenario.sigma_y_float
    model = DoubleModel(scenario.codes, sigma_y, scenario.noise_power, **options)
    gamma, _ = model.run(sweeps)
    return gamma, model


def group_users(gamma, sigs_per_user, threshold):
    """Per user: largest γ̂, its index (the lowest on a tie), the largest of the
    others and the count above the threshold, as the list scan forms them."""
    groups = np.asarray(gamma, dtype=float).reshape(-1, sigs_per_user)
    data = np.argmax(groups, axis=1)
    largest = groups[np.arange(groups.shape[0]), data]
    if sigs_per_user == 1:
        return largest, data, np.zeros_like(largest), np.zeros(largest.size, dtype=int)
    second = np.sort(groups, axis=1)[:, -2]
    count = np.sum(groups > threshold, axis=1)
    return largest, data, second, count


def cost_slope(delta, beta_c, beta_q, omega):
    """Derivative along γ_k of Σ_b ω_b (log det Σ_b + tr(Σ_b⁻¹ Σ̂_b)) at γ_k + delta."""
    denominator = 1.0 + delta * beta_c
    return float(np.sum(omega * (beta_c * denominator - beta_q) / (denominator * denominator)))


def cost_change(delta, beta_c, beta_q, omega):
    """The same cost at γ_k + delta less its value at γ_k."""
    denominator = 1.0 + delta * beta_c
    return float(np.sum(omega * (np.log(denominator) - delta * beta_q / denominator)))


def bracketed_root(slope, low, high):
    """Root of an increasing sign change of slope in [low, high], to the last bit."""
    for _ in range(2200):
        middle = 0.5 * (low + high)
        if middle <= low or middle >= high:
            break
        if slope(middle) < 0:
            low = middle
        else:
            high = middle
    return high if abs(slope(high)) <= abs(slope(low)) else low


def exact_step(c, q, beta, omega, gamma):
    """Coordinate minimum of the cost along γ_k, clamped at −γ_k.

    Each AP alone has its minimum at (q_b − c_b)/(β_b c_b²), and the slope is
    negative below the smallest of these and positive above the largest, so
    every minimum lies between them. The stationary points are the real roots
    of a polynomial of degree 2C − 1; those split the bracket into pieces of
    one sign each, and every piece boundary where the slope turns from
    negative to positive is refined by bisection on the slope itself.
    """
    beta_c = beta * c
    beta_q = beta * q
    per_ap = (q - c) / (beta * c * c)
    floor = -gamma
    high = float(per_ap.max())
    if high <= floor:
        return floor
    low = max(float(per_ap.min()), floor)

    def slope(delta):
        return cost_slope(delta, beta_c, beta_q, omega)

    if beta.size == 1:
        points = [low, high]
    else:
        # numerator of the slope: Σ_b ω_b (β_b c_b (1 + δ β_b c_b) − β_b q_b) Π_{j≠b} (1 + δ β_j c_j)²
        poly = np.zeros(1)
        for ap in range(beta.size):
            term = np.array([omega[ap] * beta_c[ap] * beta_c[ap],
                             omega[ap] * (beta_c[ap] - beta_q[ap])])
            for other in range(beta.size):
                if other != ap:
                    factor = np.array([beta_c[other], 1.0])
                    term = np.polymul(term, np.polymul(factor, factor))
            poly = np.polyadd(poly, term)
        roots = np.roots(poly)
        inside = sorted(float(root.real) for root in roots
                        if abs(root.imag) <= 1e-9 * max(1.0, abs(root)) and low < root.real < high)
        points = [low] + inside + [high]

    candidates = []
    signs = [slope(0.5 * (left + right)) > 0 for left, right in zip(points[:-1], points[1:])]
    if signs[0]:
        candidates.append(low)
    for piece in range(1, len(signs)):
        if not signs[piece - 1] and signs[piece]:
            left = 0.5 * (points[piece - 1] + points[piece])
            right = 0.5 * (points[piece] + points[piece + 1])
            candidates.append(bracketed_root(slope, left, right))
    if not signs[-1]:
        candidates.append(high)
    if len(candidates) == 1:
        return candidates[0]
    return min(candidates, key=lambda delta: cost_change(delta, beta_c, beta_q, omega))


class CellFreeDouble:
    """Coordinate descent over the covariances of several APs, on floats.

    exact=False takes the engine's step, e = Σ ω β (q − c) / Σ ω β² c², and
    exact=True the coordinate minimum of the cost. beta is B x U, one row of
    U = K/S cluster gains an AP, zero outside a user's cluster.
    """

    def __init__(self, codes, sigma_ys, noise_powers, beta, omega, sigs_per_user=1,
                 exact=False, quant=None):
        self.quant = dict(quant or {})
        self.codes = np.asarray(codes)
        self.num_users, self.sig_len = self.codes.shape
        self.chips = (1j) ** self.codes
        self.sigma_ys = [np.asarray(matrix, dtype=complex) for matrix in sigma_ys]
        self.num_aps = len(self.sigma_ys)
        self.noise_powers = np.broadcast_to(np.asarray(noise_powers, dtype=float),
                                            (self.num_aps,)).copy()
        self.beta = self._node("beta", np.asarray(beta, dtype=float))
        self.omega = self._node("omega", np.asarray(omega, dtype=float))
        self.sigs_per_user = sigs_per_user
        self.exact = exact
        self.inverses = [np.eye(self.sig_len, dtype=complex) / power
                         for power in self.noise_powers]
        self.gamma = np.zeros(self.num_users)
        self.rejected = 0
        self.skipped = 0
        self.smallest_denominator = np.inf
        self.after_update = None

    def _node(self, name, value):
        """value rounded as quant asks for node name, else unchanged."""
        bits = self.quant.get(name)
        if bits is None:
            return value
        if name in CELLFREE_RELATIVE_NODES:
            return np.vectorize(lambda item: quantize_mantissa(item, bits))(value)
        return quantize(value, bits)

    def cluster(self, user):
        return np.flatnonzero(self.beta[:, user // self.sigs_per_user] > 0)

    def step(self, cluster, beta, c, q, gamma_old):
        """d of one user, None when H = Σ ω β² c² is zero and the update is rejected."""
        omega = self.omega[cluster]
        if self.exact:
            return exact_step(c, q, beta, omega, gamma_old)
        total = np.sum(self._node("h_terms", omega * beta * beta * c) * c)
        if total <= 0:
            return None
        numerator = np.sum(self._node("n_terms", omega * beta * (q - c)))
        if "inv_h" in self.quant:
            e = numerator * self._node("inv_h", 1.0 / total)
        else:
            e = numerator / total
        return max(float(e), -gamma_old)

    def update(self, user, sweep=1):
        cluster = self.cluster(user)
        if cluster.size == 0:
            self.skipped += 1
            self.gamma[user] = 0.0
            return 0.0
        a = self.chips[user]
        vectors = [self.inverses[ap] @ a for ap in cluster]
        c = np.array([float(np.real(np.vdot(a, b))) for b in vectors])
        q = np.array([float(np.real(np.vdot(b, self.sigma_ys[ap] @ b)))
                      for ap, b in zip(cluster, vectors)])
        if np.any(c <= 0):
            self.rejected += 1
            return 0.0
        beta = self.beta[cluster, user // self.sigs_per_user]
        gamma_old = self.gamma[user]
        d = self.step(cluster, beta, c, q, gamma_old)
        if d is None:
            self.rejected += 1
            return 0.0
        if d == 0:
            return 0.0
        d_beta = self._node("d_beta", d * beta)
        denominators = 1.0 + d_beta * c
        if np.any(denominators <= 0):
            self.rejected += 1
            return 0.0
        self.smallest_denominator = min(self.smallest_denominator, float(denominators.min()))
        if "inv_den" in self.quant:
            gains = self._node("g", -d_beta * self._node("inv_den", 1.0 / denominators))
        else:
            gains = self._node("g", -d_beta / denominators)
        for ap, b, g in zip(cluster, vectors, gains):
            term = np.triu(g * np.outer(b, np.conj(b)))
            term = term + np.triu(term, 1).conj().T
            term[np.diag_indices(self.sig_len)] = term.diagonal().real
            self.inverses[ap] = self.inverses[ap] + term
        self.gamma[user] = max(gamma_old + d, 0.0)
        return d

    def run(self, sweeps, exit_threshold=None):
        history = []
        for sweep in range(1, sweeps + 1):
            largest = 0.0
            for user in sweep_order(self.num_users, sweep):
                d = self.update(int(user), sweep)
                largest = max(largest, abs(d))
                if self.after_update is not None:
                    self.after_update(self, int(user), d)
            history.append(largest)
            if exit_threshold is not None and largest <= exit_threshold:
                break
        return self.gamma.copy(), history


def run_cellfree(job, sweeps=6, quantized_input=False, exact=False, beta=None, omega=None,
                 quant=None):
    """γ̂ of a scenario.CellFreeScenario, in units of σ²."""
    sigma_ys = job.sigma_y if quantized_input else job.sigma_y_float
    model = CellFreeDouble(job.codes, sigma_ys, job.noise_power,
                           job.beta if beta is None else beta,
                           job.omega if omega is None else omega,
                           job.sigs_per_user, exact=exact, quant=quant)
    gamma, _ = model.run(sweeps)
    return gamma / job.noise_power, model


class CellFreeInverseCheck:
    """Distance of every AP's Σ⁻¹ from the inverse of its Σ_b after each update."""

    def __init__(self):
        self.worst = 0.0
        self.updates = 0

    def __call__(self, model, user, d):
        self.updates += 1
        users = model.beta.shape[1]
        for ap in range(model.num_aps):
            power = model.gamma * np.repeat(model.beta[ap], model.num_users // users)
            chips = model.chips[power > 0]
            covariance = (model.noise_powers[ap] * np.eye(model.sig_len)
                          + (chips.T * power[power > 0]) @ chips.conj())
            direct = np.linalg.inv(covariance)
            error = np.linalg.norm(model.inverses[ap] - direct) / np.linalg.norm(direct)
            self.worst = max(self.worst, error)


def fixed_point_step_check(rng, cases=2000):
    """The bit-accurate combined step against this model's step on the same
    c, q, β and ω, and its rejections. Returns the number of failures."""
    import dmn_model

    failures = 0
    worst_e = worst_g = 0.0
    for _ in range(cases):
        size = int(rng.integers(1, 5))
        beta_words = rng.integers(300, dmn_model.BETA_ONE + 1, size)
        beta_words[0] = dmn_model.BETA_ONE
        weight_words = rng.integers(0x2000, dmn_model.WEIGHT_ONE + 1, size)
        c = rng.uniform(0.05, 2.0, size)
        q = c * rng.uniform(0.2, 5.0, size)
        c_words = [int(round(value * 2.0 ** dmn_model.C_F)) for value in c]
        q_words = [int(round(value * 2.0 ** dmn_model.Q_F)) for value in q]
        c = np.array(c_words) / 2.0 ** dmn_model.C_F
        q = np.array(q_words) / 2.0 ** dmn_model.Q_F
        beta = beta_words / float(dmn_model.BETA_ONE)
        omega = weight_words / float(dmn_model.WEIGHT_ONE)

        # γ_old high enough that e is never clamped
        e = float(np.sum(omega * beta * (q - c)) / np.sum(omega * beta * beta * c * c))
        gamma_old = int(2.0 ** dmn_model.E_F * max(0.0, -e)) + (1 << dmn_model.E_F)
        step = dmn_model.combined_step(gamma_old, c_words, q_words,
                                       [int(value) for value in beta_words],
                                       [int(value) for value in weight_words])
        error = abs(step.e / 2.0 ** dmn_model.E_F - e) / max(1.0, abs(e))
        worst_e = max(worst_e, error)
        if error > 1e-4 or step.rejected:
            failures += 1
            continue
        d = step.d / 2.0 ** dmn_model.E_F
        denominators = 1.0 + d * beta * c
        if denominators.min() < 0.05:
            continue
        g = -d * beta / denominators
        fixed = np.array(step.g) / 2.0 ** dmn_model.G_F
        error = float(np.max(np.abs(fixed - g))) / max(1.0, float(np.max(np.abs(g))))
        worst_g = max(worst_g, error)
        if error > 1e-4:
            failures += 1

    # Rejections: c ≤ 0 on any AP, and H = 0 when every u_i rounds to zero
    gamma_old = 5 << dmn_model.E_F
    rejects = (([1 << dmn_model.C_F, 0], [1 << dmn_model.Q_F] * 2, [dmn_model.BETA_ONE] * 2),
               ([1, 1], [1 << dmn_model.Q_F] * 2, [1, 1]))
    for c_words, q_words, beta_words in rejects:
        step = dmn_model.combined_step(gamma_old, c_words, q_words, beta_words,
                                       [dmn_model.WEIGHT_ONE] * 2)
        if (step.rejected != dmn_model.REJECT_C or step.gamma_new != gamma_old or step.d != 0
                or any(step.g)):
            failures += 1
    print(f"bit-accurate combined step against the double step, {cases} clusters of 1 to 4: "
          f"largest relative error of e {worst_e:.1e}, of g {worst_g:.1e}; "
          f"{len(rejects)} rejection cases")
    return failures


def self_check():
    """Small cell-free cases: the step against the exact minimum, Σ⁻¹ of
    every AP against a direct inverse, and the bit-accurate step."""
    import scenario

    failures = 0
    tolerance = 1e-9
    # A removal with 1 + dβc near zero magnifies the rounding of Σ⁻¹ by about
    # its inverse, and the exact minimum removes users closer to that edge
    inverse_tolerance = {False: 1e-9, True: 1e-8}

    # One AP in every cluster: the step is the exact minimum
    for seed in (21, 22):
        job = scenario.small_cellfree(seed, num_aps=3, cluster_size=1, sigs_per_user=2,
                                      activity=0.4)
        runs = {}
        for exact in (False, True):
            model = CellFreeDouble(job.codes, job.sigma_y_float, job.noise_power, job.beta,
                                   job.omega, job.sigs_per_user, exact=exact)
            runs[exact] = model.run(4)[0]
        scale = max(1.0, float(np.max(np.abs(runs[False]))))
        error = float(np.max(np.abs(runs[False] - runs[True]))) / scale
        print(f"one AP a cluster, seed {seed}: step against exact minimum, largest relative "
              f"difference of γ̂ {error:.1e}")
        if error > tolerance:
            failures += 1

    # Clusters of two to four: the exact minimum has zero slope, or sits at −γ
    # with a positive slope, and its cost is no higher than the step's
    rng = np.random.default_rng(5)
    worst_slope = 0.0
    higher = 0
    for _ in range(2000):
        size = int(rng.integers(2, 5))
        beta = rng.uniform(0.01, 1.0, size)
        beta[0] = 1.0
        c = rng.uniform(0.05, 2.0, size)
        q = c * rng.uniform(0.2, 5.0, size)
        omega = rng.uniform(0.3, 1.0, size)
        gamma = float(rng.uniform(0.0, 3.0))
        delta = exact_step(c, q, beta, omega, gamma)
        slope = cost_slope(delta, beta * c, beta * q, omega)
        scale = float(np.sum(omega * beta * c))
        if delta > -gamma:
            worst_slope = max(worst_slope, abs(slope) / scale)
        elif slope < -1e-12 * scale:
            failures += 1
        step = max(float(np.sum(omega * beta * (q - c)) / np.sum(omega * beta * beta * c * c)),
                   -gamma)
        if cost_change(delta, beta * c, beta * q, omega) > \
                cost_change(step, beta * c, beta * q, omega) + 1e-12:
            higher += 1
    print(f"random clusters of 2 to 4: largest relative slope at the exact minimum "
          f"{worst_slope:.1e}, {higher} cases with the step's cost below it")
    if worst_slope > 1e-9 or higher:
        failures += 1

    # Σ⁻¹ of each AP stays the inverse of its Σ_b, for the step and the exact minimum
    for exact in (False, True):
        job = scenario.small_cellfree(31, num_aps=4, cluster_size=3, sigs_per_user=2,
                                      activity=0.4, empty_users=3)
        model = CellFreeDouble(job.codes, job.sigma_y_float, job.noise_power, job.beta,
                               job.omega, job.sigs_per_user, exact=exact)
        check = CellFreeInverseCheck()
        model.after_update = check
        model.run(4)
        label = "exact minimum" if exact else "step"
        print(f"inverse check, {label}: {check.updates} updates over 4 APs, worst relative "
              f"error {check.worst:.1e} (limit {inverse_tolerance[exact]:.0e}), smallest "
              f"1 + d*beta*c {model.smallest_denominator:.1e}, {model.rejected} rejected, "
              f"{model.skipped} visits of users with no AP")
        if check.updates == 0 or check.worst > inverse_tolerance[exact] or model.skipped == 0:
            failures += 1

    failures += fixed_point_step_check(np.random.default_rng(7))

    print(f"cell-free double model: {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    raise SystemExit(self_check())
