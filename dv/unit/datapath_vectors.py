#!/usr/bin/env python3
"""Vectors for the datapath unit testbench.

A full-matrix implementation of the coordinate update in the datapath
specification, section "One update, exactly", written without the folded
layout. It writes the job inputs (input.txt) and, event by event, the values
the engine must produce (expect.txt) into the folder given by --out, among
them the Σ⁻¹ elements that each update clamps, the SATURATED flag after
each update, and whether the update clamped a value that the datapath flags
itself (h, b or a Σ⁻¹ element).

With --antennas, Σ_y is built from antenna samples as section "Sample
variant" defines it, and build.txt holds the samples, the accumulator after
the last antenna and the wordlines whose scaling clamps a part.

With --contexts 2, two jobs go to the subfolders context0 and context1, for
the two-context mode of the testbench. They share K and L. The second is drawn
from the next seed and, unless --inv-sigma2 is given, has twice the noise
power. Its chips differ from the first job's on purpose: two jobs of one
signature set that run in step would hide a unit that takes the other
context's chips.
"""

import argparse
import os
import random

SI_W, SI_F = 37, 33
SAMPLE_W = 9
SY_W = 15
INV_M_F = 16
B_W, B_F = 32, 26
H_W, H_F = 38, 28
G_W, G_F = 52, 30
C_F = 26
Q_W, Q_F = 40, 16
E_W = 41
GAMMA_W = 39


def rnd(value, shift):
    if shift <= 0:
        return value << (-shift)
    return (value + (1 << (shift - 1))) >> shift


# Clamps that changed a value, by node
SATURATIONS = {}
# Nodes whose clamps the datapath itself flags, the others being the scalar element's
DATAPATH_NODES = ("h", "b", "diagonal", "off-diagonal", "off-diagonal im high",
                  "off-diagonal im low")


