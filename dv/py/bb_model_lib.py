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
    lib.bb_c_qr_nrx.argtypes = [ints, ctypes.c_int, ctypes.c_int, ints, ctypes.c_int, ctypes.c_int, ints]
    lib.bb_c_qr_nrx.restype = None
    lib.bb_c_qr_mode.argtypes = [ints, ctypes.c_int, ctypes.c_int, ints, ctypes.c_int, ctypes.c_int,
                                 ctypes.c_int, ints]
    lib.bb_c_qr_mode.restype = None
    lib.bb_c_detect_exp.argtypes = [ctypes.c_int, ints, ints, ctypes.c_int, ints, ctypes.c_int,
                                    ctypes.c_int, ctypes.c_uint32, ctypes.c_void_p, bytes_]
    lib.bb_c_detect_exp.restype = None
    lib.bb_c_detect_nrx.argtypes = [ctypes.c_int, ints, ints, ctypes.c_int, ctypes.c_int, ints,
                                    ctypes.c_int, ctypes.c_int, ctypes.c_uint32, ctypes.c_void_p, bytes_]
    lib.bb_c_detect_nrx.restype = None
    lib.bb_c_detect_mode.argtypes = [ctypes.c_int, ints, ints, ctypes.c_int, ctypes.c_int, ints, ctypes.c_int,
                                     ctypes.c_int, ctypes.c_int, ctypes.c_uint32, ctypes.c_void_p, bytes_]
    lib.bb_c_detect_mode.restype = None
    lib.bb_c_slots.restype = ctypes.c_int
    lib.bb_c_antennas.restype = ctypes.c_int
    lib.bb_c_cordic_overflows.restype = ctypes.c_uint64
    _lib = lib
    return lib


def mods_array(mods):
    padded = list(mods) + [0] * (4 - len(mods))
    return np.array(padded, dtype=np.int32)


def slots():
    return int(load().bb_c_slots())


def antennas():
    """Receive antennas of the array, the antenna stride of the model."""
    return int(load().bb_c_antennas())


def _padded(parts, axis, n_rx, column_axis=None):
    """Antenna axis widened to antennas() and the column axis to four, with zeros."""
    parts = np.asarray(parts, dtype=np.int32)
    given = parts.shape[axis]
    if n_rx not in (4, 8) or given < n_rx or given > antennas():
        raise ValueError(f"{given} antenna entries do not fit N_rx = {n_rx}")
    width = [(0, 0)] * parts.ndim
    width[axis] = (0, antennas() - given)
    if column_axis is not None:
        width[column_axis] = (0, 4 - parts.shape[column_axis])
    return np.ascontiguousarray(np.pad(parts, width), dtype=np.int32)


def qr(h_parts, n_streams, mods, g, g_exp=0, n_rx=None, mmse=False):
    """One subcarrier, h_parts[column][antenna][re, im] with 4 or 8 antennas.

    n_rx defaults to the antenna count of h_parts, and mmse picks the QR mode.
    Returns the row fields as in the channel memory, qh[k][antenna] over the
    n_rx antennas.
    """
    lib = load()
    n_rx = np.shape(h_parts)[1] if n_rx is None else n_rx
    words = 4 + 12 + 4 * antennas() * 2 + 12
    out = np.zeros(words, dtype=np.int32)
    lib.bb_c_qr_mode(_padded(h_parts, 1, n_rx, 0).ravel(), n_streams, n_rx, mods_array(mods), g, g_exp,
                     int(mmse), out)
    qh_end = 16 + 4 * antennas() * 2
    r_off = out[4:16].reshape(6, 2)
    qh = out[16:qh_end].reshape(4, antennas(), 2)[:, :n_rx]
    return {
        "r_diag": out[0:4],
        "r_off": r_off[:, 0] + 1j * r_off[:, 1],
        "qh": qh[..., 0] + 1j * qh[..., 1],
        "perm": list(out[qh_end:qh_end + 4]),
        "mods": list(out[qh_end + 4:qh_end + 8]),
        "zero_diag": list(out[qh_end + 8:qh_end + 12]),
    }


def detect(h_parts, y_parts, n_streams, mods, g, settings=SETTINGS_RESET, prior=None, g_exp=0, n_rx=None,
           mmse=False):
    """Vectors with their own channels; returns int8 LLRs [count, slots].

    h_parts[count][column][antenna][re, im] and y_parts[count][antenna][re, im]
    with 4 or 8 antennas; n_rx defaults to the antenna count of h_parts, and
    mmse picks the QR mode.
    """
    lib = load()
    count = h_parts.shape[0]
    n_rx = h_parts.shape[2] if n_rx is None else n_rx
    llr = np.zeros((count, slots()), dtype=np.int8)
    prior_ptr = None
    if prior is not None:
        prior = np.ascontiguousarray(prior, dtype=np.int8)
        prior_ptr = prior.ctypes.data_as(ctypes.c_void_p)
    lib.bb_c_detect_mode(count, _padded(h_parts, 2, n_rx, 1).ravel(), _padded(y_parts, 1, n_rx).ravel(),
                         n_streams, n_rx, mods_array(mods), g, g_exp, int(mmse), settings, prior_ptr, llr)
    return llr


def cordic_overflows():
    return int(load().bb_c_cordic_overflows())
