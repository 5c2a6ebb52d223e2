#!/usr/bin/env python3
"""Sorted CORDIC QR reference and vector generator for the bb_qr unit bench."""

import argparse
import hashlib
import math
import pathlib
import sys

import numpy as np

ANTENNAS = 8
STREAMS = 4
RX_COUNTS = (4, 8)
WORD_W = 28
GUARD = 4
CORDIC_ITER = 16
KINV = 39797
NORM = [46341, 20724, 10112, 5026, 2510, 1254]
# extra fraction bits of gc per modulation code
GC_EXTRA = [0, 0, 0, 0, 0, 5]
# scaled columns: 20 bits with 10 fraction bits, R: 21 bits
A_W = 20
R_W = 21
R_FRAC = 10
G_MANT_MAX = 0xFFFF
G_EXP_MAX = 7

# Float checks, mirrored by the SV bench. Errors grow as the pivots shrink,
# so row k is compared within ABS + COND * scale / rho_k, where rho_k is the
# smallest nonzero float pivot r_ll, l <= k, and scale is the largest column
# norm (R) or 2^14 (Q^H). Rows with rho_k below PIVOT_MIN are left to the
# exact, unitarity and reconstruction checks. The 16 CORDIC steps resolve
# angles to about 2^-15, so R also gets REL * scale: at the top of the 20-bit
# range that is several LSB.
R_ABS = 4.0
R_COND = 4.0
R_REL = 1.0e-4
QH_ABS = 4.0
QH_COND = 8.0
PIVOT_MIN = 16.0
UNITARY_TOL = 5.0e-4
RECON_ABS = 6.0
RECON_REL = 1.0e-4


# fixed-point helpers

def rnd(x, n):
    return (x + (1 << (n - 1))) >> n


def sat(x, w):
    lo = -(1 << (w - 1))
    hi = (1 << (w - 1)) - 1
    return min(max(x, lo), hi)


def check_word(v):
    if not -(1 << (WORD_W - 1)) <= v < (1 << (WORD_W - 1)):
        raise OverflowError(f"value {v} leaves the {WORD_W}-bit range")
    return v


def corr(z):
    return (z * KINV) >> 16


def vector(x, y):
    pre = 0
    if x < 0 and y >= 0:
        x, y, pre = y, -x, 1
    elif x < 0 and y < 0:
        x, y, pre = -y, x, -1
    check_word(x)
    check_word(y)
    steps = []
    for i in range(CORDIC_ITER):
        d = y >= 0
        steps.append(d)
        if d:
            x, y = x + (y >> i), y - (x >> i)
        else:
            x, y = x - (y >> i), y + (x >> i)
        check_word(x)
        check_word(y)
    return corr(x), pre, steps


def rotate(u, v, pre, steps):
    if pre == 1:
        u, v = v, -u
    elif pre == -1:
        u, v = -v, u
    check_word(u)
    check_word(v)
    for i, d in enumerate(steps):
        if d:
            u, v = u + (v >> i), v - (u >> i)
        else:
            u, v = u - (v >> i), v + (u >> i)
        check_word(u)
        check_word(v)
    return check_word(corr(u)), check_word(corr(v))


def givens_rounds(rows, k):
    """Rounds of column k: list rows k.. ascending, pair 1st-2nd, 3rd-4th, ..."""
    order = list(range(k, rows))
    rounds = []
    while len(order) > 1:
        rounds.append([(order[i], order[i + 1]) for i in range(0, len(order) - 1, 2)])
        order = order[::2]
    return rounds


# Givens schedule per column: list of rounds, each a list of (p, q) pairs
SCHEDULE = [givens_rounds(ANTENNAS, k) for k in range(STREAMS)]
assert [givens_rounds(4, k) for k in range(4)] == [
    [[(0, 1), (2, 3)], [(0, 2)]], [[(1, 2)], [(1, 3)]], [[(2, 3)]], []]


