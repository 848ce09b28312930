#!/usr/bin/env python3
"""Write the test case folders of dv/tests/cases from the model."""

import argparse
import os
import shutil
import sys

sys.path.append(os.path.dirname(os.path.abspath(__file__)))

import numpy as np  # noqa: E402

from dlmodel import constants as K  # noqa: E402
from dlmodel import fixed, gen, tlm  # noqa: E402
from dlmodel.case import GENERATOR, HEADER, Case, assert_apart  # noqa: E402
from dlmodel.tlm import BEAT  # noqa: E402

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'tests', 'cases')
MIB = 1 << 20

BUILDERS = {}


def builder(fn):
    BUILDERS[fn.__name__] = fn
    return fn


def one_job_case(name, size, description, jd, cell=0, win_base=0x12_3400_0000, top=(), **fields):
    c = Case(name, size, description)
    c.add_cell(cell, win_base, MIB)
    c.add_job(cell, jd, top=top, **fields)
    c.start()
    c.doorbell(cell)
    c.service(cell, 1)
    c.check_counters()
    return c


def tiny_job(seed):
    """2 streams, 1 QPSK layer, 1 PRB, 1 symbol."""
    return gen.make_job(seed, streams=2, layers=1, qm=[0], prb_count=1, symbols=1, snr_db=15)


# Main datapath cases

@builder
def las_mixed_qm():
    jd = gen.make_job(101, streams=32, layers=16, qm=[0, 3, 1, 2] * 4, prb_count=2, symbols=2, snr_db=10)
    return one_job_case('las_mixed_qm', 'full', 'las, 32x16, QPSK to 256QAM per layer, 2 PRB, 2 symbols',
                        jd, mode=1, cap=16, budget=100000, prb_start=17, slot=9, tag=0xCAFE0001)


@builder
def las_mixed_qm_reduced():
    jd = gen.make_job(102, streams=16, layers=4, qm=[0, 3, 1, 2], prb_count=2, symbols=2, snr_db=10)
    return one_job_case('las_mixed_qm_reduced', 'reduced', 'las, 16x4, QPSK to 256QAM per layer, 2 PRB, 2 symbols',
                        jd, win_base=0x00_8000_0000, mode=1, cap=16, budget=100000, prb_start=40, slot=3,
                        tag=0xCAFE0002)


@builder
def edge_clamp():
    jd = gen.make_job(117, streams=32, layers=16, qm=[0, 3] * 8, prb_count=2, symbols=2, snr_db=-6)
    return one_job_case('edge_clamp', 'full', 'las, 32x16, QPSK and 256QAM layers at -6 dB, steps clamped '
                        'at both grid edges', jd, mode=1, cap=16, budget=100000, slot=15, tag=0xCAFE0040)


@builder
def mmse():
    jd = gen.make_job(103, streams=24, layers=12, qm=[1, 2, 0, 3] * 3, prb_count=2, symbols=2, chblk=1,
                      snr_db=20)
    return one_job_case('mmse', 'full', 'mmse, 24x12, one 2-PRB block, 2 symbols', jd,
                        mode=0, cap=1, budget=0, prb_start=100, slot=1, tag=0xCAFE0003)


@builder
def mmse_reduced():
    jd = gen.make_job(104, streams=12, layers=4, qm=[2, 1, 3, 0], prb_count=2, symbols=2, snr_db=20)
    return one_job_case('mmse_reduced', 'reduced', 'mmse, 12x4, 2 PRB, 2 symbols', jd,
                        win_base=0x00_8000_0000, mode=0, cap=16, budget=5000, slot=2, tag=0xCAFE0004)


@builder
def tp_layers():
    jd = gen.make_job(105, streams=20, layers=8, qm=[1, 1, 2, 0, 3, 1, 2, 1], tp=0b10000101,
                      prb_count=2, symbols=2, snr_db=10)
    return one_job_case('tp_layers', 'full', 'las, 20x8, layers 0, 2 and 7 transform-precoded', jd,
                        mode=1, cap=12, budget=100000, slot=4, tag=0xCAFE0005)


def chblk_case(name, chblk, prb_start, seed, cap=16):
    jd = gen.make_job(seed, streams=16, layers=8, qm=[1, 2, 1, 2, 0, 3, 1, 2], prb_count=4, symbols=2,
                      chblk=chblk, snr_db=11)
    return one_job_case(name, 'full', 'las, 16x8, 4 PRB from PRB %d in %d-PRB blocks' % (prb_start, 1 << chblk),
                        jd, mode=1, cap=cap, budget=100000, prb_start=prb_start, slot=5, tag=0xCAFE0010 + chblk)


@builder
def chblk1():
    return chblk_case('chblk1', 0, 0, 110)


@builder
def chblk2():
    return chblk_case('chblk2', 1, 101, 111, cap=3)


@builder
def chblk4():
    return chblk_case('chblk4', 2, 269, 112)


@builder
def prb272_short_block():
    jd = gen.make_job(113, streams=8, layers=4, qm=[3, 2, 1, 0], prb_count=1, symbols=3, chblk=1, snr_db=12)
    return one_job_case('prb272_short_block', 'full', 'las, 8x4, PRB 272 alone in a short 2-PRB block', jd,
                        mode=1, cap=16, budget=100000, prb_start=272, slot=6, tag=0xCAFE0020)


@builder
def small_1prb_1sym():
    jd = gen.make_job(114, streams=4, layers=3, qm=[2, 0, 3], prb_count=1, symbols=1, snr_db=12)
    return one_job_case('small_1prb_1sym', 'full', 'las, 4x3, 1 PRB, 1 symbol, LLR and SINR at the window top',
                        jd, win_base=0xFF_FFF0_0000, top=('llr', 'sinr', 'iq', 'h', 'noise'),
                        mode=1, cap=16, budget=100000, slot=7, tag=0xCAFE0021)


@builder
def sym13_top():
    jd = gen.make_job(115, streams=32, layers=8, qm=[1, 2, 0, 3, 1, 2, 0, 3], prb_count=1, symbols=13,
                      snr_db=12)
    return one_job_case('sym13_top', 'full', 'las, 32x8, 13 symbols, IQ and H at the window top', jd,
                        win_base=0x07_FFF0_0000, top=('iq', 'h', 'noise', 'sinr', 'llr'),
                        mode=1, cap=16, budget=100000, slot=8, tag=0xCAFE0022)


@builder
def singular_zero_noise():
    jd = gen.make_job(116, streams=8, layers=4, qm=[1, 1, 2, 0], prb_count=2, symbols=1, snr_db=12,
                      singular_blocks=(1,))
    return one_job_case('singular_zero_noise', 'full', 'las, 8x4, block 1 has two equal columns and zero noise',
                        jd, mode=1, cap=16, budget=100000, slot=10, tag=0xCAFE0023)


# Budget

def iterations_per_re(jd, **fields):
    c = one_job_case('probe', 'full', '', jd, **fields)
    job = c.block.records[0][3]
    return [r[4] for r in job.re_results]


@builder
def small_budget():
    jd = gen.make_job(120, streams=16, layers=8, qm=[2] * 8, prb_count=1, symbols=12, snr_db=2)
    return one_job_case('small_budget', 'full', 'las, 16x8, 1 PRB of 144 REs, cap 16, iter_budget 1465, '
                        'searches converge early', jd,
                        mode=1, cap=16, budget=1465, slot=11, tag=0xCAFE0030)


@builder
def budget_midtile():
    jd = gen.make_job(121, streams=16, layers=8, qm=[2, 3, 2, 3, 2, 3, 2, 3], prb_count=2, symbols=2,
                      snr_db=8)
    cap = 8
    iters = iterations_per_re(jd, mode=1, cap=cap, budget=10 ** 6)

    # first RE in the middle of tile 1 that needs at least two passes
    per_tile = 24
    r = next(i for i in range(per_tile + 6, 2 * per_tile - 4) if iters[i] >= 2)
    budget = sum(iters[:r]) + iters[r] - 1
    return one_job_case('budget_midtile', 'full', 'las, 16x8, iter_budget %d runs out at RE %d, in tile 1'
                        % (budget, r), jd, mode=1, cap=cap, budget=budget, slot=12, tag=0xCAFE0031)


# Descriptor checks

BAD_KINDS = {
    'cell': lambda d, w: setattr(d, 'cell', 5),
    'reserved': lambda d, w: d.extra.__setitem__(0, 1 << 12),
    'prb_start': lambda d, w: setattr(d, 'prb_start', 300),
    'prb_count': lambda d, w: setattr(d, 'prb_count', 0),
    'prb_end': lambda d, w: (setattr(d, 'prb_start', 272), setattr(d, 'prb_count', 2)),
    'symbols': lambda d, w: setattr(d, 'symbols', 15),
    'streams': lambda d, w: setattr(d, 'streams', 33),
    'layers': lambda d, w: setattr(d, 'layers', 17),
    'layers_streams': lambda d, w: (setattr(d, 'streams', 2), setattr(d, 'layers', 3)),
    'chblk': lambda d, w: setattr(d, 'chblk', 3),
    'cap': lambda d, w: setattr(d, 'cap', 17),
    'unused_layer': lambda d, w: d.qm.__setitem__(4, 2),
    'align': lambda d, w: setattr(d, 'h', d.h + 32),
    'stride_align': lambda d, w: setattr(d, 'llr_stride', d.llr_stride + 32),
    'stride_size': lambda d, w: setattr(d, 'llr_stride', d.max_llr_size() - 64),
    'window_iq': lambda d, w: setattr(d, 'iq', w[1] + 1 - d.extents()[0][2] + 64),
    'window_h': lambda d, w: setattr(d, 'h', w[0] - 1024),
    'window_noise': lambda d, w: setattr(d, 'noise', w[1] + 1),
    'window_llr': lambda d, w: setattr(d, 'llr', w[1] + 1 - d.llr_stride * d.layers + 64),
    'window_sinr': lambda d, w: setattr(d, 'sinr', 0),
}


def bad_desc(kind, seed):
    name = 'bad_desc_' + kind
    c = Case(name, 'full', '')
    cs = c.add_cell(0, 0x03_0000_0000, MIB)
    jd = gen.make_job(seed, streams=4, layers=4, qm=[1, 0, 2, 3], prb_count=2, symbols=1, snr_db=20)
    window = (cs.win_base, cs.win_limit)
    bad = c.add_job(0, jd, mutate=lambda d: BAD_KINDS[kind](d, window), images=False, mode=1, cap=16,
                    budget=1000, slot=13,
                    tag=0xBAD00000 + seed)
    c.add_job(0, tiny_job(seed + 1000), mode=1, cap=16, budget=1000, slot=14, tag=0x600D0000 + seed)
    status, code, _ = tlm.validate(bad, 0, cs.win_base, cs.win_limit, 32, 16)
    c.description = 'descriptor check %s (status %d, code 0x%02X), then a valid job' % (kind, status, code)
    c.start()
    c.doorbell(0)
    c.service(0, 2)
    c.check_counters()
    return c


for _index, _kind in enumerate(BAD_KINDS):
    BUILDERS['bad_desc_' + _kind] = (lambda k, s: lambda: bad_desc(k, s))(_kind, 200 + _index)


# Descriptor checks at the reduced-size limits, and descriptors that fail several checks

REDUCED_BREAKS = [
    (tlm.E_STREAMS, lambda d, w: setattr(d, 'streams', 17)),
    (tlm.E_LAYERS, lambda d, w: setattr(d, 'layers', 5)),
    (tlm.E_SYMBOLS, lambda d, w: setattr(d, 'symbols', 15)),
    (tlm.E_CAP, lambda d, w: setattr(d, 'cap', 17)),
    (tlm.E_PRB_COUNT, lambda d, w: setattr(d, 'prb_count', 274)),
    (tlm.E_PRB_START, lambda d, w: setattr(d, 'prb_start', 273)),
    (tlm.E_SYMBOLS, lambda d, w: (setattr(d, 'symbols', 0), setattr(d, 'llr', w[1] + 1))),
    (tlm.E_ALIGN, lambda d, w: (setattr(d, 'h', d.h + 32), setattr(d, 'iq', w[1] + 1))),
    (tlm.E_RESERVED, lambda d, w: (d.extra.__setitem__(4, 1 << 24), setattr(d, 'cap', 0))),
    (tlm.E_STRIDE_SIZE, lambda d, w: (setattr(d, 'llr_stride', d.max_llr_size() - 64), setattr(d, 'h', w[0] - 1024))),
    (tlm.E_WIN_H, lambda d, w: (setattr(d, 'h', w[1] + 1), setattr(d, 'sinr', w[1] + 1))),
    (tlm.E_UNUSED_LAYER, lambda d, w: (d.qm.__setitem__(3, 1), setattr(d, 'layers', 3),
                                       setattr(d, 'llr_stride', d.llr_stride + 32))),
    (tlm.E_LAYERS_STREAMS, lambda d, w: (setattr(d, 'streams', 2), setattr(d, 'chblk', 3))),
    (tlm.E_RESERVED, lambda d, w: d.extra.__setitem__(14, 1 << 8)),
]


@builder
def bad_desc_reduced_limits():
    c = Case('bad_desc_reduced_limits', 'reduced', 'descriptors one past the reduced-size limits of streams, layers, '
             'symbols, cap, prb_count and prb_start, and descriptors that fail two checks at once, which must report '
             'the lower code, then a valid job at the limits')
    cs = c.add_cell(2, 0x00_D000_0000, MIB, dring_size=16, cring_size=16)
    window = (cs.win_base, cs.win_limit)
    for i, (code, brk) in enumerate(REDUCED_BREAKS):
        jd = gen.make_job(210 + i, streams=16, layers=4, qm=[1, 0, 2, 3], prb_count=2, symbols=2, snr_db=20)
        d = c.add_job(2, jd, mutate=lambda d, brk=brk: brk(d, window), images=False, mode=1, cap=16, budget=1000,
                      slot=60 + i, tag=0xBAD10000 + i)
        status, got, _ = tlm.validate(d, 2, cs.win_base, cs.win_limit, 16, 4)
        assert got == code, (i, hex(got), hex(code))
    c.add_job(2, gen.make_job(230, streams=16, layers=4, qm=[3, 3, 3, 3], prb_count=1, symbols=14, chblk=2,
                              snr_db=15), mode=1, cap=16, budget=1000, prb_start=272, slot=75, tag=0x600D1000)
    c.start()
    c.doorbell(2)
    c.service(2, len(REDUCED_BREAKS) + 1)
    c.check_counters()
    return c


# Errors, rings and aborts

@builder
def rderr_decerr():
    c = Case('rderr_decerr', 'full', 'DECERR on beat 5 of the second IQ burst of tile 1 in cell 0; '
             'cell 0 then runs a valid job and cell 1 runs beside it')
    c.add_cell(0, 0x04_0000_0000, MIB)
    c.add_cell(1, 0x04_1000_0000, MIB)
    jd = gen.make_job(130, streams=32, layers=8, qm=[0, 1, 2, 3] * 2, prb_count=2, symbols=2, snr_db=20)
    bad = c.add_job(0, jd, mode=1, cap=16, budget=100000, slot=20, tag=0xDEC00001)
    c.add_job(0, tiny_job(131), mode=1, cap=16, budget=100, slot=21, tag=0xDEC00002)
    c.add_job(1, gen.make_job(132, streams=16, layers=4, qm=[1, 1, 2, 2], prb_count=2, symbols=2, snr_db=20),
              mode=1, cap=16, budget=100000, slot=22, tag=0xDEC00003)
    c.start()
    c.rderr(bad.iq + tlm.tile_stride(2, 32) + 1024 + 5 * 64, tlm.DECERR)
    c.doorbell(0)
    c.doorbell(1)
    c.service(0, 2)
    c.service(1, 1)
    c.check_counters()
    return c


