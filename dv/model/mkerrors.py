#!/usr/bin/env python3
"""Write the error, abort, deadline, interrupt, ring and reset case folders of dv/tests/cases from the model."""

import argparse
import os
import sys

sys.path.append(os.path.dirname(os.path.abspath(__file__)))

from dlmodel import gen, tlm  # noqa: E402
from dlmodel.case import Block, Case, assert_apart, format_action, put_bytes  # noqa: E402
from dlmodel.tlm import BEAT, Descriptor, cell_reg  # noqa: E402

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'tests', 'cases')
MIB = 1 << 20
THIS = 'dv/model/mkerrors.py'
POISON = 0xA5

BUILDERS = {}


def builder(fn):
    BUILDERS[fn.__name__] = fn
    return fn


def format_extra(a):
    kind = a[0]
    if kind == 'rderr_burst':
        return 'rderr_burst %010X %010X %d %d %d' % a[1:]
    if kind == 'memlat':
        return 'memlat ' + ' '.join('%d' % v for v in a[1:])
    if kind == 'poll':
        return 'poll %03X %08X %08X %d' % a[1:]
    if kind == 'write_read':
        return 'write_read %03X %08X %08X' % a[1:]
    if kind == 'irq_timer':
        return 'irq_timer %d %d %d' % a[1:]
    if kind == 'reset_block':
        return 'reset_block %d' % a[1]
    if kind == 'await_delivered':
        return 'await_delivered %010X %d' % a[1:]
    if kind == 'await_state':
        return 'await_state %s %d' % a[1:]
    if kind == 'stall':
        return 'stall %s %d' % a[1:]
    return format_action(a)


class ErrorCase(Case):
    """A case whose model records can be rewritten where the model cannot follow timing."""

    def __init__(self, name, size, description, timeout=400000, generator=THIS):
        super().__init__(name, size, description, timeout)
        self.generator = generator
        self.format_host_action = format_extra
        self.either_read = set()   # record positions that may be aborted with 0x50 or 0x51
        self.extra_partial = []    # (addr, bytes) written by jobs that have no record
        self.extra_regions = []
        self.old_records = []      # records from before a block reset

    def add_job(self, cell, jd, top=(), mutate=None, images=True, **fields):
        """As Case.add_job, and the output buffers of a job with images start as 0xA5, so that
        an unwritten byte differs from the expected value unless that value is 0xA5."""
        d = super().add_job(cell, jd, top=top, mutate=mutate, images=images, **fields)
        if images:
            for base, length in tlm.output_spans(d):
                self.mem.write(base, bytes([POISON]) * length)
        return d

    # host actions the model has no timing for
    def expect(self, addr, value, mask=0xFFFFFFFF):
        self.act('read', addr, value & mask, mask)

    def poll(self, addr, value, mask=0xFFFFFFFF, limit=200000):
        self.act('poll', addr, value & mask, mask, limit)

    def rderr_burst(self, base, limit, nth, beat, kind):
        self.act('rderr_burst', base, limit, nth, beat, kind)

    def clear_rderr(self, addr):
        self.act('rderr', addr, 0)
        del self.mem.read_errors[addr - addr % BEAT]

    def clear_wrerr(self, addr):
        self.act('wrerr', addr, 0)
        del self.mem.write_errors[addr - addr % BEAT]

    def program(self, cs, enable=True):
        c = cs.cell
        for off, value in (
                (tlm.C_WIN_BASE_LO, cs.win_base & 0xFFFFFFFF),
                (tlm.C_WIN_BASE_HI, cs.win_base >> 32),
                (tlm.C_WIN_LIMIT_LO, cs.win_limit & 0xFFFFFFFF),
                (tlm.C_WIN_LIMIT_HI, cs.win_limit >> 32),
                (tlm.C_DRING_BASE_LO, cs.dring_base & 0xFFFFFFFF),
                (tlm.C_DRING_BASE_HI, cs.dring_base >> 32),
                (tlm.C_DRING_SIZE, cs.dring_size),
                (tlm.C_CRING_BASE_LO, cs.cring_base & 0xFFFFFFFF),
                (tlm.C_CRING_BASE_HI, cs.cring_base >> 32),
                (tlm.C_CRING_SIZE, cs.cring_size),
                (tlm.C_IRQ_ENABLE, 3),
                (tlm.C_COALESCE, 1),
                (tlm.C_CTRL, int(enable))):
            self.write(cell_reg(c, off), value)

    def reset_block(self, cycles=3):
        """Reset of the block alone; the model starts over on the same memory."""
        self.act('reset_block', cycles)
        self.old_records += self.block.records
        self.block = Block(self.mem, **self.params)

    def record_at(self, cell, index):
        for pos, r in enumerate(self.block.records):
            if r[0] == cell and r[1] == index:
                return pos, r
        raise KeyError((cell, index))

    def replace(self, pos, comp, job='keep', partial=True):
        cell, index, addr, old_job, _ = self.block.records[pos]
        if job == 'keep':
            job = old_job
        if job is not None:
            job.completion = comp
            job.partial = partial
        self.block.records[pos] = (cell, index, addr, job, comp)

    def expected(self):
        exact = {}
        partial = {}

        def forget(addr, length):
            for a in range(addr, addr + length):
                base = a - a % BEAT
                for table in (exact, partial):
                    if base in table:
                        table[base][1] &= ~(1 << (a - base))

        records = [(False, r) for r in self.old_records]
        records += [(pos in self.either_read, r) for pos, r in enumerate(self.block.records)]
        for either, (cell, index, addr, job, comp) in records:
            if job is not None:
                for base, data in job.outputs:
                    put_bytes(partial if job.partial else exact, base, data)
            # a record written later to the same ring entry replaces the earlier one
            forget(addr, 32)
            mask = comp.byte_mask()
            if either:
                # 0x50 keeps the tag and slot, 0x51 has them 0
                kept = (4, 5, 6, 7, 30, 31)
                put_bytes(partial, addr, comp.pack(), [i in kept for i in range(32)])
                mask = [m and i not in kept and i != 1 for i, m in enumerate(mask)]
            put_bytes(exact, addr, comp.pack(), mask)
        for base, data in self.extra_partial:
            put_bytes(partial, base, data)
        return exact, partial

    def write_regions(self):
        regions = list(self.regions) + list(self.extra_regions)
        for cell, index, addr, job, comp in self.old_records + self.block.records:
            if job is not None:
                regions += [(base, base + length - 1) for base, length in tlm.output_spans(job.desc)]
        return regions

    def fix_read(self, addr, value):
        """Replace the expected value of every read of addr, where the model is known to differ."""
        self.actions = [('read', addr, value & a[3], a[3]) if a[0] == 'read' and a[1] == addr else a
                        for a in self.actions]

    def read_dlmiss(self, expected):
        for c in sorted(self.cells):
            self.expect(cell_reg(c, tlm.C_CNT_DLMISS), expected.get(c, 0))


def tiny_job(seed):
    return gen.make_job(seed, streams=2, layers=1, qm=[0], prb_count=1, symbols=1, snr_db=15)


def side_job(seed, streams=16, layers=4):
    return gen.make_job(seed, streams=streams, layers=layers, qm=[1, 2, 3, 0, 1, 2, 3, 0][:layers], prb_count=2,
                        symbols=2, snr_db=15)


# Cycles from a read error or deadline kill's cause at the ports to the point where no new
# write burst of the job may start, which takes in the read status and the register polling,
# the kill latency of an abort (*Delos-MIMO interface*, Abort), and the deadline of
# the job killed by its deadline
KILL_SETTLE = 500
KILL_ABORT = 18
KILL_DEADLINE = 30000

# Write bursts dl_dma keeps open, so a drain with this many held has a row waiting
WRITE_IDS = 8

# The register port takes a write every 3 cycles at best, so a doorbell written right after
# an abort takes effect 3 cycles after it.
ABORT_GAP = 3


def aborted(comp, daddr, code=tlm.E_ABORT_READ):
    killed = tlm.Completion(tlm.ST_ABORTED, comp.cell, comp.tag, comp.slot, code, daddr)
    killed.loose |= {'res_done', 'iters', 'degraded', 'flags'}
    return killed


# Abort with search contexts in every engine

@builder
def abort_contexts():
    c = ErrorCase('abort_contexts', 'full', 'cell 0 aborted with two 32x16 256QAM jobs searching in all four '
                  'engines, four more descriptors posted and a doorbell during the abort, cells 1 to 3 running')
    cs = c.add_cell(0, 0x0A_0000_0000, 4 * MIB, dring_size=16, cring_size=16)
    for cell in (1, 2, 3):
        c.add_cell(cell, 0x0A_0000_0000 + cell * 0x1000_0000, MIB)
    descs = []
    for i in range(2):
        jd = gen.make_job(600 + i, streams=32, layers=16, qm=[3] * 16, prb_count=3, symbols=4, snr_db=4)
        descs.append(c.add_job(0, jd, mode=1, cap=16, budget=10 ** 6, slot=80 + i, tag=0xAB0C0000 + i))
    for i in range(2, 8):
        c.add_job(0, tiny_job(600 + i), mode=1, cap=4, budget=100, slot=80 + i, tag=0xAB0C0000 + i)
    c.add_job(1, side_job(611, 16, 8), mode=1, cap=16, budget=10 ** 6, slot=91, tag=0xAB1C0001)
    c.add_job(2, side_job(612, 24, 4), mode=0, cap=1, budget=0, slot=92, tag=0xAB1C0002)
    c.add_job(3, side_job(613, 8, 4), mode=1, cap=8, budget=10 ** 6, slot=93, tag=0xAB1C0003)
    c.start()

    for cell in (1, 2, 3):
        c.doorbell(cell)

    # The response to the first LLR beat of job 0 is held until the abort, so job 0 still
    # searches or drains when job 1 starts reading IQ, however fast the block runs.
    first_row = descs[0].llr
    c.act('hold', first_row, first_row + BEAT - 1)
    c.doorbell(0, 6)
    c.act('abort_at', 0, 8, ABORT_GAP, 200000, '0:draining', '1:admitting')
    c.act('release', first_row)
    c.block.write(cell_reg(0, tlm.C_CTRL), 4)
    c.block.write(cell_reg(0, tlm.C_DRING_PROD), 8)
    c.service(0, 6)
    c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
    c.read(cell_reg(0, tlm.C_CTRL))
    c.read(cell_reg(0, tlm.C_STATUS))
    c.read(cell_reg(0, tlm.C_DRING_CONS))
    c.read(cell_reg(0, tlm.C_DRING_PROD))
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.service(0, 2)
    for cell in (1, 2, 3):
        c.service(cell, 1)

    # The model ran descriptors 0 to 5 at the doorbell. In the block the first is searching
    # at the abort and the others may or may not have been fetched.
    for index in range(6):
        pos, (_, _, _, job, comp) = c.record_at(0, index)
        c.replace(pos, aborted(comp, cs.dring_base + BEAT * index))
        if index:
            c.either_read.add(pos)
    c.check_counters()
    c.read_dlmiss({})
    return c


