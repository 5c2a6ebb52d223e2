#!/usr/bin/env python3
"""Corner-case packets for the top-level tests, written to dv/tests/cases/."""
import argparse
import os
import sys

import numpy as np

import bb_gen
import bb_model_lib
import bb_qr_fixed
from bb_gen import NORM, bits_per_axis, column_gain, noise_scale_value
from bb_qr_float import sorted_qr

SEEDS = {
    "rank_deficient": 211,
    "saturation": 223,
    "ties": 227,
    "shape_switch": 229,
    "rx8_rank_deficient": 233,
    "rx8_saturation": 239,
}

FULL_POSITIVE = 32767
FULL_NEGATIVE = -32768
G_MAX = (bb_gen.G_MANT_MAX, bb_gen.G_EXP_MAX)
# with g = 16.0 the noise scaling is exact, so y~ equals t
G_UNIT = (0x1000, 0)
SLOTS = 48


def settings_word(linf=False, extrinsic=False, shift=2, clip=127, scale=2):
    return int(linf) | (int(extrinsic) << 1) | (shift << 4) | (clip << 8) | (scale << 16)


def noise_scale(snr_db, amplitude=0.12):
    """(g, g_exp) of 1/sigma, refused outside the register's range."""
    return bb_gen.noise_scale(amplitude * 10 ** (-snr_db / 20))


class Packet:
    def __init__(self, name, n_s, mods, g, settings, n_sym, n_rx=4, qr_mmse=False):
        self.name = name
        self.n_s = n_s
        self.n_rx = n_rx
        self.qr_mmse = qr_mmse
        self.mods = list(mods) + [0] * (4 - len(mods))
        self.g = g  # (mantissa, exponent)
        self.settings = settings
        self.n_sym = n_sym
        self.channels = []  # complex int [n_s][n_rx] per subcarrier
        self.notes = []
        self.vectors = {}  # (symbol, subcarrier) -> complex int [n_rx]
        self.priors = {}  # (symbol, subcarrier) -> a-priori LLR per slot

    def add_channel(self, columns, note):
        columns = np.asarray(columns, dtype=complex)
        assert columns.shape == (self.n_s, self.n_rx)
        for part in (columns.real, columns.imag):
            assert np.all(part == np.round(part)) and part.min() >= -32768 and part.max() <= 32767
        self.channels.append(columns)
        self.notes.append(note)
        return len(self.channels) - 1

    def row(self, sc):
        assert not self.qr_mmse, "the row models here are zero-forcing ones"
        if self.n_rx == 4:
            return bb_model_lib.qr(channel_parts(self.channels[sc]), self.n_s,
                                   self.mods[:self.n_s], *self.g)
        return fixed_row(channel_parts(self.channels[sc]), self.mods[:self.n_s], self.g)

    def received(self, rng, sc, points=None):
        """y = H x + noise at the packet's scale, x random unless given."""
        if points is None:
            points = []
            for mod in self.mods[:self.n_s]:
                m = bits_per_axis(mod)
                top = (1 << m) - 1
                points.append(complex(2 * rng.integers(0, 1 << m) - top,
                                      2 * rng.integers(0, 1 << m) - top))
        x = np.array([p * NORM[mod] / 65536.0 for p, mod in zip(points, self.mods)])
        y = (self.channels[sc] / 32768.0).T @ x
        sigma = 1.0 / noise_scale_value(*self.g)
        noise = rng.standard_normal(self.n_rx) + 1j * rng.standard_normal(self.n_rx)
        y = y + sigma * noise / np.sqrt(2)
        return quantize(y * 32768.0)

    # n_rx and the QR mode close the line only where they differ from 4 and
    # zero-forcing, so the files of earlier packets stay as they were
    def packet_line_end(self):
        if self.qr_mmse:
            return f" {self.n_rx} 1"
        return "" if self.n_rx == 4 else f" {self.n_rx}"

    def write(self, out):
        out.write(f"packet {self.name} {len(self.channels)} {self.n_sym} {self.n_s} "
                  + " ".join(str(m) for m in self.mods) + f" {self.g[0]} {self.g[1]} {self.settings:05x}"
                  + self.packet_line_end() + "\n")
        for sc, columns in enumerate(self.channels):
            out.write(f"# sc {sc}: {self.notes[sc]}\n")
            for col in range(self.n_s):
                out.write(f"h {sc} {col} {format_entries(columns[col])}\n")
        for sym in range(self.n_sym):
            for sc in range(len(self.channels)):
                out.write(f"y {sym} {sc} {format_entries(self.vectors[(sym, sc)])}\n")
                if (sym, sc) in self.priors:
                    out.write(f"a {sym} {sc} " + " ".join(str(v) for v in self.priors[(sym, sc)])
                              + "\n")
        out.write("end\n")


