"""Bit-accurate transaction-level model of the detector."""

import os

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

from dataclasses import dataclass, field

import numpy as np

# Formats: total bits and fraction bits
SY_W = 15
SI_W, SI_F = 37, 33
B_W, B_F = 32, 26
H_W, H_F = 38, 28
Q_W, Q_F = 40, 16
E_W, E_F = 41, 22
GAMMA_W, GAMMA_F = 39, 22
G_W, G_F = 52, 30
INV_SIGMA2_F = 29


def derive_shifts():
    """Constants and rounding shifts that follow from the formats.

    The reciprocal scales are the binary points of N·m and d·m, before the
    exponent of recip is taken off.
    """
    global C_F, GAMMA_MAX, ONE_DC, B_SHIFT, H_SHIFT, S_SHIFT, Q_SHIFT, N_SHIFT
    global E_SCALE, G_SCALE
    C_F = B_F
    GAMMA_MAX = (1 << GAMMA_W) - 1
    ONE_DC = 1 << (E_F + C_F)
    B_SHIFT = SI_F - B_F
    H_SHIFT = G_F + B_F - H_F
    S_SHIFT = H_F + B_F - SI_F
    Q_SHIFT = 2 * B_F - Q_F
    N_SHIFT = C_F - Q_F
    E_SCALE = C_F + E_F
    G_SCALE = C_F + G_F


def set_format(prefix, width, fraction):
    """Changes the format of one node (B, H, G, Q ...) for a word-length run."""
    globals()[prefix + "_W"] = width
    globals()[prefix + "_F"] = fraction
    derive_shifts()


derive_shifts()

STATUS_OK = 0
STATUS_PARAM_ERROR = 1

FLAG_REJECTED = 1 << 0
FLAG_SATURATED = 1 << 1
FLAG_LIST_OVERFLOW = 1 << 2
FLAG_EARLY_EXIT = 1 << 3

LOG2_SIGS_MAX = 3

# Per-update saturation bits of the trace
SAT_B = 1 << 0
SAT_H = 1 << 1
SAT_SIGMA_INV = 1 << 2
SAT_Q = 1 << 3
SAT_E = 1 << 4
SAT_GAMMA = 1 << 5
SAT_G = 1 << 6
SAT_NAMES = ((SAT_B, "b"), (SAT_H, "h"), (SAT_SIGMA_INV, "sigma_inv"), (SAT_Q, "q"),
             (SAT_E, "e"), (SAT_GAMMA, "gamma"), (SAT_G, "g"))

REJECT_NONE = 0
REJECT_C = 1
REJECT_DC = 2


@dataclass(frozen=True)
class Build:
    name: str
    lanes: int
    k_min: int
    k_max: int
    l_min: int

    @property
    def l_max(self):
        return self.lanes


BUILDS = {
    "full": Build("full", 128, 256, 2048, 32),
    "small": Build("small", 16, 64, 256, 8),
}

# Descriptor fields: name, byte offset, bytes
DESCRIPTOR_FIELDS = (
    ("job_tag", 0x00, 4),
    ("num_users", 0x04, 2),
    ("sig_len", 0x06, 1),
    ("sweep_limit", 0x07, 1),
    ("num_antennas", 0x08, 2),
    ("inv_m", 0x0A, 2),
    ("inv_sigma2", 0x0C, 4),
    ("sig_tag", 0x10, 4),
    ("sig_base", 0x14, 4),
    ("sy_base", 0x18, 4),
    ("sy_pitch", 0x1C, 4),
    ("list_base", 0x20, 4),
    ("list_capacity", 0x24, 2),
    ("sample_shift", 0x26, 1),
    ("log2_sigs", 0x27, 1),
    ("conv_base", 0x28, 4),
    ("ap_word", 0x2C, 4),
    ("exit_threshold", 0x30, 8),
    ("decision_threshold", 0x38, 8),
)
DESCRIPTOR_BYTES = 64

# Cell-free jobs: the AP word, the AP table and the β table
NBANKS = 4
AP_WORD_B_MASK = 0x1F
AP_TABLE_ALIGN = 32
BETA_ALIGN = 16
AP_HEADER_BYTES = 32
AP_RECORD_BYTES = 32
BETA_ONE = 0x8000
WEIGHT_ONE = 0x8000

# AP record fields: name, byte offset, bytes
AP_RECORD_FIELDS = (
    ("num_antennas", 0x00, 2),
    ("inv_m", 0x02, 2),
    ("inv_sigma2", 0x04, 4),
    ("weight", 0x08, 2),
    ("sample_shift", 0x0A, 1),
    ("reserved_0b", 0x0B, 1),
    ("reserved_0c", 0x0C, 4),
    ("sy_base", 0x10, 4),
    ("sy_pitch", 0x14, 4),
    ("reserved_18", 0x18, 8),
)


def parse_descriptor(raw):
    raw = bytes(raw)
    return {name: int.from_bytes(raw[offset:offset + size], "little")
            for name, offset, size in DESCRIPTOR_FIELDS}


