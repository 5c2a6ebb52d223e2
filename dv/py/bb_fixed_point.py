#!/usr/bin/env python3
"""Word sizes and rounding losses of the detector's fixed-point formats at 4096-QAM, zero-forcing and MMSE."""
import argparse
import multiprocessing
import sys

import numpy as np

import bb_gen
import bb_kbest_float
from bb_accuracy_rtl import POINTS
import bb_qr_fixed
from bb_gen import D2, NORM, NORM_FRACTION, complex_of, noise_scale_value
from bb_qr_float import regularization

# limits of the formats in noise units
FRACTION = 10
LIMITS = {
    "scaled columns (sat20)": 2.0 ** 19 / 2 ** FRACTION,
    "R diagonal (sat21)": 2.0 ** 20 / 2 ** FRACTION,
    "R off-diagonal (sat21)": 2.0 ** 20 / 2 ** FRACTION,
    "y~ (sat22)": 2.0 ** 21 / 2 ** FRACTION,
    "residuals (sat22)": 2.0 ** 21 / 2 ** FRACTION,
    "|e| (q saturates)": 65536.0 * 4 / 2 ** FRACTION,
    "channel metric c (usat20)": 2.0 ** 20 / 16,
}
R_LIMIT = LIMITS["R diagonal (sat21)"]
PERCENTILES = [50, 99, 99.9, 99.99]
SHARE_MAX = 0.01
MIXED = [0, 5, 0, 5]
QAM4096 = [5, 5, 5, 5]

# (receive antennas, modulation codes) of the size study. Every shape holds a
# QPSK user, whose column sets the integer bits.
SHAPES = [(4, [0]), (4, [0, 5]), (4, MIXED), (8, [0]), (8, [0, 5]), (8, [0, 5, 0]), (8, MIXED)]


def exact_columns(data, mods):
    """a[v][j][i] at the register's g and exact NORM / 2^16, no rounding."""
    scale = noise_scale_value(data["g"], data["g_exp"]) * np.array([NORM[m] for m in mods]) / 65536.0
    return complex_of(data["h"])[:, :len(mods)] / 32768.0 * scale[None, :, None]


def column_gain(g, mod, gc_bits):
    """Integer gc and its extra fraction bits."""
    extra = gc_bits.get(mod, 0)
    return (g * NORM[mod] + (1 << (15 - extra))) >> (16 - extra), extra


def fixed_columns(data, mods, fraction, gc_bits):
    """a[v][j][i] scaled as the detector does at the given fraction bits, without saturation."""
    h = data["h"][:, :len(mods)].astype(np.int64)
    out = np.zeros(h.shape[:3], dtype=complex)
    for j, mod in enumerate(mods):
        gc, extra = column_gain(data["g"], mod, gc_bits)
        shift = 23 + extra - fraction - data["g_exp"]
        parts = (h[:, j] * gc + (1 << (shift - 1))) >> shift
        out[:, j] = (parts[..., 0] + 1j * parts[..., 1]) / 2.0 ** fraction
    return out


def integer_gc_columns(data, mods, gc_bits):
    """a with the integer gc but no rounding of a."""
    h = complex_of(data["h"])[:, :len(mods)]
    out = np.zeros(h.shape, dtype=complex)
    for j, mod in enumerate(mods):
        gc, extra = column_gain(data["g"], mod, gc_bits)
        out[:, j] = h[:, j] * gc * 2.0 ** (data["g_exp"] - extra) / 2.0 ** 23
    return out


def round_to(values, fraction):
    step = 2.0 ** fraction
    return (np.floor(values.real * step + 0.5) + 1j * np.floor(values.imag * step + 0.5)) / step


def qr_all(columns, mods=None, mmse=False):
    """Sorted float QR of every vector's columns [V, stream, antenna], zero-forcing or MMSE.

    In MMSE mode the columns are sorted by norm plus the D2 table and
    decomposed with D beneath them, and Q^H keeps the antenna part alone.
    """
    keys = np.sum(np.abs(columns) ** 2, axis=2)
    if mmse:
        keys = keys + np.array([D2[m] for m in mods])[None, :] / 2.0 ** NORM_FRACTION
    perm = np.argsort(keys, axis=1, kind="stable")
    r, qh = sorted_qr_in_order(columns, perm, mods, mmse)
    return perm, r, qh


