#!/usr/bin/env python3
"""Runs every entry of dv/suite.txt and prints one closing line for the whole suite."""
import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
COUNTS = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed")
CASE_FAIL = re.compile(r"^(run )?FAIL (\S+/\S+)")
FIGURE_MISS = re.compile(r"^figure ([^.\s]+)\.\S+ .* MISS$")
KNOWN_FAILURES = os.path.join(ROOT, "dv", "known_failures.txt")
PYTEST = re.compile(r"^=*\s*(\d+ (?:passed|failed|error).*) in [\d.]+s")


def parse_counts(text):
    """Last 'N passed, N failed' line, or pytest's summary line."""
    found = None
    for line in text.splitlines():
        match = COUNTS.match(line)
        if match:
            found = (int(match.group(1)), int(match.group(2)))
            continue
        match = PYTEST.match(line)
        if match:
            summary = match.group(1)
            passed = re.search(r"(\d+) passed", summary)
            failed = sum(int(n) for n in re.findall(r"(\d+) (?:failed|error)", summary))
            found = (int(passed.group(1)) if passed else 0, failed)
    return found


def read_table(path, fields):
    """Rows of 'a | b | c' lines; the last field keeps any further bars."""
    rows = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                rows.append([field.strip() for field in line.split("|", fields - 1)])
    return rows


def read_known(path):
    """Listed failures by name, each a reason and the patterns of the lines it waives."""
    known = {}
    name = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            where = "%s line %d" % (os.path.basename(path), number)
            if not line.strip() or line.startswith("#"):
                continue
            if line[0].isspace():
                words = line.split(None, 1)
                if name is None or words[0] != "waive" or len(words) < 2:
                    raise ValueError("%s: expected 'waive PATTERN' under a listed failure" % where)
                try:
                    known[name][1].append(re.compile(words[1].strip()))
                except re.error as err:
                    raise ValueError("%s: %s" % (where, err))
                continue
            fields = [field.strip() for field in line.split("|", 1)]
            if len(fields) < 2 or not fields[0] or not fields[1]:
                raise ValueError("%s: expected 'name | reason'" % where)
            if fields[0] in known:
                raise ValueError("%s: %s is listed twice" % (where, fields[0]))
            name = fields[0]
            known[name] = (fields[1], [])
    for name, (_, patterns) in known.items():
        if not patterns:
            raise ValueError("%s: %s has no waive line" % (os.path.basename(path), name))
    return known


def case_failures(text):
    """Failing cases in the order of their verdicts, and the lines each printed: its FAIL lines, the
    indented lines under them and its missed figures. A case is named by the last part of its path."""
    failing = []
    lines = {}
    owner = None
    for line in text.splitlines():
        if line[:1].isspace():
            # The log path under a failing case is a pointer, not an error
            if owner and line.strip() and not line.strip().startswith("log: "):
                lines[owner].append(line.strip())
            continue
        owner = None
        match = CASE_FAIL.match(line)
        if match:
            owner = match.group(2).split("/")[-1]
            if not match.group(1):
                failing.append(owner)
            lines.setdefault(owner, []).append(line.strip())
            continue
        match = FIGURE_MISS.match(line)
        if match:
            lines.setdefault(match.group(1), []).append(line.strip())
    return failing, lines


def unwaived(lines, patterns):
    return [line for line in lines if not any(pattern.fullmatch(line) for pattern in patterns)]


def check_known(name, known):
    """Verdict of one failure outside the suite (formal/<proof>), from the lines it printed on stdin."""
    if name not in known:
        return 1
    reason, patterns = known[name]
    lines = [line.strip() for line in sys.stdin.read().splitlines() if line.strip()]
    left = unwaived(lines, patterns)
    if not lines or left:
        for line in left or ["(no lines given)"]:
            print("    not waived by its known-failures entry: " + line)
        return 1
    print("    known issue: " + reason)
    return 0


