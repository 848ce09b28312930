#!/usr/bin/env python3
"""Applies each active row of mutants.tsv to a copy of the tree and runs the row's test."""
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.dirname(HERE))
from run_suite import parse_counts, read_table  # noqa: E402

MAX_WAIVERS = 2
TABLE = os.path.join(HERE, "mutants.tsv")

BUILD_ERROR = re.compile(r"BUILD FAILED|^FAIL build", re.MULTILINE)
WALL_CLOCK = re.compile(r"\(killed after \d+ s\)")
CRASH = re.compile(r"didn't converge|Segmentation fault|core dumped|terminate called|Internal Error|"
                   r"\(exit (?:1[3-9]\d|2\d\d)\)")
FAILED_CASE = re.compile(r"^FAIL (?!build)\S+(?: \(exit \d+\))?$", re.MULTILINE)
ASSERTION = re.compile(r"Assertion failed|Verilog \$(?:stop|fatal)")
WATCHDOG = re.compile(r"watchdog", re.IGNORECASE)


def read_rows():
    rows = []
    with open(TABLE) as handle:
        for number, line in enumerate(handle, 1):
            if line.strip() and not line.startswith("#"):
                fields = line.rstrip("\n").split("\t")
                if len(fields) != 7:
                    sys.exit("mutants.tsv line %d has %d fields, not 7" % (number, len(fields)))
                rows.append(fields)
    return rows


def git(*args):
    result = subprocess.run(["git", "-C", ROOT] + list(args), stdout=subprocess.PIPE, stderr=subprocess.DEVNULL,
                            text=True)
    return result.stdout if result.returncode == 0 else None


def draw_commits(rows):
    """First commit whose table holds each row, or nothing without git history."""
    commits = {}
    history = git("log", "--reverse", "--format=%H", "--", os.path.relpath(TABLE, ROOT)) or ""
    wanted = {row[0]: row[4] for row in rows}
    for commit in history.split():
        text = git("show", "%s:%s" % (commit, os.path.relpath(TABLE, ROOT))) or ""
        for line in text.splitlines():
            fields = line.split("\t")
            if len(fields) == 7 and wanted.get(fields[0]) == fields[4] and fields[0] not in commits:
                commits[fields[0]] = commit
    return commits


def follow_line(path, number, old, commit, lines):
    """Index of the drawn line in today's file, and how it was found.

    The drawn line is carried through the diff since the draw, because a line with the
    same text nearby (a reset and a default assignment, say) would otherwise be taken
    for it once lines move. Without history the nearest line with the same text is used.
    """
    drawn = git("show", "%s:%s" % (commit, path)) if commit else None
    if drawn is not None:
        # A few rows were drawn from a file a line or two off its committed text
        then = [n + 1 for n, text in enumerate(drawn.split("\n")) if text.strip() == old]
        diff = git("diff", "-U0", commit, "--", path) if then else None
        if diff is not None:
            number = min(then, key=lambda n: abs(n - number))
            shift = 0
            for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
                start, count = int(match.group(1)), int(match.group(2) or 1)
                new_start, new_count = int(match.group(3)), int(match.group(4) or 1)
                if count == 0:
                    if number > start:
                        shift += new_count
                elif number >= start + count:
                    shift += new_count - count
                elif number >= start:
                    # The drawn line was edited: it survives only if the hunk still holds it once
                    span = range(new_start - 1, new_start - 1 + new_count)
                    places = [n for n in span if lines[n].strip() == old]
                    return (places[0], "moved inside an edit") if len(places) == 1 else (None, "line gone")
            index = number - 1 + shift
            if 0 <= index < len(lines) and lines[index].strip() == old:
                return index, "line %d" % (index + 1)
            return None, "line gone"
    places = [n for n, text in enumerate(lines) if text.strip() == old]
    if not places:
        return None, "line gone"
    index = min(places, key=lambda n: abs(n - (number - 1)))
    return index, "line %d, found by text" % (index + 1)


def classify(log, code, timed_out):
    if BUILD_ERROR.search(log):
        return "no verdict (build error)"
    if CRASH.search(log):
        return "no verdict (simulator crash)"
    failed_cases = FAILED_CASE.findall(log)
    counts = parse_counts(log)
    if failed_cases or (code != 0 and ASSERTION.search(log)) or (
            code != 0 and counts and counts[1] > 0 and not WALL_CLOCK.search(log)):
        return "killed (cycle watchdog)" if WATCHDOG.search(log) else "killed"
    if timed_out or WALL_CLOCK.search(log):
        return "no verdict (wall-clock time-out)"
    if code == 0 and counts and counts[0] > 0 and counts[1] == 0:
        return "survived"
    return "no verdict (test did not run)"


