#!/usr/bin/env python3
"""The C++ model's QR against a floating-point QR in both modes, and field by field against the QR bench's reference."""
import ctypes
import inspect
import os
import sys

import numpy as np

HERE = os.path.dirname(__file__)
sys.path.insert(0, os.path.join(HERE, "..", "..", "qr"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "py"))

import bb_qr_float  # noqa: E402
import qr_ref  # noqa: E402

ANTENNAS = 8
STREAMS = 4
ROW_WORDS = 4 + 12 + STREAMS * ANTENNAS * 2 + 12
PAIRS = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]
R_FRACTION = 10
QH_FRACTION = 14
NORM = [46341, 20724, 10112, 5026, 2510, 1254]
D2 = [524289, 104855, 24964, 6167, 1538, 384]

failures = []


def check(ok, message):
    print(("PASS " if ok else "FAIL ") + message)
    if not ok:
        failures.append(message)


def model_qr(lib, h, n_streams, mods, g, g_exp, n_rx, mmse=False):
    parts = np.zeros((STREAMS, ANTENNAS, 2), dtype=np.int32)
    given = np.asarray(h, dtype=np.int32)
    parts[:given.shape[0], :given.shape[1]] = given
    out = np.zeros(ROW_WORDS, dtype=np.int32)
    mods = list(mods) + [0] * (STREAMS - len(mods))
    lib.bb_c_qr_mode(parts.ravel(), n_streams, n_rx, np.array(mods, dtype=np.int32), g, g_exp, int(mmse), out)
    return out


def row_fields(out, n_streams):
    """R (n x n, complex) in units, Q^H (n x 8) in units, perm, zero_diag."""
    r = np.zeros((n_streams, n_streams), dtype=complex)
    for k in range(n_streams):
        r[k, k] = out[k]
        for j in range(k):
            index = PAIRS.index((j, k))
            r[j, k] = complex(out[4 + 2 * index], out[5 + 2 * index])
    qh_end = 16 + STREAMS * ANTENNAS * 2
    qh = out[16:qh_end].reshape(STREAMS, ANTENNAS, 2)
    qh = (qh[..., 0] + 1j * qh[..., 1])[:n_streams]
    return (r / (1 << R_FRACTION), qh / (1 << QH_FRACTION), list(out[qh_end:qh_end + n_streams]),
            list(out[qh_end + 8:qh_end + 8 + n_streams]))


def float_qr(h, n_streams, mods, g, g_exp, n_rx, mmse):
    """perm, R, Q^H (Q1^H in MMSE mode) and the largest column norm of [A; D], sorted by the exact integer keys."""
    a = bb_qr_float.scaled_columns(np.asarray(h)[:, :n_rx], n_streams, mods, g, g_exp)
    parts = np.rint(np.concatenate([a.real, a.imag], axis=1) * (1 << R_FRACTION)).astype(np.int64)
    keys = [int(np.sum(parts[j] ** 2)) + (D2[mods[j]] if mmse else 0) for j in range(n_streams)]
    perm = sorted(range(n_streams), key=lambda j: (keys[j], j))
    if not mmse:
        r, qh = bb_qr_float.qr_in_order(a, perm)
        return perm, r, qh, float(np.max(np.linalg.norm(a, axis=1)))
    d = np.array([NORM[mods[j]] / 65536.0 for j in perm])
    stacked = np.vstack([a[perm].T, np.diag(d)])
    r, qh = getattr(bb_qr_float, "mmse_qr_in_order", mmse_qr_in_order)(a, perm, d)
    return perm, r, qh, float(np.max(np.linalg.norm(stacked, axis=0)))


def mmse_qr_in_order(a, perm, d):
    """R and Q1^H of [A; D], for a float model that has no MMSE QR of its own."""
    n_streams, n_rx = a.shape
    stacked = np.vstack([a[perm].T, np.diag(np.asarray(d, dtype=complex))])
    q, r = np.linalg.qr(stacked, mode="complete")
    phase = np.ones(stacked.shape[0], dtype=complex)
    for k in range(n_streams):
        phase[k] = r[k, k] / abs(r[k, k])
    q = q * phase[None, :]
    r = np.conj(phase)[:, None] * r
    return r[:n_streams, :n_streams], np.conj(q.T)[:n_streams, :n_rx]


