#!/usr/bin/env python3
"""Write random-traffic case folders, one per seed, into the build folder."""

import argparse
import os
import sys

import numpy as np

sys.path.append(os.path.dirname(os.path.abspath(__file__)))

from dlmodel import gen, tlm  # noqa: E402
from dlmodel.tlm import BEAT, cell_reg  # noqa: E402
from mkerrors import ErrorCase, aborted, killed_at_fetch  # noqa: E402

MIB = 1 << 20

# Cheap invalid descriptors, each breaking one check
BREAKS = {
    'cell': lambda d, w, r: setattr(d, 'cell', (d.cell + 1 + int(r.integers(7))) % 8),
    'reserved': lambda d, w, r: d.extra.__setitem__(2, 1 << 30),
    'prb_end': lambda d, w, r: setattr(d, 'prb_start', 273 - d.prb_count + 1),
    'symbols': lambda d, w, r: setattr(d, 'symbols', 0),
    'streams': lambda d, w, r: setattr(d, 'streams', 33),
    'chblk': lambda d, w, r: setattr(d, 'chblk', 3),
    'cap': lambda d, w, r: setattr(d, 'cap', 0),
    'align': lambda d, w, r: setattr(d, 'noise', d.noise + 4),
    'window_h': lambda d, w, r: setattr(d, 'h', w[0] - 1024),
    'window_sinr': lambda d, w, r: setattr(d, 'sinr', w[1] + 1),
}


def random_shape(r, n_streams, n_layers, small):
    streams = int(r.integers(1, n_streams + 1))
    layers = int(r.integers(1, min(streams, n_layers) + 1))
    prb_count = int(r.integers(1, 3 if small else 4))
    symbols = int(r.integers(1, 15)) if prb_count == 1 else int(r.integers(1, 5 if small else 8))
    return dict(
        streams=streams,
        layers=layers,
        qm=[int(q) for q in r.integers(0, 4, size=layers)],
        tp=int(r.integers(0, 1 << layers)) if r.random() < 0.3 else 0,
        prb_count=prb_count,
        symbols=symbols,
        chblk=int(r.integers(0, 3)),
        snr_db=float(r.uniform(0, 25)),
    )


