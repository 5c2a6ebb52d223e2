#!/usr/bin/env python3
"""MMSE corner-case packets for the top-level tests, written to dv/tests/cases/.

The channels are built from the integer scaling and the sort key alone, so
nothing here depends on a QR model. Each packet notes the sorted order that
the key gives, and the testbench checks the rows against the same rule.
"""
import argparse
import math
import os
import sys

import numpy as np

import bb_model_lib
from bb_corner_cases import (Packet, matched_pair, noise_scale, random_priors,
                             rayleigh_columns, scaled, settings_word)
from bb_gen import column_gain

SEEDS = {
    "mmse_ties": 307,
    "mmse_zero_column": 311,
    "mmse_rank_deficient": 313,
}

# regularization d^2 at the norm's scale (20 fraction bits), per modulation code
D2 = [524289, 104855, 24964, 6167, 1538, 384]
QPSK, QAM16, QAM64, QAM256, QAM1024, QAM4096 = range(6)

# norm_16 - norm_QPSK at which the two keys are equal
TIE = D2[QPSK] - D2[QAM16]
assert TIE == 419434

PART_MAX = (1 << 19) - 1

HEADER = ("# packet name n_sc n_sym n_s mod0..mod3 g g_exp settings n_rx qr_mode, then h sc\n"
          "# column and y symbol sc with re im per antenna (n_rx antennas), a symbol sc\n"
          "# with 48 a-priori LLRs\n")


def norm(column, mod, g):
    """Exact sum of the squares of the scaled parts of one column."""
    a = scaled([np.asarray(column)], [mod], g)[0]
    return int(sum(int(v.real) ** 2 + int(v.imag) ** 2 for v in a))


def keys(columns, mods, g, mmse=True):
    return [norm(c, m, g) + (D2[m] if mmse else 0) for c, m in zip(columns, mods)]


def sorted_users(columns, mods, g, mmse=True):
    """perm: ascending key, lower user column first on a tie."""
    key = keys(columns, mods, g, mmse)
    return sorted(range(len(columns)), key=lambda j: (key[j], j))


def scale_shift(mod, g):
    gc, extra = column_gain(g[0], mod)
    return gc, 13 + extra - g[1]


def reachable(mod, g, limit):
    """Non-negative scaled parts up to limit that some int16 h gives, with the smallest such h."""
    gc, shift = scale_shift(mod, g)
    h = np.arange(0, 32768, dtype=np.int64)
    a = np.minimum((h * gc + (1 << (shift - 1))) >> shift, PART_MAX)
    values, first = np.unique(a, return_index=True)
    keep = values <= limit
    return values[keep], h[first[keep]]


def three_squares(rng, total, values):
    """x, y, z of values with x^2 + y^2 + z^2 = total, or None."""
    squares = values * values  # ascending, as values are
    for x in rng.permutation(len(values))[:4000]:
        rest = total - int(squares[x])
        if rest < 0:
            continue
        wanted = rest - squares[squares <= rest]
        z = np.minimum(np.searchsorted(squares, wanted), len(squares) - 1)
        hits = np.nonzero(squares[z] == wanted)[0]
        if hits.size:
            y = int(hits[rng.integers(0, hits.size)])
            return x, y, int(z[y])
    return None


def column_with_norm(rng, mod, g, target, n_rx):
    """A column whose norm at mod and g is exactly target.

    A Rayleigh column is scaled to about the target, and its three largest
    real parts are then replaced by non-negative values that some h reaches
    and whose squares make up the rest exactly.
    """
    gc, shift = scale_shift(mod, g)
    for attempt in range(50):
        column = rayleigh_columns(rng, 1, n_rx=n_rx)[0]
        column = np.round(column * math.sqrt(target / max(norm(column, mod, g), 1)))
        if np.abs(column.real).max() > 32767 or np.abs(column.imag).max() > 32767:
            continue
        parts = np.concatenate([column.real, column.imag]).astype(np.int64)
        free = np.argsort(-np.abs(parts))[:3]
        parts[free] = 0
        fixed = parts[:n_rx] + 1j * parts[n_rx:]
        rest = target - norm(fixed, mod, g)
        if rest <= 0:
            continue
        values, first_h = reachable(mod, g, math.isqrt(rest))
        found = three_squares(rng, rest, values)
        if found is None:
            continue
        for index, k in zip(free, found):
            parts[index] = first_h[k]
        column = parts[:n_rx] + 1j * parts[n_rx:]
        assert norm(column, mod, g) == target
        return column
    sys.exit(f"no column of norm {target} at modulation {mod}")


def add_users(packet, sc_columns, note, mmse=True):
    """Add one subcarrier and note the order the key gives."""
    perm = sorted_users(sc_columns, packet.mods[:packet.n_s], packet.g, mmse)
    key = keys(sc_columns, packet.mods[:packet.n_s], packet.g, mmse)
    packet.add_channel(np.array(sc_columns), f"{note}, keys {key}, sorted {perm}")
    return perm


