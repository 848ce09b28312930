#!/usr/bin/env python3
"""Write the job queue case folders of dv/tests/cases: python3 dv/tb/jobq_cases.py

The model does not count CNT_CYCLES, so the expected value of each cell is summed here
from the tile charge of the interface specification (Scheduling and sharing).
"""

import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.append(os.path.join(ROOT, 'dv', 'model'))

from dlmodel import case as case_module  # noqa: E402
from dlmodel import gen, tlm  # noqa: E402

GENERATOR = 'dv/tb/jobq_cases.py'
OUT = os.path.join(ROOT, 'dv', 'tests', 'cases')
MIB = 1 << 20
CHAN_BLOCK_CYCLES = {'full': 391, 'reduced': 101}
MF_COLS = 16


def tile_charges(size, jd, mode):
    """Cycle charge of every tile of a job, in PRB order."""
    per_block = 1 << jd.chblk
    layer_bits = (1 << jd.layers) - 1
    searched = mode == 1 and jd.tp & layer_bits != layer_bits
    fourth = 1 if searched and jd.tp & layer_bits else 0
    re_cycles = -(-jd.streams // MF_COLS) + 1 + fourth
    mf = jd.symbols * 12 * re_cycles
    charges = []
    for prb in range(jd.prb_count):
        first = prb - prb % per_block
        tiles = min(per_block, jd.prb_count - first)
        chan = -(-CHAN_BLOCK_CYCLES[size] // tiles)
        charges.append(max(chan, mf))
    return charges


def sched_counters():
    """Two cells weighted 2:1 share the pipe, and CNT_CYCLES sums the tile charges."""
    c = case_module.Case('sched_counters', 'full', 'cells weighted 2:1, an mmse 16x8 job with a short '
                         '4-PRB block and a las 8x4 job with a transform-precoded layer, CNT_CYCLES '
                         'read back')
    c.add_cell(0, 0x02_0000_0000, 4 * MIB)
    c.add_cell(1, 0x02_1000_0000, 4 * MIB)
    jobs = {
        0: (gen.make_job(301, streams=16, layers=8, qm=[1, 2, 0, 3] * 2, prb_count=10, symbols=6,
                         chblk=2, snr_db=20), dict(mode=0, cap=1, budget=0, slot=7, tag=0x5C4E0000)),
        1: (gen.make_job(302, streams=8, layers=4, qm=[1, 0, 2, 1], tp=0b0001, prb_count=6, symbols=6,
                         chblk=1, snr_db=12), dict(mode=1, cap=8, budget=100000, slot=8, tag=0x5C4E0001)),
    }
    for cell, (jd, fields) in jobs.items():
        c.add_job(cell, jd, **fields)
    c.start()
    c.write(tlm.cell_reg(0, tlm.C_WEIGHT), 2)
    c.write(tlm.cell_reg(1, tlm.C_WEIGHT), 1)
    c.doorbell(0)
    c.doorbell(1)
    for cell in jobs:
        c.service(cell, 1)
    c.check_counters()
    for cell, (jd, fields) in jobs.items():
        cycles = sum(tile_charges(c.size, jd, fields['mode']))
        c.act('read', tlm.cell_reg(cell, tlm.C_CNT_CYCLES), cycles, 0xFFFFFFFF)
    return c


def singular_flag():
    """A zero channel column with zero noise drops a pivot, so C0[25] is set."""
    jd = gen.make_job(311, streams=8, layers=4, qm=[1, 1, 1, 1], prb_count=2, symbols=1,
                      singular_blocks=(1,))
    jd.h[1][1] = 0
    c = case_module.Case('singular_flag', 'full', 'las, 8x4, block 1 has a zero channel column and zero '
                         'noise, singular flag in the completion')
    c.add_cell(2, 0x02_2000_0000, 4 * MIB)
    c.add_job(2, jd, mode=1, cap=8, budget=100000, slot=11, tag=0x5C4E0002)
    c.start()
    c.doorbell(2)
    c.service(2, 1)
    c.check_counters()
    if c.block.records[-1][4].flags != 2:
        raise RuntimeError('singular_flag: the model does not flag the block as singular')
    return c


ODD_WEIGHTS = (3, 5, 6, 7)
IGNORED_WEIGHTS = (10, 12, 13, 14, 15)


def weights_odd():
    """Cells weighted 3, 5, 6 and 7 share the reduced pipe, and CNT_CYCLES sums the tile charges."""
    c = case_module.Case('weights_odd', 'reduced', 'WEIGHT writes of 10 and 12 to 15 ignored, cells weighted 3, 5, '
                         '6 and 7 with las and mmse jobs of 1-, 2- and 4-PRB blocks, the weights rewritten while '
                         'the jobs run, CNT_CYCLES read back')
    for cell in range(4):
        c.add_cell(cell, 0x03_0000_0000 + cell * 0x1000_0000, 4 * MIB)
    shapes = {
        0: [dict(streams=16, layers=4, qm=[3, 1, 2, 0], prb_count=6, symbols=4, chblk=2, snr_db=8),
            dict(streams=13, layers=3, qm=[1, 1, 2], prb_count=3, symbols=3, chblk=0, snr_db=12)],
        1: [dict(streams=12, layers=4, qm=[1, 0, 2, 1], tp=0b0100, prb_count=5, symbols=4, chblk=1, snr_db=10),
            dict(streams=16, layers=2, qm=[3, 3], prb_count=2, symbols=6, chblk=2, snr_db=14)],
        2: [dict(streams=8, layers=2, qm=[2, 0], prb_count=7, symbols=2, chblk=0, snr_db=12),
            dict(streams=16, layers=4, qm=[0, 1, 2, 3], prb_count=4, symbols=5, chblk=1, snr_db=6)],
        3: [dict(streams=16, layers=3, qm=[2, 2, 1], prb_count=5, symbols=4, chblk=2, snr_db=9),
            dict(streams=5, layers=1, qm=[3], prb_count=9, symbols=1, chblk=0, snr_db=15)],
    }
    jobs = {}
    for cell, specs in shapes.items():
        for i, spec in enumerate(specs):
            jd = gen.make_job(320 + 2 * cell + i, **spec)
            mode = 0 if (cell + i) % 3 == 2 else 1
            fields = dict(mode=mode, cap=4 + 4 * i, budget=100000, slot=20 + cell, tag=0x5C4F0000 + 16 * cell + i)
            c.add_job(cell, jd, **fields)
            jobs.setdefault(cell, []).append((jd, fields))
    c.start()
    for cell in range(4):
        for weight in IGNORED_WEIGHTS:
            c.write(tlm.cell_reg(cell, tlm.C_WEIGHT), weight)
            c.read(tlm.cell_reg(cell, tlm.C_WEIGHT))
        c.write(tlm.cell_reg(cell, tlm.C_WEIGHT), ODD_WEIGHTS[cell])
    for cell in range(4):
        c.doorbell(cell)
    for cell in range(4):
        c.write(tlm.cell_reg(cell, tlm.C_WEIGHT), ODD_WEIGHTS[3 - cell])
    for cell in range(4):
        c.read(tlm.cell_reg(cell, tlm.C_WEIGHT))
        c.service(cell, 2)
    c.check_counters()
    for cell, entries in jobs.items():
        cycles = sum(sum(tile_charges(c.size, jd, fields['mode'])) for jd, fields in entries)
        c.act('read', tlm.cell_reg(cell, tlm.C_CNT_CYCLES), cycles, 0xFFFFFFFF)
    return c


def main():
    for build in (sched_counters, singular_flag, weights_odd):
        case = build()
        case.generator = GENERATOR
        folder = case.write_folder(OUT)
        print(os.path.relpath(folder, ROOT))


if __name__ == '__main__':
    main()
