#!/usr/bin/env python3
# =============================================================================
# errate_avg.py : gain of multi-read averaging at a sector failure rate
# =============================================================================
"""Read the error-rate runner's averaging lines and report, for every plant
and zone, the SNR of the target sector failure rate after each read count,
the gain over one read, the bound of averaging, and the reads not merged.

Three failure counts are read for every read count N. The block's outcome
(avg) is the decode after read N, of the average when read N was merged and
of read N alone otherwise. The latest average (sum) is the decode of the
average after the last merged read up to N. The retry count (any) fails a
sector only when no decode up to read N succeeded.

The bound is -10 log10(a / N + 1 - a) for the share a of the noise power that
a re-read draws anew, which the runner prints as read_share. A line that
does not parse, a read count without a crossing of the block's outcome, or
an aim that the block's outcome does not meet fails the run. Aims apply to
the AWGN plant.

The reads not merged are counted by reason over every read of a point, each
share with its 95% Wilson interval, and the SNR where the reads lost to slips,
to sync or truncation, and to either fall to the target is interpolated as a
sector failure rate is.
"""

import argparse
import math
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from errate_gap import LINE, bounds, crossing, crossings_of, read_points, wilson  # noqa: E402

REASONS = ("no_sync", "slip", "itr_error", "truncated")
LOST = {"sync, slips or truncation": ("no_sync", "slip", "truncated"),
        "slips": ("slip",),
        "sync or truncation": ("no_sync", "truncated")}
KINDS = ("avg", "sum", "any")
LABELS = {"avg": "Block's outcome", "sum": "Latest average", "any": "Retry"}
FIELD = re.compile(r"(\w+) (-?[\d.]+)")


def bound(share, reads):
    return -10.0 * math.log10(share / reads + 1.0 - share)


def share_of(count, total):
    """Share of the reads with its 95% Wilson interval"""
    low, high = wilson(count, total)
    return f"{count / total:.4f} ({low:.4f} to {high:.4f})"


def bracket(points, target):
    """SNRs of the two points around the target when the higher point has no
    failure, so that the crossing lies between them, or None"""
    ordered = sorted(points)
    for (snr_low, failures_low, sectors_low), (snr_high, failures_high, _) in zip(ordered, ordered[1:]):
        if failures_low / sectors_low >= target and failures_high == 0:
            return snr_low, snr_high
    return None


def span(crossings, points, name, target):
    """Crossing as an SNR range, one value when interpolated, or None"""
    if name in crossings:
        return crossings[name], crossings[name]
    return bracket(points[name], target)


def fields(path, name):
    """Trailing fields of each SNR point of one model, as numbers"""
    points = {}
    with open(path) as handle:
        for line in handle:
            match = LINE.match(line.strip())
            if match and match.group(1) == name:
                points[float(match.group(2))] = {key: float(value)
                                                 for key, value in FIELD.findall(match.group(7))}
    return points


