#!/usr/bin/env python3
"""Write the scalar-element test vectors and their expected results.

The arithmetic follows the datapath specification, section "One update,
exactly", and for a cluster of access points the team's cell-free contract,
section "Arithmetic", with Python integers throughout. Usage:

    scalar_vectors.py OUT_DIR [--small] [--seed N] [--random N] [--clusters N]
                      [--model-check N]

With --model-check N it also runs N random clusters through the bit-accurate
model's combined_step and fails on any difference from the reference here.
"""

import argparse
import os
import random

# Widths and fraction bits of the datapath specification
B_W = 32
B_F = 26
SY_W = 15
C_W = 40
C_F = 26
Q_W = 40
Q_F = 16
GAMMA_W = 39
E_W = 41
E_F = 22
G_W = 52
G_F = 30
RECIP_T = 32

GAMMA_MAX = (1 << GAMMA_W) - 1
ROW_SHIFT = 2 * B_F - Q_F    # row terms rnd(Re(conj(b)·t), ROW_SHIFT)
Q_ALIGN = C_F - Q_F          # N = q·2^Q_ALIGN − c
E_SHIFT = C_F + E_F          # e = rnd(N·m, n + 32 − E_SHIFT)
G_SHIFT = C_F + G_F          # g = rnd(−d·m, n + 32 − G_SHIFT)
DENOM_ONE = 1 << (E_F + C_F)  # the one of D = 1 + d·c
BETA_ONE = 1 << 15            # β and ω, U1.15
WEIGHT_F = 30                 # w1 = ω·β and w2, U2.30
NBANKS_MAX = 4


def t_width(small):
    lanes = 16 if small else 128
    return SY_W + B_W + 2 + (lanes - 1).bit_length()


# Operators of the section "Rounding and saturation"
def rnd(value, shift):
    if shift > 0:
        return (value + (1 << (shift - 1))) >> shift
    return value << -shift


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    clamped = min(max(value, low), high)
    return clamped, clamped != value


def recip(x):
    assert x > 0
    n = x.bit_length() - 1
    if n > RECIP_T - 1:
        xt = x >> (n - (RECIP_T - 1))
    else:
        xt = x << ((RECIP_T - 1) - n)
    m = ((1 << 63) - 1) // xt
    assert (1 << 31) <= m < (1 << 32)
    return m, n


def row_term(b_re, b_im, t_re, t_im):
    return rnd(b_re * t_re + b_im * t_im, ROW_SHIFT)


def update(c, gamma_old, cycles):
    """One coordinate update; returns the expected outputs and intermediates."""
    acc = 0
    for cycle in cycles:
        if cycle["nat"]:
            acc += row_term(*cycle["nat_val"])
        if cycle["ref"]:
            acc += row_term(*cycle["ref_val"])
    q, q_sat = sat(acc, Q_W)
    out = {"q": q, "q_sat": q_sat, "e": None, "D": None, "e_sat": False,
           "clip": False, "g_sat": False}

    def finish(d, g, gamma, rejected, saturated):
        out.update(d=d, g=g, gamma=gamma, rejected=rejected,
                   saturated=saturated)
        return out

    if c <= 0:
        return finish(0, 0, gamma_old, True, q_sat)

    m, n = recip(c * c)
    big_n = q * (1 << Q_ALIGN) - c
    e, e_sat = sat(rnd(big_n * m, n + RECIP_T - E_SHIFT), E_W)
    out["e"] = e
    out["e_sat"] = e_sat
    f = gamma_old + e
    clip = False
    if f >= 0:
        gamma_new = min(f, GAMMA_MAX)
        clip = gamma_new != f
        d = gamma_new - gamma_old
    else:
        gamma_new = 0
        d = -gamma_old
    out["clip"] = clip
    saturated = q_sat or e_sat or clip

    if d == 0:
        return finish(0, 0, gamma_new, False, saturated)

    big_d = DENOM_ONE + d * c
    out["D"] = big_d
    if big_d <= 0:
        return finish(0, 0, gamma_old, True, saturated)

    m, n = recip(big_d)
    g, g_sat = sat(rnd(-d * m, n + RECIP_T - G_SHIFT), G_W)
    out["g_sat"] = g_sat
    return finish(d, g, gamma_new, False, saturated or g_sat)


