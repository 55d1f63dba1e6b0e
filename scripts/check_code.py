#!/usr/bin/env python3
# =============================================================================
# check_code.py : checks of the QC-LDPC code package
# =============================================================================
"""Check rtl/flw_code_pkg.sv against the code rules.

Every check reads the tables from the committed package text, so the
check covers what the RTL compiles. Any failure, including a crash or a
table that can't be parsed, gives a non-zero exit.
"""

import argparse
import itertools
import pathlib
import re
import subprocess
import sys
import tempfile
import time

import galois
import numpy as np

# =============================================================================
# Required figures
# =============================================================================

LAYERS = 12
COLUMNS = 144
INFO_COLUMNS = 132
Z = 256
EDGES = 421
GROUPS = 3
OTHERS = 2
INFO_PER_LAYER = 33
HAZARD_WINDOW = 8
CODEWORDS = 3
SEED = 7

LAYER_GROUP = [0, 1, 2, 0, 1, 2, 1, 0, 2, 0, 1, 2]
GROUP_NAMES = ["CODE_GROUP_A", "CODE_GROUP_B", "CODE_GROUP_C"]

ROOT = pathlib.Path(__file__).resolve().parent.parent
PACKAGE = ROOT / "rtl" / "flw_code_pkg.sv"
GENERATOR = ROOT / "scripts" / "gen_code.py"


class CheckError(Exception):
    pass


def require(condition, message):
    if not condition:
        raise CheckError(message)


# =============================================================================
# Package parser
# =============================================================================

NUMBER = r"(\d+)'([bd])(\d+)"


def number(match):
    width, base, digits = match
    value = int(digits, 2 if base == "b" else 10)
    require(value < (1 << int(width)), "literal {}'{}{} overflows".format(width, base, digits))
    return value


def table_body(text, name):
    match = re.search(r"localparam\s+\w+\s+" + name + r"\[[^=]*=\s*'\{(.*?)\n\s*\};", text, re.S)
    require(match is not None, "table {} not found".format(name))
    return match.group(1)


def table_lines(text, name):
    lines = [line.strip().rstrip(",") for line in table_body(text, name).splitlines()]
    return [line for line in lines if line]


def parse_package(text):
    pkg = {}
    for name in (
        "CODE_LAYERS",
        "CODE_COLUMNS",
        "CODE_INFO_COLUMNS",
        "CODE_Z",
        "CODE_EDGES",
        "CODE_GROUPS",
        "CODE_OTHERS",
    ):
        match = re.search(r"localparam\s+int\s+unsigned\s+" + name + r"\s*=\s*(\d+)\s*;", text)
        require(match is not None, "constant {} not found".format(name))
        pkg[name] = int(match.group(1))

    groups = table_lines(text, "CODE_LAYER_GROUP")
    require(all(g in GROUP_NAMES for g in groups), "CODE_LAYER_GROUP has an unknown entry")
    pkg["layer_group"] = [GROUP_NAMES.index(g) for g in groups]

    for name, key in (("CODE_LAYER_START", "layer_start"), ("CODE_LAYER_LENGTH", "layer_length")):
        entries = table_lines(text, name)
        values = []
        for entry in entries:
            match = re.fullmatch(NUMBER, entry)
            require(match is not None, "{} entry '{}' not parsed".format(name, entry))
            values.append(number(match.groups()))
        pkg[key] = values

    circ = r"'\{\s*" + NUMBER + r",\s*" + NUMBER + r",\s*" + NUMBER + r"\s*\}"
    edge_pattern = re.compile(
        r"'\{\s*"
        + NUMBER
        + r",\s*"
        + NUMBER
        + r",\s*"
        + NUMBER
        + r",\s*"
        + NUMBER
        + r",\s*"
        + NUMBER
        + r",\s*'\{\s*0:\s*"
        + circ
        + r",\s*1:\s*"
        + circ
        + r"\s*\}\s*\}"
    )
    edges = []
    for line in table_lines(text, "CODE_SCHEDULE"):
        match = edge_pattern.fullmatch(line)
        require(match is not None, "CODE_SCHEDULE line '{}' not parsed".format(line))
        values = [number(match.groups()[i : i + 3]) for i in range(0, 33, 3)]
        edges.append(
            {
                "layer": values[0],
                "column": values[1],
                "shift": values[2],
                "first": values[3],
                "last": values[4],
                "others": [tuple(values[5:8]), tuple(values[8:11])],
            }
        )
    pkg["schedule"] = edges

    column_pattern = re.compile(r"'\{\s*" + circ + r",\s*" + circ + r",\s*" + circ + r"\s*\}")
    columns = []
    for line in table_lines(text, "CODE_COLUMN_CIRCS"):
        match = column_pattern.fullmatch(line)
        require(match is not None, "CODE_COLUMN_CIRCS line '{}' not parsed".format(line))
        values = [number(match.groups()[i : i + 3]) for i in range(0, 27, 3)]
        columns.append([tuple(values[i : i + 3]) for i in range(0, 9, 3)])
    pkg["columns"] = columns
    return pkg


