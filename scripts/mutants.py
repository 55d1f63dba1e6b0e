#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run deliberate test bugs
# =============================================================================
"""Draw and run deliberate test bugs (mutants) on a copy of the tree.

  mutants.py draw UNIT COUNT TEST   append COUNT rows for rtl/UNIT/*.sv
      [--module NAME]               ... or for rtl/UNIT/NAME.sv alone
  mutants.py run [-j N] [ID ...]    apply each row to a copy and run its test
  mutants.py one ID FILE            run one row and write its verdict to FILE
  mutants.py report FILE ...        summarize the verdict files of `one`

A row whose waiver starts with "equivalent:" runs its proof dv/mutants/ID.eqy
on the copy instead of its test, with the unmutated file under gold/. Only a
proof that passes settles the row.

A line counts as control logic when it names state, an enable, a handshake,
a counter or a pointer (CONTROL_WORDS below); every other candidate is data.
Half of a draw comes from each group where the unit has enough lines.
"""

import argparse
import os
import random
import re
import resource
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "kind", "waiver"]
HEADER = (
    "# Deliberate test bugs, applied by scripts/mutants.py to a copy of the tree,"
    " never to the product.\n# " + "\t".join(COLUMNS) + "\n"
)
MAX_WAIVED = 2
TIMEOUT_S = int(os.environ.get("MUTANT_TIMEOUT", "1800"))
WALL_S = 3 * TIMEOUT_S
PROOF_TIMEOUT_S = 300
EQUIVALENT = "equivalent:"

CONTROL_WORDS = re.compile(
    r"state|fsm|rst|_en\b|enable|valid|ready|count|cnt|ptr|busy|done|start|last|full|empty",
    re.IGNORECASE,
)
SKIP_LINE = re.compile(
    r"^\s*($|//|/\*|\*|`|(input|output|inout|logic|wire|reg|bit|int|parameter|localparam"
    r"|typedef|import|module|endmodule|package|endpackage|function|endfunction|task|endtask"
    r"|genvar|generate|endgenerate)\b)"
)
ASSERTION = re.compile(r"\b(assert|assume|cover|property|sequence)\b|\$(error|fatal|display)")

# Fault operators, tried in this order: (name, pattern, replacement)
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("lt-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("add-sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub-add", r"(?<=\s)-(?=\s)", "+"),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("band-bor", r"(?<=\s)&(?=\s)", "|"),
    ("bor-band", r"(?<=\s)\|(?=\s)", "&"),
    ("drop-not", r"~(?=[\w(])", ""),
    ("drop-lnot", r"!(?=[\w(])", ""),
    ("const-inc", r"'([dh])([0-9a-fA-F]+)\b", None),
    ("cond-0", r"if \((.+)\)", "if (1'b0)"),
    ("cond-1", r"if \((.+)\)", "if (1'b1)"),
    ("stuck-reg", r"(\w+)_r(\s*<=\s*)\1_nxt\b", r"\1_r\2\1_r"),
]


def candidates(unit, module=None):
    """Lines of the unit's RTL, or of one module of it, that one operator can change."""
    found = []
    for path in sorted((ROOT / "rtl" / unit).glob(f"{module or '*'}.sv")):
        in_assertion = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if in_assertion or ASSERTION.search(text):
                in_assertion = not text.rstrip().endswith(";")
                continue
            if SKIP_LINE.match(text):
                continue
            code = text.split("//")[0]
            ops = [op for op in OPERATORS if re.search(op[1], code)]
            if ops:
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                found.append((path.relative_to(ROOT).as_posix(), number, text, kind))
    return found


def mutate(text, op):
    name, pattern, replacement = op
    code, sep, comment = text.partition("//")
    if name == "const-inc":
        base = {"d": 10, "h": 16}
        step = lambda m: "'" + m.group(1) + format(
            int(m.group(2), base[m.group(1)]) + 1, "d" if m.group(1) == "d" else "x")
        new = re.sub(pattern, step, code, count=1)
    else:
        new = re.sub(pattern, replacement, code, count=1)
    return new + sep + comment