@builder
def abort_fetch():
    c = ErrorCase('abort_fetch', 'full', 'abort 20 cycles after the doorbell while the first descriptor fetch is '
                  'outstanding at a mean read latency of 2,000 cycles; that descriptor fails validation, so it '
                  'must complete aborted and not with a descriptor error; a doorbell during the abort')
    cs = c.add_cell(0, 0x0A_8000_0000, MIB)
    for i in range(5):
        bad = i in (0, 2)
        c.add_job(0, tiny_job(615 + i), mutate=(lambda d: setattr(d, 'cell', 3)) if bad else None, images=not bad,
                  mode=1, cap=4, budget=100, slot=85 + i, tag=0xAB0F0000 + i)
    c.start()
    c.act('memlat', 2000, 100)
    c.act('hold', cs.dring_base, cs.dring_base + BEAT - 1)
    c.doorbell(0, 4)
    c.act('abort_at', 0, 5, ABORT_GAP, 20000, '0:fetch_open')
    c.act('release', cs.dring_base)
    c.block.write(cell_reg(0, tlm.C_CTRL), 4)
    c.block.write(cell_reg(0, tlm.C_DRING_PROD), 5)
    c.service(0, 4)
    c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
    c.read(cell_reg(0, tlm.C_DRING_CONS))
    c.act('memlat', 300, 100)
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.service(0, 1)
    for index in range(4):
        pos, (_, _, _, job, comp) = c.record_at(0, index)
        c.replace(pos, aborted(comp, cs.dring_base + BEAT * index))
        if index:
            c.either_read.add(pos)
    c.check_counters()
    return c


@builder
def abort_cring_full():
    c = ErrorCase('abort_cring_full', 'full', '64 descriptors posted to a 64-entry ring with a 16-entry completion '
                  'ring, aborted while the first fetch is outstanding; the host waits 3,000 cycles before it '
                  'consumes, and cell 1 runs meanwhile')
    cs = c.add_cell(0, 0x0A_C000_0000, MIB, dring_size=64, cring_size=16)
    c.add_cell(1, 0x0A_D000_0000, MIB)
    for i in range(64):
        c.write_descriptor(0, Descriptor(cell=0, slot=i, tag=0xAC000000 + i, symbols=0))
    c.add_job(1, side_job(619, 16, 8), mode=1, cap=16, budget=10 ** 6, slot=90, tag=0xAC100000)
    c.start()
    c.act('memlat', 2000, 100)
    # The model keeps the cell disabled, so that it takes every descriptor through the abort.
    c.write(cell_reg(0, tlm.C_CTRL), 0)
    c.doorbell(0, 64)
    c.act('hold', cs.dring_base, cs.dring_base + BEAT - 1)
    c.act('write', cell_reg(0, tlm.C_CTRL), 1)
    c.act('abort_at', 0, '-', ABORT_GAP, 20000, '0:fetch_open')
    c.act('release', cs.dring_base)
    c.block.write(cell_reg(0, tlm.C_CTRL), 4)
    c.act('memlat', 300, 100)
    c.doorbell(1)
    c.wait(3000)
    c.read(cell_reg(0, tlm.C_CTRL))
    c.service(1, 1)
    c.service(0, 64)
    c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
    c.read(cell_reg(0, tlm.C_DRING_CONS))

    # The model completes all 64 unread. In the block the first fetch is outstanding at the
    # abort, and later ones may be fetched before the ring fills.
    positions = [pos for pos, r in enumerate(c.block.records) if r[0] == 0]
    assert len(positions) == 64
    for index, pos in enumerate(positions):
        comp = c.block.records[pos][4]
        comp.tag = 0xAC000000 + index
        comp.slot = index
        c.replace(pos, aborted(comp, cs.dring_base + BEAT * index))
        if index:
            c.either_read.add(pos)
    c.check_counters()
    return c


# Read and write errors

@builder
def decerr_h_four_cells():
    c = ErrorCase('decerr_h_four_cells', 'full', 'DECERR on beat 7 of the second H burst of block 0 in cell 1 '
                  'while cells 0, 2 and 3 run, then a valid job in cell 1')
    for cell in range(4):
        c.add_cell(cell, 0x0B_0000_0000 + cell * 0x1000_0000, MIB)
    c.add_job(0, side_job(620, 16, 8), mode=1, cap=16, budget=10 ** 6, slot=100, tag=0xDEC10000)
    bad = c.add_job(1, gen.make_job(621, streams=32, layers=16, qm=[2, 1] * 8, prb_count=2, symbols=2, snr_db=12),
                    mode=1, cap=16, budget=10 ** 6, slot=101, tag=0xDEC10001)
    c.add_job(1, side_job(622, 12, 4), mode=1, cap=16, budget=10 ** 6, slot=102, tag=0xDEC10002)
    c.add_job(2, side_job(623, 32, 8), mode=0, cap=1, budget=0, slot=103, tag=0xDEC10003)
    c.add_job(3, side_job(624, 20, 4), mode=1, cap=6, budget=10 ** 6, slot=104, tag=0xDEC10004)
    c.start()
    c.rderr(bad.h + 1024 + 7 * BEAT, tlm.DECERR)
    for cell in range(4):
        c.doorbell(cell)
    for cell, count in ((0, 1), (1, 2), (2, 1), (3, 1)):
        c.service(cell, count)
    c.check_counters()
    c.read_dlmiss({})
    return c


@builder
def rderr_nth_burst():
    c = ErrorCase('rderr_nth_burst', 'full', 'SLVERR on beat 9 of the third IQ burst of tile 2 in cell 0, DECERR '
                  'on the last beat of the second H burst of block 1 in cell 1, cells 2 and 3 running')
    for cell in range(4):
        c.add_cell(cell, 0x0C_0000_0000 + cell * 0x1000_0000, 2 * MIB)
    jd = gen.make_job(630, streams=32, layers=8, qm=[1, 2, 3, 0] * 2, prb_count=4, symbols=4, snr_db=12)
    bad_iq = c.add_job(0, jd, mode=1, cap=16, budget=10 ** 6, slot=110, tag=0x4E700000)
    jd = gen.make_job(631, streams=32, layers=16, qm=[0, 1, 2, 3] * 4, prb_count=2, symbols=2, snr_db=12)
    bad_h = c.add_job(1, jd, mode=1, cap=16, budget=10 ** 6, slot=111, tag=0x4E700001)
    c.add_job(2, side_job(632, 16, 8), mode=1, cap=16, budget=10 ** 6, slot=112, tag=0x4E700002)
    c.add_job(3, side_job(633, 16, 4), mode=0, cap=1, budget=0, slot=113, tag=0x4E700003)
    c.start()

    # The burst cut is the block's own, so the model only learns which tile or block fails
    # and the error address is masked.
    ts = tlm.tile_stride(4, 32)
    c.rderr_burst(bad_iq.iq + 2 * ts, bad_iq.iq + 3 * ts - 1, 3, 9, tlm.SLVERR)
    c.mem.read_errors[bad_iq.iq + 2 * ts] = tlm.SLVERR
    bs = tlm.block_stride(16, 32)
    c.rderr_burst(bad_h.h + bs, bad_h.h + 2 * bs - 1, 2, 15, tlm.DECERR)
    c.mem.read_errors[bad_h.h + bs] = tlm.DECERR
    for cell in range(4):
        c.doorbell(cell)
    for cell in range(4):
        c.service(cell, 1)
    for cell in (0, 1):
        pos, (_, _, _, job, comp) = c.record_at(cell, 0)
        comp.loose.add('err_addr')
    c.check_counters()
    return c


@builder
def wrerr_midturn():
    c = ErrorCase('wrerr_midturn', 'full', 'SLVERR on an LLR row of tile 4 of an 8-PRB job in cell 0, then a '
                  'valid job in cell 0, cell 1 running')
    c.add_cell(0, 0x0D_0000_0000, 4 * MIB)
    c.add_cell(1, 0x0D_1000_0000, MIB)
    jd = gen.make_job(640, streams=16, layers=4, qm=[1, 2, 3, 0], prb_count=8, symbols=2, snr_db=15)
    bad = c.add_job(0, jd, mode=1, cap=16, budget=10 ** 6, slot=120, tag=0x3E700000)
    c.add_job(0, side_job(641, 16, 4), mode=1, cap=16, budget=10 ** 6, slot=121, tag=0x3E700001)
    c.add_job(1, side_job(642, 16, 4), mode=1, cap=16, budget=10 ** 6, slot=122, tag=0x3E700002)
    c.start()
    c.wrerr(bad.llr_addr(2, 1, 4 * 12), tlm.SLVERR)
    c.doorbell(0)
    c.doorbell(1)
    c.service(0, 2)
    c.service(1, 1)
    c.check_counters()
    return c


@builder
def noise_sinr_errors():
    c = ErrorCase('noise_sinr_errors', 'full', 'SLVERR on the noise read of a job in cell 0, DECERR on the SINR '
                  'record of block 1 of a job in cell 1, each followed by a valid job, cell 2 running')
    for cell in range(3):
        c.add_cell(cell, 0x0D_8000_0000 + cell * 0x1000_0000, MIB)
    jd = gen.make_job(645, streams=16, layers=8, qm=[1, 2, 3, 0] * 2, prb_count=3, symbols=2, snr_db=15)
    bad_noise = c.add_job(0, jd, mode=1, cap=16, budget=10 ** 6, slot=125, tag=0x5E700000)
    c.add_job(0, side_job(646, 16, 4), mode=1, cap=16, budget=10 ** 6, slot=126, tag=0x5E700001)
    jd = gen.make_job(647, streams=16, layers=8, qm=[2, 1, 0, 3] * 2, prb_count=3, symbols=2, snr_db=15)
    bad_sinr = c.add_job(1, jd, mode=1, cap=16, budget=10 ** 6, slot=127, tag=0x5E700002)
    c.add_job(1, side_job(648, 12, 4), mode=0, cap=1, budget=0, slot=128, tag=0x5E700003)
    c.add_job(2, side_job(649, 16, 8), mode=1, cap=16, budget=10 ** 6, slot=129, tag=0x5E700004)
    c.start()
    c.rderr(bad_noise.noise, tlm.SLVERR)
    c.wrerr(bad_sinr.sinr + 32, tlm.DECERR)
    for cell in range(3):
        c.doorbell(cell)
    c.service(0, 2)
    c.service(1, 2)
    c.service(2, 1)
    c.check_counters()
    return c


# Deadlines

