#!/usr/bin/env python3
"""4096-QAM corner-case packets for the top-level tests, written to dv/tests/cases/."""
import argparse
import os
import sys

import numpy as np

import bb_gen
import bb_model_lib
import bb_qr_fixed
from bb_corner_cases import (FULL_NEGATIVE, FULL_POSITIVE, G_MAX, HEADER_RX8, Packet, channel_parts,
                             full_scale, full_scale_priors, rayleigh_columns, rotate,
                             settings_word)
from bb_gen import bits_per_axis

SEEDS = {
    "qam4096_saturation": 4111,
    "qam4096_ties": 4133,
    "qam4096_rx8_mixed": 4139,
}

T_MAX = (1 << 15) - 1

# Mantissa and exponent pairs whose rounding is exact, so y~ equals t
G_EXACT = [(0x1000, 0), (0x0200, 3)]


# ---------------------------------------------------------------------------
# full-scale saturated inputs

def saturation_packet(rng, name, n_s, mods, g_exp, settings):
    packet = Packet(name, n_s, mods, (G_MAX[0], g_exp), settings, 2)
    hadamard = np.array([[1, 1, 1, 1], [1, -1, 1, -1], [1, 1, -1, -1], [1, -1, -1, 1]])
    high = FULL_POSITIVE + 1j * FULL_POSITIVE
    low = FULL_NEGATIVE + 1j * FULL_NEGATIVE
    kinds = [
        ("random full-scale channel and vector", full_scale(rng, (n_s, 4)), "full"),
        ("every channel and vector part +32767", np.full((n_s, 4), high), "high"),
        ("every channel and vector part -32768", np.full((n_s, 4), low), "low"),
        ("re +32767 and im -32768 everywhere",
         np.full((n_s, 4), FULL_POSITIVE + 1j * FULL_NEGATIVE), "mixed"),
        ("orthogonal full-scale columns, random full-scale vector",
         np.where(hadamard[:n_s] > 0, high, low), "full"),
        ("full-scale channel, zero vector", full_scale(rng, (n_s, 4)), "zero"),
        ("Rayleigh channel, random full-scale vector", rayleigh_columns(rng, n_s), "full"),
        ("Rayleigh channel, vector of the outer corner points", rayleigh_columns(rng, n_s),
         "corner"),
    ]
    for note, columns, vector in kinds:
        packet.add_channel(columns, note)
    before = bb_model_lib.cordic_overflows()
    for sc in range(len(packet.channels)):
        packet.row(sc)
    assert bb_model_lib.cordic_overflows() == before, f"{name}: CORDIC left the 28-bit range"

    for sym in range(packet.n_sym):
        for sc, (_, _, vector) in enumerate(kinds):
            if vector == "full":
                y = full_scale(rng, (4,))
            elif vector == "high":
                y = np.full(4, high)
            elif vector == "low":
                y = np.full(4, low)
            elif vector == "mixed":
                y = np.full(4, FULL_POSITIVE + 1j * FULL_NEGATIVE)
            elif vector == "zero":
                y = np.zeros(4, dtype=complex)
            else:
                corner = [((1 << bits_per_axis(m)) - 1) * (1 + 1j) * (-1) ** sym
                          for m in packet.mods[:n_s]]
                y = packet.received(rng, sc, points=corner)
            packet.vectors[(sym, sc)] = y
    return packet


def saturation(rng):
    packets = [
        saturation_packet(rng, "sat_4096_4x4_e7", 4, [5, 5, 5, 5], 7, settings_word()),
        saturation_packet(rng, "sat_4096_4x4_e0", 4, [5, 5, 5, 5], 0, settings_word(linf=True)),
        saturation_packet(rng, "sat_4096_4x1_e7", 1, [5], 7, settings_word(shift=0)),
        saturation_packet(rng, "sat_mixed_4x4_e4", 4, [5, 0, 3, 5], 4, settings_word()),
        saturation_packet(rng, "sat_mixed_4x2_e7", 2, [0, 5], 7,
                          settings_word(extrinsic=True, shift=4)),
        saturation_packet(rng, "sat_prior_4096_4x4_e7", 4, [5, 5, 5, 5], 7,
                          settings_word(scale=7)),
        saturation_packet(rng, "sat_prior_mixed_4x3_e2", 3, [1, 5, 0], 2,
                          settings_word(extrinsic=True, scale=7)),
    ]
    for packet in packets[-2:]:
        full_scale_priors(rng, packet)
    return packets