def scale(h, n_streams, mods, g, g_exp, n_rx=ANTENNAS):
    """h[j][i] = (re, im) ints. Returns a[i][j] = (re, im), gc[j]; absent antennas zero."""
    extra = [GC_EXTRA[min(m, 5)] for m in mods]
    gc = [(g * NORM[min(m, 5)] + (1 << (15 - x))) >> (16 - x) for m, x in zip(mods, extra)]
    a = [[(0, 0)] * STREAMS for _ in range(ANTENNAS)]
    for j in range(STREAMS):
        shift = 23 + extra[j] - R_FRAC - g_exp
        for i in range(n_rx):
            re, im = h[j][i]
            a[i][j] = (sat(rnd(re * gc[j], shift), A_W), sat(rnd(im * gc[j], shift), A_W))
    return a, gc


def column_order(a, n_streams):
    norms = [sum(a[i][j][0] ** 2 + a[i][j][1] ** 2 for i in range(ANTENNAS))
             for j in range(STREAMS)]
    n = min(n_streams, STREAMS)
    present = sorted(range(n), key=lambda j: (norms[j], j))
    perm = present + list(range(n, STREAMS))
    return perm, norms


def qr_exact(h, n_streams, mods, g, g_exp=0, n_rx=ANTENNAS):
    """Bit-exact model of the specification. Returns a dict of row fields."""
    a, gc = scale(h, n_streams, mods, g, g_exp, n_rx)
    perm, norms = column_order(a, n_streams)
    n = min(n_streams, STREAMS)
    wide = STREAMS + ANTENNAS

    # W[i][c] as [re, im] lists
    w = [[[0, 0] for _ in range(wide)] for _ in range(ANTENNAS)]
    for i in range(ANTENNAS):
        for k in range(n):
            w[i][k] = [part << GUARD for part in a[i][perm[k]]]
        w[i][STREAMS + i] = [1 << (16 + GUARD), 0]

    # absent rows take part in no phase step and no pair
    for k in range(STREAMS):
        for i in range(k, n_rx):
            x, pre, steps = vector(w[i][k][0], w[i][k][1])
            w[i][k] = [x, 0]
            for j in range(k + 1, wide):
                w[i][j] = list(rotate(w[i][j][0], w[i][j][1], pre, steps))
        for step in SCHEDULE[k]:
            for p, q in step:
                if q >= n_rx:
                    continue
                x, pre, steps = vector(w[p][k][0], w[q][k][0])
                w[p][k] = [x, 0]
                w[q][k] = [0, 0]
                for j in range(k + 1, wide):
                    for part in range(2):
                        u, v = rotate(w[p][j][part], w[q][j][part], pre, steps)
                        w[p][j][part] = u
                        w[q][j][part] = v

    r_diag = [0] * STREAMS
    r_off = [[0, 0] for _ in range(6)]
    qh = [[[0, 0] for _ in range(ANTENNAS)] for _ in range(STREAMS)]
    mods_sorted = [0] * STREAMS
    zero_diag = [0] * STREAMS
    pairs = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]
    for k in range(n):
        r_diag[k] = sat(rnd(w[k][k][0], GUARD), R_W)
        assert r_diag[k] >= 0
        for i in range(ANTENNAS):
            qh[k][i] = [sat(rnd(w[k][STREAMS + i][part], 2 + GUARD), 16) for part in range(2)]
        mods_sorted[k] = mods[perm[k]]
        zero_diag[k] = int(r_diag[k] == 0)
    for idx, (j, k) in enumerate(pairs):
        if j < n and k < n:
            r_off[idx] = [sat(rnd(w[j][k][part], GUARD), R_W) for part in range(2)]
    return {
        "n": n, "a": a, "gc": gc, "norms": norms, "perm": perm, "w": w,
        "r_diag": r_diag, "r_off": r_off, "qh": qh,
        "mods": mods_sorted, "zero_diag": zero_diag,
    }


