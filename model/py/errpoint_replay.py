#!/usr/bin/env python3
# =============================================================================
# errpoint_replay.py : block's sectors against the runner's decode of them
# =============================================================================
"""Read the top-level log of one back-to-back run and the error-rate runner's
traces of the same samples, once under the runner's scheduler and once with
each sector decoded alone, and give each sector's passes, iterations and
outcome in the three, with the totals. A sector missing from any of the three,
or a line that does not parse, fails the run."""

import argparse
import re
import sys

BLOCK = re.compile(r"errpoint sector (\d+) tag \d+: result (\d) passes (\d+) iterations (\d+) "
                   r"changed \d+ forced (\d) slip (\d)")
RUNNER = re.compile(r"sector (\d+): data (\d) slip \d wrong window -?\d+ forced (\d) passes (\d+) "
                    r"iterations (\d+) syndrome (\d) errors (\d+)")
GOOD = (0, 1)


def read_block(path):
    sectors = {}
    with open(path) as handle:
        for line in handle:
            match = BLOCK.match(line.strip())
            if match:
                index, result, passes, iterations, forced, slip = map(int, match.groups())
                sectors[index] = dict(failed=result not in GOOD, passes=passes,
                                      iterations=iterations, forced=forced, slip=slip)
    return sectors


def read_runner(path):
    sectors = {}
    with open(path) as handle:
        for line in handle:
            if not line.startswith("sector "):
                continue
            match = RUNNER.match(line.strip())
            if not match:
                print(f"line does not parse: {line.strip()}")
                sys.exit(1)
            index, data, forced, passes, iterations, syndrome, errors = map(int, match.groups())
            sectors[index] = dict(failed=not data or not syndrome or errors != 0, passes=passes,
                                  iterations=iterations, forced=forced)
    return sectors


def totals(label, sectors):
    count = len(sectors)
    failed = sum(s["failed"] for s in sectors.values())
    forced = sum(s["forced"] for s in sectors.values())
    passes = sum(s["passes"] for s in sectors.values()) / count
    iterations = sum(s["iterations"] for s in sectors.values()) / count
    print(f"{label:24s} {count:4d} sectors, {failed:3d} failed, {forced:3d} forced, "
          f"passes {passes:.2f}, iterations {iterations:.2f}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("block_log")
    parser.add_argument("runner_load")
    parser.add_argument("runner_alone")
    args = parser.parse_args()

    block = read_block(args.block_log)
    load = read_runner(args.runner_load)
    alone = read_runner(args.runner_alone)
    if not block or set(block) != set(load) or set(block) != set(alone):
        print(f"sectors differ: block {len(block)}, runner {len(load)} and {len(alone)}")
        sys.exit(1)

    print(args.block_log)
    print(f"{'sector':>6s}  {'block':>22s}  {'runner back to back':>22s}  {'runner alone':>14s}")
    for index in sorted(block):
        b, l, a = block[index], load[index], alone[index]
        print(f"{index:6d}  {'FAIL' if b['failed'] else 'ok':>4s} p{b['passes']} i{b['iterations']:3d}"
              f" forced {b['forced']} slip {b['slip']}"
              f"  {'FAIL' if l['failed'] else 'ok':>4s} p{l['passes']} i{l['iterations']:3d} forced {l['forced']}"
              f"  {'FAIL' if a['failed'] else 'ok':>4s} p{a['passes']} i{a['iterations']:3d}")
    totals("block", block)
    totals("runner back to back", load)
    totals("runner alone", alone)
    failed = [i for i in block if block[i]["failed"]]
    print(f"block failures that decode alone: {sum(not alone[i]['failed'] for i in failed)} of "
          f"{len(failed)}, under the runner's scheduler: {sum(not load[i]['failed'] for i in failed)}"
          f" of {len(failed)}")


if __name__ == "__main__":
    main()
