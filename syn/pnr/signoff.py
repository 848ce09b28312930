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
    nets = routed = port_skew = hold_buffers = None
    trees = {}
    for line in lines:
        found = re.fullmatch(r"(\w+) (setup|hold) wns (\S+) tns (\S+)", line)
        if found:
            timing[(found[1], found[2])] = (float(found[3]), float(found[4]))
            continue
        found = re.fullmatch(r"nets (\d+) routed (\d+)", line)
        if found:
            nets, routed = int(found[1]), int(found[2])
            continue
        found = re.fullmatch(r"tree (\w+) early (\S+) late (\S+) skew (\S+) "
                             r"input_offset (\S+) output_offset (\S+)", line)
        if found:
            trees[found[1]] = tuple(float(value) for value in found.groups()[1:])
            continue
        found = re.fullmatch(r"port_skew (-?[0-9.]+) margins (-?[0-9.]+) (-?[0-9.]+)", line)
        if found:
            port_skew = (float(found[1]), float(found[2]), float(found[3]))
            continue
        found = re.fullmatch(r"hold_buffers (\d+)", line)
        if found:
            hold_buffers = int(found[1])
            continue
        fail(f"{sta_path}: cannot parse '{line}'")
    if nets is None:
        fail(f"{sta_path}: no routed-net count")
    for corner in CORNERS:
        if corner not in trees:
            fail(f"{sta_path}: no clock tree figures at {corner}")
    if port_skew is None:
        fail(f"{sta_path}: no port skew")
    if hold_buffers is None:
        fail(f"{sta_path}: no hold buffer count")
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
    for corner in CORNERS:
        early, late, skew, input_offset, output_offset = trees[corner]
        if skew > port_skew[0]:
            misses.append(f"clock skew {skew:.1f} ps at {corner} above the port skew {port_skew[0]:.0f} ps")
        if input_offset > port_skew[1]:
            misses.append(f"input reference sink {input_offset:.1f} ps off the extreme at {corner}")
        if output_offset > port_skew[2]:
            misses.append(f"output reference sink {output_offset:.1f} ps off the extreme at {corner}")

    figures = " ".join(
        f"{check}_{corner} {timing[(corner, check)][0]:.1f}/{timing[(corner, check)][1]:.1f}"
        for corner in CORNERS for check in ("setup", "hold"))
    status = "FAIL " + ", ".join(misses) if misses else "PASS"
    line = (f"{design}: cells {cells} area {area:.1f} macros {macros} "
            f"util {utilization * 100:.1f}% {figures} (WNS/TNS ps) "
            f"nets {routed}/{nets} drc {drc} hold_buffers {hold_buffers} "
            + " ".join(f"tree_{corner} {trees[corner][0]:.1f}-{trees[corner][1]:.1f}"
                       for corner in CORNERS)
            + f" port_skew {port_skew[0]:.0f} {status}")
    (run_dir / f"signoff_{design}.txt").write_text(line + "\n")
    print(line)
    sys.exit(1 if misses else 0)


if __name__ == "__main__":
    main()