def quantize(values):
    values = np.asarray(values, dtype=complex)
    re = np.clip(np.round(values.real), -32768, 32767)
    im = np.clip(np.round(values.imag), -32768, 32767)
    return re + 1j * im


def format_entries(values):
    return " ".join(f"{int(v.real)} {int(v.imag)}" for v in values)


def rayleigh_columns(rng, n_s, amplitude=0.12, powers=None, n_rx=4):
    powers = np.ones(n_s) if powers is None else np.asarray(powers)
    h = amplitude * (rng.standard_normal((n_s, n_rx))
                     + 1j * rng.standard_normal((n_s, n_rx))) / np.sqrt(2)
    return quantize(h * np.sqrt(powers)[:, None] * 32768.0)


def scaled(columns, mods, g):
    """Columns a as the detector scales them, complex ints."""
    g_mant, g_exp = g
    out = []
    for col, mod in zip(columns, mods):
        gc, extra = column_gain(g_mant, mod)
        shift = 13 + extra - g_exp
        parts = [np.clip((np.int64(v) * gc + (1 << (shift - 1))) >> shift, -(1 << 19), (1 << 19) - 1)
                 for v in (col.real.astype(np.int64), col.imag.astype(np.int64))]
        out.append(parts[0] + 1j * parts[1])
    return out


def solve_part(value, gc, shift):
    """An int16 h with round(h * gc, shift) = value, or None."""
    if gc == 0:
        return None
    guess = int(round(value * 2.0 ** shift / gc))
    for h in (guess - 1, guess, guess + 1):
        if -32768 <= h <= 32767 and (h * gc + (1 << (shift - 1))) >> shift == value:
            return h
    return None


def matched_pair(column, mod_from, mod_to, g):
    """Columns for mod_from and mod_to, near column, that scale to exactly the same values.

    At 10 fraction bits one LSB of h can move a by several LSB, so a random
    target is seldom reachable at another modulation. We take per part the
    nearest value that both modulations reach.
    """
    target = scaled([column], [mod_from], g)[0]
    shifts = []
    for mod in (mod_from, mod_to):
        gc, extra = column_gain(g[0], mod)
        shifts.append((gc, 13 + extra - g[1]))
    pair = [np.zeros(len(column), dtype=complex), np.zeros(len(column), dtype=complex)]
    for i in range(len(column)):
        for unit in (1, 1j):
            want = int((target[i] / unit).real)
            for value in sorted(range(want - 64, want + 65), key=lambda v: (abs(v - want), v)):
                parts = [solve_part(value, gc, shift) for gc, shift in shifts]
                if None not in parts:
                    pair[0][i] += unit * parts[0]
                    pair[1][i] += unit * parts[1]
                    break
            else:
                return None
    return pair


def zero_positions(row, n_s):
    return [k for k in range(n_s) if row["zero_diag"][k]]


def float_rank(columns):
    return np.linalg.matrix_rank(np.asarray(columns).T, tol=1e-6 * np.abs(columns).max())


# ---------------------------------------------------------------------------
# rank-deficient channels

