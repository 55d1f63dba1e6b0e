#!/usr/bin/env python3
# =============================================================================
# gen_code.py : QC-LDPC base matrix and schedule generator
# =============================================================================
"""Write rtl/flw_code_pkg.sv, the QC-LDPC base matrix and decoder schedule.

The output depends only on SEED and this script, so every run writes the
same bytes.
"""

import argparse
import itertools
import pathlib
import sys

import numpy as np

# =============================================================================
# Code dimensions
# =============================================================================

LAYERS = 12
COLUMNS = 144
INFO_COLUMNS = 132
Z = 256
GROUPS = 3
OTHERS = 2
SEED = 20240611

GROUP_NAMES = "ABC"
LAYER_GROUP = [0, 1, 2, 0, 1, 2, 1, 0, 2, 0, 1, 2]

# Column 132 carries the p0 block, 133..143 are the staircase
PARITY_P0 = [(0, 1), (6, 0), (11, 1)]

OUTPUT = pathlib.Path(__file__).resolve().parent.parent / "rtl" / "flw_code_pkg.sv"


# =============================================================================
# Base matrix
# =============================================================================


def parity_columns():
    """Return {column: [(layer, shift), ...]} for the staircase part."""
    table = {INFO_COLUMNS: list(PARITY_P0)}
    for t in range(1, LAYERS):
        table[INFO_COLUMNS + t] = [(t - 1, 0), (t, 0)]
    return table


def adjacent(r1, r2):
    return (r1 - r2) % LAYERS in (1, LAYERS - 1)


def group_rows():
    return [[r for r in range(LAYERS) if LAYER_GROUP[r] == g] for g in range(GROUPS)]


def parallel_classes():
    """List every set of four triples that covers each layer exactly once.

    A triple holds one layer of each group, and no two of its layers are
    neighbours in processing order, so an information column is never
    shared by consecutive layers.
    """
    rows_a, rows_b, rows_c = group_rows()
    classes = []
    for perm_b in itertools.permutations(rows_b):
        for perm_c in itertools.permutations(rows_c):
            triples = list(zip(rows_a, perm_b, perm_c))
            if not any(
                adjacent(a, b) or adjacent(b, c) or adjacent(a, c) for a, b, c in triples
            ):
                classes.append(triples)
    return classes