def pack_descriptor(fields):
    raw = bytearray(DESCRIPTOR_BYTES)
    for name, offset, size in DESCRIPTOR_FIELDS:
        value = fields.get(name, 0)
        if not 0 <= value < (1 << (8 * size)):
            raise ValueError(f"{name} = {value} does not fit {size} bytes")
        raw[offset:offset + size] = value.to_bytes(size, "little")
    return bytes(raw)


def ap_word_fields(ap_word):
    """B and the AP table address of an AP word."""
    return ap_word & AP_WORD_B_MASK, ap_word & ~AP_WORD_B_MASK & 0xFFFFFFFF


def pack_fields(layout, fields, size):
    raw = bytearray(size)
    for name, offset, width in layout:
        value = fields.get(name, 0)
        if not 0 <= value < (1 << (8 * width)):
            raise ValueError(f"{name} = {value} does not fit {width} bytes")
        raw[offset:offset + width] = value.to_bytes(width, "little")
    return bytes(raw)


def parse_ap_record(raw):
    raw = bytes(raw)
    return {name: int.from_bytes(raw[offset:offset + width], "little")
            for name, offset, width in AP_RECORD_FIELDS}


def pack_ap_record(fields):
    return pack_fields(AP_RECORD_FIELDS, fields, AP_RECORD_BYTES)


def pack_ap_table(beta_base, records, reserved=bytes(AP_HEADER_BYTES - 4)):
    """Header and records of an AP table, as the host writes them."""
    if len(reserved) != AP_HEADER_BYTES - 4:
        raise ValueError(f"the header has {AP_HEADER_BYTES - 4} reserved bytes")
    header = beta_base.to_bytes(4, "little") + bytes(reserved)
    return header + b"".join(pack_ap_record(record) for record in records)


def read_ap_table(memory, ap_word):
    """β base and the B records of a cell-free job's AP table."""
    num_aps, table = ap_word_fields(ap_word)
    beta_base = int.from_bytes(memory.read(table, 4), "little")
    records = [parse_ap_record(memory.read(table + AP_HEADER_BYTES + AP_RECORD_BYTES * ap,
                                           AP_RECORD_BYTES))
               for ap in range(num_aps)]
    return beta_base, records


def antenna_errors(prefix, record, sig_len):
    """Range checks that an AP record shares with the descriptor's own fields."""
    errors = []
    if not 16 <= record["num_antennas"] <= 256:
        errors.append(prefix + "num_antennas")
    if record["inv_sigma2"] == 0:
        errors.append(prefix + "inv_sigma2")
    if record["sy_base"] % 16:
        errors.append(prefix + "sy_base")
    if record["sy_pitch"] % 16 or record["sy_pitch"] < 4 * sig_len:
        errors.append(prefix + "sy_pitch")
    if record["sample_shift"] > 7:
        errors.append(prefix + "sample_shift")
    return errors


def ap_table_errors(beta_base, records, sig_len):
    """Checks made after the AP table is read: every record, then the β base."""
    errors = []
    for ap, record in enumerate(records):
        prefix = f"ap{ap}_"
        errors += antenna_errors(prefix, record, sig_len)
        if not 1 <= record["weight"] <= WEIGHT_ONE:
            errors.append(prefix + "weight")
    if beta_base % BETA_ALIGN:
        errors.append("beta_base")
    return errors


def descriptor_errors(fields, build, nbanks=NBANKS):
    """Names of the fields that are outside their legal values for this build.

    A cell-free job (non-zero AP word) takes M, 1/σ², the sample shift and the
    Σ_y base and pitch from its AP records, so these descriptor fields are
    not checked for it.
    """
    errors = []
    num_users = fields["num_users"]
    sig_len = fields["sig_len"]
    num_aps, table = ap_word_fields(fields["ap_word"])
    cell_free = fields["ap_word"] != 0
    if not (build.k_min <= num_users <= build.k_max and num_users & (num_users - 1) == 0):
        errors.append("num_users")
    if not build.l_min <= sig_len <= build.l_max:
        errors.append("sig_len")
    if not 1 <= fields["sweep_limit"] <= 255:
        errors.append("sweep_limit")
    if not cell_free and not 16 <= fields["num_antennas"] <= 256:
        errors.append("num_antennas")
    if not cell_free and fields["inv_sigma2"] == 0:
        errors.append("inv_sigma2")
    if fields["sig_base"] % 32:
        errors.append("sig_base")
    if not cell_free and fields["sy_base"] % 16:
        errors.append("sy_base")
    if not cell_free and (fields["sy_pitch"] % 16 or fields["sy_pitch"] < 4 * sig_len):
        errors.append("sy_pitch")
    if fields["list_base"] % 16:
        errors.append("list_base")
    # The capacity counts users, so it has a bound only when S is legal
    log2_sigs = fields["log2_sigs"]
    if log2_sigs <= LOG2_SIGS_MAX and fields["list_capacity"] > num_users >> log2_sigs:
        errors.append("list_capacity")
    if not cell_free and fields["sample_shift"] > 7:
        errors.append("sample_shift")
    if log2_sigs > LOG2_SIGS_MAX:
        errors.append("log2_sigs")
    if fields["conv_base"] % 16:
        errors.append("conv_base")
    if fields["exit_threshold"] >> GAMMA_W:
        errors.append("exit_threshold")
    if fields["decision_threshold"] >> GAMMA_W:
        errors.append("decision_threshold")
    if num_aps > nbanks or (num_aps == 0 and table != 0):
        errors.append("ap_word")
    return errors


