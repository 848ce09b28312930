#!/usr/bin/env python3
"""Line, branch and cover-point report from a merged Verilator coverage file."""
import argparse
import os
import re
import sys
from collections import defaultdict

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
POINT = re.compile(r"^C '(.*)' (\d+)$")
ARMS = re.compile(r"^(line|branch|any|[a-z_]+)$")


class ReportError(Exception):
    pass


def parse_points(path):
    """Every point of the file as (keys, count), in file order."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                raise ReportError("%s:%d: unparsed line: %s" % (path, number, text[:120]))
            keys = {}
            for field in match.group(1).split("\x01"):
                if field:
                    name, _, value = field.partition("\x02")
                    keys[name] = value
            points.append((keys, int(match.group(2))))
    return points


def source_lines(keys):
    """Source lines of a point: its S ranges, or its own line."""
    spec = keys.get("S")
    if not spec:
        return [int(keys["l"])]
    lines = []
    for part in spec.split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    """Rows of 'file | kind | regular expression | reason'."""
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|", 3)]
            if len(fields) != 4 or not all(fields) or not ARMS.match(fields[1]):
                raise ReportError("%s:%d: expected 'file | line, branch, any or an arm | regex | reason'" % (path,
                                                                                                     number))
            try:
                pattern = re.compile(fields[2])
            except re.error as error:
                raise ReportError("%s:%d: %s" % (path, number, error))
            rows.append(dict(file=fields[0], kind=fields[1], pattern=pattern, reason=fields[3], line=number,
                             used=0))
    return rows


def excluded_by(rows, point, text):
    """First exclusion row that matches the point, matched on the text of its own line or its lines."""
    for row in rows:
        if row["file"] != point["base"]:
            continue
        if row["kind"] == "line" and point["type"] != "line":
            continue
        if row["kind"] == "branch" and point["type"] != "branch":
            continue
        if row["kind"] not in ("line", "branch", "any") and point["comment"] != row["kind"]:
            continue
        lines = [point["line"]] + point["lines"]
        if any(row["pattern"].search(text.get(number, "")) for number in lines):
            return row
    return None


def collapse(runs, rtl_prefix):
    """RTL points summed over instances and builds, and user points summed by name."""
    code = {}
    user = {}
    for keys, count in runs:
        kind = keys.get("t")
        filename = keys.get("f", "")
        if os.path.isabs(filename):
            if filename.startswith(ROOT + os.sep):
                filename = os.path.relpath(filename, ROOT)
            elif os.sep + rtl_prefix in filename:
                raise ReportError("%s is outside %s, the data comes from another tree" % (filename, ROOT))
        if kind in ("line", "branch") and filename.startswith(rtl_prefix):
            key = (filename, kind, int(keys["l"]), keys.get("n", ""), keys.get("o", ""))
            point = code.setdefault(key, dict(file=filename, base=os.path.basename(filename), type=kind,
                                              line=int(keys["l"]), comment=keys.get("o", ""),
                                              lines=source_lines(keys), count=0))
            point["count"] += count
        elif kind in ("user", "covergroup"):
            name = keys.get("h", "")
            if kind == "user":
                name = re.sub(r"^.*?\.(u_cover_\w+|u_\w*checker\w*)\.", r"\1.", name)
            point = user.setdefault(name, dict(name=name, file=filename, line=keys.get("l", ""), count=0))
            point["count"] += count
    return code, user


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    numbers = sorted(set(numbers))
    out = []
    for number in numbers:
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ["%d" % low if low == high else "%d-%d" % (low, high) for low, high in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage file")
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    parser.add_argument("--points", default=os.path.join(ROOT, "dv", "coverage", "points.txt"))
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--holes", help="file to write every unhit line and branch into")
    args = parser.parse_args()

    try:
        runs = parse_points(args.data)
        rows = read_exclusions(args.exclusions)
        code, user = collapse(runs, args.rtl)
        if not code:
            raise ReportError("no line or branch points of %s in %s" % (args.rtl, args.data))

        texts = {}
        for point in code.values():
            if point["file"] not in texts:
                path = os.path.join(ROOT, point["file"])
                if not os.path.exists(path):
                    raise ReportError("source %s of the coverage data not found" % point["file"])
                with open(path, errors="replace") as handle:
                    texts[point["file"]] = {number: text.rstrip("\n") for number, text in enumerate(handle, 1)}

        # Exclusions
        per_file = defaultdict(lambda: dict(line_points=[], branch_points=[], excluded=0))
        for point in code.values():
            row = excluded_by(rows, point, texts[point["file"]])
            entry = per_file[point["base"]]
            if row:
                row["used"] += 1
                entry["excluded"] += 1
                continue
            entry["line_points" if point["type"] == "line" else "branch_points"].append(point)

        # A source line is hit when every block that holds it ran
        summary = []
        holes = []
        totals = [0, 0, 0, 0]
        for base in sorted(per_file):
            entry = per_file[base]
            state = {}
            for point in entry["line_points"]:
                for number in point["lines"]:
                    state[number] = state.get(number, True) and point["count"] > 0
            lines_hit = sum(state.values())
            branches = entry["branch_points"]
            branches_hit = sum(1 for point in branches if point["count"] > 0)
            totals[0] += lines_hit
            totals[1] += len(state)
            totals[2] += branches_hit
            totals[3] += len(branches)
            summary.append((base, lines_hit, len(state), branches_hit, len(branches), entry["excluded"]))
            missed_lines = [number for number, hit in state.items() if not hit]
            missed_branches = [point for point in branches if point["count"] == 0]
            if missed_lines or missed_branches:
                filename = entry["line_points"][0]["file"] if entry["line_points"] else branches[0]["file"]
                holes.append((base, filename, missed_lines, missed_branches))

        print("Line and branch coverage of %s, target %.0f%%" % (args.rtl, args.target))
        print("%-22s %15s %8s %15s %8s %9s" % ("file", "lines", "", "branches", "", "excluded"))
        misses = []
        for base, lines_hit, lines, branches_hit, branches, excluded in summary:
            line_pct = percent(lines_hit, lines)
            branch_pct = percent(branches_hit, branches)
            mark = ""
            if line_pct < args.target or branch_pct < args.target:
                mark = "MISS"
                misses.append(base)
            print("%-22s %7d / %5d %7.1f%% %7d / %5d %7.1f%% %9d  %s" % (
                base, lines_hit, lines, line_pct, branches_hit, branches, branch_pct, excluded, mark))
        line_total = percent(totals[0], totals[1])
        branch_total = percent(totals[2], totals[3])
        print("%-22s %7d / %5d %7.1f%% %7d / %5d %7.1f%%" % ("total", totals[0], totals[1], line_total, totals[2],
                                                          totals[3], branch_total))
        print("coverage line %.1f%% target %.0f%% %s" % (line_total, args.target,
                                                         "PASS" if line_total >= args.target else "MISS"))
        print("coverage branch %.1f%% target %.0f%% %s" % (branch_total, args.target,
                                                           "PASS" if branch_total >= args.target else "MISS"))
        if misses:
            print("files below %.0f%%: %s" % (args.target, ", ".join(misses)))

        print("\nExclusions")
        for row in rows:
            state = "%d points" % row["used"] if row["used"] else "matches nothing"
            print("  %s:%d %s (%s): %s" % (os.path.basename(args.exclusions), row["line"], row["file"], state,
                                            row["reason"]))

        if args.holes:
            with open(args.holes, "w") as handle:
                for base, filename, missed_lines, missed_branches in holes:
                    text = texts[filename]
                    handle.write("%s: %d lines, %d branches not hit\n" % (base, len(missed_lines),
                                                                         len(missed_branches)))
                    for low_high in ranges(missed_lines):
                        low, _, high = low_high.partition("-")
                        for number in range(int(low), int(high or low) + 1):
                            handle.write("  %s:%d  %s\n" % (base, number, text.get(number, "").strip()))
                    for point in sorted(missed_branches, key=lambda point: point["line"]):
                        handle.write("  %s:%d  %s arm of: %s\n" % (base, point["line"], point["comment"],
                                                                  text.get(point["line"], "").strip()))
            print("\nunhit lines and branches written to %s" % args.holes)

        # Cover points of the test plan, by the names listed in points.txt
        print("\nCover points")
        wanted = []
        listed = []
        with open(args.points) as handle:
            for number, text in enumerate(handle, 1):
                text = text.strip()
                if not text or text.startswith("#"):
                    continue
                name, _, reason = (field.strip() for field in text.partition("|"))
                try:
                    pattern = re.compile(name)
                except re.error as error:
                    raise ReportError("%s:%d: %s" % (args.points, number, error))
                if reason:
                    listed.append(dict(pattern=pattern, reason=reason, line=number, used=0))
                elif "|" in text:
                    raise ReportError("%s:%d: a listed point needs its reason" % (args.points, number))
                else:
                    wanted.append((name, pattern))
        if not wanted:
            raise ReportError("no cover points listed in %s" % args.points)
        hit_points = 0
        total_points = 0
        missed = []
        for name, pattern in wanted:
            matches = [point for point in user.values() if pattern.fullmatch(point["name"])]
            if not matches:
                raise ReportError("cover point %s is not in the coverage data" % name)
            hit = [point for point in matches if point["count"] > 0]
            hit_points += len(hit)
            total_points += len(matches)
            missed += sorted(point["name"] for point in matches if point["count"] == 0)
            label = name.replace("\\.", ".").replace(".*", "").rstrip(".")
            print("  %-52s %4d of %4d hit" % (label, len(hit), len(matches)))
        unlisted = []
        for name in missed:
            row = next((row for row in listed if row["pattern"].fullmatch(name)), None)
            if row:
                row["used"] += 1
                print("  not hit, listed: %s (%s)" % (name, row["reason"]))
            else:
                unlisted.append(name)
                print("  MISS %s" % name)
        for row in listed:
            if not row["used"]:
                print("  %s:%d lists a point that was hit or does not exist, remove the row" % (
                    os.path.basename(args.points), row["line"]))
        print("cover points %d of %d hit, %d listed, %d neither hit nor listed" % (
            hit_points, total_points, len(missed) - len(unlisted), len(unlisted)))

        failures = []
        if line_total < args.target:
            failures.append("line coverage below %.0f%%" % args.target)
        if branch_total < args.target:
            failures.append("branch coverage below %.0f%%" % args.target)
        if unlisted:
            failures.append("%d cover points neither hit nor listed" % len(unlisted))
        stale = [row for row in rows if not row["used"]]
        if stale:
            failures.append("%d exclusions match nothing" % len(stale))
        print("coverage %s" % ("FAIL: " + ", ".join(failures) if failures else "PASS"))
        if failures:
            return 1

    except (ReportError, OSError) as error:
        print("coverage report failed: %s" % error)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
