#!/usr/bin/env python3
"""Write the capacity, sharing, isolation, latency and determinism cases into a build folder."""

import argparse
import hashlib
import os
import sys

sys.path.append(os.path.dirname(os.path.abspath(__file__)))

from dlmodel import case as case_module  # noqa: E402
from dlmodel import gen, tlm  # noqa: E402
from dlmodel.case import Case, CellSetup  # noqa: E402
from dlmodel.tlm import BEAT, Descriptor, ceil_to, cell_reg  # noqa: E402

GENERATOR = 'dv/model/mkperf.py'
MIB = 1 << 20

# The model's 64QAM BER at 32x16 is 1.3e-2 here, inside the accuracy range of 10^-2 to 10^-1.5.
ACCURACY_SNR_DB = 6.0

CAPACITY_QM = [2] * 4 + [1] * 4 + [0] * 4 + [3] * 4
CAPACITY_CYCLES = 150_000
CAPACITY_PRBS = 273
LATENCY_CYCLES = 2_500
SLOT_PAIR_CYCLES = 333_000
WEIGHTS = [4, 2, 1, 1, 1, 1, 1, 1]

# Odd weights, whose factors round(4096/w) are inexact
ODD_WEIGHTS = [3, 5, 7, 1]

# dl_mf sets the pace of a 32x16 tile of 12 symbols
TILE_PACE = 3 * 144

# Short runs keep at least four scheduler rounds in a window by using 4-symbol tiles
# in place of 12-symbol ones (and 2 in place of 6).
SCALES = {
    'short': dict(capacity_prbs=48, window=SLOT_PAIR_CYCLES // 5, windows=2, symbol_divider=3, isolation_prbs=12,
                  latency_samples=6, eight_rounds=1, determinism_prbs=4, busy_prbs=8),
    'full': dict(capacity_prbs=CAPACITY_PRBS, window=SLOT_PAIR_CYCLES, windows=3, symbol_divider=1,
                 isolation_prbs=CAPACITY_PRBS, latency_samples=24, eight_rounds=3, determinism_prbs=16, busy_prbs=32),
}
SAMPLES_PER_WINDOW = 18


# Jobs that read the same input bytes get the model's answer once
_detect = tlm.detect
_detected = {}


def cached_detect(d, mem, n_layers=16, numerics=None):
    nb = d.nblocks()
    inputs = (mem.read(d.iq, d.prb_count * tlm.tile_stride(d.symbols, d.streams)),
              mem.read(d.h, nb * tlm.block_stride(d.layers, d.streams)), mem.read(d.noise, 4 * nb))
    key = (hashlib.sha1(b''.join(inputs)).hexdigest(), d.streams, d.layers, tuple(d.qm[:d.layers]), d.tp,
           d.prb_count, d.symbols, d.chblk, d.mode, d.cap, d.budget, n_layers)
    if key not in _detected:
        _detected[key] = _detect(d, mem, n_layers) if numerics is None else _detect(d, mem, n_layers, numerics)
    result = dict(_detected[key])
    data = [out for _, out in result['outputs']]
    result['outputs'] = [(d.llr + l * d.llr_stride, data[l]) for l in range(d.layers)] + [(d.sinr, data[-1])]
    return result


tlm.detect = cached_detect

def format_action(action):
    return action[1] if action[0] == 'raw' else case_module.format_action(action)


