#!/usr/bin/env python3
import os
import re
import sys
from pathlib import Path

AREA = r"(?:[-0-9.Ee+]+\s+)?"  # area column of the newer stat layout
MACROS = ("fakeram_256x64", "fakeregfile_64x64", "ICGx1_ASAP7_75t_R")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path.name} is missing or empty")
    return path.read_text()


def parse_stat(text):
    area = re.search(r"Chip area for (?:top )?module '\\?\S+':\s+([0-9.]+)", text)
    if not area:
        raise ReportError("stat.txt has no chip area")
    cells = re.search(rf"^\s*(\d+)\s+{AREA}cells\s*$", text, re.MULTILINE)
    if not cells:
        raise ReportError("stat.txt has no cell count")
    counts = {}
    for name in MACROS:
        match = re.search(rf"^\s*(\d+)\s+{AREA}{name}\s*$", text, re.MULTILINE)
        counts[name] = int(match.group(1)) if match else 0
    flops = sum(
        int(n) for n in re.findall(rf"^\s*(\d+)\s+{AREA}DFF\w+\s*$", text, re.MULTILINE)
    )
    return int(cells.group(1)), float(area.group(1)), counts, flops


def parse_groups(text):
    groups = {}
    for line in text.splitlines():
        match = re.match(r"^(\S+)\s+(-?[0-9.]+)\s*(\(VIOLATED\)|\(MET\))?\s*$", line)
        if match and match.group(1) != "Group":
            groups[match.group(1)] = float(match.group(2))
    if not groups:
        raise ReportError("sta_groups.rpt has no path group slack")
    return groups


def parse_paths(text):
    paths = []
    for block in re.split(r"^Startpoint: ", text, flags=re.MULTILINE)[1:]:
        start = block.split("\n", 1)[0].split(" (")[0]
        end = re.search(r"^Endpoint: (\S+)", block, re.MULTILINE)
        group = re.search(r"^Path Group: (\S+)", block, re.MULTILINE)
        slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)", block, re.MULTILINE)
        if not (end and group and slack):
            raise ReportError("sta_paths.rpt has a path without endpoint, group or slack")
        paths.append((float(slack.group(1)), group.group(1), start, end.group(1)))
    if not paths:
        raise ReportError("sta_paths.rpt has no paths")
    return sorted(paths)[:10]


def parse_mont(text, name):
    paths = parse_paths(text) if text.strip() else []
    if not paths:
        raise ReportError(f"{name} has no path")
    return paths[0]


def parse_tns(text):
    match = re.search(r"tns\s+(?:max\s+)?(-?[0-9.]+)", text)
    if not match:
        raise ReportError("sta_tns.rpt has no total negative slack")
    return float(match.group(1))


def main():
    if len(sys.argv) != 2:
        print("usage: report.py <synthesis output folder>")
        return 2
    out = Path(sys.argv[1])
    top = os.environ.get("RPK_TOP", "rpk_top")
    suffix = os.environ.get("RPK_RESULT_SUFFIX", "")
    try:
        cells, area, counts, flops = parse_stat(read(out / "stat.txt"))
        groups = parse_groups(read(out / "sta_groups.rpt"))
        paths = parse_paths(read(out / "sta_paths.rpt"))
        tns = parse_tns(read(out / "sta_tns.rpt"))
        problems = re.search(r"Found and reported (\d+) problems", read(out / "check.txt"))
        if not problems:
            raise ReportError("check.txt has no problem count")
        # These two are empty when there is nothing to report.
        for name in ("sta_check.rpt", "memories.txt"):
            if not (out / name).is_file():
                raise ReportError(f"{name} is missing")
        check = (out / "sta_check.rpt").read_text()
        memories = (out / "memories.txt").read_text().split()
        mont = []
        # Both engines carry rpk_mont, so both must report its paths.
        if top in ("rpk_top", "rpk_ecc_top"):
            for title, name in (("rpk_mont, any path", "sta_mont.rpt"),
                                ("carry recurrence", "sta_mont_carry.rpt")):
                mont.append((title, parse_mont(read(out / name), name)))
    except ReportError as error:
        print(f"report: {error}")
        print(f"RESULT FAIL synth_report{suffix}")
        return 1

    print(f"{'cells':<20}{cells}")
    print(f"{'area':<20}{area:.1f} um^2, macros included")
    print(f"{'flops':<20}{flops}")
    for name, count in counts.items():
        print(f"{name:<20}{count}")
    print(f"inferred memories mapped to flops: {len(memories)}")
    print(f"Yosys check problems: {problems.group(1)}")
    print()
    print(f"{'path group':<12}{'worst slack (ps)':>18}")
    for name, slack in sorted(groups.items(), key=lambda item: item[1]):
        print(f"{name:<12}{slack:>18.1f}")
    print(f"total negative slack {tns:.1f} ps")
    print()
    print("worst paths")
    print(f"{'slack':>8}  {'group':<8} startpoint -> endpoint")
    for slack, group, start, end in paths:
        print(f"{slack:>8.1f}  {group:<8} {start} -> {end}")
    if mont:
        print()
        print("Montgomery multiplier")
        for title, (slack, _, start, end) in mont:
            print(f"{slack:>8.1f}  {title:<19} {start} -> {end}")
    if check.strip():
        print()
        print("check_setup reported:")
        print("\n".join(check.strip().splitlines()[:20]))

    worst = min(groups.values())
    print()
    fail = worst < 0
    if mont:
        carry = mont[1][1][0]
        print(f"RESULT {'PASS' if carry >= 0 else 'FAIL'} mont_carry_one_cycle{suffix}")
        fail = fail or carry < 0
    print(f"RESULT {'PASS' if worst >= 0 else 'FAIL'} synth_setup_slack{suffix}")
    return 1 if fail else 0


if __name__ == "__main__":
    sys.exit(main())
