#!/usr/bin/env python3
"""Sum up the scheduler trace of a run made with dv/tb/sched_trace.sv and +SCHED_TRACE."""

import argparse
import collections
import sys

CELLS = 8


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('log', help='run log with STRACE lines')
    parser.add_argument('--skip', type=int, default=20, help='picks of the start left out (default 20)')
    parser.add_argument('--cells', type=int, nargs='*', default=[0, 1], help='cells whose turn gaps are listed')
    args = parser.parse_args()

    picks = []
    with open(args.log, errors='replace') as f:
        for line in f:
            if line.startswith('STRACE pick '):
                fields = line.split()
                picks.append({'cycle': int(fields[2]), 'cell': int(fields[3]), 'words': fields})
    if len(picks) <= args.skip + 1:
        print('no trace: %d picks in %s' % (len(picks), args.log))
        return 1

    def group(pick, name):
        words = pick['words']
        at = words.index(name)
        return [int(v) for v in words[at + 1:at + 1 + CELLS]]

    kept = picks[args.skip:]
    order = [p['cell'] for p in kept]
    print('%d picks from cycle %d to %d' % (len(kept), kept[0]['cycle'], kept[-1]['cycle']))
    print('order: %s' % ''.join(str(c) for c in order[:120]))

    negative = collections.Counter(p['cell'] for p in kept if group(p, 'credit')[p['cell']] < 0)
    print('picks with a negative credit: %d (%s)' % (sum(negative.values()),
          ', '.join('cell %d: %d' % (c, negative[c]) for c in sorted(negative))))

    for cell in args.cells:
        turns = [k for k, c in enumerate(order) if c == cell]
        gaps = collections.Counter(b - a for a, b in zip(turns, turns[1:]))
        credits = [group(kept[k], 'credit')[cell] for k in turns]
        print('cell %d: %d turns, gaps %s, credit at its picks %d to %d cycles'
              % (cell, len(turns), ', '.join('%d: %d' % g for g in sorted(gaps.items())), min(credits), max(credits)))

    for name in ('lost', 'lost_asking', 'capped_asking', 'capped_quiet'):
        first, last = group(kept[0], name), group(kept[-1], name)
        print('%-13s at the first kept pick %s, growth since %s' % (name, first, [b - a for a, b in zip(first, last)]))
    return 0


if __name__ == '__main__':
    sys.exit(main())
