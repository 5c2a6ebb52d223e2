#!/usr/bin/env python3
"""Bit-exact column scaling, sorted CORDIC QR and rotation, over many subcarriers at once."""
import sys

import numpy as np

from bb_gen import GC_EXTRA, NORM

ROWS = 8
COLUMNS = 12
STREAMS = 4
GUARD = 4
ITERATIONS = 16
KINV = 39797
WORD_W = 28
A_W = 20
R_W = 21
QH_W = 16
YT_W = 22
FRACTION = 10
PAIRS = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]


def rnd(x, n):
    return (x + (1 << (n - 1))) >> n


def sat(x, w):
    return np.clip(x, -(1 << (w - 1)), (1 << (w - 1)) - 1)


def givens_rounds(k):
    """Pairs of each Givens round of column k, over all eight rows."""
    rows = list(range(k, ROWS))
    rounds = []
    while len(rows) > 1:
        rounds.append([(rows[i], rows[i + 1]) for i in range(0, len(rows) - 1, 2)])
        rows = rows[0::2]
    return rounds


class Words:
    """Largest magnitude any CORDIC word reached, to hold against the 28-bit range."""

    def __init__(self):
        self.top = 0

    def see(self, *values):
        for value in values:
            if value.size:
                self.top = max(self.top, int(np.abs(value).max()))


def vector(x, y, words):
    left_up = (x < 0) & (y >= 0)
    left_down = (x < 0) & (y < 0)
    pre = np.where(left_up, 1, np.where(left_down, -1, 0))
    x, y = (np.where(left_up, y, np.where(left_down, -y, x)),
            np.where(left_up, -x, np.where(left_down, x, y)))
    steps = np.zeros(x.shape + (ITERATIONS,), dtype=bool)
    for i in range(ITERATIONS):
        d = y >= 0
        steps[..., i] = d
        x, y = np.where(d, x + (y >> i), x - (y >> i)), np.where(d, y - (x >> i), y + (x >> i))
        words.see(x, y)
    return (x * KINV) >> 16, pre, steps


def rotate(u, v, pre, steps, words):
    u, v = (np.where(pre == 1, v, np.where(pre == -1, -v, u)),
            np.where(pre == 1, -u, np.where(pre == -1, u, v)))
    for i in range(ITERATIONS):
        d = steps[..., i]
        u, v = np.where(d, u + (v >> i), u - (v >> i)), np.where(d, v - (u >> i), v + (u >> i))
        words.see(u, v)
    return (u * KINV) >> 16, (v * KINV) >> 16


def scale(h, mods, g, g_exp):
    """a [V, column, antenna, 2] at 10 fraction bits and its parts before sat20."""
    h = np.asarray(h, dtype=np.int64)
    a = np.zeros((h.shape[0], STREAMS, h.shape[2], 2), dtype=np.int64)
    for j, mod in enumerate(mods):
        extra = GC_EXTRA[mod]
        gc = (g * NORM[mod] + (1 << (15 - extra))) >> (16 - extra)
        a[:, j] = rnd(h[:, j] * gc, 13 + extra - g_exp)
    return sat(a, A_W), a