class PerfCase(Case):
    generator = GENERATOR
    format_host_action = staticmethod(format_action)

    def __init__(self, name, description, timeout):
        super().__init__(name, 'full', description, timeout)
        self.perf = []
        self.plusargs = ''
        self.inputs = {}
        self.tiles = 0

    def add_cell(self, cell, win_base, win_size, dring_size=8, cring_size=8, rings_at_top=False):
        cs = CellSetup(cell, win_base, win_size, dring_size, cring_size)
        if rings_at_top:
            cs.top = cs.win_limit + 1 - ceil_to(64 * dring_size, 1024) - ceil_to(32 * cring_size, 1024)
            cs.dring_base = cs.top
            cs.cring_base = cs.dring_base + ceil_to(64 * dring_size, 1024)
            cs.next_free = win_base
        self.cells[cell] = cs
        self.regions.append((cs.cring_base, cs.cring_base + 32 * cring_size - 1))
        self.perf.append('cell %d %d %010X %010X' % (cell, dring_size, cs.cring_base, cs.cring_base + 32 * cring_size - 1))
        return cs

    def add_job(self, cell, jd, top=(), mutate=None, images=True, **fields):
        d = super().add_job(cell, jd, top, mutate, images, **fields)
        self.inputs[(id(jd), cell)] = d
        self.note_job(d)
        return d

    def repeat_job(self, cell, jd, **fields):
        """Another job on the cell's copy of the input image of jd, with its own LLR and SINR buffers."""
        if (id(jd), cell) not in self.inputs:
            return self.add_job(cell, jd, **fields)
        first = self.inputs[(id(jd), cell)]
        cs = self.cells[cell]
        d = Descriptor(cell=cell, streams=jd.streams, layers=jd.layers, qm=jd.qm, tp=jd.tp, prb_count=jd.prb_count,
                       symbols=jd.symbols, chblk=jd.chblk, iq=first.iq, h=first.h, noise=first.noise,
                       llr_stride=first.llr_stride)
        for name, value in fields.items():
            setattr(d, name, value)
        d.llr = cs.alloc(d.llr_stride * (d.layers - 1) + ceil_to(d.llr_size(d.layers - 1), BEAT))
        d.sinr = cs.alloc(ceil_to(32 * d.nblocks(), BEAT))
        self.write_descriptor(cell, d)
        self.note_job(d)
        return d

    def note_job(self, d):
        self.tiles += d.prb_count
        line = 'hbuf %d %010X %010X' % (d.cell, d.h, d.h + d.nblocks() * tlm.block_stride(d.layers, d.streams) - 1)
        if line not in self.perf:
            self.perf.append(line)

    def raw(self, text):
        self.act('raw', text)

    def write_folder(self, root):
        folder = super().write_folder(root)
        with open(os.path.join(folder, 'perf.txt'), 'w') as f:
            f.write('tiles %d\n' % self.tiles)
            f.write(''.join(line + '\n' for line in self.perf))
        if self.plusargs:
            with open(os.path.join(folder, 'plusargs.txt'), 'w') as f:
                f.write(self.plusargs + '\n')
        return folder


def ring_size(jobs):
    size = 2
    while size < jobs:
        size *= 2
    return size


def capacity_job(seed, prbs, kind='rayleigh'):
    return gen.make_job(seed, streams=32, layers=16, qm=CAPACITY_QM, prb_count=prbs, symbols=12, chblk=0,
                        snr_db=ACCURACY_SNR_DB, kind=kind)


