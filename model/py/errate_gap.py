#!/usr/bin/env python3
# =============================================================================
# errate_gap.py : SNR gap of two models at a sector failure rate
# =============================================================================
"""Read the error-rate runner's lines and report the SNR of two models at the
target sector failure rate and their gap, or of the stages of a budget.

The SNR is interpolated linearly in log10 of the failure rate between the two
points that bracket the target. The same interpolation through the 95% Wilson
bounds of each point's rate gives the interval of the crossing. A model
without a bracket, a point with no failure on its low side, or a line that
does not parse fails the run.

With --zones and {zone} in the model names, the two models are compared in
every zone. The gap's interval is the widest that the two crossings'
intervals allow.

With --row the runs are a budget: each row names a stage and its model, with
{zone} standing for the zone, and the table gives every row's SNR in each of
--zones, its step from the row above and its gap to the first row.
"""

import argparse
import math
import re
import sys

LINE = re.compile(r"model (\S+) snr_db (\S+) sectors (\d+) failures (\d+) "
                  r"bit_errors (\d+) mean_iterations (\S+)(.*)$")
Z95 = 1.959964


def wilson(failures, sectors):
    rate = failures / sectors
    scale = 1.0 + Z95 * Z95 / sectors
    centre = (rate + Z95 * Z95 / (2 * sectors)) / scale
    half = Z95 * math.sqrt(rate * (1 - rate) / sectors + Z95 * Z95 / (4 * sectors * sectors)) / scale
    return max(centre - half, 0.0), centre + half


def crossing(points, target):
    """points: sorted (snr, rate); returns the SNR or None and a reason"""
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


def bounds(points, target):
    """Crossings of the upper and lower rate bounds, an SNR interval"""
    low = [(snr, wilson(f, n)[0]) for snr, f, n in points]
    high = [(snr, wilson(f, n)[1]) for snr, f, n in points]
    first, _ = crossing(low, target)
    last, _ = crossing(high, target)
    return first, last


def read_points(path, names):
    """Points of each named model, their trailing fields, and whether every
    line parsed"""
    points = {name: [] for name in names}
    extra = {name: {} for name in names}
    ok = True
    with open(path) as handle:
        for line in handle:
            match = LINE.match(line.strip())
            if not match:
                print(f"line does not parse: {line.strip()}")
                ok = False
                continue
            name = match.group(1)
            if name not in points:
                continue
            snr, sectors, failures = float(match.group(2)), int(match.group(3)), int(match.group(4))
            points[name].append((snr, failures, sectors))
            extra[name][snr] = f"it {match.group(6)}" + match.group(7).replace("mean_", " ")
    return points, extra, ok


def crossings_of(names, points, extra, target):
    """Crossing of each model with a bracket, after printing its points"""
    for name in names:
        print(f"{name}:")
        print(f"  {'SNR dB':>7s} {'sectors':>8s} {'failed':>7s} {'SFR':>8s} {'95% interval':>19s}")
        for snr, failures, sectors in sorted(points[name]):
            low, high = wilson(failures, sectors)
            print(f"  {snr:7.2f} {sectors:8d} {failures:7d} {failures / sectors:8.4f} "
                  f"{low:9.4f} {high:9.4f}  {extra[name][snr]}")

    crossings = {}
    for name in names:
        ordered = sorted(points[name])
        value, problem = crossing([(s, f / n) for s, f, n in ordered], target)
        if problem:
            print(f"{name}: {problem}")
            continue
        crossings[name] = value
        first, last = bounds(ordered, target)
        interval = (f", 95% interval {first:.2f} to {last:.2f} dB"
                    if first is not None and last is not None else ", 95% interval open")
        print(f"{name}: SFR {target:g} at {value:.2f} dB{interval}")
    return crossings


def gaps(args):
    """Gap of the fixed-point model to the floating-point one, zone by zone"""
    zoned = "{zone}" in args.fixed or "{zone}" in args.floating
    zones = args.zones if zoned else [None]
    pairs = [(args.fixed.format(zone=zone), args.floating.format(zone=zone)) for zone in zones]
    unique = sorted({name for pair in pairs for name in pair})
    points, extra, ok = read_points(args.results, unique)
    crossings = crossings_of(unique, points, extra, args.target)
    intervals = {name: bounds(sorted(points[name]), args.target) for name in crossings}
    met = ok and len(crossings) == len(unique)

    print()
    for zone, (fixed, floating) in zip(zones, pairs):
        label = f"zone {zone}: " if zoned else ""
        if fixed not in crossings or floating not in crossings:
            print(f"{label}gap {fixed} - {floating}: none")
            continue
        gap = crossings[fixed] - crossings[floating]
        fixed_low, fixed_high = intervals[fixed]
        float_low, float_high = intervals[floating]
        if None in (fixed_low, fixed_high, float_low, float_high):
            interval = "95% interval open"
        else:
            interval = f"95% interval {fixed_low - float_high:.2f} to {fixed_high - float_low:.2f} dB"
        verdict = "met" if gap <= args.limit else "NOT met"
        met = met and gap <= args.limit
        print(f"{label}gap {fixed} - {floating}: {gap:.2f} dB, {interval}, target {args.limit} dB"
              f" or less: {verdict}")
    if not met:
        sys.exit(1)


def budget(args):
    """Table of the budget rows, zone by zone"""
    names = [[model.format(zone=zone) for zone in args.zones] for _, model in args.row]
    unique = sorted({name for row in names for name in row})
    points, extra, ok = read_points(args.results, unique)
    crossings = crossings_of(unique, points, extra, args.target)
    ok = ok and len(crossings) == len(unique)

    zones = " | ".join(f"zone {zone}" for zone in args.zones)
    print(f"\n| Stage | {zones} | Step loss | Cumulative gap |")
    print("|---|" + "---|" * len(args.zones) + "---|---|")
    for index, (label, _) in enumerate(args.row):
        cells = []
        steps = []
        gaps = []
        for column in range(len(args.zones)):
            value = crossings.get(names[index][column])
            above = crossings.get(names[index - 1][column]) if index > 0 else None
            first = crossings.get(names[0][column])
            cells.append(f"{value:.2f} dB" if value is not None else "none")
            if index > 0:
                steps.append(f"{value - above:+.2f}" if None not in (value, above) else "none")
                gaps.append(f"{value - first:.2f}" if None not in (value, first) else "none")
        step = " / ".join(steps) if steps else ""
        gap = " / ".join(gaps) if gaps else ""
        print(f"| {label} | " + " | ".join(cells) + f" | {step} | {gap} |")
    if len(args.zones) > 1 and len(args.row) > 1:
        print(f"Step loss and cumulative gap in dB, zones {' / '.join(args.zones)}")
    if not ok:
        sys.exit(1)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("results")
    parser.add_argument("--fixed", help="model name of the fixed-point runs")
    parser.add_argument("--float", dest="floating", help="model name of the floating-point runs")
    parser.add_argument("--row", nargs=2, action="append", metavar=("LABEL", "MODEL"),
                        help="budget stage and its model name, {zone} for the zone")
    parser.add_argument("--zones", nargs="+", default=["7"])
    parser.add_argument("--target", type=float, default=1e-2)
    parser.add_argument("--limit", type=float, default=0.3)
    args = parser.parse_args()

    if args.row:
        budget(args)
        return
    if not args.fixed or not args.floating:
        parser.error("--fixed and --float, or --row, are required")
    gaps(args)


if __name__ == "__main__":
    main()