@builder
def cring_full():
    c = Case('cring_full', 'full', 'five jobs into a 2-entry completion ring, then cell 1 beside it')
    c.add_cell(0, 0x05_0000_0000, MIB, dring_size=8, cring_size=2)
    c.add_cell(1, 0x05_1000_0000, MIB)
    for i in range(5):
        c.add_job(0, tiny_job(140 + i), mode=i & 1, cap=4, budget=40, slot=30 + i, tag=0xF0000000 + i)
    c.add_job(1, tiny_job(150), mode=1, cap=4, budget=40, slot=40, tag=0xF1000000)
    c.start()
    c.doorbell(0)
    c.doorbell(1)
    c.service(0, 5)
    c.service(1, 1)
    c.check_counters()
    return c


@builder
def abort_idle():
    c = Case('abort_idle', 'full', 'abort of a disabled cell with three posted descriptors, '
             'a doorbell during the abort, then re-enable')
    cs = c.add_cell(0, 0x06_0000_0000, MIB)
    for i in range(4):
        c.add_job(0, tiny_job(160 + i), mode=1, cap=4, budget=40, slot=50 + i, tag=0xAB000000 + i)
    c.start()
    c.write(tlm.cell_reg(0, tlm.C_CTRL), 0)
    c.doorbell(0, 3)
    c.write(tlm.cell_reg(0, tlm.C_CTRL), 4)
    c.doorbell(0, 4)
    c.service(0, 3)
    c.wait(100)
    c.read(tlm.cell_reg(0, tlm.C_CTRL))
    c.write(tlm.cell_reg(0, tlm.C_CTRL), 1)
    c.service(0, 1)
    c.check_counters()
    assert cs.prod == 4
    return c


# Staging pressure

def full_staging_job(seed, prb_count, chblk):
    """16x16, every layer 256QAM, 12 symbols, so each tile stages 18 KiB of LLRs."""
    return gen.make_job(seed, streams=16, layers=16, qm=[3] * 16, prb_count=prb_count, symbols=12,
                        chblk=chblk, snr_db=24)


def killed_in_flight(c, cell):
    """Rewrite the record of the cell's only job as aborted in flight (status 5, code 0x50).

    The model finishes every job inside its doorbell, so it never sees an abort meet a
    running job. The REs done, the counts and the flags then depend on timing.
    """
    (position, record), = [(i, r) for i, r in enumerate(c.block.records) if r[0] == cell]
    _, index, addr, job, comp = record
    killed = tlm.Completion(tlm.ST_ABORTED, cell, comp.tag, comp.slot, tlm.E_ABORT_READ,
                            c.cells[cell].dring_base)
    killed.loose |= {'res_done', 'iters', 'degraded', 'flags'}
    job.completion = killed
    job.partial = True
    c.block.records[position] = (cell, index, addr, job, killed)


def stage_pressure_case(name, abort):
    what = ', cell 1 aborted after its first turn started' if abort else ''
    c = Case(name, 'full', 'cells 0 and 1 hold nearly all LLR staging with 16x16 256QAM turns while idle '
             'cells 2 and 3 ring 2-PRB and 1-PRB jobs' + what)
    for cell in range(4):
        c.add_cell(cell, 0x08_0000_0000 + cell * 0x1000_0000, MIB)
    c.add_job(0, full_staging_job(170, 14, 1), mode=1, cap=16, budget=100000, prb_start=0, slot=60,
              tag=0x57A60000)
    c.add_job(1, full_staging_job(171, 14, 1), mode=1, cap=16, budget=100000, prb_start=120, slot=61,
              tag=0x57A60001)
    c.add_job(2, full_staging_job(172, 2, 2), mode=1, cap=16, budget=100000, prb_start=40, slot=62,
              tag=0x57A60002)
    c.add_job(3, full_staging_job(173, 1, 0), mode=1, cap=16, budget=100000, prb_start=200, slot=63,
              tag=0x57A60003)
    c.start()

    # Cells 2 and 3 ring once the turns of cells 0 and 1 hold their staging. Each big job
    # writes 258 KiB of LLRs, at least 4,032 W beats, so both are still running at the
    # abort and at either doorbell.
    busy = ('0:0:open',) if abort else ('0:0:open', '1:0:open')
    c.act('reach', 'big_jobs_open_at_cell2', 'fetched:2:0', *busy)
    c.act('reach', 'big_jobs_open_at_cell3', 'fetched:3:0', *busy)
    c.doorbell(0)
    c.doorbell(1)
    c.wait(1500)
    c.doorbell(2)
    if abort:
        # the abort waits until cell 1 has requested IQ of its job
        c.act('abort_at', 1, '-', 3, 200000, '0:started')
        c.block.write(tlm.cell_reg(1, tlm.C_CTRL), 4)
    c.wait(2500)
    c.doorbell(3)
    for cell in range(4):
        c.service(cell, 1)
    if abort:
        killed_in_flight(c, 1)
        c.wait(100)
        c.read(tlm.cell_reg(1, tlm.C_CTRL))
        c.read(tlm.cell_reg(1, tlm.C_STATUS))
    c.check_counters()
    return c


@builder
def stage_pressure():
    return stage_pressure_case('stage_pressure', False)


@builder
def stage_pressure_abort():
    return stage_pressure_case('stage_pressure_abort', True)


# Killed jobs followed by valid jobs

def kill_case(name, description, seed, bad_jobs, arm):
    c = Case(name, 'full', description)
    c.add_cell(0, 0x04_0000_0000, 4 * MIB, dring_size=16, cring_size=16)
    c.add_cell(1, 0x04_1000_0000, 4 * MIB)
    bads = []
    for i, (prb, symbols) in enumerate(bad_jobs):
        jd = gen.make_job(seed + i, streams=16, layers=4, qm=[1, 2, 3, 0], prb_count=prb, symbols=symbols,
                          snr_db=15)
        bads.append(c.add_job(0, jd, mode=1, cap=16, budget=100000, slot=60 + i, tag=0xBAD00000 + i))
    c.add_job(0, gen.make_job(seed + 50, streams=16, layers=4, qm=[1, 1, 2, 2], prb_count=3, symbols=2,
                              snr_db=15), mode=1, cap=16, budget=100000, slot=70, tag=0x600D0000)
    c.add_job(1, gen.make_job(seed + 60, streams=16, layers=4, qm=[1, 1, 2, 2], prb_count=4, symbols=2,
                              snr_db=20), mode=1, cap=16, budget=100000, slot=72, tag=0x600D0002)
    c.start()
    for bad, (prb, symbols) in zip(bads, bad_jobs):
        arm(c, bad, symbols)
    c.doorbell(0)
    c.doorbell(1)
    c.service(0, len(bad_jobs) + 1)
    c.service(1, 1)
    c.check_counters()
    return c


def read_error_case(name, njobs, prb, symbols, tile, kind, seed):
    def arm(c, bad, symbols):
        c.rderr(bad.iq + tlm.tile_stride(symbols, 16) * tile + 5 * 64, kind)
    return kill_case(name, '%d jobs of %d one-PRB blocks killed by a read error in tile %d, then valid jobs on '
                     'cells 0 and 1' % (njobs, prb, tile), seed, [(prb, symbols)] * njobs, arm)


def write_error_case(name, njobs, offset, kind, seed):
    def arm(c, bad, symbols):
        c.wrerr(bad.llr + offset, kind)
    return kill_case(name, '%d jobs killed by an LLR write error, then valid jobs on cells 0 and 1' % njobs,
                     seed, [(8, 2)] * njobs, arm)


@builder
def kill_rderr_tile0():
    return read_error_case('kill_rderr_tile0', 2, 6, 2, 0, tlm.DECERR, 430)


@builder
def kill_rderr_tile1():
    return read_error_case('kill_rderr_tile1', 3, 8, 2, 1, tlm.DECERR, 400)


@builder
def kill_rderr_tile3():
    return read_error_case('kill_rderr_tile3', 3, 8, 2, 3, tlm.SLVERR, 410)


@builder
def kill_rderr_tile5():
    return read_error_case('kill_rderr_tile5', 4, 8, 3, 5, tlm.DECERR, 420)


@builder
def kill_wrerr_first():
    return write_error_case('kill_wrerr_first', 3, 0, tlm.SLVERR, 500)


@builder
def kill_wrerr_row():
    return write_error_case('kill_wrerr_row', 3, 192, tlm.DECERR, 510)


# Several turns at reduced size

@builder
def turns_reduced():
    jd = gen.make_job(180, streams=16, layers=4, qm=[1, 2, 3, 0], prb_count=20, symbols=4, chblk=1, snr_db=18)
    return one_job_case('turns_reduced', 'reduced', 'mmse, 16x4, 20 PRB in 2-PRB blocks, 4 symbols, so the job '
                        'takes three turns and each turn drains more rows than there are write slots', jd,
                        win_base=0x00_9000_0000, mode=0, cap=16, budget=5000, prb_start=60, slot=6,
                        tag=0xCAFE0020)


@builder
def limits_reduced():
    c = Case('limits_reduced', 'reduced', 'descriptor fields at their limits: a 1x1 256QAM job of 14 symbols at PRB '
             '272 in a short 4-PRB block with cap 1 and the largest iter_budget, a 16x4 las job of 13 symbols with '
             'iter_budget 0, a 4x4 las job with every layer transform-precoded against the window top, and an mmse '
             'job whose llr_stride equals its largest layer buffer')
    c.add_cell(6, 0x00_A000_0000, MIB, dring_size=4, cring_size=4)
    c.add_job(6, gen.make_job(190, streams=1, layers=1, qm=[3], prb_count=1, symbols=14, chblk=2, snr_db=20),
              mode=1, cap=1, budget=0xFFFFFFFF, prb_start=272, slot=0xFFFF, tag=0xFFFFFFFF)
    c.add_job(6, gen.make_job(191, streams=16, layers=4, qm=[3, 2, 1, 0], prb_count=3, symbols=13, chblk=1,
                              snr_db=6), mode=1, cap=16, budget=0, prb_start=0, slot=0, tag=0)
    c.add_job(6, gen.make_job(192, streams=4, layers=4, qm=[0, 1, 2, 3], tp=0xF, prb_count=1, symbols=1,
                              snr_db=15), top=('llr', 'sinr', 'noise', 'h', 'iq'), mode=1, cap=16,
              budget=100000, prb_start=100, slot=0x8001, tag=0x80000001)
    d = c.add_job(6, gen.make_job(193, streams=16, layers=4, qm=[3, 0, 1, 2], prb_count=2, symbols=1,
                                  snr_db=15), mode=0, cap=16, budget=0, prb_start=271, slot=0x7FFE,
                  tag=0x7FFFFFFE)
    assert d.llr_stride == d.max_llr_size() == 192
    c.start()
    c.doorbell(6)
    c.service(6, 4)
    c.check_counters()
    records = [r[4] for r in c.block.records]
    assert records[1].degraded == 3 * 13 * 12 and records[1].iters == 0
    assert records[2].iters == 0 and records[3].iters == 0
    return c


@builder
def limits_full():
    c = Case('limits_full', 'full', 'shapes at the full-size limits: 17x16 las, so an RE takes two 64-byte halves '
             'and two dl_mf column passes, 16x16 mmse with as many layers as streams, a 32x1 256QAM las job of 14 '
             'symbols at cap 1, and a 31x13 las job with iter_budget 0')
    c.add_cell(7, 0x00_C000_0000, 4 * MIB, dring_size=4, cring_size=4)
    c.add_job(7, gen.make_job(195, streams=17, layers=16, qm=[0, 1, 2, 3] * 4, tp=0x8001, prb_count=2, symbols=2,
                              chblk=1, snr_db=14), mode=1, cap=16, budget=10 ** 6, prb_start=271, slot=1,
              tag=0xF0110001)
    c.add_job(7, gen.make_job(196, streams=16, layers=16, qm=[1] * 16, prb_count=1, symbols=3, snr_db=20),
              mode=0, cap=1, budget=0, slot=2, tag=0xF0110002)
    c.add_job(7, gen.make_job(197, streams=32, layers=1, qm=[3], prb_count=1, symbols=14, chblk=2, snr_db=18),
              top=('iq', 'llr'), mode=1, cap=1, budget=10 ** 6, prb_start=3, slot=3, tag=0xF0110003)
    c.add_job(7, gen.make_job(198, streams=31, layers=13, qm=[2, 0, 3, 1, 2, 0, 3, 1, 2, 0, 3, 1, 2], prb_count=1,
                              symbols=2, snr_db=6), mode=1, cap=16, budget=0, slot=4, tag=0xF0110004)
    c.start()
    c.doorbell(7)
    c.service(7, 4)
    c.check_counters()
    assert c.block.records[3][4].degraded == 24
    return c


def budget_need(jd, cap):
    """Iterations a reduced-size las job uses with a budget that never runs out."""
    c = Case('probe', 'reduced', '')
    c.add_cell(0, 0x00_B000_0000, MIB)
    c.add_job(0, jd, mode=1, cap=cap, budget=10 ** 6)
    c.start()
    c.doorbell(0)
    c.service(0, 1)
    return c.block.records[0][4].iters


