"""ctypes access to the C++ reference model, built into build/model/ when stale."""
import ctypes
import os
import subprocess

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
SOURCES = [os.path.join(ROOT, "dv", "model", name)
           for name in ("bb_model.cpp", "bb_model_capi.cpp", "bb_model.h")]
LIBRARY = os.path.join(ROOT, "build", "model", "libbb_model.so")

SETTINGS_RESET = 0x00027F20

_lib = None


def load():
    global _lib
    if _lib is not None:
        return _lib
    stale = not os.path.exists(LIBRARY) or any(
        os.path.getmtime(source) > os.path.getmtime(LIBRARY) for source in SOURCES)
    if stale:
        os.makedirs(os.path.dirname(LIBRARY), exist_ok=True)
        subprocess.run(["g++", "-O2", "-std=c++17", "-shared", "-fPIC", "-o", LIBRARY]
                       + [s for s in SOURCES if s.endswith(".cpp")], check=True)
    lib = ctypes.CDLL(LIBRARY)
    ints = np.ctypeslib.ndpointer(dtype=np.int32, flags="C_CONTIGUOUS")
    bytes_ = np.ctypeslib.ndpointer(dtype=np.int8, flags="C_CONTIGUOUS")
    lib.bb_c_qr_exp.argtypes = [ints, ctypes.c_int, ints, ctypes.c_int, ctypes.c_int, ints]
    lib.bb_c_qr_exp.restype = None
    lib.bb_c_detect_exp.argtypes = [ctypes.c_int, ints, ints, ctypes.c_int, ints, ctypes.c_int,
                                    ctypes.c_int, ctypes.c_uint32, ctypes.c_void_p, bytes_]
    lib.bb_c_detect_exp.restype = None
    lib.bb_c_slots.restype = ctypes.c_int
    lib.bb_c_cordic_overflows.restype = ctypes.c_uint64
    _lib = lib
    return lib


def mods_array(mods):
    padded = list(mods) + [0] * (4 - len(mods))
    return np.array(padded, dtype=np.int32)


def slots():
    return int(load().bb_c_slots())


def qr(h_parts, n_streams, mods, g, g_exp=0):
    """One subcarrier; returns the row fields as in the channel memory."""
    lib = load()
    out = np.zeros(60, dtype=np.int32)
    lib.bb_c_qr_exp(np.ascontiguousarray(h_parts, dtype=np.int32).ravel(), n_streams,
                    mods_array(mods), g, g_exp, out)
    r_diag = out[0:4]
    r_off = out[4:16].reshape(6, 2)
    qh = out[16:48].reshape(4, 4, 2)
    return {
        "r_diag": r_diag,
        "r_off": r_off[:, 0] + 1j * r_off[:, 1],
        "qh": qh[..., 0] + 1j * qh[..., 1],
        "perm": list(out[48:52]),
        "mods": list(out[52:56]),
        "zero_diag": list(out[56:60]),
    }


def detect(h_parts, y_parts, n_streams, mods, g, settings=SETTINGS_RESET, prior=None, g_exp=0):
    """Vectors with their own channels; returns int8 LLRs [count, slots]."""
    lib = load()
    count = h_parts.shape[0]
    llr = np.zeros((count, slots()), dtype=np.int8)
    prior_ptr = None
    if prior is not None:
        prior = np.ascontiguousarray(prior, dtype=np.int8)
        prior_ptr = prior.ctypes.data_as(ctypes.c_void_p)
    lib.bb_c_detect_exp(count, np.ascontiguousarray(h_parts, dtype=np.int32).ravel(),
                        np.ascontiguousarray(y_parts, dtype=np.int32).ravel(), n_streams,
                        mods_array(mods), g, g_exp, settings, prior_ptr, llr)
    return llr


def cordic_overflows():
    return int(load().bb_c_cordic_overflows())
