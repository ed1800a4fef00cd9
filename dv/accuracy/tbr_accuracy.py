#!/usr/bin/env python3
import argparse
import math
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

VER_TARGET = 1e-2
VER_GAP_DB = 0.3
VER_VECTORS = 60000
SIGN_SNR_DB = 24.0
SIGN_THRESHOLD = 0.99
CHUNK = 5000


def run(program, args):
    done = subprocess.run([program] + [str(a) for a in args], capture_output=True, text=True)
    if done.returncode != 0 or not done.stdout.strip():
        raise RuntimeError("%s %s failed: %s" % (program, " ".join(map(str, args)), done.stderr))
    fields = done.stdout.split()
    return {k: float(v) for k, v in (f.split("=") for f in fields[1:])}


def ver_point(pool, program, snr, vectors, seed):
    chunks = [min(CHUNK, vectors - start) for start in range(0, vectors, CHUNK)]
    jobs = [pool.submit(run, program, ["ver", "%.2f" % snr, n, seed * 1000003 + i * 7919 +
                                       int(round(snr * 100))])
            for i, n in enumerate(chunks)]
    total = {"vectors": 0, "model": 0, "ml": 0, "rank": 0, "cap": 0, "extra_rank": 0,
             "extra_missing_cap": 0, "extra_missing": 0, "extra_held": 0}
    for job in jobs:
        result = job.result()
        for key in total:
            total[key] += result[key]
    return total


def crossing(points, key):
    """SNR where the error rate falls through the target.

    log10 of the rate is fitted by a straight line over the points between 3e-3 and 3e-2,
    each weighted by its error count, so that every point of the sweep near the target
    counts and not only the two that bracket it.
    """
    fit = [(snr, p[key] / p["vectors"], p[key]) for snr, p in points.items()
           if p[key] > 0 and 3e-3 <= p[key] / p["vectors"] <= 3e-2]
    above = any(rate >= VER_TARGET for _, rate, _ in fit)
    below = any(rate < VER_TARGET for _, rate, _ in fit)
    if len(fit) < 3 or not (above and below):
        return None
    weight = sum(n for _, _, n in fit)
    mean_x = sum(n * snr for snr, _, n in fit) / weight
    mean_y = sum(n * math.log10(rate) for _, rate, n in fit) / weight
    sxx = sum(n * (snr - mean_x) ** 2 for snr, _, n in fit)
    sxy = sum(n * (snr - mean_x) * (math.log10(rate) - mean_y) for snr, rate, n in fit)
    slope = sxy / sxx
    if slope >= 0:
        return None
    return mean_x + (math.log10(VER_TARGET) - mean_y) / slope


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("program", help="tbr_accuracy program")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sign-vectors", type=int, default=2000)
    args = parser.parse_args()
    failed = []

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # REFERENCES
        check = run(args.program, ["selfcheck", 200, args.seed])
        print("references: max-log by search against exhaustive max-log, %d bits wrong; "
              "against best-first list, %d bits wrong; hard decisions against exhaustive ML, "
              "%d bits wrong; exhaustive ML by R against by H, %d vectors wrong" %
              (check["llr16"], check["llr64"], check["hard16"], check["direct16"]))
        if check["llr16"] or check["llr64"] or check["hard16"] or check["direct16"]:
            failed.append("references disagree")

        # COARSE SWEEP to bracket the crossing
        coarse = {snr: ver_point(pool, args.program, snr, 2000, args.seed + 1)
                  for snr in range(8, 25)}
        lows = []
        for key in ("ml", "model"):
            ordered = sorted(coarse.items())
            below = [snr for snr, p in ordered if p[key] / p["vectors"] < VER_TARGET]
            lows.append(min(below) - 1 if below else max(coarse))
        start = min(lows) - 1.0
        stop = max(lows) + 2.0

        # FINE SWEEP, 20,000 vectors a point
        fine = {}
        snr = start
        while snr <= stop + 1e-9:
            fine[snr] = ver_point(pool, args.program, snr, VER_VECTORS, args.seed + 2)
            snr += 0.5
        print("4x4 16-QAM hard vector error rate, %d vectors a point, SNR as Es/N0 per layer:"
              % VER_VECTORS)
        print("  Vectors in error for the model alone are split by cause: a rank-flagged layer,")
        print("  the ML point not among the leaves (with and without a cap hit), or among them.")
        print("  SNR dB  model      ML         rank-flagged  cap hits   model alone: rank  "
              "missed, cap  missed  held")
        for snr, p in sorted(fine.items()):
            print("  %5.1f   %.3e  %.3e  %12d  %8d   %17d  %11d  %6d  %4d" %
                  (snr, p["model"] / p["vectors"], p["ml"] / p["vectors"], p["rank"], p["cap"],
                   p["extra_rank"], p["extra_missing_cap"], p["extra_missing"], p["extra_held"]))
        snr_ml = crossing(fine, "ml")
        snr_model = crossing(fine, "model")
        if snr_ml is None or snr_model is None:
            print("  the sweep does not bracket %.0e for both detectors" % VER_TARGET)
            failed.append("vector error rate not bracketed")
        else:
            gap = snr_model - snr_ml
            verdict = "met" if gap <= VER_GAP_DB else "MISSED"
            print("  at %.0e: ML %.2f dB, model %.2f dB, gap %.2f dB (target %.1f dB): %s" %
                  (VER_TARGET, snr_ml, snr_model, gap, VER_GAP_DB, verdict))
            if gap > VER_GAP_DB:
                failed.append("vector error rate gap %.2f dB" % gap)

        # LLR SIGNS
        chunks = [min(500, args.sign_vectors - s) for s in range(0, args.sign_vectors, 500)]
        jobs = [pool.submit(run, args.program, ["sign", SIGN_SNR_DB, n, args.seed * 7 + i, 3])
                for i, n in enumerate(chunks)]
        counted = agree = zero = 0
        for job in jobs:
            result = job.result()
            counted += result["counted"]
            agree += result["agree"]
            zero += result["zero"]
        share = agree / counted if counted else 0.0
        verdict = "met" if share >= SIGN_THRESHOLD else "MISSED"
        print("4x4 64-QAM at %.0f dB, llr_shift 3, %d vectors: %d of %d LLR signs agree with "
              "max-log where |LLR| > 1.0 (%.3f%%, %d zero bytes), target %.0f%%: %s" %
              (SIGN_SNR_DB, args.sign_vectors, agree, counted, 100 * share, zero,
               100 * SIGN_THRESHOLD, verdict))
        if share < SIGN_THRESHOLD:
            failed.append("LLR sign agreement %.3f%%" % (100 * share))

    checks = 3
    print("accuracy: %d passed, %d failed%s" % (checks - len(failed), len(failed),
                                                ("  (" + "; ".join(failed) + ")") if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