# ---------------------------------------------------------------------------
# exact distance ties

def aligned_channel(rng, n_s, mods, g):
    """Columns on distinct antennas whose R has no off-diagonal part.

    The entries keep r * 63 inside the 16-bit t, which is y~ here, with y
    inside its 16 bits on one antenna.
    """
    for attempt in range(5000):
        columns = np.zeros((n_s, 4), dtype=complex)
        antennas = rng.permutation(4)[:n_s]
        for j in range(n_s):
            scale = 4000 if mods[j] < 3 else 24000
            columns[j, antennas[j]] = rng.integers(scale // 2, scale)
        row = bb_model_lib.qr(channel_parts(columns), n_s, mods, *g)
        top = max(int(row["r_diag"][k]) * ((1 << bits_per_axis(row["mods"][k])) - 1)
                  for k in range(n_s))
        if np.all(row["r_off"] == 0) and min(row["r_diag"][:n_s]) > 0 and top < T_MAX // 2:
            return columns, row
    sys.exit("no channel with a diagonal R")


def tie_targets(rng, row, n_s, kind):
    """y~ per row on the midpoint next to an outer point, at the centre, or on a point."""
    targets = np.zeros(8, dtype=np.int64)
    for k in range(n_s):
        top = (1 << bits_per_axis(row["mods"][k])) - 1
        r = int(row["r_diag"][k])
        for axis in range(2):
            pick = kind if kind != "mixed" else ("outer", "centre", "point")[rng.integers(0, 3)]
            sign = 1 if rng.integers(0, 2) else -1
            if pick == "outer":
                multiple = sign * (top - 1)
            elif pick == "centre":
                multiple = 0
            else:
                multiple = sign * top
            targets[2 * k + axis] = r * multiple
    return targets


def solve_vector(row, targets, n_s, g):
    """A vector whose y~ hits the targets exactly, by a local search from the solved y."""
    y = np.zeros(4, dtype=complex)
    antenna_of = {k: int(np.argmax(np.abs(row["qh"][k]))) for k in range(n_s)}
    antennas = [antenna_of[k] for k in range(n_s)]
    wanted = np.array([complex(targets[2 * k], targets[2 * k + 1]) for k in range(n_s)])
    start = np.linalg.solve(row["qh"][:n_s][:, antennas], 32768.0 * wanted)
    y[antennas] = np.round(start.real) + 1j * np.round(start.imag)
    for sweep in range(60):
        ytil = rotate(row, y, g)
        wrong = [rho for rho in range(2 * n_s) if ytil[rho] != targets[rho]]
        if not wrong:
            if np.abs(y.real).max() > 32767 or np.abs(y.imag).max() > 32767:
                return None
            return y
        for rho in wrong:
            k, axis = divmod(rho, 2)
            step = np.sign(targets[rho] - ytil[rho])
            if axis == 0:
                y[antenna_of[k]] += step
            else:
                y[antenna_of[k]] += 1j * step
    return None


def ties_packet(rng, name, n_s, mods, g, settings, n_sc=8):
    packet = Packet(name, n_s, mods, g, settings, 2)
    kinds = ["outer", "centre", "mixed", "point"]
    rows = []
    for sc in range(n_sc):
        columns, row = aligned_channel(rng, n_s, mods, g)
        kind = kinds[sc % len(kinds)]
        packet.add_channel(columns, f"diagonal R, vectors on {kind} ties")
        rows.append((row, kind))
    for sym in range(packet.n_sym):
        for sc, (row, kind) in enumerate(rows):
            for attempt in range(50):
                targets = tie_targets(rng, row, n_s, kind)
                y = solve_vector(row, targets, n_s, g)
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
            ties_packet(rng, f"ties_4096_4x1_{norm}", 1, [5], G_EXACT[0],
                        settings_word(linf=linf)),
            ties_packet(rng, f"ties_4096_4x4_{norm}", 4, [5, 5, 5, 5], G_EXACT[1],
                        settings_word(linf=linf, shift=0)),
            ties_packet(rng, f"ties_4096_qpsk_4x2_{norm}", 2, [5, 0], G_EXACT[0],
                        settings_word(linf=linf)),
            ties_packet(rng, f"ties_4096_mixed_4x3_{norm}", 3, [2, 5, 4], G_EXACT[1],
                        settings_word(linf=linf, shift=1)),
        ]
    return packets