def deadline_job(seed):
    return gen.make_job(seed, streams=32, layers=16, qm=[3, 2] * 8, prb_count=4, symbols=4, snr_db=6)


DEADLINE_MID = 3800


@builder
def deadline_count():
    c = ErrorCase('deadline_count', 'full', 'deadline of %d cycles passes mid-search in cell 0 (W6) and cell 2 '
                  '(DEADLINE register), counted only; cell 1 without a deadline' % DEADLINE_MID)
    for cell in range(3):
        c.add_cell(cell, 0x0E_0000_0000 + cell * 0x1000_0000, 2 * MIB)
    c.add_job(0, deadline_job(650), mode=1, cap=16, budget=10 ** 6, deadline=DEADLINE_MID, slot=130,
              tag=0xDEAD0000)
    c.add_job(0, side_job(651, 16, 4), mode=1, cap=16, budget=10 ** 6, slot=131, tag=0xDEAD0001)
    c.add_job(1, side_job(652, 16, 8), mode=1, cap=16, budget=10 ** 6, slot=132, tag=0xDEAD0002)
    c.add_job(2, deadline_job(653), mode=1, cap=16, budget=10 ** 6, slot=133, tag=0xDEAD0003)
    c.start()
    c.write(cell_reg(2, tlm.C_DEADLINE), DEADLINE_MID)
    for cell in range(3):
        c.doorbell(cell)
    for cell in (0, 2):
        c.poll(cell_reg(cell, tlm.C_IRQ_STATUS), 4, 4)
        c.expect(cell_reg(cell, tlm.C_STATUS), 8, 8)
    c.expect(cell_reg(1, tlm.C_STATUS), 0, 8)
    c.expect(cell_reg(1, tlm.C_IRQ_STATUS), 0, 4)
    c.service(0, 2)
    c.service(1, 1)
    c.service(2, 1)
    for cell in (0, 2):
        c.expect(cell_reg(cell, tlm.C_STATUS), 0, 8)
        c.expect(cell_reg(cell, tlm.C_IRQ_STATUS), 0, 4)
        pos, (_, _, _, job, comp) = c.record_at(cell, 0)
        comp.flags |= 1
    c.check_counters()
    c.read_dlmiss({0: 1, 2: 1})
    return c


@builder
def deadline_abort():
    c = ErrorCase('deadline_abort', 'full', 'abort_on_deadline in cell 0: a job killed mid-search after %d '
                  'cycles, a job with a 1-cycle deadline killed at fetch, then a job without a deadline; cell 1 '
                  'running' % DEADLINE_MID)
    cs = c.add_cell(0, 0x0F_0000_0000, 4 * MIB)
    c.add_cell(1, 0x0F_1000_0000, MIB)
    c.add_job(0, deadline_job(660), mode=1, cap=16, budget=10 ** 6, deadline=DEADLINE_MID, slot=140,
              tag=0xDEAD1000)
    c.add_job(0, side_job(661, 16, 4), mode=1, cap=16, budget=10 ** 6, deadline=1, slot=141, tag=0xDEAD1001)
    c.add_job(0, side_job(662, 16, 4), mode=1, cap=16, budget=10 ** 6, slot=142, tag=0xDEAD1002)
    c.add_job(1, side_job(663, 16, 8), mode=1, cap=16, budget=10 ** 6, slot=143, tag=0xDEAD1003)
    c.start()
    c.write(cell_reg(0, tlm.C_CTRL), 3)
    c.doorbell(0)
    c.doorbell(1)
    c.poll(cell_reg(0, tlm.C_IRQ_STATUS), 4, 4)
    c.expect(cell_reg(0, tlm.C_STATUS), 8, 8)
    c.service(0, 3)
    c.service(1, 1)
    c.expect(cell_reg(0, tlm.C_STATUS), 0, 8)

    for index in (0, 1):
        pos, (_, _, _, job, comp) = c.record_at(0, index)
        killed = tlm.Completion(tlm.ST_DEADLINE, 0, comp.tag, comp.slot, tlm.E_DEADLINE, cs.dring_base + BEAT * index)
        killed.flags = 1
        if index == 0:
            killed.loose |= {'res_done', 'iters', 'degraded'}
            c.replace(pos, killed)
        else:
            c.replace(pos, killed, job=None)
    c.check_counters()
    c.read_dlmiss({0: 2})
    return c


# Interrupts and counters

@builder
def coalesce_irq():
    c = ErrorCase('coalesce_irq', 'full', 'completion interrupt by count 4, by a 2,000-cycle timer with three '
                  'completions pending, by count 0, and irq following IRQ_ENABLE')
    c.add_cell(0, 0x10_0000_0000, MIB, dring_size=16, cring_size=16)
    for i in range(9):
        c.add_job(0, tiny_job(670 + i), mutate=lambda d: setattr(d, 'cell', 6), images=False, mode=1, cap=4,
                  budget=100, slot=150 + i, tag=0xC0A10000 + i)
    c.start()
    ctrl = cell_reg(0, tlm.C_COALESCE)
    irq_status = cell_reg(0, tlm.C_IRQ_STATUS)
    prod = cell_reg(0, tlm.C_CRING_PROD)

    # by count
    c.write(ctrl, 4)
    c.doorbell(0, 3)
    c.poll(prod, 3)
    c.wait(3000)
    c.read(irq_status)
    c.read(tlm.R_IRQ_SUMMARY)
    c.doorbell(0, 4)
    c.poll(irq_status, 1, 1)
    c.read(prod)
    c.read(tlm.R_IRQ_SUMMARY)
    c.write(cell_reg(0, tlm.C_IRQ_ENABLE), 0)
    c.wait(2)
    c.read(tlm.R_IRQ_SUMMARY)
    c.write(cell_reg(0, tlm.C_IRQ_ENABLE), 3)
    c.wait(2)
    c.read(tlm.R_IRQ_SUMMARY)
    c.write(cell_reg(0, tlm.C_CRING_CONS), 4)
    c.write(irq_status, 1)
    c.read(irq_status)

    # by timer, the example of the interface specification
    c.write(ctrl, 2000 << 8 | 4)
    c.doorbell(0, 7)
    c.act('irq_timer', 0, 2000, 8)
    c.poll(prod, 7)
    c.expect(irq_status, 1, 1)
    c.write(cell_reg(0, tlm.C_CRING_CONS), 7)
    c.write(irq_status, 1)
    c.expect(irq_status, 0, 1)

    # count 0: every completion at once
    c.write(ctrl, 0)
    c.doorbell(0, 8)
    c.poll(irq_status, 1, 1)
    c.poll(prod, 8)
    c.write(cell_reg(0, tlm.C_CRING_CONS), 8)
    c.write(irq_status, 1)
    c.write(ctrl, 1)
    c.doorbell(0, 9)
    c.service(0, 1)
    c.check_counters()
    c.read_dlmiss({})
    return c


# Ring errors

@builder
def ring_errors():
    c = ErrorCase('ring_errors', 'full', 'ring errors 0x84 and 0x80 in cell 0 with recovery, 0x82 in cell 1, '
                  '0x81 in cell 2 and 0x83 in cell 3')
    c.add_cell(0, 0x11_0000_0000, MIB)
    for i in range(3):
        c.add_job(0, tiny_job(680 + i), mode=1, cap=4, budget=100, slot=160 + i, tag=0x4E000000 + i)
    c.add_cell(1, 0x11_1000_0000, MIB)
    lost = c.add_job(1, tiny_job(684), mode=1, cap=4, budget=100, slot=164, tag=0x4E000004)
    cs2 = c.add_cell(2, 0x11_2000_0000, MIB)
    cs2.dring_base = cs2.win_base - 0x1000
    c.add_job(2, tiny_job(685), images=False, mode=1, cap=4, budget=100, slot=165, tag=0x4E000005)
    cs3 = c.add_cell(3, 0x11_3000_0000, MIB)
    cs3.cring_base = cs3.win_limit + 1
    lost3 = c.add_job(3, tiny_job(686), mode=1, cap=4, budget=100, slot=166, tag=0x4E000006)
    lost_counts = {}
    for cell, desc in ((1, lost), (3, lost3)):
        job = tlm.run_job(desc, c.mem)
        c.extra_partial += job.outputs
        c.extra_regions += [(b, b + n - 1) for b, n in tlm.output_spans(desc)]
        lost_counts[cell] = job.completion
    c.start()

    def halted(cell):
        c.poll(cell_reg(cell, tlm.C_STATUS), 4, 4)
        for off in (tlm.C_CTRL, tlm.C_STATUS, tlm.C_ERR_CODE, tlm.C_ERR_ADDR_LO, tlm.C_ERR_ADDR_HI,
                    tlm.C_DRING_CONS, tlm.C_CRING_PROD, tlm.C_IRQ_STATUS):
            c.read(cell_reg(cell, off))

    # 0x84, then a correct producer index
    c.doorbell(0, 9)
    halted(0)
    c.doorbell(0, 2)
    c.write(cell_reg(0, tlm.C_IRQ_STATUS), 2)
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.service(0, 2)

    # 0x80, then the same descriptor again
    daddr = c.cells[0].dring_base + 2 * BEAT
    c.rderr(daddr, tlm.SLVERR)
    c.doorbell(0, 3)
    halted(0)
    c.clear_rderr(daddr)
    c.write(cell_reg(0, tlm.C_IRQ_STATUS), 2)
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.service(0, 1)

    # 0x82: the job's data is written, its record is not
    c.wrerr(c.cells[1].cring_base, tlm.SLVERR)
    c.doorbell(1)
    halted(1)

    # 0x81 and 0x83
    c.doorbell(2)
    halted(2)
    c.doorbell(3)
    halted(3)
    c.read(tlm.R_IRQ_SUMMARY)
    c.check_counters()

    # the lost records still count their REs in CNT_ITERS and CNT_DEGRADED
    for cell, comp in lost_counts.items():
        assert c.block.read(cell_reg(cell, tlm.C_CNT_ITERS)) == comp.iters
        assert c.block.read(cell_reg(cell, tlm.C_CNT_DEGRADED)) == comp.degraded
    return c


# Admission across two jobs of a cell

