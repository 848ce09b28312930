#!/usr/bin/env python3
"""Applies each active mutant of mutants.tsv to a copy of the tree and runs its test."""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.dirname(HERE))
from run_suite import parse_counts  # noqa: E402


def read_rows(name, separator="\t"):
    rows = []
    with open(os.path.join(HERE, name)) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                rows.append([field.strip() for field in line.rstrip("\n").split(separator, 1 if separator == "|" else -1)])
    return rows


def run_one(row, build, waived):
    ident, unit, path, number, old, new, test = row
    copy = os.path.join(build, "m" + ident)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    target = os.path.join(copy, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    # A line that moved since the draw is found by its text, nearest first
    places = [n for n, text in enumerate(lines) if text.strip() == old]
    index = min(places, key=lambda n: abs(n - (int(number) - 1))) if places else None
    if index is None:
        verdict = "line gone"
    else:
        lines[index] = lines[index].replace(old, new)
        with open(target, "w") as handle:
            handle.write("\n".join(lines))
        command = [sys.executable, "dv/run_suite.py", "--build", os.path.join(copy, "build"),
                   "--suite", os.path.join(HERE, "tests.txt"), "--only", "^%s$" % test]
        result = subprocess.run(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        log_path = os.path.join(copy, "build", "logs", test + ".log")
        log = open(log_path).read() if os.path.exists(log_path) else ""
        build_error = "BUILD FAILED" in log or "FAIL build" in log
        fail_lines = [line for line in log.splitlines() if line.startswith("FAIL ")]
        timed_out = "wall-clock time-out" in log or (
            fail_lines and all("(killed after" in line for line in fail_lines))
        if build_error or timed_out:
            verdict = "no kill (%s)" % ("build error" if build_error else "wall-clock time-out")
        elif result.returncode != 0 and (fail_lines or (parse_counts(log) or (0, 0))[1] > 0):
            verdict = "killed"
        elif result.returncode != 0:
            verdict = "no kill (test did not run)"
        elif ident in waived:
            verdict = "survived, waived: " + waived[ident]
        else:
            verdict = "SURVIVED"
        with open(os.path.join(build, "m%s.log" % ident), "w") as handle:
            handle.write(log)
    print("mutant %-3s %-8s %s:%s  %s" % (ident, unit, path, number, verdict), flush=True)
    shutil.rmtree(copy, ignore_errors=True)
    return verdict


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--only", default=None, help="comma-separated mutant ids")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 3))
    args = parser.parse_args()

    build = os.path.abspath(args.build)
    active = {row[0] for row in read_rows("active.txt", "|")}
    waived = {row[0]: row[1] for row in read_rows("waivers.txt", "|")}
    waived.update({row[0]: "no test yet: " + row[1] for row in read_rows("survivors.txt", "|")})
    only = set(args.only.split(",")) if args.only else None

    rows = [row for row in read_rows("mutants.tsv")
            if row[1] in active and (not only or row[0] in only)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: run_one(row, build, waived), rows))

    killed = sum(1 for verdict in verdicts if verdict == "killed")
    survived = sum(1 for verdict in verdicts if verdict == "SURVIVED")
    broken = sum(1 for verdict in verdicts if verdict.startswith("no kill") or verdict.startswith("line gone"))
    print("mutants: %d killed, %d survived, %d did not run" % (killed, survived, broken))
    return 1 if survived or broken else 0


if __name__ == "__main__":
    sys.exit(main())