class Memory:
    """Sparse byte memory in 16-byte beats; unwritten bytes read as zero."""

    def __init__(self):
        self.beats = {}

    def write(self, address, data):
        data = bytes(data)
        position = 0
        while position < len(data):
            beat = (address + position) & ~15
            offset = (address + position) - beat
            count = min(16 - offset, len(data) - position)
            line = self.beats.setdefault(beat, bytearray(16))
            line[offset:offset + count] = data[position:position + count]
            position += count

    def read(self, address, size):
        out = bytearray(size)
        position = 0
        while position < size:
            beat = (address + position) & ~15
            offset = (address + position) - beat
            count = min(16 - offset, size - position)
            line = self.beats.get(beat)
            if line is not None:
                out[position:position + count] = line[offset:offset + count]
            position += count
        return bytes(out)


# Arithmetic helpers on Python ints

def rnd(value, shift):
    if shift > 0:
        return (value + (1 << (shift - 1))) >> shift
    return value << (-shift)


def sat(value, width):
    top = (1 << (width - 1)) - 1
    if value > top:
        return top, True
    if value < -top - 1:
        return -top - 1, True
    return value, False


def recip(value):
    """Mantissa m and exponent n with 1/value ≈ m·2^-(n+32)."""
    n = value.bit_length() - 1
    top = value >> (n - 31) if n > 31 else value << (31 - n)
    return ((1 << 63) - 1) // top, n


# The same on int64 vectors