# ---------------------------------------------------------------------------
# QPSK and 4096-QAM users on eight antennas at the highest accuracy SNR

def rx8_mixed_packet(rng, name, mods, snr_db, settings, n_sc=64, n_sym=2):
    """i.i.d. Rayleigh subcarriers as the accuracy test draws them, n_sym vectors each."""
    channel = bb_gen.rayleigh("fixed_point", n_sc, mods, snr_db, n_antennas=8, rng=rng)
    g = (channel["g"], channel["g_exp"])
    packet = Packet(name, len(mods), mods, g, settings, n_sym, 8)
    for sc in range(n_sc):
        h = channel["h"][sc, :len(mods)]
        packet.add_channel(h[..., 0] + 1j * h[..., 1], "Rayleigh")

    # every R part inside sat21 and every scaled part inside sat20
    fields = bb_qr_fixed.sorted_qr(channel["h"], mods, *g)
    limit = 1 << (bb_qr_fixed.R_W - 1)
    assert np.abs(fields["r_diag_raw"]).max() < limit and np.abs(fields["r_off_raw"]).max() < limit
    _, scaled_raw = bb_qr_fixed.scale(channel["h"], mods, *g)
    assert np.abs(scaled_raw).max() < 1 << (bb_qr_fixed.A_W - 1)

    scale = np.array([bb_gen.NORM[m] for m in mods]) / 65536.0
    for sym in range(n_sym):
        points, _ = bb_gen.random_symbols(rng, n_sc, mods)
        noise = channel["sigma"] * (rng.standard_normal((n_sc, 8))
                                    + 1j * rng.standard_normal((n_sc, 8))) / np.sqrt(2)
        h = bb_gen.complex_of(channel["h"][:, :len(mods)]) / 32768.0
        y = bb_gen.quantize(np.einsum("vsa,vs->va", h, points * scale) + noise)
        for sc in range(n_sc):
            packet.vectors[(sym, sc)] = y[sc, :, 0] + 1j * y[sc, :, 1]
    return packet


def rx8_mixed(rng):
    return [
        rx8_mixed_packet(rng, "qpsk_4096_8x4_50db", [0, 5, 0, 5], 50.0, settings_word()),
        rx8_mixed_packet(rng, "qpsk_4096_8x4_50db_linf", [5, 0, 5, 0], 50.0,
                         settings_word(linf=True)),
    ]


CASES = {
    "qam4096_saturation": saturation,
    "qam4096_ties": ties,
    "qam4096_rx8_mixed": rx8_mixed,
}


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
            out.write(f"# {name} packets from dv/py/bb_corner_qam4096.py, seed {name} "
                      f"({SEEDS[name]})\n")
            if "rx8" in name:
                out.write(HEADER_RX8)
            else:
                out.write("# packet name n_sc n_sym n_s mod0..mod3 g g_exp settings, then h sc\n"
                          "# column and y symbol sc with re im per antenna, a symbol sc with 48\n"
                          "# a-priori LLRs\n")
            for packet in packets:
                packet.write(out)
        print(f"{path}: " + ", ".join(f"{p.name} ({len(p.channels)} sc)" for p in packets))


if __name__ == "__main__":
    main()
