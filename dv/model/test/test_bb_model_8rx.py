#!/usr/bin/env python3
"""The model's zero-forcing QR against release 3.0, and its eight-antenna QR against a floating-point QR."""
import ctypes
import os
import sys

import numpy as np

ANTENNAS = 8
STREAMS = 4
ROW_WORDS = 4 + 12 + STREAMS * ANTENNAS * 2 + 12
NORM = [46341, 20724, 10112, 5026, 2510, 1254]
OFF_INDEX = {(0, 1): 0, (0, 2): 1, (0, 3): 2, (1, 2): 3, (1, 3): 4, (2, 3): 5}
R_FRACTION = 10
QH_FRACTION = 14
R20 = 1 << 19

failures = []


def check(ok, message):
    print(("PASS " if ok else "FAIL ") + message)
    if not ok:
        failures.append(message)


def load(path, names):
    lib = ctypes.CDLL(path)
    ints = np.ctypeslib.ndpointer(dtype=np.int32, flags="C_CONTIGUOUS")
    if "qr_nrx" in names:
        lib.bb_c_qr_nrx.argtypes = [ints, ctypes.c_int, ctypes.c_int, ints, ctypes.c_int, ctypes.c_int, ints]
        lib.bb_c_qr_nrx.restype = None
        lib.bb_c_antennas.restype = ctypes.c_int
        bytes_ = np.ctypeslib.ndpointer(dtype=np.int8, flags="C_CONTIGUOUS")
        lib.bb_c_detect_nrx.argtypes = [ctypes.c_int, ints, ints, ctypes.c_int, ctypes.c_int, ints, ctypes.c_int,
                                        ctypes.c_int, ctypes.c_uint32, ctypes.c_void_p, bytes_]
        lib.bb_c_detect_nrx.restype = None
    lib.bb_c_qr_exp.argtypes = [ints, ctypes.c_int, ints, ctypes.c_int, ctypes.c_int, ints]
    lib.bb_c_qr_exp.restype = None
    lib.bb_c_cordic_overflows.restype = ctypes.c_uint64
    return lib


def split(out, antennas):
    """r_diag, r_off parts, qh parts, perm, mods, zero_diag of a row."""
    qh_end = 16 + STREAMS * antennas * 2
    return (out[0:4], out[4:16].reshape(6, 2), out[16:qh_end].reshape(STREAMS, antennas, 2),
            out[qh_end:qh_end + 4], out[qh_end + 4:qh_end + 8], out[qh_end + 8:qh_end + 12])


def new_qr(lib, h, n_streams, n_rx, mods, g, g_exp):
    out = np.zeros(ROW_WORDS, dtype=np.int32)
    lib.bb_c_qr_nrx(np.ascontiguousarray(h, dtype=np.int32).ravel(), n_streams, n_rx,
                    np.array(mods, dtype=np.int32), g, g_exp, out)
    return out


def random_case(rng, n_streams, amplitude):
    mods = [int(m) for m in rng.integers(0, 6, STREAMS)]
    g = int(rng.integers(1, 1 << 16))
    g_exp = int(rng.integers(0, 8))
    h = np.clip(np.rint(rng.standard_normal((STREAMS, ANTENNAS, 2)) * amplitude), -32768, 32767)
    return h.astype(np.int32), mods, g, g_exp


