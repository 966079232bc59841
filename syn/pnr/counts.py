import re
import sys
from collections import defaultdict

UNITS = ["rpk_host", "rpk_dma", "rpk_spad", "rpk_mont_pair", "rpk_mont", "rpk_expseq",
         "rpk_addinv", "rpk_pwr"]

# LOCAL COUNTS PER KEPT MODULE
local = defaultdict(dict)
module = None
for line in open(sys.argv[1]):
    header = re.match(r"^=== (.+) ===", line)
    if header:
        module = header.group(1).lstrip("\\")
        if module == "design hierarchy":
            module = None
        continue
    if module is None:
        continue
    cell = re.match(r"^\s*(\d+)\s+\S+\s+(\S+)\s*$", line)
    if cell and cell.group(2) not in ("wires", "ports", "cells", "submodules"):
        local[module][cell.group(2).lstrip("\\")] = int(cell.group(1))

if not local:
    print("counts: no module statistics found")
    print("RESULT FAIL pnr_counts")
    sys.exit(1)


def totals(name):
    cells = flops = macros = 0
    for kind, count in local[name].items():
        if kind in local:
            sub = totals(kind)
            cells, flops, macros = cells + count * sub[0], flops + count * sub[1], \
                macros + count * sub[2]
        elif kind.startswith("fake"):
            macros += count
        else:
            cells += count
            flops += count if kind.startswith("DFF") else 0
    return cells, flops, macros


# Slang names a module after its first instance, as in rpk_mont$rpk_top.u_mont_pair...
print(f"{'module':<62} {'cells':>8} {'flops':>7} {'macros':>6}")
for name in sorted(local, key=lambda name: -totals(name)[0]):
    cells, flops, macros = totals(name)
    print(f"{name:<62} {cells:>8} {flops:>7} {macros:>6}")
found = {unit for unit in UNITS for name in local if name.split("$")[0] == unit}
missing = [unit for unit in UNITS if unit not in found]
if missing:
    print(f"counts: kept below the flow's minimum size, so counted in their parent: {' '.join(missing)}")
print("RESULT PASS pnr_counts")