# float reference

ZERO_ANGLE = -sum(math.atan(2.0 ** -i) for i in range(CORDIC_ITER))


def _angle(x, y):
    # an all-zero vectoring input takes the fixed rotation of d = 1 steps
    if x == 0.0 and y == 0.0:
        return ZERO_ANGLE
    return -math.atan2(y, x)


def qr_float(a_sorted, n_streams, n_rx=ANTENNAS):
    """Givens QR of the sorted matrix with exact rotations, same schedule.

    a_sorted is an 8x4 complex array in units of 2^-10 (columns k >= n and
    rows i >= n_rx zero). Returns R (8x4 complex, 2^-10 units) and Q^H
    (8x8 complex).
    """
    w = np.zeros((ANTENNAS, STREAMS + ANTENNAS), dtype=complex)
    w[:, :STREAMS] = a_sorted
    w[:, STREAMS:] = np.eye(ANTENNAS) * 2.0 ** 16

    def rot(vec, theta):
        c, s = math.cos(theta), math.sin(theta)
        return vec * complex(c, s)

    for k in range(STREAMS):
        for i in range(k, n_rx):
            theta = _angle(w[i, k].real, w[i, k].imag)
            w[i, k:] = rot(w[i, k:], theta)
            w[i, k] = complex(w[i, k].real, 0.0)
        for step in SCHEDULE[k]:
            for p, q in step:
                if q >= n_rx:
                    continue
                theta = _angle(w[p, k].real, w[q, k].real)
                c, s = math.cos(theta), math.sin(theta)
                up = w[p, k:].copy()
                uq = w[q, k:].copy()
                w[p, k:] = up * c - uq * s
                w[q, k:] = up * s + uq * c
                w[p, k] = complex(w[p, k].real, 0.0)
                w[q, k] = 0.0
    r = np.triu(w[:, :STREAMS])
    qh = w[:, STREAMS:] / 2.0 ** 16
    return r, qh


def numpy_qr_check(a_sorted, n_streams, r_float, qh_float):
    """Cross-check the Givens float model against numpy's QR (full rank)."""
    n = min(n_streams, STREAMS)
    amat = a_sorted[:, :n]
    if np.linalg.matrix_rank(amat, tol=1e-6 * max(1.0, np.abs(amat).max())) < n:
        return
    q, r = np.linalg.qr(amat, mode="reduced")
    ph = np.diag(r) / np.abs(np.diag(r))
    r = (r.T * ph.conj()).T
    q = q * ph
    if np.min(np.abs(np.diag(r))) < PIVOT_MIN:
        return
    scale_r = max(1.0, np.abs(amat).max())
    assert np.allclose(r, r_float[:n, :n], atol=1e-9 * scale_r), "R mismatch"
    assert np.allclose(q.conj().T, qh_float[:n, :], atol=1e-9), "Q mismatch"


# channel generation

def seed_of(name):
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def to_int16(x):
    return int(np.clip(np.round(x), -32768, 32767))


def split_g(rng, value):
    """A random (g, g_exp) with g * 2^g_exp near value, among the exponents that keep g in 16 bits."""
    pairs = [(int(round(value / 2 ** e)), e) for e in range(G_EXP_MAX + 1)]
    pairs = [(g, e) for g, e in pairs if 1 <= g <= G_MANT_MAX and g * 2 ** e >= value / 2]
    return pairs[int(rng.integers(0, len(pairs)))]


def scaled_g(rng, amp, mods, n_streams, lo=10.0, hi=17.5):
    """(g, g_exp) that put the strongest present column at 2^lo .. 2^hi LSB rms.

    The level is drawn below what the largest g reaches, so g is never clamped.
    """
    norm = max(NORM[min(m, 5)] for m in mods[:max(n_streams, 1)])
    reach = math.log2(G_MANT_MAX * 2 ** G_EXP_MAX * amp * norm / 2.0 ** 29)
    target = 2.0 ** rng.uniform(lo, min(hi, reach))
    return split_g(rng, target * 2.0 ** 29 / (amp * norm))