def rank_deficient_packet(rng, name, n_s, mods, snr_db, settings, n_rx=4):
    g = noise_scale(snr_db)
    packet = Packet(name, n_s, mods, g, settings, 2, n_rx)
    columns_of = lambda **options: rayleigh_columns(rng, n_s, n_rx=n_rx, **options)

    def add_checked(columns, note, zeros, user_at=None):
        index = packet.add_channel(columns, note)
        row = packet.row(index)
        found = zero_positions(row, n_s)
        assert found == zeros, f"{name} sc {index}: zero diagonals {found}, wanted {zeros}"
        if user_at is not None:
            position, user = user_at
            assert row["perm"][position] == user, f"{name} sc {index}: perm {row['perm']}"

    add_checked(columns_of(), "regular channel", [])
    if n_rx == 8:
        for group in range(2):
            columns = columns_of()
            columns[:, 4 * (1 - group):4 * (2 - group)] = 0
            add_checked(columns, f"channel on antennas {4 * group} to {4 * group + 3} alone", [])

    # one zero column, always sorted first
    for user in range(n_s):
        columns = columns_of()
        columns[user] = 0
        add_checked(columns, f"zero column in user {user}", [0], (0, user))

    # several zero columns, up to all of them
    for count in range(2, n_s + 1):
        users = sorted(rng.choice(n_s, count, replace=False))
        columns = columns_of()
        columns[users] = 0
        add_checked(columns, "zero columns in users " + " ".join(str(u) for u in users),
                    list(range(count)))

    # A column equal after scaling to the one sorted just below it, so the
    # zero diagonal sits at the higher of the two positions. With eight rows
    # the CORDIC leaves 2 or 3 LSB there, so those are kept with their diagonal.
    for position in range(1, n_s):
        if n_rx == 8:
            for attempt in range(200):
                columns = columns_of(powers=rng.uniform(0.3, 3.0, n_s))
                base = sorted_qr(channel_parts(columns), n_s, mods, *g)[0]
                user = base[position]
                pair = matched_pair(columns[base[position - 1]], mods[base[position - 1]],
                                    mods[user], g)
                if pair is not None and user > base[position - 1]:
                    break
            else:
                sys.exit(f"{name}: no matched pair at sorted position {position}")
            lower = base[position - 1]
            columns[lower], columns[user] = pair
            index = packet.add_channel(columns, f"user {user} equals user {lower} after scaling")
            row = packet.row(index)
            packet.notes[index] += (f", sorted {row['perm'][:n_s]}, "
                                    f"r_diag {list(int(v) for v in row['r_diag'][:n_s])}")
            continue
        for repeat in range(2):
            for attempt in range(2000):
                columns = columns_of(powers=rng.uniform(0.3, 3.0, n_s))
                base = sorted_qr(channel_parts(columns), n_s, mods, *g)[0]
                lower = base[position - 1]
                higher = [u for u in base[position:] if u > lower]
                if not higher:
                    continue
                user = higher[rng.integers(0, len(higher))]
                pair = matched_pair(columns[lower], mods[lower], mods[user], g)
                if pair is None:
                    continue
                columns[lower], columns[user] = pair
                index = packet.add_channel(
                    columns, f"user {user} equals user {lower} after scaling, "
                    f"zero diagonal at sorted position {position}")
                row = packet.row(index)
                if zero_positions(row, n_s) == [position] and row["perm"][position] == user:
                    break
                packet.channels.pop()
                packet.notes.pop()
            else:
                sys.exit(f"{name}: no zero diagonal at sorted position {position}")

    # rank-deficient H, with whatever small diagonal the fixed point leaves
    for repeat in range(2):
        columns = columns_of(powers=np.full(n_s, 0.5))
        if n_s == 2:
            columns[1] = 2 * columns[0]
            note = "rank-deficient H, user 1 = 2 x user 0"
        else:
            top = n_s - 1
            columns[top] = columns[0] + 1j * columns[1]
            note = f"rank-deficient H, user {top} = user 0 + j user 1"
        assert float_rank(columns) < n_s
        index = packet.add_channel(columns, note)
        row = packet.row(index)
        packet.notes[index] += f", r_diag {list(int(v) for v in row['r_diag'][:n_s])}"

    for sym in range(packet.n_sym):
        for sc in range(len(packet.channels)):
            packet.vectors[(sym, sc)] = packet.received(rng, sc)
    return packet