def random_case(seed, small=False, size='full', short=False):
    r = np.random.default_rng(seed)
    name = 'random_%d' % seed
    c = ErrorCase(name, size, 'random traffic%s, seed %d' % (' at short memory latency' if short else '', seed),
                  timeout=100000 if small else 300000, generator='dv/model/mkrandom.py')
    params = c.params
    per_cell = 3 if small else 5
    armed = []
    cells_aborted = []
    late = {}
    kill_late = []
    for cell in range(8):
        cs = c.add_cell(cell, 0x20_0000_0000 + cell * 0x1000_0000, 8 * MIB, dring_size=8, cring_size=8)
        count = int(r.integers(1, per_cell + 1))

        # With short timing some cells get valid descriptors fetched after their deadline of one
        # cycle, which are killed at fetch where abort_on_deadline is set and run flagged otherwise.
        deadlines = short and r.random() < 0.4
        if deadlines and r.random() < 0.5:
            kill_late.append(cell)
        for i in range(count):
            shape = random_shape(r, params['n_streams'], params['n_layers'], small)
            jd = gen.make_job(seed * 1000 + cell * 10 + i, **shape)
            mode = int(r.integers(0, 2))
            cap = int(r.integers(1, 17))
            budget = int(r.choice([0, int(r.integers(1, 64)), 10 ** 6]))
            fields = dict(mode=mode, cap=cap, budget=budget, slot=int(r.integers(0, 1 << 16)),
                          tag=(seed << 16 | cell << 8 | i) & 0xFFFFFFFF,
                          prb_start=int(r.integers(0, 274 - shape['prb_count'])))
            kind = None
            if r.random() < 0.15:
                kind = str(r.choice(sorted(BREAKS)))
                window = (cs.win_base, cs.win_limit)
                d = c.add_job(cell, jd, images=False, mutate=lambda d, k=kind, w=window: BREAKS[k](d, w, r),
                              **fields)
            else:
                if deadlines and r.random() < 0.4:
                    fields['deadline'] = 1
                    late.setdefault(cell, []).append(i)
                d = c.add_job(cell, jd, **fields)
                fault = r.random()
                if fault < 0.08:
                    armed.append(('rderr', d.iq + BEAT * int(r.integers(0, d.prb_count * tlm.tile_bytes(
                        d.symbols, d.streams) // BEAT)), int(r.choice([tlm.SLVERR, tlm.DECERR]))))
                elif fault < 0.12:
                    armed.append(('rderr', d.h + BEAT * int(r.integers(0, tlm.block_bytes(d.layers, d.streams)
                                                                        // BEAT)), tlm.DECERR))
                elif fault < 0.17:
                    layer = int(r.integers(0, d.layers))
                    armed.append(('wrerr', d.llr + layer * d.llr_stride + BEAT * int(
                        r.integers(0, max(1, d.llr_size(layer) // BEAT))), int(r.choice([tlm.SLVERR, tlm.DECERR]))))

        # An abort right after the doorbell of a cell whose first job is valid lands before
        # any of its completions, so every posted descriptor completes as aborted.
        first_valid = tlm.validate(tlm.Descriptor.unpack(c.mem.read(cs.dring_base, BEAT)), cell, cs.win_base,
                                   cs.win_limit, params['n_streams'], params['n_layers'])[0] == tlm.ST_OK
        if first_valid and r.random() < 0.2 and cell not in late:
            cells_aborted.append(cell)

    c.start()
    if short:
        c.act('memlat', int(r.integers(0, 61)), int(r.integers(0, 41)), int(r.integers(15, 101)),
              int(r.integers(15, 101)))
    else:
        c.act('memlat', int(r.integers(0, 400)), int(r.integers(0, 200)), int(r.integers(20, 101)),
              int(r.integers(20, 101)))
    for cell in kill_late:
        c.write(cell_reg(cell, tlm.C_CTRL), 3)
    for kind, addr, resp in armed:
        if kind == 'rderr':
            c.rderr(addr, resp)
        else:
            c.wrerr(addr, resp)
    order = [int(x) for x in r.permutation(8)]
    for cell in order:
        c.doorbell(cell)
        if cell in cells_aborted:
            c.write(cell_reg(cell, tlm.C_CTRL), 4)
    for cell in order:
        c.service(cell, c.cells[cell].prod)

    for cell in cells_aborted:
        cs = c.cells[cell]
        for index in range(cs.prod):
            pos, (_, _, _, job, comp) = c.record_at(cell, index)
            c.replace(pos, aborted(comp, cs.dring_base + BEAT * index))
            c.either_read.add(pos)
        c.poll(cell_reg(cell, tlm.C_CTRL), 0, 4)
    # The model has no deadlines, so the records and counters of late descriptors are set here.
    for cell, indices in late.items():
        for index in indices:
            pos, (_, _, _, job, comp) = c.record_at(cell, index)
            if cell in kill_late:
                counters = c.block.cells[cell].counters
                counters['iters'] -= comp.iters
                counters['degraded'] -= comp.degraded
                killed_at_fetch(c, cell, index)
            else:
                comp.flags |= 1
    c.check_counters()
    c.read_dlmiss({cell: len(indices) for cell, indices in late.items()})
    return c


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--out', required=True, help='folder to write the cases into')
    parser.add_argument('--small', action='store_true', help='fewer and shorter jobs, for make test')
    parser.add_argument('--size', default='full', choices=('full', 'reduced'))
    parser.add_argument('--short', action='store_true', help='read latency below 61 cycles, write latency below '
                        '41 and ready and valid down to 15%%')
    parser.add_argument('seeds', nargs='+', type=int)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for seed in args.seeds:
        case = random_case(seed, args.small, args.size, args.short)
        print(case.write_folder(os.path.abspath(args.out)))


if __name__ == '__main__':
    main()
