#!/usr/bin/env python3
"""Writes K-best engine stimulus and brute-force expected lists for the engine testbench."""
import argparse
import collections
import json
import random

LEVELS = 8
BITS_AXIS = 6  # bits per axis of the widest modulation, code 5
RES_W = 22  # residual width, 10 fraction bits
R_W = 21  # R entry width
ONE = 1 << 10  # one noise standard deviation in residual units
# cases that the scenarios must reach, or the file is not written
TALLY = ("4096-QAM midpoint next to an outer point", "4096-QAM midpoint at the centre",
         "4096-QAM search turned by a contrary prior", "diagonal R at 2^19 or above",
         "off-diagonal R beyond +-2^19")
OFF_INDEX = {(0, 1): 0, (0, 2): 1, (0, 3): 2, (1, 2): 3, (1, 3): 4, (2, 3): 5}


def sat(x, bits):
    lo, hi = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return max(lo, min(hi, x))


def usat20(x):
    return max(0, min((1 << 20) - 1, x))


def bits_per_axis(mod):
    return mod + 1 if mod < BITS_AXIS - 1 else BITS_AXIS


def gray_label(s, m):
    p = (s + (1 << m) - 1) // 2
    return p ^ (p >> 1)


def prior_cost(s, m, llrs):
    gray = gray_label(s, m)
    cost = 0
    for i in range(m):
        bit = (gray >> (m - 1 - i)) & 1
        if bit == 1 and llrs[i] > 0:
            cost += llrs[i]
        if bit == 0 and llrs[i] < 0:
            cost -= llrs[i]
    return cost