@builder
def budget_edges():
    caps = {0: 5, 1: 7, 2: 13, 3: 16}
    jds = {cell: gen.make_job(200 + cell, streams=16, layers=4, qm=[3, 2, 3, 1], prb_count=2, symbols=4, snr_db=3)
           for cell in caps}
    needs = {cell: budget_need(jds[cell], caps[cell]) for cell in caps}
    c = Case('budget_edges', 'reduced', 'two las jobs in each of cells 0 to 2 at caps 5, 7 and 13, one with '
             'iter_budget equal to the iterations it needs and one with one iteration less, and in cell 3 at cap 16 '
             'with half its need and with 1, all rung together')
    for cell in caps:
        c.add_cell(cell, 0x00_B000_0000 + cell * 0x1000_0000, MIB)
    for cell, cap in caps.items():
        budgets = (needs[cell] // 2, 1) if cell == 3 else (needs[cell], needs[cell] - 1)
        for i, budget in enumerate(budgets):
            c.add_job(cell, jds[cell], mode=1, cap=cap, budget=budget, slot=50 + cell, tag=0xB0E00000 + 16 * cell + i)
    c.start()
    for cell in caps:
        c.doorbell(cell)
    for cell in caps:
        c.service(cell, 2)
    c.check_counters()
    records = {(r[0], r[1]): r[4] for r in c.block.records}
    for cell in (0, 1, 2):
        assert records[cell, 0].degraded == 0 and records[cell, 0].iters == needs[cell]
        assert records[cell, 1].degraded > 0 and records[cell, 1].iters == needs[cell] - 1
    assert records[3, 1].iters == 1
    return c


# Numeric corners and buffer placement at reduced size

FULL_SCALE = (32767, -32768)


def full_scale(rng, shape):
    return rng.choice(FULL_SCALE, size=shape) + 1j * rng.choice(FULL_SCALE, size=shape)


def hot_job(seed, streams=16, layers=4, qm=(0, 3, 0, 3)):
    """QPSK and 256QAM layers in four 1-PRB blocks of 2 symbols, each block at one corner.

    Block 0 has a channel of a few LSB under full-scale IQ, so the matched filter saturates.
    Block 1 has full-scale channel and IQ with zero noise, block 2 the largest noise word and
    block 3 a clean signal with zero noise, so the LLRs clip at both ends.
    """
    jd = gen.make_job(seed, streams=streams, layers=layers, qm=list(qm), prb_count=4, symbols=2, snr_db=30)
    rng = np.random.default_rng(seed + 1)
    y_shape = jd.y.shape[1:]
    h = jd.h.copy()
    y = jd.y.copy()

    h[0] = rng.integers(-2, 3, size=(layers, streams)) + 1j * rng.integers(-2, 3, size=(layers, streams))
    h[0, :, 0] = 2 - 1j
    y[0] = full_scale(rng, y_shape)
    y[0, 0, 0] = 32767 + 32767j
    y[0, 0, 1] = -32768 - 32768j
    y[0, 0, 2] = 32767 - 32768j
    y[0, 0, 3] = -32768 + 32767j

    h[1] = full_scale(rng, (layers, streams))
    y[1] = full_scale(rng, y_shape)
    y[1, 1, 0] = 32767 + 32767j
    y[1, 1, 1] = -32768 - 32768j

    jd.h = h
    jd.y = y
    jd.noise = [16, 0, 0xFFFFFFFF, 0]
    return jd


def split_sum_job(seed):
    """32x4 with a channel of 1 or 2 LSB. In block 0 the I parts of streams 0 to 15 are +32767 and
    those of streams 16 to 31 -32768, so each 16-stream half of the matched filter is far beyond
    the range of c while the whole sum is not. Block 1 is full scale on every stream."""
    jd = gen.make_job(seed, streams=32, layers=4, qm=[0, 3, 1, 2], prb_count=2, symbols=2, snr_db=30)
    rng = np.random.default_rng(seed + 1)
    h = rng.integers(1, 3, size=(2, 4, 32)) + 1j * rng.integers(-1, 2, size=(2, 4, 32))
    h[:, :, 16:] = h[:, :, :16]
    y = full_scale(rng, jd.y.shape)
    y[0, :, :, :16] = 32767 + 1j * np.imag(y[0, :, :, :16])
    y[0, :, :, 16:] = -32768 + 1j * np.imag(y[0, :, :, :16])
    jd.h = h
    jd.y = y
    jd.noise = [64, 64]
    return jd


def half_sums_saturate(jd, n_layers=16):
    """Whether some RE of block 0 has both 16-stream halves of c beyond the range of c and the
    whole sum inside it."""
    coef = fixed.chan_block(jd.h[0], jd.noise[0], jd.qm, 0, jd.layers, jd.streams, n_layers=n_layers)
    y = jd.y[0].reshape(-1, jd.streams)
    yi, yq = np.real(y).astype(np.int64), np.imag(y).astype(np.int64)
    hs_re, hs_im = coef['hs']
    parts = [fixed.rnd_array(yi[:, k] @ hs_re[:, k].T + yq[:, k] @ hs_im[:, k].T, coef['c_shift'])[:, :jd.layers]
             for k in (slice(0, 16), slice(16, 32))]
    whole = fixed.rnd_array(yi @ hs_re.T + yq @ hs_im.T, coef['c_shift'])[:, :jd.layers]
    return bool(((np.abs(parts[0]) > fixed.C_MAX) & (np.abs(parts[1]) > fixed.C_MAX)
                 & (np.abs(whole) <= fixed.C_MAX)).any())


def corner_hits(jd, d, n_layers=4):
    """Which saturation and clipping limits the job's REs reach, from the model's own formulas."""
    hits = set()
    qm = jd.qm[:jd.layers]
    for b in range(jd.nblocks):
        coef = fixed.chan_block(jd.h[b], jd.noise[b], qm, d.tp, jd.layers, jd.streams, n_layers=n_layers)
        y = jd.y[b].reshape(-1, jd.streams)
        yi, yq = np.real(y).astype(np.int64), np.imag(y).astype(np.int64)
        hs_re, hs_im = coef['hs']
        for part, v in (('re', yi @ hs_re.T + yq @ hs_im.T), ('im', yq @ hs_re.T - yi @ hs_im.T)):
            raw = fixed.rnd_array(v, coef['c_shift'])[:, :jd.layers]
            if (raw > fixed.C_MAX).any():
                hits.add('c_%s_high' % part)
            if (raw < -fixed.C_MAX).any():
                hits.add('c_%s_low' % part)
        z0, d0, x = fixed.mf_batch(coef, y, d.mode, d.tp)
        if (np.abs(x) == fixed.X_MAX).any():
            hits.add('x')
        c = np.concatenate([fixed.rescale_sat(yi @ hs_re.T + yq @ hs_im.T, coef['c_shift'], fixed.C_MAX),
                            fixed.rescale_sat(yq @ hs_re.T - yi @ hs_im.T, coef['c_shift'], fixed.C_MAX)], axis=1)
        n = coef['n_layers']
        for half in (c[:, :n], c[:, n:]):
            raw = fixed.rnd_array(half[:, :jd.layers] << fixed.CT_FRAC, coef['c_exp'][:jd.layers])
            if (np.abs(raw) > fixed.CT_MAX).any():
                hits.add('ct')
        for l in range(jd.layers):
            m, e = coef['inv_mu'][l]
            raw = fixed.rnd_array(x[:, [l, n + l]] * m, e - fixed.MU_FRAC)
            if (np.abs(raw) > fixed.X_MAX).any():
                hits.add('u')
        point, residual = d0, z0
        searched = fixed.search_mask(d.tp, jd.layers, n_layers)
        if d.mode == 1:
            point, residual, _, _, _ = fixed.las_batch(coef, z0, d0, d.cap, searched)
            up, down = clamped_steps(coef, z0, d0, d.cap, searched)
            if up:
                hits.add('clamp_high')
            if down:
                hits.add('clamp_low')
        use = d.mode == 1 and d.budget > 0
        soft = fixed.soft_batch(coef, x, point, residual, use, d.tp, jd.layers)
        every = np.concatenate([s.ravel() for s in soft])
        if (every == 127).any():
            hits.add('llr_high')
        if (every == -127).any():
            hits.add('llr_low')
        if abs(int(residual.max())) >= 1 << 30 or abs(int(residual.min())) >= 1 << 30:
            hits.add('z_wide')
    return hits


def clamped_steps(coef, z0, d0, cap, searched):
    """Winning moves whose step the edge rule cut, at the upper and at the lower grid edge."""
    z = np.array(z0, dtype=np.int64)
    d = np.array(d0, dtype=np.int64)
    rows = np.arange(z.shape[0])
    up = down = 0
    done = np.zeros(z.shape[0], dtype=bool)
    for _ in range(cap):
        raw = 2 * fixed.rnd_array(z * coef['rinv_m'], coef['rinv_e'])
        lam, f = fixed.lanes_array(z, d, coef['gpp'], coef['rinv_m'], coef['rinv_e'], coef['pam_max'])
        f = np.where(searched & (lam != 0), f, np.iinfo(np.int64).max)
        best = np.argmin(f, axis=1)
        move = ~done & (f[rows, best] < 0)
        done |= ~move
        cut = move & (raw[rows, best] != lam[rows, best])
        up += int((cut & (raw[rows, best] > 0)).sum())
        down += int((cut & (raw[rows, best] < 0)).sum())
        step = np.where(move, lam[rows, best], 0)
        z -= step[:, None] * coef['g'][:, best].T
        d[rows, best] += step
    return up, down


@builder
def hot_input_reduced():
    c = Case('hot_input_reduced', 'reduced', 'one 16x4 input of QPSK and 256QAM layers with full-scale IQ of '
             '+32767 and -32768 on every stream, a channel of a few LSB so that c saturates at both ends, '
             'full-scale channel with zero noise, the largest noise word and a clean block with zero noise, run '
             'as las at cap 16, las at cap 1, las with iter_budget 0, mmse, las with layers 0 and 3 '
             'transform-precoded, and las with an iter_budget that runs out in the middle of tile 1 and with '
             'iter_budget 1')
    cs = c.add_cell(4, 0x00_E000_0000, MIB)
    jd = hot_job(242)

    # the budget leaves RE 30 of tile 1 one iteration less than it needs
    iters = iterations_per_re(jd, mode=1, cap=16, budget=10 ** 6)
    short = sum(iters[:31]) - 1
    assert iters[30] >= 2
    runs = [dict(mode=1, cap=16, budget=10 ** 6), dict(mode=1, cap=1, budget=10 ** 6),
            dict(mode=1, cap=16, budget=0), dict(mode=0, cap=16, budget=0),
            dict(mode=1, cap=16, budget=10 ** 6, tp=0b1001), dict(mode=1, cap=16, budget=short),
            dict(mode=1, cap=16, budget=1)]
    first = None
    descs = []
    for i, run in enumerate(runs):
        shared = {} if first is None else dict(iq=first.iq, h=first.h, noise=first.noise)
        d = c.add_job(4, jd, images=first is None, slot=0x100 + i, tag=0x40700000 + i, prb_start=135, **shared,
                      **run)
        first = first or d
        descs.append(d)
    c.start()
    c.doorbell(4)
    c.service(4, len(runs))
    c.check_counters()

    hits = corner_hits(jd, descs[0])
    for part in ('re', 'im'):
        assert {'c_%s_high' % part, 'c_%s_low' % part} <= hits, hits
    assert {'ct', 'x', 'u', 'clamp_high', 'clamp_low', 'llr_high', 'llr_low', 'z_wide'} <= hits, hits
    assert {'llr_high', 'llr_low'} <= corner_hits(jd, descs[3])

    # A las RE with no allowance falls back to the MMSE soft bits, so iter_budget 0 gives the
    # LLRs and SINR of mode=mmse on the same input.
    outputs = [[data for _, data in r[3].outputs] for r in c.block.records]
    assert outputs[2] == outputs[3]
    assert outputs[0] != outputs[2] and outputs[4] != outputs[0] and outputs[1] != outputs[0]
    assert [r[4].degraded for r in c.block.records][:5] == [0, 0, 96, 0, 0]
    assert c.block.records[5][4].degraded == 96 - 30 and c.block.records[5][4].iters == short
    assert c.block.records[6][4].iters == 1 and c.block.records[6][4].degraded >= 95
    assert all(r[4].status == 0 for r in c.block.records)
    return c


@builder
def hot_input_full():
    c = Case('hot_input_full', 'full', 'full-scale IQ of +32767 and -32768 on 32 streams: a 32x4 job with a channel of '
             '1 or 2 LSB whose two 16-stream halves of the matched filter each pass the range of c while their sum '
             'does not, then full scale on every stream, as las and mmse, and a 32x16 job of QPSK and 256QAM layers '
             'at the corners of hot_input_reduced, as las and with layers 0 and 15 transform-precoded')
    c.add_cell(3, 0x00_E800_0000, 4 * MIB)
    split = split_sum_job(243)
    assert half_sums_saturate(split)
    first = c.add_job(3, split, mode=1, cap=16, budget=10 ** 6, prb_start=0, slot=0x110, tag=0x40710000)
    c.add_job(3, split, images=False, mode=0, cap=16, budget=0, prb_start=0, slot=0x111, tag=0x40710001,
              iq=first.iq, h=first.h, noise=first.noise)
    hot = hot_job(244, streams=32, layers=16, qm=[0, 3] * 8)
    second = c.add_job(3, hot, mode=1, cap=16, budget=10 ** 6, prb_start=269, slot=0x112, tag=0x40710002)
    c.add_job(3, hot, images=False, mode=1, cap=16, budget=10 ** 6, tp=0x8001, prb_start=269, slot=0x113,
              tag=0x40710003, iq=second.iq, h=second.h, noise=second.noise)
    c.start()
    c.doorbell(3)
    c.service(3, 4)
    c.check_counters()

    hits = corner_hits(split, first, n_layers=16)
    assert {'c_re_high', 'c_re_low', 'c_im_high', 'c_im_low'} <= hits, hits
    hits = corner_hits(hot, second, n_layers=16)
    assert {'c_re_high', 'c_re_low', 'c_im_high', 'c_im_low', 'ct', 'x', 'u', 'llr_high', 'llr_low'} <= hits, hits
    assert all(r[4].status == 0 for r in c.block.records)
    return c


def fill_padding(c, d, seed):
    """Write random words into every byte of the job's IQ, H and noise buffers that the block must
    ignore: the words after the last stream of an RE, the layer rows after the last layer of a
    block, the rest of each tile and block stride, and the noise words after the last block."""
    rng = np.random.default_rng(seed)

    def junk(addr, length):
        if length > 0:
            c.mem.write(addr, rng.integers(0, 256, size=length, dtype=np.uint8).tobytes())

    rs = tlm.re_stride(d.streams)
    used = 4 * d.streams
    ts = tlm.tile_stride(d.symbols, d.streams)
    for p in range(d.prb_count):
        tile = d.iq + p * ts
        for r in range(12 * d.symbols):
            junk(tile + r * rs + used, rs - used)
        junk(tile + 12 * d.symbols * rs, ts - 12 * d.symbols * rs)
    bs = tlm.block_stride(d.layers, d.streams)
    for b in range(d.nblocks()):
        block = d.h + b * bs
        for l in range(d.layers):
            junk(block + l * rs + used, rs - used)
        junk(block + d.layers * rs, bs - d.layers * rs)
    junk(d.noise + 4 * d.nblocks(), tlm.ceil_to(4 * d.nblocks(), tlm.BEAT) - 4 * d.nblocks())


@builder
def padding_garbage_reduced():
    c = Case('padding_garbage_reduced', 'reduced', 'random bytes in every padding word of the IQ and H buffers, in '
             'the layer rows after the last layer, the rest of each tile and block stride, and the noise words after '
             'the last block: 5x3 las in 2-PRB blocks, 1x1 mmse, 12x4 las with a transform-precoded layer in a '
             '4-PRB block, and 16x2 las')
    c.add_cell(5, 0x00_E400_0000, MIB)
    shapes = [
        (dict(streams=5, layers=3, qm=[3, 0, 1], prb_count=3, symbols=2, chblk=1), dict(mode=1, prb_start=11)),
        (dict(streams=1, layers=1, qm=[3], prb_count=2, symbols=3), dict(mode=0, prb_start=200)),
        (dict(streams=12, layers=4, qm=[1, 2, 3, 0], tp=0b0100, prb_count=2, symbols=1, chblk=2),
         dict(mode=1, prb_start=271)),
        (dict(streams=16, layers=2, qm=[2, 3], prb_count=1, symbols=4), dict(mode=1, prb_start=0)),
    ]
    descs = []
    for i, (shape, fields) in enumerate(shapes):
        jd = gen.make_job(270 + i, snr_db=16, **shape)
        descs.append(c.add_job(5, jd, cap=16, budget=10 ** 6, slot=0x500 + i, tag=0x9AD00000 + i, **fields))
    for i, d in enumerate(descs):
        fill_padding(c, d, 280 + i)
    c.start()
    c.doorbell(5)
    c.service(5, len(shapes))
    c.check_counters()
    return c


@builder
def padding_garbage_full():
    c = Case('padding_garbage_full', 'full', 'random bytes in every padding word of the IQ and H buffers, so that '
             'the second dl_mf column pass of a 17-stream and a 20-stream RE sees one and four streams among '
             'padding, and in the layer rows after the last layer: 17x16 las, 20x5 mmse, 31x13 las')
    c.add_cell(2, 0x00_EC00_0000, 4 * MIB)
    shapes = [
        (dict(streams=17, layers=16, qm=[0, 1, 2, 3] * 4, prb_count=2, symbols=1), dict(mode=1, prb_start=40)),
        (dict(streams=20, layers=5, qm=[3, 2, 1, 0, 3], prb_count=3, symbols=2, chblk=1), dict(mode=0, prb_start=3)),
        (dict(streams=31, layers=13, qm=[2, 0, 3, 1] * 3 + [2], prb_count=1, symbols=2, chblk=2),
         dict(mode=1, prb_start=272)),
    ]
    descs = []
    for i, (shape, fields) in enumerate(shapes):
        jd = gen.make_job(290 + i, snr_db=16, **shape)
        descs.append(c.add_job(2, jd, cap=16, budget=10 ** 6, slot=0x510 + i, tag=0x9AD10000 + i, **fields))
    for i, d in enumerate(descs):
        fill_padding(c, d, 295 + i)
    c.start()
    c.doorbell(2)
    c.service(2, len(shapes))
    c.check_counters()
    return c


def shift_jobs(seed):
    """A 1x1 256QAM job whose channel of 1 LSB takes the block shift to its lowest value, and a 16x4 job
    whose QPSK layers are at full scale beside 256QAM layers of 1 LSB and, in block 1, a zero column."""
    tiny = gen.make_job(seed, streams=1, layers=1, qm=[3], prb_count=2, symbols=3, snr_db=30)
    rng = np.random.default_rng(seed + 1)
    tiny.h = np.array([[[1 + 0j]], [[-1j]]])
    y = tiny.y.copy()
    y[0] = full_scale(rng, y[0].shape)
    y[1] = rng.integers(-3, 4, size=y[1].shape) + 1j * rng.integers(-3, 4, size=y[1].shape)
    tiny.y = y
    tiny.noise = [16, 0]

    mixed = gen.make_job(seed + 2, streams=16, layers=4, qm=[0, 0, 3, 3], prb_count=2, symbols=2, snr_db=30)
    h = np.zeros((2, 4, 16), dtype=complex)
    for b, level in ((0, 1), (1, 2)):
        h[b, :2] = full_scale(rng, (2, 16)) / level
        h[b, 2:] = rng.integers(-1, 2, size=(2, 16)) + 1j * rng.integers(-1, 2, size=(2, 16))
        h[b, 2:, 0] = 1
    h[1, 3] = 0
    h = np.round(h)
    y = mixed.y.copy()
    y[0] = full_scale(rng, y[0].shape)
    y[1] = gen.quantize(mixed.x[:, 12:24, :] @ h[1] + rng.integers(-40, 41, size=y[1].shape))
    mixed.h = h
    mixed.y = y
    mixed.noise = [1000, 0]
    return tiny, mixed


def sweep_job(seed, streams, qm, strong=0):
    """One 1-PRB block per amplitude 2^k (k = 0 to 15) of the last layer, one symbol each.

    With strong 1 or 2, layer 0 is a QPSK layer at full or half scale beside it. Block k holds IQ at
    the level of its channel, except every fourth block, which holds full-scale IQ."""
    layers = len(qm)
    jd = gen.make_job(seed, streams=streams, layers=layers, qm=qm, prb_count=16, symbols=1, snr_db=30)
    rng = np.random.default_rng(seed + 1)
    phase = np.exp(2j * np.pi * rng.random((16, streams)))
    h = np.zeros((16, layers, streams), dtype=complex)
    y = np.zeros(jd.y.shape, dtype=complex)
    for k in range(16):
        h[k, -1] = gen.quantize(phase[k] * (1 << k))
        h[k, -1, 0] = min(1 << k, 32767)
        if strong:
            h[k, 0] = np.round(full_scale(rng, streams) / strong)
        level = np.abs(h[k]).sum(axis=0).max()
        noise = rng.standard_normal((12, streams)) + 1j * rng.standard_normal((12, streams))
        y[k, 0] = gen.quantize(jd.x[0, 12 * k:12 * k + 12] @ h[k] + noise * max(1.0, level / 100))
        if k % 4 == 3:
            y[k, 0] = full_scale(rng, (12, streams))
    jd.h = h
    jd.y = y
    jd.noise = [int(min(0xFFFFFFFF, 16 * max(1.0, (np.abs(h[k]).max() / 100) ** 2))) for k in range(16)]
    return jd


@builder
def shift_sweep_reduced():
    c = Case('shift_sweep_reduced', 'reduced', 'matched-filter shifts at every value from -11 to 29 and at 31: jobs '
             'of 16 one-PRB blocks whose last layer has a channel of 2^k LSB in block k, 1x1 256QAM, 12x1 QPSK, and '
             '16x2 with a QPSK layer at half and at full scale beside a 256QAM layer, with every fourth block at '
             'full-scale IQ; las and mmse')
    c.add_cell(1, 0x00_E700_0000, MIB)
    jobs = [sweep_job(320, 1, [3]), sweep_job(321, 12, [0]), sweep_job(322, 16, [0, 3], strong=2),
            sweep_job(323, 16, [0, 3], strong=1)]
    for i, jd in enumerate(jobs):
        c.add_job(1, jd, mode=i & 1, cap=16, budget=10 ** 6, prb_start=200 + i, slot=0x20 + i, tag=0x5F180000 + i)
    c.start()
    c.doorbell(1)
    c.service(1, len(jobs))
    c.check_counters()

    shifts = set()
    for jd in jobs:
        for b in range(jd.nblocks):
            coef = fixed.chan_block(jd.h[b], jd.noise[b], jd.qm, 0, jd.layers, jd.streams, n_layers=4)
            shifts |= {int(v) for v in coef['c_shift'][:jd.layers]}
    assert set(range(-11, 30)) | {31} <= shifts, sorted(set(range(-11, 30)) - shifts)
    return c


@builder
def shift_extremes_reduced():
    c = Case('shift_extremes_reduced', 'reduced', 'matched-filter shifts at their ends: a 1x1 256QAM job whose channel '
             'of 1 LSB gives the lowest block shift and a left shift of 11 under full-scale IQ, and a 16x4 job whose '
             'full-scale QPSK layers sit beside 256QAM layers of 1 LSB and a zero column, whose shifts reach 30 and '
             '42 and whose pivots are dropped; las and mmse')
    c.add_cell(0, 0x00_E600_0000, MIB)
    tiny, mixed = shift_jobs(300)
    c.add_job(0, tiny, mode=1, cap=16, budget=10 ** 6, prb_start=271, slot=0x10, tag=0x5F170000)
    d = c.add_job(0, mixed, mode=1, cap=16, budget=10 ** 6, prb_start=55, slot=0x11, tag=0x5F170001)
    c.add_job(0, mixed, images=False, mode=0, cap=16, budget=0, prb_start=55, slot=0x12, tag=0x5F170002,
              iq=d.iq, h=d.h, noise=d.noise)
    c.start()
    c.doorbell(0)
    c.service(0, 3)
    c.check_counters()

    shifts = set()
    for jd in (tiny, mixed):
        for b in range(jd.nblocks):
            coef = fixed.chan_block(jd.h[b], jd.noise[b], jd.qm, 0, jd.layers, jd.streams, n_layers=4)
            shifts |= {int(v) for v in coef['c_shift'][:jd.layers]}
    assert {-11, 30, 42} <= shifts, shifts
    assert 'c_re_high' in corner_hits(tiny, c.block.records[0][3].desc)
    assert [r[4].flags for r in c.block.records] == [0, 2, 2]
    return c


@builder
def tp_las_reduced():
    c = Case('tp_las_reduced', 'reduced', 'las, 16x4 with layers 1 and 2 transform-precoded (16QAM and 256QAM) beside '
             'QPSK and 64QAM layers at -2 dB, 3 PRB of 14 symbols in 2-PRB blocks from PRB 181, with iter_budget ample, '
             'running out in tile 1, and 0')
    c.add_cell(7, 0x00_E900_0000, MIB)
    jd = gen.make_job(330, streams=16, layers=4, qm=[0, 1, 3, 2], tp=0b0110, prb_count=3, symbols=14, chblk=1,
                      snr_db=-2)
    iters = iterations_per_re(jd, mode=1, cap=16, budget=10 ** 6)
    r = next(i for i in range(168 + 20, 2 * 168) if iters[i] >= 2)
    first = None
    for i, budget in enumerate((10 ** 6, sum(iters[:r + 1]) - 1, 0)):
        shared = {} if first is None else dict(iq=first.iq, h=first.h, noise=first.noise)
        d = c.add_job(7, jd, images=first is None, mode=1, cap=16, budget=budget, prb_start=181, slot=0x30 + i,
                      tag=0x7F000000 + i, **shared)
        first = first or d
    c.start()
    c.doorbell(7)
    c.service(7, 3)
    c.check_counters()
    records = [r[4] for r in c.block.records]
    assert records[0].degraded == 0 and records[1].degraded > 0 and records[2].degraded == 3 * 14 * 12
    return c


def fuzz_job(rng, max_streams, max_layers):
    """A job of random shape whose blocks each take their own extremes: a level of 2^0 to 2^15 LSB per
    channel column, IQ at the channel's level, at a random level or at full scale, and a noise word
    of 0, 1, the true variance, a random word or 0xFFFFFFFF."""
    streams = int(rng.integers(1, max_streams + 1))
    layers = int(rng.integers(1, min(max_layers, streams) + 1))
    qm = [int(q) for q in rng.integers(0, 4, size=layers)]
    tp = int(rng.integers(0, 1 << layers)) if rng.random() < 0.3 else 0
    chblk = int(rng.integers(0, 3))
    jd = gen.make_job(int(rng.integers(1 << 30)), streams=streams, layers=layers, qm=qm, tp=tp,
                      prb_count=int(rng.integers(1, 6)), symbols=int(rng.integers(1, 3)), chblk=chblk, snr_db=20)
    per_block = tlm.chblk_prbs(chblk)
    h = np.zeros(jd.h.shape, dtype=complex)
    y = np.zeros(jd.y.shape, dtype=complex)
    noise = []
    for b in range(jd.nblocks):
        levels = 2.0 ** rng.integers(0, 16, size=layers)
        if rng.random() < 0.2:
            levels[rng.integers(layers)] = 0
        phase = np.exp(2j * np.pi * rng.random((layers, streams))) * rng.rayleigh(0.7, (layers, streams))
        h[b] = gen.quantize(phase * levels[:, None])
        sigma = 2.0 ** rng.uniform(0, 14)
        for p in range(b * per_block, min((b + 1) * per_block, jd.prb_count)):
            shape = y[p].shape
            pick = rng.random()
            if pick < 0.2:
                y[p] = full_scale(rng, shape)
            elif pick < 0.3:
                y[p] = gen.quantize(sigma * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)))
            else:
                clean = jd.x[:, 12 * p:12 * p + 12, :] @ h[b]
                y[p] = gen.quantize(clean + sigma * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)))
        word = [0, 1, int(min(0xFFFFFFFF, 32 * sigma ** 2)), int(rng.integers(1 << 32)), 0xFFFFFFFF]
        noise.append(word[int(rng.choice(5, p=[0.15, 0.1, 0.5, 0.15, 0.1]))])
    jd.h = h
    jd.y = y
    jd.noise = noise
    fields = dict(mode=int(rng.random() < 0.75), cap=int(rng.integers(1, 17)), tp=tp,
                  budget=int(rng.choice([10 ** 6, rng.integers(0, 200)])), prb_start=int(rng.integers(0, 268)))
    return jd, fields