@builder
def tile_after_last_block():
    c = ErrorCase('tile_after_last_block', 'full', 'cell 0 rings a 2-PRB job in one 4-PRB block and a second job '
                  'while cell 1 holds the IQ slots, so the first job\'s second tile is admitted after its '
                  'block started and the second job was fetched', timeout=100000)
    c.add_cell(0, 0x14_0000_0000, MIB)
    c.add_cell(1, 0x14_1000_0000, 2 * MIB)
    c.add_job(1, gen.make_job(710, streams=16, layers=4, qm=[1, 2, 3, 0], prb_count=8, symbols=12, chblk=2,
                              snr_db=15), mode=0, cap=1, budget=0, slot=180, tag=0x71B10000)
    c.add_job(0, gen.make_job(711, streams=9, layers=2, qm=[1, 2], prb_count=2, symbols=1, chblk=2, snr_db=15),
              mode=0, cap=1, budget=0, prb_start=264, slot=181, tag=0x71B00000)
    c.add_job(0, gen.make_job(712, streams=26, layers=7, qm=[0, 1, 2, 3, 0, 1, 2], tp=0xE, prb_count=1,
                              symbols=3, chblk=2, snr_db=15), mode=1, cap=8, budget=10 ** 6, prb_start=168,
              slot=182, tag=0x71B00001)
    c.start()

    # Short read latency lets the second descriptor arrive well inside one dl_mf tile time
    c.act('memlat', 20, 20)
    c.act('reach', 'tile1_after_next_fetch', 'iq:0:0:1', '0:1:seen')
    c.doorbell(1)
    c.wait(300)
    c.doorbell(0)
    c.service(0, 2)
    c.service(1, 1)
    c.check_counters()
    return c


@builder
def kill_block_waiting():
    c = ErrorCase('kill_block_waiting', 'full', 'DECERR on tile 0 of a 2-PRB job in cell 0 while its first block '
                  'waits for dl_chan behind a 32x16 block of cell 1, then a valid job in cell 0', timeout=100000)
    c.add_cell(0, 0x14_2000_0000, MIB)
    c.add_cell(1, 0x14_3000_0000, MIB)
    c.add_job(1, gen.make_job(715, streams=32, layers=16, qm=[1, 2] * 8, prb_count=1, symbols=1,
                              snr_db=15), mode=0, cap=1, budget=0, slot=185, tag=0x71B30000)
    bad = c.add_job(0, gen.make_job(716, streams=16, layers=4, qm=[1, 2, 3, 0], prb_count=2, symbols=2,
                                    snr_db=15), mode=1, cap=16, budget=10 ** 6, slot=186, tag=0x71B20000)
    c.add_job(0, side_job(717, 16, 4), mode=1, cap=16, budget=10 ** 6, slot=187, tag=0x71B20001)
    c.start()
    c.act('memlat', 20, 20)
    c.rderr(bad.iq, tlm.DECERR)
    c.act('reach', 'kill_behind_cell1_block', 'rderr:0:0', '1:0:unwritten')
    c.doorbell(1)
    c.wait(150)
    c.doorbell(0)
    c.service(0, 2)
    c.service(1, 1)
    c.check_counters()
    return c


@builder
def kill_rderr_held_iq():
    c = ErrorCase('kill_rderr_held_iq', 'full', 'DECERR on beat 4 of the first IQ burst of a 4-PRB 12-symbol job in '
                  'cell 0 at 300 cycles mean latency, so the kill lands while dl_tile still offers a later tile, '
                  'then two valid jobs in cell 0, the second on the killed job number', timeout=200000)
    c.add_cell(0, 0x14_4000_0000, 2 * MIB)
    bad = c.add_job(0, gen.make_job(718, streams=32, layers=4, qm=[1, 2, 3, 0], prb_count=4, symbols=12,
                                    snr_db=15), mode=1, cap=16, budget=10 ** 6, slot=188, tag=0x71B40000)
    c.add_job(0, side_job(719, 16, 4), mode=1, cap=16, budget=10 ** 6, slot=189, tag=0x71B40001)
    c.add_job(0, side_job(720, 32, 4), mode=1, cap=16, budget=10 ** 6, slot=190, tag=0x71B40002)
    c.start()
    c.act('memlat', 300, 100)
    c.rderr(bad.iq + 4 * BEAT, tlm.DECERR)
    c.act('reach', 'kill_with_iq_left', 'rderr:0:0', '0:0:admitting')
    c.doorbell(0)
    c.service(0, 3)
    c.check_counters()
    return c


# Kills that meet staged LLR rows

def two_turn_job(seed, qm):
    """16x4, 16 PRBs of 4 symbols, so a job takes two 8-tile turns of 16 LLR rows each."""
    return gen.make_job(seed, streams=16, layers=4, qm=qm, prb_count=16, symbols=4, snr_db=15)


def second_turn_rows(d):
    """Byte ranges of the LLR rows of PRBs 8 to 15, one per layer and symbol."""
    rows = []
    for layer in range(d.layers):
        for symbol in range(d.symbols):
            rows.append((d.llr_addr(layer, symbol, 8 * 12), d.llr_addr(layer, symbol, 16 * 12) - 1))
    return rows


def llr_range(d):
    return d.llr, d.llr + d.llr_stride * (d.layers - 1) + tlm.ceil_to(d.llr_size(d.layers - 1), BEAT) - 1


WRERR_GAPS = (1, 3, 6)


@builder
def wrerr_pair():
    c = ErrorCase('wrerr_pair', 'reduced', 'cells 0 and 1 each fail the first LLR row of a two-turn job, with the '
                  'two error responses delivered %s cycles apart in three rounds, cells 2 and 3 running'
                  % ', '.join(str(g) for g in WRERR_GAPS), timeout=600000)
    for cell in range(4):
        c.add_cell(cell, 0x15_0000_0000 + cell * 0x1000_0000, 4 * MIB)
    bad = {0: [], 1: []}
    for rnd in range(len(WRERR_GAPS)):
        for cell in (0, 1):
            bad[cell].append(c.add_job(cell, two_turn_job(730 + 2 * rnd + cell, [1, 2, 3, 0]), mode=1, cap=16,
                                       budget=10 ** 6, slot=230 + rnd, tag=0x3E800000 + 16 * cell + rnd))
    c.add_job(2, side_job(737, 16, 4), mode=1, cap=16, budget=10 ** 6, slot=237, tag=0x3E810002)
    c.add_job(3, side_job(738, 12, 4), mode=0, cap=1, budget=0, slot=238, tag=0x3E810003)
    c.start()

    # The memory holds both failing responses until both bursts have been issued, then
    # delivers them the given number of cycles apart, so the second error reaches the block
    # before the kill of the first can have landed.
    for rnd, gap in enumerate(WRERR_GAPS):
        rows = [bad[cell][rnd].llr for cell in (0, 1)]
        for cell, row in zip((0, 1), rows):
            c.wrerr(row, tlm.SLVERR if cell == 0 else tlm.DECERR)
            c.act('hold', row, row + BEAT - 1)
        if rnd == 0:
            c.doorbell(2)
            c.doorbell(3)
        c.doorbell(0, rnd + 1)
        c.doorbell(1, rnd + 1)
        for row in rows:
            c.act('await_held', row, 20000)
        c.act('release_spaced', gap, rows[0], rows[1])
        c.service(0, 1)
        c.service(1, 1)
        for cell in (0, 1):
            c.act('tiles_written', cell, rnd)
            for first, last in second_turn_rows(bad[cell][rnd]):
                c.act('unwritten', first, last)
    c.service(2, 1)
    c.service(3, 1)
    c.check_counters()
    c.read_dlmiss({})
    return c


@builder
def kill_staged_rows():
    c = ErrorCase('kill_staged_rows', 'reduced', 'three two-turn jobs of cell 0 killed while the memory holds the '
                  'eight open write responses of their first turn, so LLR rows wait: by a read error on the '
                  'second turn, by an abort and by a deadline; no write burst of a job may start after its kill',
                  timeout=600000)
    cs = c.add_cell(0, 0x16_0000_0000, 4 * MIB)
    c.add_cell(1, 0x16_1000_0000, MIB)
    jobs = [c.add_job(0, two_turn_job(740 + i, [3, 3, 3, 3]), mode=1, cap=16, budget=10 ** 6, slot=240 + i,
                      tag=0x57A90000 + i, deadline=KILL_DEADLINE if i == 2 else 0) for i in range(3)]
    last = c.add_job(0, side_job(743, 16, 4), mode=1, cap=16, budget=10 ** 6, slot=243, tag=0x57A90003)
    c.add_job(1, side_job(744, 16, 4), mode=1, cap=16, budget=10 ** 6, slot=244, tag=0x57A90004)
    c.start()
    c.doorbell(1)

    # read error on the first IQ beat of the second turn, delivered once the first turn's
    # rows are held
    d = jobs[0]
    first, limit = llr_range(d)
    tile8 = d.iq + 8 * tlm.tile_stride(d.symbols, d.streams)
    c.rderr(tile8, tlm.SLVERR)
    c.act('hold', first, limit)
    c.act('hold', tile8, tile8 + BEAT - 1)
    c.act('reach', 'rderr_with_rows_held', 'rderr:0:0', '0:0:written')
    c.doorbell(0, 1)
    c.act('await_held', first, 200000, WRITE_IDS)
    c.act('await_held', tile8, 200000)
    c.act('release', tile8)

    # The settling time counts from the last beat of the failing burst, because the cell may
    # learn of the read status only then.
    c.act('await_delivered', tile8, 200000)
    c.wait(KILL_SETTLE)
    c.act('freeze', 0, 0)
    c.act('release', first)
    c.service(0, 1)
    c.act('tiles_written', 0, 0)

    # abort once the first turn's rows are held
    d = jobs[1]
    first, limit = llr_range(d)
    c.act('hold', first, limit)
    c.doorbell(0, 2)
    c.act('await_held', first, 200000, WRITE_IDS)
    c.act('abort_at', 0, '-', ABORT_GAP, 200000, '1:written')
    c.block.write(cell_reg(0, tlm.C_CTRL), 4)
    c.wait(KILL_ABORT)
    c.act('freeze', 0, 1)
    c.act('release', first)
    c.service(0, 1)
    c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
    c.act('tiles_written', 0, 1)
    c.write(cell_reg(0, tlm.C_CTRL), 3)

    # deadline kill; the deadline must still lie ahead when the rows are held
    d = jobs[2]
    first, limit = llr_range(d)
    c.act('hold', first, limit)
    c.doorbell(0, 3)
    c.act('await_held', first, 200000, WRITE_IDS)
    c.expect(cell_reg(0, tlm.C_IRQ_STATUS), 0, 4)
    c.poll(cell_reg(0, tlm.C_IRQ_STATUS), 4, 4)
    c.wait(KILL_SETTLE)
    c.act('freeze', 0, 2)
    c.act('release', first)
    c.service(0, 1)
    c.act('tiles_written', 0, 2)
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.doorbell(0, 4)
    c.service(0, 1)
    c.service(1, 1)

    for index in range(3):
        pos, (_, _, _, job, comp) = c.record_at(0, index)
        daddr = cs.dring_base + BEAT * index
        if index == 1:
            c.replace(pos, aborted(comp, daddr))
        elif index == 2:
            killed = tlm.Completion(tlm.ST_DEADLINE, 0, comp.tag, comp.slot, tlm.E_DEADLINE, daddr)
            killed.flags = 1
            killed.loose |= {'res_done', 'iters', 'degraded'}
            c.replace(pos, killed)
    assert c.record_at(0, 3)[1][4].tag == last.tag
    c.check_counters()
    c.read_dlmiss({0: 1})
    return c


