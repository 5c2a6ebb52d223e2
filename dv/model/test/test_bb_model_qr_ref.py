#!/usr/bin/env python3
"""The C++ model's QR, field by field, against the Python QR reference of the QR bench."""
import ctypes
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "qr"))

import qr_ref  # noqa: E402

PAIRS = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]


def model_qr(lib, h, n_streams, mods, g, g_exp, n_rx):
    parts = np.array([[part for entry in column for part in entry] for column in h], dtype=np.int32).ravel()
    out = np.zeros(92, dtype=np.int32)
    lib.bb_c_qr_nrx(parts, n_streams, n_rx, np.array(mods, dtype=np.int32), g, g_exp, out)
    return out


def reference_fields(ref):
    fields = list(ref["r_diag"])
    for pair in ref["r_off"]:
        fields += list(pair)
    for k in range(qr_ref.STREAMS):
        for i in range(qr_ref.ANTENNAS):
            fields += list(ref["qh"][k][i])
    fields += list(ref["perm"]) + list(ref["mods"]) + list(ref["zero_diag"])
    return fields


def main():
    if len(sys.argv) != 2 or not os.path.exists(sys.argv[1]):
        print("FAIL usage: test_bb_model_qr_ref.py <model library>, the library must exist")
        return 1
    lib = ctypes.CDLL(sys.argv[1])
    ints = np.ctypeslib.ndpointer(dtype=np.int32, flags="C_CONTIGUOUS")
    lib.bb_c_qr_nrx.argtypes = [ints, ctypes.c_int, ctypes.c_int, ints, ctypes.c_int, ctypes.c_int, ints]
    lib.bb_c_qr_nrx.restype = None
    lib.bb_c_cordic_overflows.restype = ctypes.c_uint64

    compared = differing = 0
    modulations, exponents, antennas = set(), set(), set()
    for name, _, generate in qr_ref.CASES:
        cases = generate(name)
        bad = 0
        for h, n_streams, mods, g, g_exp, n_rx in cases:
            want = reference_fields(qr_ref.qr_exact(h, n_streams, mods, g, g_exp, n_rx))
            got = list(model_qr(lib, h, n_streams, mods, g, g_exp, n_rx))
            compared += 1
            modulations.update(mods[:n_streams])
            exponents.add(g_exp)
            antennas.add(n_rx)
            if got != want:
                bad += 1
                if bad <= 3:
                    first = next(n for n in range(len(want)) if got[n] != want[n])
                    print(f"FAIL {name}: N_rx {n_rx} N_s {n_streams} mods {mods} g {g} e {g_exp}, field {first}: "
                          f"model {got[first]}, reference {want[first]}")
        differing += bad
        print(f"{'PASS' if bad == 0 else 'FAIL'} {name}: {len(cases)} subcarriers, {bad} differ")

    overflows = int(lib.bb_c_cordic_overflows())
    print(f"{compared} subcarriers, {differing} differ, modulations {sorted(modulations)}, "
          f"exponents {sorted(exponents)}, antennas {sorted(antennas)}, CORDIC words out of range {overflows}")
    ok = compared > 0 and differing == 0 and overflows == 0
    ok = ok and modulations == set(range(6)) and exponents == set(range(8)) and antennas == {4, 8}
    print("PASS" if ok else "FAIL", "model QR equals the reference")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