def base_matrix(pkg):
    """LAYERS x COLUMNS shifts from the column table, -1 where empty."""
    base = np.full((LAYERS, COLUMNS), -1, dtype=np.int64)
    for column, slots in enumerate(pkg["columns"]):
        for group, (valid, layer, shift) in enumerate(slots):
            if not valid:
                require((layer, shift) == (0, 0), "column {} slot {} invalid but not zero".format(column, group))
                continue
            require(layer < LAYERS, "column {} slot {} layer {} out of range".format(column, group, layer))
            require(shift < Z, "column {} slot {} shift {} out of range".format(column, group, shift))
            require(
                pkg["layer_group"][layer] == group,
                "column {} slot {} holds layer {} of another group".format(column, group, layer),
            )
            require(base[layer, column] < 0, "column {} layer {} appears twice".format(column, layer))
            base[layer, column] = shift
    return base


def rot(x, shift):
    """rot(x, s)[i] = x[(i + s) mod Z], along the last axis."""
    return np.roll(x, -shift, axis=-1)


# =============================================================================
# Checks
# =============================================================================


def check_generator(data, package):
    with tempfile.TemporaryDirectory() as folder:
        output = pathlib.Path(folder) / "flw_code_pkg.sv"
        subprocess.run(
            [sys.executable, str(GENERATOR), "-o", str(output)],
            check=True,
            cwd=str(ROOT),
            timeout=120,
        )
        fresh = output.read_bytes()
    require(fresh == data, "{} differs from the generator output".format(package))
    return "package matches generator"


def check_structure(pkg, base):
    for name, value in (
        ("CODE_LAYERS", LAYERS),
        ("CODE_COLUMNS", COLUMNS),
        ("CODE_INFO_COLUMNS", INFO_COLUMNS),
        ("CODE_Z", Z),
        ("CODE_EDGES", EDGES),
        ("CODE_GROUPS", GROUPS),
        ("CODE_OTHERS", OTHERS),
    ):
        require(pkg[name] == value, "{} is {}, not {}".format(name, pkg[name], value))
    require(pkg["layer_group"] == LAYER_GROUP, "CODE_LAYER_GROUP is not A B C A B C B A C A B C")
    require(len(pkg["columns"]) == COLUMNS, "CODE_COLUMN_CIRCS has {} rows".format(len(pkg["columns"])))

    present = base >= 0
    info = present[:, :INFO_COLUMNS]
    require((info.sum(axis=0) == 3).all(), "an information column does not have weight 3")
    require((info.sum(axis=1) == INFO_PER_LAYER).all(), "a layer does not have 33 information circulants")

    expected = np.full((LAYERS, COLUMNS - INFO_COLUMNS), -1, dtype=np.int64)
    expected[[0, 6, 11], 0] = [1, 0, 1]
    for t in range(1, LAYERS):
        expected[t - 1, t] = 0
        expected[t, t] = 0
    require((base[:, INFO_COLUMNS:] == expected).all(), "parity columns are not the staircase")
    require(int(present.sum()) == EDGES, "base matrix has {} circulants".format(int(present.sum())))
    return "structure"


def check_groups(base):
    for column in range(COLUMNS):
        for group in range(GROUPS):
            layers = [r for r in range(LAYERS) if base[r, column] >= 0 and LAYER_GROUP[r] == group]
            require(len(layers) <= 1, "column {} has {} circulants in group {}".format(column, len(layers), "ABC"[group]))
    return "group rule"