# Block-only reset

@builder
def reset_quiesce():
    c = ErrorCase('reset_quiesce', 'full', 'global enable cleared while cells 0 and 1 run, idle awaited, the block '
                  'alone reset with the memory running, then a new job in cell 0')
    cs = c.add_cell(0, 0x12_0000_0000, 2 * MIB)
    c.add_cell(1, 0x12_1000_0000, MIB)
    c.add_job(0, side_job(690, 32, 8), mode=1, cap=16, budget=10 ** 6, slot=170, tag=0x4E5E0000)
    c.add_job(0, side_job(691, 16, 4), mode=1, cap=16, budget=10 ** 6, slot=171, tag=0x4E5E0001)
    c.add_job(1, side_job(692, 16, 8), mode=0, cap=1, budget=0, slot=172, tag=0x4E5E0002)
    c.start()
    c.doorbell(0, 1)
    c.doorbell(1)
    c.wait(1500)
    for cell in (0, 1):
        c.expect(cell_reg(cell, tlm.C_STATUS), 1, 1)
    c.write(tlm.R_CTRL, 0)
    c.poll(tlm.R_STATUS, 1, 1)
    c.service(0, 1)
    c.service(1, 1)
    c.reset_block(3)
    for off in (tlm.C_CTRL, tlm.C_DRING_PROD, tlm.C_DRING_CONS, tlm.C_CRING_PROD, tlm.C_CNT_JOBS,
                tlm.C_CNT_ITERS, tlm.C_WIN_BASE_LO, tlm.C_DRING_SIZE):
        for cell in (0, 1):
            c.read(cell_reg(cell, off))
    c.read(tlm.R_CTRL)
    c.read(tlm.R_STATUS)

    # the second descriptor becomes entry 0 of a ring one entry further on
    cs.dring_base += BEAT
    c.program(cs)
    c.write(tlm.R_CTRL, 1)
    c.doorbell(0, 1)
    c.service(0, 1)
    c.check_counters()
    return c


# Ring of 1024 entries

@builder
def ring_wrap_1024():
    c = ErrorCase('ring_wrap_1024', 'full', '1,030 descriptors through 1024-entry descriptor and completion rings, '
                  'valid jobs at entries 1020 to 1023, the rest failing the cell check', timeout=400000)
    cs = c.add_cell(0, 0x13_0000_0000, MIB, dring_size=1024, cring_size=1024)
    for i in range(1024):
        if 1020 <= i < 1024:
            c.add_job(0, tiny_job(700 + i), mode=i & 1, cap=4, budget=100, slot=i, tag=0x10240000 + i)
        else:
            c.write_descriptor(0, Descriptor(cell=7, slot=i, tag=0x10240000 + i))
    assert cs.prod == 1024
    c.start()
    c.act('memlat', 30, 20)
    c.doorbell(0, 1000)
    c.service(0, 1000)
    c.doorbell(0, 1030)
    c.service(0, 30)
    c.check_counters()
    c.read(cell_reg(0, tlm.C_DRING_PROD))
    c.read(cell_reg(0, tlm.C_CRING_CONS))
    return c


# Deadlines that must not apply

def halted_at(c, cell, code, irq=True):
    """Wait for the halt and read the ring error registers and indices the model gives. A service
    action clears IRQ_STATUS[1] too, so irq is False where one ran after the error."""
    c.poll(cell_reg(cell, tlm.C_STATUS), 4, 5)
    assert c.block.cells[cell].err_code == code
    for off in (tlm.C_CTRL, tlm.C_ERR_CODE, tlm.C_ERR_ADDR_LO, tlm.C_ERR_ADDR_HI, tlm.C_DRING_CONS,
                tlm.C_DRING_PROD, tlm.C_CRING_PROD):
        c.read(cell_reg(cell, off))
    if irq:
        c.expect(cell_reg(cell, tlm.C_IRQ_STATUS), 2, 2)


def killed_at_fetch(c, cell, index):
    pos, (_, _, _, job, comp) = c.record_at(cell, index)
    killed = tlm.Completion(tlm.ST_DEADLINE, cell, comp.tag, comp.slot, tlm.E_DEADLINE,
                            c.cells[cell].dring_base + BEAT * index)
    killed.flags = 1
    c.replace(pos, killed, job=None)


@builder
def deadline_exempt():
    c = ErrorCase('deadline_exempt', 'reduced', 'cell 0 with abort_on_deadline and DEADLINE 1: descriptors failing '
                  'validation and aborted unread never miss, W6 overrides the register, a job fetched before '
                  'DEADLINE is written keeps no deadline; in cell 1 rewrites of an unchanged DRING_PROD add no '
                  'doorbell record')
    c.add_cell(0, 0x30_0000_0000, 2 * MIB, dring_size=16, cring_size=16)
    c.add_cell(1, 0x30_1000_0000, MIB)
    c.add_job(0, tiny_job(1000), mutate=lambda d: setattr(d, 'cell', 4), images=False, mode=1, cap=4, budget=100,
              slot=400, tag=0x0E000000)
    c.add_job(0, tiny_job(1001), mutate=lambda d: setattr(d, 'llr', c.cells[0].win_limit + 1), images=False,
              mode=1, cap=4, budget=100, slot=401, tag=0x0E000001)
    c.add_job(0, tiny_job(1002), mode=1, cap=4, budget=100, deadline=10 ** 6, slot=402, tag=0x0E000002)
    c.add_job(0, tiny_job(1003), mode=0, cap=1, budget=0, slot=403, tag=0x0E000003)
    for i in range(4, 7):
        c.add_job(0, tiny_job(1000 + i), images=False, mode=1, cap=4, budget=100, slot=400 + i,
                  tag=0x0E000000 + i)
    c.add_job(0, gen.make_job(1007, streams=16, layers=4, qm=[3, 2, 3, 1], prb_count=4, symbols=4, snr_db=6),
              mode=1, cap=16, budget=10 ** 6, slot=407, tag=0x0E000007)
    c.add_job(0, tiny_job(1008), mode=0, cap=1, budget=0, slot=408, tag=0x0E000008)
    c.add_job(1, tiny_job(1010), mode=1, cap=4, budget=100, slot=410, tag=0x0E100000)
    c.add_job(1, tiny_job(1011), mode=1, cap=4, budget=100, deadline=15000, slot=411, tag=0x0E100001)
    c.start()

    # validation failures, W6 over the register, and a kill at fetch
    c.write(cell_reg(0, tlm.C_DEADLINE), 1)
    c.write(cell_reg(0, tlm.C_CTRL), 3)
    c.doorbell(0, 4)
    c.service(0, 4)
    c.expect(cell_reg(0, tlm.C_CNT_DLMISS), 1)

    # an abort of three unread descriptors with the register still at 1
    c.write(cell_reg(0, tlm.C_CTRL), 2)
    c.doorbell(0, 7)
    c.wait(2000)
    c.expect(cell_reg(0, tlm.C_DRING_CONS), 4)
    c.write(cell_reg(0, tlm.C_CTRL), 6)
    c.service(0, 3)
    c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
    c.expect(cell_reg(0, tlm.C_STATUS), 0, 8)
    c.expect(cell_reg(0, tlm.C_CNT_DLMISS), 1)

    # the register is read at fetch time
    c.write(cell_reg(0, tlm.C_DEADLINE), 0)
    c.write(cell_reg(0, tlm.C_CTRL), 3)
    c.doorbell(0, 8)
    c.poll(cell_reg(0, tlm.C_DRING_CONS), 8)
    c.write(cell_reg(0, tlm.C_DEADLINE), 1)
    c.expect(cell_reg(0, tlm.C_CRING_PROD), 7)
    c.service(0, 1)
    c.doorbell(0, 9)
    c.service(0, 1)

    # a second doorbell 20,000 cycles after the first, with unchanged rewrites between them
    c.write(cell_reg(1, tlm.C_CTRL), 0)
    c.doorbell(1, 1)
    for _ in range(5):
        c.doorbell(1, 1)
    c.wait(20000)
    c.doorbell(1, 2)
    c.write(cell_reg(1, tlm.C_CTRL), 1)
    c.service(1, 2)

    killed_at_fetch(c, 0, 3)
    killed_at_fetch(c, 0, 8)
    for index in range(4, 7):
        pos, (_, _, _, job, comp) = c.record_at(0, index)
        assert comp.code == tlm.E_ABORT_UNREAD
    c.check_counters()
    c.read_dlmiss({0: 2})
    return c


@builder
def deadline_at_fetch():
    c = ErrorCase('deadline_at_fetch', 'reduced', 'without abort_on_deadline, jobs fetched after their deadline of 1 '
                  'cycle (from DEADLINE and from W6) run to the end bit-exact with C0[24] set and are counted once '
                  'each, beside a job of cell 1 without a deadline')
    c.add_cell(0, 0x30_8000_0000, 2 * MIB)
    c.add_cell(1, 0x30_9000_0000, MIB)
    c.add_job(0, gen.make_job(1012, streams=16, layers=4, qm=[3, 2, 1, 0], prb_count=3, symbols=4, snr_db=8),
              mode=1, cap=16, budget=10 ** 6, slot=412, tag=0x0E010000)
    c.add_job(0, gen.make_job(1013, streams=12, layers=3, qm=[1, 1, 2], prb_count=2, symbols=2, snr_db=10),
              mode=0, cap=1, budget=0, deadline=1, slot=413, tag=0x0E010001)
    c.add_job(0, tiny_job(1014), mode=1, cap=4, budget=100, slot=414, tag=0x0E010002)
    c.add_job(1, tiny_job(1015), mode=1, cap=4, budget=100, slot=415, tag=0x0E010003)
    c.start()
    c.write(cell_reg(0, tlm.C_DEADLINE), 1)
    c.write(cell_reg(0, tlm.C_IRQ_ENABLE), 7)
    c.doorbell(1)
    c.doorbell(0, 1)
    c.poll(cell_reg(0, tlm.C_STATUS), 8, 8)
    c.expect(cell_reg(0, tlm.C_IRQ_STATUS), 4, 4)
    c.expect(tlm.R_IRQ_SUMMARY, 1, 1)
    c.service(0, 1)
    c.doorbell(0, 3)
    c.service(0, 2)
    c.service(1, 1)
    c.expect(cell_reg(0, tlm.C_STATUS), 0, 8)
    for index in range(3):
        c.record_at(0, index)[1][4].flags |= 1
    c.check_counters()
    c.read_dlmiss({0: 3})
    return c