def fuzz_case(name, size, seed, count, description):
    c = Case(name, size, description)
    c.add_cell(3, 0x00_EA00_0000, 8 * MIB, dring_size=16, cring_size=16)
    dims = (16, 4) if size == 'reduced' else (32, 16)
    rng = np.random.default_rng(seed)
    for i in range(count):
        jd, fields = fuzz_job(rng, *dims)
        c.add_job(3, jd, slot=0x40 + i, tag=0xF0220000 + 0x100 * seed + i, **fields)
    c.start()
    c.doorbell(3)
    c.service(3, count)
    c.check_counters()
    assert all(r[4].status == 0 for r in c.block.records)
    return c


@builder
def numeric_fuzz_reduced():
    return fuzz_case('numeric_fuzz_reduced', 'reduced', 340, 12, 'twelve jobs of random shape, mode, cap and budget '
                     'whose blocks each draw a channel level of 2^0 to 2^15 LSB per column (some zero), IQ at that '
                     'level, at a random level or at full scale, and a noise word of 0, 1, the true variance, a '
                     'random word or 0xFFFFFFFF')


@builder
def numeric_fuzz_full():
    return fuzz_case('numeric_fuzz_full', 'full', 341, 6, 'six jobs of random shape up to 32x16, mode, cap and '
                     'budget whose blocks each draw a channel level of 2^0 to 2^15 LSB per column (some zero), IQ at '
                     'that level, at a random level or at full scale, and a noise word of 0, 1, the true variance, a '
                     'random word or 0xFFFFFFFF')


def page_job(seed, prb_count, symbols, qm, chblk=0, layers=4):
    return gen.make_job(seed, streams=16, layers=layers, qm=qm, prb_count=prb_count, symbols=symbols, chblk=chblk,
                        snr_db=14)


@builder
def page_cross_reduced():
    c = Case('page_cross_reduced', 'reduced', 'buffers placed 64 or 128 bytes below 4 KiB boundaries, so IQ tiles, '
             'H blocks, the noise words, SINR records and LLR rows of every layer run across them: a 20-PRB las job '
             'of 1-PRB blocks, a 3-PRB mmse job of 13 symbols in 2-PRB blocks with 256QAM layers, and a 5-PRB las '
             'job of 4-PRB blocks from PRB 267')
    cs = c.add_cell(1, 0x00_F000_0000, 4 * MIB)
    page = 4096
    base = tlm.ceil_to(cs.next_free, page)

    def below(index, back=64):
        return base + page * (index + 1) - back

    descs = []
    d = c.add_job(1, page_job(250, 20, 1, [3, 1, 0, 2]), mode=1, cap=16, budget=10 ** 6, prb_start=31, slot=0x200,
                  tag=0x9A9E0000, iq=below(0), h=below(8), noise=below(16), sinr=below(17),
                  llr=below(18), llr_stride=1920 + 3 * 64)
    assert d.nblocks() == 20 and (d.noise + 4 * 16) % page == 0
    descs.append(d)
    d = c.add_job(1, page_job(251, 3, 13, [3, 3, 3, 3], chblk=1), mode=0, cap=16, budget=0, prb_start=100,
                  slot=0x201, tag=0x9A9E0001, iq=below(24, 128), h=below(36, 128), noise=below(37),
                  sinr=below(38), llr=below(39, 128), llr_stride=3 * 13 * 12 * 8 + 5 * 64)
    descs.append(d)
    d = c.add_job(1, page_job(252, 5, 3, [0, 2, 1, 3], chblk=2), mode=1, cap=8, budget=10 ** 6, prb_start=267,
                  slot=0x202, tag=0x9A9E0002, iq=below(48), h=below(54), noise=below(55), sinr=below(56),
                  llr=below(57, 128), llr_stride=5 * 3 * 12 * 8 + 64)
    descs.append(d)
    assert_apart(descs)
    cs.next_free = below(60, 0)
    c.start()
    c.doorbell(1)
    c.service(1, 3)
    c.check_counters()
    return c


@builder
def page_cross_full():
    c = Case('page_cross_full', 'full', 'more than 16 streams with buffers an odd number of beats below 4 KiB '
             'boundaries, so the two 64-byte halves of an RE and of an H row fall into different bursts: a 32x16 las '
             'job, a 20x5 mmse job of 13 symbols in 2-PRB blocks and a 17x4 las job of 14 symbols at PRB 272')
    cs = c.add_cell(5, 0x00_F400_0000, 4 * MIB)
    page = 4096
    base = tlm.ceil_to(cs.next_free, page)

    def below(index, back=64):
        return base + page * (index + 1) - back

    descs = []
    descs.append(c.add_job(5, gen.make_job(310, streams=32, layers=16, qm=[0, 1, 2, 3] * 4, prb_count=3, symbols=2,
                                           snr_db=14),
                           mode=1, cap=16, budget=10 ** 6, prb_start=77, slot=0x210, tag=0x9A9F0000, iq=below(0),
                           h=below(4), noise=below(18), sinr=below(19), llr=below(20), llr_stride=3 * 2 * 12 * 8 + 64))
    descs.append(c.add_job(5, gen.make_job(311, streams=20, layers=5, qm=[3, 1, 2, 0, 3], prb_count=2, symbols=13,
                                           chblk=1, snr_db=14),
                           mode=0, cap=16, budget=0, prb_start=41, slot=0x211, tag=0x9A9F0001, iq=below(30, 192),
                           h=below(42, 192), noise=below(43), sinr=below(44), llr=below(45, 192),
                           llr_stride=2 * 13 * 12 * 8 + 3 * 64))
    descs.append(c.add_job(5, gen.make_job(312, streams=17, layers=4, qm=[1, 3, 0, 2], prb_count=1, symbols=14,
                                           chblk=2, snr_db=14),
                           mode=1, cap=16, budget=10 ** 6, prb_start=272, slot=0x212, tag=0x9A9F0002, iq=below(52),
                           h=below(59), noise=below(60), sinr=below(61), llr=below(62, 128),
                           llr_stride=14 * 12 * 8 + 64))
    assert_apart(descs)
    cs.next_free = below(66, 0)
    c.start()
    c.doorbell(5)
    c.service(5, 3)
    c.check_counters()
    return c


