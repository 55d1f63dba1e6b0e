#!/usr/bin/env python3
# =============================================================================
# errate_gap.py : SNR gap of fixed and float models at a failure rate
# =============================================================================
"""Read the error-rate runner's lines and report the SNR of each model at
the target sector failure rate and their gap.

The SNR is interpolated linearly in log10 of the failure rate between the two
points that bracket the target. A model without a bracket, a point with no
failure on its low side, or a line that does not parse fails the run.
"""

import argparse
import math
import re
import sys

LINE = re.compile(r"model (fixed|float) snr_db (\S+) sectors (\d+) failures (\d+) "
                  r"bit_errors (\d+) mean_iterations (\S+)$")


def crossing(points, target):
    points = sorted(points)
    for snr, rate in points:
        if rate == target:
            return snr, None
    for (snr_low, rate_low), (snr_high, rate_high) in zip(points, points[1:]):
        if rate_low >= target > rate_high:
            if rate_high == 0:
                return None, f"no failure at {snr_high} dB, bracket is open"
            fraction = (math.log10(rate_low) - math.log10(target)) / \
                (math.log10(rate_low) - math.log10(rate_high))
            return snr_low + fraction * (snr_high - snr_low), None
    return None, "the points do not bracket the target"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("results")
    parser.add_argument("--target", type=float, default=1e-2)
    parser.add_argument("--limit", type=float, default=0.3)
    args = parser.parse_args()

    points = {"fixed": [], "float": []}
    ok = True
    with open(args.results) as handle:
        for line in handle:
            match = LINE.match(line.strip())
            if not match:
                print(f"line does not parse: {line.strip()}")
                ok = False
                continue
            model, snr, sectors, failures = match.group(1), float(match.group(2)), \
                int(match.group(3)), int(match.group(4))
            points[model].append((snr, failures / sectors))

    print(f"{'SNR dB':>8s} {'fixed SFR':>10s} {'float SFR':>10s}")
    rates = {model: dict(values) for model, values in points.items()}
    for snr in sorted(set(rates["fixed"]) | set(rates["float"])):
        cells = [f"{rates[m][snr]:10.4f}" if snr in rates[m] else f"{'-':>10s}"
                 for m in ("fixed", "float")]
        print(f"{snr:8.2f} " + " ".join(cells))

    crossings = {}
    for model in ("fixed", "float"):
        value, problem = crossing(points[model], args.target)
        if problem:
            print(f"{model}: {problem}")
            ok = False
        else:
            crossings[model] = value
            print(f"{model}: SFR {args.target:g} at {value:.3f} dB")
    if not ok:
        sys.exit(1)
    gap = crossings["fixed"] - crossings["float"]
    verdict = "met" if gap <= args.limit else "NOT met"
    print(f"gap fixed - float: {gap:.3f} dB, target {args.limit} dB or less: {verdict}")
    if gap > args.limit:
        sys.exit(1)


if __name__ == "__main__":
    main()
