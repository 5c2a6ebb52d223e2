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
# working-matrix rows: the antennas, then one D row per stream
ROWS = ANTENNAS + STREAMS
RX_COUNTS = (4, 8)
WORD_W = 28
GUARD = 4
CORDIC_ITER = 16
KINV = 39797
NORM = [46341, 20724, 10112, 5026, 2510, 1254]
# extra fraction bits of gc per modulation code
GC_EXTRA = [0, 0, 0, 0, 0, 5]
# MMSE regularization: D in the working format, D2 at the norm's scale
D = [11585, 5181, 2528, 1257, 628, 314]
D2 = [524289, 104855, 24964, 6167, 1538, 384]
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
# In MMSE mode every pivot is at least d, so PIVOT_MIN no longer finds the
# ill-conditioned rows, and rows with rho_k below amax / MMSE_COND_MAX are
# left to the exact checks too. In MMSE mode Q^H Q and Q^H A are compared
# with those of the float QR, over the rows compared.
MMSE_COND_MAX = 256.0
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


def givens_schedule(rows=ROWS, cols=STREAMS):
    """Steps of the overlapped schedule by its rule.

    Row i works on columns 0 .. min(i, cols - 1). Each step first pairs, per
    column, the rows there that took their phase vectoring in an earlier step
    (ascending, first with second, ...), then gives every other row that has
    not taken its phase at its current column that phase vectoring. Returns a
    list of (phases, pairs), phases as (column, row), pairs as (column, p, q).
    """
    col = [0] * rows
    phased = [False] * rows
    done = [False] * rows
    steps = []
    while True:
        phases, pairs, busy = [], [], set()
        for k in range(cols):
            listed = [i for i in range(rows) if not done[i] and col[i] == k and phased[i]]
            for n in range(0, len(listed) - 1, 2):
                pairs.append((k, listed[n], listed[n + 1]))
                busy.update(listed[n:n + 2])
        for i in range(rows):
            if not done[i] and not phased[i] and i not in busy:
                phases.append((col[i], i))
        if not phases and not pairs:
            return steps
        for _, i in phases:
            phased[i] = True
        for k, _, q in pairs:
            if k < min(q, cols - 1):
                col[q], phased[q] = k + 1, False
            else:
                done[q] = True
        steps.append((phases, pairs))


SCHEDULE = givens_schedule()

# The table of the specification (CORDIC QR), column: rows and column: pairs.
SPEC_TABLE = [
    ({0: range(12)}, {}),
    ({}, {0: [(0, 1), (2, 3), (4, 5), (6, 7), (8, 9), (10, 11)]}),
    ({1: [1, 3, 5, 7, 9, 11]}, {0: [(0, 2), (4, 6), (8, 10)]}),
    ({1: [2, 6, 10]}, {0: [(0, 4)], 1: [(1, 3), (5, 7), (9, 11)]}),
    ({1: [4], 2: [3, 7, 11]}, {0: [(0, 8)], 1: [(1, 2), (5, 6), (9, 10)]}),
    ({1: [8], 2: [2, 6, 10]}, {1: [(1, 4), (5, 9)], 2: [(3, 7)]}),
    ({2: [4, 9], 3: [7]}, {1: [(1, 5)], 2: [(2, 3), (6, 10)]}),
    ({2: [5], 3: [3, 10]}, {1: [(1, 8)], 2: [(2, 4), (6, 9)]}),
    ({2: [8], 3: [4, 9]}, {2: [(2, 5), (6, 11)], 3: [(3, 7)]}),
    ({3: [5, 11]}, {2: [(2, 6)], 3: [(3, 4), (9, 10)]}),
    ({3: [6]}, {2: [(2, 8)], 3: [(3, 5), (9, 11)]}),
    ({3: [8]}, {3: [(3, 6)]}),
    ({}, {3: [(3, 8)]}),
    ({}, {3: [(3, 9)]}),
]
assert [(sorted(ph), sorted(pa)) for ph, pa in SCHEDULE] == [
    (sorted((k, i) for k, rows in ph.items() for i in rows),
     sorted((k, p, q) for k, pairs in pa.items() for p, q in pairs))
    for ph, pa in SPEC_TABLE], "schedule rule differs from the specification's table"
assert sum(len(ph) for ph, _ in SCHEDULE) == 42 and sum(len(pa) for _, pa in SCHEDULE) == 38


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


