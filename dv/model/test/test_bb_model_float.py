#!/usr/bin/env python3
"""The C++ model against the floating-point QR, K-best and ML."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "py"))

import bb_gen  # noqa: E402
import bb_kbest_float  # noqa: E402
import bb_model_lib  # noqa: E402
import bb_qr_float  # noqa: E402

failures = []


def check(ok, message):
    print(("PASS " if ok else "FAIL ") + message)
    if not ok:
        failures.append(message)


def qr_agreement(count=400):
    """The fixed-point QR next to the float one on channels at 0 to 30 dB.

    Small columns (a few hundred LSB) carry the CORDIC's flooring bias, so R
    is compared relative to the largest entry, and Q^H through its own
    consistency (unitary, Q^H A upper triangular) rather than entry by entry.
    """
    rng = bb_gen.rng_for("qr_check")
    index = {(0, 1): 0, (0, 2): 1, (0, 3): 2, (1, 2): 3, (1, 3): 4, (2, 3): 5}
    r_errors, q_errors, unitary, residual = [], [], 0.0, 0.0
    perm_differs = saturated = 0
    for trial in range(count):
        n_streams = int(rng.integers(1, 5))
        mods = [int(m) for m in rng.integers(0, 5, n_streams)]
        data = bb_gen.rayleigh("qr_check", 1, mods, float(rng.uniform(0, 30)), rng=rng)
        h_parts, g = data["h"][0], data["g"]
        row = bb_model_lib.qr(h_parts, n_streams, mods, g)
        perm, r, qh = bb_qr_float.sorted_qr(h_parts, n_streams, mods, g)
        if list(row["perm"][:n_streams]) != list(perm):
            perm_differs += 1
            continue
        if np.max(np.abs(r)) >= 120.0:
            saturated += 1
            continue
        r_model = np.zeros((n_streams, n_streams), dtype=complex)
        for k in range(n_streams):
            r_model[k, k] = row["r_diag"][k] / 256.0
            for j in range(k):
                r_model[j, k] = row["r_off"][index[(j, k)]] / 256.0
        scale = np.max(np.abs(r))
        if np.min(np.abs(np.diag(r))) >= 2.0:
            r_errors.append(np.max(np.abs(np.diag(r_model - r)) / np.abs(np.diag(r))))
        q_model = row["qh"][:n_streams] / 16384.0
        q_errors.append(np.max(np.abs(q_model - qh)))
        unitary = max(unitary, np.max(np.abs(q_model @ q_model.conj().T - np.eye(n_streams))))
        a = bb_qr_float.scaled_columns(h_parts, n_streams, mods, g)[perm].T
        residual = max(residual, np.max(np.abs(q_model @ a - r_model)) - 0.02 * scale)
    r_errors, q_errors = np.array(r_errors), np.array(q_errors)
    print(f"QR: {len(q_errors)} compared, {perm_differs} with a different order, "
          f"{saturated} skipped with R beyond the 16-bit range")
    print(f"  R diagonal error with every |R_kk| >= 2.0 ({len(r_errors)} cases): median {np.median(r_errors):.5f}, "
          f"99th percentile {np.percentile(r_errors, 99):.5f}, worst {r_errors.max():.5f}")
    print(f"  Q^H entry error: median {np.median(q_errors):.5f}, worst {q_errors.max():.5f}")
    print(f"  Q^H Q - I worst {unitary:.5f}, |Q^H A - R| beyond 2% of the largest entry worst {residual * 256:.1f} LSB")
    check(perm_differs <= count // 100, "QR column order agrees with the float order")
    check(r_errors.size > 0 and r_errors.max() < 0.05, "QR R diagonal within 5% on well-scaled channels")
    check(unitary < 0.002, "QR Q^H unitary within 0.002")
    check(residual * 256 <= 48, "QR Q^H A equals R within 2% of the largest entry plus 48 LSB")
    check(bb_model_lib.cordic_overflows() == 0, "no CORDIC word left 24 bits")




def hard_decisions(count=300, ml_count=60, snr_db=30.0):
    data = bb_gen.rayleigh("high_snr", count, [1, 1, 1, 1], snr_db)
    llr = bb_model_lib.detect(data["h"], data["y"], 4, data["mods"], data["g"]).astype(int)
    slots = [10 * u + b for u in range(4) for b in range(4)]
    model_bits = (llr[:, slots] < 0).astype(int)
    sent = np.concatenate(data["bits"], axis=1)
    kbest_diff = ml_diff = 0
    for v in range(count):
        float_llr = bb_kbest_float.detect(data["h"][v], data["y"][v], 4, data["mods"], data["g"])
        kbest_diff += int(np.sum((float_llr[slots] < 0).astype(int) != model_bits[v]))
        if v < ml_count:
            ml = bb_kbest_float.ml_llrs(data["h"][v], data["y"][v], 4, data["mods"], data["g"])
            ml_diff += int(np.sum((ml[slots] < 0).astype(int) != model_bits[v]))
    errors = int(np.sum(sent != model_bits))
    print(f"hard decisions at {snr_db} dB, 16-QAM 4x4: model vs float K-best {kbest_diff} of "
          f"{count * 16} bits differ, vs ML {ml_diff} of {ml_count * 16}, model bit errors {errors}")
    check(kbest_diff == 0, "hard decisions equal the float K-best")
    check(ml_diff == 0, "hard decisions equal exhaustive ML")


qr_agreement()
hard_decisions()
print(f"{len(failures)} failures")
sys.exit(1 if failures else 0)