def fill_vectors(rng, packet):
    for sym in range(packet.n_sym):
        for sc in range(len(packet.channels)):
            packet.vectors[(sym, sc)] = packet.received(rng, sc)


# ---------------------------------------------------------------------------
# a QPSK and a 16-QAM column whose keys tie, and one LSB either way

def ties_packet(rng, name, mods, snr_db, settings, n_rx=4, mmse=True, repeats=2):
    n_s = len(mods)
    g = noise_scale(snr_db)
    packet = Packet(name, n_s, mods, g, settings, 1, n_rx, mmse)
    qpsk = mods.index(QPSK)
    qam16 = mods.index(QAM16)
    for repeat in range(repeats):
        for delta in (0, 1, -1):
            columns = list(rayleigh_columns(rng, n_s, n_rx=n_rx))
            columns[qam16] = column_with_norm(rng, QAM16, g, norm(columns[qpsk], QPSK, g) + TIE
                                              + delta, n_rx)
            key = keys(columns, mods, g)
            assert key[qam16] - key[qpsk] == delta
            perm = add_users(packet, columns,
                             f"16-QAM norm exceeds QPSK norm by {TIE} {delta:+d}", mmse)
            # the tie rule itself: the lower user column first on equal keys
            if not mmse:
                first = qpsk
            elif delta == 0:
                first = min(qpsk, qam16)
            else:
                first = qpsk if delta > 0 else qam16
            assert perm.index(first) < perm.index(qpsk + qam16 - first)
    fill_vectors(rng, packet)
    return packet


def mmse_ties(rng):
    return [
        ties_packet(rng, "tie_4x2_qpsk_first", [QPSK, QAM16], 20.0, settings_word()),
        ties_packet(rng, "tie_4x2_qam16_first", [QAM16, QPSK], 22.0, settings_word(linf=True)),
        ties_packet(rng, "tie_8x2", [QPSK, QAM16], 18.0, settings_word(), n_rx=8),
        ties_packet(rng, "tie_4x4", [QAM64, QAM16, QAM1024, QPSK], 26.0, settings_word(shift=1)),
        ties_packet(rng, "tie_8x4", [QAM16, QAM256, QPSK, QAM4096], 30.0, settings_word(), n_rx=8),
        ties_packet(rng, "tie_8x3_qam16_first", [QAM4096, QAM16, QPSK], 34.0,
                    settings_word(linf=True), n_rx=8),
        # the same construction in zero-forcing mode, where the norms alone decide
        ties_packet(rng, "tie_4x2_zero_forcing", [QAM16, QPSK], 22.0, settings_word(), mmse=False,
                    repeats=1),
    ]


# ---------------------------------------------------------------------------
# a zero column at each sorted position

def weak_column(rng, mod, g, below, n_rx):
    """A column whose key at mod stays below the given key by a margin."""
    room = below - D2[mod]
    assert room > 2000, f"no room for a weak column of modulation {mod} below {below}"
    target = int(rng.uniform(0.2, 0.8) * room)
    return column_with_norm(rng, mod, g, target, n_rx)


def strong_column(rng, mod, g, above, n_rx):
    for attempt in range(50):
        column = rayleigh_columns(rng, 1, n_rx=n_rx)[0]
        if norm(column, mod, g) + D2[mod] > above + 2000:
            return column
    sys.exit(f"no strong column at modulation {mod}")


def zero_packet(rng, name, mods, zero_user, snr_db, settings, n_rx=4, n_sym=2):
    """Subcarrier p has the zero column at sorted position p. Every other
    column is denser than the zero one, so it can be made weak enough to
    sort below it."""
    n_s = len(mods)
    g = noise_scale(snr_db)
    packet = Packet(name, n_s, mods, g, settings, n_sym, n_rx, True)
    zero_key = D2[mods[zero_user]]
    others = [j for j in range(n_s) if j != zero_user]
    assert all(D2[mods[j]] < zero_key for j in others)
    for position in range(n_s):
        for repeat in range(2):
            weak = set(rng.choice(others, position, replace=False).tolist()) if position else set()
            columns = []
            for j in range(n_s):
                if j == zero_user:
                    columns.append(np.zeros(n_rx, dtype=complex))
                elif j in weak:
                    columns.append(weak_column(rng, mods[j], g, zero_key, n_rx))
                else:
                    columns.append(strong_column(rng, mods[j], g, zero_key, n_rx))
            perm = add_users(packet, columns,
                             f"zero column in user {zero_user}, weak users {sorted(weak)}")
            assert perm[position] == zero_user, f"{name}: perm {perm}, position {position}"

    # several zero columns at once, which the table of d^2 alone orders
    for count in range(2, n_s + 1):
        users = sorted(rng.choice(n_s, count, replace=False).tolist())
        columns = [np.zeros(n_rx, dtype=complex) if j in users
                   else strong_column(rng, mods[j], g, max(D2), n_rx) for j in range(n_s)]
        add_users(packet, columns, "zero columns in users " + " ".join(map(str, users)))
    fill_vectors(rng, packet)
    return packet


