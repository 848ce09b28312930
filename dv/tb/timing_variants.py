#!/usr/bin/env python3
"""Copies committed case folders into the build folder with the memory timing of a sweep point."""

import argparse
import os
import shutil
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, 'dv', 'tests', 'cases')

# read and write latency means, AR/AW/W ready and R/B valid percentages
POINTS = {
    'lat4': (4, 4, 70, 80),
    'lat20': (20, 20, 70, 80),
    'lat60': (60, 40, 70, 80),
    'press': (20, 20, 25, 25),
    'press0': (0, 0, 15, 15),
}

# Error, abort, deadline, ring and reset cases of the reduced build. The read-error kills of
# kill_rderr_next_job and kill_rderr_late_next are left out because they hang on the design
# at any short latency (dv/known_failures.txt), and so is wrerr_pair, whose reach check fails
# on the design whatever the timing.
REDUCED_SET = (
    'abort_fetch_error', 'abort_in_flight', 'abort_kill_latency', 'abort_rderr_budget', 'budget_hold_abort',
    'cring_error_kills', 'deadline_at_fetch', 'deadline_exempt', 'deadline_records_drop', 'disable_fetch_open',
    'doorbell_first_cycle', 'kill_first_cause', 'kill_mid_chan', 'kill_next_job_fast', 'kill_staged_rows',
    'reset_all_busy', 'ring_window_edges', 'w1c_ring_error', 'tb_cring_fail_abort', 'tb_reset_midtraffic',
    'locked_busy',
)


def rewrite_host(text, point):
    """Every memlat line takes the sweep point, and one is placed ahead of the first register access."""
    read, write, ready, valid = point
    line = 'memlat %d %d %d %d' % (read, write, ready, valid)
    out = []
    placed = False
    for raw in text.splitlines():
        words = raw.split()
        if words and words[0] == 'memlat':
            out.append(line)
            continue
        if not placed and words and not raw.lstrip().startswith('#') and words[0] != 'timeout':
            out.append(line)
            placed = True
        out.append(raw)
    return '\n'.join(out) + '\n'


def write_variant(case, point_name, out):
    source = os.path.join(CASES, case)
    target = os.path.join(out, '%s_%s' % (case, point_name))
    if os.path.exists(target):
        shutil.rmtree(target)
    shutil.copytree(source, target)
    with open(os.path.join(source, 'host.txt')) as f:
        host = f.read()
    with open(os.path.join(target, 'host.txt'), 'w') as f:
        f.write(rewrite_host(host, POINTS[point_name]))
    return target


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--out', required=True, help='folder to write the variants into')
    parser.add_argument('--points', default='lat4,lat60', help='sweep points, comma-separated: ' + ', '.join(POINTS))
    parser.add_argument('cases', nargs='*', help='case folders by name (default: the reduced error and abort set)')
    args = parser.parse_args()
    points = args.points.split(',')
    for point in points:
        if point not in POINTS:
            sys.exit('unknown sweep point %s' % point)
    os.makedirs(args.out, exist_ok=True)
    for case in args.cases or REDUCED_SET:
        if not os.path.isdir(os.path.join(CASES, case)):
            sys.exit('no case folder %s' % case)
        for point in points:
            print(write_variant(case, point, os.path.abspath(args.out)))


if __name__ == '__main__':
    main()