def tile_cycles(jd):
    """Rough cycle charge of one tile: its dl_mf cycles or its share of a 32x16 block's dl_chan cycles."""
    mf = ((jd.streams + 15) // 16 + 1) * 12 * jd.symbols
    return max(mf, 391 // tlm.chblk_prbs(jd.chblk))


# Capacity

def capacity_case(name, scale, kind, description, write_latency=None):
    prbs = SCALES[scale]['capacity_prbs']
    target = CAPACITY_CYCLES if prbs == CAPACITY_PRBS else CAPACITY_CYCLES * prbs // CAPACITY_PRBS + LATENCY_CYCLES
    c = PerfCase(name, description % prbs, timeout=20 * target + 200_000)
    c.add_cell(2, 0x2_4000_0000, 128 * MIB, rings_at_top=True)
    jd = capacity_job(9001 if kind == 'rayleigh' else 9002, prbs, kind)
    llr_stride = 12 * CAPACITY_PRBS * 12 * 8
    # Short runs scale the budget and the deadline with the job, so the budget still runs out on noise
    budget = 400_000 * prbs // CAPACITY_PRBS
    d = c.add_job(2, jd, mode=1, slot=9, cap=16, budget=budget, deadline=target, prb_start=0, llr_stride=llr_stride,
                  iq=0x2_4000_0000, h=0x2_4080_0000, noise=0x2_4090_0000, llr=0x2_4100_0000, sinr=0x2_4091_0000,
                  tag=0xCA9A0000 + prbs)
    if prbs == CAPACITY_PRBS:
        # the example descriptor of the interface specification, word for word
        assert d.words()[:15] == [0x00090102, 0x01110000, 0x0010200C, 0xFF0055AA, 0x00100000, 0x00061A80,
                                  0x000249F0, 0x0004CC80, 0x40000000, 0x40800000, 0x40900000, 0x41000000,
                                  0x40910000, 0x02020202, 0x00000002], [hex(w) for w in d.words()]
    c.start()
    c.doorbell(2)
    c.service(2, 1)

    # The deadline is the capacity target, which the figure checks, so the flag is left to it.
    c.block.records[0][4].loose.add('flags')
    c.raw('counters')
    c.check_counters()
    # The requirements give no write latency, so that run's cycles and rates are reported only
    if write_latency:
        c.plusargs = '+MEM_WR_LAT=%d' % write_latency
        c.perf.append('capacity 2 0 0')
        c.perf.append('rates reported')
    else:
        c.perf.append('capacity 2 0 %d' % target)
        c.perf.append('rates')
    return c


# Sharing

def sharing_case(name, scale, variant, weights=WEIGHTS, windows=None, bound_only=False):
    p = SCALES[scale]
    window = p['window']
    period = window // SAMPLES_PER_WINDOW
    run = window * (windows or p['windows']) + 4 * period
    what = {'equal': 'equal job shapes and statistics',
            'mixed': 'short beside long jobs of different stream and layer counts',
            'noise': 'the weight-4 cell fed pure noise at cap 16'}[variant]
    count = {1: 'one', 2: 'two', 3: 'three', 4: 'four', 5: 'five', 6: 'six', 7: 'seven', 8: 'eight'}[len(weights)]
    c = PerfCase(name, '%s backlogged cells weighted %s, %s, %d-cycle windows'
                 % (count, ':'.join(map(str, weights)), what, window), 0)

    long_symbols = 12 // p['symbol_divider']
    short_symbols = 6 // p['symbol_divider']
    shapes = []
    for cell in range(len(weights)):
        streams, layers, symbols, chblk, kind = 32, 16, long_symbols, 0 if scale == 'full' else 2, 'rayleigh'
        if variant == 'mixed':
            streams, layers, long_job, chblk = [(32, 16, 0, 0), (24, 8, 1, 1), (32, 16, 1, 0), (16, 16, 0, 2),
                                                (32, 12, 1, 0), (20, 8, 0, 1), (32, 16, 0, 0), (28, 14, 1, 2)][cell]
            symbols = long_symbols if long_job else short_symbols
        if variant == 'noise' and cell == 0:
            kind = 'noise'
        shapes.append((streams, layers, symbols, chblk, kind))

    # Every cell holds the work the run takes from it at the dl_mf pace, at its weight or at
    # an equal share, whichever is larger, and two jobs more.
    prbs = 8
    jobs = []
    for cell, (streams, layers, symbols, chblk, kind) in enumerate(shapes):
        jd = gen.make_job(9100 + cell, streams=streams, layers=layers, qm=(CAPACITY_QM * 2)[:layers],
                          prb_count=prbs, symbols=symbols, chblk=chblk, snr_db=ACCURACY_SNR_DB, kind=kind)
        share = max(weights[cell] / sum(weights), 1 / len(weights))
        jobs.append((jd, int(share * run / (tile_cycles(jd) * prbs)) + 2))

    # The watchdog allows three times the posted work at the dl_mf pace
    c.timeout = 3 * sum(count * prbs * tile_cycles(jd) for jd, count in jobs) + 100_000
    for cell, (jd, count) in enumerate(jobs):
        size = ring_size(count)
        c.add_cell(cell, 0x1_0000_0000 + cell * 0x1000_0000, 256 * MIB, dring_size=size, cring_size=size)
    for cell, (jd, count) in enumerate(jobs):
        fields = dict(mode=1, cap=16, budget=10 ** 6, slot=100 + cell, prb_start=8 * cell)
        for k in range(count):
            c.repeat_job(cell, jd, tag=0x5A000000 + cell * 0x10000 + k, **fields)
    c.start()
    for cell in range(len(weights)):
        c.write(cell_reg(cell, tlm.C_WEIGHT), weights[cell])
    for cell in range(len(weights)):
        c.doorbell(cell)
    c.raw('sample %d %d' % (period, run // period + 1))
    for cell, (jd, count) in enumerate(jobs):
        c.service(cell, count)
    c.raw('counters')
    c.check_counters()
    kinds = 'cycles,iters,combined' if variant == 'equal' else 'combined'
    # Short windows check the scheduler's fairness bound, full windows the 2-point target, which
    # the requirements set for the weights 4:2:1:1:1:1:1:1 only
    check = ' bound' if scale == 'short' or bound_only else ''
    c.perf.append('share %d %d %s %s%s' % (period, SAMPLES_PER_WINDOW, ','.join(map(str, weights)), kinds, check))
    for cell, (jd, count) in enumerate(jobs):
        c.perf.append('backlog %d %d' % (cell, count))
    return c


# Isolation

def isolation_case(name, scale):
    prbs = SCALES[scale]['isolation_prbs']
    # At equal weights each of the eight cells is owed an eighth of the block, and the job
    # alone needs at most its share of 150,000 cycles.
    deadline = 8 * CAPACITY_CYCLES * prbs // CAPACITY_PRBS + 20_000
    c = PerfCase(name, 'cell 0 on pure noise at cap 16 beside seven cells with %d-PRB capacity-shaped jobs '
                 'and a deadline of %d cycles' % (prbs, deadline), timeout=4 * deadline + 400_000)
    noise_jobs = 4
    noise_prbs = max(8, prbs // 2)
    c.add_cell(0, 0x1_0000_0000, 256 * MIB, dring_size=ring_size(noise_jobs), cring_size=ring_size(noise_jobs))
    for cell in range(1, 8):
        c.add_cell(cell, 0x1_0000_0000 + cell * 0x1000_0000, 256 * MIB)
    noise = capacity_job(9200, noise_prbs, 'noise')
    for k in range(noise_jobs):
        c.repeat_job(0, noise, mode=1, cap=16, budget=10 ** 8, slot=200, tag=0x15F00000 + k)
    busy = capacity_job(9201, prbs)
    for cell in range(1, 8):
        c.repeat_job(cell, busy, mode=1, cap=16, budget=400_000, deadline=deadline, slot=200 + cell,
                     tag=0x15000000 + cell)
    c.start()
    c.doorbell(0)
    for cell in range(1, 8):
        c.doorbell(cell)
    for cell in range(1, 8):
        c.service(cell, 1)
    c.service(0, noise_jobs)
    c.raw('counters')
    for cell in range(1, 8):
        c.read(cell_reg(cell, tlm.C_CNT_DLMISS))
    c.check_counters()
    c.perf.append('isolate 0 %d' % deadline)
    return c


# Latency

def latency_backlog_case(name, scale):
    p = SCALES[scale]
    samples = p['latency_samples']
    turn = 8 * TILE_PACE
    offsets = [(k * 977) % (turn + 500) for k in range(samples)]
    run = sum(offsets) + samples * 12_000
    c = PerfCase(name, 'seven backlogged cells, idle cell 7 rings %d times at offsets across a turn' % samples,
                 timeout=4 * run + 400_000)
    busy_prbs = p['busy_prbs']
    busy_jobs = run // (7 * TILE_PACE * busy_prbs) + 2
    for cell in range(7):
        size = ring_size(busy_jobs)
        c.add_cell(cell, 0x1_0000_0000 + cell * 0x1000_0000, 256 * MIB, dring_size=size, cring_size=size)
    size = ring_size(samples)
    c.add_cell(7, 0x1_7000_0000, 256 * MIB, dring_size=size, cring_size=size)
    busy = capacity_job(9300, busy_prbs)
    for cell in range(7):
        for k in range(busy_jobs):
            c.repeat_job(cell, busy, mode=1, cap=16, budget=10 ** 6, slot=300 + cell, tag=0x1A000000 + cell * 0x100 + k)
    probe = capacity_job(9301, 1)
    for k in range(samples):
        c.repeat_job(7, probe, mode=1, cap=16, budget=10 ** 6, slot=307, prb_start=100 + k, tag=0x1A700000 + k)
    c.start()
    for cell in range(7):
        c.doorbell(cell)
    c.wait(3 * TILE_PACE)
    for k in range(samples):
        c.wait(offsets[k])
        c.doorbell(7, k + 1)
        c.service(7, 1)
    for cell in range(7):
        c.service(cell, busy_jobs)
    c.check_counters()
    c.perf.append('latency 7')
    c.perf.append('latency_target %d %d' % (LATENCY_CYCLES, samples))
    return c


def latency_eight_case(name, scale):
    rounds = SCALES[scale]['eight_rounds']
    prbs = SCALES[scale]['busy_prbs']
    c = PerfCase(name, 'eight idle cells ring back to back with %d-PRB capacity-shaped jobs, %d rounds'
                 % (prbs, rounds), timeout=rounds * 16 * prbs * TILE_PACE + 400_000)
    for cell in range(8):
        c.add_cell(cell, 0x1_0000_0000 + cell * 0x1000_0000, 256 * MIB, dring_size=ring_size(rounds),
                   cring_size=ring_size(rounds))
    jd = capacity_job(9400, prbs)
    for cell in range(8):
        for k in range(rounds):
            c.repeat_job(cell, jd, mode=1, cap=16, budget=10 ** 6, slot=400 + cell, tag=0x1B000000 + cell * 0x100 + k)
    c.start()
    for k in range(rounds):
        for cell in range(8):
            c.doorbell(cell, k + 1)
        for cell in range(8):
            c.service(cell, 1)
    c.check_counters()
    for cell in range(8):
        c.perf.append('latency %d' % cell)
    c.perf.append('latency_target %d %d' % (LATENCY_CYCLES, 8 * rounds))
    return c


# Determinism

def determinism_case(name, scale):
    p = SCALES[scale]
    prbs = p['determinism_prbs']
    jd = capacity_job(9500, prbs)

    # a budget that runs out in the middle of the job
    probe = PerfCase('probe', '', 0)
    probe.add_cell(0, 0x1_0000_0000, 256 * MIB)
    probe.add_job(0, jd, mode=1, cap=16, budget=10 ** 6)
    probe.start()
    probe.doorbell(0)
    probe.service(0, 1)
    needed = probe.block.records[0][4].iters
    budget = needed * 3 // 5

    c = PerfCase(name, 'a %d-PRB job whose budget of %d runs out mid-job, alone and then beside seven busy cells'
                 % (prbs, budget), timeout=40 * prbs * TILE_PACE + 400_000)
    c.add_cell(0, 0x1_0000_0000, 256 * MIB)
    for cell in range(1, 8):
        c.add_cell(cell, 0x1_0000_0000 + cell * 0x1000_0000, 256 * MIB)
    fields = dict(mode=1, cap=16, budget=budget, slot=500)
    alone = c.repeat_job(0, jd, tag=0xDE000000, **fields)
    shared = c.repeat_job(0, jd, tag=0xDE000001, **fields)
    busy = capacity_job(9501, p['busy_prbs'])
    for cell in range(1, 8):
        for k in range(2):
            c.repeat_job(cell, busy, mode=1, cap=16, budget=10 ** 6, slot=500 + cell, tag=0x1D000000 + cell * 0x100 + k)
    c.start()
    c.doorbell(0, 1)
    c.service(0, 1)
    for cell in range(1, 8):
        c.doorbell(cell)
    c.wait(4 * TILE_PACE)
    c.doorbell(0, 2)
    c.service(0, 1)
    for cell in range(1, 8):
        c.service(cell, 2)
    c.check_counters()

    spans = list(zip(tlm.output_spans(alone), tlm.output_spans(shared)))
    for (a, length), (b, _) in spans:
        c.raw('same %010X %010X %d' % (a, b, length))
    cring = c.cells[0].cring_base
    c.raw('same %010X %010X 4' % (cring + 8, cring + 32 + 8))
    c.raw('same %010X %010X 8' % (cring + 16, cring + 32 + 16))
    c.perf.append('same %d' % (len(spans) + 2))
    return c


# Backlog of one cell

def two_jobs_case(name):
    c = PerfCase(name, 'one cell rings two 8-PRB 32x16 jobs of 4 symbols in 4-PRB blocks at once', timeout=100_000)
    c.add_cell(0, 0x1_0000_0000, 256 * MIB)
    jd = gen.make_job(9600, streams=32, layers=16, qm=CAPACITY_QM, prb_count=8, symbols=4, chblk=2,
                      snr_db=ACCURACY_SNR_DB)
    for k in range(2):
        c.repeat_job(0, jd, mode=1, cap=16, budget=10 ** 6, slot=600, tag=0x2B000000 + k)
    c.start()
    c.doorbell(0)
    c.service(0, 2)
    c.check_counters()
    return c


def tp_rate_case(name):
    c = PerfCase(name, 'a 20x8 las job with layers 0, 2 and 7 transform-precoded, 8 PRBs of 12 symbols in 4-PRB '
                 'blocks at 25 dB, so that dl_mf sets the pace', timeout=200_000)
    c.add_cell(0, 0x1_1000_0000, 64 * MIB)
    jd = gen.make_job(9700, streams=20, layers=8, qm=[1, 1, 2, 0, 3, 1, 2, 1], tp=0b10000101, prb_count=8,
                      symbols=12, chblk=2, snr_db=25)
    c.add_job(0, jd, mode=1, cap=12, budget=10 ** 6, slot=4, tag=0x7E000000)
    c.start()
    c.doorbell(0)
    c.service(0, 1)
    c.check_counters()
    c.perf.append('mf_rate %d 4' % (12 * 12))
    return c


BUILDERS = {
    'capacity': lambda s: capacity_case('capacity', s, 'rayleigh', 'the 32x16 capacity job over %d PRBs at the '
                                        'accuracy SNR'),
    'capacity_noise': lambda s: capacity_case('capacity_noise', s, 'noise', 'the 32x16 capacity job over %d PRBs '
                                              'on pure noise, every search to the cap'),
    'capacity_wlat300': lambda s: capacity_case('capacity_wlat300', s, 'rayleigh', 'the 32x16 capacity job over %d '
                                                'PRBs with a mean write latency of 300 cycles', write_latency=300),
    'sharing_equal': lambda s: sharing_case('sharing_equal', s, 'equal'),
    'sharing_mixed': lambda s: sharing_case('sharing_mixed', s, 'mixed'),
    'sharing_noise': lambda s: sharing_case('sharing_noise', s, 'noise'),
    'sharing_odd': lambda s: sharing_case('sharing_odd', s, 'equal', ODD_WEIGHTS, windows=1, bound_only=True),
    'isolation': lambda s: isolation_case('isolation', s),
    'latency_backlog': lambda s: latency_backlog_case('latency_backlog', s),
    'latency_eight': lambda s: latency_eight_case('latency_eight', s),
    'determinism': lambda s: determinism_case('determinism', s),
    'two_jobs_chblk4': lambda s: two_jobs_case('two_jobs_chblk4'),
    'tp_rate': lambda s: tp_rate_case('tp_rate'),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--scale', choices=sorted(SCALES), default='short')
    parser.add_argument('--out', required=True, help='folder to write the cases into')
    parser.add_argument('names', nargs='*', help='cases to write (default: all)')
    args = parser.parse_args()
    for name in args.names:
        if name not in BUILDERS:
            parser.error('unknown case %s' % name)
    os.makedirs(args.out, exist_ok=True)
    for name in args.names or list(BUILDERS):
        case = BUILDERS[name](args.scale)
        case.write_folder(args.out)
        print('%-18s %s' % (name, case.description), flush=True)


if __name__ == '__main__':
    main()
