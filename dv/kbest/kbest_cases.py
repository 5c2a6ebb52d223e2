#!/usr/bin/env python3
"""Writes K-best engine stimulus and brute-force expected lists for the engine testbench."""
import argparse
import json
import random

LEVELS = 8
OFF_INDEX = {(0, 1): 0, (0, 2): 1, (0, 3): 2, (1, 2): 3, (1, 3): 4, (2, 3): 5}


def sat(x, bits):
    lo, hi = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return max(lo, min(hi, x))


def usat20(x):
    return max(0, min((1 << 20) - 1, x))


def bits_per_axis(mod):
    return mod + 1 if mod < 4 else 5


def prior_cost(s, m, llrs):
    p = (s + (1 << m) - 1) // 2
    gray = p ^ (p >> 1)
    cost = 0
    for i in range(m):
        bit = (gray >> (m - 1 - i)) & 1
        if bit == 1 and llrs[i] > 0:
            cost += llrs[i]
        if bit == 0 and llrs[i] < 0:
            cost -= llrs[i]
    return cost


def search(vec, k_best, window):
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
            if vec["zero_diag"][k]:
                children = [1]
            else:
                lattice = list(range(-(points - 1), points, 2))
                lattice.sort(key=lambda s: (abs(b - r * s), s))
                children = lattice[:min(points, window)]
            for s in children:
                e = b - r * s
                q = min(abs(e), 65535)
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
                    b[2 * j] = sat(b[2 * j] - re * s, 18)
                    b[2 * j + 1] = sat(b[2 * j + 1] - im * s, 18)
                else:
                    b[2 * j] = sat(b[2 * j] + im * s, 18)
                    b[2 * j + 1] = sat(b[2 * j + 1] - re * s, 18)
            new.append(dict(c=c, a=a, b=b))
            rec.append((pos, (s + points - 1) // 2))
        survivors = new
        records.append(rec)
    return records, survivors


def make_vector(rng, sc):
    mods = list(sc["mods"])
    n_streams = sc["streams"]
    snr = sc["snr"]
    r_diag = [0] * 4
    r_off = [(0, 0)] * 6
    for k in range(n_streams):
        if snr == "wild":
            r_diag[k] = rng.choice([rng.randint(0, 32767), rng.randint(1, 300), 32767])
        elif snr == "ties":
            r_diag[k] = rng.choice([256, 512, 128])
        else:
            base = {"low": 600, "mid": 1500, "high": 4000}[snr]
            r_diag[k] = rng.randint(base // 2, base * 2)
    if sc.get("zero"):
        r_diag[rng.randrange(n_streams)] = 0
    for (j, k), idx in OFF_INDEX.items():
        if k < n_streams:
            if snr == "wild":
                r_off[idx] = (rng.randint(-32768, 32767), rng.randint(-32768, 32767))
            elif snr == "ties":
                r_off[idx] = (rng.choice([-256, 0, 256]), rng.choice([-128, 0, 128]))
            else:
                span = r_diag[k] // 2 + 1
                r_off[idx] = (rng.randint(-span, span), rng.randint(-span, span))
    zero_diag = [1 if (k < n_streams and r_diag[k] == 0) else 0 for k in range(4)]
    # transmitted points and received residuals
    ytil = [0] * 8
    for k in range(n_streams):
        m = bits_per_axis(mods[k])
        for axis in range(2):
            s = rng.randrange(-(1 << m) + 1, 1 << m, 2)
            row = 2 * k + axis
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
        if snr == "wild":
            ytil[row] = rng.choice([rng.randint(-131072, 131071), ytil[row] + rng.randint(-5000, 5000)])
        elif snr != "ties":
            ytil[row] += int(rng.gauss(0, 256))
        ytil[row] = sat(ytil[row], 18) if row < 2 * n_streams else 0
    if sc["prior"]:
        level_prior = [[rng.randint(-128, 127) if rng.random() < 0.7 else 0 for _ in range(5)]
                       for _ in range(8)]
    else:
        level_prior = [[0] * 5 for _ in range(8)]
    return dict(ytil=ytil, r_diag=r_diag, r_off=r_off, mods=mods, zero_diag=zero_diag,
                n_streams=n_streams, level_prior=level_prior, linf=sc["linf"],
                scale=rng.randint(0, 7) if sc["prior"] else 2)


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
    for sc in spec["scenarios"]:
        for _ in range(sc["count"]):
            vec = make_vector(rng, sc)
            records, leaf = search(vec, k_best, window)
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
    with open(args.out, "w") as f:
        f.write("# generated by dv/kbest/kbest_cases.py\n")
        f.write(f"{k_best} {window} {count}\n")
        f.write("\n".join(lines) + "\n")
    print(f"{count} vectors at K = {k_best}, window {window} written to {args.out}")


if __name__ == "__main__":
    main()