def sorted_qr_in_order(columns, perm, mods=None, mmse=False):
    """Float R and Q^H (antenna part) of the columns in the order perm [V, stream]."""
    ordered = np.take_along_axis(columns, perm[:, :, None], axis=1)
    if not mmse:
        return qr_in_order(ordered)
    count, n, n_rx = ordered.shape
    d = np.array([regularization(m) for m in mods])[perm]
    r, qh = qr_in_order(np.concatenate([ordered, d[:, :, None] * np.eye(n)[None]], axis=2))
    return r, qh[:, :, :n_rx]


def qr_in_order(columns):
    """R with a real non-negative diagonal and Q^H of columns taken in the order given."""
    count, n, n_rx = columns.shape
    q, r = np.linalg.qr(np.transpose(columns, (0, 2, 1)), mode="complete")
    diag = np.diagonal(r[:, :n, :n], axis1=1, axis2=2)
    phase = np.ones((count, n_rx), dtype=complex)
    phase[:, :n] = np.where(np.abs(diag) > 0, diag / np.where(np.abs(diag) > 0, np.abs(diag), 1), 1)
    q = q * phase[:, None, :]
    r = np.conj(phase)[:, :, None] * r
    qh = np.conj(np.transpose(q, (0, 2, 1)))
    return r[:, :n, :n], qh[:, :n]


def magnitudes_row(name, values, limit):
    values = np.asarray(values, dtype=float)
    if values.size == 0:
        print(f"  {name:28s} (none in this shape)")
        return 0.0
    top = values.max()
    cells = " ".join(f"{np.percentile(values, p):9.2f}" for p in PERCENTILES)
    headroom = 20 * np.log10(limit / top) if top > 0 else np.inf
    print(f"  {name:28s} {cells} {top:9.2f} {limit:9.1f} {headroom:+7.1f} dB")
    return top


# tree search with a trace

def tree_chunk(job):
    ytil, r, mods_sorted = job
    trace = {}
    for v in range(ytil.shape[0]):
        bb_kbest_float.kbest(ytil[v], r[v], mods_sorted[v], trace=trace)
    return {key: np.array(values) for key, values in trace.items()}


def tree_trace(ytil, r, mods_sorted, workers):
    chunks = np.array_split(np.arange(ytil.shape[0]), 4 * workers)
    jobs = [(ytil[c], r[c], [mods_sorted[v] for v in c]) for c in chunks if c.size]
    with multiprocessing.Pool(workers) as pool:
        parts = pool.map(tree_chunk, jobs)
    return {key: np.concatenate([p[key] for p in parts]) for key in parts[0]}


def shape_name(n_rx, mods, mmse=False):
    return f"{n_rx}x{len(mods)} codes {mods}, {'MMSE' if mmse else 'zero-forcing'} QR"


# studies

