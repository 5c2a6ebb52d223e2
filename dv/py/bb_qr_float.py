"""Floating-point sorted QR with the detector's scaling and column order."""
import numpy as np

from bb_gen import NORM, complex_of


def scaled_columns(h_parts, n_streams, mods, g):
    """Columns a[j][i] as the detector scales them (integer gc, rounding, saturation), in units."""
    h = np.asarray(h_parts, dtype=np.int64)[:n_streams]
    a = np.zeros((n_streams, 4), dtype=complex)
    for j in range(n_streams):
        gc = (g * NORM[mods[j]] + (1 << 15)) >> 16
        parts = np.clip((h[j] * gc + (1 << 14)) >> 15, -32768, 32767)
        a[j] = (parts[:, 0] + 1j * parts[:, 1]) / 256.0
    return a


def sorted_qr(h_parts, n_streams, mods, g):
    """Returns perm, R (n x n, real non-negative diagonal) and Q^H (n x 4)."""
    a = scaled_columns(h_parts, n_streams, mods, g)
    norms = np.sum(np.abs(a) ** 2, axis=1)
    perm = sorted(range(n_streams), key=lambda j: (norms[j], j))
    matrix = a[perm].T  # antennas x sorted streams
    q, r = np.linalg.qr(matrix, mode="complete")
    phase = np.ones(4, dtype=complex)
    for k in range(n_streams):
        if abs(r[k, k]) > 0:
            phase[k] = r[k, k] / abs(r[k, k])
    q = q * phase[None, :]
    r = np.conj(phase)[:, None] * r
    return perm, r[:n_streams, :n_streams], np.conj(q.T)[:n_streams]
