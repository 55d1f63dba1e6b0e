#!/usr/bin/env python3
# =============================================================================
# sram_bits.py : SRAM bits of every RAM wrapper instance in the design
# =============================================================================
"""Count depth times width of every RAM wrapper instance under a top module.

  sram_bits.py AST_JSON LIMIT

AST_JSON is slang's --ast-json dump of the elaborated design. The script prints
one line per instance with its logical and tiled bits, then both totals, and
exits non-zero when no instance is found, an instance lacks its parameters, or
the logical total is not below LIMIT. The tiled bits are those of the macros
that the wrapper builds the array from (rows x columns of the macro shape), or
the logical bits where it builds registers.
"""

import json
import sys

WRAPPERS = ("flw_ram_sp", "flw_ram_1r1w")


def number(text):
    """Value of a parameter as slang prints it: 5, 1'b1 or 64'sd82413."""
    text = str(text)
    if "'" not in text:
        return int(text)
    base = text.split("'", 1)[1].lstrip("sS")
    digits = base[1:].replace("_", "")
    return int(digits, {"b": 2, "o": 8, "d": 10, "h": 16}[base[0].lower()])


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    tree = json.load(open(sys.argv[1]))
    limit = int(sys.argv[2])

    # Instance bodies are dumped once and referenced by address afterwards
    bodies = {}

    def index(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and "addr" in node:
                bodies[str(node["addr"])] = node
            for value in node.values():
                index(value)
        elif isinstance(node, list):
            for value in node:
                index(value)

    index(tree)

    found = []

    def walk(node, path):
        if isinstance(node, dict):
            kind = node.get("kind")
            name = node.get("name", "")
            if kind == "Instance":
                body = node.get("body")
                if isinstance(body, str):
                    body = bodies.get(body.split()[0])
                if body is None:
                    sys.exit(f"sram: no body for instance {path}.{name}")
                here = f"{path}.{name}"
                if body.get("name") in WRAPPERS:
                    params = {m["name"]: m.get("value") for m in body.get("members", [])
                              if isinstance(m, dict) and m.get("kind") == "Parameter"}
                    needed = ("DEPTH", "WIDTH", "USE_MACROS", "MACRO_DEPTH", "MACRO_WIDTH",
                              "ROWS", "COLUMNS", "TILED_BITS")
                    missing = [n for n in needed if params.get(n) is None]
                    if missing:
                        sys.exit(f"sram: {here} lacks {', '.join(missing)}")
                    value = {n: number(params[n]) for n in needed}
                    found.append((here, body["name"], value))
                    return
                walk(body, here)
                return
            step = f"{path}.{name}" if kind in ("GenerateBlock", "GenerateBlockArray") else path
            for value in node.values():
                walk(value, step)
        elif isinstance(node, list):
            for value in node:
                walk(value, path)

    walk(tree, "")
    if not found:
        sys.exit("sram: no RAM wrapper instance found")

    total = 0
    tiled = 0
    macros = 0
    registers = 0
    print(f"{'instance':58s} {'wrapper':13s} {'logical':>19s} {'tiling':>17s} {'tiled':>9s}")
    for path, kind, v in found:
        bits = v["DEPTH"] * v["WIDTH"]
        if v["USE_MACROS"]:
            tiling = f"{v['ROWS']} x {v['COLUMNS']} of {v['MACRO_DEPTH']}x{v['MACRO_WIDTH']}"
            macros += v["ROWS"] * v["COLUMNS"]
        else:
            tiling = "registers"
            registers += bits
        total += bits
        tiled += v["TILED_BITS"]
        print(f"{path.lstrip('.'):58s} {kind:13s} {v['DEPTH']:5d} x {v['WIDTH']:4d} = {bits:7d}"
              f" {tiling:>17s} {v['TILED_BITS']:9d}")
    print(f"sram: {len(found)} instances, {total} bits, limit {limit}")
    print(f"sram: tiled on the macro shapes, {tiled} bits, of which {registers} in registers"
          f" and the rest in {macros} macros")
    if total >= limit:
        sys.exit("sram: over the limit")


if __name__ == "__main__":
    main()
