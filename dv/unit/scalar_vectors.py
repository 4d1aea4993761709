#!/usr/bin/env python3
"""Write the scalar-element test vectors and their expected results.

The arithmetic follows the datapath specification, section "One update,
exactly", with Python integers throughout. Usage:

    scalar_vectors.py OUT_DIR [--small] [--seed N] [--random N]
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
    for cycle in cycles:
        fields = [cycle["gap"]]
        for side in ("nat", "ref"):
            b_re, b_im, t_re, t_im = cycle[side + "_val"]
            fields += [cycle[side], fmt(b_re, B_W), fmt(b_im, B_W),
                       fmt(t_re, t_w), fmt(t_im, t_w)]
        out.write("Q " + " ".join(str(f) for f in fields) + "\n")
    return r


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out_dir")
    parser.add_argument("--small", action="store_true")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=2000)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    t_w = t_width(args.small)
    max_cycles = 8 if args.small else 64
    os.makedirs(args.out_dir, exist_ok=True)
    path = os.path.join(args.out_dir,
                        "scalar_vectors_{}.txt".format(
                            "small" if args.small else "full"))
    counts = {"rejected": 0, "saturated": 0, "d_zero": 0, "g_sat": 0,
              "clip": 0, "e_sat": 0, "flush": 0}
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
            r = write_case(out, name, c, gamma_old, first_gap, cycles, t_w,
                           idle, flush_at)
            counts["rejected"] += r["rejected"]
            counts["saturated"] += r["saturated"]
            counts["d_zero"] += (not r["rejected"]) and r["d"] == 0
            counts["g_sat"] += r["g_sat"]
            counts["clip"] += r["clip"]
            counts["e_sat"] += r["e_sat"]
    print("{}: {} cases, {}".format(path, len(cases), ", ".join(
        "{} {}".format(k, v) for k, v in counts.items())))


if __name__ == "__main__":
    main()
