#!/usr/bin/env python3
"""Builds the lane unit cases: survivor records, leaf lists, context and the
LLRs expected from them, computed straight from the LLR rules of the
interface specification."""

import argparse
import random

K = 16
ROWS = 8
LEVELS = 8
STREAMS = 4
BITS_AXIS = 6  # largest modulation, 4096-QAM
SLOTS = 2 * BITS_AXIS
PARENT_W = 4
REC_W = BITS_AXIS + PARENT_W
MODS = 6  # codes 0 (QPSK) to 5 (4096-QAM)
KEY_MAX = (1 << 20) - 1
WORD_HEX = STREAMS * SLOTS * 8 // 4
WORDS_PER_CASE = 27


def bits_axis(mod):
    return min(mod, MODS - 1) + 1


def gray(p):
    return p ^ (p >> 1)


def labels(p_i, p_q, m):
    """Bits b0 .. b(2m-1) of a stream, most significant label bit first."""
    g_i, g_q = gray(p_i), gray(p_q)
    return [(g_i >> (m - 1 - b)) & 1 for b in range(m)] + \
           [(g_q >> (m - 1 - b)) & 1 for b in range(m)]


class Case:
    def __init__(self, name):
        self.name = name
        self.n_streams = 4
        self.mods = [0] * STREAMS  # sorted order
        self.perm = list(range(STREAMS))
        self.zero_diag = [0] * STREAMS
        self.settings = dict(apriori_scale=2, clip=127, llr_shift=2, extrinsic=0, linf=0)
        self.flags = 0  # marker, not_ready, index_err, apriori_err, apriori_used
        self.last = 0
        self.pkt_id = 0
        self.symbol = 0
        self.prior = [0] * (STREAMS * SLOTS)
        self.recs = []  # recs[t-1][i] = (parent, symbol), stage t = 1..8
        self.leaf = []  # (valid, c, a)

    # tree ------------------------------------------------------------------
    def build_tree(self, rng, frozen=None):
        """Random survivor records with the list sizes a real search gives.
        frozen maps a row to a PAM index that every survivor takes there."""
        frozen = frozen or {}
        length = 1
        self.recs = []
        for t in range(1, LEVELS + 1):
            row = LEVELS - t
            k = row // 2
            stage = []
            if row >= 2 * self.n_streams:
                stage = [(i, 0) for i in range(K)]
                new_length = length
            else:
                m = bits_axis(self.mods[k])
                if self.zero_diag[k]:
                    symbols = [1 << (m - 1)]
                elif row in frozen:
                    symbols = [frozen[row]]
                else:
                    symbols = list(range(1 << m))
                children = min(len(symbols), 16)
                pairs = [(parent, s) for parent in range(length)
                         for s in rng.sample(symbols, children)]
                new_length = min(K, len(pairs))
                picked = rng.sample(pairs, new_length)
                stage = picked + [(rng.randrange(K), rng.randrange(1 << BITS_AXIS))
                                  for _ in range(K - new_length)]
            self.recs.append(stage)
            length = new_length
        self.list_length = length

    def build_keys(self, rng, style="random"):
        n = self.list_length
        if style == "saturated":
            keys = sorted([KEY_MAX - 300] + [rng.choice([KEY_MAX, KEY_MAX, rng.randrange(
                KEY_MAX - 300, KEY_MAX)]) for _ in range(n - 1)])
        elif style == "ties":
            base = rng.randrange(1 << 18)
            keys = sorted(base + rng.choice([0, 0, 1, 3, 4]) for _ in range(n))
        elif style == "wide":
            keys = sorted(rng.randrange(1 << 20) for _ in range(n))
        else:
            base = rng.randrange(1 << 16)
            keys = sorted(base + rng.randrange(rng.choice([16, 256, 4096, 1 << 14]))
                          for _ in range(n))
        self.leaf = []
        for key in keys:
            if key == KEY_MAX and rng.random() < 0.7:
                c = rng.randrange(1 << 19, 1 << 20)
                a = rng.randrange(KEY_MAX - c, 1 << 20)
            else:
                c = rng.randrange(key + 1)
                a = key - c
            self.leaf.append((1, c, a))
        for _ in range(K - n):
            self.leaf.append((0, rng.randrange(1 << 20), rng.randrange(1 << 20)))

    # expected LLRs ---------------------------------------------------------
    def paths(self):
        out = []
        for i in range(K):
            path = [0] * ROWS
            pos = i
            for t in range(LEVELS, 0, -1):
                parent, symbol = self.recs[t - 1][pos]
                path[LEVELS - t] = symbol
                pos = parent
            out.append(path)
        return out

    def expected(self):
        llr = [0] * (STREAMS * SLOTS)
        if self.flags & 0b110:  # not ready or index error
            return llr
        keys = [min(c + a, KEY_MAX) for (_, c, a) in self.leaf]
        valid = [v for (v, _, _) in self.leaf]
        paths = self.paths()
        shift = self.settings["llr_shift"]
        for k in range(self.n_streams):
            if self.zero_diag[k]:
                continue
            m = bits_axis(self.mods[k])
            u = self.perm[k]
            bits = [labels(p[2 * k], p[2 * k + 1], m) for p in paths]
            for b in range(2 * m):
                counter = next((i for i in range(1, K)
                                if valid[i] and bits[i][b] != bits[0][b]), None)
                if counter is None:
                    mag = self.settings["clip"]
                else:
                    mag = max(min((keys[counter] - keys[0]) >> shift, 127), 1)
                value = -mag if bits[0][b] else mag
                if self.settings["extrinsic"]:
                    value = max(-127, min(127, value - self.prior[SLOTS * u + b]))
                llr[SLOTS * u + b] = value
        return llr

    # file words ------------------------------------------------------------
    def words(self, index):
        out = []
        for stage in self.recs:
            word = 0
            for i, (parent, symbol) in enumerate(stage):
                word |= ((symbol << PARENT_W) | parent) << (REC_W * i)
            out.append(word)
        for (valid, c, a) in self.leaf:
            out.append(valid | (c << 1) | (a << 21))
        s = self.settings
        settings = s["linf"] | (s["extrinsic"] << 1) | (s["llr_shift"] << 2) | \
            (s["clip"] << 6) | (s["apriori_scale"] << 13)
        meta = index | (self.symbol << 12) | (self.pkt_id << 24) | (self.last << 32) | \
            (self.flags << 33)
        ctx = meta | (settings << 41) | (self.n_streams << 57)
        ctx |= sum(z << k for k, z in enumerate(self.zero_diag)) << 60
        ctx |= sum(m << (3 * k) for k, m in enumerate(self.mods)) << 64
        ctx |= sum(p << (2 * k) for k, p in enumerate(self.perm)) << 76
        out.append(ctx)
        out.append(sum((v & 0xFF) << (8 * j) for j, v in enumerate(self.prior)))
        out.append(sum((v & 0xFF) << (8 * j) for j, v in enumerate(self.expected())))
        assert len(out) == WORDS_PER_CASE
        return out