def q_sum(cycles):
    acc = 0
    for cycle in cycles:
        if cycle["nat"]:
            acc += row_term(*cycle["nat_val"])
        if cycle["ref"]:
            acc += row_term(*cycle["ref_val"])
    return sat(acc, Q_W)


def cluster_update(gamma_old, positions):
    """One update over a cluster; positions hold c, beta, weight and cycles.

    H = 0 with every c positive has no reciprocal; the scalar element
    rejects that update as it rejects c <= 0.
    """
    qs = [q_sum(p["cycles"]) for p in positions]
    q_sat = any(flag for _, flag in qs)
    out = {"q": [q for q, _ in qs], "q_sat": q_sat, "e": None, "e_sat": False,
           "clip": False, "g_sat": False, "D": [], "H": None}

    def finish(d, g, gamma, rejected, saturated):
        g = g + [0] * (NBANKS_MAX - len(g))
        out.update(d=d, g=g, gamma=gamma, rejected=rejected,
                   saturated=saturated)
        return out

    count = len(positions)
    if any(p["c"] <= 0 for p in positions):
        return finish(0, [], gamma_old, True, q_sat)
    big_n = 0
    big_h = 0
    for p, (q, _) in zip(positions, qs):
        w1 = p["weight"] * p["beta"]
        w2 = rnd(w1 * p["beta"], 15)
        big_n += rnd(w1 * (q * (1 << Q_ALIGN) - p["c"]), WEIGHT_F)
        u = rnd(w2 * p["c"], WEIGHT_F)
        big_h += u * p["c"]
    out["H"] = big_h
    if big_h == 0:
        return finish(0, [], gamma_old, True, q_sat)

    m, n = recip(big_h)
    e, e_sat = sat(rnd(big_n * m, n + RECIP_T - E_SHIFT), E_W)
    out["e"] = e
    out["e_sat"] = e_sat
    f = gamma_old + e
    clip = False
    if f >= 0:
        gamma_new = min(f, GAMMA_MAX)
        clip = gamma_new != f
        d = gamma_new - gamma_old
    else:
        gamma_new = 0
        d = -gamma_old
    out["clip"] = clip
    saturated = q_sat or e_sat or clip
    if d == 0:
        return finish(0, [0] * count, gamma_new, False, saturated)

    scaled = [rnd(d * p["beta"], 15) for p in positions]
    dens = [DENOM_ONE + db * p["c"] for db, p in zip(scaled, positions)]
    out["D"] = dens
    if any(den <= 0 for den in dens):
        return finish(0, [], gamma_old, True, saturated)
    gs = []
    for db, den in zip(scaled, dens):
        m, n = recip(den)
        g, g_sat = sat(rnd(-db * m, n + RECIP_T - G_SHIFT), G_W)
        out["g_sat"] = out["g_sat"] or g_sat
        gs.append(g)
    return finish(d, gs, gamma_new, False, saturated or out["g_sat"])


# Stimulus helpers
def signed_range(width):
    return -(1 << (width - 1)), (1 << (width - 1)) - 1


def log_int(rng, bits, signed=True):
    """Integer of random magnitude (log-uniform in bit length)."""
    k = rng.randint(0, bits)
    value = rng.randint(0, (1 << k) - 1) if k else 0
    if signed and rng.random() < 0.5:
        value = -value
    return value


def clamp(value, width):
    low, high = signed_range(width)
    return min(max(value, low), high)


def empty_cycle(gap=0):
    return {"gap": gap, "nat": 0, "nat_val": (0, 0, 0, 0),
            "ref": 0, "ref_val": (0, 0, 0, 0)}


def cycles_for_q(q_value, t_w, gap=0):
    """One wordline whose single native row sums to q_value exactly."""
    cycle = empty_cycle(gap)
    cycle["nat"] = 1
    t_value = q_value << (ROW_SHIFT - B_F)
    cycle["nat_val"] = (1 << B_F, 0, t_value, 0)
    assert row_term(*cycle["nat_val"]) == q_value
    assert signed_range(t_w)[0] <= t_value <= signed_range(t_w)[1]
    return [cycle]