def release30(new, old, rng, count, r_tolerance, qh_tolerance):
    """Zero-forcing rows against release 3.0, which finished each column before the next.

    Column 0 is worked by the same pairs in both schedules, so rows of one
    stream are equal bit for bit. Elsewhere the order is that of release 3.0,
    and where every r_diag is at least 1.0 R and Q^H differ only in their low
    bits, each release being within the float bounds of float_agreement.
    """
    one_stream = one_stream_equal = order_differs = conditioned = 0
    worst_r = worst_qh = 0
    for trial in range(count):
        n_streams = 1 + trial % 4
        amplitude = [300, 3000, 12000, 30000][(trial // 4) % 4]
        n_rx = 4 if (trial // 16) % 2 == 0 else 8
        h, mods, g, g_exp = random_case(rng, n_streams, amplitude)
        got = new_qr(new, h, n_streams, n_rx, mods, g, g_exp)
        want = new_qr(old, h, n_streams, n_rx, mods, g, g_exp)
        r_diag, r_off, qh, perm, sorted_mods, _ = split(got, ANTENNAS)
        old_diag, old_off, old_qh, old_perm, old_mods, _ = split(want, ANTENNAS)
        if n_streams == 1:
            one_stream += 1
            one_stream_equal += np.array_equal(got, want)
        if not (np.array_equal(perm, old_perm) and np.array_equal(sorted_mods, old_mods)):
            order_differs += 1
            continue
        if np.min(old_diag[:n_streams]) < 1 << R_FRACTION:
            continue
        conditioned += 1
        r_new = np.concatenate([r_diag, r_off.ravel()]).astype(float)
        r_old = np.concatenate([old_diag, old_off.ravel()]).astype(float)
        worst_r = max(worst_r, (np.max(np.abs(r_new - r_old)) - 2) / np.max(np.abs(r_old)))
        worst_qh = max(worst_qh, np.max(np.abs(qh - old_qh)) / (1 << QH_FRACTION))
    print(f"release 3.0: {count} matrices 4x1 to 8x4, {one_stream_equal} of {one_stream} of one stream equal bit "
          f"for bit, {order_differs} in another order; {conditioned} with every r_diag >= 1.0, where R differs by "
          f"{worst_r:.2e} of the largest entry beyond 2 LSB and Q^H entries by {worst_qh:.2e}")
    check(one_stream > 0 and one_stream_equal == one_stream, "rows of one stream equal release 3.0")
    check(order_differs == 0, "column order and sorted modulations equal release 3.0")
    check(conditioned > count // 2 and worst_r <= r_tolerance,
          f"R within {r_tolerance:.1e} of the largest entry plus 2 LSB of release 3.0")
    check(conditioned > count // 2 and worst_qh <= qh_tolerance, f"Q^H entries within {qh_tolerance:.1e} of release 3.0")


def scaled(h, n_streams, n_rx, mods, g, g_exp):
    """Columns a[j][i] in units, absent antennas zero."""
    a = np.zeros((n_streams, ANTENNAS), dtype=complex)
    for j in range(n_streams):
        extra = 5 if mods[j] == 5 else 0
        gc = (g * NORM[mods[j]] + (1 << (15 - extra))) >> (16 - extra)
        shift = 13 + extra - g_exp
        for i in range(n_rx):
            re, im = (min(max((int(h[j, i, part]) * gc + (1 << (shift - 1))) >> shift, -R20), R20 - 1)
                      for part in range(2))
            a[j, i] = complex(re, im) / (1 << R_FRACTION)
    return a


def float_qr(a, n_streams):
    norms = [np.sum(np.abs(np.rint(a[j] * (1 << R_FRACTION))) ** 2) for j in range(n_streams)]
    perm = sorted(range(n_streams), key=lambda j: (norms[j], j))
    q, r = np.linalg.qr(a[perm].T, mode="complete")
    phase = np.ones(ANTENNAS, dtype=complex)
    for k in range(n_streams):
        if abs(r[k, k]) > 0:
            phase[k] = r[k, k] / abs(r[k, k])
    q = q * phase[None, :]
    r = np.conj(phase)[:, None] * r
    return perm, r[:n_streams, :n_streams], np.conj(q.T)[:n_streams]


def well_scaled_gain(mod, target):
    """g and e that put a column entry of RMS 8000 near target LSB after scaling."""
    product = target / 8000 * 2.0 ** 29 / NORM[mod]
    g_exp = 0
    while product / 2 ** g_exp >= 65535:
        g_exp += 1
    return int(product / 2 ** g_exp), g_exp


def float_agreement(new, rng, count, r_tolerance, qh_tolerance):
    """8xN_s rows against NumPy's QR of the same scaled columns."""
    worst_r = worst_qh = 0.0
    perm_differs = compared = 0
    for trial in range(count):
        n_streams = 4 if trial < count // 2 else 1 + trial % 4
        h, mods, _, _ = random_case(rng, n_streams, 8000)
        mods = [mods[0]] * STREAMS
        g, g_exp = well_scaled_gain(mods[0], float(rng.uniform(8000, 40000)))
        got = new_qr(new, h, n_streams, 8, mods, g, g_exp)
        r_diag, r_off, qh, perm, _, _ = split(got, ANTENNAS)
        a = scaled(h, n_streams, 8, mods, g, g_exp)
        want_perm, r, qh_float = float_qr(a, n_streams)
        if list(perm[:n_streams]) != want_perm:
            perm_differs += 1
            continue
        r_model = np.zeros((n_streams, n_streams), dtype=complex)
        for k in range(n_streams):
            r_model[k, k] = r_diag[k]
            for j in range(k):
                r_model[j, k] = complex(*r_off[OFF_INDEX[(j, k)]])
        r_model /= 1 << R_FRACTION
        qh_model = (qh[:n_streams, :, 0] + 1j * qh[:n_streams, :, 1]) / (1 << QH_FRACTION)
        scale = np.max(np.abs(r))
        worst_r = max(worst_r, np.max(np.abs(r_model - r)) / scale)
        worst_qh = max(worst_qh, np.max(np.abs(qh_model - qh_float)))
        compared += 1
        if np.any(qh[n_streams:] != 0) or np.any(r_diag[n_streams:] != 0):
            worst_qh = float("inf")
    print(f"float QR, N_rx = 8: {compared} compared, {perm_differs} with another order, worst R error "
          f"{worst_r:.2e} of the largest entry, worst Q^H entry error {worst_qh:.2e}")
    check(perm_differs == 0, "8-antenna column order equals the exact-norm order")
    check(compared > 0 and worst_r <= r_tolerance, f"8-antenna R within {r_tolerance:.1e} of the largest entry")
    check(compared > 0 and worst_qh <= qh_tolerance, f"8-antenna Q^H entries within {qh_tolerance:.1e}")


def absent_antennas(new, rng, count):
    """Antennas 4 to 7 of a 4-antenna request change nothing."""
    differ = 0
    for trial in range(count):
        n_streams = 1 + trial % 4
        h, mods, g, g_exp = random_case(rng, n_streams, 8000)
        quiet = h.copy()
        quiet[:, 4:] = 0
        if not np.array_equal(new_qr(new, h, n_streams, 4, mods, g, g_exp),
                              new_qr(new, quiet, n_streams, 4, mods, g, g_exp)):
            differ += 1
    check(differ == 0, f"N_rx = 4 ignores antennas 4 to 7 ({count} matrices, {differ} differ)")


def full_scale(new, rng, count):
    """Saturated columns over eight antennas keep every CORDIC word in range."""
    before = new.bb_c_cordic_overflows()
    clipped = 0
    for trial in range(count):
        n_streams = 1 + trial % 4
        mods = [int(m) for m in rng.integers(0, 6, STREAMS)]
        signs = rng.integers(0, 2, (STREAMS, ANTENNAS, 2)) if trial % 3 else np.ones((STREAMS, ANTENNAS, 2), int)
        if trial % 3 == 1:
            signs[:] = signs[0]
        h = np.where(signs == 1, 32767, -32768).astype(np.int32)
        r_diag = split(new_qr(new, h, n_streams, 8, mods, 65535, 7), ANTENNAS)[0]
        clipped += int(np.any(r_diag == (1 << 20) - 1))
    overflows = new.bb_c_cordic_overflows() - before
    print(f"full scale: {count} 8-antenna matrices at g = 65535 * 2^7, {clipped} with r_diag at the 21-bit limit, "
          f"{overflows} CORDIC words out of range")
    check(overflows == 0 and clipped > 0, "full-scale 8-antenna matrices stay in the 28-bit range")


def axis_bits(s, m):
    """Gray label of an odd-integer point s, first bit the MSB."""
    p = (s + (1 << m) - 1) // 2
    gray = p ^ (p >> 1)
    return [(gray >> (m - 1 - bit)) & 1 for bit in range(m)]


def ml_decisions(new, rng, name, mods, n_rx, snr_db, count):
    """Hard decisions of the model against exhaustive ML on the same float channel."""
    n_streams = len(mods)
    bits = [1 + mod for mod in mods]
    points = [np.arange(-(1 << m) + 1, 1 << m, 2) for m in bits]
    sigma = np.sqrt(n_streams * 0.02 / 10 ** (snr_db / 10))
    gain = 256 / sigma
    g_exp = 0
    while gain / 2 ** g_exp >= 65535:
        g_exp += 1
    g = int(gain / 2 ** g_exp)
    noise_scale = g * 2 ** g_exp / 256
    unit = [NORM[mod] / 65536 for mod in mods]
    grids = np.meshgrid(*([points[u] for u in range(n_streams)] * 2), indexing="ij")
    symbols = np.stack([g.ravel() for g in grids], axis=1)
    hypotheses = symbols[:, :n_streams] + 1j * symbols[:, n_streams:]
    h = np.zeros((count, STREAMS, ANTENNAS, 2), dtype=np.int32)
    y = np.zeros((count, ANTENNAS, 2), dtype=np.int32)
    ml = []
    for v in range(count):
        channel = (rng.standard_normal((n_rx, n_streams)) + 1j * rng.standard_normal((n_rx, n_streams))) * 0.1
        sent = hypotheses[rng.integers(0, len(hypotheses))]
        received = channel @ (sent * unit) + (rng.standard_normal(n_rx) + 1j * rng.standard_normal(n_rx)) * sigma / np.sqrt(2)
        h_int = np.rint(channel * 32768)
        y_int = np.clip(np.rint(received * 32768), -32768, 32767)
        h[v, :n_streams, :n_rx, 0], h[v, :n_streams, :n_rx, 1] = h_int.real.T, h_int.imag.T
        y[v, :n_rx, 0], y[v, :n_rx, 1] = y_int.real, y_int.imag
        columns = h_int / 32768 * np.array(unit)[None, :] * noise_scale
        distance = np.sum(np.abs(y_int / 32768 * noise_scale - hypotheses @ columns.T) ** 2, axis=1)
        ml.append(hypotheses[int(np.argmin(distance))])
    if n_rx == 4:
        h[:, :, 4:] = rng.integers(-30000, 30000, (count, STREAMS, 4, 2))
        y[:, 4:] = rng.integers(-30000, 30000, (count, 4, 2))
    llr = np.zeros((count, 48), dtype=np.int8)
    new.bb_c_detect_nrx(count, h.ravel(), y.ravel(), n_streams, n_rx, np.array(mods + [0] * (4 - n_streams), dtype=np.int32),
                        g, g_exp, 0x00027F20, None, llr)
    differ = total = 0
    for v in range(count):
        for u in range(n_streams):
            want = axis_bits(int(ml[v][u].real), bits[u]) + axis_bits(int(ml[v][u].imag), bits[u])
            got = [int(value < 0) for value in llr[v, 12 * u:12 * u + 2 * bits[u]]]
            differ += sum(a != b for a, b in zip(want, got))
            total += len(want)
    print(f"ML, {name}, N_rx = {n_rx}, {snr_db} dB, g = {g} * 2^{g_exp}: {differ} of {total} bits differ")
    check(differ == 0, f"{name}: hard decisions equal exhaustive ML")


def main():
    if len(sys.argv) != 3 or not all(os.path.exists(path) for path in sys.argv[1:]):
        print("FAIL usage: test_bb_model_8rx.py <model library> <release 3.0 model library>, both must exist")
        return 1
    new = load(sys.argv[1], ["qr_nrx"])
    old = load(sys.argv[2], ["qr_nrx"])
    check(new.bb_c_antennas() == ANTENNAS, "the model has eight antennas")
    rng = np.random.default_rng(3008)
    # 16 CORDIC iterations leave an angle of up to atan(2^-15) per operation,
    # and an entry passes at most 14 steps of the schedule (release 3.0: four
    # phase steps and twelve Givens pairs), so a relative error of 16 * 2^-15
    # plus the output LSB (2^-14 for Q^H) bounds both against the float QR,
    # and twice that bounds the two releases against each other.
    r_tolerance, qh_tolerance = 16 * 2.0 ** -15, 16 * 2.0 ** -15 + 2.0 ** -14
    release30(new, old, rng, 4000, 2 * r_tolerance, 2 * qh_tolerance)
    absent_antennas(new, rng, 400)
    float_agreement(new, rng, 600, r_tolerance, qh_tolerance)
    full_scale(new, rng, 300)
    ml_decisions(new, rng, "QPSK 8x4", [0, 0, 0, 0], 8, 20.0, 200)
    ml_decisions(new, rng, "16-QAM 8x2", [1, 1], 8, 22.0, 200)
    ml_decisions(new, rng, "16-QAM and QPSK 8x3", [1, 0, 1], 8, 25.0, 100)
    ml_decisions(new, rng, "16-QAM 4x2 with noise on antennas 4 to 7", [1, 1], 4, 25.0, 200)
    check(new.bb_c_cordic_overflows() == 0, "no CORDIC word left its range")
    print(f"{len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
