import json
import re
import sys
from pathlib import Path

work = Path(sys.argv[1])
unit = sys.argv[2]
variant = sys.argv[3] if len(sys.argv) > 3 else "base"
logs = work / "logs" / "asap7" / unit / variant
reports = work / "reports" / "asap7" / unit / variant
results = work / "results" / "asap7" / unit / variant
label = unit if variant == "base" else f"{unit}_{variant}"

# Endpoints with no check by intent: the first qreqn synchronizer flop, fed
# only by a false path, and the gated clock outputs, which are clocks.
UNCHECKED_ENDPOINTS = {"rpk_pwr": re.compile(r"u_qreqn_sync\.meta|^gclk\[\d+\]$")}

failed = False


def result(check, passed, detail=""):
    global failed
    failed |= not passed
    verdict = "PASS" if passed else "FAIL"
    print(f"RESULT {verdict} pnr_{label}_{check}" + (f" ({detail})" if detail else ""))


def load_json(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError):
        return None


# FLOW METRICS
finish = load_json(logs / "6_report.json")
route = load_json(logs / "5_2_route.json")
# The final report writes its file before its power grid check, which can
# still stop the flow, so the cell count it writes last must be there.
if finish is None:
    result("finish", False, "no 6_report.json")
else:
    complete = "finish__design__instance__count__stdcell" in finish
    result("finish", complete, "" if complete else "final report stopped before its metrics")

route_log = logs / "5_2_route.log"
routed = (route_log.is_file() and (results / "5_2_route.odb").is_file()
          and "unrouted nets" not in route_log.read_text())
result("routed", routed, "" if routed else "routing did not end with every net routed")

drc = route.get("detailedroute__route__drc_errors") if route else None
result("drc", drc == 0, f"{drc} violations" if drc is not None else "no route metrics")

# PER-CORNER TIMING
# Sections of 6_corners.rpt, written by the POST_FINAL_REPORT_TCL hook.
sections = {}
unparsed = []
corners_rpt = reports / "6_corners.rpt"
if corners_rpt.is_file():
    key = None
    for line in corners_rpt.read_text().splitlines():
        text = line.strip()
        if text.startswith("CHECK "):
            key = text[6:]
            sections[key] = {"worst": [], "violators": [], "unconstrained": []}
            continue
        if key is None:
            unparsed.append(line)
            continue
        section = sections[key]
        if (not text or set(text) == {"-"} or text.startswith(("Group", "Required", "Endpoint"))
                or re.fullmatch(r"(max|min)_delay/(setup|hold) group \S+", text)
                or text == "No paths found."):
            continue
        match = re.fullmatch(r"\S+\s+(-?[\d.]+)", text)
        if match and key != "unconstrained":
            section["worst"].append(float(match.group(1)))
            continue
        match = re.fullmatch(r"\S+ \(\w+\)\s+-?[\d.]+\s+-?[\d.]+\s+(-?[\d.]+) \((VIOLATED|MET)\)", text)
        if match:
            section["violators"].append(float(match.group(1)))
            continue
        match = re.fullmatch(r"Warning: There are (\d+) unconstrained endpoints\.", text)
        if match and key == "unconstrained":
            continue
        if key == "unconstrained" and re.fullmatch(r"\S+", text):
            section["unconstrained"].append(text)
            continue
        unparsed.append(line)

expected = ["max WC", "max BC", "min BC", "min WC", "unconstrained", "end"]
complete = all(name in sections for name in expected) and not unparsed
result("corner_report", complete,
       "" if complete else f"missing sections or {len(unparsed)} unparsed lines in {corners_rpt}")
for line in unparsed[:5]:
    print(f"    unparsed: {line}")

figures = {}
for check, name in (("max WC", "setup_wc"), ("max BC", "setup_bc"), ("min BC", "hold_bc"),
                    ("min WC", "hold_wc")):
    section = sections.get(check)
    if not section or not section["worst"]:
        result(name, False, "no slack reported")
        continue
    worst = min(section["worst"])
    total = sum(slack for slack in section["violators"] if slack < 0)
    figures[name] = (worst, total)
    result(name, worst >= 0, f"worst {worst:.1f} ps, total {total:.1f} ps")

if "unconstrained" in sections:
    allowed = UNCHECKED_ENDPOINTS.get(unit)
    open_ends = [pin for pin in sections["unconstrained"]["unconstrained"]
                 if not (allowed and allowed.search(pin))]
    result("unconstrained", not open_ends,
           f"{len(open_ends)} endpoints: {' '.join(open_ends[:5])}" if open_ends else "")
else:
    result("unconstrained", False, "no check_setup section")

# FIGURES
def metric(name):
    return finish.get(name) if finish else None


time_text = ""
time_file = work / f"{label}.time"
if time_file.is_file():
    time_text = time_file.read_text()
wall = re.search(r"Elapsed \(wall clock\) time.*: (\S+)", time_text)
rss = re.search(r"Maximum resident set size \(kbytes\): (\d+)", time_text)
print(f"pnr {label}: cells {metric('finish__design__instance__count__stdcell')}, "
      f"macros {metric('finish__design__instance__count__macros')}, "
      f"core {metric('finish__design__core__area')} um^2, "
      f"utilization {metric('finish__design__instance__utilization')}, "
      f"setup WC {figures.get('setup_wc')}, setup BC {figures.get('setup_bc')}, "
      f"hold BC {figures.get('hold_bc')}, hold WC {figures.get('hold_wc')}, "
      f"DRC {drc}, all routed {routed}, "
      f"wall {wall.group(1) if wall else None}, "
      f"peak {int(rss.group(1)) // 1024 if rss else None} MB")
sys.exit(1 if failed else 0)
