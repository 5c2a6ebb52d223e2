"""Channels, symbols and noise for the detector, drawn from named fixed seeds."""
import numpy as np

SEEDS = {
    "smoke": 1,
    "qr_check": 11,
    "high_snr": 23,
    "ml_small": 37,
    "accuracy": 4099,
    "fixed_point": 4127,
}

# round(2^16 / sqrt(Es)) per modulation code
NORM = [46341, 20724, 10112, 5026, 2510, 1254]

# MMSE regularization d = NORM / 2^16 per modulation code: D at the QR's 14
# fraction bits, D2 (d^2) at the norm's 20
D = [11585, 5181, 2528, 1257, 628, 314]
D2 = [524289, 104855, 24964, 6167, 1538, 384]
NORM_FRACTION = 20

# fraction bits that gc keeps beyond the others, per modulation code. At
# 4096-QAM gc would otherwise be only 627 to 1254 and its rounding a gain
# error of up to 8e-4, over 1% of the noise variance near 45 dB.
GC_EXTRA = [0, 0, 0, 0, 0, 5]

# channel entry standard deviation, full scale 1.0
CHANNEL_AMPLITUDE = 0.08


# receive antenna counts N_rx, and the antennas of one channel beat
ANTENNA_COUNTS = (4, 8)
BEAT_ENTRIES = 4

# noise scale g = g_mant * 2^g_exp / 256
G_MANT_MAX = 0xFFFF
G_EXP_MAX = 7


def bits_per_axis(mod):
    return min(mod, 5) + 1


def noise_scale(sigma):
    """(g_mant, g_exp) for 1/sigma, refused outside the register's range.

    We take the smallest exponent whose rounded mantissa fits in 16 bits, which
    keeps the most mantissa bits and gives exponent 0 wherever UQ8.8 alone
    reaches.
    """
    for exponent in range(G_EXP_MAX + 1):
        mantissa = int(round(256.0 / sigma / 2 ** exponent))
        if mantissa <= G_MANT_MAX:
            if mantissa == 0:
                break
            return mantissa, exponent
    raise ValueError(f"1/sigma = {1.0 / sigma:.6g} is outside the noise scale's range")


def noise_scale_value(g_mant, g_exp=0):
    return g_mant * 2.0 ** g_exp / 256.0


def column_gain(g_mant, mod):
    """gc of a column and its extra fraction bits."""
    extra = GC_EXTRA[min(mod, 5)]
    return (g_mant * NORM[min(mod, 5)] + (1 << (15 - extra))) >> (16 - extra), extra


def axis_labels(m):
    """Bit labels (index, bit) of the 2^m points of one axis, first bit = MSB of the Gray code."""
    index = np.arange(1 << m)
    gray = index ^ (index >> 1)
    return (gray[:, None] >> (m - 1 - np.arange(m))[None, :]) & 1


def axis_points(m):
    return np.arange(-(1 << m) + 1, 1 << m, 2)


def rng_for(name):
    return np.random.default_rng(SEEDS[name])


def random_symbols(rng, count, mods):
    """Odd-integer points per stream and their bits in slot order (I bits, then Q bits)."""
    n_streams = len(mods)
    points = np.zeros((count, n_streams), dtype=complex)
    bits = []
    for u, mod in enumerate(mods):
        m = bits_per_axis(mod)
        labels = axis_labels(m)
        index_i = rng.integers(0, 1 << m, count)
        index_q = rng.integers(0, 1 << m, count)
        points[:, u] = (2 * index_i - (1 << m) + 1) + 1j * (2 * index_q - (1 << m) + 1)
        bits.append(np.concatenate([labels[index_i], labels[index_q]], axis=1))
    return points, bits


def quantize(value):
    """Complex values at full scale 1.0 to int16 parts [..., 2]."""
    parts = np.stack([value.real, value.imag], axis=-1) * 32768.0
    return np.clip(np.round(parts), -32768, 32767).astype(np.int32)


