#!/usr/bin/env python3
import argparse
import math
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

VER_TARGET = 1e-2
VER_GAP_DB = 0.3
VER_VECTORS = 60000
VER_SEEDS = (1, 2, 3)
WHITE_GAP_DB = 0.3
WHITE_VECTORS = 40000
WHITE_INR_DB = (0, 10, 20, 30, 40)
SIGN_SNR_DB = 24.0
SIGN_THRESHOLD = 0.99
CHUNK = 5000

# Causes of the vectors that the model alone gets wrong, as tbr_accuracy counts them
CAUSES = (("extra_rank", "rank-flag erasure"),
          ("extra_cap", "cap hit at line rate"),
          ("extra_ordering", "approximate squares in the ordering"),
          ("extra_rounding", "rounding of R and y-hat"),
          ("extra_rescoring", "rescoring of the leaves"))


def run(program, args):
    done = subprocess.run([program] + [str(a) for a in args], capture_output=True, text=True)
    if done.returncode != 0 or not done.stdout.strip():
        raise RuntimeError("%s %s failed: %s" % (program, " ".join(map(str, args)), done.stderr))
    fields = done.stdout.split()
    return {k: float(v) for k, v in (f.split("=") for f in fields[1:])}


def point(pool, program, mode, args, vectors, seed):
    """Sum of one operating point run in chunks. The chunk seeds depend on the point."""
    chunks = [min(CHUNK, vectors - start) for start in range(0, vectors, CHUNK)]
    salt = int(round(sum(a * 100 * (i + 1) for i, a in enumerate(args))))
    jobs = [pool.submit(run, program, [mode] + ["%.2f" % a for a in args] +
                        [n, seed * 1000003 + i * 7919 + salt])
            for i, n in enumerate(chunks)]
    total = {}
    for job in jobs:
        for key, value in job.result().items():
            total[key] = total.get(key, 0) + value
    total["vectors"] = vectors
    return total


def rate(p, key):
    return max(p[key], 0) / p["vectors"]


def crossing(points, key):
    """SNR where the error rate falls through the target.

    log10 of the rate is fitted by a straight line over the points between 3e-3 and 3e-2,
    each weighted by its error count, so that every point of the sweep near the target
    counts and not only the two that bracket it.
    """
    fit = [(snr, rate(p, key), p[key]) for snr, p in points.items()
           if p[key] > 0 and 3e-3 <= rate(p, key) <= 3e-2]
    above = any(r >= VER_TARGET for _, r, _ in fit)
    below = any(r < VER_TARGET for _, r, _ in fit)
    if len(fit) < 3 or not (above and below):
        return None
    weight = sum(n for _, _, n in fit)
    mean_x = sum(n * snr for snr, _, n in fit) / weight
    mean_y = sum(n * math.log10(r) for _, r, n in fit) / weight
    sxx = sum(n * (snr - mean_x) ** 2 for snr, _, n in fit)
    sxy = sum(n * (snr - mean_x) * (math.log10(r) - mean_y) for snr, r, n in fit)
    slope = sxy / sxx
    if slope >= 0:
        return None
    return mean_x + (math.log10(VER_TARGET) - mean_y) / slope


def coarse_crossing(points, key):
    """First fall through the target, interpolated between neighbouring points."""
    ordered = sorted(points.items())
    for (snr0, p0), (snr1, p1) in zip(ordered, ordered[1:]):
        r0, r1 = rate(p0, key), rate(p1, key)
        if r0 >= VER_TARGET > r1 > 0:
            return snr0 + (snr1 - snr0) * math.log10(r0 / VER_TARGET) / math.log10(r0 / r1)
    return None


def fine_range(coarse, keys):
    """Half-dB grid from just above the first detector's crossing to past the last one's."""
    lows = []
    for key in keys:
        below = [snr for snr, p in sorted(coarse.items()) if rate(p, key) < VER_TARGET]
        lows.append(min(below) - 1 if below else max(coarse))
    start = min(lows) - 1.0
    stop = max(lows) + 2.0
    return [start + 0.5 * i for i in range(int(round((stop - start) / 0.5)) + 1)]


def ver_seed(pool, program, seed, vectors, failed):
    coarse = {snr: point(pool, program, "ver", [snr], 2000, seed + 1) for snr in range(8, 25)}
    fine = {snr: point(pool, program, "ver", [snr], vectors, seed + 2)
            for snr in fine_range(coarse, ("ml", "model"))}
    for p in fine.values():
        for key, _ in CAUSES:
            p["less_" + key] = p["model"] - p[key]

    print("4x4 16-QAM hard vector error rate, seed %d, %d vectors a point, SNR as Es/N0 per "
          "layer:" % (seed, vectors))
    print("  SNR dB  model      ML         rank-flagged  cap hits   model alone: rank  cap  "
          "ordering  rounding  rescoring")
    for snr, p in sorted(fine.items()):
        print("  %5.1f   %.3e  %.3e  %12d  %8d   %17d  %3d  %8d  %8d  %9d" %
              (snr, rate(p, "model"), rate(p, "ml"), p["rank"], p["cap"], p["extra_rank"],
               p["extra_cap"], p["extra_ordering"], p["extra_rounding"], p["extra_rescoring"]))
    snr_ml = crossing(fine, "ml")
    snr_model = crossing(fine, "model")
    if snr_ml is None or snr_model is None:
        print("  the sweep does not bracket %.0e for both detectors" % VER_TARGET)
        failed.append("vector error rate not bracketed at seed %d" % seed)
        return None

    gap = snr_model - snr_ml
    verdict = "met" if gap <= VER_GAP_DB else "MISSED"
    print("  at %.0e: ML %.2f dB, model %.2f dB, gap %.2f dB (target %.1f dB): %s" %
          (VER_TARGET, snr_ml, snr_model, gap, VER_GAP_DB, verdict))
    print("  loss by cause, as the gap that would remain without the vectors of that cause:")
    for key, name in CAUSES:
        without = crossing(fine, "less_" + key)
        shown = "%.2f dB" % (without - snr_ml) if without is not None else "not bracketed"
        print("    %-36s %6d vectors, gap without them %s" %
              (name, sum(p[key] for p in fine.values()), shown))
    if gap > VER_GAP_DB:
        failed.append("vector error rate gap %.2f dB at seed %d" % (gap, seed))
    return gap