def rayleigh_h(rng, amp, n_rx=4):
    h = []
    for _ in range(STREAMS):
        col = []
        for i in range(ANTENNAS):
            if i < n_rx:
                col.append((to_int16(rng.normal(0, amp)), to_int16(rng.normal(0, amp))))
            else:
                col.append((0, 0))
        h.append(col)
    return h


def garbage_absent(rng, h, mods, n_streams, n_rx=4):
    """Garbage in absent columns and antennas, which the unit must ignore."""
    for j in range(STREAMS):
        for i in range(ANTENNAS):
            if j >= n_streams or i >= n_rx:
                h[j][i] = (int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)))
    for j in range(n_streams, STREAMS):
        mods[j] = int(rng.integers(0, 8))


def gen_rayleigh(name, n_streams, count, mixed=True, n_rx=4):
    rng = np.random.default_rng(seed_of(name))
    out = []
    for _ in range(count):
        amp = 2.0 ** rng.uniform(10, 13.5)
        h = rayleigh_h(rng, amp, n_rx)
        if mixed:
            mods = [int(rng.integers(0, 6)) for _ in range(STREAMS)]
        else:
            mods = [int(rng.integers(0, 6))] * STREAMS
        g, g_exp = scaled_g(rng, amp, mods, n_streams)
        garbage_absent(rng, h, mods, n_streams, n_rx)
        out.append((h, n_streams, mods, g, g_exp, n_rx))
    return out


def gen_zero_column(name, count, n_rx=4):
    rng = np.random.default_rng(seed_of(name))
    out = []
    for idx in range(count):
        n = 1 + idx % 4
        amp = 2.0 ** rng.uniform(10, 13)
        h = rayleigh_h(rng, amp, n_rx)
        mods = [int(rng.integers(0, 6)) for _ in range(STREAMS)]
        zero = int(rng.integers(0, n))
        h[zero] = [(0, 0)] * ANTENNAS
        if n > 2 and idx % 3 == 0:
            h[(zero + 1) % n] = [(0, 0)] * ANTENNAS
        garbage_absent(rng, h, mods, n, n_rx)
        out.append((h, n, mods) + scaled_g(rng, amp, mods, n) + (n_rx,))
    # g = 0 clears every column, whatever the exponent
    h = rayleigh_h(rng, 4096.0, n_rx)
    out.append((h, 4, [1, 2, 3, 4], 0, 0, n_rx))
    h = rayleigh_h(rng, 4096.0, n_rx)
    out.append((h, 4, [5, 2, 0, 4], 0, 7, n_rx))
    # a column that rounds to zero after scaling
    small = [(1, -1), (0, 1), (-1, 0), (1, 1), (0, -1), (1, 0), (-1, -1), (0, 0)]
    h = rayleigh_h(rng, 4096.0, n_rx)
    h[2] = [small[i] if i < n_rx else (0, 0) for i in range(ANTENNAS)]
    out.append((h, 4, [0, 0, 4, 0], 256, 0, n_rx))
    h = rayleigh_h(rng, 4096.0, n_rx)
    h[1] = [small[i] if i < n_rx else (0, 0) for i in range(ANTENNAS)]
    out.append((h, 4, [0, 5, 1, 0], 256, 0, n_rx))
    return out


def gen_zero_position(name, count):
    """8x4 with a zero column at every user position in turn."""
    rng = np.random.default_rng(seed_of(name))
    out = []
    for idx in range(count):
        amp = 2.0 ** rng.uniform(10, 13)
        h = rayleigh_h(rng, amp, 8)
        mods = [int(rng.integers(0, 6)) for _ in range(STREAMS)]
        h[idx % 4] = [(0, 0)] * ANTENNAS
        out.append((h, 4, mods) + scaled_g(rng, amp, mods, 4) + (8,))
    return out