def random_cycles(rng, t_w, count, style):
    cycles = []
    for index in range(count):
        gap = 0 if rng.random() < 0.8 else rng.randint(1, 3)
        cycle = empty_cycle(gap)
        for side in ("nat", "ref"):
            present = 1 if rng.random() < 0.9 else 0
            if style == "full":
                parts = tuple(rng.randint(*signed_range(w))
                              for w in (B_W, B_W, t_w, t_w))
            else:
                b_bits = rng.randint(4, B_W - 1)
                t_bits = rng.randint(8, t_w - 1)
                parts = (clamp(log_int(rng, b_bits), B_W),
                         clamp(log_int(rng, b_bits), B_W),
                         clamp(log_int(rng, t_bits), t_w),
                         clamp(log_int(rng, t_bits), t_w))
            cycle[side] = present
            # absent rows carry junk that the scalar must ignore
            cycle[side + "_val"] = parts
        cycles.append(cycle)
    return cycles


def q_of(cycles):
    return update(1, 0, cycles)["q"]


def random_case(rng, t_w, max_cycles):
    count = rng.randint(1, max_cycles)
    style = "full" if rng.random() < 0.1 else "log"
    cycles = random_cycles(rng, t_w, count, style)
    q = q_of(cycles)
    if q < 0 and rng.random() < 0.6:
        # mostly positive q, so that 1 + d*c stays positive when d = e
        for cycle in cycles:
            for side in ("nat", "ref"):
                b_re, b_im, t_re, t_im = cycle[side + "_val"]
                cycle[side + "_val"] = (b_re, b_im, clamp(-t_re, t_w),
                                        clamp(-t_im, t_w))
        q = q_of(cycles)
    mode = rng.random()
    c_max = (1 << (C_W - 1)) - 1
    if mode < 0.55 and q != 0:
        # c near q so that e stays in range
        target = abs(q) << Q_ALIGN
        c = int(target * 2.0 ** rng.uniform(-3.0, 3.0)) + rng.randint(-3, 3)
    elif mode < 0.93:
        c = log_int(rng, C_W - 1, signed=False)
    elif mode < 0.97:
        c = -log_int(rng, C_W - 1, signed=False)
    else:
        c = 0
    c = min(max(c, -(1 << (C_W - 1))), c_max)
    pick = rng.random()
    if pick < 0.3:
        gamma_old = 0
    elif pick < 0.9:
        gamma_old = log_int(rng, GAMMA_W, signed=False)
    else:
        gamma_old = GAMMA_MAX - log_int(rng, 24, signed=False)
    first_gap = rng.choice([1, 1, 2, 5, 12, 20, 25, 30, 40, 60])
    return c, gamma_old, first_gap, cycles