def search(vec, k_best, window, tally=None):
    """Returns the per-level records of the valid survivors and the leaf list."""
    survivors = [dict(c=0, a=0, b=list(vec["ytil"]))]
    records = []
    for stage in range(1, LEVELS + 1):
        rho = LEVELS - stage
        k, axis = rho // 2, rho % 2
        if k >= vec["n_streams"]:
            records.append([(n, 0) for n in range(len(survivors))])
            continue
        m = bits_per_axis(vec["mods"][k])
        points = 1 << m
        r = vec["r_diag"][k]
        llrs = vec["level_prior"][rho]
        cands = []
        for pos, par in enumerate(survivors):
            b = par["b"][rho]
            if tally is not None and m == BITS_AXIS and r > 0 and b % r == 0:
                if abs(b // r) == points - 2:
                    tally["4096-QAM midpoint next to an outer point"] += 1
                if b == 0:
                    tally["4096-QAM midpoint at the centre"] += 1
            if vec["zero_diag"][k]:
                children = [1]
            else:
                lattice = list(range(-(points - 1), points, 2))
                lattice.sort(key=lambda s: (abs(b - r * s), s))
                children = lattice[:min(points, window)]
            for s in children:
                e = b - r * s
                q = min(abs(e) >> 2, 65535)
                dc = (q * q) >> 12
                c = max(par["c"], dc) if vec["linf"] else usat20(par["c"] + dc)
                pi = 0 if vec["zero_diag"][k] else prior_cost(s, m, llrs)
                a = usat20(par["a"] + (pi << vec["scale"]))
                cands.append((usat20(c + a), pos, s, c, a))
        cands.sort(key=lambda x: x[0])  # stable, so list order breaks ties
        cands = cands[:k_best]
        new = []
        rec = []
        for key, pos, s, c, a in cands:
            b = list(survivors[pos]["b"])
            for j in range(k):
                re, im = vec["r_off"][OFF_INDEX[(j, k)]]
                if axis == 0:
                    b[2 * j] = sat(b[2 * j] - re * s, RES_W)
                    b[2 * j + 1] = sat(b[2 * j + 1] - im * s, RES_W)
                else:
                    b[2 * j] = sat(b[2 * j] + im * s, RES_W)
                    b[2 * j + 1] = sat(b[2 * j + 1] - re * s, RES_W)
            new.append(dict(c=c, a=a, b=b))
            rec.append((pos, (s + points - 1) // 2))
        survivors = new
        records.append(rec)
    return records, survivors


def make_vector(rng, sc):
    mods = list(sc["mods"])
    n_streams = sc["streams"]
    snr = sc["snr"]
    r_max = (1 << (R_W - 1)) - 1
    r_diag = [0] * 4
    r_off = [(0, 0)] * 6
    for k in range(n_streams):
        if snr == "wild":
            r_diag[k] = rng.choice([rng.randint(0, r_max), rng.randint(1, 1200), r_max])
        elif snr == "ties":
            r_diag[k] = rng.choice([1024, 2048, 512])
        elif snr == "midpoints":
            r_diag[k] = rng.choice([512, 1024, 2048, 4096])
        elif snr == "wide":
            r_diag[k] = rng.randint(1 << (R_W - 2), r_max)
        else:
            base = {"low": 2400, "mid": 6000, "high": 16000}[snr]
            r_diag[k] = rng.randint(base // 2, base * 2)
    if sc.get("zero"):
        r_diag[rng.randrange(n_streams)] = 0
    for (j, k), idx in OFF_INDEX.items():
        if k < n_streams:
            if snr == "wild":
                r_off[idx] = (rng.randint(-r_max - 1, r_max), rng.randint(-r_max - 1, r_max))
            elif snr == "wide":
                # the top magnitudes of a 21-bit entry, either sign
                r_off[idx] = tuple(rng.choice([1, -1]) * rng.randint(1 << (R_W - 2), r_max)
                                   for _ in range(2))
            elif snr == "ties":
                r_off[idx] = (rng.choice([-1024, 0, 1024]), rng.choice([-512, 0, 512]))
            elif snr == "midpoints":
                # even multiples of the row's own r keep b / r an even integer
                r_off[idx] = (2 * r_diag[j] * rng.randint(-2, 2), 2 * r_diag[j] * rng.randint(-2, 2))
            else:
                span = r_diag[k] // 2 + 1
                r_off[idx] = (rng.randint(-span, span), rng.randint(-span, span))
    zero_diag = [1 if (k < n_streams and r_diag[k] == 0) else 0 for k in range(4)]
    # transmitted points and received residuals
    ytil = [0] * 8
    sent = [1] * 8
    for k in range(n_streams):
        m = bits_per_axis(mods[k])
        for axis in range(2):
            s = rng.randrange(-(1 << m) + 1, 1 << m, 2)
            row = 2 * k + axis
            sent[row] = s
            ytil[row] += r_diag[k] * s
            for j in range(k):
                re, im = r_off[OFF_INDEX[(j, k)]]
                if axis == 0:
                    ytil[2 * j] += re * s
                    ytil[2 * j + 1] += im * s
                else:
                    ytil[2 * j] -= im * s
                    ytil[2 * j + 1] += re * s
    for row in range(8):
        k = row // 2
        if snr == "wild":
            ytil[row] = rng.choice([rng.randint(-(1 << (RES_W - 1)), (1 << (RES_W - 1)) - 1),
                                    ytil[row] + rng.randint(-20000, 20000)])
        elif snr == "midpoints":
            # midpoints next to the outer points, at the centre, and beyond the outer points
            top = (1 << bits_per_axis(mods[k])) - 1
            ytil[row] = r_diag[k] * rng.choice([top - 1, -(top - 1), 0, top + 1, -(top + 1),
                                                 2, -2, rng.randrange(-top - 1, top + 2, 2)])
        elif snr != "ties":
            ytil[row] += int(rng.gauss(0, ONE))
        ytil[row] = sat(ytil[row], RES_W) if row < 2 * n_streams else 0
    if sc["prior"] == "contrary":
        # every known bit of the sent point is called wrong with full confidence
        level_prior = []
        for row in range(8):
            m = bits_per_axis(mods[row // 2])
            label = gray_label(sent[row], m)
            llrs = []
            for i in range(BITS_AXIS):
                bit = (label >> (m - 1 - i)) & 1 if i < m else rng.randint(0, 1)
                llrs.append(rng.choice([120, 127]) if bit else rng.choice([-128, -127, -100]))
            level_prior.append(llrs)
    elif sc["prior"]:
        level_prior = [[rng.randint(-128, 127) if rng.random() < 0.7 else 0 for _ in range(BITS_AXIS)]
                       for _ in range(8)]
    else:
        level_prior = [[0] * BITS_AXIS for _ in range(8)]
    if sc["prior"] == "contrary":
        scale = rng.choice([5, 6, 7])
    else:
        scale = rng.randint(0, 7) if sc["prior"] else 2
    return dict(ytil=ytil, r_diag=r_diag, r_off=r_off, mods=mods, zero_diag=zero_diag,
                n_streams=n_streams, level_prior=level_prior, linf=sc["linf"], scale=scale)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", help="scenario file (JSON)")
    parser.add_argument("out", help="stimulus and expected lists for the testbench")
    parser.add_argument("--k", type=int, default=16, help="survivors per level")
    parser.add_argument("--window", type=int, default=16, help="Schnorr-Euchner children per parent")
    args = parser.parse_args()
    k_best, window = args.k, args.window
    if k_best < 1 or not 1 <= window <= k_best:
        parser.error(f"window {window} must be from 1 to K = {k_best}")
    with open(args.cases) as f:
        spec = json.load(f)
    rng = random.Random(spec["seed"])
    lines = []
    count = 0
    tally = collections.Counter({name: 0 for name in TALLY})
    for sc in spec["scenarios"]:
        for _ in range(sc["count"]):
            vec = make_vector(rng, sc)
            if any(r >= 1 << (R_W - 2) for r in vec["r_diag"]):
                tally["diagonal R at 2^19 or above"] += 1
            if any(abs(part) > 1 << (R_W - 2) for entry in vec["r_off"] for part in entry):
                tally["off-diagonal R beyond +-2^19"] += 1
            records, leaf = search(vec, k_best, window, tally)
            if sc["prior"] == "contrary":
                plain = dict(vec, level_prior=[[0] * BITS_AXIS for _ in range(LEVELS)])
                if search(plain, k_best, window)[0] != records:
                    tally["4096-QAM search turned by a contrary prior"] += 1
            words = list(vec["ytil"]) + vec["r_diag"]
            for re, im in vec["r_off"]:
                words += [re, im]
            words += vec["mods"] + vec["zero_diag"] + [vec["n_streams"]]
            for row in vec["level_prior"]:
                words += row
            words += [vec["linf"], vec["scale"]]
            for rec in records:
                for n in range(k_best):
                    if n < len(rec):
                        words += [1, rec[n][0], rec[n][1]]
                    else:
                        words += [0, 0, 0]
            for n in range(k_best):
                if n < len(leaf):
                    words += [1, leaf[n]["c"], leaf[n]["a"]]
                else:
                    words += [0, 0, 0]
            lines.append(" ".join(str(w) for w in words))
            count += 1
    for name in TALLY:
        print(f"{tally[name]:6d}  {name}")
    missing = [name for name in TALLY if tally[name] == 0]
    if missing:
        parser.error("the scenarios reach no case of: " + ", ".join(missing))
    with open(args.out, "w") as f:
        f.write("# generated by dv/kbest/kbest_cases.py\n")
        f.write(f"{k_best} {window} {count}\n")
        f.write("\n".join(lines) + "\n")
    print(f"{count} vectors at K = {k_best}, window {window} written to {args.out}")


if __name__ == "__main__":
    main()
