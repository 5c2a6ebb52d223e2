#!/usr/bin/env python3
"""Bit error rates of the C++ model, the float K-best and ML on i.i.d. Rayleigh 4x4 16-QAM."""
import argparse

import numpy as np

import bb_gen
import bb_kbest_float
import bb_model_lib


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--snr", type=float, nargs="+", default=[12.0, 16.0, 20.0, 24.0])
    parser.add_argument("--vectors", type=int, default=500)
    parser.add_argument("--ml-vectors", type=int, default=50)
    parser.add_argument("--mmse", action="store_true",
                        help="MMSE QR in the model and the float K-best, zero-forcing float beside them")
    args = parser.parse_args()

    mods = [1, 1, 1, 1]
    slots = [bb_kbest_float.SLOTS_PER_STREAM * u + b for u in range(4) for b in range(4)]
    print(f"{'QR':>4} {'SNR dB':>7} {'model BER':>10} {'float BER':>10} {'ML BER':>10} {'model vs float':>15}"
          + (f" {'ZF float BER':>12}" if args.mmse else ""))
    for snr in args.snr:
        data = bb_gen.rayleigh("accuracy", args.vectors, mods, snr, mmse=args.mmse)
        sent = np.concatenate(data["bits"], axis=1)
        llr = bb_model_lib.detect(data["h"], data["y"], 4, mods, data["g"], g_exp=data["g_exp"],
                                  mmse=args.mmse).astype(int)
        model_bits = (llr[:, slots] < 0).astype(int)
        float_bits = np.zeros_like(model_bits)
        zf_bits = np.zeros_like(model_bits)
        ml_errors = 0
        for v in range(args.vectors):
            float_llr = bb_kbest_float.detect(data["h"][v], data["y"][v], 4, mods, data["g"],
                                              g_exp=data["g_exp"], mmse=args.mmse)
            float_bits[v] = float_llr[slots] < 0
            if args.mmse:
                zf_llr = bb_kbest_float.detect(data["h"][v], data["y"][v], 4, mods, data["g"],
                                               g_exp=data["g_exp"])
                zf_bits[v] = zf_llr[slots] < 0
            if v < args.ml_vectors:
                ml = bb_kbest_float.ml_llrs(data["h"][v], data["y"][v], 4, mods, data["g"],
                                            data["g_exp"])
                ml_errors += int(np.sum((ml[slots] < 0).astype(int) != sent[v]))
        total = sent.size
        print(f"{'MMSE' if args.mmse else 'ZF':>4} {snr:7.1f} {np.sum(model_bits != sent) / total:10.5f} "
              f"{np.sum(float_bits != sent) / total:10.5f} "
              f"{ml_errors / (args.ml_vectors * 16):10.5f} "
              f"{np.sum(model_bits != float_bits) / total:15.5f}"
              + (f" {np.sum(zf_bits != sent) / total:12.5f}" if args.mmse else ""))


if __name__ == "__main__":
    main()