def check_girth(base):
    """No 4-cycle: the base-matrix shift rule, then the expanded matrix."""
    present = base >= 0
    for r1, r2 in itertools.combinations(range(LAYERS), 2):
        both = np.flatnonzero(present[r1] & present[r2])
        diffs = (base[r1, both] - base[r2, both]) % Z
        require(
            len(np.unique(diffs)) == len(diffs),
            "4-cycle: layers {} and {} repeat a shift difference".format(r1, r2),
        )

    # Expanded H: two checks may share at most one bit
    rows = []
    for layer in range(LAYERS):
        columns = np.flatnonzero(present[layer])
        i = np.arange(Z)[:, None]
        bits = columns[None, :] * Z + (i + base[layer, columns][None, :]) % Z
        rows.append(np.sort(bits, axis=1))
    keys = []
    for bits in rows:
        first, second = np.triu_indices(bits.shape[1], 1)
        keys.append(bits[:, first].astype(np.int64) * (COLUMNS * Z) + bits[:, second])
    keys = np.concatenate([k.ravel() for k in keys])
    require(len(np.unique(keys)) == len(keys), "expanded H has two checks sharing two bits")
    return int(len(keys))


def count_six_cycles(base):
    """Number of 6-cycles in the expanded Tanner graph."""
    present = base >= 0
    hist = np.zeros((LAYERS, LAYERS, Z), dtype=np.int64)
    for column in range(COLUMNS):
        layers = np.flatnonzero(present[:, column])
        for r1, r2 in itertools.permutations(layers, 2):
            hist[r1, r2, (base[r1, column] - base[r2, column]) % Z] += 1
    # Closed walks a -> b -> c -> a whose differences sum to zero
    index = (np.arange(Z)[:, None] - np.arange(Z)[None, :]) % Z
    reverse = (-np.arange(Z)) % Z
    ordered = 0
    for a, b, c in itertools.permutations(range(LAYERS), 3):
        if not (hist[a, b].any() and hist[b, c].any() and hist[c, a].any()):
            continue
        two_step = hist[b, c][index] @ hist[a, b]
        ordered += int(two_step @ hist[c, a][reverse])
    # Drop the walks that stay inside one weight-3 column
    ordered -= 6 * int((present.sum(axis=0) == 3).sum())
    require(ordered % 6 == 0, "6-cycle count {} is not a multiple of 6".format(ordered))
    return ordered // 6 * Z


def check_schedule(pkg, base):
    edges = pkg["schedule"]
    require(len(edges) == EDGES, "CODE_SCHEDULE has {} entries".format(len(edges)))
    layers = [e["layer"] for e in edges]
    require(layers == sorted(layers), "schedule layers are not in order 0..11")
    seen = set()
    for index, edge in enumerate(edges):
        key = (edge["layer"], edge["column"])
        require(edge["column"] < COLUMNS, "entry {} column out of range".format(index))
        require(key not in seen, "entry {} repeats layer {} column {}".format(index, *key))
        seen.add(key)
        require(base[key] == edge["shift"], "entry {} shift disagrees with the column table".format(index))
    require(len(seen) == int((base >= 0).sum()), "schedule misses circulants")

    nearest = None
    for layer in range(LAYERS):
        start = pkg["layer_start"][layer]
        length = pkg["layer_length"][layer]
        positions = [i for i, e in enumerate(edges) if e["layer"] == layer]
        require(positions == list(range(start, start + length)), "layer {} start or length wrong".format(layer))
        for offset, index in enumerate(positions):
            edge = edges[index]
            require(edge["first"] == (offset == 0), "entry {} first_in_layer wrong".format(index))
            require(edge["last"] == (offset == length - 1), "entry {} last_in_layer wrong".format(index))

        # Schedule rule, across the iteration boundary for layer 0
        previous = (layer - 1) % LAYERS
        shared = [o for o, i in enumerate(positions) if base[previous, edges[i]["column"]] >= 0]
        if shared:
            offset = shared[0]
            require(
                offset >= HAZARD_WINDOW,
                "layer {} position {} reads column {} of layer {}".format(
                    layer, offset, edges[positions[offset]]["column"], previous
                ),
            )
            nearest = offset if nearest is None else min(nearest, offset)

    # Other circulants, next in processing order first
    for index, edge in enumerate(edges):
        column = edge["column"]
        order = [(edge["layer"] + step) % LAYERS for step in range(1, LAYERS)]
        expected = [(1, r, int(base[r, column])) for r in order if base[r, column] >= 0]
        expected += [(0, 0, 0)] * (OTHERS - len(expected))
        require(edge["others"] == expected, "entry {} others disagree with the column table".format(index))
    return nearest


