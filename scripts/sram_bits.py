#!/usr/bin/env python3
# =============================================================================
# sram_bits.py : SRAM bits of every RAM wrapper instance in the design
# =============================================================================
"""Count depth times width of every RAM wrapper instance under a top module.

  sram_bits.py AST_JSON LIMIT

AST_JSON is slang's --ast-json dump of the elaborated design. The script prints
one line per instance and the total, and exits non-zero when no instance is
found, an instance lacks its parameters, or the total is not below LIMIT.
"""

import json
import sys

WRAPPERS = ("flw_ram_sp", "flw_ram_1r1w")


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
                    if params.get("DEPTH") is None or params.get("WIDTH") is None:
                        sys.exit(f"sram: {here} lacks DEPTH or WIDTH")
                    found.append((here, body["name"], int(params["DEPTH"]), int(params["WIDTH"])))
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
    for path, kind, depth, width in found:
        total += depth * width
        print(f"{path.lstrip('.'):60s} {kind:13s} {depth:5d} x {width:5d} = {depth * width:9d}")
    print(f"sram: {len(found)} instances, {total} bits, limit {limit}")
    if total >= limit:
        sys.exit("sram: over the limit")


if __name__ == "__main__":
    main()
