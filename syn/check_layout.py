#!/usr/bin/env python3
"""Layout sign-off checks on a finished flow run."""

import json
import re
import sys
from pathlib import Path

# Worst hold slack over both corners, in ns
HOLD_MARGIN = 0.2


def load_metrics(log_dir, step):
    path = log_dir / f"{step}.json"
    if not path.exists():
        return {}
    return json.loads(path.read_text())


def unrouted_nets(def_path):
    """Count nets with two or more connections and no routed wiring."""
    text = def_path.read_text()
    section = re.search(r"^NETS \d+ ;(.*?)^END NETS", text, re.S | re.M)
    if not section:
        return None
    unrouted = []
    for net in section.group(1).split(";"):
        net = net.strip()
        if not net.startswith("-"):
            continue
        name = net.split()[1]
        connections = len(re.findall(r"\(\s*\S+\s+\S+\s*\)", net.split("+")[0]))
        if connections >= 2 and "ROUTED" not in net:
            unrouted.append(name)
    return unrouted


def corner_slacks(report_path):
    """Worst slack of each corner and check type from the corner timing report."""
    slacks = {}
    corner = None
    kind = None
    for line in report_path.read_text().splitlines():
        match = re.match(r"\s*Corner: (\S+)", line)
        if match:
            corner = match.group(1)
        match = re.match(r"\s*Path Type: (max|min)", line)
        if match:
            kind = "setup" if match.group(1) == "max" else "hold"
        match = re.match(r"\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)", line)
        if match and corner and kind:
            value = float(match.group(1))
            key = (corner, kind)
            slacks[key] = min(value, slacks.get(key, value))
    return slacks


def main():
    work, design = Path(sys.argv[1]), sys.argv[2]
    base = Path("ihp-sg13g2") / design / "base"
    log_dir = work / "logs" / base
    results = work / "results" / base
    reports = work / "reports" / base
    failures = []
    passed = 0

    def check(name, good, detail):
        nonlocal passed
        print(f"{'PASS' if good else 'FAIL'} {name}: {detail}")
        if good:
            passed += 1
        else:
            failures.append(name)

    print(f"layout checks for {design} in {work}")
    route = load_metrics(log_dir, "5_2_route")
    finish = load_metrics(log_dir, "6_report")
    check("flow finished", bool(finish) and (results / "6_final.gds").exists(),
          "6_final.gds and final metrics present")

    drc = route.get("detailedroute__route__drc_errors")
    check("router DRC", drc == 0, f"{drc} violations")

    antenna = route.get("detailedroute__antenna__violating__nets")
    check("antenna", antenna == 0, f"{antenna} violating nets")

    def_path = results / "6_final.def"
    unrouted = unrouted_nets(def_path) if def_path.exists() else None
    check("every net routed", unrouted == [],
          "no DEF" if unrouted is None else f"{len(unrouted)} unrouted {unrouted[:5]}")

    setup = finish.get("finish__timing__setup__ws")
    hold = finish.get("finish__timing__hold__ws")
    check("setup slack", setup is not None and setup >= 0, f"worst {setup} ns over all corners")
    check("hold slack", hold is not None and hold >= HOLD_MARGIN,
          f"worst {hold} ns over all corners, {HOLD_MARGIN} ns needed")

    report = reports / "6_corners.rpt"
    slacks = corner_slacks(report) if report.exists() else {}
    for corner in ("slow", "fast"):
        setup_corner = slacks.get((corner, "setup"))
        hold_corner = slacks.get((corner, "hold"))
        check(f"corner {corner} setup", setup_corner is not None and setup_corner >= 0,
              f"worst {setup_corner} ns" if report.exists() else f"no {report.name}")
        check(f"corner {corner} hold", hold_corner is not None and hold_corner >= HOLD_MARGIN,
              f"worst {hold_corner} ns, {HOLD_MARGIN} ns needed"
              if report.exists() else f"no {report.name}")

    area = finish.get("finish__design__instance__area")
    macros = finish.get("finish__design__instance__area__macros")
    die = finish.get("finish__design__die__area")
    print(f"area: instances {area} um^2, macros {macros} um^2, die {die} um^2")
    print(f"{passed} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