def channel_parts(columns):
    n_s = len(columns)
    h = np.zeros((4, np.shape(columns)[1], 2), dtype=np.int32)
    h[:n_s, :, 0] = np.real(columns)
    h[:n_s, :, 1] = np.imag(columns)
    return h


def fixed_row(h, mods, g):
    """Row fields of one 8-antenna subcarrier from the NumPy bit-exact QR."""
    fields = bb_qr_fixed.sorted_qr(h[None], mods, *g)
    assert fields["cordic_top"] < 1 << (bb_qr_fixed.WORD_W - 1), "CORDIC left the 28-bit range"
    r_diag = fields["r_diag"][0]
    qh = fields["qh"][0]
    perm = [int(u) for u in fields["perm"][0]]
    return {
        "r_diag": r_diag,
        "r_off": fields["r_off"][0, :, 0] + 1j * fields["r_off"][0, :, 1],
        "qh": qh[..., 0] + 1j * qh[..., 1],
        "perm": perm,
        "mods": [(list(mods) + [0] * 4)[u] for u in perm],
        "zero_diag": [int(k < len(mods) and r_diag[k] == 0) for k in range(4)],
    }


def random_priors(rng, packet):
    for key in packet.vectors:
        packet.priors[key] = [int(v) for v in rng.integers(-128, 128, SLOTS)]


def rank_deficient(rng):
    packets = [
        rank_deficient_packet(rng, "rank_4x2", 2, [1, 2], 28.0, settings_word()),
        rank_deficient_packet(rng, "rank_4x3", 3, [0, 3, 1], 30.0, settings_word(linf=True)),
        rank_deficient_packet(rng, "rank_4x4", 4, [2, 4, 0, 1], 32.0, settings_word(shift=1)),
        # a zero diagonal takes no a-priori metric and gives zero LLRs, extrinsic too
        rank_deficient_packet(rng, "rank_prior_4x3", 3, [2, 1, 0], 30.0, settings_word(scale=3)),
        rank_deficient_packet(rng, "rank_prior_4x4", 4, [1, 3, 0, 2], 32.0,
                              settings_word(extrinsic=True, scale=1)),
    ]
    for packet in packets[-2:]:
        random_priors(rng, packet)
    packets += [
        rank_deficient_packet(rng, "rank_4096_4x4", 4, [5, 5, 5, 5], 46.0, settings_word()),
        rank_deficient_packet(rng, "rank_prior_4096_4x3", 3, [5, 5, 5], 44.0,
                              settings_word(linf=True, scale=2)),
    ]
    random_priors(rng, packets[-1])
    return packets


# ---------------------------------------------------------------------------
# full-scale saturated inputs

def full_scale(rng, shape):
    choice = rng.integers(0, 2, shape + (2,))
    parts = np.where(choice == 1, FULL_POSITIVE, FULL_NEGATIVE)
    return parts[..., 0] + 1j * parts[..., 1]


def hadamard(size):
    matrix = np.array([[1]])
    while matrix.shape[0] < size:
        matrix = np.block([[matrix, matrix], [matrix, -matrix]])
    return matrix


