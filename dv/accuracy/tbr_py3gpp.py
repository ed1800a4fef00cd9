#!/usr/bin/env python3
import argparse
import math
import subprocess
import sys

import numpy as np
import py3gpp

MODULATE = {2: "qpsk", 4: "16qam", 6: "64qam", 8: "256qam"}
DEMODULATE = {2: "QPSK", 4: "16QAM"}
AMPLITUDE = 2048  # input LSB per unit of H and y
LLR_MAX = 127
SIGMA2_FLOOR = 16  # tbr_qr clamps the noise variance to this


def scale(qam):
    return 1.0 / math.sqrt(2.0 * (2**qam - 1) / 3.0)


def modulate_1024(bits):
    # py3gpp 0.6.0 has no 1024-QAM, so the TS 38.211 Section 5.1.7 formula is typed here.
    def axis(b):
        value = 2 - (1 - 2 * b[4])
        for j, weight in ((3, 4), (2, 8), (1, 16)):
            value = weight - (1 - 2 * b[j]) * value
        return (1 - 2 * b[0]) * value

    bits = np.asarray(bits).reshape(-1, 10)
    return np.array([axis(b[0::2]) + 1j * axis(b[1::2]) for b in bits]) / math.sqrt(682)


def constellation(qam):
    patterns = np.array([[(v >> j) & 1 for j in range(qam)] for v in range(2**qam)])
    if qam in MODULATE:
        points = py3gpp.nrSymbolModulate(patterns.reshape(-1), MODULATE[qam])
    else:
        points = modulate_1024(patterns.reshape(-1))
    return patterns, np.asarray(points)


class Model:
    def __init__(self, path):
        self.path = path

    def run(self, lines):
        done = subprocess.run([self.path], input="\n".join(lines) + "\n", capture_output=True,
                              text=True, check=True)
        replies = done.stdout.splitlines()
        if len(replies) != len(lines) or any(r.startswith("error") for r in replies):
            raise RuntimeError("model replied %d lines to %d requests" % (len(replies), len(lines)))
        return replies


def check_mapping(model, qams):
    failed = 0
    for qam in qams:
        reply = model.run(["map %d" % qam])[0]
        labels = {}
        for item in reply.split(";"):
            fields = [int(x) for x in item.split()]
            labels[fields[0]] = fields[1:]

        patterns, points = constellation(qam)
        wrong = 0
        for bits, point in zip(patterns, points):
            pam = point / scale(qam)
            pam_i, pam_q = int(round(pam.real)), int(round(pam.imag))
            if abs(pam.real - pam_i) > 1e-9 or abs(pam.imag - pam_q) > 1e-9:
                wrong += 1
                continue
            if labels.get(pam_i) != list(bits[0::2]) or labels.get(pam_q) != list(bits[1::2]):
                wrong += 1
        source = "py3gpp nrSymbolModulate" if qam in MODULATE else "TS 38.211 formula"
        print("map qam=%-2d %4d points against %s: %s" %
              (qam, len(points), source, "ok" if wrong == 0 else "%d wrong" % wrong))
        failed += wrong != 0
    return failed


def maxlog(z, nvar, qam, patterns, points):
    """Max-log LLRs, and per bit the bound of the lattice rounding on them (natural units).

    The model holds y-hat and R in Q9.6. The front end is taken to be within two LSB of the
    exact lattice on each, so the error of b - r s on the bit's axis is at most
    2 (1 + |s|) 2^-6, for both the best point and the counter point.
    """
    distance = np.abs(z - points) ** 2 / nvar
    best = int(np.argmin(distance))
    llr = np.empty(qam)
    bound = np.empty(qam)
    for j in range(qam):
        ones = np.flatnonzero(patterns[:, j] == 1)
        zeros = np.flatnonzero(patterns[:, j] == 0)
        one = ones[np.argmin(distance[ones])]
        zero = zeros[np.argmin(distance[zeros])]
        llr[j] = distance[one] - distance[zero]
        bound[j] = 0.0
        for index in (best, one if patterns[best, j] == 0 else zero):
            part = points[index].imag if j & 1 else points[index].real
            target = z.imag if j & 1 else z.real
            error = abs(target - part) / math.sqrt(nvar)
            delta = 2 * (1 + abs(part) / scale(qam)) / 64
            bound[j] += 2 * error * delta + delta * delta
    return llr, bound


def py3gpp_llr(z, nvar, qam):
    """nrSymbolDemodulate in natural max-log units, with the bits where it is max-log."""
    soft = np.asarray(py3gpp.nrSymbolDemodulate([z], DEMODULATE[qam], nvar), dtype=float)
    a = scale(qam)
    # Its soft output is divided by nVar / e, and by 2 more for 16-QAM.
    natural = soft * (4 * a / math.e if qam == 2 else 8 * a / math.e)
    exact = np.ones(qam, dtype=bool)
    if qam == 4:
        # Its 16-QAM b0 and b1 are linear in the component, which is max-log only inside 2a.
        exact[0] = abs(z.real) <= 2 * a
        exact[1] = abs(z.imag) <= 2 * a
    return natural, exact