EQY_CONFIG = """[gold]
read_verilog -sv -I{rtl} {others} gold.v
prep -top {top}

[gate]
read_verilog -sv -I{rtl} {others} gate.v
prep -top {top}

[strategy sat]
use sat
depth 5
"""


def prove_one(row, commit, build, jobs):
    """Equivalence of the mutated module with the original by eqy, for a waived row."""
    ident, unit, path, number, old, new = row[:6]
    start = time.time()
    lines = open(os.path.join(ROOT, path)).read().split("\n")
    index, place = follow_line(path, int(number), old, commit, lines)
    if index is None:
        verdict = "line gone"
    else:
        work = os.path.join(build, "proof_m" + ident)
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        with open(os.path.join(work, "gold.v"), "w") as handle:
            handle.write("\n".join(lines))
        lines[index] = lines[index].replace(old, new, 1)
        with open(os.path.join(work, "gate.v"), "w") as handle:
            handle.write("\n".join(lines))
        top = os.path.splitext(os.path.basename(path))[0]
        with open(os.path.join(work, "m%s.eqy" % ident), "w") as handle:
            # The other RTL files supply the submodules, the same on both sides
            with open(os.path.join(ROOT, "rtl", "dl_full.f")) as listing:
                others = [os.path.join(ROOT, name) for name in listing.read().split()
                          if name.endswith(".v") and name != path]
            handle.write(EQY_CONFIG.format(rtl=os.path.join(ROOT, "rtl"), top=top, others=" ".join(others)))
        result = subprocess.run(["eqy", "-f", "-j", str(jobs), "m%s.eqy" % ident], cwd=work,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        with open(os.path.join(build, "proof_m%s.log" % ident), "w") as handle:
            handle.write(result.stdout)
        proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
        verdict = "proved equivalent by eqy" if proved else "not proved by eqy"
    print("mutant %-3s %-8s %-24s %-30s %-34s %4.0f s" % (ident, unit, path, place, verdict, time.time() - start),
          flush=True)
    return ident, verdict


def run_test(name, test, tests, build, mutate=None):
    """Run one test on a copy of the tree, mutated by mutate(copy) when given; the verdict by classify()."""
    copy = os.path.join(build, name)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    if mutate is not None:
        mutate(copy)
    timeout, command = tests[test]
    env = dict(os.environ, BUILD_DIR=os.path.join(copy, "build", test))
    # The test runs in its own process group, so a time-out also stops its builds and simulations
    process = subprocess.Popen(command, shell=True, cwd=copy, env=env, start_new_session=True,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    try:
        log, _ = process.communicate(timeout=int(timeout))
        code, timed_out = process.returncode, False
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        log, _ = process.communicate()
        log += "\nmutants: wall-clock time-out after %s s\n" % timeout
        code, timed_out = -1, True
    with open(os.path.join(build, "%s.log" % name), "w") as handle:
        handle.write(log)
    shutil.rmtree(copy, ignore_errors=True)
    return classify(log, code, timed_out)


def run_baseline(test, tests, build):
    """A test kills a mutant only if it passes on the design itself, so each one first runs unmutated."""
    start = time.time()
    verdict = run_test("baseline_" + test, test, tests, build)
    passed = verdict == "survived"
    print("baseline   %-14s %-34s %4.0f s" % (test, "passes" if passed else "fails on the design: " + verdict,
                                              time.time() - start), flush=True)
    return test, passed


def run_one(row, tests, commit, build, waived, skip_waived=False):
    ident, unit, path, number, old, new, test = row[:7]
    start = time.time()
    target = os.path.join(ROOT, path)
    lines = open(target).read().split("\n") if os.path.exists(target) else []
    index, place = follow_line(path, int(number), old, commit, lines)

    if test not in tests:
        verdict = "no verdict (test %s not in tests.txt)" % test
    elif index is None:
        verdict = "line gone"
    elif skip_waived and ident in waived:
        verdict = "waived, not run"
    else:
        lines[index] = lines[index].replace(old, new, 1)

        def mutate(copy):
            with open(os.path.join(copy, path), "w") as handle:
                handle.write("\n".join(lines))

        verdict = run_test("m" + ident, test, tests, build, mutate)
        if verdict == "survived" and ident in waived:
            verdict = "survived, waived"
    print("mutant %-3s %-8s %-24s %-30s %-14s %-34s %4.0f s" % (
        ident, unit, path, place, test, verdict, time.time() - start), flush=True)
    return ident, verdict


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--only", default=None, help="comma-separated mutant ids")
    parser.add_argument("--jobs", type=int, default=0, help="mutants run side by side, 0 to size from the processors")
    parser.add_argument("--skip-waived", action="store_true",
                        help="locate the waived rows without running them, to save time on small machines")
    parser.add_argument("--locate", action="store_true", help="only print where each row's line is today")
    parser.add_argument("--prove", action="store_true", help="prove each waived row equivalent with eqy")
    args = parser.parse_args()

    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    processors = len(os.sched_getaffinity(0))
    if args.jobs <= 0:
        args.jobs = 1 if processors < 2 else max(2, (processors + 1) // 3)
    # Each mutant's build gets its share of the processors, rounded up
    os.environ["BUILD_JOBS"] = str(max(1, -(-processors // args.jobs)))
    for name in ("COVERAGE", "REUSE_BUILD"):
        os.environ.pop(name, None)
    active = {row[0] for row in read_table(os.path.join(HERE, "active.txt"), 1)}
    waived = {row[0]: row[1] for row in read_table(os.path.join(HERE, "waivers.txt"), 2)}
    tests = {row[0]: (row[1], row[2]) for row in read_table(os.path.join(HERE, "tests.txt"), 3)}
    only = set(args.only.split(",")) if args.only else None

    rows = read_rows()
    commits = draw_commits(rows)
    # Rows proved equivalent by eqy don't count against the waiver limit
    unproved = sorted((ident for ident, reason in waived.items() if not reason.startswith("proved")), key=int)
    if len(unproved) > MAX_WAIVERS:
        print("mutants: %d rows waived without a proof (%s), over the limit of %d" % (
            len(unproved), ", ".join(unproved), MAX_WAIVERS))
        return 1
    chosen = [row for row in rows if row[1] in active and (not only or row[0] in only)]
    skipped = [row[0] for row in rows if row[1] not in active]
    if skipped:
        print("mutants: rows of inactive units not run: " + ", ".join(skipped))

    if args.prove:
        proofs = [prove_one(row, commits.get(row[0]), build, args.jobs) for row in rows
                  if row[0] in waived and (not only or row[0] in only)]
        failed = [ident for ident, verdict in proofs if verdict != "proved equivalent by eqy"]
        print("mutant proofs: %d of %d waived rows proved equivalent" % (len(proofs) - len(failed), len(proofs)))
        return 1 if failed else 0

    if args.locate:
        for row in chosen:
            path = os.path.join(ROOT, row[2])
            lines = open(path).read().split("\n") if os.path.exists(path) else []
            print("mutant %-3s %-24s %s" % (row[0], row[2], follow_line(row[2], int(row[3]), row[4], commits.get(row[0]),
                                                                        lines)[1]))
        return 0

    start = time.time()
    needed = sorted({row[6] for row in chosen if row[6] in tests})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = list(pool.map(lambda test: run_baseline(test, tests, build), needed))
    failing = [test for test, passed in baselines if not passed]
    if failing:
        print("mutants: no verdict, because these tests fail on the design itself: " + ", ".join(failing))
        return 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: run_one(row, tests, commits.get(row[0]), build, waived,
                                                     args.skip_waived), chosen))

    killed = [ident for ident, verdict in verdicts if verdict.startswith("killed")]
    waived_ids = [ident for ident, verdict in verdicts if verdict in ("survived, waived", "waived, not run")]
    survived = [ident for ident, verdict in verdicts if verdict == "survived"]
    gone = [ident for ident, verdict in verdicts if verdict == "line gone"]
    open_rows = [ident for ident, verdict in verdicts if verdict.startswith("no verdict")]
    print("mutants: %d killed, %d waived, %d survived, %d line gone, %d without a verdict, %.0f s" % (
        len(killed), len(waived_ids), len(survived), len(gone), len(open_rows), time.time() - start))
    for label, ids in (("survived", survived), ("line gone, remove from the table", gone),
                       ("without a verdict", open_rows)):
        if ids:
            print("mutants %s: %s" % (label, ", ".join(ids)))
    return 1 if survived or gone or open_rows else 0


if __name__ == "__main__":
    sys.exit(main())
