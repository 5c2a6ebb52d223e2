#!/usr/bin/env python3
"""Bit-exact column scaling, sorted CORDIC QR and rotation, over many subcarriers at once."""
import sys

import numpy as np

from bb_gen import D, D2, GC_EXTRA, NORM

ANTENNAS = 8
ROWS = 12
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


def build_schedule(rows=ROWS):
    """Steps of (phase vectorings [(column, row)], Givens pairs [(column, p, q)]).

    Built from the state the earlier steps left. At each column the rows that
    took their phase vectoring there in an earlier step, and have not been a
    second row there, pair up in ascending order. Every other row that has not
    been vectored at its current column is vectored. Row i works on columns 0
    to min(i, 3), and row k stays at column k as row k of R.
    """
    column = [0] * rows
    vectored = [False] * rows
    finished = [False] * rows
    steps = []
    while True:
        pairs = []
        busy = set()
        for k in range(STREAMS):
            waiting = [i for i in range(rows) if column[i] == k and vectored[i] and not finished[i]]
            for first, second in zip(waiting[0::2], waiting[1::2]):
                pairs.append((k, first, second))
                busy.update((first, second))
        vectorings = [(column[i], i) for i in range(rows)
                      if not finished[i] and not vectored[i] and i not in busy]
        if not pairs and not vectorings:
            return steps
        steps.append((vectorings, pairs))
        for _, i in vectorings:
            vectored[i] = True
        for k, _, second in pairs:
            if k < min(second, STREAMS - 1):
                column[second] = k + 1
                vectored[second] = False
            else:
                finished[second] = True


SCHEDULE = build_schedule()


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