def rnd_vec(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat_vec(value, width):
    top = (1 << (width - 1)) - 1
    if value.max() <= top and value.min() >= -top - 1:
        return value, False
    return np.clip(value, -top - 1, top), True


def round_product(b, g, shift, split=24):
    """rnd(b·g, shift) for an int64 vector b of B_W bits and a G_W-bit integer g.

    The product needs 84 bits, so g is split at bit 24 and the two partial
    products (at most 60 bits each) are recombined without leaving int64.
    """
    assert shift >= split and B_W + G_W - split < 63
    g_high = g >> split
    g_low = g & ((1 << split) - 1)
    high = b * g_high
    low = b * g_low + (1 << (shift - 1))
    carry = shift - split
    return (high >> carry) + ((((high & ((1 << carry) - 1)) << split) + low) >> shift)


# Split points that keep the exact products in int64 and float64
R_SPLIT = 24
T_SPLIT = 16


def rank1_terms(h_re, h_im, b_re, b_im):
    """rnd(h_r·conj(b_j), S_SHIFT) for every r, j, as two int64 matrices.

    Both factors are split at bit R_SPLIT. With h·b = A·2^R_SPLIT + B, where B
    is the product of the low halves, the rounding of A·2^R_SPLIT + B is
    taken in two steps that are exact, and every sum stays in int64.
    """
    split = min(R_SPLIT, S_SHIFT)
    assert H_W + B_W - split + 2 < 63
    mask = (1 << split) - 1
    outer = np.multiply.outer

    def halves(value):
        return value >> split, value & mask

    def product(h, b):
        h_high, h_low = halves(h)
        b_high, b_low = halves(b)
        return ((outer(h_high, b_high) << split) + outer(h_high, b_low) + outer(h_low, b_high),
                outer(h_low, b_low))

    def rounded(first, second, sign):
        high = first[0] + sign * second[0]
        low = first[1] + sign * second[1]
        return (high + ((low + (1 << (S_SHIFT - 1))) >> split)) >> (S_SHIFT - split)

    p_re = rounded(product(h_re, b_re), product(h_im, b_im), 1)
    p_im = rounded(product(h_im, b_re), product(h_re, b_im), -1)
    return p_re, p_im


def row_sums(t_re, t_im, b_re, b_im):
    """Exact t = Σ_j m_rj·Σ_y(r, j)·b_j, with m_rj folded into the float matrices.

    b is split in two so that every float sum stays below 2^53.
    """
    mask = (1 << T_SPLIT) - 1
    parts = []
    for part_re, part_im in ((b_re >> T_SPLIT, b_im >> T_SPLIT), (b_re & mask, b_im & mask)):
        part_re = part_re.astype(np.float64)
        part_im = part_im.astype(np.float64)
        parts.append(((t_re @ part_re - t_im @ part_im).astype(np.int64),
                      (t_re @ part_im + t_im @ part_re).astype(np.int64)))
    (high_re, high_im), (low_re, low_im) = parts
    return (high_re << T_SPLIT) + low_re, (high_im << T_SPLIT) + low_im


def row_terms(b_re, b_im, t_re, t_im):
    """rnd(Re(conj(b_r)·t_r), Q_SHIFT) per row, on Python integers."""
    product = (b_re.astype(object) * t_re.astype(object)
               + b_im.astype(object) * t_im.astype(object))
    return (product + (1 << (Q_SHIFT - 1))) >> Q_SHIFT


def chip_parts(codes):
    """Real and imaginary parts of a = j**code as int64 vectors."""
    codes = np.asarray(codes, dtype=np.int64) & 3
    real = np.choose(codes, (1, 0, -1, 0)).astype(np.int64)
    imag = np.choose(codes, (0, 1, 0, -1)).astype(np.int64)
    return real, imag


def load_signatures(memory, base, num_users, sig_len):
    raw = memory.read(base, 32 * num_users)
    words = np.frombuffer(raw, dtype=np.uint8).reshape(num_users, 32)
    bits = np.unpackbits(words, axis=1, bitorder="little").reshape(num_users, 128, 2)
    codes = bits[:, :, 0].astype(np.int64) | (bits[:, :, 1].astype(np.int64) << 1)
    return codes[:, :sig_len]


def hermitian(part_re, part_im):
    """Full Σ_y from its upper triangle, as the loader would give it."""
    upper_re = np.triu(np.asarray(part_re, dtype=np.int64))
    upper_im = np.triu(np.asarray(part_im, dtype=np.int64), 1)
    return upper_re + np.triu(upper_re, 1).T, upper_im - upper_im.T


def load_sigma_y(memory, base, pitch, sig_len):
    """Upper triangle of Σ_y as full Hermitian int64 parts, and the saturation flag."""
    real = np.zeros((sig_len, sig_len), dtype=np.int64)
    imag = np.zeros((sig_len, sig_len), dtype=np.int64)
    saturated = False
    limit = (1 << (SY_W - 1)) - 1
    for row in range(sig_len):
        raw = memory.read(base + row * pitch, 4 * sig_len)
        words = np.frombuffer(raw, dtype="<u4").astype(np.int64)
        part_re = ((words & 0xFFFF) ^ 0x8000) - 0x8000
        part_im = ((words >> 16) ^ 0x8000) - 0x8000
        part_im[row] = 0
        clipped_re = np.clip(part_re[row:], -limit - 1, limit)
        clipped_im = np.clip(part_im[row:], -limit - 1, limit)
        if np.any(clipped_re != part_re[row:]) or np.any(clipped_im != part_im[row:]):
            saturated = True
        real[row, row:] = clipped_re
        imag[row, row:] = clipped_im
    real = np.triu(real) + np.triu(real, 1).T
    imag = np.triu(imag, 1) - np.triu(imag, 1).T
    return real, imag, saturated


@dataclass
class Update:
    sweep: int
    step: int
    user: int
    c: int
    q: int
    e: int
    d: int
    g: int
    gamma_old: int
    gamma_new: int
    rejected: int
    saturated: int


@dataclass
class Result:
    status: int
    completion: bytes
    fields: dict
    errors: list = field(default_factory=list)
    gamma: np.ndarray = None
    list_entries: list = field(default_factory=list)
    records: list = field(default_factory=list)
    trace: list = field(default_factory=list)
    flags: int = 0
    sweeps: int = 0
    active_count: int = 0
    sigma_y_saturated: bool = False
    hits: dict = field(default_factory=dict)
    users: "Users" = None
    engine: object = None
    aps: list = None


class Engine:
    """Coordinate descent exactly as the datapath chapter defines it."""

    def __init__(self, codes, sy_re, sy_im, inv_sigma2, keep_trace=False):
        self.codes = np.asarray(codes, dtype=np.int64)
        self.num_users, self.sig_len = self.codes.shape
        self.chip_re, self.chip_im = chip_parts(self.codes)
        self.keep_trace = keep_trace
        size = self.sig_len

        # Σ_y rows with off-diagonal terms doubled, upper triangle only
        weight = np.triu(np.full((size, size), 2, dtype=np.int64), 1) + np.eye(size, dtype=np.int64)
        self.t_re = (np.triu(sy_re) * weight).astype(np.float64)
        self.t_im = (np.triu(sy_im) * weight).astype(np.float64)

        # Σ⁻¹ = I/σ², kept as the full Hermitian matrix
        self.s_re = np.diag(np.full(size, inv_sigma2 << 4, dtype=np.int64))
        self.s_im = np.zeros((size, size), dtype=np.int64)
        self.s_re_f = self.s_re.astype(np.float64)
        self.s_im_f = self.s_im.astype(np.float64)
        self.upper = np.triu(np.ones((size, size), dtype=bool))
        self.strict_upper = np.triu(np.ones((size, size), dtype=bool), 1)

        self.gamma = np.zeros(self.num_users, dtype=np.int64)
        self.pending_g = 0
        self.pending_b = None
        self.saturated = False
        self.rejected = False
        self.trace = []
        self.peak_b = 0
        self.peak_h = 0
        self.peak_g = 0

    def _apply_pending(self):
        """Fused pass: the previous user's rank-1 correction. Returns saturation bits."""
        bits = 0
        b_re, b_im = self.pending_b
        h_re, sat_re = sat_vec(round_product(b_re, self.pending_g, H_SHIFT), H_W)
        h_im, sat_im = sat_vec(round_product(b_im, self.pending_g, H_SHIFT), H_W)
        if sat_re or sat_im:
            bits |= SAT_H
        self.peak_h = max(self.peak_h, int(np.abs(h_re).max()), int(np.abs(h_im).max()))

        # S' = S + rnd(h_r·conj(b_j), S_SHIFT) on the upper triangle
        p_re, p_im = rank1_terms(h_re, h_im, b_re, b_im)
        upper_re = np.where(self.upper, self.s_re + p_re, 0)
        upper_im = np.where(self.strict_upper, self.s_im + p_im, 0)
        upper_re, sat_re = sat_vec(upper_re, SI_W)
        upper_im, sat_im = sat_vec(upper_im, SI_W)
        if sat_re or sat_im:
            bits |= SAT_SIGMA_INV

        # The lower triangle is the conjugate of the saturated upper one. An
        # imaginary part clipped to -2^36 mirrors to +2^36, one past the
        # format, and is kept exact.
        self.s_re = upper_re + np.triu(upper_re, 1).T
        self.s_im = upper_im - upper_im.T
        self.s_re_f = self.s_re.astype(np.float64)
        self.s_im_f = self.s_im.astype(np.float64)
        return bits

    def bank_passes(self, user):
        """Fused and Σ_y passes of one bank for a user of a cell-free job.

        The bank's pending update is consumed here, whichever user left it.
        Returns b, c, q and the saturation bits of the passes.
        """
        bits = 0
        if self.pending_g != 0:
            bits |= self._apply_pending()
        self.pending_g = 0
        self.pending_b = None

        a_re = self.chip_re[user].astype(np.float64)
        a_im = self.chip_im[user].astype(np.float64)
        sum_re = (self.s_re_f @ a_re - self.s_im_f @ a_im).astype(np.int64)
        sum_im = (self.s_re_f @ a_im + self.s_im_f @ a_re).astype(np.int64)
        b_re, sat_re = sat_vec(rnd_vec(sum_re, B_SHIFT), B_W)
        b_im, sat_im = sat_vec(rnd_vec(sum_im, B_SHIFT), B_W)
        if sat_re or sat_im:
            bits |= SAT_B
        self.peak_b = max(self.peak_b, int(np.abs(b_re).max()), int(np.abs(b_im).max()))
        c = int(np.dot(self.chip_re[user], b_re) + np.dot(self.chip_im[user], b_im))

        t_re, t_im = row_sums(self.t_re, self.t_im, b_re, b_im)
        q, q_sat = sat(int(sum(row_terms(b_re, b_im, t_re, t_im))), Q_W)
        if q_sat:
            bits |= SAT_Q
        return (b_re, b_im), c, q, bits

    def set_pending(self, g, b):
        """The update this bank applies at its next fused pass, none when g is 0."""
        if g != 0:
            self.pending_g = g
            self.pending_b = b
            self.peak_g = max(self.peak_g, abs(g))

    def update(self, sweep, step, user):
        bits = 0
        if self.pending_g != 0:
            bits |= self._apply_pending()
            self.pending_g = 0
            self.pending_b = None

        # b = sat(rnd(S'·a, B_SHIFT)) and c. The float sums are exact: every
        # term is below 2^36 and at most 128 of them are added.
        a_re = self.chip_re[user]
        a_im = self.chip_im[user]
        a_re_f = a_re.astype(np.float64)
        a_im_f = a_im.astype(np.float64)
        sum_re = (self.s_re_f @ a_re_f - self.s_im_f @ a_im_f).astype(np.int64)
        sum_im = (self.s_re_f @ a_im_f + self.s_im_f @ a_re_f).astype(np.int64)
        b_re, sat_re = sat_vec(rnd_vec(sum_re, B_SHIFT), B_W)
        b_im, sat_im = sat_vec(rnd_vec(sum_im, B_SHIFT), B_W)
        if sat_re or sat_im:
            bits |= SAT_B
        self.peak_b = max(self.peak_b, int(np.abs(b_re).max()), int(np.abs(b_im).max()))
        c = int(np.dot(a_re, b_re) + np.dot(a_im, b_im))

        # t = row sums of the Σ_y pass, and q from the rounded row terms
        t_re, t_im = row_sums(self.t_re, self.t_im, b_re, b_im)
        rows = row_terms(b_re, b_im, t_re, t_im)
        q, q_sat = sat(int(sum(rows)), Q_W)
        if q_sat:
            bits |= SAT_Q

        gamma_old = int(self.gamma[user]) if sweep > 1 else 0
        e = 0
        g = 0
        rejected = REJECT_NONE
        if c <= 0:
            rejected = REJECT_C
        else:
            mantissa, exponent = recip(c * c)
            numerator = (q << N_SHIFT) - c
            e, e_sat = sat(rnd(numerator * mantissa, exponent + 32 - E_SCALE), E_W)
            if e_sat:
                bits |= SAT_E

            f = gamma_old + e
            if f >= 0:
                gamma_new = min(f, GAMMA_MAX)
                if gamma_new != f:
                    bits |= SAT_GAMMA
            else:
                gamma_new = 0
            d = gamma_new - gamma_old

            if d != 0:
                denominator = ONE_DC + d * c
                if denominator <= 0:
                    rejected = REJECT_DC
                else:
                    mantissa, exponent = recip(denominator)
                    g, g_sat = sat(rnd(-d * mantissa, exponent + 32 - G_SCALE), G_W)
                    if g_sat:
                        bits |= SAT_G
                    self.peak_g = max(self.peak_g, abs(g))

        if rejected:
            gamma_new = gamma_old
            d = 0
            g = 0
            self.rejected = True
        if bits:
            self.saturated = True

        self.gamma[user] = gamma_new
        if g != 0:
            self.pending_g = g
            self.pending_b = (b_re, b_im)
        if self.keep_trace:
            self.trace.append(Update(sweep, step, user, c, q, e, d, g, gamma_old, gamma_new,
                                     rejected, bits))
        return d, gamma_old, gamma_new, rejected


@dataclass
class Step:
    e: int
    d: int
    gamma_new: int
    g: list
    rejected: int
    saturated: int


def combined_step(gamma_old, c, q, beta, weight):
    """One scalar step of a cell-free update over the APs of a user's cluster.

    c, q, beta and weight hold one value per AP, in AP order. β and ω are the
    U1.15 words (0x8000 is 1.0), c and q as the passes give them. With one AP
    and ω = β = 1.0 every line reduces to the ordinary update.
    """
    aps = range(len(c))
    bits = 0
    e = 0
    d = 0
    gamma_new = gamma_old
    g = [0] * len(c)
    rejected = REJECT_NONE
    if any(value <= 0 for value in c):
        rejected = REJECT_C
    else:
        w1 = [weight[i] * beta[i] for i in aps]
        w2 = [rnd(w1[i] * beta[i], 15) for i in aps]
        numerator = sum(rnd(w1[i] * ((q[i] << N_SHIFT) - c[i]), 30) for i in aps)
        h = sum(rnd(w2[i] * c[i], 30) * c[i] for i in aps)
        # H is zero when every u_i rounds to zero, and is rejected like c <= 0
        if h == 0:
            rejected = REJECT_C

    if not rejected:
        mantissa, exponent = recip(h)
        e, e_sat = sat(rnd(numerator * mantissa, exponent + 32 - E_SCALE), E_W)
        if e_sat:
            bits |= SAT_E

        f = gamma_old + e
        if f >= 0:
            gamma_new = min(f, GAMMA_MAX)
            if gamma_new != f:
                bits |= SAT_GAMMA
        else:
            gamma_new = 0
        d = gamma_new - gamma_old

        if d != 0:
            d_beta = [rnd(d * beta[i], 15) for i in aps]
            denominators = [ONE_DC + d_beta[i] * c[i] for i in aps]
            if any(value <= 0 for value in denominators):
                rejected = REJECT_DC
            else:
                for i in aps:
                    mantissa, exponent = recip(denominators[i])
                    g[i], g_sat = sat(rnd(-d_beta[i] * mantissa, exponent + 32 - G_SCALE), G_W)
                    if g_sat:
                        bits |= SAT_G

    if rejected:
        gamma_new = gamma_old
        d = 0
        g = [0] * len(c)
    return Step(e, d, gamma_new, g, rejected, bits)


@dataclass
class CellFreeUpdate:
    sweep: int
    step: int
    user: int
    cluster: tuple
    c: tuple
    q: tuple
    e: int
    d: int
    g: tuple
    gamma_old: int
    gamma_new: int
    rejected: int
    saturated: int


class CellFreeEngine:
    """Coordinate descent over the banks of a cell-free job, one Engine a bank.

    beta holds one column of U words a bank, already clamped to 1.0; the user
    of signature k is k div S.
    """

    def __init__(self, banks, beta, weights, sigs_per_user, keep_trace=False):
        self.banks = banks
        self.beta = [[int(value) for value in column] for column in beta]
        self.weights = [int(value) for value in weights]
        self.sigs_per_user = sigs_per_user
        self.num_users = banks[0].num_users
        self.keep_trace = keep_trace
        self.gamma = np.zeros(self.num_users, dtype=np.int64)
        self.saturated = False
        self.rejected = False
        self.trace = []
        self.bank_updates = [0] * len(banks)
        self.bank_writes = [0] * len(banks)

    def cluster(self, user):
        row = user // self.sigs_per_user
        return tuple(ap for ap, column in enumerate(self.beta) if column[row] > 0)

    def update(self, sweep, step, user):
        gamma_old = int(self.gamma[user]) if sweep > 1 else 0
        cluster = self.cluster(user)

        # Empty cluster: γ̂ = 0 written in sweep 1, skipped afterwards
        if not cluster:
            self.gamma[user] = 0
            if self.keep_trace:
                self.trace.append(CellFreeUpdate(sweep, step, user, (), (), (), 0, 0, (), gamma_old,
                                                 0, REJECT_NONE, 0))
            return 0, gamma_old, 0, REJECT_NONE

        bits = 0
        b_values, c_values, q_values = [], [], []
        for ap in cluster:
            bank = self.banks[ap]
            self.bank_updates[ap] += 1
            if bank.pending_g != 0:
                self.bank_writes[ap] += 1
            b, c, q, pass_bits = bank.bank_passes(user)
            b_values.append(b)
            c_values.append(c)
            q_values.append(q)
            bits |= pass_bits

        row = user // self.sigs_per_user
        result = combined_step(gamma_old, c_values, q_values,
                               [self.beta[ap][row] for ap in cluster],
                               [self.weights[ap] for ap in cluster])
        bits |= result.saturated
        for position, ap in enumerate(cluster):
            self.banks[ap].set_pending(result.g[position], b_values[position])

        if result.rejected:
            self.rejected = True
        if bits:
            self.saturated = True
        self.gamma[user] = result.gamma_new
        if self.keep_trace:
            self.trace.append(CellFreeUpdate(sweep, step, user, cluster, tuple(c_values),
                                             tuple(q_values), result.e, result.d,
                                             tuple(result.g), gamma_old, result.gamma_new,
                                             result.rejected, bits))
        return result.d, gamma_old, result.gamma_new, result.rejected


def run_engine(engine, sweep_limit, exit_threshold, decision_threshold):
    """Sweeps with early exit. Returns records as (sweep, active, max |d|, rejected)."""
    num_users = engine.num_users
    records = []
    active = 0
    early_exit = False
    for sweep in range(1, sweep_limit + 1):
        stride = 2 * sweep - 1
        largest = 0
        rejected_count = 0
        user = 0
        for step in range(num_users):
            d, gamma_old, gamma_new, rejected = engine.update(sweep, step, user)
            if abs(d) > largest:
                largest = abs(d)
            if rejected:
                rejected_count += 1
            active += (gamma_new > decision_threshold) - (gamma_old > decision_threshold)
            user = (user + stride) & (num_users - 1)
        records.append((sweep, active, largest, rejected_count))
        if largest <= exit_threshold and sweep < sweep_limit:
            early_exit = True
            break
    return records, active, early_exit


def completion_entry(tag, index, wrap, status, flags=0, sweeps=0, active=0, listed=0):
    value = (tag | index << 32 | (wrap & 1) << 48 | status << 56 | flags << 64 | sweeps << 72
             | active << 80 | listed << 96)
    return value.to_bytes(16, "little")


def list_entry(user, gamma, data=0, count=0, second=0):
    return (user | data << 16 | count << 24 | gamma << 32 | second << 72).to_bytes(16, "little")


@dataclass
class Users:
    """The final γ̂ grouped per user, as the list scan sees it."""
    largest: np.ndarray
    data: np.ndarray
    second: np.ndarray
    count: np.ndarray
    threshold: int

    @property
    def above(self):
        return self.largest > self.threshold


def group_users(gamma, sigs_per_user, threshold):
    """Largest γ̂ of every user, its index (the lowest on a tie), the largest of
    the others and how many are above the threshold. The last two are zero
    when a user has one signature."""
    groups = np.asarray(gamma).reshape(-1, sigs_per_user)
    data = np.argmax(groups, axis=1)
    largest = groups[np.arange(groups.shape[0]), data]
    if sigs_per_user == 1:
        second = np.zeros_like(largest)
        count = np.zeros(groups.shape[0], dtype=np.int64)
    else:
        second = np.sort(groups, axis=1)[:, -2]
        count = np.sum(groups > threshold, axis=1)
    return Users(largest, data, second, count, threshold)


def record_entry(sweep, active, largest, rejected):
    return (sweep | active << 16 | largest << 32 | rejected << 96).to_bytes(16, "little")


def load_beta(memory, beta_base, num_aps, users):
    """β columns of a cell-free job, entries above 1.0 read as 1.0."""
    columns = []
    for ap in range(num_aps):
        raw = memory.read(beta_base + 2 * users * ap, 2 * users)
        words = np.frombuffer(raw, dtype="<u2").astype(np.int64)
        columns.append(np.minimum(words, BETA_ONE))
    return columns


def param_error(fields, errors, desc_index, desc_wrap):
    entry = completion_entry(fields["job_tag"], desc_index, desc_wrap, STATUS_PARAM_ERROR)
    return Result(STATUS_PARAM_ERROR, entry, fields, errors=errors)


def run_job(descriptor, memory, build="full", desc_index=0, desc_wrap=0, keep_trace=False,
            nbanks=NBANKS, sigma_y=None):
    """Runs one job from its 64-byte descriptor and the memory image.

    sigma_y, when given, holds the Σ_y upper triangles (real, imaginary) of
    every AP in AP order, one for an ordinary job, and replaces the Σ_y reads.
    The sample variant forms them from its frames, so they never pass through
    memory and are taken as already clamped.
    """
    if isinstance(build, str):
        build = BUILDS[build]
    fields = parse_descriptor(descriptor)
    errors = descriptor_errors(fields, build, nbanks)
    if errors:
        return param_error(fields, errors, desc_index, desc_wrap)

    num_users = fields["num_users"]
    sig_len = fields["sig_len"]
    sigs_per_user = 1 << fields["log2_sigs"]
    codes = load_signatures(memory, fields["sig_base"], num_users, sig_len)

    def bank_sigma_y(ap, base, pitch):
        if sigma_y is None:
            return load_sigma_y(memory, base, pitch, sig_len)
        part_re, part_im = sigma_y[ap]
        if np.shape(part_re) != (sig_len, sig_len) or np.shape(part_im) != (sig_len, sig_len):
            raise ValueError(f"Σ_y of AP {ap} is not {sig_len} x {sig_len}")
        return hermitian(part_re, part_im) + (False,)

    if fields["ap_word"] == 0:
        if sigma_y is not None and len(sigma_y) != 1:
            raise ValueError(f"an ordinary job takes one Σ_y, not {len(sigma_y)}")
        sy_re, sy_im, sy_saturated = bank_sigma_y(0, fields["sy_base"], fields["sy_pitch"])
        engine = Engine(codes, sy_re, sy_im, fields["inv_sigma2"], keep_trace=keep_trace)
        aps = None
    else:
        beta_base, aps = read_ap_table(memory, fields["ap_word"])
        errors = ap_table_errors(beta_base, aps, sig_len)
        if errors:
            return param_error(fields, errors, desc_index, desc_wrap)
        if sigma_y is not None and len(sigma_y) != len(aps):
            raise ValueError(f"{len(aps)} APs take {len(aps)} Σ_y, not {len(sigma_y)}")
        banks = []
        sy_saturated = False
        for ap, record in enumerate(aps):
            sy_re, sy_im, saturated = bank_sigma_y(ap, record["sy_base"], record["sy_pitch"])
            sy_saturated |= saturated
            banks.append(Engine(codes, sy_re, sy_im, record["inv_sigma2"]))
        beta = load_beta(memory, beta_base, len(aps), num_users // sigs_per_user)
        engine = CellFreeEngine(banks, beta, [record["weight"] for record in aps],
                                sigs_per_user, keep_trace=keep_trace)

    threshold = fields["decision_threshold"]
    records, _, early_exit = run_engine(engine, fields["sweep_limit"],
                                        fields["exit_threshold"], threshold)

    # List scan, one entry a user
    users = group_users(engine.gamma, sigs_per_user, threshold)
    above = np.flatnonzero(users.above)
    capacity = fields["list_capacity"]
    listed = [list_entry(int(user), int(users.largest[user]), int(users.data[user]),
                         int(users.count[user]), int(users.second[user]))
              for user in above[:capacity]]

    flags = 0
    if engine.rejected:
        flags |= FLAG_REJECTED
    if engine.saturated or sy_saturated:
        flags |= FLAG_SATURATED
    if above.size > capacity:
        flags |= FLAG_LIST_OVERFLOW
    if early_exit:
        flags |= FLAG_EARLY_EXIT

    entry = completion_entry(fields["job_tag"], desc_index, desc_wrap, STATUS_OK, flags,
                             len(records), int(above.size), len(listed))
    result = Result(STATUS_OK, entry, fields,
                    gamma=engine.gamma.copy(),
                    list_entries=listed,
                    records=[record_entry(*record) for record in records],
                    trace=engine.trace,
                    flags=flags,
                    sweeps=len(records),
                    active_count=int(above.size),
                    sigma_y_saturated=sy_saturated,
                    users=users)
    result.engine = engine
    result.aps = aps
    if keep_trace:
        result.hits = corner_hits(engine.trace, above.size > capacity)
        if aps is not None:
            result.hits["empty_cluster"] = sum(1 for update in engine.trace if not update.cluster)
    return result


def corner_hits(trace, list_overflow):
    hits = {"gamma_to_zero": 0, "rejected_dc": 0, "rejected_c": 0, "q_saturated": 0}
    for update in trace:
        if update.gamma_old > 0 and update.gamma_new == 0:
            hits["gamma_to_zero"] += 1
        if update.rejected == REJECT_DC:
            hits["rejected_dc"] += 1
        if update.rejected == REJECT_C:
            hits["rejected_c"] += 1
        if update.saturated & SAT_Q:
            hits["q_saturated"] += 1
    hits["list_overflow"] = int(list_overflow)
    return hits


def saturation_names(bits):
    return ",".join(name for bit, name in SAT_NAMES if bits & bit) or "-"
