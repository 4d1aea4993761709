"""Sample stream of the sample variant: front-end scaling, encoder, frames and Σ_y."""

import numpy as np

PART_BITS = 16
PART_MIN = -(1 << (PART_BITS - 1))
PART_MAX = (1 << (PART_BITS - 1)) - 1
SAMPLE_BITS = 9
SAMPLE_MIN = -(1 << (SAMPLE_BITS - 1))
SAMPLE_MAX = (1 << (SAMPLE_BITS - 1)) - 1
SHIFT_MAX = 7
SY_BITS = 15
SY_MIN = -(1 << (SY_BITS - 1))
SY_MAX = (1 << (SY_BITS - 1)) - 1
INV_M_FRAC = 16


def rnd(value, shift):
    """Round half up by shift bits, on ints or int64 arrays; shift 0 is exact."""
    if shift <= 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def scale_parts(parts, shift):
    """S9.0 samples sat_9(rnd(x, shift)) of 16-bit parts, and the cells that clamped."""
    parts = np.asarray(parts, dtype=np.int64)
    if parts.size and (parts.min() < PART_MIN or parts.max() > PART_MAX):
        raise ValueError("a stream part does not fit 16 bits")
    rounded = rnd(parts, shift)
    clamped = (rounded < SAMPLE_MIN) | (rounded > SAMPLE_MAX)
    return np.clip(rounded, SAMPLE_MIN, SAMPLE_MAX), clamped


def part_interval(sample, shift):
    """16-bit parts x, as [low, high], with rnd(x, shift) equal to sample."""
    if shift == 0:
        low = high = sample
    else:
        low = sample * (1 << shift) - (1 << (shift - 1))
        high = sample * (1 << shift) + (1 << (shift - 1)) - 1
    return max(low, PART_MIN), min(high, PART_MAX)


def saturating_interval(sign, shift):
    """16-bit parts that clamp to the top (sign > 0) or bottom of S9, or None."""
    if sign > 0:
        low = part_interval(SAMPLE_MAX + 1, shift)[0]
        return (low, PART_MAX) if low <= PART_MAX else None
    high = part_interval(SAMPLE_MIN - 1, shift)[1]
    return (PART_MIN, high) if high >= PART_MIN else None


def encode_parts(samples, shift, rng, saturate=0):
    """16-bit parts that scale back to the given S9.0 samples.

    The low bits are drawn at random inside each sample's rounding interval.
    With saturate > 0, that many randomly chosen parts are replaced by values
    beyond the S9 range, so the front end clamps them. A part is pushed to
    the side of its own sign where the shift allows it, to the other side
    otherwise.
    """
    samples = np.asarray(samples, dtype=np.int64)
    if samples.min(initial=0) < SAMPLE_MIN or samples.max(initial=0) > SAMPLE_MAX:
        raise ValueError("samples must be S9.0")
    if not 0 <= shift <= SHIFT_MAX:
        raise ValueError("the sample shift is 0 to 7")

    # rounding interval of every sample
    if shift == 0:
        parts = samples.copy()
    else:
        low = np.maximum(samples * (1 << shift) - (1 << (shift - 1)), PART_MIN)
        high = np.minimum(samples * (1 << shift) + (1 << (shift - 1)) - 1, PART_MAX)
        parts = low + rng.integers(0, high - low + 1)

    # parts pushed past the S9 range
    if saturate > 0:
        flat = parts.reshape(-1)
        chosen = rng.choice(flat.size, size=min(saturate, flat.size), replace=False)
        for position in chosen:
            sign = 1 if flat[position] >= 0 else -1
            interval = saturating_interval(sign, shift) or saturating_interval(-sign, shift)
            flat[position] = int(rng.integers(interval[0], interval[1] + 1))
    return parts


def scale_samples(parts_re, parts_im, shift):
    """Complex S9.0 samples of the stream, and whether any part clamped."""
    y_re, clamped_re = scale_parts(parts_re, shift)
    y_im, clamped_im = scale_parts(parts_im, shift)
    return y_re, y_im, bool(clamped_re.any() or clamped_im.any())