def gen_rank_deficient(name, count, n_rx=4, streams=None):
    rng = np.random.default_rng(seed_of(name))
    out = []
    for idx in range(count):
        n = streams if streams else 2 + idx % 3
        amp = 2.0 ** rng.uniform(10, 13)
        h = rayleigh_h(rng, amp, n_rx)
        m = int(rng.integers(0, 6))
        mods = [m] * STREAMS
        src = int(rng.integers(0, n))
        dst = (src + 1 + int(rng.integers(0, n - 1))) % n
        kind = idx % 4
        col = h[src]
        if kind == 0:
            h[dst] = list(col)
        elif kind == 1:
            h[dst] = [(-re if re > -32768 else 32767, -im if im > -32768 else 32767)
                      for re, im in col]
        elif kind == 2:
            h[dst] = [(-im if im > -32768 else 32767, re) for re, im in col]
        else:
            h[dst] = [(re // 2, im // 2) for re, im in col]
            h[src] = [(2 * (re // 2), 2 * (im // 2)) for re, im in col]
        garbage_absent(rng, h, mods, n, n_rx)
        out.append((h, n, mods) + scaled_g(rng, amp, mods, n) + (n_rx,))
    return out


def gen_full_scale(name, count, n_rx=4):
    rng = np.random.default_rng(seed_of(name))
    out = []
    # every entry at the negative limit, largest g
    h = [[(-32768, -32768)] * ANTENNAS for _ in range(STREAMS)]
    out.append((h, 4, [0] * STREAMS, G_MANT_MAX, G_EXP_MAX, n_rx))
    h = [[(32767, 32767)] * ANTENNAS for _ in range(STREAMS)]
    out.append((h, 4, [0, 1, 2, 3], G_MANT_MAX, G_EXP_MAX, n_rx))
    h = [[(-32768, -32768)] * ANTENNAS for _ in range(STREAMS)]
    out.append((h, 4, [5, 4, 5, 0], G_MANT_MAX, G_EXP_MAX, n_rx))
    for idx in range(count):
        n = 1 + idx % 4
        h = [[(int(rng.choice([-32768, 32767])), int(rng.choice([-32768, 32767])))
              for _ in range(ANTENNAS)] for _ in range(STREAMS)]
        mods = [int(rng.integers(0, 6)) for _ in range(STREAMS)]
        if idx % 2:
            g, g_exp = G_MANT_MAX, G_EXP_MAX
        else:
            g, g_exp = int(rng.integers(0x8000, 0x10000)), int(rng.integers(0, G_EXP_MAX + 1))
        garbage_absent(rng, h, mods, n, n_rx)
        out.append((h, n, mods, g, g_exp, n_rx))
    return out


def gen_saturated_column(name, count):
    """8x2 and wider QPSK at the largest g, one column at -32768 in every part.

    The saturated column has the largest norm and must sort strongest, even
    where the other columns saturate in most of their parts.
    """
    rng = np.random.default_rng(seed_of(name))
    out = []
    for idx in range(count):
        n = 2 + idx % 3
        strong = idx % n
        h = [[(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)))
              for _ in range(ANTENNAS)] for _ in range(STREAMS)]
        if idx % 2:
            h = [[(-32768 if re < 0 else 32767, im) for re, im in col] for col in h]
        h[strong] = [(-32768, -32768)] * ANTENNAS
        mods = [0] * STREAMS
        garbage_absent(rng, h, mods, n, 8)
        perm = qr_exact(h, n, mods, G_MANT_MAX, G_EXP_MAX, 8)["perm"]
        assert perm[n - 1] == strong, "saturated column not sorted strongest"
        out.append((h, n, mods, G_MANT_MAX, G_EXP_MAX, 8))
    return out


def gen_ties(name, count, n_rx=4):
    rng = np.random.default_rng(seed_of(name))
    out = []
    for idx in range(count):
        n = 2 + idx % 3
        amp = 2.0 ** rng.uniform(10, 13)
        h = rayleigh_h(rng, amp, n_rx)
        mods = [int(rng.integers(0, 6))] * STREAMS
        src = int(rng.integers(0, n))
        for dst in range(n):
            if dst != src and rng.random() < 0.6:
                col = h[src]
                if idx % 2:
                    h[dst] = [(re, -im if im > -32768 else 32767) for re, im in col]
                else:
                    h[dst] = [col[(i + 1) % n_rx] if i < n_rx else (0, 0)
                              for i in range(ANTENNAS)]
        garbage_absent(rng, h, mods, n, n_rx)
        out.append((h, n, mods) + scaled_g(rng, amp, mods, n) + (n_rx,))
    return out


def gen_qpsk_4096(name, count, n_rx=4):
    """QPSK beside 4096-QAM columns, with g as at 40 to 52 dB for the channel's level."""
    rng = np.random.default_rng(seed_of(name))
    out = []
    for idx in range(count):
        n = 2 + idx % 3
        amp = 2.0 ** rng.uniform(10, 13.5)
        h = rayleigh_h(rng, amp, n_rx)
        mods = [int(m) for m in rng.permutation([0, 5] + [int(rng.choice([0, 5]))] * (n - 2))]
        mods += [0] * (STREAMS - n)
        sigma = 2 * amp * math.sqrt(2) / 32768 / 10 ** (rng.uniform(40, 52) / 20)
        g, g_exp = split_g(rng, 256.0 / sigma)
        garbage_absent(rng, h, mods, n, n_rx)
        out.append((h, n, mods, g, g_exp, n_rx))
    return out


def gen_exponents(name, count, n_rx=4):
    """Every exponent in turn, with a mantissa anywhere in its range."""
    rng = np.random.default_rng(seed_of(name))
    out = []
    for idx in range(count):
        n = 1 + idx % 4
        mods = [int(rng.integers(0, 6)) for _ in range(STREAMS)]
        g_exp = idx % (G_EXP_MAX + 1)
        g = int(2.0 ** rng.uniform(0, 16)) if idx % 3 else int(rng.integers(0x8000, 0x10000))
        norm = max(NORM[m] for m in mods[:n])
        target = 2.0 ** rng.uniform(10, 17.5)
        amp = min(max(target * 2.0 ** 29 / (g * 2 ** g_exp * norm), 16.0), 12000.0)
        h = rayleigh_h(rng, amp, n_rx)
        garbage_absent(rng, h, mods, n, n_rx)
        out.append((h, n, mods, g, g_exp, n_rx))
    return out


def gen_mixed_rx(name, count):
    """Four and eight antennas in random turn, every stream count."""
    rng = np.random.default_rng(seed_of(name))
    out = []
    for _ in range(count):
        n_rx = int(rng.choice(RX_COUNTS))
        n = int(rng.integers(1, STREAMS + 1))
        out += gen_rayleigh(f"{name}_{len(out)}", n, 1, n_rx=n_rx)
    return out


# traffic modes: 0 every cycle, 1 random gaps
CASES = [
    ("qr_4x1_rayleigh", 0, lambda n: gen_rayleigh(n, 1, 40)),
    ("qr_4x2_rayleigh", 0, lambda n: gen_rayleigh(n, 2, 40)),
    ("qr_4x3_rayleigh", 1, lambda n: gen_rayleigh(n, 3, 40)),
    ("qr_4x4_rayleigh", 0, lambda n: gen_rayleigh(n, 4, 80)),
    ("qr_8x1_rayleigh", 0, lambda n: gen_rayleigh(n, 1, 40, n_rx=8)),
    ("qr_8x2_rayleigh", 1, lambda n: gen_rayleigh(n, 2, 40, n_rx=8)),
    ("qr_8x3_rayleigh", 0, lambda n: gen_rayleigh(n, 3, 40, n_rx=8)),
    ("qr_8x4_rayleigh", 0, lambda n: gen_rayleigh(n, 4, 80, n_rx=8)),
    ("qr_4x4_single_mod", 1, lambda n: gen_rayleigh(n, 4, 30, mixed=False)),
    ("qr_8x4_gaps", 1, lambda n: gen_rayleigh(n, 4, 40, n_rx=8)),
    ("qr_mixed_rx", 0, lambda n: gen_mixed_rx(n, 60)),
    ("qr_zero_column", 0, lambda n: gen_zero_column(n, 30)),
    ("qr_8rx_zero_column", 1, lambda n: gen_zero_column(n, 30, n_rx=8)),
    ("qr_8x4_zero_position", 0, lambda n: gen_zero_position(n, 16)),
    ("qr_rank_deficient", 1, lambda n: gen_rank_deficient(n, 30)),
    ("qr_8x4_rank_deficient", 0, lambda n: gen_rank_deficient(n, 24, n_rx=8, streams=4)),
    ("qr_full_scale", 0, lambda n: gen_full_scale(n, 24)),
    ("qr_8rx_full_scale", 0, lambda n: gen_full_scale(n, 24, n_rx=8)),
    ("qr_8rx_saturated_column", 1, lambda n: gen_saturated_column(n, 24)),
    ("qr_ties", 0, lambda n: gen_ties(n, 30)),
    ("qr_8rx_ties", 0, lambda n: gen_ties(n, 30, n_rx=8)),
    ("qr_qpsk_4096", 1, lambda n: gen_qpsk_4096(n, 40)),
    ("qr_8rx_qpsk_4096", 1, lambda n: gen_qpsk_4096(n, 40, n_rx=8)),
    ("qr_exponents", 0, lambda n: gen_exponents(n, 48, n_rx=8)),
]


def cplx(pair):
    return complex(pair[0], pair[1])


def record(case_id, mode, index, h, n_streams, mods, g, g_exp, n_rx):
    ref = qr_exact(h, n_streams, mods, g, g_exp, n_rx)
    n = ref["n"]
    for k in range(STREAMS):
        for i in range(n_rx, ANTENNAS):
            assert ref["qh"][k][i] == [0, 0], "Q^H of an absent antenna"
    a_sorted = np.zeros((ANTENNAS, STREAMS), dtype=complex)
    for i in range(ANTENNAS):
        for k in range(n):
            a_sorted[i, k] = cplx(ref["a"][i][ref["perm"][k]])
    r_f, qh_f = qr_float(a_sorted, n_streams, n_rx)
    numpy_qr_check(a_sorted, n_streams, r_f, qh_f)
    bank = index & 1
    addr = (index * 37 + case_id * 101) & 0xFFF

    fields = [case_id, mode, n_streams, g, g_exp, bank, addr, n_rx]
    fields += mods
    for j in range(STREAMS):
        for i in range(ANTENNAS):
            fields += list(h[j][i])
    fields += ref["r_diag"]
    for e in ref["r_off"]:
        fields += e
    for k in range(STREAMS):
        for i in range(ANTENNAS):
            fields += ref["qh"][k][i]
    fields += ref["perm"] + ref["mods"] + ref["zero_diag"]
    flt = []
    for i in range(ANTENNAS):
        for k in range(STREAMS):
            flt += [a_sorted[i, k].real, a_sorted[i, k].imag]
    for k in range(STREAMS):
        for j in range(STREAMS):
            flt += [r_f[k, j].real, r_f[k, j].imag]
    for k in range(STREAMS):
        for i in range(ANTENNAS):
            flt += [qh_f[k, i].real * 2.0 ** 14, qh_f[k, i].imag * 2.0 ** 14]
    line = " ".join(str(int(v)) for v in fields) + " " + " ".join(f"{v:.9g}" for v in flt)
    return line, ref, a_sorted, r_f, qh_f


def clip_r(z):
    low, high = -(1 << (R_W - 1)), (1 << (R_W - 1)) - 1
    return complex(min(max(z.real, low), high), min(max(z.imag, low), high))


def float_checks(ref, a_sorted, r_f, qh_f):
    """The bench's float checks applied to the exact model, as tolerance fractions."""
    n = ref["n"]
    pairs = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]
    r_rtl = np.zeros((STREAMS, STREAMS), dtype=complex)
    for k in range(n):
        r_rtl[k, k] = ref["r_diag"][k]
    for idx, (j, k) in enumerate(pairs):
        r_rtl[j, k] = cplx(ref["r_off"][idx])
    qh = np.array([[cplx(ref["qh"][k][i]) for i in range(ANTENNAS)] for k in range(STREAMS)])
    amax = max(1.0, float(np.linalg.norm(a_sorted, axis=0).max()))
    worst = {"r": 0.0, "qh": 0.0, "unitary": 0.0, "recon": 0.0, "skipped": 0}
    rho = math.inf
    for k in range(n):
        if r_f[k, k].real > 0.0:
            rho = min(rho, r_f[k, k].real)
        if rho < PIVOT_MIN:
            worst["skipped"] += 1
            continue
        tol_r = R_ABS + R_COND * amax / rho + R_REL * amax
        tol_q = QH_ABS + QH_COND * 2.0 ** 14 / rho
        for j in range(k, n):
            err = abs(r_rtl[k, j] - clip_r(r_f[k, j]))
            worst["r"] = max(worst["r"], err / tol_r)
        for i in range(ANTENNAS):
            err = abs(qh[k, i] - qh_f[k, i] * 2.0 ** 14)
            worst["qh"] = max(worst["qh"], err / tol_q)
    q = qh[:n] / 2.0 ** 14
    if n:
        gram = q @ q.conj().T - np.eye(n)
        worst["unitary"] = float(np.abs(gram).max()) / UNITARY_TOL
    prod = q @ a_sorted[:, :n]
    tol = RECON_ABS + RECON_REL * amax
    for k in range(n):
        for j in range(n):
            err = abs(clip_r(prod[k, j]) - r_rtl[k, j])
            worst["recon"] = max(worst["recon"], err / tol)
    return worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/qr", help="output folder")
    parser.add_argument("--stats", action="store_true",
                        help="apply the bench's float checks to the model and print the margins")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    lines = []
    names = []
    index = 0
    failed = False
    for case_id, (name, mode, gen) in enumerate(CASES):
        names.append(name)
        worst = {"r": 0.0, "qh": 0.0, "unitary": 0.0, "recon": 0.0, "skipped": 0}
        for h, n_streams, mods, g, g_exp, n_rx in gen(name):
            line, ref, a_sorted, r_f, qh_f = record(case_id, mode, index, h, n_streams, mods, g,
                                                    g_exp, n_rx)
            lines.append(line)
            index += 1
            if args.stats:
                for key, value in float_checks(ref, a_sorted, r_f, qh_f).items():
                    if key == "skipped":
                        worst[key] += value
                    else:
                        worst[key] = max(worst[key], value)
        if args.stats:
            print(f"  {name:20s} R {worst['r']:.2f}  QH {worst['qh']:.2f}  "
                  f"unitary {worst['unitary']:.2f}  recon {worst['recon']:.2f}  "
                  f"(of tolerance), rows not float-compared {worst['skipped']}")
            failed |= max(worst["r"], worst["qh"], worst["unitary"], worst["recon"]) > 1.0
    (out / "qr_vectors.txt").write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    (out / "qr_cases.txt").write_text(f"{len(names)}\n" + "\n".join(names) + "\n")
    print(f"qr_ref: wrote {len(lines)} matrices in {len(names)} cases to {out}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