def sizes(n_rx, mods, snr, vectors, tree_vectors, workers, mmse=False):
    """Largest values against each format's limit. Returns the largest R and the largest y~ or b."""
    data = bb_gen.rayleigh("fixed_point", vectors, mods, snr, n_antennas=n_rx, mmse=mmse)
    n = len(mods)
    g_value = noise_scale_value(data["g"], data["g_exp"])
    print(f"Sizes: {shape_name(n_rx, mods, mmse)}, {snr} dB, {vectors} vectors, "
          f"g = {data['g']} * 2^{data['g_exp']} / 256 = {g_value:.1f}")
    a = exact_columns(data, mods)
    perm, r, qh = qr_all(a, mods, mmse)
    y = complex_of(data["y"]) / 32768.0 * g_value
    ytil = np.einsum("vki,vi->vk", qh, y)
    diag = np.abs(np.diagonal(r, axis1=1, axis2=2).real)
    upper = np.triu_indices(n, 1)
    off = r[:, upper[0], upper[1]]
    part = lambda z: np.abs(np.concatenate([z.real.ravel(), z.imag.ravel()]))

    mods_sorted = [[mods[p] for p in pv] for pv in perm]
    trace = tree_trace(ytil[:tree_vectors], r[:tree_vectors], mods_sorted[:tree_vectors], workers)

    print(f"  {'magnitude, noise units':28s} " + " ".join(f"{'p' + str(p):>9s}" for p in PERCENTILES)
          + f" {'max':>9s} {'limit':>9s} {'headroom':>10s}")
    rows = [
        ("scaled columns (sat20)", part(a)),
        ("R diagonal (sat21)", diag.ravel()),
        ("R off-diagonal (sat21)", part(off)),
        ("y~ (sat22)", part(ytil)),
        ("residuals (sat22)", trace.get("residual", [])),
        ("|e| (q saturates)", trace["error"]),
        ("channel metric c (usat20)", trace["metric"]),
    ]
    tops = {name: magnitudes_row(name, values, LIMITS[name]) for name, values in rows}
    print(f"  (tree figures from the float K-best on the first {tree_vectors} vectors; |e| and c "
          f"cover every candidate and every kept survivor)")
    r_top = max(tops["R diagonal (sat21)"], tops["R off-diagonal (sat21)"])
    ceiling = snr + 20 * np.log10(R_LIMIT / r_top)
    column_ceiling = snr + 20 * np.log10(LIMITS["scaled columns (sat20)"] / tops["scaled columns (sat20)"])
    word_top = max(tops["y~ (sat22)"], tops["residuals (sat22)"])
    word_ceiling = snr + 20 * np.log10(LIMITS["y~ (sat22)"] / word_top)
    print(f"  the largest value seen would reach its limit at about: scaled columns {column_ceiling:.1f} dB, "
          f"R {ceiling:.1f} dB, y~ and residuals {word_ceiling:.1f} dB")
    return r_top, word_top, tops["scaled columns (sat20)"]


def shares(n_rx, snr, vectors, mods, gc_bits):
    """Rounding error power of each step over the unit complex noise power, per tree row."""
    data = bb_gen.rayleigh("fixed_point", vectors, mods, snr, n_antennas=n_rx)
    g_value = noise_scale_value(data["g"], data["g_exp"])
    x = data["points"]
    exact = exact_columns(data, mods)
    y = complex_of(data["y"]) / 32768.0 * g_value
    print(f"Rounding shares: {shape_name(n_rx, mods)}, {snr} dB, {vectors} vectors, "
          f"g = {data['g']} * 2^{data['g_exp']} / 256, extra gc bits {gc_bits or 'none'}")
    print(f"  {'fraction bits':>13s} {'gc':>8s} {'columns':>8s} {'R':>8s} {'R worst':>8s} "
          f"{'y~':>8s} {'total':>8s}   (percent of the noise variance)")
    results = {}
    for fraction in (FRACTION, 8):
        columns = fixed_columns(data, mods, fraction, gc_bits)
        perm, r, qh = qr_all(columns)
        x_sorted = np.take_along_axis(x, perm, axis=1)

        # column scaling: gc rounding alone, then everything, as error on H x per antenna
        gc_error = np.einsum("vji,vj->vi", integer_gc_columns(data, mods, gc_bits) - exact, x)
        column_error = np.einsum("vji,vj->vi", columns - exact, x)

        # R rounding, per row of R x
        r_error = np.einsum("vkj,vj->vk", round_to(r, fraction) - r, x_sorted)

        # rotation: qh and t rounded to 14 bits, y~ to the fraction bits
        z = np.einsum("vki,vi->vk", round_to(qh, 14), complex_of(data["y"]) / 32768.0)
        yt = round_to(round_to(z, 14) * g_value, fraction)
        yt_error = yt - np.einsum("vki,vi->vk", qh, y)

        # all together: what the tree sees beside the noise
        total = (round_to(r, fraction) @ x_sorted[..., None])[..., 0] - yt
        noise = np.einsum("vki,vi->vk", qh, y - np.einsum("vji,vj->vi", exact, x))
        total_error = total + noise

        power = lambda e: np.mean(np.abs(e) ** 2)
        row = {
            "gc": power(gc_error),
            "columns": power(column_error),
            "R": power(r_error),
            "R worst": np.max(np.mean(np.abs(r_error) ** 2, axis=0)),
            "y~": power(yt_error),
            "total": power(total_error),
        }
        results[fraction] = row
        print(f"  {fraction:13d} " + " ".join(f"{100 * row[k]:8.3f}" for k in row))
    return results