def sigma_y(y_re, y_im, inv_m):
    """Σ_y of the sample variant from L x M samples, with the descriptor's 1/M.

    The accumulator A(r, j) = Σ_m y_m,r·conj(y_m,j) is exact, each part is
    scaled once to sat_15(rnd(A·inv_m, 16)), and the diagonal imaginary part
    is zero. Only the upper triangle r ≤ j is formed, so only its clamps
    count. Returns the upper-triangle parts (zero below the diagonal) and the
    saturation flag.
    """
    y_re = np.asarray(y_re, dtype=np.int64)
    y_im = np.asarray(y_im, dtype=np.int64)
    sig_len = y_re.shape[0]
    upper = np.triu(np.ones((sig_len, sig_len), dtype=bool))
    strict = np.triu(np.ones((sig_len, sig_len), dtype=bool), 1)

    acc_re = y_re @ y_re.T + y_im @ y_im.T
    acc_im = y_im @ y_re.T - y_re @ y_im.T

    part_re = rnd(acc_re * int(inv_m), INV_M_FRAC)
    part_im = rnd(acc_im * int(inv_m), INV_M_FRAC)
    clamped = (((part_re < SY_MIN) | (part_re > SY_MAX)) & upper) | \
              (((part_im < SY_MIN) | (part_im > SY_MAX)) & strict)
    part_re = np.where(upper, np.clip(part_re, SY_MIN, SY_MAX), 0)
    part_im = np.where(strict, np.clip(part_im, SY_MIN, SY_MAX), 0)
    return part_re, part_im, bool(clamped.any())


def sigma_y_words(part_re, part_im, columns):
    """Rows of 32-bit Σ_y words as the covariance variant reads them."""
    sig_len = part_re.shape[0]
    rows = []
    for row in range(sig_len):
        real = np.zeros(columns, dtype=np.int64)
        imag = np.zeros(columns, dtype=np.int64)
        real[row:sig_len] = part_re[row, row:]
        imag[row + 1:sig_len] = part_im[row, row + 1:]
        rows.append(((real & 0xFFFF) | (imag & 0xFFFF) << 16).astype("<u4"))
    return rows


def frame_beats(parts_re, parts_im, early_tlast=None, missing_tlast=False, extra_beats=0,
                rng=None):
    """Beats of one frame as (tdata, tlast), antenna by antenna.

    Beat m·L + r carries sample r of antenna m. An early tlast at beat N
    (from 1) ends the frame there. A missing tlast leaves beat M·L without
    it, and extra beats of random data follow, the last of them with tlast.
    """
    parts_re = np.asarray(parts_re, dtype=np.int64)
    parts_im = np.asarray(parts_im, dtype=np.int64)
    words = ((parts_re.T & 0xFFFF) | (parts_im.T & 0xFFFF) << 16).reshape(-1)
    beats = [(int(word), False) for word in words]
    if early_tlast is not None:
        if not 1 <= early_tlast < len(beats):
            raise ValueError(f"an early tlast must fall before beat {len(beats)}")
        beats = beats[:early_tlast]
    if extra_beats:
        rng = rng if rng is not None else np.random.default_rng()
        beats += [(int(word), False) for word in rng.integers(0, 1 << 32, size=extra_beats)]
    if early_tlast is not None or not missing_tlast or extra_beats:
        beats[-1] = (beats[-1][0], True)
    return beats


def cellfree_beats(frames, faults=None, rng=None):
    """Beats of a cell-free job's B frames in AP order, each ending with its own tlast.

    frames holds (parts_re, parts_im) of every AP. faults maps an AP index to
    one of ("early", beat), ("missing",) and ("extra", count), with the
    meaning of frame_beats. Returns the beats and each frame's beat count.
    """
    faults = faults or {}
    beats = []
    counts = []
    for index, (parts_re, parts_im) in enumerate(frames):
        fault = faults.get(index, ())
        kind = fault[0] if fault else None
        frame = frame_beats(parts_re, parts_im,
                            early_tlast=fault[1] if kind == "early" else None,
                            missing_tlast=kind == "missing",
                            extra_beats=fault[1] if kind == "extra" else 0, rng=rng)
        beats += frame
        counts.append(len(frame))
    return beats, counts


def write_frame(path, beats):
    with open(path, "w") as frame:
        for data, last in beats:
            frame.write(f"{data:08x} {int(last)}\n")


def write_triangle(path, part_re, part_im):
    """Expected Σ_y triangle, one element r ≤ j a line: r j real imaginary."""
    sig_len = part_re.shape[0]
    with open(path, "w") as triangle:
        for row in range(sig_len):
            for column in range(row, sig_len):
                triangle.write(f"{row} {column} {int(part_re[row, column])} "
                               f"{int(part_im[row, column])}\n")