@builder
def deadline_records_drop():
    c = ErrorCase('deadline_records_drop', 'reduced', 'four doorbells to a disabled cell fill its doorbell records, which '
                  'must all be dropped once their descriptors are taken, so that a doorbell 8,000 cycles later counts '
                  'its 4,000-cycle deadline from its own time; then the same after three records')
    c.add_cell(0, 0x30_A000_0000, 2 * MIB, dring_size=16, cring_size=16)
    for i in range(9):
        c.add_job(0, tiny_job(1016 + i), mode=i & 1, cap=4, budget=100, deadline=4000 if i in (4, 8) else 0,
                  slot=416 + i, tag=0x0E020000 + i)
    c.start()
    for first, count in ((0, 4), (5, 3)):
        c.write(cell_reg(0, tlm.C_CTRL), 0)
        for prod in range(first + 1, first + count + 1):
            c.doorbell(0, prod)
            c.wait(100)
        c.write(cell_reg(0, tlm.C_CTRL), 1)
        c.service(0, count)
        c.wait(8000)
        c.doorbell(0, first + count + 1)
        c.service(0, 1)
    c.check_counters()
    c.read_dlmiss({})
    return c


# Rings against the window edges

@builder
def ring_window_edges():
    c = ErrorCase('ring_window_edges', 'reduced', 'a descriptor ring whose entry 4 and a completion ring whose entry 2 '
                  'lie just past the window top give 0x81 and 0x83 there and not before; a 4-entry descriptor '
                  'ring posted exactly full over two index wraps, then 0x84 at one descriptor more')
    cs0 = c.add_cell(0, 0x31_0000_0000, MIB)
    cs0.dring_base = cs0.win_limit + 1 - 4 * BEAT
    for i in range(4):
        c.add_job(0, tiny_job(1020 + i), mode=1, cap=4, budget=100, slot=420 + i, tag=0x0E200000 + i)
    cs1 = c.add_cell(1, 0x31_1000_0000, MIB, cring_size=4)
    c.regions.remove((cs1.cring_base, cs1.cring_base + 32 * 4 - 1))
    cs1.cring_base = cs1.win_limit + 1 - 2 * 32
    c.regions.append((cs1.cring_base, cs1.win_limit))
    for i in range(2):
        c.add_job(1, tiny_job(1024 + i), mode=1, cap=4, budget=100, slot=424 + i, tag=0x0E210000 + i)
    lost = c.add_job(1, tiny_job(1026), mode=1, cap=4, budget=100, slot=426, tag=0x0E210002)
    job = tlm.run_job(lost, c.mem)
    c.extra_partial += job.outputs
    c.extra_regions += [(b, b + n - 1) for b, n in tlm.output_spans(lost)]
    c.add_cell(2, 0x31_2000_0000, MIB, dring_size=4, cring_size=2)
    for i in range(4):
        c.write_descriptor(2, Descriptor(cell=5, slot=430 + i, tag=0x0E220000 + i))
    c.start()

    # descriptor ring: entry 3 ends on the window limit, entry 4 starts past it
    c.doorbell(0, 5)
    c.service(0, 4)
    halted_at(c, 0, tlm.RING_DESC_WINDOW, irq=False)

    # completion ring: entry 1 ends on the window limit
    c.doorbell(1, 3)
    c.service(1, 2)
    halted_at(c, 1, tlm.RING_CMPL_WINDOW, irq=False)

    # exactly full descriptor ring behind a 2-entry completion ring, twice round the index
    for prod in (4, 0):
        c.doorbell(2, prod)
        c.service(2, 4)
        c.read(cell_reg(2, tlm.C_DRING_CONS))
        c.read(cell_reg(2, tlm.C_CRING_PROD))
        c.expect(cell_reg(2, tlm.C_STATUS), 0, 4)
    c.doorbell(2, 5)
    halted_at(c, 2, tlm.RING_OVERFLOW)
    c.write(cell_reg(2, tlm.C_IRQ_STATUS), 7)
    c.doorbell(2, 4)
    c.write(cell_reg(2, tlm.C_CTRL), 1)
    c.service(2, 4)
    c.read(cell_reg(2, tlm.C_DRING_CONS))
    c.read(cell_reg(2, tlm.C_ERR_CODE))
    c.check_counters()
    return c


# A completion write error with a second job of the cell in flight

@builder
def cring_error_kills():
    c = ErrorCase('cring_error_kills', 'reduced', 'SLVERR on the completion record of a short job of cell 0 while a '
                  'long job of the cell runs: the cell halts with 0x82, the long job is killed without a record '
                  'and writes nothing 500 cycles on, and a new job runs once CRING_SIZE is written again; cell 1 '
                  'running', timeout=400000)
    cs = c.add_cell(0, 0x33_0000_0000, 4 * MIB)
    c.add_cell(1, 0x33_1000_0000, MIB)
    short = c.add_job(0, tiny_job(1040), mode=1, cap=4, budget=100, slot=450, tag=0x0E500000)
    long = c.add_job(0, gen.make_job(1041, streams=16, layers=4, qm=[3] * 4, prb_count=8, symbols=12, snr_db=2),
                     mode=1, cap=16, budget=10 ** 6, slot=451, tag=0x0E500001)
    c.add_job(0, tiny_job(1042), mode=0, cap=1, budget=0, slot=452, tag=0x0E500002)
    c.add_job(1, side_job(1043, 16, 4), mode=1, cap=16, budget=10 ** 6, slot=453, tag=0x0E510000)
    for desc in (short, long):
        job = tlm.run_job(desc, c.mem, 4)
        c.extra_partial += job.outputs
        c.extra_regions += [(b, b + n - 1) for b, n in tlm.output_spans(desc)]
    c.start()
    c.wrerr(cs.cring_base, tlm.SLVERR)
    c.doorbell(1)
    c.doorbell(0, 2)

    # The model stops at the failed record and never takes the long job, which the block did.
    c.block.cells[0].regs[tlm.C_DRING_CONS] = 2
    halted_at(c, 0, tlm.RING_WRITE)
    c.wait(KILL_SETTLE)
    c.act('freeze', 0, 1)
    c.poll(cell_reg(0, tlm.C_STATUS), 4, 5)
    c.expect(cell_reg(0, tlm.C_DRING_CONS), 2)
    c.expect(cell_reg(0, tlm.C_CRING_PROD), 0)
    c.expect(cell_reg(0, tlm.C_CNT_JOBS), 0)

    c.act('wrerr', cs.cring_base, 0)
    del c.mem.write_errors[cs.cring_base]
    c.write(cell_reg(0, tlm.C_IRQ_STATUS), 7)
    c.write(cell_reg(0, tlm.C_CRING_SIZE), cs.cring_size)
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.doorbell(0, 3)
    c.service(0, 1)
    c.service(1, 1)
    c.expect(cell_reg(0, tlm.C_DRING_CONS), 3)
    c.expect(cell_reg(0, tlm.C_CRING_PROD), 1)
    c.expect(cell_reg(0, tlm.C_CNT_JOBS), 1)
    c.expect(cell_reg(0, tlm.C_ERR_CODE), tlm.RING_WRITE)
    assert c.record_at(0, 0)[1][4].tag == 0x0E500002
    return c


# Coalescing at the limits of its fields

@builder
def coalesce_limits():
    c = ErrorCase('coalesce_limits', 'reduced', 'completion interrupt at count 255 and not at 254, timer 1, '
                  'timer 0xFFFFFF against count 3 and count 255, and a shorter timer written while a completion '
                  'has been pending longer', timeout=600000)
    c.add_cell(0, 0x32_0000_0000, MIB, dring_size=256, cring_size=256)
    for i in range(256):
        c.write_descriptor(0, Descriptor(cell=6, slot=i, tag=0x0E300000 + i))
    c.start()
    c.act('memlat', 20, 20)
    coalesce = cell_reg(0, tlm.C_COALESCE)
    irq_status = cell_reg(0, tlm.C_IRQ_STATUS)
    prod = cell_reg(0, tlm.C_CRING_PROD)
    cons = cell_reg(0, tlm.C_CRING_CONS)

    def consume(index):
        c.write(cons, index % 512)
        c.write(irq_status, 1)
        c.expect(irq_status, 0)

    # count 255
    c.write(coalesce, 255)
    c.doorbell(0, 254)
    c.poll(prod, 254)
    c.wait(2000)
    c.expect(irq_status, 0)
    c.expect(tlm.R_IRQ_SUMMARY, 0)
    c.doorbell(0, 255)
    c.poll(irq_status, 1, 1, 5000)
    c.expect(prod, 255)
    c.expect(tlm.R_IRQ_SUMMARY, 1)
    consume(255)

    # timer 1 beside count 255
    c.write(coalesce, 1 << 8 | 255)
    c.doorbell(0, 256)
    c.act('irq_timer', 0, 1, 8)
    c.expect(prod, 256)
    consume(256)

    # the longest timer, then a short one written while two completions wait
    c.write(coalesce, 0xFFFFFF << 8 | 3)
    c.doorbell(0, 258)
    c.poll(prod, 258)
    c.wait(3000)
    c.expect(irq_status, 0)
    c.write(coalesce, 100 << 8 | 3)
    c.wait(8)
    c.expect(irq_status, 1)
    consume(258)

    # count 255 beside the longest timer
    c.write(coalesce, 0xFFFFFF << 8 | 255)
    c.doorbell(0, 1)
    c.poll(irq_status, 1, 1, 50000)
    c.expect(prod, 1)
    consume(1)
    c.write(coalesce, 1)
    c.check_counters()
    c.read_dlmiss({})
    return c


# Extents that run past the top of the address space

TOP = 1 << 40