def random_case(rng, name):
    case = Case(name)
    case.n_streams = rng.randint(1, 4)
    case.mods = [rng.randrange(MODS) for _ in range(STREAMS)]
    head = list(range(case.n_streams))
    rng.shuffle(head)
    case.perm = head + list(range(case.n_streams, STREAMS))
    case.zero_diag = [int(rng.random() < 0.08) for _ in range(STREAMS)]
    case.settings = dict(apriori_scale=rng.randrange(8), clip=rng.choice([127, rng.randrange(128)]),
                         llr_shift=rng.choice([0, 1, 2, 2, 3, 4, rng.randrange(16)]),
                         extrinsic=rng.randrange(2), linf=rng.randrange(2))
    case.flags = rng.choice([0, 0, 0, 0, 0, 0b10000, 0b01000, 0b00010, 0b00100])
    case.last = rng.randrange(2)
    case.pkt_id = rng.randrange(256)
    case.symbol = rng.randrange(4096)
    case.prior = [rng.randrange(-128, 128) for _ in range(STREAMS * SLOTS)]
    case.build_tree(rng)
    case.build_keys(rng, rng.choice(["random", "random", "ties", "wide", "saturated"]))
    return case


def directed_cases(rng):
    cases = []

    case = Case("qpsk_single_stream")
    case.n_streams = 1
    case.perm = [0, 1, 2, 3]
    case.build_tree(rng)
    case.build_keys(rng)
    cases.append(case)

    case = Case("no_counter_hypothesis")
    case.n_streams = 2
    case.mods = [1, 2, 0, 0]
    case.perm = [1, 0, 2, 3]
    case.settings["clip"] = 93
    case.build_tree(rng, frozen={2: 5, 3: 2})
    case.build_keys(rng)
    cases.append(case)

    case = Case("clip_zero")
    case.n_streams = 2
    case.mods = [3, 1, 0, 0]
    case.settings["clip"] = 0
    case.build_tree(rng, frozen={0: 9})
    case.build_keys(rng)
    cases.append(case)

    case = Case("saturated_keys")
    case.mods = [4, 4, 4, 4]
    case.perm = [3, 1, 0, 2]
    case.settings["llr_shift"] = 0
    case.build_tree(rng)
    case.build_keys(rng, "saturated")
    cases.append(case)

    for shift in (0, 15):
        case = Case(f"llr_shift_{shift}")
        case.mods = [2, 0, 3, 1]
        case.perm = [2, 3, 1, 0]
        case.settings["llr_shift"] = shift
        case.build_tree(rng)
        case.build_keys(rng, "wide")
        cases.append(case)

    case = Case("equal_keys_give_one")
    case.mods = [1, 1, 1, 1]
    case.build_tree(rng)
    case.build_keys(rng, "ties")
    cases.append(case)

    for prior in (127, -128, -127):
        case = Case(f"extrinsic_clamp_{prior}")
        case.mods = [4, 2, 1, 0]
        case.perm = [1, 2, 3, 0]
        case.settings.update(extrinsic=1, llr_shift=0, clip=127)
        case.prior = [prior if j % 2 else -prior if prior != -128 else 127 for j in range(STREAMS * SLOTS)]
        case.build_tree(rng)
        case.build_keys(rng, "wide")
        cases.append(case)

    case = Case("zero_diagonal_stream")
    case.mods = [3, 3, 2, 2]
    case.perm = [0, 2, 1, 3]
    case.zero_diag = [0, 1, 0, 0]
    case.settings["extrinsic"] = 1
    case.prior = [rng.randrange(-128, 128) for _ in range(STREAMS * SLOTS)]
    case.build_tree(rng)
    case.build_keys(rng)
    cases.append(case)

    for flag, name in ((0b010, "not_ready"), (0b100, "index_error")):
        case = Case(name)
        case.flags = flag
        case.mods = [2, 2, 2, 2]
        case.prior = [rng.randrange(-128, 128) for _ in range(STREAMS * SLOTS)]
        case.settings["extrinsic"] = 1
        case.build_tree(rng)
        case.build_keys(rng)
        cases.append(case)

    case = Case("three_streams_mixed")
    case.n_streams = 3
    case.mods = [4, 0, 3, 2]
    case.perm = [2, 0, 1, 3]
    case.prior = [rng.randrange(-128, 128) for _ in range(STREAMS * SLOTS)]
    case.build_tree(rng)
    case.build_keys(rng)
    cases.append(case)

    # 4096-QAM: all twelve slots of a stream in use
    case = Case("qam4096_four_streams")
    case.mods = [5, 5, 5, 5]
    case.perm = [2, 0, 3, 1]
    case.build_tree(rng)
    case.build_keys(rng, "wide")
    cases.append(case)

    # rows 0 and 1 held at s = -63 and s = +63, so no survivor disagrees there
    case = Case("qam4096_edge_points")
    case.n_streams = 2
    case.mods = [5, 5, 0, 0]
    case.perm = [1, 0, 2, 3]
    case.settings["clip"] = 77
    case.build_tree(rng, frozen={0: 0, 1: 63})
    case.build_keys(rng)
    cases.append(case)

    case = Case("qam4096_extrinsic")
    case.mods = [5, 0, 5, 3]
    case.perm = [3, 2, 1, 0]
    case.settings.update(extrinsic=1, llr_shift=1)
    case.prior = [rng.randrange(-128, 128) for _ in range(STREAMS * SLOTS)]
    case.build_tree(rng)
    case.build_keys(rng, "wide")
    cases.append(case)

    case = Case("qam4096_three_streams_mixed")
    case.n_streams = 3
    case.mods = [5, 4, 0, 2]
    case.perm = [1, 2, 0, 3]
    case.build_tree(rng)
    case.build_keys(rng)
    cases.append(case)

    case = Case("qam4096_saturated_keys")
    case.mods = [5, 5, 5, 5]
    case.settings["llr_shift"] = 0
    case.build_tree(rng)
    case.build_keys(rng, "saturated")
    cases.append(case)

    case = Case("qam4096_zero_diagonal")
    case.mods = [5, 5, 5, 1]
    case.perm = [0, 3, 1, 2]
    case.zero_diag = [0, 0, 1, 0]
    case.settings["extrinsic"] = 1
    case.prior = [rng.randrange(-128, 128) for _ in range(STREAMS * SLOTS)]
    case.build_tree(rng)
    case.build_keys(rng)
    cases.append(case)
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases/lane_llr_traceback.hex")
    parser.add_argument("--random", type=int, default=300)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    cases = directed_cases(rng)
    cases += [random_case(rng, f"random_{n}") for n in range(args.random)]

    with open(args.out, "w") as out:
        out.write("// Generated by dv/lane_units/gen_lane_cases.py "
                  f"--seed {args.seed} --random {args.random}; do not edit.\n")
        out.write(f"// {len(cases)} cases of {WORDS_PER_CASE} words: records of stages 1-8, "
                  "leaf list, context, a-priori beat, expected LLRs\n")
        out.write(f"{len(cases):0{WORD_HEX}x}\n")
        for index, case in enumerate(cases):
            out.write(f"// case {index}: {case.name}\n")
            for word in case.words(index):
                out.write(f"{word:0{WORD_HEX}x}\n")


if __name__ == "__main__":
    main()