def default_jobs():
    """One entry per three processors and at least two, so each entry's own builds and cases keep the rest busy."""
    processors = len(os.sched_getaffinity(0))
    return 1 if processors < 2 else max(2, (processors + 2) // 3)


def run_outputs(folder):
    """Coverage data and case results written by the runs under one entry's folder."""
    found = []
    for path, _, names in os.walk(folder):
        found += [os.path.join(path, name) for name in names
                  if name.endswith(".dat") and (name.startswith("cov_") or name == "coverage.dat")
                  or name.startswith("result_") and name.endswith(".txt")]
    return found


def end_session(session):
    """Kill every process of a session, including those that timeout moved to groups of their own."""
    for pid in [int(name) for name in os.listdir("/proc") if name.isdigit()]:
        try:
            if os.getsid(pid) == session:
                os.kill(pid, signal.SIGKILL)
        except OSError:
            pass


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--only", default=None, help="regular expression on entry names")
    parser.add_argument("--suite", default=os.path.join(ROOT, "dv", "suite.txt"))
    parser.add_argument("--jobs", type=int, default=0, help="entries run side by side, 0 to size from the processors")
    parser.add_argument("--coverage", action="store_true", help="instrumented builds that write coverage data")
    parser.add_argument("--known", default=KNOWN_FAILURES, help="list of known failures")
    parser.add_argument("--check-known", metavar="NAME", help="only decide whether the failure lines on stdin "
                        "are waived by the listing of NAME, for make formal")
    args = parser.parse_args()

    try:
        known = read_known(args.known)
    except (OSError, ValueError) as err:
        print("suite: known failures not read: %s" % err)
        if not args.check_known:
            print("0 passed, 1 failed")
        return 1
    if args.check_known:
        return check_known(args.check_known, known)

    build = os.path.abspath(args.build)
    jobs = args.jobs if args.jobs > 0 else default_jobs()
    # The time-outs of suite.txt and of each case suit eight processors and no coverage
    processors = len(os.sched_getaffinity(0))
    scale = int(os.environ.get("TIMEOUT_SCALE") or -(-8 // processors) + (1 if args.coverage else 0))
    os.makedirs(os.path.join(build, "logs"), exist_ok=True)

    entries = [row for row in read_table(args.suite, 3) if not args.only or re.search(args.only, row[0])]
    order = [row[0] for row in entries]
    commands = {row[0]: row for row in entries}
    # An entry that reuses the build folder of an earlier entry starts once that entry is done
    after = {name: [other for other in re.findall(r"\$BUILD_DIR/\.\./(\w+)", command)
                    if other in order[:order.index(name)]]
             for name, _, command in entries}

    # Stale data of an earlier run must not reach the merge
    stamp = os.path.join(build, "logs", "coverage_entries.txt")
    if os.path.exists(stamp):
        os.remove(stamp)
    for name in order:
        for path in run_outputs(os.path.join(build, name)):
            os.remove(path)

    def run(entry):
        name, timeout, command = entry
        env = dict(os.environ, BUILD_DIR=os.path.join(build, name), TIMEOUT_SCALE=str(scale))
        env.pop("REUSE_BUILD", None)
        if after[name]:
            env["REUSE_BUILD"] = "1"
        if args.coverage:
            env["COVERAGE"] = "1"
        else:
            env.pop("COVERAGE", None)
        start = time.time()
        # Each entry runs in its own session, so a time-out also ends its builds and simulations
        process = subprocess.Popen(command, shell=True, cwd=ROOT, env=env, start_new_session=True,
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        try:
            output, _ = process.communicate(timeout=int(timeout) * scale)
            code = process.returncode
        except subprocess.TimeoutExpired:
            end_session(process.pid)
            output, _ = process.communicate()
            output += "\nsuite: wall-clock time-out after %d s\n" % (int(timeout) * scale)
            code = -1
        with open(os.path.join(build, "logs", name + ".log"), "w") as log:
            log.write(output)
        return output, code, time.time() - start

    passed = failed = 0
    regressions = []
    verdicts = {}
    suite_start = time.time()
    # Entries that others wait for are started first
    waited_for = {other for names in after.values() for other in names}
    pending = sorted(order, key=lambda name: name not in waited_for)
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while pending or running:
            for name in list(pending):
                if len(running) >= jobs:
                    break
                if all(other in verdicts for other in after[name]):
                    pending.remove(name)
                    running[pool.submit(run, commands[name])] = name
            if not running:
                sys.exit("suite: entries %s wait for entries that never ran" % ", ".join(pending))
            finished, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                name = running.pop(future)
                output, code, seconds = future.result()
                counts = parse_counts(output)
                ok = code == 0 and counts is not None and counts[1] == 0 and counts[0] > 0
                # A time-out or an output without a closing line is never waived
                waivable = not ok and code != -1 and counts is not None
                if counts is None:
                    counts = (0, 1)
                elif not ok and counts[1] == 0:
                    counts = (counts[0], 1)
                passed += counts[0]
                failed += counts[1]

                # Every failure the closing line counts must be a listed case whose lines are all waived
                failing, printed = case_failures(output)
                cases = ["%s/%s" % (name, case) for case in dict.fromkeys(failing)]
                notes = []
                for case in cases:
                    listing = known.get(case) or known.get(name)
                    if listing:
                        notes += ["not waived by its known-failures entry: " + line
                                  for line in unwaived(printed[case.split("/")[-1]], listing[1])]
                    else:
                        notes.append("not a known failure: " + case)
                if not ok and len(failing) != counts[1]:
                    notes.append("%d failures counted, %d failing cases named" % (counts[1], len(failing)))
                waivable = waivable and len(failing) == counts[1] > 0 and not notes
                if ok:
                    verdict = "PASS"
                elif waivable and name in known and not any(case in known for case in cases):
                    verdict = "FAIL (known issue: %s)" % known[name][0]
                elif waivable:
                    verdict = "FAIL (known issues: %s)" % ", ".join(cases)
                else:
                    verdict = "FAIL"
                    regressions.append(name)
                verdicts[name] = verdict.split()[0]
                print("%-28s %-6s %4d passed %4d failed  %5.0f s  %s" % (name, verdict.split()[0], counts[0],
                                                                       counts[1], seconds, verdict[5:]),
                      flush=True)
                if verdict == "FAIL":
                    print("\n".join("    " + line for line in output.splitlines()[-15:]))
                    for note in notes:
                        print("    " + note)

    # make coverage merges only a whole suite run with coverage
    if args.coverage:
        with open(stamp, "w") as handle:
            for name in order:
                handle.write("%s | %s\n" % (name, verdicts[name]))

    if regressions:
        print("unexpected failures: " + ", ".join(regressions))
    print("suite: %d entries, %d side by side, time-outs times %d, %.0f s%s" % (
        len(order), jobs, scale, time.time() - suite_start, ", with coverage" if args.coverage else ""))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if regressions else 0


if __name__ == "__main__":
    sys.exit(main())
