#!/usr/bin/env python3
"""Draws mutant lines once with shuf and appends them to mutants.tsv."""
import argparse
import glob
import os
import re
import subprocess

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "mutants.tsv")

# Lines per unit; control units give the control half
SHARE = {
    "dl_regs": 3, "dl_jobq": 3, "dl_dma": 3, "dl_tile": 3, "dl_cmpl": 3,
    "dl_chan": 4, "dl_mf": 4, "dl_las": 4, "dl_soft": 3,
}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"(?<![<])<(?![<=])", "<="),
    (r">=", ">"),
    (r"(?<![-=>])>(?![>=])", ">="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"if \(", "if (!"),
]

SKIP = re.compile(r"^\s*(//|`|module|endmodule|input|output|parameter|localparam|wire|reg|integer|genvar|end|begin|"
                  r"case|default|else\s*$|\)|\(|[\w.]+\s*\($)")


def candidates(unit):
    lines = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", unit + "*.v"))):
        rel = os.path.relpath(path, ROOT)
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                body = text.split("//")[0].rstrip()
                if not body or SKIP.match(body):
                    continue
                if any(re.search(pattern, body) for pattern, _ in OPERATORS):
                    lines.append("%s:%d" % (rel, number))
    return lines


def mutate(text):
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            new = re.sub(pattern, replacement, code, count=1)
            return new + ("//" + comment if comment else "")
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="delos-mimo-mutants")
    parser.add_argument("--test", nargs=2, action="append", metavar=("UNIT", "SUITE_ENTRY"), default=[],
                        help="suite entry expected to catch the unit's mutants")
    parser.add_argument("--units", nargs="+", metavar="UNIT=COUNT", default=None,
                        help="draw only these counts, to replace rows whose line is gone")
    args = parser.parse_args()
    tests = dict(args.test)
    shares = SHARE if not args.units else {unit: int(count) for unit, count in
                                           (item.split("=") for item in args.units)}

    # Rows already in the table, so a later draw only adds new lines, and ids that rows which left
    # once held, so no id is given twice
    taken = set()
    last = 0
    history = subprocess.run(["git", "-C", ROOT, "log", "-p", "--format=", "--", TABLE],
                             capture_output=True, text=True).stdout
    for line in history.splitlines():
        if line[:1] in "+-" and line[1:2].isdigit():
            last = max(last, int(line[1:].split("\t")[0]))
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line[:1].isdigit():
                    fields = line.split("\t")
                    last = max(last, int(fields[0]))
                    taken.add("%s:%s" % (fields[2], fields[3]))

    seed_file = os.path.join("/tmp", "dl_mutant_seed")
    with open(seed_file, "wb") as handle:
        handle.write((args.seed * 4096).encode())

    rows = []
    for unit, count in shares.items():
        pool = [place for place in candidates(unit) if place not in taken]
        if not pool:
            continue
        drawn = subprocess.run(["shuf", "-n", str(count), "--random-source=" + seed_file],
                               input="\n".join(pool) + "\n", capture_output=True, text=True, check=True).stdout.split()
        for place in drawn:
            rel, number = place.rsplit(":", 1)
            with open(os.path.join(ROOT, rel)) as handle:
                old = handle.read().splitlines()[int(number) - 1]
            new = mutate(old)
            rows.append((unit, rel, number, old.strip(), new.strip(), tests.get(unit, "top_full")))

    start = last + 1
    with open(TABLE, "a") as handle:
        if start == 1:
            handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL,\n"
                         "# never to the product, and run against the named test, which must fail.\n"
                         "# id\tunit\tfile\tline\told\tnew\ttest\n")
        for index, row in enumerate(rows, start):
            handle.write("%d\t%s\n" % (index, "\t".join(row)))
    print("drew %d lines into %s" % (len(rows), os.path.relpath(TABLE, ROOT)))


if __name__ == "__main__":
    main()