@builder
def window_top_40bit():
    c = ErrorCase('window_top_40bit', 'reduced', 'a window over the whole 40-bit space: a job whose buffers end on '
                  'its last byte is exact, and extents of IQ, H, noise, LLR and SINR that run past 2^40 fail '
                  'their window checks instead of wrapping')
    c.add_cell(3, 0, TOP, dring_size=8, cring_size=8)
    jd = gen.make_job(1030, streams=16, layers=4, qm=[3, 1, 2, 0], prb_count=2, symbols=3, chblk=1, snr_db=12)
    c.add_job(3, jd, top=('sinr', 'llr', 'noise', 'h', 'iq'), mode=1, cap=16, budget=10 ** 6, slot=440,
              tag=0x0E400000)

    def bad(seed, tag, jd=None, **fields):
        jd = jd or gen.make_job(seed, streams=16, layers=2, qm=[1, 1], prb_count=2, symbols=2, snr_db=12)
        return c.add_job(3, jd, images=False, mode=1, cap=16, budget=10 ** 6, slot=440 + tag,
                         tag=0x0E400000 + tag, **fields)

    bad(1031, 1, iq=TOP - 1024)
    bad(1032, 2, h=TOP - 1024)
    bad(1033, 3, gen.make_job(1033, streams=4, layers=1, qm=[0], prb_count=17, symbols=1, snr_db=12),
        noise=TOP - 64)
    bad(1034, 4, llr=0xFF_0000_0000, llr_stride=0xFFFF_FFC0)
    wrapped = bad(1035, 5, gen.make_job(1035, streams=4, layers=3, qm=[0, 0, 0], prb_count=1, symbols=1, snr_db=12),
                  llr=0xFF_0000_0000, llr_stride=0x8000_0000)
    bad(1036, 6, gen.make_job(1036, streams=4, layers=1, qm=[0], prb_count=3, symbols=1, snr_db=12),
        sinr=TOP - 64)
    c.start()
    c.doorbell(3)
    c.service(3, 7)
    c.check_counters()

    codes = [c.record_at(3, i)[1][4].code for i in range(7)]
    assert codes == [0, tlm.E_WIN_IQ, tlm.E_WIN_H, tlm.E_WIN_NOISE, tlm.E_WIN_LLR, tlm.E_WIN_LLR, tlm.E_WIN_SINR]
    assert wrapped.llr + 2 * wrapped.llr_stride == TOP
    # The failing extent of record 5 starts at 2^40, which C6 and C7 cannot hold.
    c.record_at(3, 5)[1][4].loose.add('err_addr')
    return c


@builder
def window_carry():
    c = ErrorCase('window_carry', 'reduced', 'a window from 2^32 to 2^33 - 1: a job whose buffers end on its last '
                  'byte is exact, extents of IQ, H, noise, LLR and SINR that run past 2^33, where their low 32 '
                  'bits wrap to the bottom of the window, fail their window checks, and an mmse job with cap 0 '
                  'fails the cap check')
    gib4 = 1 << 32
    c.add_cell(2, gib4, gib4, dring_size=8, cring_size=8)
    limit = 2 * gib4
    jd = gen.make_job(1320, streams=16, layers=4, qm=[2, 0, 3, 1], prb_count=3, symbols=2, chblk=1, snr_db=12)
    c.add_job(2, jd, top=('iq', 'llr', 'sinr', 'h', 'noise'), mode=1, cap=16, budget=10 ** 6, slot=0x320,
              tag=0x0E500000)

    def bad(seed, tag, jd=None, **fields):
        jd = jd or gen.make_job(seed, streams=16, layers=2, qm=[1, 3], prb_count=5, symbols=2, snr_db=12)
        fields = dict(dict(mode=1, cap=16), **fields)
        return c.add_job(2, jd, images=False, budget=10 ** 6, slot=0x320 + tag, tag=0x0E500000 + tag, **fields)

    bad(1321, 1, iq=limit - 5 * 1024)
    bad(1322, 2, h=limit - 1024)
    bad(1323, 3, gen.make_job(1323, streams=4, layers=1, qm=[0], prb_count=20, symbols=1, snr_db=12),
        noise=limit - 64)
    bad(1324, 4, gen.make_job(1324, streams=16, layers=4, qm=[0, 1, 2, 3], prb_count=1, symbols=2, snr_db=12),
        mutate=lambda d: (setattr(d, 'llr', gib4 + 0x10000), setattr(d, 'llr_stride', 0x5555_0000)))
    bad(1325, 5, sinr=limit - 128)
    bad(1326, 6, mode=0, cap=0)
    c.start()
    c.doorbell(2)
    c.service(2, 7)
    c.check_counters()

    codes = [c.record_at(2, i)[1][4].code for i in range(7)]
    assert codes == [0, tlm.E_WIN_IQ, tlm.E_WIN_H, tlm.E_WIN_NOISE, tlm.E_WIN_LLR, tlm.E_WIN_SINR, tlm.E_CAP]
    return c


def half_beat_ring(c, cs, base):
    """Move a cell's completion ring to a base that is a multiple of 32 but not of 64."""
    assert base % 64 == 32
    c.regions.remove((cs.cring_base, cs.cring_base + 32 * cs.cring_size - 1))
    cs.cring_base = base
    c.regions.append((base, base + 32 * cs.cring_size - 1))


def cring_window_case(name, description, half, latency=None):
    """Cells 0 and 1 write records while cell 2 meets a completion entry past its window top."""
    c = ErrorCase(name, 'reduced', description)
    cs0 = c.add_cell(0, 0x00_6A00_0000, MIB, dring_size=8, cring_size=2)
    cs1 = c.add_cell(1, 0x00_6A10_0000, MIB, dring_size=8, cring_size=8)
    cs2 = c.add_cell(2, 0x00_6A20_0000, 0x10000, dring_size=4, cring_size=4)
    if half:
        half_beat_ring(c, cs0, cs0.cring_base + 32)
        half_beat_ring(c, cs1, cs1.cring_base + 0x200 + 32)
        half_beat_ring(c, cs2, cs2.win_limit + 1 - 3 * 32)
        kept = 3
    else:
        c.regions.remove((cs2.cring_base, cs2.cring_base + 32 * cs2.cring_size - 1))
        cs2.cring_base = cs2.win_limit + 1 - 64
        c.regions.append((cs2.cring_base, cs2.cring_base + 32 * cs2.cring_size - 1))
        kept = 2
    for i in range(5):
        c.add_job(0, tiny_job(1340 + i), mode=i & 1, cap=4, budget=100, slot=0x340 + i, tag=0xC3A00000 + i)
    for i in range(3):
        c.add_job(1, side_job(1345 + i), mode=1, cap=16, budget=10 ** 6, slot=0x348 + i, tag=0xC3A10000 + i)
    lost = None
    for i in range(kept + 1):
        lost = c.add_job(2, tiny_job(1350 + i), mode=1, cap=4, budget=100, slot=0x350 + i, tag=0xC3A20000 + i)
    job = tlm.run_job(lost, c.mem)
    c.extra_partial += job.outputs
    c.extra_regions += [(b, b + n - 1) for b, n in tlm.output_spans(lost)]
    c.start()
    if latency:
        c.act('memlat', latency, latency)
    c.doorbell(0)
    c.doorbell(1)
    c.doorbell(2)
    c.service(0, 5)
    c.service(1, 3)
    c.service(2, kept)
    halted_at(c, 2, 0x83, irq=False)
    c.check_counters()
    assert c.block.cells[2].err_addr == cs2.win_limit + 1
    if half:
        assert [r[2] % 64 for r in c.block.records if r[0] == 0] == [32, 0, 32, 0, 32]
    return c


@builder
def cring_half_beat():
    return cring_window_case('cring_half_beat', 'completion rings whose base is 32 bytes past a beat, so record j '
                             'takes the upper half of a beat when j is even: cell 0 wraps a 2-entry ring twice, cell 1 '
                             'writes into an 8-entry ring beside it, and cell 2 writes three records into a 4-entry '
                             'ring whose last entry lies past its window by 32 bytes and halts with 0x83 at that '
                             'entry', half=True)


@builder
def cring_window_busy():
    return cring_window_case('cring_window_busy', 'at a mean memory latency of 40 cycles, cells 0 and 1 write records '
                             'while cell 2 writes two records into a 4-entry ring whose entry 2 lies past its window '
                             'top; cell 2 must halt with 0x83 at that entry, and cells 0 and 1 must get all their '
                             'records', half=False, latency=40)


@builder
def dring_window_busy():
    c = ErrorCase('dring_window_busy', 'reduced', 'at a mean memory latency of 40 cycles, cells 0 and 1 write records '
                  'while cell 2 fetches from a 4-entry descriptor ring whose entry 2 lies past its window top; cell 2 '
                  'must run its first two jobs and halt with 0x81 at that entry, and cells 0 and 1 must get all '
                  'their records')
    c.add_cell(0, 0x00_6D00_0000, MIB, dring_size=8, cring_size=2)
    c.add_cell(1, 0x00_6D10_0000, MIB, dring_size=8, cring_size=8)
    victim = c.add_cell(2, 0x00_6D20_0000, 0x10000, dring_size=4, cring_size=4)
    victim.dring_base = victim.win_limit + 1 - 2 * BEAT
    for i in range(5):
        c.add_job(0, tiny_job(1500 + i), mode=i & 1, cap=4, budget=100, slot=0x500 + i, tag=0xD0000000 + i)
    for i in range(3):
        c.add_job(1, side_job(1510 + i), mode=1, cap=16, budget=10 ** 6, slot=0x510 + i, tag=0xD1000000 + i)
    for i in range(2):
        c.add_job(2, tiny_job(1520 + i), mode=1, cap=4, budget=100, slot=0x520 + i, tag=0xD2000000 + i)
    c.start()
    c.act('memlat', 40, 40)
    c.doorbell(0)
    c.doorbell(1)
    c.doorbell(2, 3)
    c.service(0, 5)
    c.service(1, 3)
    c.service(2, 2)
    halted_at(c, 2, 0x81, irq=False)
    c.check_counters()
    assert c.block.cells[2].err_addr == victim.win_limit + 1
    return c


@builder
def cring_window_wstall():
    c = ErrorCase('cring_window_wstall', 'reduced', 'cell 1 writes the LLRs of a long las job while the memory holds '
                  'the LLR write response of the third job of cell 2, whose completion entry lies past the window '
                  'top; W is then stalled so that cell 1 has write bursts waiting for their beats, and the held '
                  'response is released: cell 2 must halt with 0x83 at the entry and cell 1 must complete')
    c.add_cell(1, 0x00_6C10_0000, 4 * MIB)
    victim = c.add_cell(2, 0x00_6C20_0000, 0x10000, dring_size=4, cring_size=4)
    c.regions.remove((victim.cring_base, victim.cring_base + 32 * victim.cring_size - 1))
    victim.cring_base = victim.win_limit + 1 - 64
    c.regions.append((victim.cring_base, victim.cring_base + 32 * victim.cring_size - 1))
    c.add_job(1, gen.make_job(1400, streams=16, layers=4, qm=[3] * 4, prb_count=16, symbols=12, snr_db=20),
              mode=0, cap=16, budget=0, slot=0x3A0, tag=0xC3C10000)
    lost = None
    for i in range(3):
        lost = c.add_job(2, tiny_job(1401 + i), mode=1, cap=4, budget=100, slot=0x3A1 + i, tag=0xC3C20000 + i)
    job = tlm.run_job(lost, c.mem)
    c.extra_partial += job.outputs
    c.extra_regions += [(b, b + n - 1) for b, n in tlm.output_spans(lost)]
    c.start()
    c.act('memlat', 20, 20)
    c.act('hold', lost.llr, lost.llr + BEAT - 1)
    c.doorbell(1)
    c.act('await_state', '1:0:written', 200000)
    c.doorbell(2)
    c.service(2, 2)
    c.act('await_held', lost.llr, 100000)
    c.act('stall', 'w', 3000)
    c.wait(200)
    c.act('release', lost.llr)
    halted_at(c, 2, 0x83, irq=True)
    c.service(1, 1)
    c.check_counters()
    return c


