#!/usr/bin/env python3
"""Reduced las case for the netlist run, with an iteration budget that runs out mid-job."""

import argparse
import os
import sys

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..')
sys.path.append(os.path.join(ROOT, 'dv', 'model'))

import mkcases  # noqa: E402
from dlmodel import gen  # noqa: E402

NAME = 'las_budget_reduced'
CAP = 8


def budget_case():
    jd = gen.make_job(190, streams=16, layers=4, qm=[2, 3, 2, 3], prb_count=1, symbols=2, snr_db=6)
    iters = mkcases.iterations_per_re(jd, mode=1, cap=CAP, budget=10 ** 6)

    # The budget ends one iteration short of the first RE past the middle that
    # needs two passes or more, so that RE is degraded and every later one
    # gets no allowance
    last = next(i for i in range(len(iters) // 2, len(iters)) if iters[i] >= 2)
    budget = sum(iters[:last]) + iters[last] - 1
    case = mkcases.one_job_case(NAME, 'reduced', 'las, 16x4, 1 PRB, 2 symbols, cap %d, iter_budget %d runs out '
                                'at RE %d of %d' % (CAP, budget, last, len(iters)), jd,
                                win_base=0x00_8000_0000, mode=1, cap=CAP, budget=budget, slot=5,
                                tag=0xCAFE0050)
    case.generator = 'syn/netlist/budget_case.py'
    comp = case.block.records[0][4]
    if comp.degraded != len(iters) - last:
        sys.exit('FAIL %s: %d degraded REs, expected %d' % (NAME, comp.degraded, len(iters) - last))
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--out', required=True, help='folder to write the case into')
    args = parser.parse_args()
    case = budget_case()
    case.write_folder(os.path.abspath(args.out))
    print('%s: %s' % (NAME, case.description))


if __name__ == '__main__':
    main()