def expanded_h(base):
    """Full parity-check matrix as uint8, bit n = 256*j + i."""
    h = np.zeros((LAYERS * Z, COLUMNS * Z), dtype=np.uint8)
    i = np.arange(Z)
    for layer, column in zip(*np.nonzero(base >= 0)):
        h[layer * Z + i, column * Z + (i + base[layer, column]) % Z] = 1
    return h


def check_rank(h):
    """Rank of H over GF(2).

    The rank is taken on the 3,072 parity columns, because elimination over
    all 36,864 columns is twelve times as wide. A square part of full rank
    gives H full row rank.
    """
    gf2 = galois.GF(2)
    rank = int(np.linalg.matrix_rank(gf2(h[:, INFO_COLUMNS * Z :])))
    require(rank == LAYERS * Z, "rank of H is {}, not {}".format(rank, LAYERS * Z))
    return rank


def encode(base, info):
    """Staircase encoder on information blocks x[j], j < 132."""
    acc = np.zeros((LAYERS, Z), dtype=np.uint8)
    for layer in range(LAYERS):
        for column in np.flatnonzero(base[layer, :INFO_COLUMNS] >= 0):
            acc[layer] ^= rot(info[column], int(base[layer, column]))
    parity = np.zeros((LAYERS, Z), dtype=np.uint8)
    parity[0] = np.bitwise_xor.reduce(acc, axis=0)
    parity[1] = acc[0] ^ rot(parity[0], 1)
    for t in range(1, LAYERS - 1):
        parity[t + 1] = acc[t] ^ parity[t]
        if t == 6:
            parity[t + 1] ^= parity[0]
    return np.concatenate([info, parity]).reshape(-1)


def check_encoding(base, h):
    rng = np.random.default_rng(SEED)
    for word in range(CODEWORDS):
        info = rng.integers(0, 2, size=(INFO_COLUMNS, Z), dtype=np.uint8)
        codeword = encode(base, info)
        syndrome = h[:, codeword.astype(bool)].sum(axis=1, dtype=np.int64) % 2
        require(not syndrome.any(), "codeword {} has syndrome weight {}".format(word, int(syndrome.sum())))
    return CODEWORDS


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--package", type=pathlib.Path, default=PACKAGE)
    args = parser.parse_args(argv)

    started = time.monotonic()
    failures = []
    results = {}

    def run(name, function, *values):
        try:
            results[name] = function(*values)
        except Exception as error:  # a crash is a failure, never a pass
            failures.append("{}: {}: {}".format(name, type(error).__name__, error))
            results[name] = None

    data = b""
    try:
        data = args.package.read_bytes()
        pkg = parse_package(data.decode("ascii"))
        base = base_matrix(pkg)
    except Exception as error:
        failures.append("parse: {}: {}".format(type(error).__name__, error))
        pkg = base = None

    run("generator", check_generator, data, args.package)
    if pkg is not None:
        run("structure", check_structure, pkg, base)
        run("groups", check_groups, base)
        run("girth", check_girth, base)
        run("six_cycles", count_six_cycles, base)
        run("schedule", check_schedule, pkg, base)
        run("matrix", expanded_h, base)
        if results["matrix"] is not None:
            run("rank", check_rank, results["matrix"])
            run("encoding", check_encoding, base, results["matrix"])

    for failure in failures:
        print("code-check: " + failure, file=sys.stderr)
    elapsed = time.monotonic() - started
    if failures:
        print("code-check: FAIL, {} check(s) failed ({:.1f} s)".format(len(failures), elapsed))
        return 1
    print(
        "code-check: PASS, package matches generator, no 4-cycles ({} check pairs), "
        "{} 6-cycles, group rule met, first shared column at layer position {}, "
        "rank {}, {} codewords with zero syndrome ({:.1f} s)".format(
            results["girth"],
            results["six_cycles"],
            results["schedule"],
            results["rank"],
            results["encoding"],
            elapsed,
        )
    )
    return 0


if __name__ == "__main__":
    sys.exit(main())
