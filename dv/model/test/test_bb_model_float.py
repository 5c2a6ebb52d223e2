#!/usr/bin/env python3
"""The C++ model against the floating-point QR, K-best and ML."""
import ctypes
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "py"))

import bb_gen  # noqa: E402
import bb_kbest_float  # noqa: E402
import bb_qr_float  # noqa: E402

R_FRACTION = 10
QH_FRACTION = 14
R_LIMIT = (1 << 20) / float(1 << R_FRACTION)
SETTINGS_RESET = 0x00027F20

failures = []


def check(ok, message):
    print(("PASS " if ok else "FAIL ") + message)
    if not ok:
        failures.append(message)


class Model:
    """The model's C entry points, from the library the make target built."""

    def __init__(self, path):
        self.lib = ctypes.CDLL(path)
        ints = np.ctypeslib.ndpointer(dtype=np.int32, flags="C_CONTIGUOUS")
        bytes_ = np.ctypeslib.ndpointer(dtype=np.int8, flags="C_CONTIGUOUS")
        self.lib.bb_c_slots.restype = ctypes.c_int
        self.lib.bb_c_qr_exp.argtypes = [ints, ctypes.c_int, ints, ctypes.c_int, ctypes.c_int, ints]
        self.lib.bb_c_qr_exp.restype = None
        self.lib.bb_c_detect_exp.argtypes = [ctypes.c_int, ints, ints, ctypes.c_int, ints, ctypes.c_int,
                                             ctypes.c_int, ctypes.c_uint32, ctypes.c_void_p, bytes_]
        self.lib.bb_c_detect_exp.restype = None
        self.lib.bb_c_cordic_overflows.restype = ctypes.c_uint64
        self.slots = self.lib.bb_c_slots()

    @staticmethod
    def mods_array(mods):
        return np.array(list(mods) + [0] * (4 - len(mods)), dtype=np.int32)

    def qr(self, h_parts, n_streams, mods, g, g_exp):
        out = np.zeros(60, dtype=np.int32)
        self.lib.bb_c_qr_exp(np.ascontiguousarray(h_parts, dtype=np.int32).ravel(), n_streams,
                             self.mods_array(mods), g, g_exp, out)
        r_off = out[4:16].reshape(6, 2)
        qh = out[16:48].reshape(4, 4, 2)
        return {"r_diag": out[0:4], "r_off": r_off[:, 0] + 1j * r_off[:, 1],
                "qh": qh[..., 0] + 1j * qh[..., 1], "perm": list(out[48:52])}

    def detect(self, h_parts, y_parts, n_streams, mods, g, g_exp, settings=SETTINGS_RESET):
        count = h_parts.shape[0]
        llr = np.zeros((count, self.slots), dtype=np.int8)
        self.lib.bb_c_detect_exp(count, np.ascontiguousarray(h_parts, dtype=np.int32).ravel(),
                                 np.ascontiguousarray(y_parts, dtype=np.int32).ravel(), n_streams,
                                 self.mods_array(mods), g, g_exp, settings, None, llr)
        return llr

    def cordic_overflows(self):
        return int(self.lib.bb_c_cordic_overflows())


