"""Floating-point sorted QR with the detector's scaling and column order."""
import numpy as np

from bb_gen import column_gain

# fraction bits of the scaled columns and of R
COLUMN_FRACTION = 10
COLUMN_LIMIT = 1 << 19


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


def sorted_qr_of(a):
    """perm, R and Q^H of columns a[j][i] (n x N_rx), sorted by ascending norm."""
    norms = np.sum(np.abs(a) ** 2, axis=1)
    perm = sorted(range(a.shape[0]), key=lambda j: (norms[j], j))
    r, qh = qr_in_order(a, perm)
    return perm, r, qh


def qr_in_order(a, perm):
    """R (real non-negative diagonal) and Q^H of the columns a[perm]."""
    n_streams = a.shape[0]
    matrix = a[perm].T  # antennas x sorted streams
    q, r = np.linalg.qr(matrix, mode="complete")
    phase = np.ones(matrix.shape[0], dtype=complex)
    for k in range(n_streams):
        if abs(r[k, k]) > 0:
            phase[k] = r[k, k] / abs(r[k, k])
    q = q * phase[None, :]
    r = np.conj(phase)[:, None] * r
    return r[:n_streams, :n_streams], np.conj(q.T)[:n_streams]


def sorted_qr(h_parts, n_streams, mods, g, g_exp=0):
    """Returns perm, R (n x n, real non-negative diagonal) and Q^H (n x N_rx)."""
    return sorted_qr_of(scaled_columns(h_parts, n_streams, mods, g, g_exp))