def sorted_qr(h, mods, g, g_exp=0):
    """Row fields of every subcarrier of h [V, column, N_rx, 2] with len(mods) streams.

    Returns r_diag [V, 4], r_off [V, 6, 2], qh [V, 4, 8, 2], perm [V, 4], the
    R fields before sat21 and the largest CORDIC word.
    """
    count, _, n_rx, _ = np.shape(h)
    n = len(mods)
    a, _ = scale(h, mods, g, g_exp)
    norms = np.sum(a[:, :n].astype(np.int64) ** 2, axis=(2, 3))
    perm = np.tile(np.arange(STREAMS), (count, 1))
    perm[:, :n] = np.argsort(norms, axis=1, kind="stable")

    # working matrix, absent rows stay zero
    w = np.zeros((count, ROWS, COLUMNS, 2), dtype=np.int64)
    for k in range(n):
        w[:, :n_rx, k] = np.take_along_axis(a, perm[:, k, None, None, None], axis=1)[:, 0] << GUARD
    for row in range(ROWS):
        w[:, row, STREAMS + row, 0] = 1 << 20
    words = Words()

    for k in range(STREAMS):
        for i in range(k, n_rx):
            x, pre, steps = vector(w[:, i, k, 0], w[:, i, k, 1], words)
            w[:, i, k] = 0
            w[:, i, k, 0] = x
            for j in range(k + 1, COLUMNS):
                w[:, i, j, 0], w[:, i, j, 1] = rotate(w[:, i, j, 0], w[:, i, j, 1], pre, steps, words)
        for pairs in givens_rounds(k):
            for p, q in pairs:
                if q >= n_rx:
                    continue
                x, pre, steps = vector(w[:, p, k, 0], w[:, q, k, 0], words)
                w[:, p, k] = 0
                w[:, p, k, 0] = x
                w[:, q, k] = 0
                for j in range(k + 1, COLUMNS):
                    for part in range(2):
                        w[:, p, j, part], w[:, q, j, part] = rotate(
                            w[:, p, j, part], w[:, q, j, part], pre, steps, words)

    diag_raw = np.zeros((count, STREAMS), dtype=np.int64)
    off_raw = np.zeros((count, len(PAIRS), 2), dtype=np.int64)
    qh = np.zeros((count, STREAMS, ROWS, 2), dtype=np.int64)
    for k in range(n):
        diag_raw[:, k] = rnd(w[:, k, k, 0], GUARD)
        qh[:, k] = sat(rnd(w[:, k, STREAMS:], 2 + GUARD), QH_W)
    for index, (j, k) in enumerate(PAIRS):
        if k < n:
            off_raw[:, index] = rnd(w[:, j, k], GUARD)
    return {
        "r_diag": sat(diag_raw, R_W),
        "r_off": sat(off_raw, R_W),
        "qh": qh,
        "perm": perm,
        "r_diag_raw": diag_raw,
        "r_off_raw": off_raw,
        "cordic_top": words.top,
    }


def rotation(qh, y, n, g, g_exp):
    """y~ [V, 4, 2] of y [V, N_rx, 2] and its parts before sat22."""
    n_rx = np.shape(y)[1]
    y = np.asarray(y, dtype=np.int64)

    # exact sums, each part below 2^53
    z_re = np.einsum("vki,vi->vk", qh[:, :, :n_rx, 0], y[..., 0]) \
        - np.einsum("vki,vi->vk", qh[:, :, :n_rx, 1], y[..., 1])
    z_im = np.einsum("vki,vi->vk", qh[:, :, :n_rx, 0], y[..., 1]) \
        + np.einsum("vki,vi->vk", qh[:, :, :n_rx, 1], y[..., 0])
    t = sat(rnd(np.stack([z_re, z_im], axis=-1), 15), QH_W)
    raw = rnd(t * g, 12 - g_exp)
    raw[:, n:] = 0
    return sat(raw, YT_W), raw


def compare_with_model(count=200):
    """Row fields against the C++ model on random and full-scale 8- and 4-antenna subcarriers."""
    import bb_gen
    import bb_model_lib

    rng = np.random.default_rng(bb_gen.SEEDS["qr_check"])
    cases = []
    for n_rx in (8, 4):
        for mods in ([0, 5, 0, 5], [1, 1, 1, 1], [5], [2, 4], [3, 0, 1]):
            for snr in (10.0, 30.0, 50.0):
                data = bb_gen.rayleigh("qr_check", count, mods, snr, n_antennas=n_rx, rng=rng)
                cases.append((data["h"], mods, data["g"], data["g_exp"]))
        full = np.where(rng.integers(0, 2, (count, STREAMS, n_rx, 2)) == 1, 32767, -32768)
        cases += [(full, [4, 4, 4, 4], 0xFFFF, 7), (full, [5, 0, 3, 1], 0xFFFF, 7)]
    checked = mismatches = 0
    for h, mods, g, g_exp in cases:
        n = len(mods)
        fields = sorted_qr(h, mods, g, g_exp)
        for v in range(h.shape[0]):
            row = bb_model_lib.qr(h[v], n, mods, g, g_exp)
            qh = fields["qh"][v, :n, :h.shape[2]]
            same = (list(row["perm"]) == list(fields["perm"][v])
                    and np.array_equal(row["r_diag"], fields["r_diag"][v])
                    and np.array_equal(row["r_off"], fields["r_off"][v, :, 0] + 1j * fields["r_off"][v, :, 1])
                    and np.array_equal(row["qh"][:n], qh[..., 0] + 1j * qh[..., 1]))
            checked += 1
            mismatches += not same
    print(f"{'PASS' if mismatches == 0 else 'FAIL'} NumPy QR against the C++ model: "
          f"{mismatches} of {checked} subcarriers differ")
    return 0 if mismatches == 0 else 1


if __name__ == "__main__":
    sys.exit(compare_with_model())
