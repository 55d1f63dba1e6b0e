#!/usr/bin/env python3
# =============================================================================
# errate_ctle.py : CTLE code of each zone from a sweep
# =============================================================================
"""Read the error-rate runner's lines of a CTLE sweep and give each zone's
code with the fewest failed sectors, the lower mean decoder iterations
breaking a tie. A sector without data, from a missed sync mark or a lost
acquisition, counts as a failure. A zone without all 16 codes, a code run
twice, or a line that does not parse fails the run."""

import argparse
import re
import sys

LINE = re.compile(r"model \S+-zone(\d)\S* snr_db (\S+) sectors (\d+) failures (\d+) "
                  r"bit_errors \d+ mean_iterations (\S+) .*no_data (\d+) .*slip_failures (\d+) "
                  r"ctle (\d+)")
CODES = 16


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("results")
    args = parser.parse_args()

    runs = {}
    ok = True
    with open(args.results) as handle:
        for line in handle:
            match = LINE.match(line.strip())
            if not match:
                print(f"line does not parse: {line.strip()}")
                ok = False
                continue
            zone, code = int(match.group(1)), int(match.group(8))
            if (zone, code) in runs:
                print(f"zone {zone} code {code} run twice")
                ok = False
            runs[(zone, code)] = {
                "snr": float(match.group(2)), "sectors": int(match.group(3)),
                "failures": int(match.group(4)), "iterations": float(match.group(5)),
                "no_data": int(match.group(6)), "slips": int(match.group(7))}

    zones = sorted({zone for zone, _ in runs})
    if not zones:
        print("no runs")
        sys.exit(1)
    print("Failed sectors (without data) by CTLE code")
    print("code " + "".join(f"{'zone ' + str(z):>12s}" for z in zones))
    for code in range(CODES):
        cells = []
        for zone in zones:
            run = runs.get((zone, code))
            cells.append(f"{run['failures']:6d} ({run['no_data']:3d})" if run else f"{'none':>12s}")
        print(f"{code:4d} " + "".join(f"{cell:>12s}" for cell in cells))

    choice = {}
    for zone in zones:
        codes = [code for code in range(CODES) if (zone, code) in runs]
        if len(codes) != CODES:
            print(f"zone {zone}: {CODES - len(codes)} codes missing")
            ok = False
            continue
        best = min(codes, key=lambda c: (runs[(zone, c)]["failures"], runs[(zone, c)]["iterations"]))
        run = runs[(zone, best)]
        choice[zone] = best
        print(f"zone {zone}: CTLE code {best}, {run['failures']} of {run['sectors']} sectors failed"
              f" at {run['snr']:.2f} dB, {run['no_data']} without data")
    print("chosen: " + " ".join(f"ERRATE_CTLE_{zone}={code}" for zone, code in sorted(choice.items())))
    if not ok:
        sys.exit(1)


if __name__ == "__main__":
    main()