def plant_zone(args, plant, zone):
    """Tables of one plant and zone; returns whether every check passed"""
    base = f"fixed-frontend-zone{zone}{args.suffix}{'-jitter' if plant == 'jitter' else ''}"
    kinds = {kind: [f"{base}-{kind}{count}" for count in args.counts] for kind in KINDS}
    names = kinds["avg"]
    every = [name for kind in KINDS for name in kinds[kind]]
    print(f"== {plant} plant, zone {zone}")
    points, extra, ok = read_points(args.results, every)
    crossings = crossings_of(every, points, extra, args.target)
    ok = ok and all(name in crossings for name in names)

    # Gain, bound and aim
    share = None
    for values in fields(args.results, names[0]).values():
        share = values.get("read_share")
    if share is None:
        print(f"{names[0]}: no read_share field")
        return False
    aims = dict(args.aims) if plant == "awgn" else {}
    print(f"\nshare of the noise power drawn anew by a re-read: a = {share:.4f}")
    print("| Reads | Bound | " + " | ".join(f"{LABELS[kind]} | Gain" for kind in KINDS) + " | Aim |")
    print("|---|---|" + "---|---|" * len(KINDS) + "---|")
    for index, count in enumerate(args.counts):
        cells = []
        gains = {}
        for kind in KINDS:
            name = kinds[kind][index]
            value = crossings.get(name)
            low, high = bounds(sorted(points[name]), args.target) if value is not None else (None, None)
            cell = "none" if value is None else f"{value:.2f} dB"
            if low is not None and high is not None:
                cell += f" ({low:.2f} to {high:.2f})"
            around = bracket(points[name], args.target)
            if value is None and around is not None:
                cell = f"between {around[0]:.2f} and {around[1]:.2f} dB"
            this = span(crossings, points, name, args.target)
            first = span(crossings, points, kinds[kind][0], args.target)
            gains[kind] = None
            gain = "none"
            if index == 0 and this is not None:
                gain = "0.00 dB"
            elif None not in (this, first):
                gains[kind] = first[0] - this[1]
                gain = (f"{gains[kind]:.2f} dB" if this[0] == this[1] and first[0] == first[1]
                        else f"{first[0] - this[1]:.2f} to {first[1] - this[0]:.2f} dB")
            cells.append(f"{cell} | {gain}")
        aim = ""
        if count in aims:
            met = gains["avg"] is not None and gains["avg"] >= aims[count]
            ok = ok and met
            aim = f"{aims[count]} dB, {'met' if met else 'NOT met'}"
        print(f"| {count} | {round(bound(share, count), 6) + 0.0:.2f} dB | " + " | ".join(cells)
              + f" | {aim} |")
    print("SFR point with its 95% interval, gain over one read of the same count, the least"
          " gain of a range against the aim")

    # Reads not merged, by reason, over every read of each point
    print("\n| SNR dB | Reads | Not merged | " + " | ".join(REASONS) + " | Rows rejected |")
    print("|---|---|---|" + "---|" * len(REASONS) + "---|")
    lost = {group: [] for group in LOST}
    per_count = [fields(args.results, f"{base}-avg{count}") for count in range(1, args.reads + 1)]
    for snr in sorted(per_count[0]):
        lines = [values[snr] for values in per_count if snr in values]
        total = int(sum(line.get("merged", 0) + sum(line.get(r, 0) for r in REASONS) for line in lines))
        counts = {r: int(sum(line.get(r, 0) for line in lines)) for r in REASONS}
        rejected = sum(line.get("rejected_rows", 0) for line in lines)
        for group, reasons in LOST.items():
            lost[group].append((snr, sum(counts[r] for r in reasons), total))
        shares = " | ".join(share_of(counts[r], total) for r in REASONS)
        print(f"| {snr:.2f} | {total} | {share_of(sum(counts.values()), total)} | {shares} | {int(rejected)} |")
    print("share of the reads with its 95% interval")
    for group, points in lost.items():
        value, problem = crossing([(snr, n / total) for snr, n, total in points], args.target)
        if problem:
            print(f"reads lost to {group}: {args.target:g} not crossed, {problem}")
            continue
        low, high = bounds(points, args.target)
        interval = (f", 95% interval {low:.2f} to {high:.2f} dB"
                    if low is not None and high is not None else ", 95% interval open")
        print(f"reads lost to {group}: {args.target:g} at {value:.2f} dB{interval}")
    print()
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("results")
    parser.add_argument("--zones", nargs="+", default=["0", "7"])
    parser.add_argument("--plants", nargs="+", default=["awgn", "jitter"])
    parser.add_argument("--counts", nargs="+", type=int, default=[1, 2, 4])
    parser.add_argument("--reads", type=int, default=4, help="reads of every sector in the runs")
    parser.add_argument("--aims", nargs="*", default=["2:2", "4:3"],
                        help="READS:DB, least gain on the AWGN plant")
    parser.add_argument("--suffix", default="", help="settings suffix of the model names")
    parser.add_argument("--target", type=float, default=1e-2)
    args = parser.parse_args()
    args.aims = [(int(aim.split(":")[0]), float(aim.split(":")[1])) for aim in args.aims]
    if args.counts[0] != 1 or max(args.counts) > args.reads:
        parser.error("the read counts start at 1 and stay within --reads")

    ok = True
    for plant in args.plants:
        for zone in args.zones:
            ok = plant_zone(args, plant, zone) and ok
    if not ok:
        sys.exit(1)


if __name__ == "__main__":
    main()
