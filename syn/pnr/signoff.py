#!/usr/bin/env python3
"""Sign-off figures of one layout run, from the flow's reports."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def read_json(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        fail(f"{path}: {error}")


def metric(metrics, path, key):
    if key not in metrics:
        fail(f"{path}: no {key}")
    return metrics[key]


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: signoff.py RUN_DIR NICKNAME DESIGN")
    run_dir, nickname, design = Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    logs = run_dir / "logs/asap7" / nickname / "base"
    reports = run_dir / "reports/asap7" / nickname / "base"

    # Size
    report_path = logs / "6_report.json"
    final = read_json(report_path)
    cells = int(metric(final, report_path, "finish__design__instance__count__stdcell"))
    area = float(metric(final, report_path, "finish__design__instance__area"))
    macros = int(metric(final, report_path, "finish__design__instance__count__macros"))
    utilization = float(metric(final, report_path, "finish__design__instance__utilization"))

    # Router violations
    route_path = logs / "5_2_route.json"
    drc = int(metric(read_json(route_path), route_path, "detailedroute__route__drc_errors"))

    # Corner timing and routed nets
    sta_path = reports / "signoff_sta.txt"
    try:
        lines = sta_path.read_text().splitlines()
    except OSError as error:
        fail(f"{sta_path}: {error}")
    timing = {}
    nets = routed = None
    for line in lines:
        found = re.fullmatch(r"(\w+) (setup|hold) wns (\S+) tns (\S+)", line)
        if found:
            timing[(found[1], found[2])] = (float(found[3]), float(found[4]))
            continue
        found = re.fullmatch(r"nets (\d+) routed (\d+)", line)
        if found:
            nets, routed = int(found[1]), int(found[2])
            continue
        fail(f"{sta_path}: cannot parse '{line}'")
    if nets is None:
        fail(f"{sta_path}: no routed-net count")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in timing:
                fail(f"{sta_path}: no {check} figures at {corner}")

    misses = []
    for (corner, check), (wns, tns) in sorted(timing.items()):
        if wns < 0 or tns < 0:
            misses.append(f"{check} at {corner}")
    if routed != nets:
        misses.append(f"{nets - routed} nets unrouted")
    if drc != 0:
        misses.append(f"{drc} DRC violations")

    figures = " ".join(
        f"{check}_{corner} {timing[(corner, check)][0]:.1f}/{timing[(corner, check)][1]:.1f}"
        for corner in CORNERS for check in ("setup", "hold"))
    status = "FAIL " + ", ".join(misses) if misses else "PASS"
    line = (f"{design}: cells {cells} area {area:.1f} macros {macros} "
            f"util {utilization * 100:.1f}% {figures} (WNS/TNS ps) "
            f"nets {routed}/{nets} drc {drc} {status}")
    (run_dir / f"signoff_{design}.txt").write_text(line + "\n")
    print(line)
    sys.exit(1 if misses else 0)


if __name__ == "__main__":
    main()