def white_level(pool, program, inr, seed, vectors, failed):
    coarse = {snr: point(pool, program, "white", [snr, inr], 2000, seed + 1)
              for snr in range(4, 31)}
    grid = fine_range(coarse, ("ref", "irc1"))
    # A model that never reaches the target would stretch the grid over the whole coarse range
    grid = [snr for snr in grid if snr <= grid[0] + 8.0]
    fine = {snr: point(pool, program, "white", [snr, inr], vectors, seed + 2) for snr in grid}

    snr_ref = crossing(fine, "ref")
    snr_irc = crossing(fine, "irc1")
    snr_plain = crossing(fine, "irc0")
    if snr_plain is None:
        snr_plain = coarse_crossing(coarse, "irc0")
    pivots = sum(p["pivot"] for p in fine.values()) / sum(p["vectors"] for p in fine.values())
    clipped = sum(p["clipped"] for p in fine.values())

    def shown(x):
        return "%6.2f" % x if x is not None else "   n/a"

    if snr_ref is None or snr_irc is None:
        gap_text, verdict = "   n/a", "MISSED"
        failed.append("whitening at %d dB not bracketed" % inr)
    else:
        gap = snr_irc - snr_ref
        gap_text = "%6.2f" % gap
        verdict = "met" if gap <= WHITE_GAP_DB else "MISSED"
        if gap > WHITE_GAP_DB:
            failed.append("whitening gap %.2f dB at %d dB" % (gap, inr))
    print("  %3d      %s    %s      %s   %s    %5.1f%%   %6d   %s" %
          (inr, shown(snr_ref), shown(snr_irc), gap_text, shown(snr_plain), 100 * pivots,
           clipped, verdict))
    return fine


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("program", help="tbr_accuracy program")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seeds", default=",".join(map(str, VER_SEEDS)))
    parser.add_argument("--vectors", type=int, default=VER_VECTORS)
    parser.add_argument("--white-vectors", type=int, default=WHITE_VECTORS)
    parser.add_argument("--sign-vectors", type=int, default=2000)
    parser.add_argument("--runs", default="ver,white,sign")
    args = parser.parse_args()
    seeds = [int(s) for s in args.seeds.split(",")]
    runs = args.runs.split(",")
    failed = []
    checks = 1

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # REFERENCES
        check = run(args.program, ["selfcheck", 200, seeds[0]])
        print("references: max-log by search against exhaustive max-log, %d bits wrong; "
              "against best-first list, %d bits wrong; hard decisions against exhaustive ML, "
              "%d bits wrong; exhaustive ML by R against by H, %d vectors wrong; "
              "2-layer ML against search, %d vectors wrong; whitened covariance off identity, "
              "%d vectors" % (check["llr16"], check["llr64"], check["hard16"], check["direct16"],
                              check["small16"], check["white"]))
        if any(check[k] for k in ("llr16", "llr64", "hard16", "direct16", "small16", "white")):
            failed.append("references disagree")

        # VECTOR ERROR RATE, one full sweep per seed
        if "ver" in runs:
            for seed in seeds:
                checks += 1
                ver_seed(pool, args.program, seed, args.vectors, failed)

        # WHITENING
        if "white" in runs:
            print("Whitening, 2 layers of 16-QAM on 4 antennas with one 16-QAM interferer, "
                  "%d vectors a point, SNR in dB at %.0e:" % (args.white_vectors, VER_TARGET))
            print("  INR dB   ML      irc=1    gap     irc=0    pivots   clipped")
            for inr in WHITE_INR_DB:
                checks += 1
                white_level(pool, args.program, inr, seeds[0], args.white_vectors, failed)
            print("  ML is exhaustive on the floating-point whitened signal, irc=0 is for "
                  "contrast, pivots is the share of groups that loaded the floor (target gap "
                  "%.1f dB)" % WHITE_GAP_DB)

        # LLR SIGNS
        if "sign" in runs:
            checks += 1
            chunks = [min(500, args.sign_vectors - s) for s in range(0, args.sign_vectors, 500)]
            jobs = [pool.submit(run, args.program, ["sign", SIGN_SNR_DB, n, seeds[0] * 7 + i, 3])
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

    failures = len(failed)
    print("accuracy: %d passed, %d failed%s" % (max(checks - failures, 0), failures,
                                                ("  (" + "; ".join(failed) + ")") if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