def exact_share(n_rx, snr, vectors, mods, mmse=False):
    """Everything the bit-exact QR and rotation add beside the noise, per sorted row.

    Also counts the R fields that sat21 clipped and gives the largest CORDIC word.
    The reference is a float QR of the unrounded columns in the same order and
    mode, so in MMSE mode the bias Q1^H A x - R x drops out with the noise.
    """
    data = bb_gen.rayleigh("fixed_point", vectors, mods, snr, n_antennas=n_rx, mmse=mmse)
    n = len(mods)
    g_value = noise_scale_value(data["g"], data["g_exp"])
    fields = bb_qr_fixed.sorted_qr(data["h"], mods, data["g"], data["g_exp"], mmse=mmse)
    yt_parts, yt_raw = bb_qr_fixed.rotation(fields["qh"], data["y"], n, data["g"], data["g_exp"])
    perm = fields["perm"][:, :n]

    r = np.zeros((vectors, n, n), dtype=complex)
    for k in range(n):
        r[:, k, k] = fields["r_diag"][:, k]
    for index, (j, k) in enumerate(bb_qr_fixed.PAIRS):
        if k < n:
            r[:, j, k] = fields["r_off"][:, index, 0] + 1j * fields["r_off"][:, index, 1]
    yt = (yt_parts[:, :n, 0] + 1j * yt_parts[:, :n, 1]) / 2.0 ** FRACTION
    r = r / 2.0 ** FRACTION

    # what a float QR of the unrounded columns in the same order leaves beside R x
    exact = exact_columns(data, mods)
    rf, qf = sorted_qr_in_order(exact, perm, mods, mmse)
    x_sorted = np.take_along_axis(data["points"], perm, axis=1)
    y = complex_of(data["y"]) / 32768.0 * g_value
    reference = np.einsum("vki,vi->vk", qf, y) - np.einsum("vkj,vj->vk", rf, x_sorted)
    errors = yt - np.einsum("vkj,vj->vk", r, x_sorted) - reference
    power = np.mean(np.abs(errors) ** 2, axis=0)

    limit = 1 << (bb_qr_fixed.R_W - 1)
    clipped = int(np.sum(np.abs(fields["r_diag_raw"]) >= limit) + np.sum(
        (fields["r_off_raw"] < -limit) | (fields["r_off_raw"] >= limit)))
    yt_limit = 1 << (bb_qr_fixed.YT_W - 1)
    yt_clipped = int(np.sum((yt_raw < -yt_limit) | (yt_raw >= yt_limit)))
    r_top = max(np.abs(fields["r_diag_raw"]).max(), np.abs(fields["r_off_raw"]).max())
    print(f"Bit-exact QR and rotation: {shape_name(n_rx, mods, mmse)}, {snr} dB, {vectors} vectors: "
          f"{100 * power.mean():.3f}% of the noise variance on average, "
          f"{100 * power.max():.3f}% in the worst row (sorted rows "
          + ", ".join(f"{100 * p:.3f}" for p in power) + f"); largest R part {r_top / 2 ** FRACTION:.1f} "
          f"({20 * np.log10(limit / max(r_top, 1)):.1f} dB headroom), R parts clipped by sat21 {clipped}, "
          f"y~ parts clipped by sat22 {yt_clipped}, largest CORDIC word 2^"
          f"{np.log2(max(fields['cordic_top'], 1)):.2f} of 2^{bb_qr_fixed.WORD_W - 1}")
    return power.max(), clipped + yt_clipped, r_top / 2 ** FRACTION