@builder
def addr_carry_reduced():
    c = Case('addr_carry_reduced', 'reduced', 'buffers that run across 2^32 and its multiples up to 5 x 2^32 in a '
             '26 GiB window, with llr_stride 0xC0000000 and 0x80000000 so that the layer offsets need more than '
             '32 bits: a 20-PRB las job of 1-PRB blocks and a 2-PRB mmse job of 14 symbols')
    cs = c.add_cell(6, 0x00_8000_0000, 0x6_8000_0000)
    gib4 = 1 << 32
    first = c.add_job(6, page_job(260, 20, 1, [3, 1, 0, 2]), mode=1, cap=16, budget=10 ** 6, prb_start=7,
                      slot=0x600, tag=0xCA770000, iq=gib4 - 5 * 64, llr=0x1_3FFF_FC00, llr_stride=0xC000_0000,
                      h=3 * gib4 - 2 * 64, noise=4 * gib4 - 64, sinr=4 * gib4 + 0x10000 - 5 * 64)
    assert first.llr + first.llr_stride == 2 * gib4 - 1024
    second = c.add_job(6, page_job(261, 2, 14, [2, 3, 3, 0], chblk=1), mode=0, cap=16, budget=0, prb_start=250,
                       slot=0x601, tag=0xCA770001, iq=5 * gib4 - 16384, h=5 * gib4 + 0x10000,
                       noise=5 * gib4 + 0x20000, sinr=5 * gib4 + 0x20040, llr=5 * gib4 + 0x30000 - 1024,
                       llr_stride=0x8000_0000)
    assert_apart([first, second])
    c.start()
    c.doorbell(6)
    c.service(6, 2)
    c.check_counters()
    return c


# Shapes and values end to end

POISON = 0x80   # never an LLR, which saturates at +-127, and never the high byte of a SINR entry


# dl_chan cycles of a block as the scheduler charges them, and streams per dl_mf cycle
CHAN_BLOCK_CYCLES = {'full': 391, 'reduced': 101}
MF_COLS = 16