def check_llr(model, small, qams, cases, seed, floor_db):
    rng = np.random.default_rng(seed)
    failed = 0
    for qam in qams:
        patterns, points = constellation(qam)
        list_length = 8 if small else 16
        lines, refs = [], []
        for _ in range(cases):
            h = (rng.standard_normal(2) + 1j * rng.standard_normal(2)) / math.sqrt(2)
            bits = rng.integers(0, 2, qam)
            x = points[int(sum(b << j for j, b in enumerate(bits)))]
            # Post-detection SNR from the floor up, clear of the rank threshold (r / sigma = 2)
            # where the layer's LLRs are zeroed.
            gain = float(np.sum(np.abs(h) ** 2))
            snr_db = rng.uniform(floor_db[qam], 40.0)
            n0 = gain * 10 ** (-snr_db / 10)
            noise = (rng.standard_normal(2) + 1j * rng.standard_normal(2)) * math.sqrt(n0 / 2)
            y = h * x + noise
            shift = int(rng.integers(0, 4))

            hq = np.round(h * AMPLITUDE)
            yq = np.round(y * AMPLITUDE)
            sigma2 = int(round(n0 * AMPLITUDE**2))
            floored = max(sigma2, SIGMA2_FLOOR)
            ints = [int(v) for c in hq for v in (c.real, c.imag)]
            ints += [int(v) for c in yq for v in (c.real, c.imag)]
            lines.append("llr %d %d %d %d 64 %d %s" % (small, qam, shift, list_length, sigma2,
                                                       " ".join(map(str, ints))))

            hf, yf = hq / AMPLITUDE, yq / AMPLITUDE
            gain = float(np.sum(np.abs(hf) ** 2))
            z = np.vdot(hf, yf) / gain
            nvar = floored / AMPLITUDE**2 / gain
            refs.append((z, nvar, shift))

        replies = model.run(lines)
        stats = {"py3gpp": 0, "maxlog": 0, "clipped": 0, "bad": 0, "mismatch": 0}
        for (z, nvar, shift), reply, line in zip(refs, replies, lines):
            llr_text, counter_text, info = reply.split(";")
            got = [int(v) for v in llr_text.split()]
            if int(info.split()[3]):
                stats["bad"] += 1
                print("  qam=%d: layer flagged rank deficient, request: %s" % (qam, line))
                continue
            counter = [int(v) for v in counter_text.split()]
            reference, bound = maxlog(z, nvar, qam, patterns, points)
            direct = np.zeros(qam, dtype=bool)
            if qam in DEMODULATE:
                natural, exact = py3gpp_llr(z, nvar, qam)
                # py3gpp and our max-log over its constellation must agree where it is max-log.
                agree = np.abs(natural - reference) <= 1e-6 * np.maximum(1.0, np.abs(reference))
                stats["mismatch"] += int(np.sum(exact & ~agree))
                reference = np.where(exact, natural, reference)
                direct = exact

            for j in range(qam):
                expected = reference[j] * 16 / 2**shift
                # Every bit has a counter-hypothesis only when the leaf list can hold the whole
                # constellation, which takes QPSK, or 16-QAM with 16 leaves.
                if 2**qam > list_length and not counter[j]:
                    stats["clipped"] += 1
                    # A reference within the rounding bound of zero has no defined sign.
                    sign_ok = (got[j] > 0) == (reference[j] > 0) or abs(reference[j]) <= bound[j]
                    ok = abs(got[j]) == LLR_MAX and sign_ok
                else:
                    stats["py3gpp" if direct[j] else "maxlog"] += 1
                    tolerance = 1.5 + bound[j] * 16 / 2**shift
                    clipped = max(-LLR_MAX, min(LLR_MAX, expected))
                    error = abs(got[j] - clipped)
                    ok = error <= tolerance
                if not ok:
                    stats["bad"] += 1
                    if stats["bad"] <= 5:
                        print("  qam=%d bit %d: model %d, expected %.2f (z=%.4f%+.4fj nvar=%.4g)"
                              % (qam, j, got[j], expected, z.real, z.imag, nvar))
                        print("    request: %s" % line)
        print("llr qam=%-2d small=%d %5d bits against py3gpp, %5d against max-log over its "
              "constellation, %5d clipped: %d wrong, %d py3gpp disagreements" %
              (qam, small, stats["py3gpp"], stats["maxlog"], stats["clipped"], stats["bad"],
               stats["mismatch"]))
        failed += stats["bad"] != 0 or stats["mismatch"] != 0
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("model", help="tbr_single program")
    parser.add_argument("--cases", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--floor", type=float, default=6.0,
                        help="lowest post-detection SNR in dB")
    args = parser.parse_args()

    # Each QAM starts near where a link would use it. Below that the children of a level sit
    # around the MMSE-biased estimate, away from the ML point, and a short list misses the
    # nearest counter-hypothesis, which is the search's accuracy and not its arithmetic.
    floor_db = {2: args.floor, 4: args.floor, 6: args.floor + 6, 8: args.floor + 12,
                10: args.floor + 18}

    model = Model(args.model)
    checks = failed = 0
    for small, qams in ((0, (2, 4, 6, 8, 10)), (1, (2, 4, 6, 8))):
        if small == 0:
            checks += len(qams)
            failed += check_mapping(model, qams)
        checks += len(qams)
        failed += check_llr(model, small, qams, args.cases, args.seed + small, floor_db)

    print("py3gpp: %d passed, %d failed" % (checks - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