# Errors on beats next to a 4 KiB boundary

@builder
def page_cross_errors():
    c = ErrorCase('page_cross_errors', 'reduced', 'buffers placed 64 bytes below 4 KiB boundaries in cell 0, with '
                  'SLVERR or DECERR on the first beat past the boundary of an IQ tile, of the noise words, of an H '
                  'block, of the SINR records and of an LLR layer, each job followed by the next, then a valid job; '
                  'DECERR on a descriptor read in cell 3 and on a completion write in cell 5, while cell 2 runs')
    cs = c.add_cell(0, 0x00_6000_0000, 4 * MIB, dring_size=8, cring_size=8)
    page = 4096
    base = tlm.ceil_to(cs.next_free, page)

    def below(index):
        return base + page * (index + 1) - 64

    def job(seed, index, **fields):
        jd = gen.make_job(seed, streams=16, layers=4, qm=[3, 1, 0, 2], prb_count=20, symbols=1, snr_db=14)
        first = 20 * index
        spots = dict(iq=below(first), h=below(first + 6), noise=below(first + 12), sinr=below(first + 13),
                     llr=below(first + 14), llr_stride=1920 + 3 * 64)
        spots.update(fields)
        return c.add_job(0, jd, mode=1, cap=16, budget=10 ** 6, prb_start=60 + index, slot=0x300 + index,
                         tag=0x9E400000 + index, **spots)

    # IQ tile 0 and H block 4 cross a boundary one beat after their start, and so do the noise
    # words of blocks 16 to 19 and the SINR records of blocks 2 and 3.
    jobs = [job(1300 + i, i) for i in range(6)]
    assert all((a + 64) % page == 0 for a in (jobs[0].iq, jobs[1].noise, jobs[2].h + 4 * 1024, jobs[3].sinr,
                                                jobs[4].llr))
    assert_apart(jobs)
    cs.next_free = below(20 * 6)
    side = c.add_cell(2, 0x00_7000_0000, MIB)
    c.add_job(2, gen.make_job(1310, streams=16, layers=4, qm=[1, 2, 3, 0], prb_count=8, symbols=2, snr_db=15),
              mode=1, cap=16, budget=10 ** 6, slot=0x310, tag=0x9E410000)
    c.add_cell(3, 0x00_7100_0000, MIB)
    c.add_job(3, tiny_job(1311), mode=1, cap=4, budget=100, slot=0x311, tag=0x9E420000)
    c.add_cell(5, 0x00_7200_0000, MIB)
    lost = c.add_job(5, tiny_job(1312), mode=1, cap=4, budget=100, slot=0x312, tag=0x9E430000)
    job_lost = tlm.run_job(lost, c.mem)
    c.extra_partial += job_lost.outputs
    c.extra_regions += [(b, b + n - 1) for b, n in tlm.output_spans(lost)]
    c.start()

    c.rderr(jobs[0].iq + 64, tlm.SLVERR)
    c.rderr(jobs[1].noise + 64, tlm.DECERR)
    c.rderr(jobs[2].h + 4 * 1024 + 64, tlm.DECERR)
    c.wrerr(jobs[3].sinr + 64, tlm.SLVERR)
    c.wrerr(jobs[4].llr + 64, tlm.DECERR)
    c.rderr(c.cells[3].dring_base, tlm.DECERR)
    c.wrerr(c.cells[5].cring_base, tlm.DECERR)
    c.doorbell(0)
    c.doorbell(2)
    c.doorbell(3)
    c.doorbell(5)
    halted_at(c, 3, 0x80)
    halted_at(c, 5, 0x82)
    c.clear_rderr(c.cells[3].dring_base)
    c.write(cell_reg(3, tlm.C_IRQ_STATUS), 2)
    c.write(cell_reg(3, tlm.C_CTRL), 1)
    c.service(0, 6)
    c.service(2, 1)
    c.service(3, 1)
    c.check_counters()

    statuses = [(r[4].status, r[4].code, r[4].err_addr) for r in c.block.records if r[0] == 0]
    assert statuses[:3] == [(2, 0x20, jobs[0].iq + 64), (2, 0x22, jobs[1].noise + 64),
                            (2, 0x21, jobs[2].h + 4 * 1024 + 64)], statuses
    assert [s[:2] for s in statuses[3:]] == [(3, 0x30), (3, 0x30), (0, 0)]
    assert all(a % page == 0 for _, _, a in statuses[:3])
    return c


@builder
def noise_mid_burst():
    c = ErrorCase('noise_mid_burst', 'reduced', 'jobs of 40 one-PRB blocks, whose 160 bytes of noise words take three '
                  'beats in one 4 KiB page, with SLVERR on the middle beat and DECERR on the last, then a valid job, '
                  'while cell 6 runs beside')
    c.add_cell(4, 0x00_6800_0000, MIB)
    c.add_cell(6, 0x00_6900_0000, MIB)

    def job(seed, index):
        jd = gen.make_job(seed, streams=4, layers=2, qm=[0, 3], prb_count=40, symbols=1, snr_db=14)
        return c.add_job(4, jd, mode=1, cap=8, budget=10 ** 6, prb_start=100 + index, slot=0x400 + index,
                         tag=0x9E500000 + index)

    jobs = [job(1330 + i, i) for i in range(3)]
    assert all(d.noise % 4096 + 160 <= 4096 for d in jobs)
    c.add_job(6, gen.make_job(1335, streams=16, layers=4, qm=[2, 2, 1, 1], prb_count=6, symbols=2, snr_db=15),
              mode=1, cap=16, budget=10 ** 6, slot=0x410, tag=0x9E510000)
    c.start()
    c.rderr(jobs[0].noise + BEAT, tlm.SLVERR)
    c.rderr(jobs[1].noise + 2 * BEAT, tlm.DECERR)
    c.doorbell(4)
    c.doorbell(6)
    c.service(4, 3)
    c.service(6, 1)
    c.check_counters()
    statuses = [(r[4].status, r[4].code, r[4].err_addr) for r in c.block.records if r[0] == 4]
    assert statuses == [(2, 0x22, jobs[0].noise + BEAT), (2, 0x22, jobs[1].noise + 2 * BEAT), (0, 0, 0)]
    return c


# A job slot reused after a completion ring error

@builder
def cring_error_slot_reuse():
    c = ErrorCase('cring_error_slot_reuse', 'reduced', 'SLVERR on the first completion record of cell 2 while its '
                  'second job, las at cap 16 on pure noise, searches; the cell halts with 0x82 and drops that '
                  'job, software moves the descriptor ring, writes both ring sizes, clears IRQ_STATUS and '
                  're-enables, and three las jobs then report the iterations and degraded REs of their own REs',
                  timeout=600000)
    cs = c.add_cell(2, 0x17_2000_0000, 4 * MIB, dring_size=4, cring_size=4)
    c.add_cell(3, 0x17_3000_0000, MIB)
    lost = [c.add_job(2, tiny_job(750), mode=1, cap=4, budget=100, slot=250, tag=0xC2E00000),
            c.add_job(2, gen.make_job(751, streams=16, layers=4, qm=[3] * 4, prb_count=8, symbols=12,
                                      kind='noise'), mode=1, cap=16, budget=10 ** 6, slot=251, tag=0xC2E00001)]

    # the jobs after the recovery sit in a second ring, so that no output is written twice
    first_ring = cs.dring_base
    cs.dring_base = cs.alloc(BEAT * cs.dring_size)
    cs.prod = 0
    later = [c.add_job(2, gen.make_job(752 + i, streams=16, layers=4, qm=[1, 2, 3, 0], prb_count=2, symbols=2,
                                       snr_db=snr), mode=1, cap=16, budget=budget, slot=252 + i,
                       tag=0xC2E00002 + i)
             for i, (snr, budget) in enumerate(((6, 10 ** 6), (4, 40), (8, 10 ** 6)))]
    second_ring = cs.dring_base
    cs.dring_base = first_ring
    cs.prod = 2
    c.add_job(3, side_job(755, 16, 4), mode=1, cap=16, budget=10 ** 6, slot=255, tag=0xC2E10000)
    for desc in lost:
        c.extra_partial += tlm.run_job(desc, c.mem).outputs
        c.extra_regions += [(b, b + n - 1) for b, n in tlm.output_spans(desc)]
    c.start()

    record = cs.cring_base
    c.wrerr(record, tlm.SLVERR)
    c.act('hold', record, record + BEAT - 1)
    c.doorbell(3)
    c.act('doorbell', 2, 2)
    c.act('await_held', record, 20000)
    c.act('await_state', '2:1:started', 200000)
    c.wait(3000)
    c.act('await_state', '2:1:unwritten', 1)
    c.act('release', record)
    c.block.write(cell_reg(2, tlm.C_DRING_PROD), 2)
    c.poll(cell_reg(2, tlm.C_STATUS), 4, 5)
    c.read(cell_reg(2, tlm.C_ERR_CODE))
    c.read(cell_reg(2, tlm.C_ERR_ADDR_LO))
    c.clear_wrerr(record)

    # recovery
    c.write(cell_reg(2, tlm.C_DRING_BASE_LO), second_ring & 0xFFFFFFFF)
    c.write(cell_reg(2, tlm.C_DRING_BASE_HI), second_ring >> 32)
    c.write(cell_reg(2, tlm.C_DRING_SIZE), cs.dring_size)
    c.write(cell_reg(2, tlm.C_CRING_SIZE), cs.cring_size)
    c.write(cell_reg(2, tlm.C_IRQ_STATUS), 7)
    c.write(cell_reg(2, tlm.C_CTRL), 1)
    c.doorbell(2, len(later))
    c.service(2, len(later))
    c.service(3, 1)
    c.read(cell_reg(2, tlm.C_STATUS))
    for cell in (2, 3):
        c.read(cell_reg(cell, tlm.C_DRING_CONS))
        c.read(cell_reg(cell, tlm.C_CRING_PROD))
        c.read(cell_reg(cell, tlm.C_CNT_JOBS))
    assert [r[4].tag for r in c.block.records if r[0] == 2] == [d.tag for d in later]
    assert any(r[4].degraded for r in c.block.records if r[0] == 2)
    return c


def write_cases(builders, description):
    """Command line shared by the case generators: --out and the case names."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument('--out', default=ROOT, help='folder to write the cases into')
    parser.add_argument('names', nargs='*', help='cases to write (default: all)')
    args = parser.parse_args()
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    for name in args.names or list(builders):
        case = builders[name]()
        case.write_folder(out)
        print('%-28s %s' % (name, case.description))


if __name__ == '__main__':
    write_cases(BUILDERS, __doc__)