def cycle_charge(size, d):
    """CNT_CYCLES charged for a job: per tile the larger of its share of its block's dl_chan cycles and
    its dl_mf cycles, ceil(streams/16) + 1 per RE and one more in a searched job with
    transform-precoded layers."""
    every = (1 << d.layers) - 1
    searched = d.mode == 1 and d.tp & every != every
    re_cycles = -(-d.streams // MF_COLS) + 1 + int(searched and d.tp & every != 0)
    per_block = tlm.chblk_prbs(d.chblk)
    total = 0
    for prb in range(d.prb_count):
        tiles = min(per_block, d.prb_count - (prb - prb % per_block))
        total += max(-(-CHAN_BLOCK_CYCLES[size] // tiles), 12 * d.symbols * re_cycles)
    return total


def read_cycle_counters(c):
    """Read back each cell's CNT_CYCLES, which the model does not count."""
    totals = {}
    for cell, _, _, job, comp in c.block.records:
        if job is not None and comp.status == tlm.ST_OK:
            totals[cell] = totals.get(cell, 0) + cycle_charge(c.size, job.desc)
    for cell in sorted(totals):
        c.act('read', tlm.cell_reg(cell, tlm.C_CNT_CYCLES), totals[cell] & 0xFFFFFFFF, 0xFFFFFFFF)


def poison_outputs(c, descs):
    """Fill the output buffers before the run, so that a byte the block leaves unwritten fails
    even where its expected value is 0."""
    for d in descs:
        for base, length in tlm.output_spans(d):
            c.mem.write(base, bytes([POISON]) * length)


def job_outputs(c, position):
    job = c.block.records[position][3]
    return job.desc, dict(job.outputs)


def llr_grid(d, outputs, layer):
    """LLRs of one layer as [symbol][subcarrier index r][bit k], read at the byte
    (s*prb_count*12 + r)*qm + k of the interface specification."""
    data = outputs[d.llr + layer * d.llr_stride]
    return np.frombuffer(data, dtype=np.int8).reshape(d.symbols, 12 * d.prb_count, d.qm_bits(layer))


def sinr_entries(d, outputs):
    data = outputs[d.sinr]
    return np.frombuffer(data, dtype='<i2').reshape(d.nblocks(), 16)


def assert_llr_signs(c, position, jd):
    """Every LLR is non-zero and positive exactly where the sent bit is 0."""
    d, outputs = job_outputs(c, position)
    for layer in range(d.layers):
        llr = llr_grid(d, outputs, layer)
        bits = np.asarray(jd.bits[layer])
        assert (llr != 0).all() and ((llr > 0) == (bits == 0)).all(), (c.name, position, layer)


def double_sinr_db(jd, block):
    """Unbiased MMSE SINR of every layer of a block in double precision, from the quantized H and
    the noise word."""
    h = np.asarray(jd.h[block], dtype=complex)
    sigma2 = jd.noise[block] / 16.0
    inverse = np.linalg.inv(np.conj(h) @ h.T + sigma2 * np.eye(jd.layers))
    nu = sigma2 * np.real(np.diag(inverse))
    return 10 * np.log10((1 - nu) / nu)


def assert_sinr_records(c, position, jd, tolerance_db=0.1):
    """SINR records in Q7.8 dB within the tolerance of the double-precision value, 0 past the last layer."""
    d, outputs = job_outputs(c, position)
    records = sinr_entries(d, outputs)
    for b in range(d.nblocks()):
        got = records[b, :d.layers] / 256.0
        want = double_sinr_db(jd, b)
        assert np.abs(got - want).max() < tolerance_db, (c.name, b, got, want)
        assert not records[b, d.layers:].any()


def shape_job(seed, rng, streams, layers):
    shape = dict(streams=streams, layers=layers, qm=[int(q) for q in rng.integers(0, 4, size=layers)],
                 tp=int(rng.integers(0, 1 << layers)) if rng.random() < 0.25 else 0,
                 prb_count=int(rng.integers(1, 3)), symbols=int(rng.integers(1, 3)), chblk=int(rng.integers(0, 3)))
    jd = gen.make_job(seed, snr_db=float(rng.uniform(4, 30)), **shape)
    fields = dict(mode=int(rng.random() < 0.75), cap=int(rng.integers(1, 17)),
                  budget=int(rng.choice([10 ** 6, 10 ** 6, rng.integers(0, 40)])),
                  prb_start=int(rng.integers(0, 274 - shape['prb_count'])))
    return jd, fields


def shape_sweep(name, size, shapes, seed, description):
    """One small job per (layers, streams) pair, dealt over eight cells and rung together."""
    c = Case(name, size, description)
    rng = np.random.default_rng(seed)
    per_cell = -(-len(shapes) // 8)
    ring = max(8, 1 << (per_cell - 1).bit_length())
    for cell in range(8):
        c.add_cell(cell, 0x01_0000_0000 + cell * 0x0100_0000, 4 * MIB, dring_size=ring, cring_size=ring)
    descs = []
    for i, (layers, streams) in enumerate(shapes):
        jd, fields = shape_job(seed * 1000 + i, rng, streams, layers)
        descs.append(c.add_job(i % 8, jd, slot=i, tag=0x5E000000 + seed * 0x1000 + i, **fields))
    poison_outputs(c, descs)
    c.start()
    for cell in range(8):
        c.doorbell(cell)
    for cell in range(8):
        c.service(cell, c.cells[cell].prod)
    c.check_counters()
    read_cycle_counters(c)
    assert all(r[4].status == 0 for r in c.block.records)
    assert sorted((r[3].desc.layers, r[3].desc.streams) for r in c.block.records) == sorted(shapes)
    return c


@builder
def shape_sweep_reduced():
    shapes = [(layers, streams) for layers in range(1, 5) for streams in range(layers, 17)]
    return shape_sweep('shape_sweep_reduced', 'reduced', shapes, 600, 'every layer count from 1 to 4 with every '
                       'stream count from the layer count to 16, one small job each of random modulations, '
                       'transform precoding, mode, cap, budget, block size, symbols and PRBs, on eight cells')


@builder
def shape_sweep_full():
    rng = np.random.default_rng(601)
    shapes = []
    for layers in range(1, 17):
        streams = {layers, 16, 17, 32, int(rng.integers(max(layers, 18), 32))}
        if layers < 15:
            streams.add(int(rng.integers(layers + 1, 16)))
        shapes += [(layers, s) for s in sorted(streams)]
    return shape_sweep('shape_sweep_full', 'full', shapes, 602, 'every layer count from 1 to 16, each with as many '
                       'streams as layers, 16, 17 and 32 streams and a random count on either side of 16, one small '
                       'job each of random modulations, transform precoding, mode, cap, budget, block size, symbols '
                       'and PRBs, on eight cells')


@builder
def symbols_prbs_reduced():
    c = Case('symbols_prbs_reduced', 'reduced', 'every symbol count from 1 to 14, each with its own PRB count from '
             '1 to 17, block size and first PRB, so that first turns of 1 to 7 tiles, short last blocks and LLR rows '
             'at every byte offset occur, las and mmse on three cells')
    for cell in range(3):
        c.add_cell(cell, 0x01_4000_0000 + cell * 0x0100_0000, 8 * MIB, dring_size=8, cring_size=8)
    prbs = [9, 1, 17, 2, 10, 3, 11, 4, 13, 5, 16, 6, 7, 12]
    rng = np.random.default_rng(610)
    descs = []
    for i, (symbols, prb_count) in enumerate(zip(range(1, 15), prbs)):
        streams = int(rng.integers(1, 17))
        layers = int(rng.integers(1, min(4, streams) + 1))
        jd = gen.make_job(611 + i, streams=streams, layers=layers,
                          qm=[int(q) for q in rng.integers(0, 4, size=layers)], prb_count=prb_count,
                          symbols=symbols, chblk=symbols % 3, snr_db=float(rng.uniform(6, 24)))
        prb_start = (0, 273 - prb_count, int(rng.integers(0, 274 - prb_count)))[i % 3]
        descs.append(c.add_job(i % 3, jd, mode=int(i % 4 != 3), cap=int(rng.integers(2, 17)), budget=10 ** 6,
                               prb_start=prb_start, slot=0x700 + i, tag=0x5B000000 + i))
    poison_outputs(c, descs)
    c.start()
    for cell in range(3):
        c.doorbell(cell)
    for cell in range(3):
        c.service(cell, c.cells[cell].prod)
    c.check_counters()
    read_cycle_counters(c)
    assert all(r[4].status == 0 for r in c.block.records)

    # first turns take the PRBs beyond a multiple of eight, rounded up to whole blocks
    first_turns = set()
    for d in descs:
        per_block = tlm.chblk_prbs(d.chblk)
        rest = d.prb_count % 8
        first_turns.add(min(d.prb_count, tlm.ceil_to(rest, per_block)) if rest else 8)
    assert set(range(1, 8)) <= first_turns, first_turns
    offsets = {(s * d.prb_count * 12 * d.qm_bits(l)) % BEAT for d in descs for l in range(d.layers)
               for s in range(d.symbols)}
    assert offsets == set(range(0, BEAT, 8)), offsets
    return c


def tp_mask_case(name, size, description, jd, las_masks, mmse_masks, budget_masks, cap=12):
    """One input under many transform-precoding masks, las in cell 0 and mmse in cell 1. Under each
    mask of budget_masks the budget gives the RE in the middle of tile 1 one iteration and every later
    RE none."""
    c = Case(name, size, description)
    ring = 1 << (len(las_masks) + len(budget_masks) - 1).bit_length()
    c.add_cell(0, 0x01_8000_0000, 4 * MIB, dring_size=ring, cring_size=ring)
    c.add_cell(1, 0x01_9000_0000, 4 * MIB, dring_size=16, cring_size=16)
    shared = {0: None, 1: None}
    descs = []
    runs = [(0, mask, dict(mode=1, cap=cap, budget=10 ** 6)) for mask in las_masks]
    runs += [(1, mask, dict(mode=0, cap=cap, budget=0)) for mask in mmse_masks]
    for mask in budget_masks:
        iters = iterations_per_re(jd, mode=1, cap=cap, budget=10 ** 6, tp=mask)
        runs.append((0, mask, dict(mode=1, cap=cap, budget=sum(iters[:18 * jd.symbols]) + 1)))
    for i, (cell, mask, fields) in enumerate(runs):
        first = shared[cell]
        inputs = {} if first is None else dict(iq=first.iq, h=first.h, noise=first.noise)
        d = c.add_job(cell, jd, images=first is None, tp=mask, prb_start=90, slot=0x800 + i, tag=0x7A000000 + i,
                      **inputs, **fields)
        shared[cell] = first or d
        descs.append(d)
    poison_outputs(c, descs)
    c.start()
    c.doorbell(0)
    c.doorbell(1)
    c.service(0, len(las_masks) + len(budget_masks))
    c.service(1, len(mmse_masks))
    c.check_counters()
    read_cycle_counters(c)

    # Transform-precoded layers and every layer of an mmse job get the MMSE soft bits, and the
    # SINR does not depend on the mode or the mask.
    every = (1 << jd.layers) - 1
    records = {(r[0], r[1]): r for r in c.block.records}
    mmse = job_outputs(c, c.block.records.index(records[1, 0]))
    for key, (_, _, _, job, comp) in records.items():
        d, outputs = job.desc, dict(job.outputs)
        assert outputs[d.sinr] == mmse[1][mmse[0].sinr]
        for layer in range(jd.layers):
            same = (llr_grid(d, outputs, layer) == llr_grid(mmse[0], mmse[1], layer)).all()
            if key[0] == 1 or d.tp >> layer & 1:
                assert same, (key, layer)
        if d.mode == 0 or d.tp == every:
            assert comp.iters == 0 and comp.degraded == 0, key
        else:
            assert comp.iters > 0, key
    assert records[0, 0][4].degraded == 0
    assert all(records[0, len(las_masks) + i][4].degraded > 0 for i in range(len(budget_masks)))
    return c


@builder
def tp_masks_reduced():
    jd = gen.make_job(620, streams=12, layers=4, qm=[0, 3, 1, 2], prb_count=2, symbols=2, snr_db=6)
    return tp_mask_case('tp_masks_reduced', 'reduced', 'one 12x4 input of QPSK, 256QAM, 16QAM and 64QAM layers '
                        'under every transform-precoding mask, as las in cell 0 and mmse in cell 1, and as las with a '
                        'budget that runs out in tile 1 under two masks', jd, range(16), range(16), (0b0101, 0b1110))


@builder
def tp_masks_full():
    jd = gen.make_job(621, streams=24, layers=16, qm=[0, 3, 1, 2] * 4, prb_count=2, symbols=1, snr_db=8)
    singles = [1 << k for k in range(16)]
    las = [0] + singles + [0xFFFF ^ (1 << k) for k in (0, 7, 8, 15)] + [0x5555, 0xAAAA, 0x00FF, 0xFF00, 0xFFFF]
    return tp_mask_case('tp_masks_full', 'full', 'one 24x16 input of all four modulations as las with no, each single '
                        'and every layer transform-precoded, with one searched layer at 0, 7, 8 and 15, and with '
                        'alternating and half masks, as mmse with and without a mask, and as las with a budget that '
                        'runs out in tile 1 under two masks', jd, las, (0, 0x8001), (0x0F0F, 0x7FFE))


@builder
def prb_span_reduced():
    c = Case('prb_span_reduced', 'reduced', 'jobs over every PRB of the carrier, so that PRB, block and tile '
             'numbers pass 255: a 2x1 QPSK las job of 273 1-PRB blocks, a 3x2 las job of 256QAM and 16QAM in 69 '
             '4-PRB blocks whose budget runs out at the end of tile 260, and a 1x1 256QAM mmse job of 200 PRBs '
             'from PRB 73 in 2-PRB blocks of 2 symbols')
    c.add_cell(6, 0x02_4000_0000, 16 * MIB)
    first = gen.make_job(670, streams=2, layers=1, qm=[0], prb_count=273, symbols=1, chblk=0, snr_db=8)
    second = gen.make_job(671, streams=3, layers=2, qm=[3, 1], prb_count=273, symbols=1, chblk=2, snr_db=12)
    third = gen.make_job(672, streams=1, layers=1, qm=[3], prb_count=200, symbols=2, chblk=1, snr_db=30)
    iters = iterations_per_re(second, mode=1, cap=6, budget=10 ** 6)
    budget = sum(iters[:12 * 261])
    descs = [c.add_job(6, first, mode=1, cap=4, budget=10 ** 6, prb_start=0, slot=0xE00, tag=0x5A000000),
             c.add_job(6, second, mode=1, cap=6, budget=budget, prb_start=0, slot=0xE01, tag=0x5A000001),
             c.add_job(6, third, mode=0, cap=16, budget=0, prb_start=73, slot=0xE02, tag=0x5A000002)]
    poison_outputs(c, descs)
    c.start()
    c.doorbell(6)
    c.service(6, 3)
    c.check_counters()
    comps = [r[4] for r in c.block.records]
    assert [d.nblocks() for d in descs] == [273, 69, 100]
    assert comps[1].iters == budget and comps[1].degraded == 12 * (273 - 261)
    assert all(comp.status == 0 for comp in comps)
    return c


@builder
def single_layer_stride_reduced():
    c = Case('single_layer_stride_reduced', 'reduced', 'one-layer jobs whose unused llr_stride is 1, 0xFFFFFFFF, '
             'a value that is no multiple of 64 and one below the buffer size, which must validate and run')
    cs = c.add_cell(5, 0x02_8000_0000, 4 * MIB)
    shapes = [(1, 0, 3, 1, 1), (16, 3, 2, 0xFFFFFFFF, 0), (4, 2, 1, 0x12345677, 1), (9, 1, 2, 64, 1)]
    descs = []
    for i, (streams, qm, prb_count, stride, mode) in enumerate(shapes):
        jd = gen.make_job(680 + i, streams=streams, layers=1, qm=[qm], prb_count=prb_count, symbols=3, chblk=i % 3,
                          snr_db=14)
        d = c.add_job(5, jd, mode=mode, cap=16, budget=10 ** 6, prb_start=30 * i, llr_stride=stride,
                      slot=0xF00 + i, tag=0x1A7E0000 + i)
        assert tlm.validate(d, 5, cs.win_base, cs.win_limit, 16, 4)[0] == tlm.ST_OK
        descs.append(d)
    assert descs[3].llr_stride < descs[3].llr_size(0)
    poison_outputs(c, descs)
    c.start()
    c.doorbell(5)
    c.service(5, len(shapes))
    c.check_counters()
    return c


def near_parallel(seed, streams, layers, eps, rotate, level=32767):
    """Columns that copy one random column, those named in the rotate mask turned by 45 degrees per
    layer index, with a perturbation of eps of the column's level, scaled to the given peak."""
    rng = np.random.default_rng(seed)
    base = rng.standard_normal(streams) + 1j * rng.standard_normal(streams)
    h = np.array([base * np.exp(1j * np.pi / 4 * l * (rotate >> l & 1))
                  + eps * (rng.standard_normal(streams) + 1j * rng.standard_normal(streams)) for l in range(layers)])
    return gen.quantize(h / np.abs(h).max() * level)


def x_shift_job(seed, streams, layers, channels):
    """One 1-PRB, 1-symbol block per (channel, noise word, IQ) of 256QAM layers. IQ is 'clean' (the
    channel's signal with a noise of 2 LSB rms) or 'full' (full scale)."""
    jd = gen.make_job(seed, streams=streams, layers=layers, qm=[3] * layers, prb_count=len(channels), symbols=1,
                      snr_db=30)
    rng = np.random.default_rng(seed + 1)
    jd.h = np.array([h for h, _, _ in channels])
    jd.noise = [word for _, word, _ in channels]
    y = np.zeros(jd.y.shape, dtype=complex)
    for b, (h, _, iq) in enumerate(channels):
        if iq == 'full':
            y[b] = full_scale(rng, y[b].shape)
        else:
            clean = jd.x[:, 12 * b:12 * b + 12, :] @ h
            y[b] = gen.quantize(clean + 2 * (rng.standard_normal(clean.shape) + 1j * rng.standard_normal(clean.shape)))
    jd.y = y
    return jd


def x_shift_case(name, size, description, jd, tp, least_shift, widest_exponent):
    c = Case(name, size, description)
    c.add_cell(0, 0x02_C000_0000, 4 * MIB)
    first = None
    descs = []
    for i, fields in enumerate((dict(mode=1, cap=16, budget=10 ** 6), dict(mode=0, cap=16, budget=0),
                                dict(mode=1, cap=16, budget=10 ** 6, tp=tp))):
        inputs = {} if first is None else dict(iq=first.iq, h=first.h, noise=first.noise)
        d = c.add_job(0, jd, images=first is None, prb_start=33, slot=0xA00 + i, tag=0x75F70000 + i, **inputs,
                      **fields)
        first = first or d
        descs.append(d)
    poison_outputs(c, descs)
    c.start()
    c.doorbell(0)
    c.service(0, len(descs))
    c.check_counters()

    # the x shift v_l goes below 0, so the A product is shifted left, and x saturates
    n_layers = c.params['n_layers']
    coefs = [fixed.chan_block(jd.h[b], jd.noise[b], jd.qm, 0, jd.layers, jd.streams, n_layers=n_layers)
             for b in range(jd.nblocks)]
    assert min(int(co['a_xshift'][:jd.layers].min()) for co in coefs) <= least_shift
    assert max(int(co['c_exp'][:jd.layers].max()) for co in coefs) == widest_exponent
    assert 'x' in corner_hits(jd, descs[0], n_layers=n_layers)
    return c


@builder
def x_shift_reduced():
    channels = [(near_parallel(61, 16, 4, 0.0204, 0x2), 0, 'clean'), (near_parallel(61, 16, 4, 0.0204, 0x2), 16, 'full'),
                (near_parallel(88, 16, 4, 0.0158, 0x8), 16, 'clean'), (near_parallel(117, 16, 4, 0.0161, 0x4), 0, 'clean')]
    jd = x_shift_job(690, 16, 4, channels)
    return x_shift_case('x_shift_reduced', 'reduced', 'four 256QAM layers of nearly parallel full-scale columns, '
                        'whose pivots are kept but leave x shifts below 0, under clean and full-scale IQ with noise '
                        'words of 0 and 16, as las, mmse and las with layers 0 and 2 transform-precoded', jd, 0b0101,
                        -1, 25)


@builder
def x_shift_full():
    copies = near_parallel(693, 32, 16, 0, 0xFFFF)
    channels = [(near_parallel(7, 32, 16, 0.0245, 0x2198), 0, 'clean'),
                (near_parallel(7, 32, 16, 0.0245, 0x2198), 16, 'full'), (copies, 0, 'clean'), (copies, 0, 'full')]
    jd = x_shift_job(691, 32, 16, channels)
    return x_shift_case('x_shift_full', 'full', 'sixteen 256QAM layers of nearly parallel full-scale columns whose x '
                        'shifts go down to -2, and copies of one column turned by 45 degrees per layer, whose c '
                        'exponents reach 27, under clean and full-scale IQ with zero noise, as las, mmse and las with '
                        'alternate layers transform-precoded', jd, 0x5555, -2, 27)


def wide_z_channel(seed, streams, layers, rho, level):
    """Real columns with correlation rho to one shared column, scaled to the given peak."""
    rng = np.random.default_rng(seed)
    base = rng.standard_normal(streams)
    h = np.array([np.sqrt(rho) * base + np.sqrt(1 - rho) * rng.standard_normal(streams) for _ in range(layers)])
    return gen.quantize(h / np.abs(h).max() * level)


@builder
def z_wide_full():
    c = Case('z_wide_full', 'full', 'a 32x16 las job of strongly correlated 256QAM columns of 24 LSB, layer 0 sent at '
             '+480 grid units, far beyond its grid, and the transform-precoded layers 1 to 15 at -30, so that the '
             'residual of layer 0 after its clamped start and the cancelled estimates passes 2^31 and stays there, '
             'then the same with layers 0 and 1 searched, and mmse')
    c.add_cell(1, 0x02_E000_0000, 4 * MIB)
    jd = gen.make_job(695, streams=32, layers=16, qm=[3] * 16, prb_count=2, symbols=1, snr_db=30)
    jd.h = np.array([wide_z_channel(743, 32, 16, 0.98, 24), wide_z_channel(757, 32, 16, 0.97, 24)])
    sent = np.full(16, -30.0)
    sent[0] = 30 * 16
    rows = np.array([sent, 1j * sent] * 6)
    jd.y = np.array([gen.quantize(rows @ h)[None] for h in jd.h])
    jd.noise = [0, 0]
    first = None
    descs = []
    for i, fields in enumerate((dict(mode=1, tp=0xFFFE), dict(mode=1, tp=0xFFFC), dict(mode=0, tp=0))):
        inputs = {} if first is None else dict(iq=first.iq, h=first.h, noise=first.noise)
        d = c.add_job(1, jd, images=first is None, cap=16, budget=10 ** 6, prb_start=222, slot=0xA10 + i,
                      tag=0x2A1D0000 + i, **inputs, **fields)
        first = first or d
        descs.append(d)
    poison_outputs(c, descs)
    c.start()
    c.doorbell(1)
    c.service(1, len(descs))
    c.check_counters()

    # z0 and the z of every search point stay past 2^31 in both blocks
    for b in range(2):
        coef = fixed.chan_block(jd.h[b], 0, jd.qm, 0xFFFE, 16, 32)
        z0, d0, _ = fixed.mf_batch(coef, jd.y[b].reshape(-1, 32), 1, 0xFFFE)
        _, z, _, _, _ = fixed.las_batch(coef, z0, d0, 16, fixed.search_mask(0xFFFE, 16, 16))
        assert min(np.abs(z0).max(), np.abs(z).max()) > 1 << 31
    assert np.abs(jd.y.real).max() <= 32767 and np.abs(jd.y.imag).max() <= 32767
    return c


def boosted_job(seed, streams, layers, qm, prb_count, symbols, chblk=0):
    """Correlated columns, the 256QAM ones stronger than the others, and symbols of which three in
    ten are sent 1.5 to 5 times beyond their grid. The MMSE start then often lies on the wrong side
    of a far optimum, so the search takes steps that the edge rule cuts, for QPSK as for 256QAM."""
    jd = gen.make_job(seed, streams=streams, layers=layers, qm=qm, prb_count=prb_count, symbols=symbols, chblk=chblk)
    rng = np.random.default_rng(seed + 1)
    per_block = tlm.chblk_prbs(chblk)
    norm = np.array([1 / np.sqrt(K.ENERGY[q]) for q in qm])
    h = np.zeros(jd.h.shape, dtype=complex)
    y = np.zeros(jd.y.shape, dtype=complex)
    noise = []
    for b in range(jd.nblocks):
        snr = 10 ** (rng.uniform(5, 30) / 10)
        rho = rng.uniform(0.3, 0.95)
        amp = np.where(np.array(qm) == 3, rng.uniform(1, 6), 1.0)
        base = rng.standard_normal(streams) + 1j * rng.standard_normal(streams)
        own = rng.standard_normal((layers, streams)) + 1j * rng.standard_normal((layers, streams))
        turn = np.exp(2j * np.pi * rng.random((layers, 1)))
        scale = gen.AGC_RMS * np.sqrt(2) / np.sqrt(layers + 1 / snr)
        h[b] = gen.quantize((np.sqrt(rho) * base * turn + np.sqrt(1 - rho) * own) * amp[:, None] / np.sqrt(2)
                            / amp.max() * scale)
        sigma2 = scale ** 2 / snr
        noise.append(int(round(16 * sigma2)))
        for p in range(b * per_block, min((b + 1) * per_block, prb_count)):
            count = 12 * symbols
            grid = [np.arange(-K.PAM_MAX[q], K.PAM_MAX[q] + 1, 2) for q in qm]
            sent = np.array([[rng.choice(g) + 1j * rng.choice(g) for g in grid] for _ in range(count)])
            boost = np.where(rng.random((count, layers)) < 0.3, rng.uniform(1.5, 5, size=(count, layers)), 1)
            wander = np.sqrt(sigma2 / 2) * (rng.standard_normal((count, streams)) + 1j * rng.standard_normal((count, streams)))
            y[p] = gen.quantize((sent * boost * norm) @ h[b] + wander).reshape(symbols, 12, streams)
    jd.h = h
    jd.y = y
    jd.noise = noise
    return jd


def clamped_moves(coef, z0, d0, cap, searched):
    """Per RE, the (qm, edge) of every winning move whose step the edge rule cut."""
    z = np.array(z0, dtype=np.int64)
    d = np.array(d0, dtype=np.int64)
    rows = np.arange(z.shape[0])
    done = np.zeros(z.shape[0], dtype=bool)
    found = [set() for _ in rows]
    for _ in range(cap):
        raw = 2 * fixed.rnd_array(z * coef['rinv_m'], coef['rinv_e'])
        lam, f = fixed.lanes_array(z, d, coef['gpp'], coef['rinv_m'], coef['rinv_e'], coef['pam_max'])
        f = np.where(searched & (lam != 0), f, np.iinfo(np.int64).max)
        best = np.argmin(f, axis=1)
        move = ~done & (f[rows, best] < 0)
        done |= ~move
        for r in np.nonzero(move & (raw[rows, best] != lam[rows, best]))[0]:
            found[r].add((coef['qm'][best[r] % coef['n_layers']], 'high' if raw[r, best[r]] > 0 else 'low'))
        step = np.where(move, lam[rows, best], 0)
        z -= step[:, None] * coef['g'][:, best].T
        d[rows, best] += step
    return found


def clamp_case(name, size, description, jd):
    c = Case(name, size, description)
    c.add_cell(7, 0x03_0000_0000, 4 * MIB)
    first = c.add_job(7, jd, mode=1, cap=16, budget=10 ** 6, prb_start=120, slot=0xA20, tag=0xC1A90000)
    second = c.add_job(7, jd, images=False, mode=1, cap=3, budget=10 ** 6, prb_start=120, slot=0xA21,
                       tag=0xC1A90001, iq=first.iq, h=first.h, noise=first.noise)
    poison_outputs(c, [first, second])
    c.start()
    c.doorbell(7)
    c.service(7, 2)
    c.check_counters()

    # steps of QPSK and 256QAM layers cut at both edges, and REs in which both kinds are cut
    n_layers = c.params['n_layers']
    every = set()
    both = 0
    for b in range(jd.nblocks):
        coef = fixed.chan_block(jd.h[b], jd.noise[b], jd.qm, 0, jd.layers, jd.streams, n_layers=n_layers)
        per_block = tlm.chblk_prbs(jd.chblk)
        y = jd.y[b * per_block:(b + 1) * per_block].reshape(-1, jd.streams)
        z0, d0, _ = fixed.mf_batch(coef, y, 1, 0)
        for cut in clamped_moves(coef, z0, d0, 16, coef['search']):
            every |= cut
            both += {q for q, _ in cut} >= {0, 3}
    assert every >= {(q, edge) for q in (0, 3) for edge in ('high', 'low')}, every
    assert both >= 2, both
    return c


@builder
def clamp_mix_reduced():
    jd = boosted_job(700, 16, 4, [0, 3, 0, 3], 2, 2)
    return clamp_case('clamp_mix_reduced', 'reduced', 'QPSK and 256QAM layers of correlated columns with symbols '
                      'sent up to five times beyond their grid, so that steps of both modulations are cut at both '
                      'grid edges, also in one RE, as las at cap 16 and cap 3', jd)


@builder
def clamp_mix_full():
    jd = boosted_job(701, 32, 16, [0, 3] * 8, 2, 2, chblk=1)
    return clamp_case('clamp_mix_full', 'full', 'the clamped steps of clamp_mix_reduced in a 32x16 job of '
                      'alternate QPSK and 256QAM layers', jd)


def staging_case(name, size, description, shapes):
    """Jobs of 14 symbols on two cells rung together, so that two turns of eight tiles fill the LLR
    staging, which keeps 8 bytes per layer and RE."""
    c = Case(name, size, description)
    descs = []
    for cell, (streams, layers, qm, prb_count, chblk, mode, seed) in enumerate(shapes):
        c.add_cell(cell, 0x03_4000_0000 + cell * 0x0100_0000, 8 * MIB)
        jd = gen.make_job(seed, streams=streams, layers=layers, qm=qm, prb_count=prb_count, symbols=14, chblk=chblk,
                          snr_db=22)
        descs.append(c.add_job(cell, jd, mode=mode, cap=8, budget=10 ** 6, prb_start=259 - prb_count,
                               slot=0xA30 + cell, tag=0x57A90000 + cell))
    poison_outputs(c, descs)
    c.start()
    for cell in range(len(shapes)):
        c.doorbell(cell)
    for cell in range(len(shapes)):
        c.service(cell, 1)
    c.check_counters()
    assert all(r[4].status == 0 for r in c.block.records)
    return c


@builder
def staging_14sym_reduced():
    return staging_case('staging_14sym_reduced', 'reduced', 'a 16x4 mmse job of 17 PRBs and a 12x4 las job of 12 '
                        'PRBs in 4-PRB blocks, both of 14 symbols, rung together on two cells, so that turns of eight '
                        'full tiles meet in the LLR staging', [(16, 4, [3, 0, 1, 2], 17, 0, 0, 710),
                                                               (12, 4, [2, 3, 3, 1], 12, 2, 1, 711)])


@builder
def staging_14sym_full():
    return staging_case('staging_14sym_full', 'full', 'a 16x16 mmse job of 17 PRBs and a 20x16 las job of 12 PRBs in '
                        '4-PRB blocks, both of 14 symbols, rung together on two cells, so that two turns of eight '
                        'tiles of 21,504 staging bytes each meet in the LLR staging', [
                            (16, 16, [0, 1, 2, 3] * 4, 17, 0, 0, 712), (20, 16, [3, 2, 1, 0] * 4, 12, 2, 1, 713)])


def faint_job(seed, streams, layers, qm, words):
    """Channels of two taps of one LSB per column under noise words so large that sigma^2 in G units
    passes 2^47 and is clipped, one 1-PRB block of 2 symbols per word. Blocks alternate full-scale IQ and IQ at the
    noise level."""
    jd = gen.make_job(seed, streams=streams, layers=layers, qm=qm, prb_count=len(words), symbols=2, snr_db=0)
    rng = np.random.default_rng(seed + 1)
    jd.h = np.zeros((len(words), layers, streams), dtype=complex)
    for b in range(len(words)):
        for layer in range(layers):
            taps = rng.choice(streams, size=2, replace=False)
            jd.h[b, layer, taps] = rng.choice([1, -1, 1j, -1j, 1 + 1j], size=2)
    y = np.zeros(jd.y.shape, dtype=complex)
    for b, word in enumerate(words):
        if b % 2 == 0:
            y[b] = full_scale(rng, y[b].shape)
        else:
            sigma = np.sqrt(word / 32)
            y[b] = gen.quantize(sigma * (rng.standard_normal(y[b].shape) + 1j * rng.standard_normal(y[b].shape)))
    jd.y = y
    jd.noise = list(words)
    return jd


def noise_clip_case(name, size, description, jd):
    c = Case(name, size, description)
    c.add_cell(3, 0x03_8000_0000, 4 * MIB)
    first = None
    descs = []
    for i, fields in enumerate((dict(mode=1, cap=16), dict(mode=0, cap=16), dict(mode=1, cap=4, tp=0b10))):
        inputs = {} if first is None else dict(iq=first.iq, h=first.h, noise=first.noise)
        d = c.add_job(3, jd, images=first is None, budget=10 ** 6, prb_start=9, slot=0xA40 + i, tag=0x5191A000 + i,
                      **inputs, **fields)
        first = first or d
        descs.append(d)
    poison_outputs(c, descs)
    c.start()
    c.doorbell(3)
    c.service(3, len(descs))
    c.check_counters()

    # sigma^2 clipped at 2^47 - 1, so 1/sigma^2 takes the largest exponent, 62, and Lambda saturates
    coefs = [fixed.chan_block(jd.h[b], jd.noise[b], jd.qm, 0, jd.layers, jd.streams, n_layers=c.params['n_layers'])
             for b in range(jd.nblocks)]
    clipped = [co['sigma2'] == fixed.SIGMA2_MAX for co in coefs]
    assert sum(clipped) >= 2 and not all(clipped), clipped
    assert all(co['inv_sigma2'][1] == 62 for co, clip in zip(coefs, clipped) if clip)
    assert any(fixed.LAMBDA_MAX in co['lam'] for co in coefs)
    return c


@builder
def noise_clip_reduced():
    jd = faint_job(720, 16, 4, [0, 1, 2, 3], [1 << 30, 0xFFFFFFFF, 1 << 31, 1 << 26])
    return noise_clip_case('noise_clip_reduced', 'reduced', 'a 16x4 job with channels of two taps of one LSB under '
                           'noise words of 2^26 to 0xFFFFFFFF, so that sigma^2 in G units is clipped at 2^47 - 1 and '
                           'Lambda saturates, with full-scale IQ and IQ at the noise level, as las, mmse and las with '
                           'a transform-precoded layer', jd)


@builder
def noise_clip_full():
    jd = faint_job(721, 32, 16, [0, 1, 2, 3] * 4, [0xFFFFFFFF, 1 << 30, 1 << 29, 0xC0000000])
    return noise_clip_case('noise_clip_full', 'full', 'the clipped noise variances of noise_clip_reduced in a 32x16 '
                           'job', jd)


def scale_carries(coef, layers):
    """Layers whose LLR scale mantissa rounds up to 2^16 and is taken as 2^15 with the exponent one lower."""
    carried = []
    for layer in range(layers):
        mu = coef['mu'][layer]
        product = mu * fixed.recip((1 << fixed.MU_FRAC) - mu)[0] * K.COL_POWER[coef['qm'][layer]]
        carried.append(fixed.rnd(product, product.bit_length() - 16) == 1 << 16)
    return carried


def scale_carry_case(name, size, description, jd, word):
    c = Case(name, size, description)
    c.add_cell(2, 0x03_C000_0000, 4 * MIB)
    jd.noise = [word]
    first = None
    descs = []
    for i, fields in enumerate((dict(mode=0, cap=16, budget=0), dict(mode=1, cap=16, budget=0),
                                dict(mode=1, cap=16, budget=10 ** 6))):
        inputs = {} if first is None else dict(iq=first.iq, h=first.h, noise=first.noise)
        d = c.add_job(2, jd, images=first is None, prb_start=64, slot=0xA50 + i, tag=0x5CA10000 + i, **inputs,
                      **fields)
        first = first or d
        descs.append(d)
    poison_outputs(c, descs)
    c.start()
    c.doorbell(2)
    c.service(2, len(descs))
    c.check_counters()
    coef = fixed.chan_block(jd.h[0], word, jd.qm, 0, jd.layers, jd.streams, n_layers=c.params['n_layers'])
    assert any(scale_carries(coef, jd.layers))
    return c


@builder
def scale_carry_reduced():
    jd = gen.make_job(730, streams=16, layers=4, qm=[0, 1, 2, 3], prb_count=1, symbols=1, snr_db=10)
    return scale_carry_case('scale_carry_reduced', 'reduced', 'a 16x4 block whose noise word 36,451,275 makes the '
                            'MMSE LLR scale mantissa of its 64QAM layer round up to 2^16, so that it is taken as 2^15 '
                            'with the exponent one lower, as mmse, las with iter_budget 0 and las', jd, 36451275)



@builder
def scale_carry_full():
    jd = gen.make_job(731, streams=32, layers=4, qm=[0, 1, 2, 3], prb_count=1, symbols=1, snr_db=10)
    return scale_carry_case('scale_carry_full', 'full', 'the LLR scale carry of scale_carry_reduced in a 32x4 block '
                            'with the noise word 52,580,150', jd, 52580150)


def weak_correlated(seed, streams, layers, weak_count=1):
    """Columns with a correlation of 0.8 to 0.99 to one shared column at full scale, of which
    weak_count are 2^-6 to 2^-10 as strong. An L entry below a weak pivot then passes 2^7 and
    saturates, and W with it."""
    rng = np.random.default_rng(seed)
    ratio = 2.0 ** -rng.uniform(6, 10)
    rho = rng.uniform(0.8, 0.99)
    base = rng.standard_normal(streams) + 1j * rng.standard_normal(streams)
    h = np.array([np.sqrt(rho) * base + np.sqrt(1 - rho) * (rng.standard_normal(streams) + 1j * rng.standard_normal(streams))
                  for _ in range(layers)])
    for weak in rng.choice(layers - 1, size=weak_count, replace=False):
        h[weak] *= ratio
    return gen.quantize(h / np.abs(h).max() * 32767)


def l_sat_case(name, size, description, seeds, streams, layers, weak_count):
    c = Case(name, size, description)
    c.add_cell(5, 0x04_0000_0000, 4 * MIB)
    qm = ([3, 0, 2, 1] * 4)[:layers]
    jd = gen.make_job(740 + layers, streams=streams, layers=layers, qm=qm, prb_count=len(seeds), symbols=2, snr_db=30)
    rng = np.random.default_rng(741 + layers)
    jd.h = np.array([weak_correlated(seed, streams, layers, weak_count) for seed in seeds])
    y = np.zeros(jd.y.shape, dtype=complex)
    for b in range(len(seeds)):
        clean = jd.x[:, 12 * b:12 * b + 12, :] @ jd.h[b]
        y[b] = gen.quantize(clean + rng.standard_normal(clean.shape) + 1j * rng.standard_normal(clean.shape))
    jd.y = y
    jd.noise = [0, 1, 0, 32][:len(seeds)]
    first = None
    descs = []
    for i, fields in enumerate((dict(mode=1, cap=16), dict(mode=0, cap=16), dict(mode=1, cap=16, tp=1))):
        inputs = {} if first is None else dict(iq=first.iq, h=first.h, noise=first.noise)
        d = c.add_job(5, jd, images=first is None, budget=10 ** 6, prb_start=3, slot=0xA60 + i, tag=0x15A70000 + i,
                      **inputs, **fields)
        first = first or d
        descs.append(d)
    poison_outputs(c, descs)
    c.start()
    c.doorbell(5)
    c.service(5, len(descs))
    c.check_counters()

    # L saturates at 2^25 - 1 in every block and W in some, with every pivot kept
    coefs = [fixed.chan_block(jd.h[b], jd.noise[b], qm, 0, layers, streams, n_layers=c.params['n_layers'])
             for b in range(jd.nblocks)]
    assert all(co['l_peak'] == fixed.L_MAX and not any(co['dropped']) for co in coefs)
    assert any(co['w_peak'] == fixed.L_MAX for co in coefs)
    return c


@builder
def l_sat_reduced():
    return l_sat_case('l_sat_reduced', 'reduced', 'four blocks of a 16x4 job whose columns are strongly correlated and '
                      'one of them 2^-6 to 2^-10 as strong, so that L saturates below its pivot in every block and W in '
                      'some while every pivot is kept, under noise words of 0, 1 and 32, as las, mmse and las with layer 0 '
                      'transform-precoded', [5, 16, 41, 42], 16, 4, 1)


@builder
def l_sat_full():
    return l_sat_case('l_sat_full', 'full', 'the saturated L and W of l_sat_reduced in two blocks of a 32x16 job with '
                      'four weak layers', [36, 83], 32, 16, 4)


def corner_fuzz_job(rng, max_streams, max_layers):
    """A job of random shape, mode, mask, cap and budget whose blocks each draw one of the channel
    kinds of the cases above (Rayleigh at a random level, nearly parallel, correlated with weak
    columns, one-LSB taps, full scale, zero columns), a noise word and IQ that is clean, sent
    beyond the grid, full scale, at the noise level or zero."""
    streams = int(rng.integers(1, max_streams + 1))
    layers = int(rng.integers(1, min(max_layers, streams) + 1))
    qm = [int(q) for q in rng.integers(0, 4, size=layers)]
    tp = int(rng.integers(0, 1 << layers)) if rng.random() < 0.3 else 0
    chblk = int(rng.integers(0, 3))
    jd = gen.make_job(int(rng.integers(1 << 30)), streams=streams, layers=layers, qm=qm, tp=tp,
                      prb_count=int(rng.integers(1, 5)), symbols=int(rng.integers(1, 3)), chblk=chblk, snr_db=20)
    per_block = tlm.chblk_prbs(chblk)
    norm = np.array([1 / np.sqrt(K.ENERGY[q]) for q in qm])
    h = np.zeros(jd.h.shape, dtype=complex)
    y = np.zeros(jd.y.shape, dtype=complex)
    noise = []
    for b in range(jd.nblocks):
        kind = int(rng.integers(0, 6))
        seed = int(rng.integers(1 << 30))
        if kind == 0 or layers == 1 and kind in (1, 2):
            h[b] = gen.quantize((rng.standard_normal((layers, streams)) + 1j * rng.standard_normal((layers, streams)))
                                * 2.0 ** rng.uniform(0, 14))
        elif kind == 1:
            h[b] = near_parallel(seed, streams, layers, float(10 ** rng.uniform(-2.5, -0.5)),
                                 int(rng.integers(0, 1 << layers)), float(2 ** rng.uniform(4, 15)))
        elif kind == 2:
            h[b] = weak_correlated(seed, streams, layers, int(rng.integers(1, layers)))
        elif kind == 3:
            taps = rng.integers(-1, 2, size=(layers, streams)) + 1j * rng.integers(-1, 2, size=(layers, streams))
            h[b] = np.where(rng.random((layers, streams)) < 0.2, taps, 0)
        elif kind == 4:
            h[b] = full_scale(rng, (layers, streams))
        else:
            h[b] = gen.quantize((rng.standard_normal((layers, streams)) + 1j * rng.standard_normal((layers, streams)))
                                * 3000)
            h[b, rng.random(layers) < 0.5] = 0
        power = float(np.mean(np.abs(h[b]) ** 2)) * layers or 1.0
        word = [0, 1, int(min(0xFFFFFFFF, 16 * power / 10 ** rng.uniform(0, 3))), int(rng.integers(1 << 32)),
                0xFFFFFFFF][int(rng.choice(5, p=[0.25, 0.1, 0.4, 0.1, 0.15]))]
        noise.append(word)
        sigma = np.sqrt(max(word, 16) / 32)
        for p in range(b * per_block, min((b + 1) * per_block, jd.prb_count)):
            shape = y[p].shape
            count = 12 * jd.symbols
            pick = rng.random()
            if pick < 0.15:
                y[p] = full_scale(rng, shape)
            elif pick < 0.25:
                y[p] = 0
            elif pick < 0.4:
                y[p] = gen.quantize(sigma * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)))
            else:
                grid = [np.arange(-K.PAM_MAX[q], K.PAM_MAX[q] + 1, 2) for q in qm]
                sent = np.array([[rng.choice(g) + 1j * rng.choice(g) for g in grid] for _ in range(count)])
                if pick < 0.6:
                    sent = sent * np.where(rng.random(sent.shape) < 0.3, rng.uniform(1.5, 5, size=sent.shape), 1)
                wander = min(sigma, 2000.0) * (rng.standard_normal((count, streams))
                                               + 1j * rng.standard_normal((count, streams)))
                y[p] = gen.quantize((sent * norm) @ h[b] + wander).reshape(shape)
    jd.h = h
    jd.y = y
    jd.noise = noise
    fields = dict(mode=int(rng.random() < 0.75), cap=int(rng.integers(1, 17)), tp=tp,
                  budget=int(rng.choice([10 ** 6, rng.integers(0, 200)])), prb_start=int(rng.integers(0, 269)))
    return jd, fields


def corner_fuzz_case(name, size, seed, count, description):
    c = Case(name, size, description)
    c.add_cell(6, 0x04_4000_0000, 8 * MIB, dring_size=16, cring_size=16)
    dims = (16, 4) if size == 'reduced' else (32, 16)
    rng = np.random.default_rng(seed)
    descs = []
    for i in range(count):
        jd, fields = corner_fuzz_job(rng, *dims)
        descs.append(c.add_job(6, jd, slot=0x60 + i, tag=0xF0330000 + 0x100 * seed + i, **fields))
    poison_outputs(c, descs)
    c.start()
    c.doorbell(6)
    c.service(6, count)
    c.check_counters()
    assert all(r[4].status == 0 for r in c.block.records)
    return c


@builder
def corner_fuzz_reduced():
    return corner_fuzz_case('corner_fuzz_reduced', 'reduced', 750, 12, 'twelve jobs of random shape, mode, mask, cap '
                            'and budget whose blocks each draw a channel kind (Rayleigh at a random level, nearly '
                            'parallel, correlated with weak columns, one-LSB taps, full scale or with zero columns), a '
                            'noise word and IQ that is clean, sent beyond the grid, full scale, at the noise level or '
                            'zero')


@builder
def corner_fuzz_full():
    return corner_fuzz_case('corner_fuzz_full', 'full', 751, 6, 'the channel, noise and IQ kinds of '
                            'corner_fuzz_reduced in six jobs of random shape up to 32x16')


def tile_edge_budgets(iters, per_tile):
    """Budgets that run out exactly at the end of tiles 1 and 4, one iteration before and one after."""
    budgets = []
    for tile in (1, 4):
        end = sum(iters[:per_tile * (tile + 1)])
        budgets += [(tile, end - 1), (tile, end), (tile, end + 1)]
    return budgets


def budget_edge_case(name, size, jd, cap, description, cap1_tiles=3):
    c = Case(name, size, description)
    cs = c.add_cell(2, 0x01_E000_0000, 4 * MIB, dring_size=16, cring_size=16)
    per_tile = 12 * jd.symbols
    total = per_tile * jd.prb_count
    iters = iterations_per_re(jd, mode=1, cap=cap, budget=10 ** 6)
    runs = [dict(mode=1, cap=cap, budget=budget) for _, budget in tile_edge_budgets(iters, per_tile)]
    runs += [dict(mode=1, cap=cap, budget=sum(iters)), dict(mode=1, cap=cap, budget=sum(iters) - 1),
             dict(mode=1, cap=1, budget=cap1_tiles * per_tile), dict(mode=1, cap=16, budget=0),
             dict(mode=1, cap=cap, budget=0x7FFFFFFF), dict(mode=1, cap=cap, budget=0x80000000)]
    first = None
    descs = []
    for i, fields in enumerate(runs):
        inputs = {} if first is None else dict(iq=first.iq, h=first.h, noise=first.noise)
        d = c.add_job(2, jd, images=first is None, prb_start=51, slot=0xB00 + i, tag=0xB0DE0000 + i, **inputs,
                      **fields)
        first = first or d
        descs.append(d)

    # cap 0 is a descriptor error, whatever the budget
    zero = c.add_job(2, jd, images=False, mode=1, cap=0, budget=10 ** 6, prb_start=51, slot=0xBFF,
                     tag=0xB0DEFFFF, iq=first.iq, h=first.h, noise=first.noise)
    assert tlm.validate(zero, 2, cs.win_base, cs.win_limit, 32, 16)[:2] == (tlm.ST_DESC, tlm.E_CAP)
    poison_outputs(c, descs)
    c.start()
    c.doorbell(2)
    c.service(2, len(runs) + 1)
    c.check_counters()

    # REs after the tile that used up the budget get no allowance and are degraded
    comps = [r[4] for r in c.block.records]
    for (tile, budget), comp in zip(tile_edge_budgets(iters, per_tile), comps):
        later = total - per_tile * (tile + 1)
        end = sum(iters[:per_tile * (tile + 1)])
        assert comp.iters == budget, (tile, budget, comp.iters)
        if budget == end:
            assert comp.degraded == later
        elif budget < end:
            assert comp.degraded >= later + 1
        else:
            assert later - 1 <= comp.degraded <= later
    assert comps[6].degraded == 0 and comps[7].degraded >= 1
    assert comps[8].iters == cap1_tiles * per_tile and comps[8].degraded == total - cap1_tiles * per_tile
    assert comps[9].degraded == total and comps[9].iters == 0
    assert comps[10].degraded == comps[11].degraded == 0 and comps[10].iters == comps[11].iters == sum(iters)
    assert comps[12].status == tlm.ST_DESC and comps[12].code == tlm.E_CAP
    return c


@builder
def budget_tile_edge_reduced():
    jd = gen.make_job(640, streams=16, layers=4, qm=[3, 2, 3, 1], prb_count=10, symbols=1, chblk=1, snr_db=1)
    return budget_edge_case('budget_tile_edge_reduced', 'reduced', jd, 8, 'a 16x4 las job of ten 1-symbol '
                            'PRBs in 2-PRB blocks at cap 8 whose iter_budget runs out one iteration before, exactly '
                            'at and one iteration after the end of tile 1 (the first turn and block) and of tile 4 '
                            '(inside a turn and a block), covers the job exactly and one short, gives cap 1 three '
                            'tiles, is 0 at cap 16, and is 2^31 - 1 and 2^31, then a descriptor with cap 0')


@builder
def budget_tile_edge_full():
    jd = gen.make_job(641, streams=24, layers=12, qm=[3, 2, 3, 1] * 3, prb_count=10, symbols=1, chblk=1, snr_db=1)
    return budget_edge_case('budget_tile_edge_full', 'full', jd, 8, 'the budget edges of '
                            'budget_tile_edge_reduced at full size, a 24x12 las job whose REs spread over four '
                            'engines')


def corner_blocks(seed, streams, layers, qm):
    """Blocks at the value limits, one PRB and one symbol each: an all-zero channel with noise 0, 1 and
    0xFFFFFFFF, every entry at -32768-32768j with zero noise, a channel of rank 2 with zero noise and with
    noise 1, a channel of rank layers-1 with its true noise, and a channel at full scale under zero IQ."""
    count = 8
    jd = gen.make_job(seed, streams=streams, layers=layers, qm=qm, prb_count=count, symbols=1, snr_db=25)
    rng = np.random.default_rng(seed + 1)
    h = np.array(jd.h, dtype=complex)
    y = np.array(jd.y, dtype=complex)
    noise = list(jd.noise)
    shape = y.shape[1:]

    for b, word in ((0, 0), (1, 1), (2, 0xFFFFFFFF)):
        h[b] = 0
        y[b] = full_scale(rng, shape) if b != 1 else 0
        noise[b] = word
    h[3] = -32768 - 32768j
    y[3] = -32768 - 32768j
    noise[3] = 0

    def low_rank(rank, level):
        rank = min(rank, layers)
        left = rng.integers(-2, 3, size=(layers, rank)) + 1j * rng.integers(-2, 3, size=(layers, rank))
        left[:rank, :rank] = np.eye(rank)
        right = gen.quantize(level * (rng.standard_normal((rank, streams)) + 1j * rng.standard_normal((rank, streams))))
        return gen.quantize(left @ right)

    # The rank layers-1 channel gets a noise variance of 1/256 of its strongest column power, which
    # keeps every pivot above the drop threshold of 1/4096.
    for b, rank in ((4, 2), (5, 2), (6, layers - 1)):
        h[b] = low_rank(max(1, rank), 1500)
        sigma2 = 18.0 if b < 6 else float((np.abs(h[b]) ** 2).sum(axis=1).max()) / 256
        clean = jd.x[:, 12 * b:12 * b + 12, :] @ h[b]
        y[b] = gen.quantize(clean + np.sqrt(sigma2 / 2) * (rng.standard_normal(shape)
                                                           + 1j * rng.standard_normal(shape)))
        noise[b] = {4: 0, 5: 1, 6: int(16 * sigma2)}[b]
    h[7] = full_scale(rng, (layers, streams))
    y[7] = 0
    noise[7] = 0
    jd.h = h
    jd.y = y
    jd.noise = noise
    return jd


def assert_zero_channel_blocks(c, position):
    """An all-zero channel gives LLRs of 0. With noise 0 or 1 every pivot is dropped, so every layer
    reads -72.23 dB. With the largest noise word the pivots are kept, and the rounded-down reciprocals
    leave a bias of a few hundred units, about -48 dB."""
    d, outputs = job_outputs(c, position)
    records = sinr_entries(d, outputs)
    for b in (0, 1, 2):
        want = (records[b, :d.layers] == -18492) if b < 2 else (records[b, :d.layers] < -40 * 256)
        assert want.all() and not records[b, d.layers:].any(), (c.name, position, b, records[b])
        for layer in range(d.layers):
            assert not llr_grid(d, outputs, layer)[:, 12 * b:12 * b + 12].any()


def value_limits_case(name, size, shapes, seed, description):
    c = Case(name, size, description)
    c.add_cell(1, 0x01_F000_0000, 8 * MIB, dring_size=16, cring_size=16)
    runs = [dict(mode=1, cap=16, budget=10 ** 6), dict(mode=0, cap=16, budget=0), dict(mode=1, cap=1, budget=10 ** 6)]
    descs = []
    jobs = []
    for k, (streams, layers, qm) in enumerate(shapes):
        jd = corner_blocks(seed + k, streams, layers, qm)
        first = None
        for i, fields in enumerate(runs):
            inputs = {} if first is None else dict(iq=first.iq, h=first.h, noise=first.noise)
            d = c.add_job(1, jd, images=first is None, prb_start=170, slot=0xC00 + 16 * k + i,
                          tag=0xC0DE0000 + 16 * k + i, **inputs, **fields)
            first = first or d
            descs.append(d)
            jobs.append(jd)
    poison_outputs(c, descs)
    c.start()
    c.doorbell(1)
    c.service(1, len(descs))
    c.check_counters()
    for position, jd in enumerate(jobs):
        assert_zero_channel_blocks(c, position)
        assert c.block.records[position][4].flags == 2 and c.block.records[position][4].status == 0

    # equal columns at zero noise drop every pivot after the first, and rank layers-1 with noise drops none
    for jd in jobs[::3]:
        coefs = [fixed.chan_block(jd.h[b], jd.noise[b], jd.qm, 0, jd.layers, jd.streams,
                                  n_layers=c.params['n_layers']) for b in range(jd.nblocks)]
        assert coefs[3]['dropped'][:jd.layers] == [False] + [True] * (jd.layers - 1), coefs[3]['dropped']
        assert not coefs[6]['singular']
    return c


@builder
def value_limits_reduced():
    return value_limits_case('value_limits_reduced', 'reduced', [(16, 4, [0, 3, 1, 2]), (4, 4, [3, 3, 0, 2]),
                                                                  (1, 1, [3])], 650,
                             'blocks at the value limits in 16x4, 4x4 and 1x1 jobs: an all-zero channel with noise 0, '
                             '1 and 0xFFFFFFFF, every channel and IQ entry at -32768-32768j with zero noise, channels '
                             'of rank 2 with zero noise and noise 1, one of rank layers-1, and a full-scale channel '
                             'under zero IQ, as las at cap 16, mmse and las at cap 1')


@builder
def value_limits_full():
    return value_limits_case('value_limits_full', 'full', [(32, 16, [0, 3, 1, 2] * 4), (16, 16, [2, 3] * 8)], 655,
                             'the value limits of value_limits_reduced in a 32x16 and a 16x16 job')


def nr_order_case(name, size, shapes, seed, description):
    c = Case(name, size, description)
    c.add_cell(4, 0x02_1000_0000, 8 * MIB, dring_size=8, cring_size=8)
    jobs = []
    descs = []
    for k, (streams, layers, qm, prb_count, symbols, chblk, prb_start) in enumerate(shapes):
        jd = gen.make_job(seed + k, streams=streams, layers=layers, qm=qm, prb_count=prb_count, symbols=symbols,
                          chblk=chblk, snr_db=32)
        first = None
        for i, mode in enumerate((1, 0)):
            inputs = {} if first is None else dict(iq=first.iq, h=first.h, noise=first.noise)
            d = c.add_job(4, jd, images=first is None, mode=mode, cap=16, budget=10 ** 6, prb_start=prb_start,
                          slot=0xD00 + 2 * k + i, tag=0x0D0E0000 + 2 * k + i, **inputs)
            first = first or d
            descs.append(d)
            jobs.append(jd)
    poison_outputs(c, descs)
    c.start()
    c.doorbell(4)
    c.service(4, len(descs))
    c.check_counters()
    for position, jd in enumerate(jobs):
        assert_llr_signs(c, position, jd)
        assert_sinr_records(c, position, jd)
    return c


@builder
def nr_order_reduced():
    shapes = [(16, 4, [0, 1, 2, 3], 3, 3, 1, 5), (9, 3, [3, 0, 1], 2, 4, 0, 271), (16, 1, [2], 5, 2, 2, 40)]
    return nr_order_case('nr_order_reduced', 'reduced', shapes, 660, 'clean 16x4, 9x3 and 16x1 jobs of every '
                         'modulation, las and mmse, whose LLR bytes must carry the sign of each sent bit at the byte '
                         'of its symbol, subcarrier and NR bit index, and whose SINR records must lie within 0.1 dB '
                         'of a double-precision MMSE SINR, with 0 past the last layer')


@builder
def nr_order_full():
    shapes = [(32, 16, [3, 2, 1, 0] * 4, 2, 2, 1, 100), (20, 7, [1, 3, 0, 2, 3, 1, 2], 1, 3, 0, 272)]
    return nr_order_case('nr_order_full', 'full', shapes, 665, 'the LLR sign, byte order and SINR checks of '
                         'nr_order_reduced on clean 32x16 and 20x7 jobs')


def generated_folders(root):
    """Case folders written by this script; other folders are left alone."""
    names = []
    for entry in sorted(os.listdir(root)):
        meta = os.path.join(root, entry, 'case.txt')
        if os.path.isfile(meta):
            with open(meta) as f:
                if 'generator=%s\n' % GENERATOR in f.read():
                    names.append(entry)
    return names


def build(names=None):
    names = names or list(BUILDERS)
    return [BUILDERS[n]() for n in names]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--out', default=ROOT, help='folder to write the cases into')
    parser.add_argument('names', nargs='*', help='cases to write (default: all)')
    args = parser.parse_args()
    out = os.path.abspath(args.out)
    names = args.names or list(BUILDERS)
    os.makedirs(out, exist_ok=True)
    if not args.names:
        for name in generated_folders(out):
            if name not in BUILDERS:
                shutil.rmtree(os.path.join(out, name))
    for name in names:
        case = BUILDERS[name]()
        case.write_folder(out)
        print('%-28s %s' % (name, case.description))
    with open(os.path.join(out, 'README.md'), 'w') as f:
        f.write(README % HEADER)


README = '''# Test cases

The folders whose case.txt names `generator=dv/model/mkcases.py` are %s
(`python3 dv/model/mkcases.py`) and must not be edited by hand. The error, abort, deadline,
interrupt, ring and reset cases are written the same way by dv/model/mkerrors.py, the cases
whose host actions are timed against the block by dv/model/mktiming.py, and sched_counters,
singular_flag and weights_odd by dv/tb/jobq_cases.py. The `tb_*` folders are written by
dv/tb/tb_cases.py (`python3 dv/tb/tb_cases.py`), with expected register values taken from the
interface specification. Each case.txt names its generator, and `make cases` runs all five. The
files follow the test case format of the verification environment:

| File | Content |
|---|---|
| case.txt | `size=full` or `size=reduced` (the build the case needs), a one-line description and the generator |
| mem.hex | initial memory, one 64-byte beat per line, address then data with byte 63 first |
| host.txt | host actions in order; `doorbell CELL PROD` gives PROD in decimal |
| expect.hex | expected memory, address, data and a 64-bit byte mask |
| partial.hex | bytes of a killed job that must hold either this value or their initial value (only where needed) |
| regions.txt | byte ranges the block may write, then the window of each cell |

A `reduced` case fits both builds and gives the same results on either. The completion cycle
count (C3) is never compared. In a killed job the REs done, iteration and
degraded counts, the flags byte and a write error address depend on timing, so they are masked.
'''


if __name__ == '__main__':
    main()
