#!/usr/bin/env python3
"""Write the directed coverage cases of make coverage into the build folder."""
import argparse
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.append(os.path.join(ROOT, 'dv', 'model'))

from dlmodel import gen, tlm  # noqa: E402
from mkerrors import ErrorCase  # noqa: E402

MIB = 1 << 20


def layer_qm_rotation():
    """Four 32x16 las jobs whose per-layer modulations rotate, so every layer position sees every order."""
    c = ErrorCase('layer_qm_rotation', 'full', 'four 32x16 las jobs of one PRB and one symbol, layer l of job k '
                  'at modulation (l + k) mod 4', timeout=200000, generator='dv/coverage/mkcover.py')
    c.add_cell(4, 0x21_0000_0000, 8 * MIB, dring_size=8, cring_size=8)
    for k in range(4):
        qm = [(layer + k) % 4 for layer in range(16)]
        jd = gen.make_job(7100 + k, streams=32, layers=16, qm=qm, tp=0, prb_count=1, symbols=1, chblk=0,
                          snr_db=20.0)
        c.add_job(4, jd, mode=1, cap=2, budget=10 ** 6, slot=k, tag=0x51C00000 + k, prb_start=10 * k)
    c.start()
    c.doorbell(4)
    c.service(4, c.cells[4].prod)
    c.check_counters()
    return c


def short_block():
    """A 3-PRB job in 4-PRB channel blocks, so its one block holds three tiles."""
    c = ErrorCase('short_block', 'reduced', 'one 8x4 las job of three PRBs in 4-PRB channel blocks',
                  timeout=200000, generator='dv/coverage/mkcover.py')
    c.add_cell(2, 0x22_0000_0000, 8 * MIB, dring_size=8, cring_size=8)
    jd = gen.make_job(7200, streams=8, layers=4, qm=[0, 1, 2, 3], tp=0, prb_count=3, symbols=2, chblk=2,
                      snr_db=15.0)
    c.add_job(2, jd, mode=1, cap=4, budget=10 ** 6, slot=1, tag=0x5B000001, prb_start=100)
    c.start()
    c.doorbell(2)
    c.service(2, c.cells[2].prod)
    c.check_counters()
    return c


def enable_during_abort():
    """An enable written while the abort of three posted descriptors is still completing them.

    The model finishes the abort inside its register write, so it takes that enable, while the block
    ignores it. The cell is enabled again after the abort, so both end in the same state.
    """
    c = ErrorCase('enable_during_abort', 'reduced', 'an enable written during the abort of a disabled cell with '
                  'three posted descriptors, then an enable after the abort and one more job',
                  timeout=200000, generator='dv/coverage/mkcover.py')
    c.add_cell(5, 0x23_0000_0000, 8 * MIB, dring_size=8, cring_size=8)
    for i in range(4):
        jd = gen.make_job(7300 + i, streams=2, layers=1, qm=[0], prb_count=1, symbols=1, snr_db=15.0)
        c.add_job(5, jd, mode=1, cap=4, budget=40, slot=60 + i, tag=0x5E000000 + i)
    c.start()
    c.write(tlm.cell_reg(5, tlm.C_CTRL), 0)
    c.doorbell(5, 3)
    c.write(tlm.cell_reg(5, tlm.C_CTRL), 4)
    c.write(tlm.cell_reg(5, tlm.C_CTRL), 1)
    c.service(5, 3)
    c.wait(200)
    c.write(tlm.cell_reg(5, tlm.C_CTRL), 1)
    c.doorbell(5, 4)
    c.service(5, 1)
    c.check_counters()
    return c


def doorbell_records():
    """Five doorbells of a disabled cell, one descriptor each, so the fifth finds every doorbell record in use."""
    c = ErrorCase('doorbell_records', 'reduced', 'five doorbells of one descriptor each to a disabled cell, '
                  'then an enable', timeout=200000, generator='dv/coverage/mkcover.py')
    c.add_cell(6, 0x24_0000_0000, 8 * MIB, dring_size=8, cring_size=8)
    for i in range(5):
        jd = gen.make_job(7400 + i, streams=4, layers=2, qm=[1, 2], prb_count=1, symbols=1, snr_db=15.0)
        c.add_job(6, jd, mode=1, cap=4, budget=10 ** 6, slot=70 + i, tag=0x5D000000 + i)
    c.start()
    c.write(tlm.cell_reg(6, tlm.C_CTRL), 0)
    for prod in range(1, 6):
        c.doorbell(6, prod)
    c.write(tlm.cell_reg(6, tlm.C_CTRL), 1)
    c.service(6, 5)
    c.check_counters()
    return c


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--out', required=True, help='folder to write the cases into')
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for build in (layer_qm_rotation, short_block, enable_during_abort, doorbell_records):
        print(build().write_folder(os.path.abspath(args.out)))


if __name__ == '__main__':
    main()