def saturation_packet(rng, name, n_s, mods, settings, n_rx=4):
    packet = Packet(name, n_s, mods, G_MAX, settings, 2, n_rx)
    signs = hadamard(n_rx)
    high = FULL_POSITIVE + 1j * FULL_POSITIVE
    low = FULL_NEGATIVE + 1j * FULL_NEGATIVE
    kinds = [
        ("random full-scale channel and vector", full_scale(rng, (n_s, n_rx)), "full"),
        ("random full-scale channel and vector", full_scale(rng, (n_s, n_rx)), "full"),
        ("every channel and vector part +32767", np.full((n_s, n_rx), high), "high"),
        ("every channel and vector part -32768", np.full((n_s, n_rx), low), "low"),
        ("re +32767 and im -32768 everywhere",
         np.full((n_s, n_rx), FULL_POSITIVE + 1j * FULL_NEGATIVE), "mixed"),
        ("orthogonal full-scale columns, random full-scale vector",
         np.where(signs[:n_s] > 0, high, low), "full"),
        ("orthogonal full-scale real columns, vector -32768",
         np.where(signs[:n_s] > 0, FULL_POSITIVE + 0j, FULL_NEGATIVE + 0j), "low"),
        ("full-scale channel, zero vector", full_scale(rng, (n_s, n_rx)), "zero"),
        ("Rayleigh channel, random full-scale vector", rayleigh_columns(rng, n_s, n_rx=n_rx),
         "full"),
        ("Rayleigh channel, vector of the outer corner points",
         rayleigh_columns(rng, n_s, n_rx=n_rx), "corner"),
    ]

    # A column at -32768 in every part saturates every scaled part at -2^19,
    # the largest norm there is, so it sorts last whatever the other columns.
    strongest = {}
    if n_rx == 8:
        for user in range(n_s):
            for base, note in ((full_scale(rng, (n_s, n_rx)), "random full-scale channel"),
                               (rayleigh_columns(rng, n_s, n_rx=n_rx), "Rayleigh channel")):
                base[user] = low
                strongest[len(kinds)] = user
                kinds.append((f"{note}, user {user} at -32768 in every part", base, "full"))
        for group in range(2):
            columns = full_scale(rng, (n_s, n_rx))
            columns[:, 4 * (1 - group):4 * (2 - group)] = 0
            kinds.append((f"full-scale channel on antennas {4 * group} to {4 * group + 3} alone",
                          columns, "full"))
    for note, columns, vector in kinds:
        packet.add_channel(columns, note)
    before = bb_model_lib.cordic_overflows()
    for sc in range(len(packet.channels)):
        row = packet.row(sc)
        if sc in strongest:
            assert row["perm"][n_s - 1] == strongest[sc], \
                f"{name} sc {sc}: perm {row['perm']}, user {strongest[sc]} not sorted strongest"
    assert bb_model_lib.cordic_overflows() == before, f"{name}: CORDIC left the 28-bit range"

    for sym in range(packet.n_sym):
        for sc, (_, _, vector) in enumerate(kinds):
            if vector == "full":
                y = full_scale(rng, (n_rx,))
            elif vector == "high":
                y = np.full(n_rx, high)
            elif vector == "low":
                y = np.full(n_rx, low)
            elif vector == "mixed":
                y = np.full(n_rx, FULL_POSITIVE + 1j * FULL_NEGATIVE)
            elif vector == "zero":
                y = np.zeros(n_rx, dtype=complex)
            else:
                corner = [((1 << bits_per_axis(m)) - 1) * (1 + 1j) * (-1) ** sym
                          for m in packet.mods[:n_s]]
                y = packet.received(rng, sc, points=corner)
            packet.vectors[(sym, sc)] = y
    return packet


def full_scale_priors(rng, packet):
    """A-priori LLRs at +127 and -128 in every slot, unused ones included."""
    patterns = ["random", "all -128", "all +127", "alternating"]
    for sym in range(packet.n_sym):
        for sc in range(len(packet.channels)):
            pattern = patterns[(sc + sym) % len(patterns)]
            if pattern == "random":
                values = np.where(rng.integers(0, 2, SLOTS) == 1, 127, -128)
            elif pattern == "all -128":
                values = np.full(SLOTS, -128)
            elif pattern == "all +127":
                values = np.full(SLOTS, 127)
            else:
                values = np.where(np.arange(SLOTS) % 2 == 0, 127, -128)
            packet.priors[(sym, sc)] = [int(v) for v in values]