def directed_cases(rng, t_w):
    """Named corner cases; each asserts that it reaches its corner."""
    cases = []

    def add(name, c, gamma_old, cycles, check, first_gap=30):
        result = update(c, gamma_old, cycles)
        assert check(result), (name, result)
        cases.append((name, c, gamma_old, first_gap, cycles))

    one = 1 << C_F
    gamma_one = 1 << E_F
    # q - c negative, moderate e
    add("n_negative", one << 8, 1 << 30, cycles_for_q(1600, t_w),
        lambda r: r["e"] < 0 and not r["e_sat"] and not r["rejected"])
    # f < 0 clamps the estimate to zero
    add("f_negative", one << 2, 1 << 19, cycles_for_q(-(1 << 20), t_w),
        lambda r: r["gamma"] == 0 and r["d"] == -(1 << 19))
    # f == 0 exactly
    base = update(one, 0, cycles_for_q(1 << 15, t_w))
    assert base["e"] < 0
    add("f_zero", one, -base["e"], cycles_for_q(1 << 15, t_w),
        lambda r: r["gamma"] == 0 and r["d"] == base["e"] and r["g"] != 0)
    # 1 + d*c < 0 without e saturation
    add("dc_negative", one << 2, 1 << 37, cycles_for_q(-(1 << 36), t_w),
        lambda r: r["rejected"] and r["D"] < 0 and not r["saturated"])
    # 1 + d*c == 0 exactly
    add("dc_zero", one, gamma_one, cycles_for_q(-(1 << 24), t_w),
        lambda r: r["rejected"] and r["D"] == 0)
    # 1 + d*c == 1 LSB: g saturates positive. d·c = 1 − 2^(E_F + C_F)
    # factors as (2^k + 1)(2^k − 1) with k = (E_F + C_F)/2.
    root = 1 << ((E_F + C_F) // 2)
    assert root * root == DENOM_ONE
    add("dc_one", root + 1, root - 1, cycles_for_q(-(1 << 24), t_w),
        lambda r: r["D"] == 1 and r["g_sat"]
        and r["g"] == (1 << (G_W - 1)) - 1)
    # D = step·2^E_F puts g just below 2^(G_W − 2), inside its range
    step = 1 << (C_F + G_F - G_W + 2)
    add("g_large", one - step, gamma_one, cycles_for_q(-(1 << 24), t_w),
        lambda r: r["D"] == step << E_F and r["g"] > (1 << (G_W - 3))
        and not r["saturated"])
    # c <= 0
    add("c_zero", 0, 12345, cycles_for_q(1 << 14, t_w),
        lambda r: r["rejected"] and r["gamma"] == 12345)
    add("c_negative", -5, 777, cycles_for_q(1 << 14, t_w),
        lambda r: r["rejected"])
    add("c_most_negative", -(1 << (C_W - 1)), 0, cycles_for_q(-3, t_w),
        lambda r: r["rejected"])
    # c = 1 LSB with both signs of N
    add("c_one_lsb_up", 1, 0, cycles_for_q(5, t_w),
        lambda r: r["e_sat"] and r["clip"] and r["g"] < 0)
    add("c_one_lsb_down", 1, 1 << 30, cycles_for_q(0, t_w),
        lambda r: r["e_sat"] and r["gamma"] == 0)
    # largest c
    add("c_max", (1 << (C_W - 1)) - 1, 1 << 25, cycles_for_q(1 << 31, t_w),
        lambda r: not r["rejected"])
    # q saturates, both signs
    b_max = (1 << (B_W - 1)) - 1
    high = (b_max, b_max, (1 << (t_w - 1)) - 1, (1 << (t_w - 1)) - 1)
    low = (b_max, b_max, -(1 << (t_w - 1)), -(1 << (t_w - 1)))
    sat_up = [dict(empty_cycle(), nat=1, nat_val=high, ref=1, ref_val=high)
              for _ in range(8)]
    sat_down = [dict(empty_cycle(), nat=1, nat_val=low, ref=1, ref_val=low)
                for _ in range(8)]
    q_max = (1 << (Q_W - 1)) - 1
    add("q_sat_high", 1 << 36, 0, sat_up,
        lambda r: r["q"] == q_max and r["saturated"])
    add("q_sat_low", 1 << 36, 1 << 20, sat_down,
        lambda r: r["q"] == -q_max - 1 and r["saturated"])
    # q exactly at its limits, no saturation
    add("q_at_max", 1 << 36, 0, cycles_for_q(q_max, t_w),
        lambda r: r["q"] == q_max and not r["saturated"])
    add("q_at_min", 1 << 36, 1 << 20, cycles_for_q(-q_max - 1, t_w),
        lambda r: r["q"] == -q_max - 1 and not r["q_sat"])
    # one row rounding ties, both signs
    tie_up = empty_cycle()
    half = 1 << (ROW_SHIFT - 1)
    tie_up.update(nat=1, nat_val=(1, 0, half, 0),
                  ref=1, ref_val=(0, -1, 0, half))
    add("row_tie", 1 << 20, 0, [tie_up] + cycles_for_q(1 << 8, t_w),
        lambda r: r["q"] == 1 + 0 + (1 << 8))
    # e saturates, both signs
    add("e_sat_high", 1 << 12, 0, cycles_for_q(1 << 30, t_w),
        lambda r: r["e_sat"] and r["e"] == (1 << 40) - 1)
    add("e_sat_low", 1 << 12, 1 << 38, cycles_for_q(-(1 << 30), t_w),
        lambda r: r["e_sat"] and r["e"] == -(1 << 40))
    # d == 0: N == 0, gamma 0 with e < 0, gamma at max with e > 0
    add("d_zero_n", 1 << (24 + Q_ALIGN), 1 << 33, cycles_for_q(1 << 24, t_w),
        lambda r: r["e"] == 0 and r["d"] == 0 and r["g"] == 0)
    add("d_zero_floor", 1 << 26, 0, cycles_for_q(-(1 << 14), t_w),
        lambda r: r["e"] < 0 and r["d"] == 0 and not r["rejected"])
    add("d_zero_top", 1 << 26, GAMMA_MAX, cycles_for_q(1 << 24, t_w),
        lambda r: r["e"] > 0 and r["d"] == 0 and r["clip"])
    # gamma clips at its maximum without e saturation
    add("gamma_clip", 1 << 26, GAMMA_MAX - (1 << 20),
        cycles_for_q(1 << 24, t_w),
        lambda r: r["clip"] and not r["e_sat"]
        and r["gamma"] == GAMMA_MAX)
    # gamma lands exactly on its maximum
    base = update(1 << 26, 0, cycles_for_q(1 << 24, t_w))
    add("gamma_exact_max", 1 << 26, GAMMA_MAX - base["e"],
        cycles_for_q(1 << 24, t_w),
        lambda r: r["gamma"] == GAMMA_MAX and not r["saturated"])
    # single-wordline pass, right after c: the scalar waits for 1/c^2
    add("short_pass", 1 << 28, 1 << 22, cycles_for_q(1 << 21, t_w),
        lambda r: not r["rejected"], first_gap=1)
    # all rows absent
    add("rows_absent", 1 << 22, 1 << 22, [empty_cycle(), empty_cycle()],
        lambda r: r["q"] == 0)

    # e exactly at its lower limit and one below it; only the second
    # saturates. Found by a search over c near 4.0 with q solved for e.
    found = {}
    for c in range((one << 2) + 1, (one << 2) + 20000):
        m, n = recip(c * c)
        for target in (-(1 << 40), -(1 << 40) - 1):
            if target in found:
                continue
            q_guess = round((target * c * c / 2.0 ** E_SHIFT + c)
                            / 2 ** Q_ALIGN)
            for q in (q_guess - 1, q_guess, q_guess + 1):
                if rnd((q * (1 << Q_ALIGN) - c) * m,
                       n + RECIP_T - E_SHIFT) == target:
                    found[target] = (c, q)
        if len(found) == 2:
            break
    c, q = found[-(1 << 40)]
    add("e_at_min", c, 1 << 19, cycles_for_q(q, t_w),
        lambda r: r["e"] == -(1 << 40) and not r["saturated"]
        and r["g"] != 0)
    c, q = found[-(1 << 40) - 1]
    add("e_below_min", c, 1 << 19, cycles_for_q(q, t_w),
        lambda r: r["e"] == -(1 << 40) and r["e_sat"] and r["g"] != 0)
    return cases


def random_beta(rng):
    pick = rng.random()
    if pick < 0.3:
        return BETA_ONE
    if pick < 0.45:
        return rng.randint(1, 0x100)
    if pick < 0.65:
        return rng.randint(BETA_ONE - 0x100, BETA_ONE - 1)
    return rng.randint(1, BETA_ONE)


def random_weight(rng):
    pick = rng.random()
    if pick < 0.4:
        return BETA_ONE
    if pick < 0.5:
        return rng.randint(1, 0x40)
    return rng.randint(1, BETA_ONE)


def random_position(rng, t_w, max_cycles):
    c, _, first_gap, cycles = random_case(rng, t_w, max_cycles)
    return {"c": c, "beta": random_beta(rng), "weight": random_weight(rng),
            "first_gap": first_gap, "lead_gap": rng.choice([1, 1, 2, 3, 5, 9]),
            "cycles": cycles}


def unit_position(c, cycles, first_gap=30, lead_gap=1):
    return {"c": c, "beta": BETA_ONE, "weight": BETA_ONE,
            "first_gap": first_gap, "lead_gap": lead_gap, "cycles": cycles}


def random_cluster(rng, t_w, max_cycles, count=None):
    count = count or rng.randint(1, NBANKS_MAX)
    positions = [random_position(rng, t_w, max_cycles) for _ in range(count)]
    pick = rng.random()
    if pick < 0.3:
        gamma_old = 0
    elif pick < 0.9:
        gamma_old = log_int(rng, GAMMA_W, signed=False)
    else:
        gamma_old = GAMMA_MAX - log_int(rng, 24, signed=False)
    return gamma_old, positions


def saturating_cycles(t_w):
    top = ((1 << (B_W - 1)) - 1, (1 << (B_W - 1)) - 1,
           (1 << (t_w - 1)) - 1, (1 << (t_w - 1)) - 1)
    return [dict(empty_cycle(), nat=1, nat_val=top, ref=1, ref_val=top)
            for _ in range(8)]


def cluster_cases(rng, t_w, max_cycles, singles):
    """Named cluster corners; each asserts that it reaches its corner.

    The first ones repeat single-AP cases as clusters of one position with
    weight and β one, which must match them in result and latency.
    """
    cases = []

    def add(name, gamma_old, positions, check):
        result = cluster_update(gamma_old, positions)
        assert check(result), (name, result)
        cases.append((name, gamma_old, positions))

    for name, c, gamma_old, first_gap, cycles in singles:
        single = update(c, gamma_old, cycles)
        add(name + "_as_cluster", gamma_old, [unit_position(c, cycles, first_gap)],
            lambda r, s=single: (r["d"], r["g"][0], r["gamma"], r["rejected"],
                                 r["saturated"]) == (s["d"], s["g"], s["gamma"],
                                                     s["rejected"], s["saturated"]))

    def search(name, check, count, shape=None, tries=20000):
        for _ in range(tries):
            gamma_old, positions = random_cluster(rng, t_w, max_cycles, count)
            if shape:
                shape(positions)
            if check(cluster_update(gamma_old, positions)):
                add(name, gamma_old, positions, check)
                return
        raise AssertionError("no case reaches " + name)

    one = 1 << C_F
    # every position with weight and β one
    for count in range(2, NBANKS_MAX + 1):
        positions = [unit_position(one << (2 + k), cycles_for_q(1 << (20 + k), t_w))
                     for k in range(count)]
        add("unit_{}".format(count), 1 << 30, positions,
            lambda r: not r["rejected"] and r["d"] != 0)

    # c <= 0 at each position
    for count in range(1, NBANKS_MAX + 1):
        for bad in range(count):
            def shape(positions, bad=bad):
                positions[bad]["c"] = -rng.randint(0, 1 << 20)
            search("c_reject_{}_at_{}".format(count, bad),
                   lambda r: r["rejected"] and r["e"] is None, count, shape)

    # 1 + dβ·c <= 0 at one position, positive at the others
    for count in range(1, NBANKS_MAX + 1):
        for bad in range(count):
            def shape(positions, bad=bad):
                for k, position in enumerate(positions):
                    if k == bad:
                        position.update(c=one << 2, beta=BETA_ONE,
                                        cycles=cycles_for_q(-(1 << 36), t_w))
                    else:
                        position.update(c=one << rng.randint(0, 6),
                                        cycles=cycles_for_q(rng.randint(0, 1 << 12), t_w))

            def check(r, bad=bad):
                return (r["rejected"] and len(r["D"]) > bad and r["D"][bad] <= 0
                        and all(den > 0 for k, den in enumerate(r["D"]) if k != bad))
            search("dc_reject_{}_at_{}".format(count, bad), check, count, shape)

    # d = 0 from N = 0
    for count in range(1, NBANKS_MAX + 1):
        def shape(positions):
            for position in positions:
                q = rng.randint(1 << 10, 1 << 20)
                position.update(c=q << Q_ALIGN, cycles=cycles_for_q(q, t_w))
        search("d_zero_{}".format(count),
               lambda r: not r["rejected"] and r["e"] == 0 and r["d"] == 0,
               count, shape)

    # H = 0: weight and β so small that every u rounds to zero
    for count in range(1, 3):
        def shape(positions):
            for position in positions:
                position.update(beta=1, weight=rng.randint(1, 3),
                                c=rng.randint(1, 1 << 28))
        search("h_zero_{}".format(count),
               lambda r: r["rejected"] and r["H"] == 0, count, shape)

    # saturations
    for count in range(2, NBANKS_MAX + 1):
        search("e_sat_{}".format(count),
               lambda r: r["e_sat"] and not r["rejected"], count)
        search("clip_{}".format(count),
               lambda r: r["clip"] and not r["e_sat"] and not r["rejected"], count)
        search("q_sat_{}".format(count), lambda r: r["q_sat"], count,
               lambda positions: positions[rng.randrange(len(positions))]
               .update(cycles=saturating_cycles(t_w)))

        # D = 1 LSB at one position, as in dc_one: d = -(2^24 - 1) from
        # the floor at zero, and c = 2^24 + 1 with β one
        root = 1 << ((E_F + C_F) // 2)

        def shape(positions):
            bad = rng.randrange(len(positions))
            for k, position in enumerate(positions):
                if k == bad:
                    position.update(c=root + 1, beta=BETA_ONE,
                                    cycles=cycles_for_q(-(1 << 30), t_w))
                else:
                    position.update(c=rng.randint(1, 1 << 22),
                                    cycles=cycles_for_q(rng.randint(0, 1 << 4), t_w))

        def g_sat_case(tries=2000):
            for _ in range(tries):
                _, positions = random_cluster(rng, t_w, max_cycles, count)
                shape(positions)
                r = cluster_update(root - 1, positions)
                if r["g_sat"] and not r["rejected"]:
                    return positions
            raise AssertionError("no case reaches g_sat_{}".format(count))
        add("g_sat_{}".format(count), root - 1, g_sat_case(),
            lambda r: r["g_sat"] and not r["rejected"])

    # tightest spacing: q right after c, c right after the last q
    for count in range(2, NBANKS_MAX + 1):
        def shape(positions):
            for position in positions:
                position.update(first_gap=1, lead_gap=1)
                for cycle in position["cycles"]:
                    cycle["gap"] = 0
        search("tight_{}".format(count),
               lambda r: not r["rejected"] and r["d"] != 0, count, shape)
    return cases


def write_cycles(out, cycles, t_w):
    for cycle in cycles:
        fields = [cycle["gap"]]
        for side in ("nat", "ref"):
            b_re, b_im, t_re, t_im = cycle[side + "_val"]
            fields += [cycle[side], fmt(b_re, B_W), fmt(b_im, B_W),
                       fmt(t_re, t_w), fmt(t_im, t_w)]
        out.write("Q " + " ".join(str(f) for f in fields) + "\n")


def write_cluster(out, name, gamma_old, positions, t_w, idle, flush_at, rng):
    r = cluster_update(gamma_old, positions)
    out.write("X {} {} {} {} {} {} {} {} {}\n".format(
        idle, len(positions), fmt(gamma_old, GAMMA_W), flush_at,
        fmt(r["d"], E_W), fmt(r["gamma"], GAMMA_W), int(r["rejected"]),
        int(r["saturated"]), name))
    for k in range(NBANKS_MAX):
        if k < len(positions):
            p = positions[k]
            out.write("P {} {} {} {} {} {} {}\n".format(
                fmt(p["c"], C_W), fmt(p["beta"], 16), fmt(p["weight"], 16),
                p["first_gap"], p["lead_gap"], len(p["cycles"]),
                fmt(r["g"][k], G_W)))
            write_cycles(out, p["cycles"], t_w)
        else:
            # positions past the count carry junk that the scalar must ignore
            out.write("P 0 {} {} 0 0 0 0\n".format(
                fmt(rng.randint(0, 0xffff), 16), fmt(rng.randint(0, 0xffff), 16)))
    return r


def fmt(value, width):
    return format(value & ((1 << width) - 1), "x")


def write_case(out, name, c, gamma_old, first_gap, cycles, t_w, idle,
               flush_at):
    r = update(c, gamma_old, cycles)
    out.write("U {} {} {} {} {} {} {} {} {} {} {} {} {}\n".format(
        idle, fmt(c, C_W), fmt(gamma_old, GAMMA_W), first_gap, len(cycles),
        flush_at, fmt(r["d"], E_W), fmt(r["g"], G_W),
        fmt(r["gamma"], GAMMA_W), int(r["rejected"]),
        int(r["saturated"]), fmt(r["q"], Q_W), name))
    write_cycles(out, cycles, t_w)
    return r


def model_check(rng, t_w, max_cycles, runs):
    """Differences from the bit-accurate model's cell-free scalar step."""
    import sys
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                    os.pardir, "model"))
    import dmn_model
    mismatches = 0
    for index in range(runs):
        gamma_old, positions = random_cluster(rng, t_w, max_cycles)
        ours = cluster_update(gamma_old, positions)
        step = dmn_model.combined_step(gamma_old, [p["c"] for p in positions],
                                       ours["q"], [p["beta"] for p in positions],
                                       [p["weight"] for p in positions])
        theirs = (step.d, step.gamma_new, list(step.g) + [0] * (NBANKS_MAX - len(step.g)),
                  bool(step.rejected), ours["q_sat"] or step.saturated != 0)
        mine = (ours["d"], ours["gamma"], ours["g"], ours["rejected"], ours["saturated"])
        if theirs != mine:
            mismatches += 1
            if mismatches <= 5:
                print("model check: case {} differs: gamma_old {} positions {}"
                      " ours {} model {}".format(
                          index, gamma_old,
                          [(p["c"], q, p["beta"], p["weight"])
                           for p, q in zip(positions, ours["q"])], mine, theirs))
    print("model check: {} clusters, {} differ".format(runs, mismatches))
    return 1 if mismatches else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out_dir")
    parser.add_argument("--small", action="store_true")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=2000)
    parser.add_argument("--clusters", type=int, default=1500)
    parser.add_argument("--model-check", type=int, default=0)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    t_w = t_width(args.small)
    max_cycles = 8 if args.small else 64
    if args.model_check:
        return model_check(rng, t_w, max_cycles, args.model_check)
    os.makedirs(args.out_dir, exist_ok=True)
    path = os.path.join(args.out_dir,
                        "scalar_vectors_{}.txt".format(
                            "small" if args.small else "full"))
    counts = {"rejected": 0, "saturated": 0, "d_zero": 0, "g_sat": 0,
              "clip": 0, "e_sat": 0, "flush": 0, "clusters": 0,
              "h_zero": 0}
    flushed = set()
    with open(path, "w") as out:
        cases = directed_cases(rng, t_w)
        for index in range(args.random):
            c, gamma_old, first_gap, cycles = random_case(rng, t_w,
                                                          max_cycles)
            cases.append(("random_{}".format(index), c, gamma_old, first_gap,
                          cycles))
        for name, c, gamma_old, first_gap, cycles in cases:
            idle = rng.choice([0, 0, 1, 2, 5])
            flush_at = -1
            if name.startswith("random") and rng.random() < 0.02:
                flush_at = rng.randint(0, first_gap + len(cycles) + 40)
                counts["flush"] += 1
                flushed.add(name)
            r = write_case(out, name, c, gamma_old, first_gap, cycles, t_w,
                           idle, flush_at)
            counts["rejected"] += r["rejected"]
            counts["saturated"] += r["saturated"]
            counts["d_zero"] += (not r["rejected"]) and r["d"] == 0
            counts["g_sat"] += r["g_sat"]
            counts["clip"] += r["clip"]
            counts["e_sat"] += r["e_sat"]

        # clusters: the directed single cases and 50 random ones that ran
        # to their result again as clusters of one, the corners, then random
        # clusters
        singles = [case for case in cases if not case[0].startswith("random")]
        singles += [case for case in cases
                    if case[0].startswith("random") and case[0] not in flushed][:50]
        clusters = cluster_cases(rng, t_w, max_cycles, singles)
        for index in range(args.clusters):
            gamma_old, positions = random_cluster(rng, t_w, max_cycles)
            clusters.append(("cluster_{}".format(index), gamma_old, positions))
        for name, gamma_old, positions in clusters:
            idle = rng.choice([0, 0, 1, 2, 5])
            flush_at = -1
            if name.startswith("cluster") and rng.random() < 0.02:
                length = sum(p["first_gap"] + p["lead_gap"] + len(p["cycles"])
                             for p in positions)
                flush_at = rng.randint(0, length + 40)
                counts["flush"] += 1
            r = write_cluster(out, name, gamma_old, positions, t_w, idle,
                              flush_at, rng)
            counts["clusters"] += 1
            counts["rejected"] += r["rejected"]
            counts["saturated"] += r["saturated"]
            counts["d_zero"] += (not r["rejected"]) and r["d"] == 0
            counts["g_sat"] += r["g_sat"]
            counts["clip"] += r["clip"]
            counts["e_sat"] += r["e_sat"]
            counts["h_zero"] += r["H"] == 0
    print("{}: {} cases, {}".format(path, len(cases) + len(clusters), ", ".join(
        "{} {}".format(k, v) for k, v in counts.items())))


if __name__ == "__main__":
    raise SystemExit(main())
