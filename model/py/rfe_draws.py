#!/usr/bin/env python3
# =============================================================================
# rfe_draws.py : replays and causes of the recorded cycle slips
# =============================================================================
"""Replay every slipped sector of the draw files at other SNRs and sort it by
the refined frequency error, a burst of slicer errors, or neither."""

import argparse
import os
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor

# Timing error held off the lock point in the slip's direction over outputs
# -256 to -128 before it, in bits
STANDING_ERROR = 0.15
# Slicer errors over the 64 outputs before the slip
BURST_ERRORS = 4


def parse_draw(line):
    words = line.split()
    if len(words) < 3 or words[0] != "draw":
        raise ValueError("unparsed draw line: " + line.strip())
    draw = {"source": words[1]}
    i = 2
    while i < len(words):
        key = words[i]
        if key == "error":
            draw["error"] = [float(x) for x in words[i + 1:i + 5]]
            i += 5
            continue
        draw[key] = words[i + 1]
        i += 2
    for key in ("seed", "sector", "zone", "flag", "slip_at", "moved", "slicer_near", "slicer_far",
                "failed"):
        draw[key] = int(draw[key])
    for key in ("snr", "offset", "phase", "load", "refined", "slicer_rate"):
        draw[key] = float(draw[key])
    return draw


def read_draws(path):
    with open(path) as handle:
        return [parse_draw(line) for line in handle if line.strip()]


def slipped(draw):
    """A sector that failed on a slip in the data field"""
    return draw["failed"] == 1 and (draw["slip_at"] >= 0 or draw["source"] == "slip")


def replay(args, draw, snr, refined=None):
    """True when the same draw slips again at snr, with the refined frequency
    error (percent) forced after the refinement unless refined is None"""
    fd, path = tempfile.mkstemp(prefix="draw", dir=args.tmp)
    os.close(fd)
    try:
        if draw["source"] == "errate":
            command = [args.errate, "--path", "frontend", "--zone", str(draw["zone"]), "--load", "0",
                       "--snr", str(snr), "--seed", str(draw["seed"]), "--first-sector",
                       str(draw["sector"]), "--sectors", "1", "--draws", path]
            if refined is not None:
                command += ["--refined-error", str(refined)]
            env = None
        else:
            command = [args.slip, str(draw["zone"]), str(draw["offset"] / 100.0), str(snr), "1",
                       str(draw["seed"])]
            env = dict(os.environ, FLW_SLIP_DRAWS=path)
            if refined is not None:
                env["FLW_SLIP_REFINED"] = "%d %s" % (draw["sector"], refined)
        result = subprocess.run(command, env=env, stdout=subprocess.DEVNULL,
                                stderr=subprocess.PIPE, text=True)
        if result.returncode not in (0, 1) or (draw["source"] == "slip" and result.returncode):
            raise RuntimeError("replay failed: " + " ".join(command) + "\n" + result.stderr)
        for again in read_draws(path):
            if again["sector"] != draw["sector"]:
                continue
            if again["slip_at"] >= 0 or (again["source"] == "slip" and again["failed"]):
                return True
        return False
    finally:
        os.unlink(path)


def cause(draw, again, zeroed):
    """Deterministic when it slips at the highest SNR as drawn, frequency when
    the same draw holds at its own SNR without the refined frequency error,
    burst when it slips even so after the phase held near the lock point up
    to a burst of slicer errors"""
    if again[-1]:
        return "deterministic"
    if not zeroed:
        return "frequency"
    if abs(draw["error"][1]) < STANDING_ERROR and draw["slicer_near"] >= BURST_ERRORS:
        return "burst"
    return "neither"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--errate", required=True, help="fixed-point error-rate runner")
    parser.add_argument("--slip", required=True, help="slip harness")
    parser.add_argument("--snrs", nargs="+", type=float, required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--tmp", default=None)
    parser.add_argument("draws", nargs="+")
    args = parser.parse_args()

    draws = []
    for path in args.draws:
        if not os.path.exists(path):
            sys.exit("missing draw file " + path)
        draws += [d for d in read_draws(path) if slipped(d)]

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [[pool.submit(replay, args, d, snr) for snr in args.snrs] for d in draws]
        forced_futures = [[pool.submit(replay, args, d, snr, d["refined"]) for snr in args.snrs]
                          for d in draws]
        zeroed_futures = [pool.submit(replay, args, d, d["snr"], 0.0) for d in draws]
        replays = [[f.result() for f in row] for row in futures]
        forced = [[f.result() for f in row] for row in forced_futures]
        zeroed = [f.result() for f in zeroed_futures]

    header = ("source", "seed", "sector", "zone", "snr", "offset %", "phase", "refined %",
              "slip at", "moved", "error -512 -256 -128 -32", "slicer near/far", "replays", "own error forced", "without error", "cause")
    print(" | ".join(header))
    counts = {}
    for draw, again, held, still in zip(draws, replays, forced, zeroed):
        kind = cause(draw, again, still)
        key = (draw["source"], draw["zone"], draw["snr"])
        counts.setdefault(key, {}).setdefault(kind, 0)
        counts[key][kind] += 1
        print(" | ".join([
            draw["source"], str(draw["seed"]), str(draw["sector"]), str(draw["zone"]),
            "%.2f" % draw["snr"], "%+.3f" % draw["offset"], "%.3f" % draw["phase"],
            "%+.4f" % draw["refined"], str(draw["slip_at"]), "%+d" % draw["moved"],
            " ".join("%+.3f" % e for e in draw["error"]),
            "%d/%d" % (draw["slicer_near"], draw["slicer_far"]),
            " ".join(("%g:%s" % (snr, "slip" if a else "-")) for snr, a in zip(args.snrs, again)),
            " ".join(("%g:%s" % (snr, "slip" if a else "-")) for snr, a in zip(args.snrs, held)),
            "slip" if still else "-", kind]))
    for key in sorted(counts):
        total = sum(counts[key].values())
        parts = ", ".join("%s %d" % (k, counts[key][k]) for k in
                          ("frequency", "burst", "neither", "deterministic") if k in counts[key])
        print("%s zone %d %.2f dB: %d slipped sectors, %s" % (key[0], key[1], key[2], total, parts))
    deterministic = sum(c.get("deterministic", 0) for c in counts.values())
    return 1 if deterministic else 0


if __name__ == "__main__":
    sys.exit(main())