def saturation(rng):
    packets = [
        saturation_packet(rng, "sat_1024_4x4", 4, [4, 4, 4, 4], settings_word()),
        saturation_packet(rng, "sat_1024_4x1", 1, [4], settings_word(shift=0)),
        saturation_packet(rng, "sat_mixed_4x4", 4, [4, 0, 1, 3], settings_word()),
        saturation_packet(rng, "sat_mixed_4x3", 3, [4, 2, 0], settings_word(linf=True)),
        saturation_packet(rng, "sat_mixed_4x2", 2, [0, 4], settings_word(extrinsic=True, shift=4)),
        saturation_packet(rng, "sat_prior_1024_4x4", 4, [4, 4, 4, 4], settings_word(scale=7)),
        saturation_packet(rng, "sat_prior_mixed_4x3", 3, [1, 4, 0],
                          settings_word(extrinsic=True, scale=7)),
    ]
    for packet in packets[-2:]:
        full_scale_priors(rng, packet)
    packets += [
        saturation_packet(rng, "sat_4096_4x4", 4, [5, 5, 5, 5], settings_word()),
        saturation_packet(rng, "sat_mixed_4096_4x4", 4, [5, 0, 5, 0], settings_word(linf=True)),
        saturation_packet(rng, "sat_prior_4096_4x2", 2, [5, 5],
                          settings_word(extrinsic=True, scale=7)),
    ]
    full_scale_priors(rng, packets[-1])
    return packets


# ---------------------------------------------------------------------------
# exact distance ties

def rotate(row, y, g):
    """y~ per row rho = 2k + axis, as the rotation computes it."""
    g_mant, g_exp = g
    ytil = np.zeros(8, dtype=np.int64)
    for k in range(4):
        z_re = z_im = 0
        for i in range(4):
            q_re, q_im = int(row["qh"][k][i].real), int(row["qh"][k][i].imag)
            y_re, y_im = int(y[i].real), int(y[i].imag)
            z_re += q_re * y_re - q_im * y_im
            z_im += q_re * y_im + q_im * y_re
        for axis, z in enumerate((z_re, z_im)):
            t = min(32767, max(-32768, (z + (1 << 14)) >> 15))
            shift = 12 - g_exp
            ytil[2 * k + axis] = min((1 << 21) - 1, max(-(1 << 21), (t * g_mant + (1 << (shift - 1))) >> shift))
    return ytil


