#!/usr/bin/env python3
"""Word sizes and rounding losses of the detector's fixed-point formats at 4096-QAM."""
import argparse
import multiprocessing
import os
import sys

import numpy as np

import bb_gen
import bb_kbest_float
from bb_accuracy_rtl import POINTS
from bb_gen import NORM, complex_of, noise_scale_value
from bb_qr_float import qr_in_order, sorted_qr_of

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "qr"))
import qr_ref  # noqa: E402

# limits of the formats in noise units
FRACTION = 10
LIMITS = {
    "scaled columns (sat20)": 2.0 ** 19 / 2 ** FRACTION,
    "R diagonal (sat20)": 2.0 ** 19 / 2 ** FRACTION,
    "R off-diagonal (sat20)": 2.0 ** 19 / 2 ** FRACTION,
    "y~ (sat22)": 2.0 ** 21 / 2 ** FRACTION,
    "residuals (sat22)": 2.0 ** 21 / 2 ** FRACTION,
    "|e| (q saturates)": 65536.0 * 4 / 2 ** FRACTION,
    "channel metric c (usat20)": 2.0 ** 20 / 16,
}
PERCENTILES = [50, 99, 99.9, 99.99]
SHARE_MAX = 0.01
MIXED = [0, 5, 0, 5]
QAM4096 = [5, 5, 5, 5]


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


def qr_all(columns):
    perms, rs, qhs = [], [], []
    for a in columns:
        perm, r, qh = sorted_qr_of(a)
        perms.append(perm)
        rs.append(r)
        qhs.append(qh)
    return np.array(perms), np.array(rs), np.array(qhs)


def magnitudes_row(name, values, limit):
    values = np.asarray(values, dtype=float)
    top = values.max()
    cells = " ".join(f"{np.percentile(values, p):9.2f}" for p in PERCENTILES)
    headroom = 20 * np.log10(limit / top) if top > 0 else np.inf
    print(f"  {name:28s} {cells} {top:9.2f} {limit:9.1f} {headroom:+7.1f} dB")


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


# studies

def sizes(snr, vectors, tree_vectors, workers):
    data = bb_gen.rayleigh("fixed_point", vectors, MIXED, snr)
    g_value = noise_scale_value(data["g"], data["g_exp"])
    print(f"Sizes: 4x4 QPSK + 4096-QAM packet (codes {MIXED}), {snr} dB, {vectors} vectors, "
          f"g = {data['g']} * 2^{data['g_exp']} / 256 = {g_value:.1f}")
    a = exact_columns(data, MIXED)
    perm, r, qh = qr_all(a)
    y = complex_of(data["y"]) / 32768.0 * g_value
    ytil = np.einsum("vki,vi->vk", qh, y)
    diag = np.abs(np.array([np.diagonal(rv).real for rv in r]))
    upper = np.triu_indices(4, 1)
    off = np.array([rv[upper] for rv in r])
    part = lambda z: np.abs(np.concatenate([z.real.ravel(), z.imag.ravel()]))

    mods_sorted = [[MIXED[p] for p in pv] for pv in perm]
    trace = tree_trace(ytil[:tree_vectors], r[:tree_vectors], mods_sorted[:tree_vectors], workers)

    print(f"  {'magnitude, noise units':28s} " + " ".join(f"{'p' + str(p):>9s}" for p in PERCENTILES)
          + f" {'max':>9s} {'limit':>9s} {'headroom':>10s}")
    rows = [
        ("scaled columns (sat20)", part(a)),
        ("R diagonal (sat20)", diag.ravel()),
        ("R off-diagonal (sat20)", part(off)),
        ("y~ (sat22)", part(ytil)),
        ("residuals (sat22)", trace["residual"]),
        ("|e| (q saturates)", trace["error"]),
        ("channel metric c (usat20)", trace["metric"]),
    ]
    for name, values in rows:
        magnitudes_row(name, values, LIMITS[name])
    print(f"  (tree figures from the float K-best on the first {tree_vectors} vectors; |e| and c "
          f"cover every candidate and every kept survivor)")
    r_top = max(diag.max(), part(off).max())
    ceiling = snr + 20 * np.log10(LIMITS["R diagonal (sat20)"] / r_top)
    print(f"  the largest R seen would reach sat20 at about {ceiling:.1f} dB, whatever the input "
          f"level (g = {g_value * LIMITS['R diagonal (sat20)'] / r_top:.0f} at the test inputs' level, "
          f"register maximum {noise_scale_value(bb_gen.G_MANT_MAX, bb_gen.G_EXP_MAX):.0f})")
    return r_top