def rayleigh(name, count, mods, snr_db, n_antennas=4, rng=None, mmse=False):
    """i.i.d. Rayleigh vectors, each with its own channel.

    snr_db is the received signal power over the complex noise power per
    antenna. Returns a dict with h [count, column, antenna, 2] and y
    [count, antenna, 2] as int16 parts (four columns, and four antennas or
    eight with n_antennas = 8), n_rx, the noise scale as g (mantissa, UQ8.8)
    and g_exp, the points, the bits and the QR mode (mmse, the descriptor's bit).
    A running generator can stand in for the named seed.
    """
    if n_antennas not in ANTENNA_COUNTS:
        raise ValueError(f"{n_antennas} receive antennas, the detector takes 4 or 8")
    rng = rng_for(name) if rng is None else rng
    n_streams = len(mods)
    h = CHANNEL_AMPLITUDE * (rng.standard_normal((count, n_antennas, n_streams))
                             + 1j * rng.standard_normal((count, n_antennas, n_streams))) / np.sqrt(2)
    points, bits = random_symbols(rng, count, mods)
    x = points * (np.array([NORM[m] for m in mods]) / 65536.0)[None, :]
    sigma = np.sqrt(n_streams * CHANNEL_AMPLITUDE ** 2 / 10 ** (snr_db / 10))
    noise = sigma * (rng.standard_normal((count, n_antennas))
                     + 1j * rng.standard_normal((count, n_antennas))) / np.sqrt(2)
    y = np.einsum("vas,vs->va", h, x) + noise
    g, g_exp = noise_scale(sigma)
    h_cols = np.zeros((count, 4, n_antennas), dtype=complex)
    h_cols[:, :n_streams] = np.transpose(h, (0, 2, 1))
    return {
        "h": quantize(h_cols),
        "y": quantize(y),
        "n_rx": n_antennas,
        "g": g,
        "g_exp": g_exp,
        "mods": list(mods),
        "points": points,
        "bits": bits,
        "sigma": sigma,
        "mmse": bool(mmse),
    }


def complex_of(parts):
    return parts[..., 0].astype(float) + 1j * parts[..., 1].astype(float)


def chan_beat_hex(column, group):
    """Antennas 4 group to 4 group + 3 of one column [antenna, 2] as a 128-bit channel beat."""
    word = 0
    for entry in range(BEAT_ENTRIES):
        re, im = (int(v) & 0xFFFF for v in column[BEAT_ENTRIES * group + entry])
        word |= (re | im << 16) << (32 * entry)
    return f"{word:032x}"


def rx_beat_hex(vector):
    """A received vector [antenna, 2] as a beat of 8 hex digits an antenna.

    The port's beat is 256 bits. A 4-antenna vector gives the low 128 bits,
    and the upper entries are then zero.
    """
    word = 0
    for antenna, (re, im) in enumerate(vector):
        word |= ((int(re) & 0xFFFF) | (int(im) & 0xFFFF) << 16) << (32 * antenna)
    return f"{word:0{8 * len(vector)}x}"


def channel_beats(h, n_streams, n_rx, rng=None, gap_max=0):
    """The channel beats of a packet, h [subcarrier, column, N_rx, 2], in send order.

    Each beat is a dict of the words and TUSER fields a source drives: data
    (hex), subcarrier, column, group, last, and the idle cycles before it (gap,
    drawn up to gap_max from rng). Group 1 follows group 0 of every column.
    """
    groups = n_rx // BEAT_ENTRIES
    total = h.shape[0] * n_streams * groups
    beats = []
    for sc in range(h.shape[0]):
        for column in range(n_streams):
            for group in range(groups):
                beats.append({
                    "data": chan_beat_hex(h[sc, column], group),
                    "subcarrier": sc,
                    "column": column,
                    "group": group,
                    "last": len(beats) == total - 1,
                    "gap": int(rng.integers(0, gap_max + 1)) if rng is not None else 0,
                })
    return beats