def choose_supports(rng):
    """Pick the three layers of every information column.

    Whole parallel classes are added, so every layer ends with exactly 33
    information circulants. Each class is chosen to keep the layer-pair
    counts level, which spreads the Tanner graph evenly.
    """
    classes = parallel_classes()
    if not classes:
        raise RuntimeError("no parallel class meets the adjacency rule")
    pair_count = np.zeros((LAYERS, LAYERS), dtype=np.int64)
    supports = []
    for _ in range(INFO_COLUMNS // len(classes[0])):
        costs = np.array(
            [
                sum(
                    pair_count[a, b] + pair_count[b, c] + pair_count[a, c]
                    for a, b, c in triples
                )
                for triples in classes
            ]
        )
        best = np.flatnonzero(costs == costs.min())
        triples = classes[int(rng.choice(best))]
        order = rng.permutation(len(triples))
        for index in order:
            a, b, c = triples[index]
            for r1, r2 in ((a, b), (b, c), (a, c)):
                pair_count[r1, r2] += 1
                pair_count[r2, r1] += 1
            supports.append((a, b, c))
    return supports


# Entry [v, u] is (v - u) mod Z
CIRCULANT_INDEX = (np.arange(Z)[:, None] - np.arange(Z)[None, :]) % Z


def circular_convolve(x, y):
    """Exact integer circular convolution of two length-Z count vectors."""
    return y[CIRCULANT_INDEX] @ x


def choose_shifts(supports, rng):
    """Choose the shifts of the information columns one column at a time.

    hist[x, y, v] counts the columns already placed that hold layers x and
    y with s_x - s_y = v. A repeated difference is a 4-cycle and is refused.
    Among the rest the pair of differences that closes the fewest 6-cycles
    is taken, ties broken at random.
    """
    hist = np.zeros((LAYERS, LAYERS, Z), dtype=np.int64)

    def add_column(circs):
        for (r1, s1), (r2, s2) in itertools.permutations(circs, 2):
            hist[r1, r2, (s1 - s2) % Z] += 1

    for circs in parity_columns().values():
        add_column(circs)

    def paths(a, b):
        # Count of two-step paths b -> r -> a by sum of differences
        total = np.zeros(Z, dtype=np.int64)
        for r in range(LAYERS):
            if r in (a, b) or not hist[b, r].any() or not hist[r, a].any():
                continue
            total += circular_convolve(hist[b, r], hist[r, a])
        return total

    values = np.arange(Z)
    shifts = []
    for a, b, c in supports:
        # Cost of each difference, indexed by d_ab and d_bc
        d_ab = values[:, None]
        d_bc = values[None, :]
        d_ca = (-(d_ab + d_bc)) % Z
        cost = (
            paths(a, b)[(-d_ab) % Z]
            + paths(b, c)[(-d_bc) % Z]
            + paths(c, a)[(-d_ca) % Z]
        )
        forbidden = (hist[a, b][d_ab] > 0) | (hist[b, c][d_bc] > 0) | (hist[c, a][d_ca] > 0)
        cost = np.where(forbidden, np.iinfo(np.int64).max, cost)
        best = np.flatnonzero(cost == cost.min())
        if cost.flat[best[0]] == np.iinfo(np.int64).max:
            raise RuntimeError("no 4-cycle-free shift left")
        pick = int(rng.choice(best))
        diff_ab, diff_bc = divmod(pick, Z)
        s_b = int(rng.integers(Z))
        s_a = (s_b + diff_ab) % Z
        s_c = (s_b - diff_bc) % Z
        circs = [(a, s_a), (b, s_b), (c, s_c)]
        add_column(circs)
        shifts.append(circs)
    return shifts


def build_base_matrix():
    """Return a LAYERS x COLUMNS array of shifts, -1 where no circulant."""
    rng = np.random.default_rng(SEED)
    supports = choose_supports(rng)
    info = choose_shifts(supports, rng)
    base = np.full((LAYERS, COLUMNS), -1, dtype=np.int64)
    for column, circs in enumerate(info):
        for layer, shift in circs:
            base[layer, column] = shift
    for column, circs in parity_columns().items():
        for layer, shift in circs:
            base[layer, column] = shift
    return base


# =============================================================================
# Decoder schedule
# =============================================================================


def layer_order(base, layer):
    """Order the columns of one layer for processing.

    Columns shared with the next layer go first, so their write-back is
    early. Columns shared with the previous layer go last, so the write of
    that layer is done before they are read again.
    """
    previous = (layer - 1) % LAYERS
    following = (layer + 1) % LAYERS
    columns = np.flatnonzero(base[layer] >= 0)

    def key(column):
        in_previous = base[previous, column] >= 0
        in_following = base[following, column] >= 0
        if in_previous:
            rank = 2
        elif in_following:
            rank = 0
        else:
            rank = 1
        return (rank, int(column))

    return sorted((int(c) for c in columns), key=key)


def build_schedule(base):
    """Return the schedule as a list of dicts in processing order."""
    edges = []
    for layer in range(LAYERS):
        order = layer_order(base, layer)
        for position, column in enumerate(order):
            edges.append(
                {
                    "layer": layer,
                    "column": column,
                    "shift": int(base[layer, column]),
                    "first": position == 0,
                    "last": position == len(order) - 1,
                }
            )

    # Other circulants of the column, in processing order after this one
    for edge in edges:
        layers = [(edge["layer"] + step) % LAYERS for step in range(1, LAYERS)]
        others = [(r, int(base[r, edge["column"]])) for r in layers if base[r, edge["column"]] >= 0]
        edge["others"] = others
    return edges


def layer_starts(edges):
    starts = []
    lengths = []
    for layer in range(LAYERS):
        positions = [i for i, edge in enumerate(edges) if edge["layer"] == layer]
        starts.append(positions[0])
        lengths.append(len(positions))
    return starts, lengths


# =============================================================================
# SystemVerilog output
# =============================================================================


def rule(title):
    line = "  // " + "=" * 75
    return [line, "  // " + title, line]


def clog2(value):
    return (value - 1).bit_length()


def literal(width, value):
    return "{}'d{}".format(width, value)


def circ_field(valid, layer, shift):
    """One code_circ_t literal, padded so the columns line up."""
    layer_text = (literal(clog2(LAYERS), layer) + ",").ljust(len(literal(clog2(LAYERS), LAYERS)) + 1)
    return "'{{1'b{:d}, {} {}}}".format(valid, layer_text, literal(clog2(Z), shift))


def pad_fields(rows):
    """Left-align each comma-separated field of the rows into columns."""
    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]))]
    lines = []
    for row in rows:
        parts = []
        for i, field in enumerate(row):
            if i < len(row) - 1:
                parts.append((field + ",").ljust(widths[i] + 2))
            else:
                parts.append(field)
        lines.append("".join(parts).rstrip())
    return lines