def shares(snr, vectors, mods, gc_bits):
    """Rounding error power of each step over the unit complex noise power, per tree row."""
    data = bb_gen.rayleigh("fixed_point", vectors, mods, snr)
    g_value = noise_scale_value(data["g"], data["g_exp"])
    x = data["points"]
    exact = exact_columns(data, mods)
    y = complex_of(data["y"]) / 32768.0 * g_value
    print(f"Rounding shares: codes {mods}, {snr} dB, {vectors} vectors, "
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


def exact_chunk(job):
    """y~ - R x of the bit-exact QR and rotation, less the rotated noise, per row."""
    h, y, points, mods, g, g_exp = job
    g_value = noise_scale_value(g, g_exp)
    pairs = {(0, 1): 0, (0, 2): 1, (0, 3): 2, (1, 2): 3, (1, 3): 4, (2, 3): 5}
    errors = np.zeros((h.shape[0], len(mods)), dtype=complex)
    for v in range(h.shape[0]):
        columns = [[(int(h[v, j, i, 0]), int(h[v, j, i, 1])) for i in range(4)] for j in range(4)]
        ref = qr_ref.qr_exact(columns, len(mods), list(mods) + [0] * (4 - len(mods)), g, g_exp)
        perm = ref["perm"][:len(mods)]
        r = np.zeros((len(mods), len(mods)), dtype=complex)
        for k in range(len(mods)):
            r[k, k] = ref["r_diag"][k]
            for j in range(k):
                r[j, k] = complex(*ref["r_off"][pairs[(j, k)]])
        qh = np.array([[complex(*ref["qh"][k][i]) for i in range(4)] for k in range(len(mods))])

        # rotation as the detector does it
        y_int = y[v, :, 0].astype(np.int64) + 1j * y[v, :, 1].astype(np.int64)
        yt = np.zeros(len(mods), dtype=complex)
        for k in range(len(mods)):
            z = sum(complex(qh[k, i]) * complex(y_int[i]) for i in range(4))
            parts = []
            for part in (int(z.real), int(z.imag)):
                t = qr_ref.sat(qr_ref.rnd(part, 15), 16)
                parts.append(qr_ref.sat(qr_ref.rnd(t * g, 12 - g_exp), 22))
            yt[k] = complex(*parts)

        # the noise as a float QR of the unrounded columns rotates it
        scale = g_value * np.array([NORM[m] for m in mods]) / 65536.0
        exact = complex_of(h[v])[:len(mods)] / 32768.0 * scale[:, None]
        _, qf = qr_in_order(exact, perm)
        noise = qf @ (complex_of(y[v]) / 32768.0 * g_value - exact.T @ points[v])
        x_sorted = points[v][perm]
        errors[v] = (yt - r @ x_sorted) / 2.0 ** FRACTION - noise
    return errors


def exact_share(snr, vectors, mods, workers):
    """Everything the bit-exact QR and rotation add beside the noise, at the chosen formats."""
    data = bb_gen.rayleigh("fixed_point", vectors, mods, snr)
    chunks = np.array_split(np.arange(vectors), 4 * workers)
    jobs = [(data["h"][c], data["y"][c], data["points"][c], mods, data["g"], data["g_exp"])
            for c in chunks if c.size]
    with multiprocessing.Pool(workers) as pool:
        errors = np.concatenate(pool.map(exact_chunk, jobs))
    power = np.mean(np.abs(errors) ** 2, axis=0)
    print(f"Bit-exact QR and rotation: codes {mods}, {snr} dB, {vectors} vectors: "
          f"{100 * power.mean():.3f}% of the noise variance on average, "
          f"{100 * power.max():.3f}% in the worst row (sorted rows "
          + ", ".join(f"{100 * p:.3f}" for p in power) + ")")
    return power.max()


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
    parser.add_argument("--snr", type=float, default=max(snr for mod, snr in POINTS if mod == 5),
                        help="default: the highest 4096-QAM point of the accuracy test")
    parser.add_argument("--vectors", type=int, default=20000)
    parser.add_argument("--tree-vectors", type=int, default=1000)
    parser.add_argument("--exact-vectors", type=int, default=2000)
    parser.add_argument("--workers", type=int, default=3)
    args = parser.parse_args()

    r_top = sizes(args.snr, args.vectors, args.tree_vectors, args.workers)
    bounds = {}
    for name, gc_bits in (("16-bit gc", {}), ("gc with 5 more bits at 4096-QAM", {5: 5})):
        rest = 0.0
        for mods in (MIXED, QAM4096):
            print()
            row = shares(args.snr, args.vectors, mods, gc_bits)[FRACTION]
            rest = max(rest, row["total"] - row["gc"])
        worst_gc = gc_worst((args.snr - 5, args.snr), gc_bits)
        print(f"  gc share at its worst mantissa from {args.snr - 5} to {args.snr} dB, "
              f"4096-QAM packet: {100 * worst_gc:.3f}%")
        bounds[name] = rest + worst_gc
    print()
    exact = max(exact_share(args.snr, args.exact_vectors, mods, args.workers)
                for mods in (MIXED, QAM4096))

    print()
    headroom = 20 * np.log10(LIMITS["R diagonal (sat20)"] / r_top)
    print(f"R largest {r_top:.1f} of {LIMITS['R diagonal (sat20)']:.0f} ({headroom:.1f} dB headroom)")
    for name, bound in bounds.items():
        print(f"{name}: rounding share at {FRACTION} fraction bits up to {100 * bound:.3f}% "
              f"of the noise variance (the rest at its largest plus gc at its worst mantissa)")
    print(f"bit-exact QR and rotation with the chosen gc: {100 * exact:.3f}% in the worst row")
    ok = headroom > 0 and max(exact, bounds["gc with 5 more bits at 4096-QAM"]) < SHARE_MAX
    print(("PASS" if ok else "FAIL") + f" fixed-point: no R saturation at {args.snr} dB, "
          f"rounding below {100 * SHARE_MAX:.0f}% of the noise variance")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