def mmse_zero_column(rng):
    packets = [
        # a zero QPSK stream above weak 1024-QAM, 256-QAM and 4096-QAM streams
        zero_packet(rng, "zero_qpsk_4x4", [QPSK, QAM1024, QAM256, QAM4096], 0, 24.0,
                    settings_word()),
        zero_packet(rng, "zero_qpsk_8x4", [QAM1024, QAM64, QPSK, QAM4096], 2, 26.0,
                    settings_word(linf=True), n_rx=8),
        zero_packet(rng, "zero_16qam_8x3", [QAM256, QAM16, QAM1024], 1, 30.0,
                    settings_word(shift=1), n_rx=8),
        zero_packet(rng, "zero_64qam_4x2", [QAM64, QAM4096], 0, 36.0, settings_word()),
        # a zero stream takes no a-priori metric and gives zero LLRs, extrinsic too
        zero_packet(rng, "zero_prior_8x4", [QAM16, QPSK, QAM64, QAM256], 1, 24.0,
                    settings_word(extrinsic=True, scale=1), n_rx=8, n_sym=1),
    ]
    random_priors(rng, packets[-1])
    return packets


# ---------------------------------------------------------------------------
# rank-deficient channels, which MMSE detects with positive diagonals

def rank_packet(rng, name, mods, snr_db, settings, n_rx=4):
    n_s = len(mods)
    g = noise_scale(snr_db)
    packet = Packet(name, n_s, mods, g, settings, 2, n_rx, True)
    draw = lambda: list(rayleigh_columns(rng, n_s, n_rx=n_rx))

    columns = draw()
    columns[3] = columns[1].copy()
    add_users(packet, columns, "user 3 = user 1")
    columns = draw()
    columns[2] = columns[0] + 1j * columns[1]
    add_users(packet, columns, "user 2 = user 0 + j user 1")
    columns = draw()
    for j in range(1, n_s):
        columns[j] = columns[0] * (1 - 2 * (j % 2))
    add_users(packet, columns, "rank one: every user = +-user 0")
    while True:
        columns = draw()
        columns[3] = columns[0] - 1j * columns[2]
        if max(np.abs(columns[3].real).max(), np.abs(columns[3].imag).max()) <= 32767:
            break
    add_users(packet, columns, "user 3 = user 0 - j user 2")
    if n_rx == 8:
        columns = draw()
        for j in range(n_s):
            columns[j][4:] = 0
        columns[1] = columns[0] * 1j
        add_users(packet, columns, "antennas 0 to 3 alone, user 1 = j user 0")

    # two users equal after scaling, at the first two pairs of modulations
    # for which such columns exist (few do at eight antennas)
    matched = 0
    for lower in range(n_s):
        for higher in range(lower + 1, n_s):
            if matched == 2:
                break
            for attempt in range(20):
                columns = draw()
                pair = matched_pair(columns[lower], mods[lower], mods[higher], packet.g)
                if pair is not None:
                    columns[lower], columns[higher] = pair
                    add_users(packet, columns, f"user {higher} equals user {lower} after scaling")
                    matched += 1
                    break
    if matched < 2:
        sys.exit(f"{name}: fewer than two matched pairs")

    # deficient in H or, for the matched pairs, in the scaled columns
    for sc, channel in enumerate(packet.channels):
        ranks = [np.linalg.matrix_rank(np.asarray(m).T, tol=1e-6 * np.abs(m).max())
                 for m in (channel, scaled(list(channel), mods, packet.g))]
        assert min(ranks) < n_s, f"{name} sc {sc} has full rank"
    fill_vectors(rng, packet)
    return packet


def mmse_rank_deficient(rng):
    return [
        rank_packet(rng, "rank_mmse_4x4", [QAM16, QAM64, QPSK, QAM256], 26.0, settings_word()),
        rank_packet(rng, "rank_mmse_8x4", [QAM1024, QPSK, QAM16, QAM4096], 30.0,
                    settings_word(linf=True), n_rx=8),
        rank_packet(rng, "rank_mmse_4x4_4096", [QAM4096] * 4, 44.0, settings_word(shift=1)),
        rank_packet(rng, "rank_mmse_8x4_qpsk", [QPSK] * 4, 16.0, settings_word(), n_rx=8),
    ]


CASES = {
    "mmse_ties": mmse_ties,
    "mmse_zero_column": mmse_zero_column,
    "mmse_rank_deficient": mmse_rank_deficient,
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
            out.write(f"# {name} packets from dv/py/bb_corner_mmse.py, seed {name} "
                      f"({SEEDS[name]})\n")
            out.write(HEADER)
            for packet in packets:
                packet.write(out)
        print(f"{path}: " + ", ".join(f"{p.name} ({len(p.channels)} sc)" for p in packets))


if __name__ == "__main__":
    main()
