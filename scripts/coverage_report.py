#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : line, branch and cover-point report of test runs
# =============================================================================
"""Merge the coverage counts of every test seed and report them over rtl/.

  coverage_report.py --known TESTS --exclusions FILE --minimum PERCENT --out DIR RESULT ...
  coverage_report.py --seeds COUNTS ...

Each RESULT is a result file of make test; its counts are the .dat file of
the same name. The counts are merged with verilator_coverage, then folded
over instances and benches onto the source: a point is hit when any instance
in any bench hit it. Lines are the source lines that the line and if/else
points span, and a line is hit when every point spanning it is hit. Branches
are the arms of every if, case and conditional operator, which Verilator
reports as points of type line (if, elsif, else, case) or branch (if, else,
cond_then, cond_else). An if without an else still has an else arm.

The report fails when a seed outside the known failures left no counts, a
record or an exclusion cannot be read, an exclusion names no point or its
text is not on its line, a cover property of rtl/ or dv/top/ was never hit
(unless an exclusion names it, which then fails once it is hit), or the line
or the branch figure over rtl/ is under the minimum.

With --seeds it lists instead the seeds that hit no point of their own: a
seed after the first of its test is taken out, last seeds first, while
every point it hits is hit by a run that stays.
"""

import argparse
import collections
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SCOPE = "rtl/"
# Cover properties of the design and of the test plan; those of the proof
# harnesses bound into unit benches are reported without a verdict
REQUIRED_COVERS = ("rtl/", "dv/top/")
ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
CONDITIONAL = {"cond_then", "cond_else"}
RECORD = re.compile(r"^C '(.*)' (\d+)$")

Point = collections.namedtuple("Point", "file line column kind arm spans")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def spans(text, line):
    """Source lines of an S attribute such as 10,12-14."""
    if not text:
        return ()
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return tuple(lines)