def shuffled(lines, unit):
    """Order lines with shuf and a random source fixed by the unit name."""
    source = ROOT / "build" / "mutants" / f"random-{unit}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_text((unit + "\n") * 200000)
    keys = [str(i) for i in range(len(lines))]
    out = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()
    return [lines[int(k)] for k in out]


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates(args.unit, args.module) if (c[0], str(c[1])) not in taken]
    source = args.module or args.unit
    control = shuffled([c for c in pool if c[3] == "control"], source)
    data = shuffled([c for c in pool if c[3] == "data"], source)
    half = min(len(control), (args.count + 1) // 2)
    picked = control[:half] + data[: args.count - half]
    picked += control[half : half + args.count - len(picked)]
    if len(picked) < args.count:
        where = f"rtl/{args.unit}/{args.module}.sv" if args.module else f"rtl/{args.unit}"
        sys.exit(f"draw: only {len(picked)} candidate lines in {where}")

    # Numbers continue from the highest id of the unit, so that a row taken
    # out of the table never has its id given again
    number = max((int(row["id"].rsplit("-", 1)[1]) for row in rows
                  if row["unit"] == args.unit), default=0)
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    with TABLE.open("a") as table:
        for file, line, text, kind in picked:
            code = text.split("//")[0]
            ops = [op for op in OPERATORS if re.search(op[1], code)]
            op = random.Random(f"{file}:{line}").choice(ops)
            number += 1
            fields = [f"{args.unit}-{number:03d}", args.unit, file, str(line), text,
                      mutate(text, op), args.test, kind, ""]
            table.write("\t".join(fields) + "\n")
            print(f"{fields[0]} {file}:{line} {op[0]} ({kind})")


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    listed = subprocess.run(
        ["git", "ls-files", "-co", "--exclude-standard"],
        cwd=ROOT, capture_output=True, text=True, check=True,
    ).stdout.split("\n")
    for name in filter(None, listed):
        source = ROOT / name
        if source.is_file():
            (dest / name).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, dest / name)


def run_one(row):
    dest = ROOT / "build" / "mutants" / row["id"]
    copy_tree(dest)
    target = dest / row["file"]
    lines = target.read_text().splitlines(keepends=True) if target.exists() else []
    index = int(row["line"]) - 1
    if not 0 <= index < len(lines) or lines[index].rstrip("\n") != row["old"]:
        return "line gone"
    gold = dest / "gold" / row["file"]
    gold.parent.mkdir(parents=True, exist_ok=True)
    gold.write_text("".join(lines))
    lines[index] = row["new"] + "\n"
    target.write_text("".join(lines))
    if row["waiver"].startswith(EQUIVALENT):
        return prove(row, dest)

    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    make = ["make", "-s", "-C", str(dest), "BUILD=build"]
    seeds = subprocess.run(make + [f"seed-list-{row['test']}"], capture_output=True, text=True,
                           env=env).stdout.split()
    if not seeds or seeds == ["none"]:
        return "no result"

    # Seeds run in order and the first one that fails kills the mutant. Each
    # process of a seed's build and run gets TIMEOUT_S seconds of CPU time,
    # so that a busy machine does not time it out, and the seed WALL_S
    # seconds of wall-clock time against a hang.
    with (dest / "mutant.log").open("w") as log:
        for seed in seeds:
            result = dest / "build" / "test" / row["test"] / f"seed{seed}.result"
            try:
                subprocess.run(make + [str(result.relative_to(dest))], stdout=log,
                               stderr=subprocess.STDOUT, env=env, timeout=WALL_S,
                               preexec_fn=lambda: cpu_limit(TIMEOUT_S))
            except subprocess.TimeoutExpired:
                return "timeout"
            fields = result.read_text().split() if result.exists() else []
            verdict = fields[2] if len(fields) == 3 else "no result"
            if verdict == "fail":
                return "killed"
            if verdict != "pass":
                return verdict
    return "survived"


