#!/usr/bin/env python3
import json
import os
import sys
from pathlib import Path

PIECE_W = 16  # operand width of one multiplier piece

# Cells whose outputs start a new pipeline stage.
FLOPS = {
    "$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
    "$dffsr", "$dffsre", "$ff",
}
MEMORY_SINKS = {"$memwr", "$memwr_v2", "$meminit", "$meminit_v2", "$check", "$print"}
ADDERS = {"$add", "$sub", "$alu", "$macc", "$neg"}


class StageError(Exception):
    pass


def is_stage_start(cell):
    kind = cell["type"]
    if kind in FLOPS or kind in MEMORY_SINKS:
        return True
    if kind in ("$memrd", "$memrd_v2"):
        return int(str(cell["parameters"].get("CLK_ENABLE", "0")), 2) == 1
    if kind == "$mem_v2":
        return True
    return False


def load(path, top):
    design = json.loads(Path(path).read_text())
    if top not in design.get("modules", {}):
        raise StageError(f"module {top} is not in {path}")
    module = design["modules"][top]
    blackboxes = [
        name for name, cell in module["cells"].items() if not cell["type"].startswith("$")
    ]
    if blackboxes:
        raise StageError(f"{len(blackboxes)} cells are not flattened, {blackboxes[0]} first")
    return module


def build_graph(module):
    cells = module["cells"]
    readers = {}
    for name, cell in cells.items():
        for port, bits in cell["connections"].items():
            if cell["port_directions"].get(port) != "input":
                continue
            for bit in bits:
                if isinstance(bit, int):
                    readers.setdefault(bit, set()).add(name)

    successors = {}
    for name, cell in cells.items():
        targets = set()
        if not is_stage_start(cell):
            for port, bits in cell["connections"].items():
                if cell["port_directions"].get(port) != "output":
                    continue
                for bit in bits:
                    if isinstance(bit, int):
                        targets.update(readers.get(bit, ()))
        successors[name] = sorted(t for t in targets if not is_stage_start(cells[t]))

    # Cells in the same stage as a module input
    port_fed = set()
    for port in module["ports"].values():
        if port["direction"] != "input":
            continue
        for bit in port["bits"]:
            if isinstance(bit, int):
                port_fed.update(t for t in readers.get(bit, ()) if not is_stage_start(cells[t]))
    stack = list(port_fed)
    while stack:
        for nxt in successors[stack.pop()]:
            if nxt not in port_fed:
                port_fed.add(nxt)
                stack.append(nxt)
    return successors, port_fed


def label(cells, name):
    return cells[name].get("attributes", {}).get("src", name).split("|")[0]


def operand_width(bits):
    width = len(bits)
    while width and bits[width - 1] == "0":
        width -= 1
    return width


def reach(start, successors, cells, wanted):
    """Cells of type `wanted` reachable from `start` through combinational cells."""
    found = {}
    seen = {start}
    stack = [(start, [start])]
    while stack:
        name, path = stack.pop()
        for nxt in successors[name]:
            if nxt in seen:
                continue
            seen.add(nxt)
            if cells[nxt]["type"] in wanted:
                found.setdefault(nxt, path + [nxt])
            stack.append((nxt, path + [nxt]))
    return found


def adders_in_series(start, successors, cells, memo):
    """Longest count of adders on a combinational path that leaves `start`."""
    if start in memo:
        return memo[start]
    memo[start] = 0  # guards against a loop, which the elaboration check reports
    best = 0
    for nxt in successors[start]:
        here = 1 if cells[nxt]["type"] in ADDERS else 0
        best = max(best, here + adders_in_series(nxt, successors, cells, memo))
    memo[start] = best
    return best


def main():
    if len(sys.argv) != 3:
        print("usage: stages.py <yosys json> <top module>")
        return 2
    fail = False
    suffix = os.environ.get("RPK_RESULT_SUFFIX", "")

    def result(name, ok):
        nonlocal fail
        print(f"RESULT {'PASS' if ok else 'FAIL'} {name}{suffix}")
        fail = fail or not ok

    try:
        module = load(sys.argv[1], sys.argv[2])
    except (OSError, ValueError, StageError) as error:
        print(f"stages: {error}")
        result("stage_read", False)
        return 1

    cells = module["cells"]
    successors, port_fed = build_graph(module)
    muls = sorted(name for name, cell in cells.items() if cell["type"] == "$mul")
    print(f"multiply cells in {sys.argv[2]}: {len(muls)}")
    result("stage_mul_found", len(muls) > 0)

    by_file = {}
    for name in muls:
        source = cells[name].get("attributes", {}).get("src", "unknown").split(":")[0]
        by_file[source] = by_file.get(source, 0) + 1
    for source, count in sorted(by_file.items()):
        print(f"  {count:>4} in {source}")

    # PIECE WIDTH
    # The frontend widens operands to the product width with constant zeros,
    # so the width that counts ends at the top bit that is not a constant 0.
    wide = []
    for name in muls:
        widths = tuple(operand_width(cells[name]["connections"][port]) for port in "AB")
        if max(widths) > PIECE_W:
            wide.append((name, widths))
    for name, widths in wide[:10]:
        print(f"  {widths[0]}x{widths[1]} multiply at {label(cells, name)}")
    result("stage_mul_16x16", not wide)

    # ONE MULTIPLY PER STAGE
    chains = []
    for name in muls:
        for other, path in reach(name, successors, cells, {"$mul"}).items():
            chains.append((name, other, path))
    for start, end, path in chains[:10]:
        print(f"  {label(cells, start)} -> {label(cells, end)} through {len(path) - 2} cells")
    result("stage_one_mul", not chains)

    # STAGE BOUNDARY AT THE MODULE PORTS
    # A multiply fed straight from an input shares its stage with logic
    # outside the module, which this check cannot see.
    fed = [name for name in muls if name in port_fed]
    for name in fed[:10]:
        print(f"  multiply fed from a module input at {label(cells, name)}")
    result("stage_mul_registered_inputs", not fed)

    # ADDERS SHARING A STAGE WITH A MULTIPLY
    predecessors = {name: [] for name in cells}
    for name, targets in successors.items():
        for target in targets:
            predecessors[target].append(name)
    after = max((adders_in_series(name, successors, cells, {}) for name in muls), default=0)
    before = max((adders_in_series(name, predecessors, cells, {}) for name in muls), default=0)
    print(f"adders in series with a multiply in its stage: {before} before, {after} after")
    result("stage_mul_alone", before == 0 and after == 0)
    return 1 if fail else 0


if __name__ == "__main__":
    sys.exit(main())