def sorted_qr(h, mods, g, g_exp=0, mmse=False):
    """Row fields of every subcarrier of h [V, column, N_rx, 2] with len(mods) streams.

    Returns r_diag [V, 4], r_off [V, 6, 2], qh [V, 4, 8, 2], perm [V, 4], the
    R fields before sat21 and the largest CORDIC word.
    """
    count, _, n_rx, _ = np.shape(h)
    n = len(mods)
    a, _ = scale(h, mods, g, g_exp)
    norms = np.sum(a[:, :n].astype(np.int64) ** 2, axis=(2, 3))
    keys = norms + (np.array([D2[m] for m in mods], dtype=np.int64)[None, :] if mmse else 0)
    perm = np.tile(np.arange(STREAMS), (count, 1))
    perm[:, :n] = np.argsort(keys, axis=1, kind="stable")
    present = n_rx + n if mmse else n_rx

    # working matrix, D rows beneath the antennas in MMSE mode
    w = np.zeros((count, ROWS, COLUMNS, 2), dtype=np.int64)
    for k in range(n):
        w[:, :n_rx, k] = np.take_along_axis(a, perm[:, k, None, None, None], axis=1)[:, 0] << GUARD
        if mmse:
            w[:, n_rx + k, k, 0] = np.array(D)[np.array(mods)[perm[:, k]]]
    for row in range(n_rx):
        w[:, row, STREAMS + row, 0] = 1 << 20
    words = Words()

    # absent rows are left alone, since vectoring (x, 0) is not an exact identity
    for vectorings, pairs in SCHEDULE:
        for k, i in vectorings:
            if i >= present:
                continue
            x, pre, steps = vector(w[:, i, k, 0], w[:, i, k, 1], words)
            w[:, i, k] = 0
            w[:, i, k, 0] = x
            rest = w[:, i, k + 1:]
            rest[..., 0], rest[..., 1] = rotate(rest[..., 0], rest[..., 1], pre[:, None],
                                                steps[:, None], words)
        for k, p, q in pairs:
            if q >= present:
                continue
            x, pre, steps = vector(w[:, p, k, 0], w[:, q, k, 0], words)
            w[:, p, k] = 0
            w[:, p, k, 0] = x
            w[:, q, k] = 0
            w[:, p, k + 1:], w[:, q, k + 1:] = rotate(w[:, p, k + 1:], w[:, q, k + 1:],
                                                      pre[:, None, None], steps[:, None, None], words)

    diag_raw = np.zeros((count, STREAMS), dtype=np.int64)
    off_raw = np.zeros((count, len(PAIRS), 2), dtype=np.int64)
    qh = np.zeros((count, STREAMS, ANTENNAS, 2), dtype=np.int64)
    for k in range(n):
        diag_raw[:, k] = rnd(w[:, k, k, 0], GUARD)
        qh[:, k] = sat(rnd(w[:, k, STREAMS:], 2 + GUARD), QH_W)
    for index, (j, k) in enumerate(PAIRS):
        if k < n:
            off_raw[:, index] = rnd(w[:, j, k], GUARD)
    r_diag = sat(diag_raw, R_W)
    if mmse:
        # a zero stream gets zero_diag, as in zero-forcing mode, not its d
        r_diag[:, :n] = np.where(np.take_along_axis(norms, perm[:, :n], axis=1) == 0, 0, r_diag[:, :n])
    return {
        "r_diag": r_diag,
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
    """Row fields against the C++ model on random and full-scale 8- and 4-antenna subcarriers.

    Zero-forcing cases keep the draws they had. The MMSE cases follow them and
    add packets with a zero column and columns that tie on their keys.
    """
    import bb_gen
    import bb_model_lib

    vectorings = sum(len(step[0]) for step in SCHEDULE)
    pairs = sum(len(step[1]) for step in SCHEDULE)
    if (len(SCHEDULE), vectorings, pairs) != (14, 42, 38):
        print(f"FAIL schedule of {len(SCHEDULE)} steps, {vectorings} phase vectorings and {pairs} pairs")
        return 1

    rng = np.random.default_rng(bb_gen.SEEDS["qr_check"])
    cases = []
    for mmse in (False, True):
        for n_rx in (8, 4):
            for mods in ([0, 5, 0, 5], [1, 1, 1, 1], [5], [2, 4], [3, 0, 1]):
                for snr in (10.0, 30.0, 50.0):
                    data = bb_gen.rayleigh("qr_check", count, mods, snr, n_antennas=n_rx, rng=rng)
                    cases.append((data["h"], mods, data["g"], data["g_exp"], mmse))
            full = np.where(rng.integers(0, 2, (count, STREAMS, n_rx, 2)) == 1, 32767, -32768)
            cases += [(full, [4, 4, 4, 4], 0xFFFF, 7, mmse), (full, [5, 0, 3, 1], 0xFFFF, 7, mmse)]
        if mmse:
            cases += mmse_corner_cases(rng, count, n_rx=8) + mmse_corner_cases(rng, count, n_rx=4)
    checked = mismatches = 0
    for h, mods, g, g_exp, mmse in cases:
        n = len(mods)
        fields = sorted_qr(h, mods, g, g_exp, mmse=mmse)
        for v in range(h.shape[0]):
            row = bb_model_lib.qr(h[v], n, mods, g, g_exp, mmse=mmse)
            qh = fields["qh"][v, :n, :h.shape[2]]
            same = (list(row["perm"]) == list(fields["perm"][v])
                    and list(row["zero_diag"][:n]) == list(fields["r_diag"][v, :n] == 0)
                    and np.array_equal(row["r_diag"], fields["r_diag"][v])
                    and np.array_equal(row["r_off"], fields["r_off"][v, :, 0] + 1j * fields["r_off"][v, :, 1])
                    and np.array_equal(row["qh"][:n], qh[..., 0] + 1j * qh[..., 1]))
            checked += 1
            mismatches += not same
    print(f"{'PASS' if mismatches == 0 else 'FAIL'} NumPy QR against the C++ model, zero-forcing and "
          f"MMSE: {mismatches} of {checked} subcarriers differ")
    return 0 if mismatches == 0 else 1


def mmse_corner_cases(rng, count, n_rx):
    """MMSE subcarriers with a zero column, and QPSK and 16-QAM columns that tie on the key.

    A 16-QAM column ties with a QPSK column when its norm exceeds the QPSK
    norm by exactly D2[QPSK] - D2[16-QAM] = 419,434. With g = 256, e = 0 we
    give the QPSK column one part and spread the 16-QAM norm over its parts.
    """
    zero = np.zeros((count, STREAMS, n_rx, 2), dtype=np.int64)
    zero[:, :3] = rng.integers(-4000, 4000, (count, 3, n_rx, 2))
    zero[:, 1] = 0

    g = 256
    gains = [(g * NORM[mod] + (1 << 15)) >> 16 for mod in (0, 1)]
    largest = ((32767 * gains[1]) >> 13) - 1
    tie = np.zeros((count, STREAMS, n_rx, 2), dtype=np.int64)
    tie[:, 2:] = rng.integers(-4000, 4000, (count, 2, n_rx, 2))
    for v in range(count):
        parts = None
        while parts is None:
            qpsk = int(rng.integers(100, 400))
            parts = squares_summing_to(qpsk * qpsk + D2[0] - D2[1], 2 * n_rx, largest)
        tie[v, 0, 0, 0] = input_for(qpsk, gains[0])
        for index, part in enumerate(parts):
            tie[v, 1, index // 2, index % 2] = input_for(part, gains[1]) * (1 if index % 3 else -1)
    return [(zero, [0, 1, 3], 256, 0, True), (tie, [0, 1, 2, 5], g, 0, True),
            (tie[:, [1, 0, 2, 3]], [1, 0, 2, 5], g, 0, True)]


def input_for(part, gain):
    """The smallest input h >= 0 that scales to the given part at g exponent 0."""
    h = max(0, (part << 13) // gain - 2)
    while (h * gain + (1 << 12)) >> 13 < part:
        h += 1
    return h


def squares_summing_to(total, slots, largest):
    """Parts up to largest whose squares sum to total: equal parts, then two that close the sum.

    Returns None where that does not work out.
    """
    equal = min(largest, int(np.sqrt(total / slots)))
    rest = total - (slots - 2) * equal * equal
    for first in range(min(largest, int(np.sqrt(rest))) + 1):
        second = int(np.sqrt(rest - first * first))
        if second <= largest and first * first + second * second == rest:
            return [equal] * (slots - 2) + [first, second]
    return None


if __name__ == "__main__":
    sys.exit(compare_with_model())