def cpu_limit(seconds):
    """CPU time of this process and its children, each on its own."""
    hard = resource.getrlimit(resource.RLIMIT_CPU)[1]
    soft = seconds if hard == resource.RLIM_INFINITY else min(seconds, hard)
    resource.setrlimit(resource.RLIMIT_CPU, (soft, hard))


def prove(row, dest):
    """Equivalence proof of the mutated copy against the unmutated file, with
    PROOF_TIMEOUT_S seconds of CPU time for each of its processes."""
    proof = dest / "dv" / "mutants" / f"{row['id']}.eqy"
    if not proof.exists():
        return "no proof"
    with (dest / "mutant.log").open("w") as log:
        try:
            done = subprocess.run(["eqy", "-f", "-d", "build/eqy", str(proof.relative_to(dest))],
                                  cwd=dest, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=3 * PROOF_TIMEOUT_S,
                                  preexec_fn=lambda: cpu_limit(PROOF_TIMEOUT_S))
        except subprocess.TimeoutExpired:
            return "timeout"
        except OSError:
            return "no eqy"
    passed = done.returncode == 0 and (dest / "build" / "eqy" / "PASS").exists()
    return "proved" if passed else "not proved"


def select(ids):
    rows = read_table()
    if ids:
        unknown = set(ids) - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"no such mutant: {' '.join(sorted(unknown))}")
        rows = [row for row in rows if row["id"] in ids]
    return rows


def run(args):
    rows = select(args.ids)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(run_one, rows))
    return summarize(rows, verdicts)


def one(args):
    row = select([args.id])[0]
    args.out.write_text(f"{row['id']} {run_one(row)}\n")
    return 0


def report(args):
    # A verdict file that is missing or unreadable counts as a mutant not killed
    verdicts = {}
    for path in args.files:
        fields = path.read_text().split() if path.exists() else []
        if len(fields) >= 2:
            verdicts[fields[0]] = " ".join(fields[1:])
    rows = select([path.name.split(".")[0] for path in args.files])
    return summarize(rows, [verdicts.get(row["id"], "no result") for row in rows])


def summarize(rows, verdicts):
    if not rows:
        print("0 mutants enabled: dv/mutants.tsv has no rows")
        return 0
    waived = [row for row in rows if row["waiver"] and not row["waiver"].startswith(EQUIVALENT)]
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} waived rows, at most {MAX_WAIVED} are allowed")
        return 1

    killed = proved = waived_count = 0
    missed = []
    for row, verdict in zip(rows, verdicts):
        waiver = row["waiver"] and not row["waiver"].startswith(EQUIVALENT)
        note = f"  waived: {row['waiver']}" if waiver and verdict != "killed" else ""
        print(f"{row['id']:<12} {row['kind']:<8} {row['test']:<20} {verdict:<12}"
              f" {row['file']}:{row['line']}{note}")
        if verdict == "killed":
            killed += 1
        elif verdict == "proved":
            proved += 1
        elif waiver:
            waived_count += 1
        else:
            missed.append(f"{row['id']} ({verdict})")
    print(f"mutants: {killed} killed, {proved} proved equivalent, {waived_count} waived,"
          f" {len(missed)} not killed")

    # Repeated last, because a long log is often read from its tail
    if missed:
        print("mutants not killed: " + ", ".join(missed))
    return 1 if missed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", type=Path, help="mutant table (default dv/mutants.tsv)")
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("unit")
    p_draw.add_argument("count", type=int)
    p_draw.add_argument("test")
    p_draw.add_argument("--module", help="draw from rtl/UNIT/MODULE.sv only")
    p_run = sub.add_parser("run")
    p_run.add_argument("-j", "--jobs", type=int, default=2)
    p_run.add_argument("ids", nargs="*")
    p_one = sub.add_parser("one")
    p_one.add_argument("id")
    p_one.add_argument("out", type=Path)
    p_report = sub.add_parser("report")
    p_report.add_argument("files", nargs="*", type=Path)
    args = parser.parse_args()
    if args.table:
        global TABLE
        TABLE = args.table.resolve()
    if args.command == "draw":
        draw(args)
        return 0
    return {"run": run, "one": one, "report": report}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