def random_channel(rng, n_streams, n_rx, entry_units):
    """h parts, modulations, g and e; a QPSK column's entries come to about entry_units after scaling."""
    mods = [int(m) for m in rng.integers(0, 6, n_streams)]
    target = entry_units * float(rng.uniform(0.7, 1.4))
    product = target * 2.0 ** 39 / (8000 * NORM[0])
    g_exp = 0
    while product / 2 ** g_exp >= 65535:
        g_exp += 1
    g = max(1, int(product / 2 ** g_exp))
    h = np.zeros((STREAMS, n_rx, 2), dtype=np.int32)
    h[:n_streams] = np.clip(np.rint(rng.standard_normal((n_streams, n_rx, 2)) * 8000 / np.sqrt(2)), -32768, 32767)
    return h, mods, g, g_exp


def float_agreement(lib, rng, mmse, entry_units, count):
    """R and Q^H row by row within the float tolerances of the QR bench.

    Errors grow as the pivots shrink, so row k is held to the bench's bound
    in the smallest float pivot of rows 0 to k, and rows behind a pivot below
    its minimum are skipped (in MMSE mode every pivot is at least d).
    """
    mode = "MMSE" if mmse else "zero-forcing"
    perm_differs = compared = rows = skipped = regularized = 0
    worst_r = worst_qh = 0.0
    for trial in range(count):
        n_rx = 4 if trial % 2 else 8
        n_streams = 1 + (trial // 2) % 4
        h, mods, g, g_exp = random_channel(rng, n_streams, n_rx, entry_units)
        out = model_qr(lib, h, n_streams, mods, g, g_exp, n_rx, mmse)
        r_model, qh_model, perm, _ = row_fields(out, n_streams)
        want_perm, r, qh, largest = float_qr(h, n_streams, mods, g, g_exp, n_rx, mmse)
        if perm != want_perm:
            perm_differs += 1
            continue
        compared += 1
        if np.any(qh_model[:, n_rx:] != 0):
            worst_qh = float("inf")
        lsb = 1 << R_FRACTION
        amax = max(1.0, largest * lsb)
        rho = float("inf")
        for k in range(n_streams):
            if r[k, k].real > 0:
                rho = min(rho, r[k, k].real * lsb)
            if rho < qr_ref.PIVOT_MIN:
                skipped += 1
                continue
            rows += 1
            tol_r = qr_ref.R_ABS + qr_ref.R_COND * amax / rho + qr_ref.R_REL * amax
            tol_q = qr_ref.QH_ABS + qr_ref.QH_COND * 2.0 ** QH_FRACTION / rho
            worst_r = max(worst_r, np.max(np.abs(r_model[k, k:] - r[k, k:])) * lsb / tol_r)
            worst_qh = max(worst_qh, np.max(np.abs(qh_model[k, :n_rx] - qh[k])) * 2.0 ** QH_FRACTION / tol_q)
        if mmse:
            r_zf = float_qr(h, n_streams, mods, g, g_exp, n_rx, False)[1]
            regularized += np.max(np.abs(np.abs(np.diag(r_zf)) - np.abs(np.diag(r)))) * lsb > 16 * qr_ref.R_ABS
    print(f"float QR, {mode}, QPSK entries near {entry_units} units: {compared} compared, {perm_differs} in another "
          f"order, {rows} rows, {skipped} behind a small pivot; worst R and Q^H errors {worst_r:.2f} and "
          f"{worst_qh:.2f} of the bench's tolerance" + (f", {regularized} with R far from zero-forcing" if mmse else ""))
    check(perm_differs == 0, f"{mode}, {entry_units} units: column order equals the exact-key order")
    check(rows > 0 and worst_r <= 1.0, f"{mode}, {entry_units} units: R within the QR bench's float tolerance")
    check(rows > 0 and worst_qh <= 1.0, f"{mode}, {entry_units} units: Q^H within the QR bench's float tolerance, "
          "zero for absent antennas")
    if mmse and entry_units <= 1:
        check(regularized > compared // 2, f"MMSE, {entry_units} units: the regularization moves most R off zero-forcing")


def rank_deficient(lib, rng, count):
    """Repeated and zero columns: positive diagonals in MMSE mode except for a zero stream."""
    bad = 0
    for trial in range(count):
        n_rx = 4 if trial % 2 else 8
        n_streams = 2 + trial % 3
        h, mods, g, g_exp = random_channel(rng, n_streams, n_rx, 8)
        h[1] = h[0]
        zero = trial % 4 == 0
        if zero:
            h[n_streams - 1] = 0
        out = model_qr(lib, h, n_streams, mods, g, g_exp, n_rx, True)
        r, _, perm, zero_diag = row_fields(out, n_streams)
        for k in range(n_streams):
            want_zero = zero and perm[k] == n_streams - 1
            if (r[k, k] == 0) != want_zero or zero_diag[k] != int(want_zero):
                bad += 1
    check(bad == 0, f"MMSE rank-deficient channels: r_diag positive but for zero streams ({count} matrices, "
          f"{bad} rows wrong)")


def reference_fields(ref):
    fields = list(ref["r_diag"])
    for pair in ref["r_off"]:
        fields += list(pair)
    for k in range(qr_ref.STREAMS):
        for i in range(qr_ref.ANTENNAS):
            fields += list(ref["qh"][k][i])
    fields += list(ref["perm"]) + list(ref["mods"]) + list(ref["zero_diag"])
    return fields


def bench_reference(lib):
    """Every case of the QR bench, field by field, in the QR mode the bench gives it."""
    takes_mode = "mmse" in inspect.signature(qr_ref.qr_exact).parameters
    compared = differing = 0
    modulations, exponents, antennas, modes = set(), set(), set(), set()
    for entry in qr_ref.CASES:
        name, generate = entry[0], entry[-1]
        mode = entry[2] if len(entry) > 3 else 0
        cases = generate(name)
        bad = 0
        for case in cases:
            h, n_streams, mods, g, g_exp, n_rx = case[:6]
            mmse = int(case[6] if len(case) > 6 else mode)
            if takes_mode:
                want = reference_fields(qr_ref.qr_exact(h, n_streams, mods, g, g_exp, n_rx, mmse=mmse))
            else:
                want = reference_fields(qr_ref.qr_exact(h, n_streams, mods, g, g_exp, n_rx))
            got = list(model_qr(lib, h, n_streams, mods, g, g_exp, n_rx, mmse))
            compared += 1
            modulations.update(mods[:n_streams])
            exponents.add(g_exp)
            antennas.add(n_rx)
            modes.add(mmse)
            if got != want:
                bad += 1
                if bad <= 3:
                    first = next(n for n in range(len(want)) if got[n] != want[n])
                    print(f"FAIL {name}: mode {mmse} N_rx {n_rx} N_s {n_streams} mods {mods} g {g} e {g_exp}, "
                          f"field {first}: model {got[first]}, reference {want[first]}")
        differing += bad
        print(f"{'PASS' if bad == 0 else 'FAIL'} {name}: {len(cases)} subcarriers, {bad} differ")

    print(f"{compared} subcarriers, {differing} differ, modulations {sorted(modulations)}, "
          f"exponents {sorted(exponents)}, antennas {sorted(antennas)}, QR modes {sorted(modes)}")
    ok = compared > 0 and differing == 0
    ok = ok and modulations == set(range(6)) and exponents == set(range(8)) and antennas == {4, 8}
    check(ok, "model QR equals the QR bench's reference")
    check(takes_mode and modes == {0, 1}, "the QR bench's reference covers both QR modes")


def main():
    if len(sys.argv) != 2 or not os.path.exists(sys.argv[1]):
        print("FAIL usage: test_bb_model_qr_ref.py <model library>, the library must exist")
        return 1
    lib = ctypes.CDLL(sys.argv[1])
    ints = np.ctypeslib.ndpointer(dtype=np.int32, flags="C_CONTIGUOUS")
    lib.bb_c_qr_mode.argtypes = [ints, ctypes.c_int, ctypes.c_int, ints, ctypes.c_int, ctypes.c_int, ctypes.c_int,
                                 ints]
    lib.bb_c_qr_mode.restype = None
    lib.bb_c_cordic_overflows.restype = ctypes.c_uint64

    rng = np.random.default_rng(3101)
    for mmse in (False, True):
        for entry_units in (16, 1):
            float_agreement(lib, rng, mmse, entry_units, 400)
    rank_deficient(lib, rng, 200)
    bench_reference(lib)

    overflows = int(lib.bb_c_cordic_overflows())
    check(overflows == 0, f"no CORDIC word left its range ({overflows})")
    print(f"{len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