def gc_worst(snrs, gc_bits):
    """Largest gc rounding share at 4096-QAM over every mantissa 1/sigma can take in the SNR range.

    In a packet of 4096-QAM columns a relative gain error eps adds eps^2 times
    the SNR to the noise variance.
    """
    low, high = (np.sqrt(4 * bb_gen.CHANNEL_AMPLITUDE ** 2 / 10 ** (s / 10)) for s in (max(snrs), min(snrs)))
    worst = 0.0
    for sigma in np.linspace(low, high, 20001):
        g, g_exp = bb_gen.noise_scale(sigma)
        gc, extra = column_gain(g, 5, gc_bits)
        eps = gc / (g * NORM[5] / 2.0 ** (16 - extra)) - 1
        snr = 4 * bb_gen.CHANNEL_AMPLITUDE ** 2 / sigma ** 2
        worst = max(worst, eps ** 2 * snr)
    return worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--snr", type=float, default=max(point[1] for point in POINTS if point[0] == 5),
                        help="default: the highest 4096-QAM point of the accuracy test")
    parser.add_argument("--vectors", type=int, default=20000)
    parser.add_argument("--tree-vectors", type=int, default=1000)
    parser.add_argument("--exact-vectors", type=int, default=20000)
    parser.add_argument("--workers", type=int, default=2)
    args = parser.parse_args()

    # sizes of every shape
    mixed_r_top = 0.0
    word_top = 0.0
    for n_rx, mods in SHAPES:
        r_top, shape_word_top, _ = sizes(n_rx, mods, args.snr, args.vectors, args.tree_vectors,
                                         args.workers)
        print()
        if mods == MIXED:
            mixed_r_top = max(mixed_r_top, r_top)
        word_top = max(word_top, shape_word_top)

    # rounding with and without the extra gc bits
    bounds = {}
    for name, gc_bits in (("16-bit gc", {}), ("gc with 5 more bits at 4096-QAM", {5: 5})):
        rest = 0.0
        for n_rx in bb_gen.ANTENNA_COUNTS:
            for mods in (MIXED, QAM4096):
                row = shares(n_rx, args.snr, args.vectors, mods, gc_bits)[FRACTION]
                rest = max(rest, row["total"] - row["gc"])
                print()
        worst_gc = gc_worst((args.snr - 5, args.snr), gc_bits)
        print(f"  gc share at its worst mantissa from {args.snr - 5} to {args.snr} dB, "
              f"4096-QAM packet: {100 * worst_gc:.3f}%")
        print()
        bounds[name] = rest + worst_gc

    exact = 0.0
    clipped = 0
    for n_rx in bb_gen.ANTENNA_COUNTS:
        for mods in (MIXED, QAM4096):
            share, shape_clipped, _ = exact_share(n_rx, args.snr, args.exact_vectors, mods)
            exact = max(exact, share)
            clipped += shape_clipped
    print()

    # MMSE mode, 8x4 mixed packet
    mmse_r_top, mmse_word_top, _ = sizes(8, MIXED, args.snr, args.vectors, args.tree_vectors,
                                         args.workers, mmse=True)
    word_top = max(word_top, mmse_word_top)
    mmse_exact, mmse_clipped, mmse_exact_r_top = exact_share(8, args.snr, args.exact_vectors, MIXED,
                                                             mmse=True)
    clipped += mmse_clipped

    print()
    headroom = 20 * np.log10(R_LIMIT / mixed_r_top)
    print(f"R largest in the mixed packets {mixed_r_top:.1f} of {R_LIMIT:.0f} ({headroom:.1f} dB headroom)")
    mmse_headroom = 20 * np.log10(R_LIMIT / mmse_r_top)
    print(f"R largest in the 8x4 MMSE mixed packet {mmse_r_top:.1f} of {R_LIMIT:.0f} "
          f"({mmse_headroom:.1f} dB headroom), bit-exact {mmse_exact_r_top:.1f} "
          f"({20 * np.log10(R_LIMIT / mmse_exact_r_top):.1f} dB headroom)")
    word_headroom = 20 * np.log10(LIMITS["y~ (sat22)"] / word_top)
    print(f"y~ and residuals largest {word_top:.1f} of {LIMITS['y~ (sat22)']:.0f} "
          f"({word_headroom:.1f} dB headroom)")
    for name, bound in bounds.items():
        print(f"{name}: rounding share at {FRACTION} fraction bits up to {100 * bound:.3f}% "
              f"of the noise variance (the rest at its largest plus gc at its worst mantissa)")
    print(f"bit-exact QR and rotation with the chosen gc: {100 * exact:.3f}% in the worst row "
          f"(zero-forcing), {100 * mmse_exact:.3f}% (8x4 MMSE mixed), {clipped} R or y~ parts clipped")
    ok = (headroom > 0 and mmse_headroom > 0 and word_headroom > 0 and clipped == 0
          and max(exact, mmse_exact, bounds["gc with 5 more bits at 4096-QAM"]) < SHARE_MAX)
    print(("PASS" if ok else "FAIL") + f" fixed-point: no R, y~ or residual saturation in the mixed "
          f"packets at {args.snr} dB in either QR mode, rounding below {100 * SHARE_MAX:.0f}% of "
          f"the noise variance")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
