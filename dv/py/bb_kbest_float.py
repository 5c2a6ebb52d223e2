"""Floating-point K-best with the detector's tree, window and tie rules, and exhaustive ML."""
import itertools

import numpy as np

from bb_gen import axis_labels, axis_points, bits_per_axis, complex_of, noise_scale_value
from bb_qr_float import scaled_columns, sorted_qr

K = 16
WINDOW = 16

# LLR slots, 12 per stream in user order
SLOTS = 48
SLOTS_PER_STREAM = 12


def kbest(ytil, r, mods_sorted, linf=False, level_prior=None, apriori_weight=0.25, trace=None):
    """Tree search on ytil = R x + n in noise-normalized units.

    level_prior[rho] holds the a-priori LLRs (LLR units) of row rho's bits,
    apriori_weight converts them to metric units. Returns the final list of
    (key, symbols per row) sorted by key. A trace dict, if given, collects
    |e| of every candidate ("error"), the kept channel metrics ("metric") and
    the residuals of the kept survivors after their update ("residual").
    """
    n = len(mods_sorted)
    rows = 2 * n
    b0 = np.zeros(rows)
    b0[0::2] = ytil.real
    b0[1::2] = ytil.imag
    survivors = [(0.0, 0.0, b0, {})]
    for rho in range(rows - 1, -1, -1):
        k, axis = divmod(rho, 2)
        m = bits_per_axis(mods_sorted[k])
        points = axis_points(m)
        labels = axis_labels(m)
        rkk = r[k, k].real
        prior = np.zeros(m) if level_prior is None else np.asarray(level_prior[rho][:m], float)
        candidates = []
        for parent, (c, a, b, symbols) in enumerate(survivors):
            if rkk == 0:
                children = [1]
            else:
                order = np.lexsort((points, np.abs(b[rho] / rkk - points)))
                children = [int(points[p]) for p in order[:min(len(points), WINDOW)]]
            for s in children:
                e = b[rho] - rkk * s
                if trace is not None:
                    trace.setdefault("error", []).append(abs(e))
                dc = e * e
                c_new = max(c, dc) if linf else c + dc
                pi = 0.0
                if rkk != 0 and level_prior is not None:
                    label = labels[(s + (1 << m) - 1) // 2]
                    disagree = ((label == 1) & (prior > 0)) | ((label == 0) & (prior < 0))
                    pi = np.sum(np.abs(prior[disagree]))
                a_new = a + apriori_weight * pi
                candidates.append((c_new + a_new, parent, s, c_new, a_new))
        candidates.sort(key=lambda item: item[0])
        if trace is not None:
            trace.setdefault("metric", []).extend(item[3] for item in candidates[:K])
        next_list = []
        for key, parent, s, c_new, a_new in candidates[:K]:
            _, _, b, symbols = survivors[parent]
            b = b.copy()
            for j in range(k):
                rjk = r[j, k]
                if axis == 0:
                    b[2 * j] -= rjk.real * s
                    b[2 * j + 1] -= rjk.imag * s
                else:
                    b[2 * j] += rjk.imag * s
                    b[2 * j + 1] -= rjk.real * s
            symbols = dict(symbols)
            symbols[rho] = s
            next_list.append((c_new, a_new, b, symbols))
            if trace is not None:
                trace.setdefault("residual", []).extend(np.abs(b[:2 * k]))
        survivors = next_list
    return [(c + a, symbols) for c, a, b, symbols in survivors]


def list_llrs(final, mods_sorted, perm, n_streams):
    """Max-log LLRs (natural-log units) in user slot order, +inf without a counter-hypothesis."""
    llr = np.zeros(SLOTS)
    best_key, best_symbols = final[0]
    for k in range(n_streams):
        m = bits_per_axis(mods_sorted[k])
        labels = axis_labels(m)
        for bit in range(2 * m):
            rho = 2 * k + bit // m
            label_bit = bit % m

            def value(symbols):
                return labels[(symbols[rho] + (1 << m) - 1) // 2][label_bit]

            own = value(best_symbols)
            magnitude = np.inf
            for key, symbols in final[1:]:
                if value(symbols) != own:
                    magnitude = key - best_key
                    break
            llr[SLOTS_PER_STREAM * perm[k] + bit] = magnitude if own == 0 else -magnitude
    return llr


def detect(h_parts, y_parts, n_streams, mods, g, linf=False, g_exp=0, mmse=False):
    """Float sorted QR and K-best of one vector; LLRs in user slot order.

    The antenna count N_rx is that of h_parts [column, antenna, 2]. Entries of y
    beyond it are ignored, as the detector ignores antennas 4 to 7 with N_rx = 4.
    With mmse the QR is that of [A; D], and the tree keeps the biased metric
    |y - A s|^2 + |D s|^2 as the detector does.
    """
    perm, r, qh = sorted_qr(h_parts, n_streams, mods, g, g_exp, mmse=mmse)
    y = complex_of(y_parts)[:qh.shape[1]] / 32768.0 * noise_scale_value(g, g_exp)
    ytil = qh @ y
    mods_sorted = [mods[p] for p in perm]
    final = kbest(ytil, r, mods_sorted, linf=linf)
    return list_llrs(final, mods_sorted, perm, n_streams)


_HYPOTHESES = {}


def hypotheses_of(mods):
    key = tuple(mods)
    if key not in _HYPOTHESES:
        axes = []
        for mod in mods:
            points = axis_points(bits_per_axis(mod))
            axes.append((points[:, None] + 1j * points[None, :]).ravel())
        _HYPOTHESES[key] = np.array(list(itertools.product(*axes)))
    return _HYPOTHESES[key]


def ml_llrs(h_parts, y_parts, n_streams, mods, g, g_exp=0):
    """Exhaustive max-log ML over every point of every stream (small sets only)."""
    a = scaled_columns(h_parts, n_streams, mods, g, g_exp).T  # antennas x streams
    y = complex_of(y_parts)[:a.shape[0]] / 32768.0 * noise_scale_value(g, g_exp)
    hypotheses = hypotheses_of(mods[:n_streams])  # [H, n_streams]
    distance = np.sum(np.abs(y[None, :] - hypotheses @ a.T) ** 2, axis=1)
    llr = np.zeros(SLOTS)
    for u in range(n_streams):
        m = bits_per_axis(mods[u])
        labels = axis_labels(m)
        index_i = ((hypotheses[:, u].real + (1 << m) - 1) // 2).astype(int)
        index_q = ((hypotheses[:, u].imag + (1 << m) - 1) // 2).astype(int)
        for bit in range(2 * m):
            values = labels[index_i, bit] if bit < m else labels[index_q, bit - m]
            llr[SLOTS_PER_STREAM * u + bit] = distance[values == 1].min() - distance[values == 0].min()
    return llr