def column_order(a, n_streams, mods, mmse=0):
    norms = [sum(a[i][j][0] ** 2 + a[i][j][1] ** 2 for i in range(ANTENNAS))
             for j in range(STREAMS)]
    keys = [norms[j] + (D2[min(mods[j], 5)] if mmse else 0) for j in range(STREAMS)]
    n = min(n_streams, STREAMS)
    present = sorted(range(n), key=lambda j: (keys[j], j))
    perm = present + list(range(n, STREAMS))
    return perm, norms, keys


def present_rows(n_rx, n, mmse):
    return n_rx + (n if mmse else 0)


def qr_exact(h, n_streams, mods, g, g_exp=0, n_rx=ANTENNAS, mmse=0):
    """Bit-exact model of the specification. Returns a dict of row fields."""
    a, gc = scale(h, n_streams, mods, g, g_exp, n_rx)
    perm, norms, keys = column_order(a, n_streams, mods, mmse)
    n = min(n_streams, STREAMS)
    wide = STREAMS + ANTENNAS
    rows = present_rows(n_rx, n, mmse)

    # W[i][c] as [re, im] lists
    w = [[[0, 0] for _ in range(wide)] for _ in range(ROWS)]
    for i in range(n_rx):
        for k in range(n):
            w[i][k] = [part << GUARD for part in a[i][perm[k]]]
        w[i][STREAMS + i] = [1 << (16 + GUARD), 0]
    if mmse:
        for k in range(n):
            w[n_rx + k][k] = [D[min(mods[perm[k]], 5)], 0]

    # absent rows take part in no phase vectoring and no pair
    for phases, pairs in SCHEDULE:
        for k, i in phases:
            if i >= rows:
                continue
            x, pre, steps = vector(w[i][k][0], w[i][k][1])
            w[i][k] = [x, 0]
            for j in range(k + 1, wide):
                w[i][j] = list(rotate(w[i][j][0], w[i][j][1], pre, steps))
        for k, p, q in pairs:
            if q >= rows:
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
        if mmse and norms[perm[k]] == 0:
            r_diag[k] = 0
        elif mmse:
            assert r_diag[k] > 0, "MMSE diagonal of a nonzero column is zero"
        for i in range(ANTENNAS):
            qh[k][i] = [sat(rnd(w[k][STREAMS + i][part], 2 + GUARD), 16) for part in range(2)]
        mods_sorted[k] = mods[perm[k]]
        zero_diag[k] = int(r_diag[k] == 0)
    for idx, (j, k) in enumerate(pairs):
        if j < n and k < n:
            r_off[idx] = [sat(rnd(w[j][k][part], GUARD), R_W) for part in range(2)]
    return {
        "n": n, "a": a, "gc": gc, "norms": norms, "keys": keys, "perm": perm, "w": w,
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


def qr_float(a_sorted, n_streams, n_rx=ANTENNAS, d_sorted=None):
    """Givens QR of the sorted matrix with exact rotations, same schedule.

    a_sorted is an 8x4 complex array in units of 2^-10 (columns k >= n and
    rows i >= n_rx zero), d_sorted the MMSE regularization per sorted
    position in the same units (None in zero-forcing mode). Returns R (4x4
    complex, 2^-10 units) and the antenna part of Q^H (4x8 complex).
    """
    n = min(n_streams, STREAMS)
    rows = present_rows(n_rx, n, d_sorted is not None)
    w = np.zeros((ROWS, STREAMS + ANTENNAS), dtype=complex)
    w[:ANTENNAS, :STREAMS] = a_sorted
    w[:n_rx, STREAMS:STREAMS + n_rx] = np.eye(n_rx) * 2.0 ** 16
    if d_sorted is not None:
        for k in range(n):
            w[n_rx + k, k] = d_sorted[k]

    def rot(vec, theta):
        c, s = math.cos(theta), math.sin(theta)
        return vec * complex(c, s)

    for phases, pairs in SCHEDULE:
        for k, i in phases:
            if i >= rows:
                continue
            theta = _angle(w[i, k].real, w[i, k].imag)
            w[i, k:] = rot(w[i, k:], theta)
            w[i, k] = complex(w[i, k].real, 0.0)
        for k, p, q in pairs:
            if q >= rows:
                continue
            theta = _angle(w[p, k].real, w[q, k].real)
            c, s = math.cos(theta), math.sin(theta)
            up = w[p, k:].copy()
            uq = w[q, k:].copy()
            w[p, k:] = up * c - uq * s
            w[q, k:] = up * s + uq * c
            w[p, k] = complex(w[p, k].real, 0.0)
            w[q, k] = 0.0
    r = np.triu(w[:STREAMS, :STREAMS])
    qh = w[:STREAMS, STREAMS:] / 2.0 ** 16
    return r, qh


def numpy_qr_check(a_sorted, n_streams, r_float, qh_float, d_sorted=None):
    """Cross-check the Givens float model against numpy's QR (full rank)."""
    n = min(n_streams, STREAMS)
    amat = a_sorted[:, :n]
    if d_sorted is not None:
        amat = np.vstack([amat, np.diag(d_sorted[:n])])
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
    assert np.allclose(q[:ANTENNAS].conj().T, qh_float[:n, :], atol=1e-9), "Q mismatch"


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


def column_gain(mod, g, g_exp):
    """Scaled value of one input LSB of a column, a = h * column_gain roughly."""
    extra = GC_EXTRA[min(mod, 5)]
    gc = (g * NORM[min(mod, 5)] + (1 << (15 - extra))) >> (16 - extra)
    return gc / 2.0 ** (23 + extra - R_FRAC - g_exp)


def gen_mmse_zero_position(name, n_rx):
    """MMSE mode with a zero column at every sorted position of every stream count.

    A zero column's key is its D2 alone. The columns meant to sort ahead of it
    are weak 4096-QAM ones, whose key falls below that D2.
    """
    rng = np.random.default_rng(seed_of(name))
    out = []
    for n in range(1, STREAMS + 1):
        for target in range(n):
            for _ in range(2):
                for attempt in range(500):
                    amp = 2.0 ** rng.uniform(10, 13)
                    h = rayleigh_h(rng, amp, n_rx)
                    zero = int(rng.integers(0, n))
                    others = [j for j in range(n) if j != zero]
                    weak = [int(j) for j in rng.permutation(others)[:target]]
                    mods = [int(rng.integers(0, 5)) for _ in range(STREAMS)]
                    mods[zero] = int(rng.integers(0, 3))
                    for j in weak:
                        mods[j] = 5
                    g, g_exp = scaled_g(rng, amp, mods, n)
                    h[zero] = [(0, 0)] * ANTENNAS
                    for j in weak:
                        level = D2[mods[zero]] * rng.uniform(0.05, 0.8)
                        sigma = math.sqrt(level / (2 * n_rx)) / column_gain(5, g, g_exp)
                        h[j] = [(to_int16(rng.normal(0, sigma)), to_int16(rng.normal(0, sigma)))
                                if i < n_rx else (0, 0) for i in range(ANTENNAS)]
                    garbage_absent(rng, h, mods, n, n_rx)
                    ref = qr_exact(h, n, mods, g, g_exp, n_rx, mmse=1)
                    if ref["perm"][target] == zero:
                        break
                else:
                    raise RuntimeError(f"{name}: no zero column at sorted position {target}")
                out.append((h, n, mods, g, g_exp, n_rx))
    return out


def sum_of_four_squares(value, rng):
    """Four nonnegative integers whose squares sum to value."""
    for _ in range(10000):
        x = int(rng.integers(0, math.isqrt(value) + 1))
        rest = value - x * x
        y = math.isqrt(rest)
        while y >= 0:
            left = rest - y * y
            z = math.isqrt(left)
            while z >= 0 and left - z * z <= z * z:
                w = math.isqrt(left - z * z)
                if w * w == left - z * z:
                    return [x, y, z, w]
                z -= 1
            y -= 1
    raise RuntimeError(f"no four squares for {value}")


def gen_d2_ties(name, n_rx):
    """A QPSK and a 16-QAM column whose norms differ by 419,434 and one LSB more or less.

    The keys of MMSE mode then differ by -1, 0 or +1. g keeps the 16-QAM gain
    below one per input LSB, so every scaled value can be reached exactly.
    """
    rng = np.random.default_rng(seed_of(name))
    g, g_exp = 20000, 0
    gain16 = column_gain(1, g, g_exp)
    assert gain16 < 1.0
    parts = 2 * n_rx
    out = []
    for delta in (-1, 0, 1):
        for qpsk_col in (0, 1):
            for n in (2, 3):
                h = rayleigh_h(rng, 2.0 ** rng.uniform(8, 10.5), n_rx)
                mods = [int(rng.integers(2, 6)) for _ in range(STREAMS)]
                mods[qpsk_col], mods[1 - qpsk_col] = 0, 1
                a, _ = scale(h, n, mods, g, g_exp, n_rx)
                norm_qpsk = sum(a[i][qpsk_col][0] ** 2 + a[i][qpsk_col][1] ** 2
                                for i in range(ANTENNAS))
                wanted = norm_qpsk + D2[0] - D2[1] + delta
                # all but four parts at random, the last four from the remainder
                while True:
                    values = [int(rng.integers(-800, 801)) for _ in range(parts - 4)]
                    rest = wanted - sum(v * v for v in values)
                    if rest >= 0:
                        break
                values += [int(v) * int(rng.choice([-1, 1]))
                           for v in sum_of_four_squares(rest, rng)]
                values = [int(v) for v in rng.permutation(values)]
                column = []
                for i in range(ANTENNAS):
                    entry = []
                    for part in range(2):
                        if i >= n_rx:
                            entry.append(0)
                            continue
                        want = values[2 * i + part]
                        guess = int(round(want / gain16))
                        for trial in (guess, guess - 1, guess + 1, guess - 2, guess + 2):
                            if sat(rnd(trial * ((g * NORM[1] + (1 << 15)) >> 16), 13 - g_exp),
                                   A_W) == want:
                                entry.append(trial)
                                break
                        else:
                            raise RuntimeError("16-QAM entry not reachable")
                    column.append(tuple(entry))
                h[1 - qpsk_col] = column
                garbage_absent(rng, h, mods, n, n_rx)
                perm, norms, keys = column_order(scale(h, n, mods, g, g_exp, n_rx)[0], n,
                                                 mods, 1)
                assert norms[1 - qpsk_col] - norms[qpsk_col] == 419434 + delta
                assert keys[1 - qpsk_col] - keys[qpsk_col] == delta
                out.append((h, n, mods, g, g_exp, n_rx))
    return out


def in_mode(cases, mmse):
    """The cases with their QR mode, 0 zero-forcing or 1 MMSE."""
    return [case + (mmse,) for case in cases]


def alternate(cases):
    """Every second matrix in MMSE mode."""
    return [case + (index % 2,) for index, case in enumerate(cases)]


# traffic: 0 every cycle, 1 random gaps. Each generator gives its matrices
# with their QR mode.
CASES = [
    ("qr_4x1_rayleigh", 0, lambda n: in_mode(gen_rayleigh(n, 1, 40), 0)),
    ("qr_4x2_rayleigh", 0, lambda n: in_mode(gen_rayleigh(n, 2, 40), 0)),
    ("qr_4x3_rayleigh", 1, lambda n: in_mode(gen_rayleigh(n, 3, 40), 0)),
    ("qr_4x4_rayleigh", 0, lambda n: in_mode(gen_rayleigh(n, 4, 80), 0)),
    ("qr_8x1_rayleigh", 0, lambda n: in_mode(gen_rayleigh(n, 1, 40, n_rx=8), 0)),
    ("qr_8x2_rayleigh", 1, lambda n: in_mode(gen_rayleigh(n, 2, 40, n_rx=8), 0)),
    ("qr_8x3_rayleigh", 0, lambda n: in_mode(gen_rayleigh(n, 3, 40, n_rx=8), 0)),
    ("qr_8x4_rayleigh", 0, lambda n: in_mode(gen_rayleigh(n, 4, 80, n_rx=8), 0)),
    ("qr_mmse_4x1_rayleigh", 0, lambda n: in_mode(gen_rayleigh(n, 1, 30), 1)),
    ("qr_mmse_4x2_rayleigh", 1, lambda n: in_mode(gen_rayleigh(n, 2, 30), 1)),
    ("qr_mmse_4x3_rayleigh", 0, lambda n: in_mode(gen_rayleigh(n, 3, 30), 1)),
    ("qr_mmse_4x4_rayleigh", 0, lambda n: in_mode(gen_rayleigh(n, 4, 60), 1)),
    ("qr_mmse_8x1_rayleigh", 0, lambda n: in_mode(gen_rayleigh(n, 1, 30, n_rx=8), 1)),
    ("qr_mmse_8x2_rayleigh", 0, lambda n: in_mode(gen_rayleigh(n, 2, 30, n_rx=8), 1)),
    ("qr_mmse_8x3_rayleigh", 1, lambda n: in_mode(gen_rayleigh(n, 3, 30, n_rx=8), 1)),
    ("qr_mmse_8x4_rayleigh", 0, lambda n: in_mode(gen_rayleigh(n, 4, 60, n_rx=8), 1)),
    ("qr_4x4_single_mod", 1, lambda n: in_mode(gen_rayleigh(n, 4, 30, mixed=False), 0)),
    ("qr_8x4_gaps", 1, lambda n: in_mode(gen_rayleigh(n, 4, 40, n_rx=8), 0)),
    ("qr_mixed_rx", 0, lambda n: in_mode(gen_mixed_rx(n, 60), 0)),
    ("qr_alternating_modes", 0, lambda n: alternate(gen_mixed_rx(n, 80))),
    ("qr_zero_column", 0, lambda n: in_mode(gen_zero_column(n, 30), 0)),
    ("qr_8rx_zero_column", 1, lambda n: in_mode(gen_zero_column(n, 30, n_rx=8), 0)),
    ("qr_8x4_zero_position", 0, lambda n: in_mode(gen_zero_position(n, 16), 0)),
    ("qr_mmse_zero_column", 0, lambda n: in_mode(gen_zero_column(n, 30), 1)),
    ("qr_mmse_8rx_zero_column", 1, lambda n: in_mode(gen_zero_column(n, 30, n_rx=8), 1)),
    ("qr_mmse_zero_position", 0, lambda n: in_mode(gen_mmse_zero_position(n, 4), 1)),
    ("qr_mmse_8rx_zero_position", 0, lambda n: in_mode(gen_mmse_zero_position(n, 8), 1)),
    ("qr_mmse_d2_ties", 0, lambda n: in_mode(gen_d2_ties(n, 4), 1)),
    ("qr_mmse_8rx_d2_ties", 1, lambda n: in_mode(gen_d2_ties(n, 8), 1)),
    ("qr_rank_deficient", 1, lambda n: in_mode(gen_rank_deficient(n, 30), 0)),
    ("qr_8x4_rank_deficient", 0,
     lambda n: in_mode(gen_rank_deficient(n, 24, n_rx=8, streams=4), 0)),
    ("qr_mmse_rank_deficient", 0, lambda n: in_mode(gen_rank_deficient(n, 24, n_rx=8), 1)),
    ("qr_full_scale", 0, lambda n: in_mode(gen_full_scale(n, 24), 0)),
    ("qr_8rx_full_scale", 0, lambda n: in_mode(gen_full_scale(n, 24, n_rx=8), 0)),
    ("qr_mmse_full_scale", 0, lambda n: in_mode(gen_full_scale(n, 24), 1)),
    ("qr_mmse_8rx_full_scale", 0, lambda n: in_mode(gen_full_scale(n, 24, n_rx=8), 1)),
    ("qr_8rx_saturated_column", 1, lambda n: in_mode(gen_saturated_column(n, 24), 0)),
    ("qr_ties", 0, lambda n: in_mode(gen_ties(n, 30), 0)),
    ("qr_8rx_ties", 0, lambda n: in_mode(gen_ties(n, 30, n_rx=8), 0)),
    ("qr_mmse_ties", 0, lambda n: in_mode(gen_ties(n, 30, n_rx=8), 1)),
    ("qr_qpsk_4096", 1, lambda n: in_mode(gen_qpsk_4096(n, 40), 0)),
    ("qr_8rx_qpsk_4096", 1, lambda n: in_mode(gen_qpsk_4096(n, 40, n_rx=8), 0)),
    ("qr_mmse_qpsk_4096", 1, lambda n: in_mode(gen_qpsk_4096(n, 40, n_rx=8), 1)),
    ("qr_exponents", 0, lambda n: in_mode(gen_exponents(n, 48, n_rx=8), 0)),
    ("qr_mmse_exponents", 0, lambda n: in_mode(gen_exponents(n, 24), 1)),
]


def cplx(pair):
    return complex(pair[0], pair[1])


def record(case_id, traffic, index, h, n_streams, mods, g, g_exp, n_rx, mmse):
    ref = qr_exact(h, n_streams, mods, g, g_exp, n_rx, mmse)
    n = ref["n"]
    for k in range(STREAMS):
        for i in range(n_rx, ANTENNAS):
            assert ref["qh"][k][i] == [0, 0], "Q^H of an absent antenna"
    a_sorted = np.zeros((ANTENNAS, STREAMS), dtype=complex)
    for i in range(ANTENNAS):
        for k in range(n):
            a_sorted[i, k] = cplx(ref["a"][i][ref["perm"][k]])
    d_sorted = None
    if mmse:
        d_sorted = [D[min(mods[ref["perm"][k]], 5)] / 2.0 ** GUARD for k in range(STREAMS)]
    r_f, qh_f = qr_float(a_sorted, n_streams, n_rx, d_sorted)
    numpy_qr_check(a_sorted, n_streams, r_f, qh_f, d_sorted)

    bank = index & 1
    addr = (index * 37 + case_id * 101) & 0xFFF

    fields = [case_id, traffic, n_streams, g, g_exp, bank, addr, n_rx, mmse]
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


def float_checks(ref, a_sorted, r_f, qh_f, mmse):
    """The bench's float checks applied to the exact model, as tolerance fractions.

    In MMSE mode Q^H is the antenna part of a unitary matrix, so its Gram
    matrix and Q^H A are compared with those of the float QR, within what the
    Q^H tolerance of the weakest row allows.
    """
    n = ref["n"]
    pairs = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]
    r_rtl = np.zeros((STREAMS, STREAMS), dtype=complex)
    for k in range(n):
        r_rtl[k, k] = ref["r_diag"][k]
    for idx, (j, k) in enumerate(pairs):
        r_rtl[j, k] = cplx(ref["r_off"][idx])
    qh = np.array([[cplx(ref["qh"][k][i]) for i in range(ANTENNAS)] for k in range(STREAMS)])
    # largest column norm of the working matrix, D rows included
    norms = np.linalg.norm(a_sorted, axis=0) ** 2
    if mmse:
        for k in range(n):
            norms[k] += (D[ref["mods"][k]] / 2.0 ** GUARD) ** 2
    amax = max(1.0, math.sqrt(float(norms.max())))
    worst = {"r": 0.0, "qh": 0.0, "unitary": 0.0, "recon": 0.0, "skipped": 0}
    pivot_min = max(PIVOT_MIN, amax / MMSE_COND_MAX) if mmse else PIVOT_MIN
    rho = math.inf
    compared = 0
    for k in range(n):
        if r_f[k, k].real > 0.0:
            rho = min(rho, r_f[k, k].real)
        if rho < pivot_min:
            worst["skipped"] += 1
            continue
        compared += 1
        tol_r = R_ABS + R_COND * amax / rho + R_REL * amax
        tol_q = QH_ABS + QH_COND * 2.0 ** 14 / rho
        for j in range(k, n):
            want = clip_r(r_f[k, j])
            # the specification's diagonal of a zero stream in MMSE mode
            if mmse and j == k and ref["zero_diag"][k]:
                want = 0.0
            err = abs(r_rtl[k, j] - want)
            worst["r"] = max(worst["r"], err / tol_r)
        for i in range(ANTENNAS):
            err = abs(qh[k, i] - qh_f[k, i] * 2.0 ** 14)
            worst["qh"] = max(worst["qh"], err / tol_q)
    if mmse:
        # the rows compared above, against the float QR
        m = compared
        q = qh[:m] / 2.0 ** 14
        q_f = qh_f[:m]
        q_err = (QH_ABS + QH_COND * 2.0 ** 14 / rho) / 2.0 ** 14 if m else 0.0
        gram_want = q_f @ q_f.conj().T
        prod_want = np.array([[clip_r(z) for z in row] for row in q_f @ a_sorted[:, :n]])
        gram_tol = UNITARY_TOL + 2.0 * q_err
        tol = RECON_ABS + RECON_REL * amax + q_err * amax
    else:
        m = n
        q = qh[:m] / 2.0 ** 14
        gram_want = np.eye(m)
        prod_want = r_rtl[:m, :n]
        gram_tol = UNITARY_TOL
        tol = RECON_ABS + RECON_REL * amax
    if m:
        gram = q @ q.conj().T - gram_want
        worst["unitary"] = float(np.abs(gram).max()) / gram_tol
    prod = q @ a_sorted[:, :n]
    for k in range(m):
        for j in range(n):
            err = abs(clip_r(prod[k, j]) - prod_want[k, j])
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
    for case_id, (name, traffic, gen) in enumerate(CASES):
        names.append(name)
        worst = {"r": 0.0, "qh": 0.0, "unitary": 0.0, "recon": 0.0, "skipped": 0}
        for h, n_streams, mods, g, g_exp, n_rx, mode in gen(name):
            line, ref, a_sorted, r_f, qh_f = record(case_id, traffic, index, h, n_streams, mods,
                                                    g, g_exp, n_rx, mode)
            lines.append(line)
            index += 1
            if args.stats:
                for key, value in float_checks(ref, a_sorted, r_f, qh_f, mode).items():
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