def qr_agreement(model, count=400):
    """The fixed-point QR next to the float one on channels at 0 to 50 dB.

    Small columns (a few hundred LSB) carry the CORDIC's flooring bias, so R
    is compared relative to the largest entry, and Q^H through its own
    consistency (unitary, Q^H A upper triangular) rather than entry by entry.
    """
    rng = bb_gen.rng_for("qr_check")
    index = {(0, 1): 0, (0, 2): 1, (0, 3): 2, (1, 2): 3, (1, 3): 4, (2, 3): 5}
    r_errors, q_errors, unitary, residual = [], [], 0.0, 0.0
    perm_differs = saturated = 0
    exponents = set()
    for trial in range(count):
        n_streams = int(rng.integers(1, 5))
        mods = [int(m) for m in rng.integers(0, 6, n_streams)]
        data = bb_gen.rayleigh("qr_check", 1, mods, float(rng.uniform(0, 50)), rng=rng)
        h_parts, g, g_exp = data["h"][0], data["g"], data["g_exp"]
        exponents.add(g_exp)
        row = model.qr(h_parts, n_streams, mods, g, g_exp)
        perm, r, qh = bb_qr_float.sorted_qr(h_parts, n_streams, mods, g, g_exp)
        if list(row["perm"][:n_streams]) != list(perm):
            perm_differs += 1
            continue
        if np.max(np.abs(r)) >= R_LIMIT:
            saturated += 1
            continue
        r_model = np.zeros((n_streams, n_streams), dtype=complex)
        for k in range(n_streams):
            r_model[k, k] = row["r_diag"][k] / float(1 << R_FRACTION)
            for j in range(k):
                r_model[j, k] = row["r_off"][index[(j, k)]] / float(1 << R_FRACTION)
        scale = np.max(np.abs(r))
        if np.min(np.abs(np.diag(r))) >= 2.0:
            r_errors.append(np.max(np.abs(np.diag(r_model - r)) / np.abs(np.diag(r))))
        q_model = row["qh"][:n_streams] / float(1 << QH_FRACTION)
        q_errors.append(np.max(np.abs(q_model - qh)))
        unitary = max(unitary, np.max(np.abs(q_model @ q_model.conj().T - np.eye(n_streams))))
        a = bb_qr_float.scaled_columns(h_parts, n_streams, mods, g, g_exp)[perm].T
        residual = max(residual, np.max(np.abs(q_model @ a - r_model)) - 0.02 * scale)
    r_errors, q_errors = np.array(r_errors), np.array(q_errors)
    print(f"QR: {len(q_errors)} compared, {perm_differs} with a different order, "
          f"{saturated} skipped with R beyond the 21-bit range, g exponents {sorted(exponents)}")
    print(f"  R diagonal error with every |R_kk| >= 2.0 ({len(r_errors)} cases): median {np.median(r_errors):.5f}, "
          f"99th percentile {np.percentile(r_errors, 99):.5f}, worst {r_errors.max():.5f}")
    print(f"  Q^H entry error: median {np.median(q_errors):.5f}, worst {q_errors.max():.5f}")
    print(f"  Q^H Q - I worst {unitary:.5f}, |Q^H A - R| beyond 2% of the largest entry worst {residual:.4f}")
    check(perm_differs <= count // 100, "QR column order agrees with the float order")
    check(r_errors.size > 0 and r_errors.max() < 0.05, "QR R diagonal within 5% on well-scaled channels")
    check(unitary < 0.002, "QR Q^H unitary within 0.002")
    check(residual <= 0.1875, "QR Q^H A equals R within 2% of the largest entry plus 0.1875")
    check(len(exponents) > 1, "QR cases cover more than one g exponent")
    check(model.cordic_overflows() == 0, "no CORDIC word left its range")


def hard_decisions(model, rng, name, mods, snr_db, count, ml_count=0):
    """Hard decisions of the model against the float K-best and, for small sets, exhaustive ML."""
    n_streams = len(mods)
    data = bb_gen.rayleigh("high_snr", count, mods, snr_db, rng=rng)
    g, g_exp = data["g"], data["g_exp"]
    llr = model.detect(data["h"], data["y"], n_streams, data["mods"], g, g_exp).astype(int)
    slots = [model.slots // 4 * u + b for u in range(n_streams)
             for b in range(2 * bb_gen.bits_per_axis(mods[u]))]
    model_bits = (llr[:, slots] < 0).astype(int)
    sent = np.concatenate(data["bits"], axis=1)
    kbest_diff = ml_diff = 0
    for v in range(count):
        float_llr = bb_kbest_float.detect(data["h"][v], data["y"][v], n_streams, data["mods"], g, g_exp=g_exp)
        kbest_diff += int(np.sum((float_llr[slots] < 0).astype(int) != model_bits[v]))
        if v < ml_count:
            ml = bb_kbest_float.ml_llrs(data["h"][v], data["y"][v], n_streams, data["mods"], g, g_exp)
            ml_diff += int(np.sum((ml[slots] < 0).astype(int) != model_bits[v]))
    errors = int(np.sum(sent != model_bits))
    print(f"hard decisions at {snr_db} dB, {name}, g = {g} * 2^{g_exp}: model vs float K-best "
          f"{kbest_diff} of {count * len(slots)} bits differ, vs ML {ml_diff} of {ml_count * len(slots)}, "
          f"model bit errors {errors}")
    check(kbest_diff == 0, f"{name}: hard decisions equal the float K-best")
    if ml_count:
        check(ml_diff == 0, f"{name}: hard decisions equal exhaustive ML")


def main():
    if len(sys.argv) != 2 or not os.path.exists(sys.argv[1]):
        print("FAIL usage: test_bb_model_float.py <model library>, the library must exist")
        return 1
    model = Model(sys.argv[1])
    check(model.slots == 4 * bb_kbest_float.SLOTS_PER_STREAM == bb_kbest_float.SLOTS,
          "model and float K-best agree on the slot layout")
    qr_agreement(model)
    rng = bb_gen.rng_for("high_snr")
    hard_decisions(model, rng, "16-QAM 4x4", [1, 1, 1, 1], 30.0, 300, ml_count=60)
    hard_decisions(model, rng, "4096-QAM 1x4", [5], 50.0, 60, ml_count=20)
    hard_decisions(model, rng, "4096-QAM 4x4", [5, 5, 5, 5], 50.0, 40)
    hard_decisions(model, rng, "QPSK and 4096-QAM users", [0, 5, 0, 5], 48.0, 40)
    print(f"{len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