def render(base, edges):
    starts, lengths = layer_starts(edges)
    max_length = max(lengths)
    out = []
    out.append("// " + "=" * 77)
    out.append("// flw_code_pkg.sv : QC-LDPC base matrix and decoder schedule")
    out.append("// Generated by scripts/gen_code.py, do not edit by hand.")
    out.append("// " + "=" * 77)
    out.append("")
    out.append("package flw_code_pkg;")
    out.append("")
    out += rule("Dimensions")
    out.append("")
    out.append("  // verilog_format: off")
    params = [
        ("CODE_LAYERS", LAYERS),
        ("CODE_COLUMNS", COLUMNS),
        ("CODE_INFO_COLUMNS", INFO_COLUMNS),
        ("CODE_PARITY_COLUMNS", COLUMNS - INFO_COLUMNS),
        ("CODE_Z", Z),
        ("CODE_EDGES", len(edges)),
        ("CODE_GROUPS", GROUPS),
        ("CODE_OTHERS", OTHERS),
        ("CODE_LAYER_LENGTH_MAX", max_length),
    ]
    name_width = max(len(name) for name, _ in params)
    for name, value in params:
        out.append("  localparam int unsigned {} = {};".format(name.ljust(name_width), value))
    out.append("")
    widths = [
        ("CODE_LAYER_W", "$clog2(CODE_LAYERS)"),
        ("CODE_COLUMN_W", "$clog2(CODE_COLUMNS)"),
        ("CODE_SHIFT_W", "$clog2(CODE_Z)"),
        ("CODE_EDGE_W", "$clog2(CODE_EDGES)"),
        ("CODE_LAYER_LENGTH_W", "$clog2(CODE_LAYER_LENGTH_MAX + 1)"),
        ("CODE_GROUP_W", "$clog2(CODE_GROUPS)"),
    ]
    name_width = max(len(name) for name, _ in widths)
    for name, value in widths:
        out.append("  localparam int unsigned {} = {};".format(name.ljust(name_width), value))
    out.append("  // verilog_format: on")
    out.append("")
    out += rule("Types")
    out.append("")
    out.append("  typedef logic [CODE_LAYER_W-1:0] code_layer_t;")
    out.append("  typedef logic [CODE_COLUMN_W-1:0] code_column_t;")
    out.append("  typedef logic [CODE_SHIFT_W-1:0] code_shift_t;")
    out.append("  typedef logic [CODE_EDGE_W-1:0] code_edge_index_t;")
    out.append("  typedef logic [CODE_LAYER_LENGTH_W-1:0] code_layer_length_t;")
    out.append("")
    out.append("  typedef enum logic [CODE_GROUP_W-1:0] {")
    out.append("    CODE_GROUP_A = 2'd0,")
    out.append("    CODE_GROUP_B = 2'd1,")
    out.append("    CODE_GROUP_C = 2'd2")
    out.append("  } code_group_e;")
    out.append("")
    out.append("  // One circulant of a column")
    out.append("  typedef struct packed {")
    out.append("    logic        valid;")
    out.append("    code_layer_t layer;")
    out.append("    code_shift_t shift;")
    out.append("  } code_circ_t;")
    out.append("")
    out.append("  // One schedule entry")
    out.append("  typedef struct packed {")
    out.append("    code_layer_t                  layer;")
    out.append("    code_column_t                 column;")
    out.append("    code_shift_t                  shift;")
    out.append("    logic                         first_in_layer;")
    out.append("    logic                         last_in_layer;")
    out.append("    code_circ_t [CODE_OTHERS-1:0] others;")
    out.append("  } code_edge_t;")
    out.append("")
    out += rule("Layers")
    out.append("")
    out.append("  localparam code_group_e CODE_LAYER_GROUP[CODE_LAYERS] = '{")
    groups = ["CODE_GROUP_" + GROUP_NAMES[g] for g in LAYER_GROUP]
    out.append("      " + ",\n      ".join(groups))
    out.append("  };")
    out.append("")
    out.append("  localparam code_edge_index_t CODE_LAYER_START[CODE_LAYERS] = '{")
    out.append("      " + ",\n      ".join(literal(clog2(len(edges)), s) for s in starts))
    out.append("  };")
    out.append("")
    out.append("  localparam code_layer_length_t CODE_LAYER_LENGTH[CODE_LAYERS] = '{")
    out.append("      " + ",\n      ".join(literal(clog2(max_length + 1), n) for n in lengths))
    out.append("  };")
    out.append("")
    out += rule("Schedule")
    out.append("")
    out.append("  // Entries run in processing order. others[0] is the next circulant of")
    out.append("  // the same column after this one, wrapping into the next iteration,")
    out.append("  // and others[1] the one after that. A weight-2 column leaves")
    out.append("  // others[1] invalid.")
    out.append("  // verilog_format: off")
    out.append("  localparam code_edge_t CODE_SCHEDULE[CODE_EDGES] = '{")
    rows = []
    invalid = (0, 0, 0)
    for edge in edges:
        others = [(1, r, s) for r, s in edge["others"]]
        others += [invalid] * (OTHERS - len(others))
        rows.append(
            [
                "'{" + literal(clog2(LAYERS), edge["layer"]),
                literal(clog2(COLUMNS), edge["column"]),
                literal(clog2(Z), edge["shift"]),
                "1'b{:d}".format(edge["first"]),
                "1'b{:d}".format(edge["last"]),
                "'{{0: {}".format(circ_field(*others[0])),
                "1: {}}}}}".format(circ_field(*others[1])),
            ]
        )
    lines = pad_fields(rows)
    for index, line in enumerate(lines):
        tail = "," if index < len(lines) - 1 else ""
        out.append("      " + line + tail)
    out.append("  };")
    out.append("  // verilog_format: on")
    out.append("")
    out += rule("Columns")
    out.append("")
    out.append("  // Slot g of a column holds its circulant in group g (A, B, C).")
    out.append("  // Parity columns form the staircase. With rot(x, s)[i] = x[(i+s) mod 256]")
    out.append("  // and acc_r the XOR of rot(x_j, s) over the information columns of")
    out.append("  // layer r, the encoder computes")
    out.append("  //   p0      = acc_0 ^ acc_1 ^ ... ^ acc_11      (column 132)")
    out.append("  //   p1      = acc_0 ^ rot(p0, 1)                (column 133)")
    out.append("  //   p_(t+1) = acc_t ^ p_t, t = 1..10            (column 132+t+1)")
    out.append("  // with p0 XORed in again at t = 6.")
    out.append("  // verilog_format: off")
    out.append("  localparam code_circ_t CODE_COLUMN_CIRCS[CODE_COLUMNS][CODE_GROUPS] = '{")
    rows = []
    for column in range(COLUMNS):
        slots = [invalid] * GROUPS
        for layer in range(LAYERS):
            if base[layer, column] >= 0:
                slots[LAYER_GROUP[layer]] = (1, layer, int(base[layer, column]))
        rows.append(
            ["'{" + circ_field(*slots[0])]
            + [circ_field(*slot) for slot in slots[1:-1]]
            + [circ_field(*slots[-1]) + "}"]
        )
    lines = pad_fields(rows)
    for index, line in enumerate(lines):
        tail = "," if index < len(lines) - 1 else ""
        out.append("      " + line + tail)
    out.append("  };")
    out.append("  // verilog_format: on")
    out.append("")
    out.append("endpackage")
    out.append("")
    return "\n".join(out)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-o", "--output", type=pathlib.Path, default=OUTPUT)
    args = parser.parse_args(argv)
    base = build_base_matrix()
    edges = build_schedule(base)
    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_bytes(render(base, edges).encode("ascii"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