def self_check():
    """Checks the scaling, the encoder and Σ_y against direct definitions."""
    import scenario

    rng = np.random.default_rng(2024)
    failures = 0

    # Scaling of every 16-bit part at every shift
    every_part = np.arange(PART_MIN, PART_MAX + 1, dtype=np.int64)
    for shift in range(SHIFT_MAX + 1):
        samples, clamped = scale_parts(every_part, shift)
        for part in rng.choice(every_part, size=2000):
            exact = part if shift == 0 else (int(part) + 2 ** (shift - 1)) // 2 ** shift
            expected = min(max(exact, SAMPLE_MIN), SAMPLE_MAX)
            index = int(part) - PART_MIN
            if samples[index] != expected or clamped[index] != (expected != exact):
                failures += 1

    # Encoder round trip, low bits spread, forced clamps
    every_sample = np.arange(SAMPLE_MIN, SAMPLE_MAX + 1, dtype=np.int64)
    for shift in range(SHIFT_MAX + 1):
        grid = np.tile(every_sample, (4, 1))
        parts = encode_parts(grid, shift, rng)
        back, clamped = scale_parts(parts, shift)
        if not np.array_equal(back, grid) or clamped.any():
            failures += 1
        if shift > 1 and len(np.unique(parts & ((1 << shift) - 1))) < 2:
            failures += 1
        parts = encode_parts(grid, shift, rng, saturate=50)
        _, clamped = scale_parts(parts, shift)
        if clamped.sum() != 50:
            failures += 1

    # Σ_y against scenario.build_sigma_y and a per-element sum
    for sig_len, num_antennas in ((8, 16), (16, 32), (12, 256), (100, 196)):
        y_re = rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, size=(sig_len, num_antennas)) // 8
        y_im = rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, size=(sig_len, num_antennas)) // 8
        reference, inv_m, _ = scenario.build_sigma_y(y_re + 1j * y_im, num_antennas)
        part_re, part_im, _ = sigma_y(y_re, y_im, inv_m)
        if not (np.array_equal(part_re, np.triu(reference.real))
                and np.array_equal(part_im, np.triu(reference.imag, 1))):
            failures += 1

        inv_m = int(rng.integers(0, 1 << 16))
        part_re, part_im, saturated = sigma_y(y_re * 8, y_im * 8, inv_m)
        any_clamp = False
        for row in range(min(sig_len, 12)):
            for column in range(row, sig_len):
                acc_re = sum(int(y_re[row, m] * 8) * int(y_re[column, m] * 8)
                             + int(y_im[row, m] * 8) * int(y_im[column, m] * 8)
                             for m in range(num_antennas))
                acc_im = sum(int(y_im[row, m] * 8) * int(y_re[column, m] * 8)
                             - int(y_re[row, m] * 8) * int(y_im[column, m] * 8)
                             for m in range(num_antennas))
                real = (acc_re * inv_m + 2 ** 15) // 2 ** 16
                imag = 0 if row == column else (acc_im * inv_m + 2 ** 15) // 2 ** 16
                clipped = (min(max(real, SY_MIN), SY_MAX), min(max(imag, SY_MIN), SY_MAX))
                any_clamp |= clipped != (real, imag)
                if (part_re[row, column], part_im[row, column]) != clipped:
                    failures += 1
        if any_clamp and not saturated:
            failures += 1

    # Frame layouts
    parts_re = np.arange(6).reshape(2, 3)
    parts_im = -np.arange(6).reshape(2, 3)
    beats = frame_beats(parts_re, parts_im)
    if [data & 0xFFFF for data, _ in beats] != [0, 3, 1, 4, 2, 5] or \
            [last for _, last in beats] != [False] * 5 + [True]:
        failures += 1
    if [last for _, last in frame_beats(parts_re, parts_im, early_tlast=2)] != [False, True]:
        failures += 1
    if any(last for _, last in frame_beats(parts_re, parts_im, missing_tlast=True)):
        failures += 1
    longer = frame_beats(parts_re, parts_im, extra_beats=3, rng=rng)
    if len(longer) != 9 or [last for _, last in longer] != [False] * 8 + [True]:
        failures += 1

    # Cell-free frames: one tlast a frame, and each fault on its own frame
    frames = [(parts_re, parts_im), (parts_re[:, :2], parts_im[:, :2]), (parts_re, parts_im)]
    beats, counts = cellfree_beats(frames)
    if counts != [6, 4, 6] or [index for index, (_, last) in enumerate(beats) if last] != [5, 9, 15]:
        failures += 1
    beats, counts = cellfree_beats(frames, {0: ("early", 2), 1: ("missing",), 2: ("extra", 3)},
                                   rng)
    if counts != [2, 4, 9] or [index for index, (_, last) in enumerate(beats) if last] != [1, 14]:
        failures += 1

    print(f"stream model: {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    raise SystemExit(self_check())