def in_range(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def sat(value, width, node):
    top = (1 << (width - 1)) - 1
    clamped = max(-top - 1, min(top, value))
    if clamped != value:
        SATURATIONS[node] = SATURATIONS.get(node, 0) + 1
    return clamped


def recip(x):
    n = x.bit_length() - 1
    xt = x >> (n - 31) if n > 31 else x << (31 - n)
    return ((1 << 63) - 1) // xt, n


def scalar(c, q, gamma_old):
    """d, g, new gamma, rejected for one update."""
    if c <= 0:
        return 0, 0, gamma_old, True
    m, n = recip(c * c)
    e = sat(rnd((q * (1 << (C_F - Q_F)) - c) * m, n + 32 - (C_F + 22)), E_W, "e")
    f = gamma_old + e
    if f >= 0:
        gamma_new = min(f, (1 << GAMMA_W) - 1)
        if gamma_new != f:
            SATURATIONS["gamma"] = SATURATIONS.get("gamma", 0) + 1
        d = gamma_new - gamma_old
    else:
        gamma_new = 0
        d = -gamma_old
    if d == 0:
        return 0, 0, gamma_new, False
    big_d = (1 << (C_F + 22)) + d * c
    if big_d <= 0:
        return 0, 0, gamma_old, True
    m, n = recip(big_d)
    g = sat(rnd(-d * m, n + 32 - (C_F + G_F)), G_W, "g")
    return d, g, gamma_new, False


def chip(code):
    return [(1, 0), (0, 1), (-1, 0), (0, -1)][code]


def cmul(x, y):
    return (x[0] * y[0] - x[1] * y[1], x[0] * y[1] + x[1] * y[0])


def conj(x):
    return (x[0], -x[1])


def make_random_sigma_y(rng, num_rows, scale):
    """Hermitian matrix that need not be positive semi-definite."""
    upper = {}
    for r in range(num_rows):
        for j in range(r, num_rows):
            re = rng.randint(-scale, scale)
            im = 0 if r == j else rng.randint(-scale, scale)
            upper[(r, j)] = (re, im)
    return upper


def make_sigma_y(rng, lanes, num_rows, users, codes, active, sigma2):
    """Exact covariance of a few active users plus noise, rounded to S15."""
    matrix = [[[0, 0] for _ in range(num_rows)] for _ in range(num_rows)]
    for r in range(num_rows):
        matrix[r][r][0] = sigma2
    for user, power in active.items():
        a = [chip(codes[user][j]) for j in range(num_rows)]
        for r in range(num_rows):
            for j in range(num_rows):
                term = cmul(a[r], conj(a[j]))
                matrix[r][j][0] += power * term[0]
                matrix[r][j][1] += power * term[1]
    upper = {}
    for r in range(num_rows):
        for j in range(r, num_rows):
            re = matrix[r][j][0] + rng.randint(-12, 12)
            im = 0 if r == j else matrix[r][j][1] + rng.randint(-12, 12)
            upper[(r, j)] = (max(-(1 << 14), min((1 << 14) - 1, re)),
                             max(-(1 << 14), min((1 << 14) - 1, im)))
    return upper


def draw_samples(rng, args, num_rows):
    """Antenna samples y[m][r] in S9.0: uniform parts of the given amplitude,
    optionally a common source seen by the even rows with a chip each, and a
    share of parts forced to the extremes -256 and 255."""
    low, high = -(1 << (SAMPLE_W - 1)), (1 << (SAMPLE_W - 1)) - 1
    amplitude = args.amplitude
    samples = []
    for _ in range(args.antennas):
        source = (rng.randint(-args.coherent, args.coherent),
                  rng.randint(-args.coherent, args.coherent))
        line = []
        for r in range(num_rows):
            value = cmul(chip((r * 7 + 3) % 4), source) if r % 2 == 0 else (0, 0)
            parts = []
            for part in range(2):
                x = value[part] + rng.randint(-amplitude, amplitude - 1)
                if rng.random() < args.extremes:
                    x = rng.choice([low, high])
                parts.append(max(low, min(high, x)))
            line.append(tuple(parts))
        samples.append(line)
    return samples


def build_sigma_y(samples, num_rows, inv_m):
    """Accumulator A, Σ_y and the elements whose scaling clamps a part, from
    A(r, j) = Σ_m y_m,r·conj(y_m,j) and Σ_y = sat_15(rnd(A·inv_m, 16))."""
    top = (1 << (SY_W - 1)) - 1
    accumulator = {}
    sigma_y = {}
    clamped = set()
    for r in range(num_rows):
        for j in range(r, num_rows):
            acc = [0, 0]
            for line in samples:
                term = cmul(line[r], conj(line[j]))
                acc[0] += term[0]
                acc[1] += term[1]
            if r == j:
                acc[1] = 0
            accumulator[(r, j)] = tuple(acc)
            parts = []
            for part in acc:
                scaled = rnd(part * inv_m, INV_M_F)
                clamp = max(-top - 1, min(top, scaled))
                if clamp != scaled:
                    clamped.add((r, j))
                parts.append(clamp)
            sigma_y[(r, j)] = tuple(parts)
    return accumulator, sigma_y, clamped


def run_job(args, seed, context=0):
    """Input and expected lines of one job drawn from seed."""
    SATURATIONS.clear()
    rng = random.Random(seed)
    lanes, num_rows, users = args.lanes, args.rows, args.users
    half = lanes // 2
    wordlines = min(num_rows, half)
    sigma2 = args.sigma2 * (1 + context)

    codes = [[rng.randrange(4) for _ in range(lanes)] for _ in range(users)]
    active = {}
    for user in rng.sample(range(users), max(1, users // 3)):
        active[user] = args.power * rng.choice([150, 300, 600, 900])
    build = []
    if args.antennas:
        inv_m = args.inv_m if args.inv_m is not None else round((1 << INV_M_F) / args.antennas)
        samples = draw_samples(rng, args, num_rows)
        accumulator, sigma_y, clamped = build_sigma_y(samples, num_rows, inv_m)
        build.append(f"M {args.antennas} {inv_m} {args.stall_percent}")
        for m, line in enumerate(samples):
            build += [f"V {m} {r} {re} {im}" for r, (re, im) in enumerate(line)]
        for (r, j), (re, im) in sorted(accumulator.items()):
            build.append(f"G {r} {j} {re} {im}")
        # A wordline holds rows w and LANES-1-w
        for w in range(wordlines):
            rows = [row for row in (w, lanes - 1 - w) if row < num_rows]
            flag = any((row, j) in clamped for row in rows for j in range(row, num_rows))
            build.append(f"N {w} {int(flag)}")
        build.append("X")
        print(f"build: M = {args.antennas}, inv_m = {inv_m}, largest accumulator part "
              f"{max(abs(v) for pair in accumulator.values() for v in pair)}, "
              f"{len(clamped)} elements clamped")
    elif args.random_sigma_y:
        sigma_y = make_random_sigma_y(rng, num_rows, args.random_sigma_y)
    else:
        sigma_y = make_sigma_y(rng, lanes, num_rows, users, codes, active, sigma2)
    inv_sigma2 = args.inv_sigma2 if args.inv_sigma2 else (1 << 29) // sigma2
    exit_threshold = 1 << 10
    decision_threshold = 50 << 22

    inputs = [f"P {num_rows} {users} {args.sweeps} {inv_sigma2} "
              f"{exit_threshold} {decision_threshold}"]
    for user in range(users):
        word = 0
        for j in range(lanes):
            word |= codes[user][j] << (2 * j)
        inputs.append(f"A {user} {word:x}")
    for (r, j), (re, im) in sorted(sigma_y.items()):
        inputs.append(f"Y {r} {j} {re} {im}")
    inputs.append("X")

    # Upper triangle of Σ⁻¹; the lower one is the conjugate of the stored,
    # already saturated element
    inverse = {}
    for r in range(num_rows):
        for j in range(r, num_rows):
            inverse[(r, j)] = (inv_sigma2 << 4 if r == j else 0, 0)

    def element(r, j):
        return inverse[(r, j)] if r <= j else conj(inverse[(j, r)])

    gamma = [rng.getrandbits(GAMMA_W) for _ in range(users)]
    pending = None
    updates = 0
    sweeps_run = 0
    active_count = 0
    flag_rejected = False
    early_exit = False
    first_clamps = None
    lines = []

    for sweep in range(1, args.sweeps + 1):
        max_d = 0
        rejected_count = 0
        for index in range(users):
            user = ((2 * sweep - 1) * index) % users
            a = [chip(codes[user][j]) for j in range(num_rows)]
            lines.append(f"U {user} {int(pending is not None)}")
            clamps_before = dict(SATURATIONS)

            # Rank-1 correction of the previous user
            clamped = []
            if pending is not None:
                g, b_prev = pending
                h = [(sat(rnd(g * b[0], G_F + B_F - H_F), H_W, "h"),
                      sat(rnd(g * b[1], G_F + B_F - H_F), H_W, "h")) for b in b_prev]
                shift = H_F + B_F - SI_F
                for r in range(num_rows):
                    for j in range(r, num_rows):
                        s = inverse[(r, j)]
                        if r == j:
                            p = h[r][0] * b_prev[r][0] + h[r][1] * b_prev[r][1]
                            re_sum = s[0] + rnd(p, shift)
                            if not in_range(re_sum, SI_W):
                                clamped.append((r, j))
                            inverse[(r, j)] = (sat(re_sum, SI_W, "diagonal"), 0)
                        else:
                            p = cmul(h[r], conj(b_prev[j]))
                            re_sum = s[0] + rnd(p[0], shift)
                            im_sum = s[1] + rnd(p[1], shift)
                            node = "off-diagonal"
                            if in_range(re_sum, SI_W) and not in_range(im_sum, SI_W):
                                node = "off-diagonal im high" if im_sum > 0 else "off-diagonal im low"
                            if not (in_range(re_sum, SI_W) and in_range(im_sum, SI_W)):
                                clamped.append((r, j))
                            inverse[(r, j)] = (sat(re_sum, SI_W, node), sat(im_sum, SI_W, node))

            lines.append(f"K {len(clamped)}")
            lines += [f"Z {r} {j}" for r, j in clamped]

            # b and c from the full matrix
            b = []
            for r in range(num_rows):
                acc = [0, 0]
                for j in range(num_rows):
                    term = cmul(element(r, j), a[j])
                    acc[0] += term[0]
                    acc[1] += term[1]
                shift = SI_F - B_F
                b.append((sat(rnd(acc[0], shift), B_W, "b"), sat(rnd(acc[1], shift), B_W, "b")))
            c = sum(cmul(conj(a[r]), b[r])[0] for r in range(num_rows))
            for r in range(num_rows):
                lines.append(f"B {r} {b[r][0]} {b[r][1]}")
            lines.append(f"C {c}")
            for r in range(num_rows):
                for j in range(r, num_rows):
                    re, im = inverse[(r, j)]
                    lines.append(f"S {r} {j} {re} {im}")

            # Row sums of Σ_y·b with doubled off-diagonal terms
            t = []
            for r in range(num_rows):
                acc = [0, 0]
                for j in range(r, num_rows):
                    term = cmul(sigma_y[(r, j)], b[j])
                    weight = 1 if j == r else 2
                    acc[0] += weight * term[0]
                    acc[1] += weight * term[1]
                t.append(acc)
            q_sum = sum(rnd(cmul(conj(b[r]), t[r])[0], 2 * B_F - Q_F) for r in range(num_rows))
            q = sat(q_sum, Q_W, "q")
            for w in range(wordlines):
                rows = [w, lanes - 1 - w]
                values = []
                for row in rows:
                    values += t[row] if row < num_rows else [0, 0]
                lines.append(f"T {w} {int(rows[1] < num_rows)} " + " ".join(map(str, values)))

            gamma_old = 0 if sweep == 1 else gamma[user]
            d, g, gamma_new, rejected = scalar(c, q, gamma_old)
            lines.append(f"R {user} {d} {g} {gamma_new} {int(rejected)} {int(bool(SATURATIONS))}")
            lines.append("F %d" % any(SATURATIONS.get(node, 0) != clamps_before.get(node, 0)
                                      for node in DATAPATH_NODES))
            if first_clamps is None and SATURATIONS:
                first_clamps = {node for node, count in SATURATIONS.items()
                                if count != clamps_before.get(node, 0)}
            active_count += int(gamma_new > decision_threshold) - int(gamma_old > decision_threshold)
            gamma[user] = gamma_new
            max_d = max(max_d, abs(d))
            rejected_count += int(rejected)
            flag_rejected |= rejected
            updates += 1
            pending = (g, b) if g != 0 else None

        sweeps_run = sweep
        lines.append(f"E {sweep} {active_count} {max_d} {rejected_count}")
        if max_d <= exit_threshold and sweep < args.sweeps:
            early_exit = True
            break
    lines.append(f"D {updates} {sweeps_run} {active_count} {int(flag_rejected)} {int(early_exit)} "
                 f"{int(bool(SATURATIONS))}")
    return inputs, lines, build, dict(SATURATIONS), first_clamps or set()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--rows", type=int, required=True, help="L")
    parser.add_argument("--users", type=int, default=8, help="K, a power of two")
    parser.add_argument("--sweeps", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sigma2", type=int, default=256, help="noise power in Σ_y units")
    parser.add_argument("--power", type=int, default=1, help="scale of the active users' powers")
    parser.add_argument("--inv-sigma2", type=int, help="1/σ² in U3.29, overriding --sigma2")
    parser.add_argument("--random-sigma-y", type=int, default=0,
                        help="Hermitian Σ_y with parts up to this size instead of a covariance")
    parser.add_argument("--im-saturation", type=int, default=0, metavar="TRIES",
                        help="draw jobs from --seed on until one clamps the imaginary part of "
                             "an off-diagonal Σ⁻¹ element upwards while its real part stays "
                             "in range; fail after TRIES draws")
    parser.add_argument("--antennas", type=int, default=0, metavar="M",
                        help="build Σ_y from M antennas of samples instead")
    parser.add_argument("--inv-m", type=int, help="1/M in U0.16, overriding round(2^16/M)")
    parser.add_argument("--amplitude", type=int, default=64,
                        help="samples' uniform parts lie in [-A, A-1]")
    parser.add_argument("--coherent", type=int, default=0,
                        help="size of a source common to every row")
    parser.add_argument("--extremes", type=float, default=0.0,
                        help="share of sample parts set to -256 or 255")
    parser.add_argument("--stall-percent", type=int, default=0,
                        help="share of stream cycles without a beat in the testbench")
    parser.add_argument("--contexts", type=int, choices=(1, 2), default=1,
                        help="jobs of two contexts in subfolders context0 and context1")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.contexts == 2 and args.antennas:
        parser.error("--contexts 2 covers the coordinate update only, not the Σ_y build")

    seed = args.seed
    for tries in range(1, max(1, args.im_saturation) + 1):
        inputs, lines, build, saturations, first_clamps = run_job(args, seed)
        if not args.im_saturation or "off-diagonal im high" in saturations:
            break
        if tries == args.im_saturation:
            raise SystemExit(f"no job in {tries} draws from seed {args.seed} clamps an "
                             f"imaginary part alone")
        seed += 1
    print(f"seed {seed}, clamps by node: " +
          (", ".join(f"{node} {count}" for node, count in sorted(saturations.items())) or "none") +
          "; first clamped update: " + (", ".join(sorted(first_clamps)) or "none"))

    if args.contexts == 1:
        write_job(args.out, inputs, lines, build)
        return
    write_job(os.path.join(args.out, "context0"), inputs, lines, build)
    inputs, lines, build, saturations, _ = run_job(args, seed + 1, context=1)
    print("context 1: clamps by node: " +
          (", ".join(f"{node} {count}" for node, count in sorted(saturations.items())) or "none"))
    write_job(os.path.join(args.out, "context1"), inputs, lines, build)


def write_job(folder, inputs, lines, build):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "input.txt"), "w") as out:
        out.write("\n".join(inputs) + "\n")
    with open(os.path.join(folder, "expect.txt"), "w") as out:
        out.write("\n".join(lines) + "\n")
    if build:
        with open(os.path.join(folder, "build.txt"), "w") as out:
            out.write("\n".join(build) + "\n")


if __name__ == "__main__":
    main()