def aligned_channel(rng, n_s, mods, g):
    """Columns on distinct antennas whose R has no off-diagonal part."""
    for attempt in range(5000):
        columns = np.zeros((n_s, 4), dtype=complex)
        antennas = rng.permutation(4)[:n_s]
        for j in range(n_s):
            # smaller entries for dense constellations keep r * s inside t
            scale = 4000 if mods[j] < 3 else 12000
            columns[j, antennas[j]] = rng.integers(scale // 4, scale)
        parts = channel_parts(columns)
        row = bb_model_lib.qr(parts, n_s, mods, *g)
        if np.all(row["r_off"] == 0) and min(row["r_diag"][:n_s]) > 0:
            return columns, row
    sys.exit("no channel with a diagonal R")


def tie_targets(rng, row, n_s, kind):
    """y~ on a midpoint (even multiple of r) or on a point (odd multiple) per row."""
    targets = np.zeros(8, dtype=np.int64)
    for k in range(n_s):
        m = bits_per_axis(row["mods"][k])
        top = (1 << m) - 1
        r = int(row["r_diag"][k])
        for axis in range(2):
            pick = kind if kind != "mixed" else ("midpoint", "point")[rng.integers(0, 2)]
            if pick == "midpoint":
                multiple = 2 * rng.integers(-(top - 1) // 2, (top - 1) // 2 + 1)
            elif pick == "zero":
                multiple = 0
            else:
                multiple = 2 * rng.integers(0, 1 << m) - top
            targets[2 * k + axis] = r * multiple
    return targets


def solve_vector(row, targets, n_s, g):
    """A vector whose y~ hits the targets exactly, by a local search from y = 2 t."""
    y = np.zeros(4, dtype=complex)
    antenna_of = {}
    for k in range(n_s):
        antenna = int(np.argmax(np.abs(row["qh"][k])))
        antenna_of[k] = antenna
        y[antenna] = complex(2 * targets[2 * k], 2 * targets[2 * k + 1])
    for sweep in range(40):
        ytil = rotate(row, y, g)
        wrong = [rho for rho in range(2 * n_s) if ytil[rho] != targets[rho]]
        if not wrong:
            return y
        for rho in wrong:
            k, axis = divmod(rho, 2)
            step = np.sign(targets[rho] - ytil[rho])
            if axis == 0:
                y[antenna_of[k]] += step
            else:
                y[antenna_of[k]] += 1j * step
    return None


def ties_packet(rng, name, n_s, mods, settings, n_sc=8):
    packet = Packet(name, n_s, mods, G_UNIT, settings, 2)
    kinds = ["midpoint", "point", "zero", "mixed"]
    rows = []
    for sc in range(n_sc):
        columns, row = aligned_channel(rng, n_s, mods, G_UNIT)
        kind = kinds[sc % len(kinds)]
        packet.add_channel(columns, f"diagonal R, vectors on {kind} ties")
        rows.append((row, kind))
    for sym in range(packet.n_sym):
        for sc, (row, kind) in enumerate(rows):
            for attempt in range(50):
                targets = tie_targets(rng, row, n_s, kind)
                y = solve_vector(row, targets, n_s, G_UNIT)
                if y is not None:
                    break
            else:
                sys.exit(f"{name} sc {sc}: no vector on the targets")
            packet.vectors[(sym, sc)] = y
    return packet


def ties(rng):
    packets = []
    for norm, linf in (("l2", False), ("linf", True)):
        packets += [
            ties_packet(rng, f"ties_4x1_{norm}", 1, [1], settings_word(linf=linf)),
            ties_packet(rng, f"ties_4x1_1024_{norm}", 1, [4], settings_word(linf=linf, shift=0)),
            ties_packet(rng, f"ties_4x2_{norm}", 2, [1, 2], settings_word(linf=linf)),
            ties_packet(rng, f"ties_4x3_{norm}", 3, [0, 2, 1], settings_word(linf=linf, shift=1)),
            ties_packet(rng, f"ties_4x4_{norm}", 4, [0, 1, 2, 1], settings_word(linf=linf)),
        ]
    for norm, linf in (("l2", False), ("linf", True)):
        packets += [
            ties_packet(rng, f"ties_4x1_4096_{norm}", 1, [5], settings_word(linf=linf, shift=0)),
            ties_packet(rng, f"ties_4x2_4096_{norm}", 2, [5, 0], settings_word(linf=linf)),
        ]
    return packets


# ---------------------------------------------------------------------------
# 4x2 packet, then a mixed-modulation multi-user 4x4 packet

def shape_switch(rng):
    first = Packet("switch_4x2", 2, [0, 1], noise_scale(22.0), settings_word(), 4)
    for sc in range(128):
        first.add_channel(rayleigh_columns(rng, 2), "Rayleigh")
    second = Packet("switch_4x4_users", 4, [4, 0, 2, 1], noise_scale(34.0), settings_word(), 2)
    orders = set()
    for sc in range(32):
        # Users at different path loss, denser constellations nearer. The
        # spread is wide enough that the sorted order moves between subcarriers.
        powers = rng.uniform(0.3, 3.0, 4) * np.array(
            [(NORM[4] / NORM[m]) ** 2 for m in second.mods])
        second.add_channel(rayleigh_columns(rng, 4, powers=powers), "user powers "
                           + " ".join(f"{p:.3f}" for p in powers))
        orders.add(tuple(int(u) for u in second.row(sc)["perm"]))
    assert len(orders) >= 8, "the sorted order hardly changes"
    for packet in (first, second):
        for sym in range(packet.n_sym):
            for sc in range(len(packet.channels)):
                packet.vectors[(sym, sc)] = packet.received(rng, sc)

    # QPSK users beside 4096-QAM ones, at an SNR that needs the g exponent
    third = Packet("switch_4x4_qpsk_4096", 4, [5, 0, 0, 5], noise_scale(46.0), settings_word(), 2)
    for sc in range(32):
        powers = rng.uniform(0.3, 3.0, 4)
        third.add_channel(rayleigh_columns(rng, 4, powers=powers), "user powers "
                          + " ".join(f"{p:.3f}" for p in powers))
    for sym in range(third.n_sym):
        for sc in range(len(third.channels)):
            third.vectors[(sym, sc)] = third.received(rng, sc)
    return [first, second, third]


# ---------------------------------------------------------------------------
# eight receive antennas

def rx8_rank_deficient(rng):
    packets = [
        rank_deficient_packet(rng, "rank_8x4", 4, [1, 3, 0, 2], 30.0, settings_word(), 8),
        rank_deficient_packet(rng, "rank_8x2", 2, [2, 1], 26.0, settings_word(linf=True), 8),
        rank_deficient_packet(rng, "rank_8x3", 3, [0, 4, 1], 30.0, settings_word(shift=1), 8),
        rank_deficient_packet(rng, "rank_prior_8x4", 4, [2, 0, 1, 3], 30.0,
                              settings_word(extrinsic=True, scale=1), 8),
        rank_deficient_packet(rng, "rank_4096_8x4", 4, [5, 5, 5, 5], 46.0, settings_word(), 8),
    ]
    random_priors(rng, packets[3])
    return packets


def rx8_saturation(rng):
    packets = [
        saturation_packet(rng, "sat_1024_8x4", 4, [4, 4, 4, 4], settings_word(), 8),
        saturation_packet(rng, "sat_mixed_8x4", 4, [5, 0, 3, 1], settings_word(linf=True), 8),
        saturation_packet(rng, "sat_4096_8x1", 1, [5], settings_word(shift=0), 8),
        saturation_packet(rng, "sat_mixed_8x2", 2, [0, 5], settings_word(extrinsic=True, shift=4),
                          8),
        saturation_packet(rng, "sat_prior_mixed_8x3", 3, [1, 4, 0],
                          settings_word(extrinsic=True, scale=7), 8),
    ]
    full_scale_priors(rng, packets[-1])
    return packets


CASES = {
    "rank_deficient": rank_deficient,
    "saturation": saturation,
    "ties": ties,
    "shape_switch": shape_switch,
    "rx8_rank_deficient": rx8_rank_deficient,
    "rx8_saturation": rx8_saturation,
}

# the packet line of an 8-antenna file ends in n_rx
HEADER_RX8 = ("# packet name n_sc n_sym n_s mod0..mod3 g g_exp settings n_rx, then h sc\n"
              "# column and y symbol sc with re im per antenna (n_rx antennas), a symbol sc\n"
              f"# with {SLOTS} a-priori LLRs\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(bb_model_lib.ROOT, "dv", "tests", "cases"))
    parser.add_argument("names", nargs="*", default=list(CASES))
    args = parser.parse_args()
    for name in args.names:
        rng = np.random.default_rng(SEEDS[name])
        packets = CASES[name](rng)
        path = os.path.join(args.out, f"corner_{name}.txt")
        with open(path, "w") as out:
            out.write(f"# {name} packets from dv/py/bb_corner_cases.py, seed {name} "
                      f"({SEEDS[name]})\n")
            if name.startswith("rx8_"):
                out.write(HEADER_RX8)
            else:
                out.write("# packet name n_sc n_sym n_s mod0..mod3 g g_exp settings, then h sc "
                          f"column\n# and y symbol sc with re im per antenna, a symbol sc with "
                          f"{SLOTS} a-priori LLRs\n")
            for packet in packets:
                packet.write(out)
        print(f"{path}: " + ", ".join(f"{p.name} ({len(p.channels)} sc)" for p in packets))


if __name__ == "__main__":
    main()
