"""Double-precision coordinate descent, the reference for the fixed-point datapath."""

import numpy as np

# Nodes that the word-length study can quantize or watch. Reciprocals are
# quantized by mantissa bits, every other node by fraction bits.
NODES = ("sigma_inv", "b", "c", "t", "q", "inv_c2", "e", "d", "gamma",
         "inv_d", "g", "h", "q_terms", "d_c")
RELATIVE_NODES = ("inv_c2", "inv_d")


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