def relative(name):
    path = Path(name)
    if not path.is_absolute():
        path = ROOT / path
    try:
        return str(path.resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def read_counts(path):
    """Records of one coverage file as (attributes, count)."""
    records = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = RECORD.match(text)
        if not match:
            fail(f"{path}:{number}: record not understood")
        fields = match.group(1).split("\x01")[1:]
        attributes = dict(field.split("\x02", 1) for field in fields)
        records.append((attributes, int(match.group(2))))
    return records


def read_exclusions(path):
    """Entries of PATH[:FIRST[-LAST]] | TEXT ON FIRST | REASON."""
    entries = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        columns = [column.strip() for column in text.split("|")]
        if len(columns) != 3 or not columns[2]:
            fail(f"{path}:{number}: want PATH[:LINE] | TEXT | REASON")
        place, source, reason = columns
        if place.startswith("cover "):
            entries.append({"where": f"{path}:{number}", "cover": place[len("cover "):].strip(),
                            "file": "", "line": 0, "last": 0, "place": place, "reason": reason,
                            "used": 0})
            continue
        name, _, lines = place.partition(":")
        first, _, last = lines.partition("-")
        line = int(first or 0)
        entries.append({"where": f"{path}:{number}", "file": name, "line": line,
                        "last": int(last or line), "place": place, "reason": reason, "used": 0})
        if line:
            text_lines = (ROOT / name).read_text().splitlines() if (ROOT / name).is_file() else []
            found = line <= len(text_lines) and " ".join(source.split()) in " ".join(
                text_lines[line - 1].split())
            if not source or not found:
                fail(f"{path}:{number}: '{source}' is not on line {line} of {name}")
    return entries


def excluded(entries, point):
    for entry in entries:
        if "cover" in entry:
            continue
        if entry["line"]:
            hit = entry["file"] == point.file and entry["line"] <= point.line <= entry["last"]
        else:
            hit = point.file == entry["file"] or point.file.startswith(entry["file"].rstrip("/") + "/")
        if hit:
            entry["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def seeds(paths):
    """Seeds whose points the other runs all hit, from counts TEST/seedN.dat."""
    hits = {}
    for path in paths:
        points = set()
        for attributes, count in read_counts(path):
            name = relative(attributes.get("f", ""))
            if count and (name.startswith(SCOPE) or attributes.get("t") in ("user", "covergroup")):
                points.add((name, attributes.get("l"), attributes.get("n"), attributes.get("o")))
        hits[(path.parent.name, path.stem)] = points
    users = collections.Counter(point for points in hits.values() for point in points)
    first = {}
    for test, seed in sorted(hits, key=lambda run: int(run[1][len("seed"):])):
        first.setdefault(test, seed)
    spare = []
    for run in sorted(hits, key=lambda run: -int(run[1][len("seed"):])):
        if run[1] != first[run[0]] and all(users[point] > 1 for point in hits[run]):
            spare.append(f"{run[0]}/{run[1][len('seed'):]}")
            users.subtract(hits[run])
    print(f"{len(hits)} runs, {len(users)} points hit; {len(spare)} seeds hit no point of their own:")
    print("\n".join(f"  {run}" for run in sorted(spare)))


def main():
    if sys.argv[1:2] == ["--seeds"]:
        seeds([Path(name) for name in sys.argv[2:]])
        return
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", default="")
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("results", nargs="*", type=Path)
    args = parser.parse_args()
    known = set(args.known.split())

    # Seeds and their counts
    counts, missing, skipped = [], [], []
    for result in args.results:
        if not result.is_file():
            fail(f"{result} is missing")
        name, seed, verdict = result.read_text().split()
        data = result.with_suffix(".dat")
        if data.is_file():
            counts.append(data)
        elif name in known:
            skipped.append(f"{name}/{seed}({verdict})")
        else:
            missing.append(f"{name}/{seed}({verdict})")
    if missing:
        fail("no counts from " + " ".join(missing))
    if not counts:
        fail("no counts to merge")

    args.out.mkdir(parents=True, exist_ok=True)
    merged = args.out / "merged.dat"
    try:
        subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(c) for c in counts],
                       check=True, capture_output=True, text=True)
    except (OSError, subprocess.CalledProcessError) as error:
        fail(f"verilator_coverage could not merge the counts: {error}")

    # Fold instances and benches onto the source
    entries = read_exclusions(args.exclusions)
    points = collections.Counter()
    covers = collections.Counter()
    for attributes, count in read_counts(merged):
        name = relative(attributes.get("f", ""))
        kind = attributes.get("t", "")
        if kind in ("user", "covergroup"):
            label = attributes.get("o") or attributes.get("bin", "")
            where = f"{name}:{attributes.get('l')}"
            covers[(where, "(unnamed)" if label == "cover" else label)] += count
            continue
        if not name.startswith(SCOPE):
            continue
        if kind not in ("line", "branch"):
            fail(f"{name}:{attributes.get('l')}: point of type '{kind}' not understood")
        arm = attributes.get("o", "")
        if kind == "branch" and arm not in ARMS:
            fail(f"{name}:{attributes.get('l')}: branch point '{arm}' not understood")
        point = Point(name, int(attributes["l"]), int(attributes.get("n", 0)), kind, arm,
                      spans(attributes.get("S"), int(attributes["l"])))
        points[point] += count

    kept = {point: count for point, count in points.items() if not excluded(entries, point)}
    for entry in entries:
        if "cover" in entry:
            counts_of = [count for (_, label), count in covers.items() if label == entry["cover"]]
            if not counts_of:
                fail(f"{entry['where']}: exclusion names no cover point")
            if any(counts_of):
                fail(f"{entry['where']}: excluded cover point {entry['cover']} is hit, so the "
                     "exclusion is out of date")
            entry["used"] = len(counts_of)
        elif not entry["used"]:
            fail(f"{entry['where']}: exclusion matches no coverage point")

    # Line and branch figures per file
    line_hit = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    missed = []
    for point, count in sorted(kept.items()):
        if point.arm not in CONDITIONAL:
            for line in point.spans:
                previous = line_hit[point.file].get(line, True)
                line_hit[point.file][line] = previous and count > 0
        if point.arm in ARMS:
            branches[point.file][0] += count > 0
            branches[point.file][1] += 1
        if count == 0:
            missed.append(f"{point.file}:{point.line}:{point.column} {point.kind} {point.arm}")

    files = sorted(set(line_hit) | set(branches))
    rows, units = [], collections.defaultdict(lambda: [0, 0, 0, 0])
    for name in files:
        lines = line_hit[name].values()
        figures = [sum(lines), len(lines)] + branches[name]
        parts = Path(name).parts
        unit = parts[1] if len(parts) > 2 else "top"
        units[unit] = [a + b for a, b in zip(units[unit], figures)]
        rows.append((name, figures))
    total = [sum(f[i] for _, f in rows) for i in range(4)]

    def row(label, figures):
        return (f"{label:40s} {figures[0]:6d}/{figures[1]:<6d} {percent(*figures[:2]):6.1f}%"
                f" {figures[2]:6d}/{figures[3]:<6d} {percent(*figures[2:]):6.1f}%")

    report = [f"{'file':40s} {'lines':>21s} {'branches':>21s}"]
    report += [row(name, figures) for name, figures in rows]
    report += ["", f"{'unit':40s} {'lines':>21s} {'branches':>21s}"]
    report += [row(unit, figures) for unit, figures in sorted(units.items())]
    report += ["", row("total over " + SCOPE, total), ""]
    report += [f"excluded: {e['place']} ({e['used']} points) {e['reason']}" for e in entries]
    report += [f"not counted: {' '.join(skipped)} (known failures that left no counts)"] * bool(skipped)
    report += [""]
    missed_covers = []
    for (where, label), count in sorted(covers.items()):
        required = where.startswith(REQUIRED_COVERS) and not any(
            entry.get("cover") == label for entry in entries)
        state = "hit   " if count else "MISSED" if required else "unhit "
        report.append(f"cover {state} {count:8d}  {label}  ({where})")
        if required and not count:
            missed_covers.append(label)

    # Points left unhit, and the annotated source of rtl/
    (args.out / "missed.txt").write_text("".join(line + "\n" for line in missed))
    scoped = args.out / "rtl.dat"
    with scoped.open("w") as stream:
        stream.write("# SystemC::Coverage-3\n")
        for point, count in sorted(kept.items()):
            keys = {"f": point.file, "l": point.line, "n": point.column, "t": point.kind,
                    "page": f"v_{point.kind}/{Path(point.file).stem}", "o": point.arm}
            if point.spans:
                keys["S"] = ",".join(str(line) for line in point.spans)
            text = "".join(f"\x01{key}\x02{value}" for key, value in keys.items())
            stream.write(f"C '{text}' {count}\n")
    try:
        subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotated"),
                        "--annotate-points", str(scoped)], check=True, capture_output=True,
                       text=True, cwd=ROOT)
    except (OSError, subprocess.CalledProcessError) as error:
        fail(f"verilator_coverage could not annotate the source: {error}")

    (args.out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"{len(counts)} seeds merged; unhit points in {args.out / 'missed.txt'}, "
          f"annotated source in {args.out / 'annotated'}")

    failures = []
    if percent(*total[:2]) < args.minimum:
        failures.append(f"line coverage {percent(*total[:2]):.1f}% under {args.minimum:g}%")
    if percent(*total[2:]) < args.minimum:
        failures.append(f"branch coverage {percent(*total[2:]):.1f}% under {args.minimum:g}%")
    if not covers:
        failures.append("no cover points in the counts")
    if missed_covers:
        failures.append(f"{len(missed_covers)} cover points missed")
    if failures:
        fail("; ".join(failures))
    print("coverage met")


if __name__ == "__main__":
    main()
