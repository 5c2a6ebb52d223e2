"""Floating-point sorted QR, zero-forcing or MMSE, with the detector's scaling and column order."""
import numpy as np

from bb_gen import D2, NORM, NORM_FRACTION, column_gain

# fraction bits of the scaled columns and of R
COLUMN_FRACTION = 10
COLUMN_LIMIT = 1 << 19


def regularization(mod):
    """d of a stream in the scaled units, the noise standard deviation over that of its points."""
    return NORM[min(mod, 5)] / 65536.0


def scaled_columns(h_parts, n_streams, mods, g, g_exp=0):
    """Columns a[j][i] as the detector scales them (integer gc, rounding, saturation), in units.

    h_parts holds the antennas of the packet, four or eight.
    """
    h = np.asarray(h_parts, dtype=np.int64)[:n_streams]
    a = np.zeros((n_streams, h.shape[1]), dtype=complex)
    for j in range(n_streams):
        gc, extra = column_gain(g, mods[j])
        shift = 23 + extra - COLUMN_FRACTION - g_exp
        parts = np.clip((h[j] * gc + (1 << (shift - 1))) >> shift, -COLUMN_LIMIT, COLUMN_LIMIT - 1)
        a[j] = (parts[:, 0] + 1j * parts[:, 1]) / float(1 << COLUMN_FRACTION)
    return a


def sort_keys(a, mods, mmse=False):
    """Column norms, plus d^2 from the integer table in MMSE mode.

    The scaled parts are multiples of 2^-10, so these sums are exact in double
    and the float model sorts exactly as the detector does, ties included.
    """
    keys = np.sum(np.abs(a) ** 2, axis=1)
    if mmse:
        keys = keys + np.array([D2[min(m, 5)] for m in mods[:a.shape[0]]]) / 2.0 ** NORM_FRACTION
    return keys


def sorted_qr_of(a, mods=None, mmse=False):
    """perm, R and Q^H of columns a[j][i] (n x N_rx), sorted by ascending key."""
    keys = sort_keys(a, mods, mmse)
    perm = sorted(range(a.shape[0]), key=lambda j: (keys[j], j))
    if mmse:
        r, qh = mmse_qr_in_order(a, perm, [regularization(mods[p]) for p in perm])
    else:
        r, qh = qr_in_order(a, perm)
    return perm, r, qh


def positive_diagonal(q, r, n_streams):
    """Q and R with the phases of R's diagonal moved into Q."""
    phase = np.ones(q.shape[1], dtype=complex)
    for k in range(n_streams):
        if abs(r[k, k]) > 0:
            phase[k] = r[k, k] / abs(r[k, k])
    return q * phase[None, :], np.conj(phase[:r.shape[0]])[:, None] * r


def qr_in_order(a, perm):
    """R (real non-negative diagonal) and Q^H of the columns a[perm]."""
    n_streams = a.shape[0]
    matrix = a[perm].T  # antennas x sorted streams
    q, r = np.linalg.qr(matrix, mode="complete")
    q, r = positive_diagonal(q, r, n_streams)
    return r[:n_streams, :n_streams], np.conj(q.T)[:n_streams]


def mmse_qr_in_order(a, perm, d):
    """R and Q1^H of [A; D] with the columns a[perm] and D = diag(d) in the same order.

    R^H R = A^H A + D^2. Only the antenna part Q1 of Q is returned, since the
    received vector has no entries for the D rows.
    """
    n_streams = a.shape[0]
    n_rx = a.shape[1]
    matrix = np.vstack([a[perm].T, np.diag(np.asarray(d, dtype=complex))])
    q, r = np.linalg.qr(matrix, mode="complete")
    q, r = positive_diagonal(q, r, n_streams)
    return r[:n_streams, :n_streams], np.conj(q[:n_rx, :n_streams].T)


def sorted_qr(h_parts, n_streams, mods, g, g_exp=0, mmse=False):
    """Returns perm, R (n x n, real non-negative diagonal) and Q^H (n x N_rx)."""
    a = scaled_columns(h_parts, n_streams, mods, g, g_exp)
    return sorted_qr_of(a, mods, mmse)
