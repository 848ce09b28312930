#!/usr/bin/env python3
"""Write the case folders of dv/tests/cases whose host actions are timed against the block:
aborts at a chosen job state, register races, resets under traffic and interleaved cells."""

import os
import sys

sys.path.append(os.path.dirname(os.path.abspath(__file__)))

from dlmodel import gen, tlm  # noqa: E402
from dlmodel.case import Block  # noqa: E402
from dlmodel.tlm import BEAT, Descriptor, cell_reg  # noqa: E402
from mkerrors import (KILL_SETTLE, ErrorCase, aborted, format_extra, halted_at, killed_at_fetch, tiny_job,  # noqa: E402
                      write_cases)

MIB = 1 << 20
THIS = 'dv/model/mktiming.py'

BUILDERS = {}

# every register of a cell with its reset value
CELL_RESET = {
    tlm.C_CTRL: 0, tlm.C_STATUS: 0, tlm.C_WIN_BASE_LO: 0, tlm.C_WIN_BASE_HI: 0, tlm.C_WIN_LIMIT_LO: 0x3F,
    tlm.C_WIN_LIMIT_HI: 0, tlm.C_WEIGHT: 1, tlm.C_DEADLINE: 0, tlm.C_DRING_BASE_LO: 0, tlm.C_DRING_BASE_HI: 0,
    tlm.C_DRING_SIZE: 2, tlm.C_DRING_PROD: 0, tlm.C_DRING_CONS: 0, tlm.C_CRING_BASE_LO: 0,
    tlm.C_CRING_BASE_HI: 0, tlm.C_CRING_SIZE: 2, tlm.C_CRING_PROD: 0, tlm.C_CRING_CONS: 0, tlm.C_IRQ_STATUS: 0,
    tlm.C_IRQ_ENABLE: 0, tlm.C_COALESCE: 0, tlm.C_ERR_CODE: 0, tlm.C_ERR_ADDR_LO: 0, tlm.C_ERR_ADDR_HI: 0,
    tlm.C_CNT_CYCLES: 0, tlm.C_CNT_ITERS: 0, tlm.C_CNT_DEGRADED: 0, tlm.C_CNT_DLMISS: 0, tlm.C_CNT_JOBS: 0,
}
PARAMS = {'full': 0x00041020, 'reduced': 0x00010410}


def builder(fn):
    BUILDERS[fn.__name__] = fn
    return fn


TIMED_ACTIONS = ('first_reads', 'w1c_race', 'irq_follow', 'write_apart', 'write_read_other', 'read_held', 'abort_at', 'doorbells', 'c3_deadline', 'deadline_check',
                 'deadline_summary', 'park_progress', 'kill_latency', 'await_state', 'c3_bound', 'record_age',
                 'event_gap', 'abort_after', 'pattern', 'first_wait', 'w_pace', 'fetched_by_write', 'fetch_gap')


def format_timed(a):
    kind = a[0]
    if kind in TIMED_ACTIONS:
        return ' '.join([kind] + [str(v) for v in a[1:]])

    if kind == 'await_delivered':
        return 'await_delivered %010X %d' % a[1:]
    if kind == 'stall':
        return 'stall %s %d' % a[1:]
    if kind == 'exokay':
        return 'exokay %d' % a[1]
    if kind == 'identical':
        return 'identical %010X %010X %d' % a[1:]
    if kind == 'write_ignored':
        return 'write_ignored %03X %08X' % a[1:]
    if kind == 'write_at_beat':
        return 'write_at_beat %010X %d %03X %08X' % a[1:]
    if kind == 'read_after_write':
        return 'read_after_write %03X %08X %03X %08X %d' % a[1:]
    return format_extra(a)


class TimedCase(ErrorCase):
    def __init__(self, name, size, description, timeout=400000):
        super().__init__(name, size, description, timeout, generator=THIS)
        self.format_host_action = format_timed

    def model_doorbell(self, cell, prod=None):
        """The doorbell as the model sees it, when a timed action writes it in the block."""
        cs = self.cells[cell]
        prod = cs.prod if prod is None else prod
        self.block.write(cell_reg(cell, tlm.C_DRING_PROD), prod)

    def take(self, cell):
        """Consume completions by polling, for phases where irq follows another IRQ_STATUS bit."""
        prod = self.block.read(cell_reg(cell, tlm.C_CRING_PROD))
        self.poll(cell_reg(cell, tlm.C_CRING_PROD), prod)
        self.write(cell_reg(cell, tlm.C_CRING_CONS), prod)
        self.write(cell_reg(cell, tlm.C_IRQ_STATUS), 7)


def mid_job(seed, prb_count=4, symbols=4, qm=(3, 2, 3, 1), snr_db=6):
    return gen.make_job(seed, streams=16, layers=4, qm=list(qm), prb_count=prb_count, symbols=symbols, snr_db=snr_db)


# Aborts with jobs draining, admitting and fetched

# The register port takes a write every 3 cycles at best, so a doorbell written right after
# the abort takes effect 3 cycles after it.
PORT_GAP = 3


def long_job(seed, prb_count=8):
    """16x4 256QAM at 2 dB and 12 symbols, so the last tiles search long after every IQ read is issued."""
    return gen.make_job(seed, streams=16, layers=4, qm=[3] * 4, prb_count=prb_count, symbols=12, snr_db=2)


def abort_with_doorbell(c, prod, states, records, held=()):
    """Abort cell 0 once its jobs reach the states, with a doorbell to prod in the next register write;
    the cell then stays disabled with its indices at the abort index."""
    c.act('abort_at', 0, prod, PORT_GAP, 200000, *states)
    for base in held:
        c.act('release', base)
    c.block.write(cell_reg(0, tlm.C_CTRL), 0)
    c.model_doorbell(0, prod)
    c.service(0, records)
    c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
    c.wait(500)
    for off, value in ((tlm.C_CTRL, 0), (tlm.C_STATUS, 0), (tlm.C_DRING_CONS, prod - 1), (tlm.C_DRING_PROD, prod),
                       (tlm.C_CRING_PROD, prod - 1)):
        c.expect(cell_reg(0, off), value)


@builder
def abort_in_flight():
    c = TimedCase('abort_in_flight', 'reduced', 'cell 0 aborted twice while cells 1 to 3 run, each time with a '
                  'doorbell in the next register write: with job 10 draining, job 11 being admitted and 12 to 17 '
                  'posted, and after re-enable with job 18 draining and the fetch of 19 open')
    cs = c.add_cell(0, 0x20_0000_0000, 8 * MIB, dring_size=32, cring_size=32)
    for cell in (1, 2, 3):
        c.add_cell(cell, 0x20_0000_0000 + cell * 0x1000_0000, 4 * MIB)

    # entries 0 to 9 fail the cell check, so the ring reaches entry 10 without data traffic
    for i in range(10):
        c.write_descriptor(0, Descriptor(cell=5, slot=200 + i, tag=0xA10A0000 + i))
    kinds = {10: 'long', 11: 'long', 18: 'long', 19: 'mid', 21: 'mid'}
    descs = {}
    for i in range(10, 22):
        kind = kinds.get(i, 'tiny')
        jd = long_job(800 + i) if kind == 'long' else mid_job(800 + i) if kind == 'mid' else tiny_job(800 + i)
        descs[i] = c.add_job(0, jd, mode=1, cap=16, budget=10 ** 6, slot=200 + i, tag=0xA10A0000 + i)
    for cell in (1, 2, 3):
        for i in range(2):
            c.add_job(cell, mid_job(820 + 2 * cell + i, prb_count=8), mode=1, cap=16, budget=10 ** 6,
                      slot=220 + cell, tag=0xA10B0000 + 16 * cell + i)
    c.start()

    c.doorbell(0, 10)
    c.service(0, 10)

    # The model runs every job at its doorbell, so the aborts are written into the script only,
    # and the model's cell is disabled before the doorbell that follows them.
    # The memory holds the response to the first LLR beat of jobs 10 and 18 and the read of
    # descriptor 19 until the abort, so that each job stays draining and the fetch stays open
    # however fast the block runs.
    first_row = descs[10].llr
    c.act('hold', first_row, first_row + BEAT - 1)
    c.doorbell(0, 18)
    for cell in (1, 2, 3):
        c.doorbell(cell, 1)
    abort_with_doorbell(c, 19, ('10:draining', '11:admitting'), 8, held=[first_row])

    c.write(cell_reg(0, tlm.C_CTRL), 1)
    first_row = descs[18].llr
    fetch = cs.dring_base + BEAT * 19
    c.act('hold', first_row, first_row + BEAT - 1)
    c.act('hold', fetch, fetch + BEAT - 1)
    c.doorbell(0, 21)
    for cell in (1, 2, 3):
        c.doorbell(cell, 2)
    abort_with_doorbell(c, 22, ('18:draining', '19:fetch_open'), 3, held=[first_row, fetch])
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.service(0, 1)
    for cell in (1, 2, 3):
        c.service(cell, 2)

    for index in range(10, 21):
        pos, (_, _, _, job, comp) = c.record_at(0, index)
        daddr = cs.dring_base + BEAT * index
        if index in (10, 11, 18):
            c.replace(pos, aborted(comp, daddr))
        elif index == 19:
            # fetched after the abort, so never started: nothing written and no counts
            c.replace(pos, tlm.Completion(tlm.ST_ABORTED, 0, comp.tag, comp.slot, tlm.E_ABORT_READ, daddr), job=None)
        else:
            c.replace(pos, tlm.Completion(tlm.ST_ABORTED, 0, 0, 0, tlm.E_ABORT_UNREAD, daddr), job=None)
    c.check_counters()
    c.read_dlmiss({})
    return c


# W1C against the event that sets the bit

DEADLINE_RACE = 700


@builder
def w1c_race():
    c = TimedCase('w1c_race', 'reduced', 'W1C of IRQ_STATUS[2] aimed 2 cycles before to 2 cycles after a deadline '
                  'miss, and of IRQ_STATUS[0] 1 cycle before to 1 cycle after a coalescing timer; the bit must '
                  'stay set unless the write comes later')
    c.add_cell(0, 0x21_0000_0000, 4 * MIB, dring_size=16, cring_size=16)
    offsets = ['calibrate', -2, -1, 0, 1, 2]
    for i in range(len(offsets)):
        c.add_job(0, mid_job(840 + i, prb_count=3, symbols=4, snr_db=4), mode=1, cap=16, budget=10 ** 6,
                  deadline=DEADLINE_RACE, slot=240 + i, tag=0xD1C00000 + i)
    timer_offsets = ['calibrate', -1, 0, 1]
    for i in range(len(timer_offsets)):
        c.write_descriptor(0, Descriptor(cell=6, slot=250 + i, tag=0xD1C10000 + i))
    c.start()
    c.act('memlat', 20, 20)

    # deadline misses, irq on IRQ_STATUS[2] alone
    c.write(cell_reg(0, tlm.C_IRQ_ENABLE), 4)
    prod = 0
    for offset in offsets:
        prod += 1
        c.act('w1c_race', 0, 2, prod, offset)
        c.model_doorbell(0, prod)
        c.take(0)
    for index in range(len(offsets)):
        c.record_at(0, index)[1][4].flags |= 1

    # coalescing timer with count 2, so one completion waits for the timer
    c.write(cell_reg(0, tlm.C_IRQ_ENABLE), 1)
    c.write(cell_reg(0, tlm.C_COALESCE), 300 << 8 | 2)
    for offset in timer_offsets:
        prod += 1
        c.act('w1c_race', 0, 0, prod, offset)
        c.model_doorbell(0, prod)
        c.take(0)
    c.expect(cell_reg(0, tlm.C_IRQ_STATUS), 0)
    c.expect(cell_reg(0, tlm.C_STATUS), 0)
    c.check_counters()
    c.read_dlmiss({0: len(offsets)})
    return c


@builder
def w1c_ring_error():
    c = TimedCase('w1c_ring_error', 'reduced', 'W1C of IRQ_STATUS[1] aimed 2 cycles before to 2 cycles after the '
                  'ring error 0x81 of a descriptor ring outside the window; the bit must stay set unless the '
                  'write comes later')
    cs = c.add_cell(0, 0x21_4000_0000, MIB)
    cs.dring_base = cs.win_base - 0x1000
    c.start()

    # Every round halts the cell on descriptor 0, then clears the indices and enables it again
    c.write(cell_reg(0, tlm.C_IRQ_ENABLE), 2)
    for offset in ['calibrate', -2, -1, 0, 1, 2]:
        c.act('w1c_race', 0, 1, 1, offset)
        c.model_doorbell(0, 1)
        c.poll(cell_reg(0, tlm.C_STATUS), 4, 4)
        for off in (tlm.C_CTRL, tlm.C_ERR_CODE, tlm.C_ERR_ADDR_LO, tlm.C_ERR_ADDR_HI, tlm.C_DRING_CONS):
            c.read(cell_reg(0, off))
        c.write(cell_reg(0, tlm.C_IRQ_STATUS), 7)
        c.write(cell_reg(0, tlm.C_DRING_SIZE), cs.dring_size)
        c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.expect(cell_reg(0, tlm.C_IRQ_STATUS), 0)
    c.expect(cell_reg(0, tlm.C_STATUS), 0)
    c.check_counters()
    return c


# Budget wait beside another cell

# A search at cap 8 holds a context for at most 8 passes of 16 cycles, and we allow three times that.
PARK_STALL_LIMIT = 384


def park_job():
    """16x4 256QAM at -14 dB and 12 symbols, where nearly every search runs to a cap of 8."""
    return gen.make_job(930, streams=16, layers=4, qm=[3] * 4, prb_count=2, symbols=12, snr_db=-14)


@builder
def budget_park_beside():
    probe = TimedCase('probe', 'reduced', '')
    probe.add_cell(0, 0x21_8000_0000, 4 * MIB)
    probe.add_job(0, park_job(), mode=1, cap=8, budget=10 ** 6)
    probe.start()
    probe.doorbell(0)
    probe.service(0, 1)
    iters = [r[4] for r in probe.block.records[0][3].re_results]

    # The budget runs out a few REs before the end of tile 1, at an RE that needs six passes or
    # more. Its allowance is then decided only when every earlier RE has left the search, and the
    # REs parked behind it wait for its own search, so they are still parked when the REs of
    # cell 1's next turn arrive.
    res = 2 * 144
    r = next(i for i in range(res - 12, res - 4) if iters[i] >= 6)
    budget = sum(iters[:r]) + iters[r] - 1

    c = TimedCase('budget_park_beside', 'reduced', 'cell 0 runs a 2-PRB 256QAM job at cap 8 whose iter_budget %d '
                  'runs out at RE %d, in tile 1, between turns of a 24-PRB 16QAM job of cell 1; REs of cell 1 must '
                  'keep entering the engines while REs of cell 0 are parked for the budget' % (budget, r))
    c.add_cell(0, 0x21_8000_0000, 4 * MIB)
    c.add_cell(1, 0x21_9000_0000, 8 * MIB)
    c.add_job(0, park_job(), mode=1, cap=8, budget=budget, slot=300, tag=0xB0D60000)
    c.add_job(1, gen.make_job(931, streams=16, layers=4, qm=[1] * 4, prb_count=24, symbols=12, snr_db=20), mode=1,
              cap=4, budget=10 ** 6, slot=301, tag=0xB0D60001)
    c.start()

    c.act('reach', 'cell1_beside_parked_cell0', 'park_beside', '0:0:started', '1:0:started')
    c.act('park_progress', PARK_STALL_LIMIT)
    c.doorbell(1)
    c.doorbell(0)
    c.service(0, 1)
    c.service(1, 1)
    c.check_counters()
    return c


# Budget wait with more undecided REs than a job may park

# A search at cap 16 holds a context for at most 16 passes of 16 cycles, and we allow three times that.
HOLD_STALL_LIMIT = 768


def hold_job():
    """16x4 256QAM at -14 dB and 12 symbols over 2 PRBs, where most searches take 8 to 13 passes."""
    return gen.make_job(932, streams=16, layers=4, qm=[3] * 4, prb_count=2, symbols=12, snr_db=-14)


def hold_budget(size, tail, job=hold_job):
    """The iter_budget of the job, the RE it runs out at and the REs of the job."""
    probe = TimedCase('probe', size, '')
    probe.add_cell(0, 0x21_a000_0000, 4 * MIB)
    probe.add_job(0, job(), mode=1, cap=16, budget=10 ** 6)
    probe.start()
    probe.doorbell(0)
    probe.service(0, 1)
    iters = [r[4] for r in probe.block.records[0][3].re_results]

    # The budget leaves 8 iterations to RE r, which needs 8 passes or more, and none to the REs after
    # it. Until the searches ahead of r are over, r and the REs behind it are undecided, so the
    # job parks 8 x N_ENGINES of them and holds the next at the dl_las input. Once r gets its 8,
    # every later RE finds no more budget than REs parked and gets 0 at once, while the parked
    # ones wait for the search of r. The job then ends and the REs of cell 1's next turn enter
    # beside them.
    res = len(iters)
    r = next((i for i in range(res - tail, res - tail + 12) if iters[i] >= 8), None)
    if r is None:
        raise RuntimeError('no RE of 8 passes or more from RE %d of the job in the model' % (res - tail))
    return sum(iters[:r]) + 8, r, res


def budget_hold_case(name, size, tail):
    budget, r, res = hold_budget(size, tail)
    c = TimedCase(name, size, 'cell 0 runs a 2-PRB 256QAM job at cap 16 alone and then beside a 24-PRB 16QAM job of '
                  'cell 1; its iter_budget %d runs out at RE %d, %d REs before its end, so more of its REs are '
                  'undecided than it may park while REs of cell 1 pass through the engines; both runs must match '
                  'the model and each other' % (budget, r, res - r))
    cs = c.add_cell(0, 0x21_a000_0000, 4 * MIB)
    c.add_cell(1, 0x21_b000_0000, 8 * MIB)
    alone = c.add_job(0, hold_job(), mode=1, cap=16, budget=budget, slot=302, tag=0xB0D70000)
    shared = c.add_job(0, hold_job(), mode=1, cap=16, budget=budget, slot=302, tag=0xB0D70001)
    c.add_job(1, gen.make_job(933, streams=16, layers=4, qm=[1] * 4, prb_count=24, symbols=12, snr_db=20), mode=1,
              cap=4, budget=10 ** 6, slot=303, tag=0xB0D70002)
    c.start()

    c.act('park_progress', HOLD_STALL_LIMIT)
    c.doorbell(0, 1)
    c.service(0, 1)
    c.act('reach', 'cell1_beside_held_cell0', 'hold_beside', '0:1:started', '1:0:started')
    c.doorbell(1)
    c.doorbell(0, 2)
    c.service(0, 1)
    c.service(1, 1)
    c.check_counters()

    # The shared run against the run alone, on top of both against the model
    for (a, length), (b, _) in zip(tlm.output_spans(alone), tlm.output_spans(shared)):
        c.act('identical', a, b, length)
    c.act('identical', cs.cring_base + 8, cs.cring_base + 32 + 8, 4)
    c.act('identical', cs.cring_base + 16, cs.cring_base + 32 + 16, 8)
    return c


@builder
def budget_hold_beside():
    return budget_hold_case('budget_hold_beside', 'reduced', 8 + 22)


@builder
def budget_hold_beside_full():
    return budget_hold_case('budget_hold_beside_full', 'full', 32 + 22)


def early_hold_job():
    """1 PRB of hold_job's shape, whose budget runs out at its first REs."""
    return gen.make_job(935, streams=16, layers=4, qm=[3] * 4, prb_count=1, symbols=12, snr_db=-14)


def budget_hold_pair_case(name, size, tail):
    budget, r, res = hold_budget(size, tail)
    early_budget, early_r, _ = hold_budget(size, 143, early_hold_job)
    c = TimedCase(name, size, 'cell 0 runs a 2-PRB 256QAM job at cap 16 whose iter_budget %d runs '
                  'out at RE %d, %d REs before its end, and cell 1 right behind it a 1-PRB job of the same shape whose '
                  'iter_budget %d runs out at RE %d, so that both jobs wait with REs parked; both must match the model'
                  % (budget, r, res - r, early_budget, early_r))
    c.add_cell(0, 0x22_c000_0000, 4 * MIB)
    c.add_cell(1, 0x22_d000_0000, 4 * MIB)
    c.add_job(0, hold_job(), mode=1, cap=16, budget=budget, slot=306, tag=0xB0D90000)
    c.add_job(1, early_hold_job(), mode=1, cap=16, budget=early_budget, slot=307, tag=0xB0D90001)
    c.start()

    # Reads answer at once, so cell 0's descriptor arrives first and cell 1's turn follows its turn
    c.act('memlat', 0, 0)
    c.act('park_progress', HOLD_STALL_LIMIT)
    c.act('reach', 'both_cells_parked', 'park_pair', '0:0:started', '1:0:started')
    c.act('doorbells', PORT_GAP, 0, 1, 1, 1)
    c.model_doorbell(0, 1)
    c.model_doorbell(1, 1)
    c.service(0, 1)
    c.service(1, 1)
    c.check_counters()
    return c


@builder
def budget_hold_pair():
    return budget_hold_pair_case('budget_hold_pair', 'reduced', 8 + 22)


@builder
def budget_hold_pair_full():
    return budget_hold_pair_case('budget_hold_pair_full', 'full', 32 + 22)


@builder
def budget_hold_abort():
    budget, r, res = hold_budget('reduced', 8 + 22)
    c = TimedCase('budget_hold_abort', 'reduced', 'cell 0 is aborted while its 2-PRB 256QAM job, whose iter_budget '
                  '%d runs out at RE %d, has REs parked and one held at the dl_las input, beside a 24-PRB 16QAM job '
                  'of cell 1; cell 1 must complete bit-exact, and the same job of cell 0 run again after re-enable '
                  'must match the model' % (budget, r))
    cs = c.add_cell(0, 0x22_a000_0000, 4 * MIB)
    c.add_cell(1, 0x22_b000_0000, 8 * MIB)
    for i in range(2):
        c.add_job(0, hold_job(), mode=1, cap=16, budget=budget, slot=304, tag=0xB0D80000 + i)
    c.add_job(1, gen.make_job(934, streams=16, layers=4, qm=[1] * 4, prb_count=24, symbols=12, snr_db=20), mode=1,
              cap=4, budget=10 ** 6, slot=305, tag=0xB0D80002)
    c.start()

    c.doorbell(1)
    c.doorbell(0, 1)
    c.act('abort_at', 0, '-', PORT_GAP, 200000, '0:holding')
    c.block.write(cell_reg(0, tlm.C_CTRL), 0)
    c.service(0, 1)
    pos, (_, _, _, _, comp) = c.record_at(0, 0)
    c.replace(pos, aborted(comp, cs.dring_base))
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.doorbell(0, 2)
    c.service(0, 1)
    c.service(1, 1)
    c.check_counters()
    return c


# dl_chan corners in the reduced build

@builder
def chan_blocks_mixed():
    c = TimedCase('chan_blocks_mixed', 'reduced', 'cells 0, 1 and 2 each run two las jobs of 2 symbols in 1-, 2- and '
                  '4-PRB blocks with short last blocks and different stream and layer counts, rung together with '
                  'reads answered at once, so that their blocks follow each other through dl_chan')
    shapes = [(16, 4, 0, 5), (12, 3, 1, 5), (8, 2, 2, 6)]
    for cell in range(3):
        c.add_cell(cell, 0x21_c000_0000 + cell * 0x100_0000, 4 * MIB)
    for cell, (streams, layers, chblk, prb_count) in enumerate(shapes):
        for i in range(2):
            jd = gen.make_job(980 + 4 * cell + i, streams=streams, layers=layers, qm=[2, 1, 3, 0][:layers],
                              prb_count=prb_count + i, symbols=2, chblk=chblk, snr_db=10)
            c.add_job(cell, jd, mode=1, cap=8, budget=10 ** 6, prb_start=7 * cell + 3 * i, slot=310 + cell,
                      tag=0xC4A00000 + 16 * cell + i)
    c.start()

    # Reads answer at once, so the descriptors arrive in doorbell order and dl_chan sets the pace.
    # Each cell's first job must still be in flight when the next cell starts its first tile.
    c.act('memlat', 0, 0)
    c.act('reach', 'cell1_after_cell0', 'iq:1:0:0', '0:0:started')
    c.act('reach', 'cell2_after_cell1', 'iq:2:0:0', '1:0:started')
    c.act('doorbells', PORT_GAP, *[v for cell in range(3) for v in (cell, 2)])
    for cell in range(3):
        c.model_doorbell(cell, 2)
    for cell in range(3):
        c.service(cell, 2)
    c.check_counters()
    return c


@builder
def chan_singular_reduced():
    c = TimedCase('chan_singular_reduced', 'reduced', 'cell 0 runs an 8x4 las job whose block 1 has two equal '
                  'columns and zero noise, cell 1 an 8x4 mmse job whose block 0 has a zero column and zero noise, '
                  'and cell 2 a regular 8x4 las job, rung together so that their blocks follow each other; C0[25] '
                  'is set in the first two completions only')
    for cell in range(3):
        c.add_cell(cell, 0x21_d000_0000 + cell * 0x100_0000, 4 * MIB)
    equal = gen.make_job(990, streams=8, layers=4, qm=[1, 1, 2, 0], prb_count=3, symbols=2, snr_db=12,
                         singular_blocks=(1,))
    c.add_job(0, equal, mode=1, cap=16, budget=10 ** 6, slot=320, tag=0x5C4E0010)
    zero = gen.make_job(991, streams=8, layers=4, qm=[3, 2, 1, 0], prb_count=2, symbols=2, snr_db=12,
                        singular_blocks=(0,))
    zero.h[0][2] = 0
    c.add_job(1, zero, mode=0, cap=1, budget=0, slot=321, tag=0x5C4E0011)
    regular = gen.make_job(992, streams=8, layers=4, qm=[2, 2, 1, 1], prb_count=2, symbols=2, snr_db=12)
    c.add_job(2, regular, mode=1, cap=16, budget=10 ** 6, slot=322, tag=0x5C4E0012)
    c.start()
    c.act('doorbells', PORT_GAP, 0, 1, 1, 1, 2, 1)
    for cell in range(3):
        c.model_doorbell(cell, 1)
    for cell in range(3):
        c.service(cell, 1)
    flags = [c.record_at(cell, 0)[1][4].flags for cell in range(3)]
    if flags != [2, 2, 0]:
        raise RuntimeError('chan_singular_reduced: the model flags the jobs %s, not 2, 2 and 0' % flags)
    c.check_counters()
    return c


# Abort offsets from the landing of a block's H and noise, across the 96-cycle back-to-back time of a
# reduced-size block in dl_chan (interface specification, Scheduling and sharing) and beyond, so that
# the kill meets each stage of the block
CHAN_KILL_OFFSETS = (8, 48, 88, 136, 184)


@builder
def kill_mid_chan():
    c = TimedCase('kill_mid_chan', 'reduced', 'in %d rounds, cell 0 is aborted %s cycles after the H and noise of '
                  'its one 4-PRB block, singular with zero noise, have landed, so the block is in dl_chan, while '
                  'the 2-PRB block of cell 1 follows it; every job of cell 1 must complete bit-exact without the '
                  'singular flag, and a last job of cell 0 bit-exact'
                  % (len(CHAN_KILL_OFFSETS), ', '.join(map(str, CHAN_KILL_OFFSETS))))
    rounds = len(CHAN_KILL_OFFSETS)
    cs = c.add_cell(0, 0x21_e000_0000, 4 * MIB, dring_size=8, cring_size=8)
    c.add_cell(1, 0x21_f000_0000, 4 * MIB, dring_size=8, cring_size=8)
    pairs = []
    for k in range(rounds):
        singular = gen.make_job(960 + k, streams=16, layers=4, qm=[2, 1, 3, 0], prb_count=4, symbols=2, chblk=2,
                                snr_db=10, singular_blocks=(0,))
        killed = c.add_job(0, singular, mode=1, cap=16, budget=10 ** 6, slot=330, tag=0x6C4A0000 + k)
        follow = c.add_job(1, gen.make_job(970 + k, streams=16, layers=4, qm=[3, 2, 1, 0], prb_count=2, symbols=2,
                                           chblk=1, snr_db=10), mode=1, cap=16, budget=10 ** 6, slot=331,
                           tag=0x6C4B0000 + k)
        pairs.append((killed, follow))
    c.add_job(0, gen.make_job(969, streams=16, layers=4, qm=[1, 3, 0, 2], prb_count=3, symbols=2, chblk=1,
                              snr_db=10), mode=1, cap=16, budget=10 ** 6, slot=330, tag=0x6C4A00FF)
    c.start()

    # H and noise buffers are placed one after the other, so one range holds the reads of both
    # until the two blocks are queued, and a release lets them land together.
    for k, offset in enumerate(CHAN_KILL_OFFSETS):
        ranges = [(d.h, d.noise + BEAT - 1) for d in pairs[k]]
        for base, limit in ranges:
            c.act('hold', base, limit)
        c.doorbell(0, k + 1)
        c.doorbell(1, k + 1)
        for base, _ in ranges:
            c.act('await_held', base, 20000, 2)
        for base, _ in ranges:
            c.act('release', base)
        c.act('await_delivered', ranges[0][0], 2000)
        c.wait(offset)
        c.act('abort_at', 0, '-', PORT_GAP, 100, '%d:started' % k, '%d:unwritten' % k)
        c.block.write(cell_reg(0, tlm.C_CTRL), 0)
        c.service(0, 1)
        c.service(1, 1)
        pos, (_, _, _, _, comp) = c.record_at(0, k)
        c.replace(pos, aborted(comp, cs.dring_base + BEAT * k))
        if comp.flags != 2 or c.record_at(1, k)[1][4].flags != 0:
            raise RuntimeError('kill_mid_chan: the model does not flag the killed job alone as singular')
        c.write(cell_reg(0, tlm.C_CTRL), 1)

    c.doorbell(0, rounds + 1)
    c.service(0, 1)
    c.check_counters()
    return c


# Doorbells back to back

@builder
def doorbells_back_to_back():
    c = TimedCase('doorbells_back_to_back', 'reduced', 'six doorbells of cell 0 in successive register writes, '
                  'then doorbells of cells 1 to 7 in successive writes, each as soon as the register port takes it')
    for cell in range(8):
        c.add_cell(cell, 0x22_0000_0000 + cell * 0x1000_0000, 2 * MIB)
    for i in range(6):
        c.add_job(0, mid_job(860 + i, prb_count=1, symbols=2, snr_db=12), mode=i & 1, cap=8, budget=10 ** 6,
                  slot=260 + i, tag=0xDB000000 + i)
    for cell in range(1, 8):
        c.add_job(cell, mid_job(870 + cell, prb_count=2, symbols=2, snr_db=12), mode=1, cap=8, budget=10 ** 6,
                  slot=270 + cell, tag=0xDB100000 + cell)
    c.start()
    c.act('doorbells', PORT_GAP, *[v for prod in range(1, 7) for v in (0, prod)])
    for prod in range(1, 7):
        c.model_doorbell(0, prod)
    c.act('doorbells', PORT_GAP, *[v for cell in range(1, 8) for v in (cell, 1)])
    for cell in range(1, 8):
        c.model_doorbell(cell, 1)
    c.service(0, 6)
    for cell in range(1, 8):
        c.service(cell, 1)
    c.check_counters()
    return c


# Reset with every cell busy

@builder
def reset_all_busy():
    c = TimedCase('reset_all_busy', 'reduced', 'reset of the block and the memory while all eight cells run jobs; '
                  'every register then reads its reset value, and a new job in cell 3 is bit-exact, its reads '
                  'following the first doorbell')
    for cell in range(8):
        c.add_cell(cell, 0x23_0000_0000 + cell * 0x1000_0000, 2 * MIB)
    lost = []
    for cell in range(8):
        lost.append(c.add_job(cell, mid_job(880 + cell, prb_count=6, symbols=8, snr_db=6), mode=cell & 1, cap=16,
                              budget=10 ** 6, slot=280 + cell, tag=0x4E500000 + cell))
    after = c.add_job(3, mid_job(890, prb_count=3, symbols=2, snr_db=10), mode=1, cap=16, budget=10 ** 6,
                      slot=290, tag=0x4E510000)
    c.start()
    for desc in lost:
        job = tlm.run_job(desc, c.mem, 4)
        c.extra_partial += job.outputs
        c.extra_regions += [(b, b + n - 1) for b, n in tlm.output_spans(desc)]
    for cell in range(8):
        c.act('doorbell', cell, 1)
    # Early enough that no job has finished at the faster pace
    c.wait(1500)
    for cell in range(8):
        c.expect(cell_reg(cell, tlm.C_STATUS), 1, 1)
    c.act('reset', 3)

    c.block = Block(c.mem, **c.params)
    c.read(tlm.R_ID)
    c.expect(tlm.R_PARAMS, PARAMS[c.size])
    c.read(tlm.R_CTRL)
    c.read(tlm.R_STATUS)
    c.read(tlm.R_IRQ_SUMMARY)
    for cell in range(8):
        for off, value in sorted(CELL_RESET.items()):
            c.expect(cell_reg(cell, off), value)

    # descriptor 1 of cell 3 becomes entry 0 of a ring one entry further on
    cs = c.cells[3]
    cs.dring_base += BEAT
    c.program(cs)
    c.write(tlm.R_CTRL, 1)
    c.doorbell(3, 1)
    c.act('first_reads', 3, 2500)
    c.service(3, 1)
    c.check_counters()
    assert after.tag == c.block.records[-1][4].tag
    return c


# Cells interleaved with long searches

def interleave_case(name, size, streams, layers, prb_count, symbols):
    c = TimedCase(name, size, 'four cells of %dx%d 256QAM las jobs at 2 dB in 1-PRB blocks, cap 16, rung together '
                  'so that their turns interleave while REs of earlier blocks still search' % (streams, layers))
    for cell in range(4):
        c.add_cell(cell, 0x24_0000_0000 + cell * 0x1000_0000, 4 * MIB)
    for cell in range(4):
        for i in range(2):
            jd = gen.make_job(900 + 10 * cell + i, streams=streams, layers=layers, qm=[3] * layers,
                              prb_count=prb_count, symbols=symbols, snr_db=2)
            c.add_job(cell, jd, mode=1, cap=16, budget=10 ** 6, slot=300 + cell, tag=0x51070000 + 16 * cell + i)
    c.start()
    c.act('reach', 'next_job_after_other_cells', 'iq:0:1:0', '1:0:written', '2:0:written', '3:0:written')
    c.act('doorbells', PORT_GAP, *[v for cell in range(4) for v in (cell, 2)])
    for cell in range(4):
        c.model_doorbell(cell, 2)
    for cell in range(4):
        c.service(cell, 2)
    c.check_counters()
    return c


@builder
def block_slot_interleave():
    return interleave_case('block_slot_interleave', 'reduced', 16, 4, 12, 4)


@builder
def block_slot_interleave_full():
    return interleave_case('block_slot_interleave_full', 'full', 32, 16, 12, 2)


# 8-PRB 32x16 job

@builder
def smoke_32x16_8prb():
    c = TimedCase('smoke_32x16_8prb', 'full', 'las, 32x16, 8 PRB, 4 symbols, QPSK to 256QAM per layer at 12 dB')
    c.add_cell(0, 0x25_0000_0000, 4 * MIB)
    jd = gen.make_job(910, streams=32, layers=16, qm=[2, 2, 2, 2, 1, 1, 1, 1, 0, 0, 0, 0, 3, 3, 3, 3], prb_count=8,
                      symbols=4, snr_db=12)
    c.add_job(0, jd, mode=1, cap=16, budget=400000, prb_start=40, slot=9, tag=0x5E0C0001)
    c.start()
    c.doorbell(0)
    c.service(0, 1)
    c.check_counters()
    return c


# Locked registers of a disabled cell that is still busy

@builder
def locked_busy():
    c = TimedCase('locked_busy', 'reduced', 'cell 0 disabled while its job runs: writes of every window and ring '
                  'register are ignored while STATUS.busy reads 1, and take effect once the job has completed')
    cs = c.add_cell(0, 0x26_0000_0000, 4 * MIB)
    c.add_job(0, long_job(930, prb_count=4), mode=1, cap=16, budget=10 ** 6, slot=330, tag=0x10C00001)
    c.start()
    c.doorbell(0)
    c.wait(1500)
    c.write(cell_reg(0, tlm.C_CTRL), 0)
    c.expect(cell_reg(0, tlm.C_STATUS), 1, 1)
    held = ((tlm.C_WIN_BASE_LO, cs.win_base & 0xFFFFFFFF), (tlm.C_WIN_BASE_HI, cs.win_base >> 32),
            (tlm.C_WIN_LIMIT_LO, cs.win_limit & 0xFFFFFFFF), (tlm.C_WIN_LIMIT_HI, cs.win_limit >> 32),
            (tlm.C_DRING_BASE_LO, cs.dring_base & 0xFFFFFFFF), (tlm.C_DRING_BASE_HI, cs.dring_base >> 32),
            (tlm.C_DRING_SIZE, cs.dring_size), (tlm.C_CRING_BASE_LO, cs.cring_base & 0xFFFFFFFF),
            (tlm.C_CRING_BASE_HI, cs.cring_base >> 32), (tlm.C_CRING_SIZE, cs.cring_size))
    for off, value in held:
        low = off in (tlm.C_WIN_BASE_LO, tlm.C_WIN_LIMIT_LO, tlm.C_DRING_BASE_LO, tlm.C_CRING_BASE_LO)
        other = 4 if off in (tlm.C_DRING_SIZE, tlm.C_CRING_SIZE) else value ^ (0x40 if low else 1)
        c.act('write_ignored', cell_reg(0, off), other)
    for off, value in held:
        c.expect(cell_reg(0, off), value)
    c.expect(cell_reg(0, tlm.C_DRING_PROD), 1)
    c.expect(cell_reg(0, tlm.C_STATUS), 1, 1)
    c.service(0, 1)
    c.poll(cell_reg(0, tlm.C_STATUS), 0, 1)
    c.write(cell_reg(0, tlm.C_WIN_LIMIT_HI), (cs.win_limit >> 32) + 1)
    c.expect(cell_reg(0, tlm.C_WIN_LIMIT_HI), (cs.win_limit >> 32) + 1)
    c.write(cell_reg(0, tlm.C_DRING_SIZE), 4)
    c.expect(cell_reg(0, tlm.C_DRING_SIZE), 4)
    c.expect(cell_reg(0, tlm.C_DRING_PROD), 0)
    c.expect(cell_reg(0, tlm.C_DRING_CONS), 0)
    c.check_counters()
    return c


# Deadlines meeting the completion, and merged doorbells

RERUNS = 30


@builder
def deadline_same_cycle():
    c = TimedCase('deadline_same_cycle', 'reduced', 'a job rerun %d times with the memory at fixed timing and the '
                  'DEADLINE register set to the commonest age the earlier reruns reported, or one cycle less; a run '
                  'issued in the cycle its deadline is reached is no miss, one issued a cycle later is' % RERUNS, timeout=600000)
    c.add_cell(0, 0x27_0000_0000, 4 * MIB, dring_size=32, cring_size=32)
    jd = mid_job(940, prb_count=2, symbols=2, snr_db=12)
    for i in range(RERUNS + 1):
        c.add_job(0, jd, mode=0, cap=1, budget=0, slot=340 + i, tag=0xDD000000 + i)
    c.start()
    c.act('memlat', 0, 0, 100, 100)
    c.doorbell(0, 1)
    c.service(0, 1)

    # The age varies by some tens of cycles with the phase of the doorbell. The deadline is the
    # commonest age seen so far, and one cycle less on every other rerun, so a rerun at that age is
    # met in the cycle of its deadline on one and missed by one cycle on the other.
    for index in range(1, RERUNS + 1):
        c.act('c3_deadline', 0, min(1, index - 1), max(0, index - 1), -(index % 2))
        c.doorbell(0, index + 1)
        c.service(0, 1)
        c.act('deadline_check', 0, index)
        c.record_at(0, index)[1][4].loose.add('flags')
    c.act('deadline_summary', 0)
    c.check_counters()
    return c


MERGE_SPACING = 20000


@builder
def deadline_merge():
    c = TimedCase('deadline_merge', 'reduced', 'five doorbells %d cycles apart to a disabled cell, so the fifth '
                  'merges into the fourth record; descriptor 4 must count its deadline from the fourth doorbell '
                  'and descriptor 3 from its own' % MERGE_SPACING, timeout=600000)
    c.add_cell(0, 0x28_0000_0000, 4 * MIB)
    deadlines = [0, 0, 0, MERGE_SPACING + MERGE_SPACING // 2, MERGE_SPACING // 2]
    for i, deadline in enumerate(deadlines):
        c.add_job(0, mid_job(950 + i, prb_count=1, symbols=2, snr_db=12), mode=0, cap=1, budget=0, deadline=deadline,
                  slot=350 + i, tag=0xDE000000 + i)
    c.start()
    c.write(cell_reg(0, tlm.C_CTRL), 0)
    for prod in range(1, 6):
        if prod > 1:
            c.wait(MERGE_SPACING)
        c.doorbell(0, prod)
    c.wait(100)
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.service(0, 5)
    c.record_at(0, 4)[1][4].flags |= 1
    c.check_counters()
    c.read_dlmiss({0: 1})
    return c


# The 16x4 example job of the interface specification, in both builds

@builder
def example_16x4():
    reduced = example_16x4_at('reduced')
    assert reduced.expected() == example_16x4_at('full').expected()
    reduced.size = 'any'
    return reduced


def example_16x4_at(size):
    c = TimedCase('example_16x4', size, 'the 16x4 example job of the interface specification: cell 5, PRBs 100 to '
                  '109, 14 symbols, QPSK to 256QAM, 4-PRB blocks, las, at the documented addresses')
    cs = c.add_cell(5, 0x0_8000_0000, 256 * 1024, dring_size=2, cring_size=2)
    cs.dring_base, cs.cring_base = 0x0_8003_0000, 0x0_8003_1000
    c.regions = [(cs.cring_base, cs.cring_base + 2 * 32 - 1)]
    jd = gen.make_job(920, streams=16, layers=4, qm=[0, 1, 2, 3], prb_count=10, symbols=14, chblk=2, snr_db=14)
    d = c.add_job(5, jd, mode=1, cap=16, budget=10 ** 6, prb_start=100, slot=3, tag=0x16040005, iq=0x0_8000_0000,
                  h=0x0_8002_0000, noise=0x0_8002_1000, sinr=0x0_8002_1040, llr=0x0_8002_2000, llr_stride=13440)
    assert d.words()[:4] == [0x00030105, 0x000A0064, 0x0204100E, 0x000000E4]
    assert [e for _, _, e in d.extents()][:3] == [112640, 3072, 64]
    c.start()
    c.doorbell(5)
    c.service(5, 1)
    c.check_counters()
    return c


# Aborts beside read errors of another cell, while two more cells run out of budget

ABORT_ROUNDS = (('admitting', 0), ('draining', 2), ('fetch_open', 5))


@builder
def abort_rderr_budget():
    c = TimedCase('abort_rderr_budget', 'reduced', 'cell 0 aborted with its job %s while the SLVERR, DECERR and SLVERR '
                  'on tile 1 of a job of cell 1 are released %s cycles later, in three rounds, while cells 2 and 3 run las jobs '
                  'whose iter_budget runs out' % (', '.join(s for s, _ in ABORT_ROUNDS),
                                                  ', '.join(str(n) for _, n in ABORT_ROUNDS)), timeout=600000)
    cs = c.add_cell(0, 0x40_0000_0000, 4 * MIB)
    for cell in (1, 2, 3):
        c.add_cell(cell, 0x40_0000_0000 + cell * 0x1000_0000, 4 * MIB)
    aborted_jobs = [c.add_job(0, long_job(1100 + r, prb_count=24 if r == 0 else 4), mode=1, cap=16, budget=10 ** 6,
                              slot=500 + r, tag=0xAB500000 + r) for r in range(len(ABORT_ROUNDS))]
    failing = [c.add_job(1, mid_job(1110 + r, prb_count=3), mode=1, cap=16, budget=10 ** 6, slot=510 + r,
                         tag=0xAB510000 + r) for r in range(len(ABORT_ROUNDS))]
    for cell in (2, 3):
        for i in range(2):
            c.add_job(cell, mid_job(1120 + 2 * cell + i, prb_count=6, symbols=4, snr_db=2), mode=1, cap=16,
                      budget=500 + 100 * i, slot=520 + cell, tag=0xAB520000 + 16 * cell + i)
    c.start()
    c.act('memlat', 60, 40)
    c.doorbell(2)
    c.doorbell(3)

    # A held IQ burst of cell 1 can keep a job of cell 0 from being admitted at all, so cell 0
    # rings first and has its first LLR row held before cell 1 rings, unless the abort is aimed
    # at its open fetch. The 24-PRB job is then still admitting a later turn.
    for r, (state, gap) in enumerate(ABORT_ROUNDS):
        d = failing[r]
        beat = d.iq + tlm.tile_stride(d.symbols, d.streams)
        c.rderr(beat, tlm.DECERR if r == 1 else tlm.SLVERR)
        held = []
        if state in ('admitting', 'draining'):
            held.append(aborted_jobs[r].llr)
        else:
            held.append(cs.dring_base + BEAT * r)
        for base in held:
            c.act('hold', base, base + BEAT - 1)
        if state != 'fetch_open':
            c.doorbell(0, r + 1)
        if state != 'fetch_open':
            c.act('await_held', held[0], 200000)
        c.act('hold', beat, beat + BEAT - 1)
        c.doorbell(1, r + 1)
        c.act('await_held', beat, 200000)
        if state == 'fetch_open':
            c.doorbell(0, r + 1)
        c.act('abort_at', 0, '-', PORT_GAP, 200000, '%d:%s' % (r, state))
        if gap:
            c.wait(gap)
        c.act('release', beat)
        for base in held:
            c.act('release', base)
        c.block.write(cell_reg(0, tlm.C_CTRL), 4)
        c.service(0, 1)
        c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
        c.expect(cell_reg(0, tlm.C_DRING_CONS), r + 1)
        c.write(cell_reg(0, tlm.C_CTRL), 1)
        c.service(1, 1)
    c.service(2, 2)
    c.service(3, 2)

    for r, (state, _) in enumerate(ABORT_ROUNDS):
        pos, (_, _, _, job, comp) = c.record_at(0, r)
        daddr = cs.dring_base + BEAT * r
        if state == 'fetch_open':
            c.replace(pos, tlm.Completion(tlm.ST_ABORTED, 0, comp.tag, comp.slot, tlm.E_ABORT_READ, daddr), job=None)
        else:
            c.replace(pos, aborted(comp, daddr))
        assert c.record_at(1, r)[1][4].status == tlm.ST_READ
    for cell in (2, 3):
        assert any(c.record_at(cell, i)[1][4].degraded for i in range(2))
    c.check_counters()
    c.read_dlmiss({})
    return c


# A read error that returns after the job's later IQ bursts, then the cell's next job

LATE_ROUNDS = ((2, 100), (1, 100), (2, 30), (0, 60))


@builder
def kill_rderr_late_next():
    c = TimedCase('kill_rderr_late_next', 'reduced', 'in %d rounds, a 3-PRB job of cell 1 with an SLVERR on the first '
                  'IQ beat of tile %s, whose burst the memory holds %s cycles after it is issued while the later '
                  'bursts return, then a valid job of cell 1; cell 2 runs beside' % (
                      len(LATE_ROUNDS), ', '.join(str(t) for t, _ in LATE_ROUNDS),
                      ', '.join(str(w) for _, w in LATE_ROUNDS)), timeout=40000)
    c.add_cell(1, 0x43_1000_0000, 4 * MIB, dring_size=16, cring_size=16)
    c.add_cell(2, 0x43_2000_0000, MIB)
    rounds = []
    for r in range(len(LATE_ROUNDS)):
        bad = c.add_job(1, mid_job(1160 + r, prb_count=3), mode=1, cap=16, budget=10 ** 6, slot=570 + r,
                        tag=0x1A700000 + 2 * r)
        c.add_job(1, mid_job(1170 + r, prb_count=2, symbols=2, snr_db=10), mode=1, cap=16, budget=10 ** 6,
                  slot=580 + r, tag=0x1A700001 + 2 * r)
        rounds.append(bad)
    c.add_job(2, mid_job(1180, prb_count=8, symbols=4, snr_db=10), mode=1, cap=16, budget=10 ** 6, slot=590,
              tag=0x1A710000)
    c.start()
    c.act('memlat', 60, 40)
    c.doorbell(2)
    for r, (tile, wait) in enumerate(LATE_ROUNDS):
        d = rounds[r]
        beat = d.iq + tile * tlm.tile_stride(d.symbols, d.streams)
        c.rderr(beat, tlm.SLVERR)
        c.act('hold', beat, beat + BEAT - 1)
        c.doorbell(1, 2 * r + 1)
        c.act('await_held', beat, 20000)
        c.wait(wait)
        c.act('release', beat)
        c.service(1, 1)
        c.doorbell(1, 2 * r + 2)
        c.service(1, 1)
        assert c.record_at(1, 2 * r)[1][4].status == tlm.ST_READ
        assert c.record_at(1, 2 * r + 1)[1][4].status == tlm.ST_OK
    c.service(2, 1)
    c.check_counters()
    return c


# A descriptor fetch that fails while the abort waits for it

@builder
def abort_fetch_error():
    c = TimedCase('abort_fetch_error', 'reduced', 'cell 0 aborted while the fetch of descriptor 0 is held, which then '
                  'answers SLVERR: the descriptor completes with 0x51, the abort completes descriptors 1 and 2, and '
                  'the cell then halts with 0x80; re-enabled, it runs the next descriptor')
    cs = c.add_cell(0, 0x44_0000_0000, 2 * MIB)
    c.add_cell(1, 0x44_1000_0000, MIB)
    for i in range(3):
        c.add_job(0, tiny_job(1190 + i), images=False, mode=1, cap=4, budget=100, slot=600 + i, tag=0xAF000000 + i)
    c.add_job(0, mid_job(1193, prb_count=1, symbols=2, snr_db=10), mode=1, cap=16, budget=10 ** 6, slot=603,
              tag=0xAF000003)
    c.add_job(1, mid_job(1194, prb_count=2, symbols=2, snr_db=10), mode=1, cap=16, budget=10 ** 6, slot=604,
              tag=0xAF010000)
    c.start()
    c.doorbell(1)

    # The model never reads the descriptor, so the error is armed in the script only.
    c.act('rderr', cs.dring_base, tlm.SLVERR)
    c.act('hold', cs.dring_base, cs.dring_base + BEAT - 1)
    c.write(cell_reg(0, tlm.C_CTRL), 0)
    c.doorbell(0, 3)
    c.act('write', cell_reg(0, tlm.C_CTRL), 1)
    c.act('abort_at', 0, '-', PORT_GAP, 20000, '0:fetch_open')
    c.block.write(cell_reg(0, tlm.C_CTRL), 4)
    c.act('release', cs.dring_base)
    c.service(0, 3)
    c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
    c.poll(cell_reg(0, tlm.C_STATUS), 4, 7, 2000)
    c.expect(cell_reg(0, tlm.C_CTRL), 0)
    c.expect(cell_reg(0, tlm.C_ERR_CODE), tlm.RING_READ)
    c.expect(cell_reg(0, tlm.C_ERR_ADDR_LO), cs.dring_base & 0xFFFFFFFF)
    c.expect(cell_reg(0, tlm.C_ERR_ADDR_HI), cs.dring_base >> 32)
    c.read(cell_reg(0, tlm.C_DRING_CONS))
    c.read(cell_reg(0, tlm.C_CRING_PROD))
    c.act('rderr', cs.dring_base, 0)
    c.write(cell_reg(0, tlm.C_IRQ_STATUS), 7)
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.expect(cell_reg(0, tlm.C_STATUS), 0, 4)
    c.doorbell(0, 4)
    c.service(0, 1)
    c.service(1, 1)

    # Descriptor 1 may have been fetched before the abort, which gives 0x50 with its tag.
    for index in range(3):
        pos, (_, _, _, job, comp) = c.record_at(0, index)
        assert comp.code == tlm.E_ABORT_UNREAD
        if index == 1:
            c.either_read.add(pos)
            comp.tag = 0xAF000001
            comp.slot = 601
    c.check_counters()
    return c


@builder
def kill_rderr_next_job():
    c = TimedCase('kill_rderr_next_job', 'reduced', 'at a mean memory latency of 20 cycles, an mmse job and a las job of '
                  'cell 1 each killed by an SLVERR on tile 1, each followed by a valid job of the cell', timeout=30000)
    c.add_cell(1, 0x43_8000_0000, 4 * MIB)
    for r, mode in enumerate((0, 1)):
        bad = c.add_job(1, mid_job(1185 + r, prb_count=3), mode=mode, cap=16, budget=10 ** 6, slot=595 + 2 * r,
                        tag=0x1A720000 + 2 * r)
        c.rderr(bad.iq + tlm.tile_stride(bad.symbols, bad.streams), tlm.SLVERR)
        c.add_job(1, mid_job(1187 + r, prb_count=2), mode=mode, cap=16, budget=10 ** 6, slot=596 + 2 * r,
                  tag=0x1A720001 + 2 * r)
    c.start()
    c.act('memlat', 20, 20)
    for prod in range(1, 5):
        c.doorbell(1, prod)
        c.service(1, 1)
    assert [c.record_at(1, i)[1][4].status for i in range(4)] == [tlm.ST_READ, tlm.ST_OK] * 2
    c.check_counters()
    c.size = 'any'
    return c


KILL_KINDS = ('write error', 'deadline', 'abort', 'noise read error')
FAST_DEADLINE = 1500


@builder
def kill_next_job_fast():
    c = TimedCase('kill_next_job_fast', 'reduced', 'at a mean memory latency of 20 cycles, jobs of cell 0 killed by '
                  'a %s, each followed by a valid job of the cell rung right after the completion' %
                  ', '.join(KILL_KINDS[:-1]) + ' and a ' + KILL_KINDS[-1], timeout=60000)
    cs = c.add_cell(0, 0x45_0000_0000, 4 * MIB, dring_size=16, cring_size=16)
    c.add_cell(1, 0x45_1000_0000, MIB)
    killed = []
    for r, kind in enumerate(KILL_KINDS):
        killed.append(c.add_job(0, long_job(1200 + r, prb_count=2), mode=1, cap=16, budget=10 ** 6,
                                deadline=FAST_DEADLINE if kind == 'deadline' else 0, slot=610 + 2 * r,
                                tag=0x4F000000 + 2 * r))
        c.add_job(0, mid_job(1210 + r, prb_count=2, symbols=2, snr_db=10), mode=r & 1, cap=16, budget=10 ** 6,
                  slot=611 + 2 * r, tag=0x4F000001 + 2 * r)
    c.add_job(1, mid_job(1220, prb_count=4, symbols=4, snr_db=8), mode=1, cap=16, budget=10 ** 6, slot=620,
              tag=0x4F010000)
    c.start()
    c.act('memlat', 20, 20)
    c.write(cell_reg(0, tlm.C_CTRL), 3)
    c.doorbell(1)
    for r, kind in enumerate(KILL_KINDS):
        d = killed[r]
        if kind == 'write error':
            c.wrerr(d.llr, tlm.SLVERR)
        elif kind == 'noise read error':
            c.rderr(d.noise, tlm.SLVERR)
        if kind == 'abort':
            c.doorbell(0, 2 * r + 1)
            c.act('abort_at', 0, '-', PORT_GAP, 20000, '%d:started' % (2 * r))
            c.block.write(cell_reg(0, tlm.C_CTRL), 6)
            c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
            c.write(cell_reg(0, tlm.C_CTRL), 3)
            c.service(0, 1)
        else:
            c.doorbell(0, 2 * r + 1)
            c.service(0, 1)
        c.doorbell(0, 2 * r + 2)
        c.service(0, 1)
    c.service(1, 1)

    for r, kind in enumerate(KILL_KINDS):
        pos, (_, _, _, job, comp) = c.record_at(0, 2 * r)
        daddr = cs.dring_base + BEAT * 2 * r
        if kind == 'abort':
            c.replace(pos, aborted(comp, daddr))
        elif kind == 'deadline':
            record = tlm.Completion(tlm.ST_DEADLINE, 0, comp.tag, comp.slot, tlm.E_DEADLINE, daddr)
            record.flags = 1
            record.loose |= {'res_done', 'iters', 'degraded'}
            c.replace(pos, record)
        else:
            assert comp.status in (tlm.ST_WRITE, tlm.ST_READ)
        assert c.record_at(0, 2 * r + 1)[1][4].status == tlm.ST_OK
    c.check_counters()
    c.read_dlmiss({0: 1})
    return c


CAUSE_DEADLINE = 3000


@builder
def kill_first_cause():
    c = TimedCase('kill_first_cause', 'reduced', 'three jobs of cell 0 meet two kill causes in a set order: an abort '
                  'and then an SLVERR on a held IQ burst, an SLVERR on the second turn and then an abort while the '
                  'write response of the first turn is held, and a deadline kill and then an SLVERR; each keeps the status of the first cause',
                  timeout=400000)
    cs = c.add_cell(0, 0x46_0000_0000, 4 * MIB, dring_size=8, cring_size=8)
    c.add_cell(1, 0x46_1000_0000, MIB)
    jobs = [c.add_job(0, long_job(1230 + r, prb_count=12 if r == 1 else 4), mode=1, cap=16, budget=10 ** 6,
                      deadline=CAUSE_DEADLINE if r == 2 else 0, slot=630 + r, tag=0x4F100000 + r) for r in range(3)]
    c.add_job(0, mid_job(1233, prb_count=1, symbols=2, snr_db=10), mode=1, cap=16, budget=10 ** 6, slot=633,
              tag=0x4F100003)
    c.add_job(1, mid_job(1234, prb_count=4, symbols=4, snr_db=8), mode=1, cap=16, budget=10 ** 6, slot=634,
              tag=0x4F110000)
    c.start()
    c.doorbell(1)

    def tile_beat(d, tile):
        return d.iq + tile * tlm.tile_stride(d.symbols, d.streams)

    # abort first, read error second
    d = jobs[0]
    beat = tile_beat(d, 1)
    c.rderr(beat, tlm.SLVERR)
    c.act('hold', beat, beat + BEAT - 1)
    c.doorbell(0, 1)
    c.act('await_held', beat, 200000)
    c.act('abort_at', 0, '-', PORT_GAP, 200000, '0:started')
    c.block.write(cell_reg(0, tlm.C_CTRL), 4)
    c.wait(KILL_SETTLE)
    c.act('release', beat)
    c.service(0, 1)
    c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)

    # read error first, abort second, while the write response of the job's first LLR row is held
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    d = jobs[1]
    beat, row = tile_beat(d, 4), d.llr
    c.rderr(beat, tlm.SLVERR)
    c.act('hold', beat, beat + BEAT - 1)
    c.act('hold', row, row + BEAT - 1)
    c.doorbell(0, 2)
    c.act('await_held', row, 200000)
    c.act('await_held', beat, 200000)
    c.act('release', beat)

    # The cell may learn of the read status only once the whole failing burst is in, which
    # takes over a thousand cycles when the memory offers R beats in few cycles.
    c.act('await_delivered', beat, 200000)
    c.wait(3 * KILL_SETTLE)
    c.expect(cell_reg(0, tlm.C_CRING_PROD), 1)
    c.act('abort_at', 0, '-', PORT_GAP, 200000, '1:written')
    c.block.write(cell_reg(0, tlm.C_CTRL), 4)
    c.act('release', row)
    c.service(0, 1)
    c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)

    # deadline kill first, read error second
    c.write(cell_reg(0, tlm.C_CTRL), 3)
    d = jobs[2]
    beat = tile_beat(d, 1)
    c.rderr(beat, tlm.SLVERR)
    c.act('hold', beat, beat + BEAT - 1)
    c.doorbell(0, 3)
    c.act('await_held', beat, 200000)
    c.poll(cell_reg(0, tlm.C_IRQ_STATUS), 4, 4, 20000)
    c.wait(KILL_SETTLE)
    c.act('release', beat)
    c.service(0, 1)
    c.wait(200)
    c.doorbell(0, 4)
    c.service(0, 1)
    c.service(1, 1)

    pos, (_, _, _, job, comp) = c.record_at(0, 0)
    c.replace(pos, aborted(comp, cs.dring_base))
    assert c.record_at(0, 1)[1][4].status == tlm.ST_READ
    pos, (_, _, _, job, comp) = c.record_at(0, 2)
    record = tlm.Completion(tlm.ST_DEADLINE, 0, comp.tag, comp.slot, tlm.E_DEADLINE, cs.dring_base + 2 * BEAT)
    record.flags = 1
    record.loose |= {'res_done', 'iters', 'degraded'}
    c.replace(pos, record)
    c.check_counters()
    c.read_dlmiss({0: 1})
    return c


# Kill latency of a lone abort, whose slot-1 kill follows the slot-0 kill by one cycle

LONE_ABORT_LATENCY = 4
LONE_ABORT_STATES = ('admitting', 'written') * 4


@builder
def abort_kill_latency():
    c = TimedCase('abort_kill_latency', 'reduced', 'cell 0 alone aborted %d times at a mean memory latency of 20 '
                  'cycles, its 16-PRB job admitting or with LLR rows written; no burst of the job may be presented '
                  'more than %d cycles after the edge that applies the abort' % (len(LONE_ABORT_STATES),
                                                                                 LONE_ABORT_LATENCY),
                  timeout=400000)
    cs = c.add_cell(0, 0x47_0000_0000, 8 * MIB, dring_size=16, cring_size=16)
    for r in range(len(LONE_ABORT_STATES)):
        c.add_job(0, mid_job(1240 + r, prb_count=16, symbols=4, snr_db=2), mode=1, cap=16, budget=10 ** 6,
                  slot=640 + r, tag=0x4F200000 + r)
    c.add_job(0, mid_job(1250, prb_count=1, symbols=2, snr_db=10), mode=1, cap=16, budget=10 ** 6, slot=650,
              tag=0x4F200010)
    c.start()
    c.act('memlat', 20, 20)
    c.act('kill_latency', LONE_ABORT_LATENCY)
    for r, state in enumerate(LONE_ABORT_STATES):
        c.doorbell(0, r + 1)
        c.act('abort_at', 0, '-', PORT_GAP, 200000, '%d:%s' % (r, state))
        c.block.write(cell_reg(0, tlm.C_CTRL), 4)
        c.service(0, 1)
        c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
        c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.wait(200)
    c.doorbell(0)
    c.service(0, 1)
    for r in range(len(LONE_ABORT_STATES)):
        pos, (_, _, _, job, comp) = c.record_at(0, r)
        c.replace(pos, aborted(comp, cs.dring_base + BEAT * r))
    c.check_counters()
    return c


# Doorbells in the first cycle after reset and right after every kind of re-enable

@builder
def doorbell_first_cycle():
    c = TimedCase('doorbell_first_cycle', 'reduced', 'reset of the block and the memory while cells 0 to 2 run and '
                  'cell 3 aborts into a full completion ring, a doorbell of cell 0 in the first cycle after reset '
                  'served once the cell is programmed, then doorbells in the write right after re-enabling the '
                  'cell after an abort and after re-enabling the block', timeout=600000)
    for cell in range(4):
        c.add_cell(cell, 0x41_0000_0000 + cell * 0x1000_0000, 2 * MIB, cring_size=2 if cell == 3 else 8)
    lost = [c.add_job(cell, mid_job(1130 + cell, prb_count=6, symbols=8, snr_db=6), mode=cell & 1, cap=16,
                      budget=10 ** 6, slot=530 + cell, tag=0xDB500000 + cell) for cell in range(3)]
    after = [c.add_job(0, mid_job(1140 + i, prb_count=2, symbols=2, snr_db=10), mode=1, cap=16, budget=10 ** 6,
                       slot=540 + i, tag=0xDB510000 + i) for i in range(3)]
    for i in range(4):
        c.write_descriptor(3, Descriptor(cell=3, slot=550 + i, tag=0xDB530000 + i, symbols=0))
    c.start()
    for desc in lost:
        job = tlm.run_job(desc, c.mem, 4)
        c.extra_partial += job.outputs
        c.extra_regions += [(b, b + n - 1) for b, n in tlm.output_spans(desc)]

    # cell 3's abort fills its completion ring and waits
    c.write(cell_reg(3, tlm.C_CTRL), 0)
    c.doorbell(3, 4)
    c.write(cell_reg(3, tlm.C_CTRL), 4)
    for cell in range(3):
        c.act('doorbell', cell, 1)
    c.wait(1500)
    for cell in range(3):
        c.expect(cell_reg(cell, tlm.C_STATUS), 1, 1)
    c.poll(cell_reg(3, tlm.C_CRING_PROD), 2)
    c.expect(cell_reg(3, tlm.C_STATUS), 3)
    c.act('reset', 3)
    c.old_records += c.block.records
    c.block = Block(c.mem, **c.params)

    # DRING_SIZE is left at its reset value of 2, because writing it would clear the index
    c.doorbell(0, 1)
    c.read(cell_reg(0, tlm.C_DRING_PROD))
    c.read(cell_reg(0, tlm.C_DRING_CONS))
    c.read(cell_reg(0, tlm.C_STATUS))
    c.read(tlm.R_STATUS)
    cs = c.cells[0]
    cs.dring_base += BEAT
    cs.dring_size = 2
    for off, value in ((tlm.C_WIN_BASE_LO, cs.win_base & 0xFFFFFFFF), (tlm.C_WIN_BASE_HI, cs.win_base >> 32),
                       (tlm.C_WIN_LIMIT_LO, cs.win_limit & 0xFFFFFFFF), (tlm.C_WIN_LIMIT_HI, cs.win_limit >> 32),
                       (tlm.C_DRING_BASE_LO, cs.dring_base & 0xFFFFFFFF), (tlm.C_DRING_BASE_HI, cs.dring_base >> 32),
                       (tlm.C_CRING_BASE_LO, cs.cring_base & 0xFFFFFFFF), (tlm.C_CRING_BASE_HI, cs.cring_base >> 32),
                       (tlm.C_CRING_SIZE, cs.cring_size), (tlm.C_IRQ_ENABLE, 3), (tlm.C_COALESCE, 1),
                       (tlm.C_CTRL, 1)):
        c.write(cell_reg(0, off), value)
    c.wait(1000)
    c.read(cell_reg(0, tlm.C_DRING_CONS))
    c.write(tlm.R_CTRL, 1)
    c.service(0, 1)
    assert c.block.records[-1][4].tag == after[0].tag

    # a 4-entry ring from the next descriptor on
    c.write(cell_reg(0, tlm.C_CTRL), 0)
    cs.dring_base += BEAT
    cs.dring_size = 4
    c.write(cell_reg(0, tlm.C_DRING_SIZE), 4)
    c.write(cell_reg(0, tlm.C_DRING_BASE_LO), cs.dring_base & 0xFFFFFFFF)

    # an abort of the idle cell, then enable and a doorbell in the next two writes
    c.write(cell_reg(0, tlm.C_CTRL), 4)
    c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.doorbell(0, 1)
    c.service(0, 1)

    # the block disabled, the cell enabled again, and the doorbell right after the block enable
    c.write(tlm.R_CTRL, 0)
    c.write(cell_reg(0, tlm.C_CTRL), 0)
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.write(tlm.R_CTRL, 1)
    c.doorbell(0, 2)
    c.service(0, 1)
    assert c.block.records[-1][4].tag == after[2].tag
    c.check_counters()
    return c


# Enables cleared around an open fetch and during an abort

@builder
def disable_fetch_open():
    c = TimedCase('disable_fetch_open', 'reduced', 'cell 0 disabled while its descriptor fetch is held open runs '
                  'that job normally and fetches nothing more; with the block disabled an abort started by a write '
                  'of abort and enable into a full completion ring ignores enable and abort writes until it ends')
    cs = c.add_cell(0, 0x42_0000_0000, 2 * MIB, dring_size=8, cring_size=2)
    c.add_cell(1, 0x42_1000_0000, MIB)
    c.add_job(0, mid_job(1150, prb_count=2, symbols=4, snr_db=8), mode=1, cap=16, budget=10 ** 6, slot=560,
              tag=0xD1500000)
    c.add_job(0, mid_job(1151, prb_count=1, symbols=2, snr_db=8), mode=1, cap=16, budget=10 ** 6, slot=561,
              tag=0xD1500001)
    for i in range(2, 6):
        c.add_job(0, tiny_job(1150 + i), images=False, mode=1, cap=4, budget=100, slot=560 + i, tag=0xD1500000 + i)
    c.add_job(0, mid_job(1156, prb_count=1, symbols=2, snr_db=8), mode=0, cap=1, budget=0, slot=566,
              tag=0xD1500006)
    c.add_job(1, mid_job(1157, prb_count=3, symbols=4, snr_db=8), mode=1, cap=16, budget=10 ** 6, slot=567,
              tag=0xD1510000)
    c.start()
    c.doorbell(1)

    # enable cleared while the fetch of descriptor 0 is open
    c.act('hold', cs.dring_base, cs.dring_base + BEAT - 1)
    c.doorbell(0, 1)
    c.act('await_held', cs.dring_base, 20000)
    c.expect(cell_reg(0, tlm.C_STATUS), 1, 1)
    c.expect(tlm.R_STATUS, 0, 1)
    c.write(cell_reg(0, tlm.C_CTRL), 0)
    c.expect(cell_reg(0, tlm.C_STATUS), 1, 1)
    c.act('release', cs.dring_base)
    c.service(0, 1)
    c.doorbell(0, 2)
    c.wait(3000)
    c.read(cell_reg(0, tlm.C_DRING_CONS))
    c.read(cell_reg(0, tlm.C_CRING_PROD))
    c.expect(cell_reg(0, tlm.C_STATUS), 0)
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.service(0, 1)

    # the block disabled: nothing is fetched, and an abort still runs
    c.service(1, 1)
    c.write(tlm.R_CTRL, 0)
    c.doorbell(0, 6)
    c.wait(3000)
    c.read(cell_reg(0, tlm.C_DRING_CONS))
    c.read(tlm.R_STATUS)
    c.write(cell_reg(0, tlm.C_CTRL), 5)
    c.poll(cell_reg(0, tlm.C_CRING_PROD), c.block.read(cell_reg(0, tlm.C_CRING_PROD)))
    c.wait(500)
    c.read(cell_reg(0, tlm.C_CTRL))
    c.read(cell_reg(0, tlm.C_STATUS))
    c.read(cell_reg(0, tlm.C_CRING_PROD))
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.read(cell_reg(0, tlm.C_CTRL))
    c.write(cell_reg(0, tlm.C_CTRL), 5)
    c.read(cell_reg(0, tlm.C_CTRL))
    c.read(cell_reg(0, tlm.C_STATUS))
    c.service(0, 4)
    c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
    c.read(cell_reg(0, tlm.C_CTRL))
    c.read(cell_reg(0, tlm.C_DRING_CONS))
    c.write(tlm.R_CTRL, 1)
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.doorbell(0, 7)
    c.service(0, 1)
    c.check_counters()
    return c


# Every kind of kill at short memory timing, with a job of the cell beside the killed one and the
# next job rung right after the completions

SHORT_KILLS = ('h read error', 'noise read error', 'write error', 'sinr write error', 'deadline', 'fetch deadline',
               'abort')
SHORT_TIMING = {'kill_next_lat4': (4, 4, 70, 80), 'kill_next_press': (20, 20, 25, 25)}


def kill_next_short(name):
    timing = SHORT_TIMING[name]
    c = TimedCase(name, 'reduced', 'at read and write latency means of %d and %d cycles with AR, AW and W ready %d%% '
                  'and R and B valid %d%% of cycles, jobs of cell 0 killed by %s, each beside a valid job of the cell '
                  'posted with it, except for the abort, and each followed by a valid job rung right after the '
                  'completions; cell 1 runs beside' % (timing + (', '.join(SHORT_KILLS),)), timeout=200000)
    cs = c.add_cell(0, 0x48_0000_0000, 8 * MIB, dring_size=32, cring_size=32)
    c.add_cell(1, 0x48_1000_0000, MIB)
    rounds = []
    for r, kind in enumerate(SHORT_KILLS):
        deadline = {'deadline': FAST_DEADLINE, 'fetch deadline': 1}.get(kind, 0)
        killed = c.add_job(0, long_job(1300 + r, prb_count=2), mode=1, cap=16, budget=10 ** 6, deadline=deadline,
                           slot=700 + r, tag=0x5F000000 + 16 * r)
        beside = None
        if kind != 'abort':
            beside = c.add_job(0, mid_job(1310 + r, prb_count=1, symbols=4, snr_db=8), mode=r & 1, cap=16,
                               budget=10 ** 6, slot=700 + r, tag=0x5F000001 + 16 * r)
        after = c.add_job(0, mid_job(1320 + r, prb_count=2, symbols=2, snr_db=10), mode=(r + 1) & 1, cap=16,
                          budget=10 ** 6, slot=700 + r, tag=0x5F000002 + 16 * r)
        rounds.append((kind, killed, beside, after))
    c.add_job(1, mid_job(1330, prb_count=6, symbols=4, snr_db=8), mode=1, cap=16, budget=10 ** 6, slot=710,
              tag=0x5F100000)
    c.start()
    c.act('memlat', *timing)
    c.write(cell_reg(0, tlm.C_CTRL), 3)
    c.doorbell(1)

    prod = 0
    for kind, killed, beside, after in rounds:
        if kind == 'h read error':
            c.rderr(killed.h + BEAT, tlm.SLVERR)
        elif kind == 'noise read error':
            c.rderr(killed.noise, tlm.DECERR)
        elif kind == 'write error':
            c.wrerr(killed.llr, tlm.SLVERR)
        elif kind == 'sinr write error':
            c.wrerr(killed.sinr + 32, tlm.DECERR)
        first = prod
        if kind == 'abort':
            prod += 1
            c.doorbell(0, prod)
            c.act('abort_at', 0, '-', PORT_GAP, 20000, '%d:started' % first)
            c.block.write(cell_reg(0, tlm.C_CTRL), 6)
            c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
            c.write(cell_reg(0, tlm.C_CTRL), 3)
            c.service(0, 1)
        else:
            prod += 2
            c.doorbell(0, prod)
            c.service(0, 2)
        prod += 1
        c.doorbell(0, prod)
        c.service(0, 1)

        pos, (_, _, _, job, comp) = c.record_at(0, first)
        daddr = cs.dring_base + BEAT * first
        if kind == 'abort':
            c.replace(pos, aborted(comp, daddr))
        elif kind == 'deadline':
            record = tlm.Completion(tlm.ST_DEADLINE, 0, comp.tag, comp.slot, tlm.E_DEADLINE, daddr)
            record.flags = 1
            record.loose |= {'res_done', 'iters', 'degraded'}
            c.replace(pos, record)
        elif kind == 'fetch deadline':
            killed_at_fetch(c, 0, first)
        else:
            assert comp.status in (tlm.ST_READ, tlm.ST_WRITE), (kind, comp.status)
        for index in range(first + 1, prod):
            assert c.record_at(0, index)[1][4].status == tlm.ST_OK
    c.service(1, 1)
    c.check_counters()
    c.read_dlmiss({0: 2})
    return c


@builder
def kill_next_lat4():
    return kill_next_short('kill_next_lat4')


@builder
def kill_next_press():
    return kill_next_short('kill_next_press')


# A job running out of budget while a job of the same shape in another cell is killed

BESIDE_KILLS = ('abort', 'write error', 'read error')


@builder
def budget_out_beside_kill():
    budget, r, res = hold_budget('reduced', 8 + 22)
    c = TimedCase('budget_out_beside_kill', 'reduced', 'at a mean memory latency of 4 cycles, cell 0 runs in three '
                  'rounds a 2-PRB 256QAM job at cap 16 whose iter_budget %d runs out at RE %d, in its last tile, and '
                  'a job of the same shape in cell 1 (of 1 PRB for the write error) is killed by %s while that tile '
                  'searches; every job of cell 0 '
                  'must match the model'
                  % (budget, r, ', '.join(BESIDE_KILLS)), timeout=400000)
    c.add_cell(0, 0x49_0000_0000, 4 * MIB)
    other = c.add_cell(1, 0x49_1000_0000, 4 * MIB)
    killed = []
    for k, kind in enumerate(BESIDE_KILLS):
        c.add_job(0, hold_job(), mode=1, cap=16, budget=budget, slot=720 + k, tag=0x5F200000 + k)
        jd = early_hold_job() if kind == 'write error' else hold_job()
        killed.append(c.add_job(1, jd, mode=1, cap=16, budget=10 ** 6, slot=730 + k, tag=0x5F210000 + k))
    c.start()
    c.act('memlat', 4, 4)
    c.act('park_progress', HOLD_STALL_LIMIT)

    # Whether and when REs of cell 0 park depends on timing, so each kill of cell 1 waits instead for
    # cell 0 to have requested all its IQ, which leaves its last tile, where the budget runs out, to
    # search. For the write error cell 1 rings first with one PRB of that shape, and cell 0 only
    # once cell 1 has started, so that cell 1's turn is drained first and its rows are written
    # while cell 0 searches. The failing write response of its first LLR row is held until then.
    # A held IQ
    # read of cell 1 would stall cell 0 as well (README, known issues), so for the read error cell
    # 1 rings only then, and fails its second tile.
    for k, kind in enumerate(BESIDE_KILLS):
        d = killed[k]
        tail = '0:%d:draining' % k
        if kind == 'abort':
            c.doorbell(0, k + 1)
            c.doorbell(1, k + 1)
            c.act('await_state', tail, 200000)
            c.act('abort_at', 1, '-', PORT_GAP, 200000, '%d:open' % k)
            c.block.write(cell_reg(1, tlm.C_CTRL), 0)
        elif kind == 'write error':
            row = d.llr
            c.wrerr(row, tlm.SLVERR)
            c.act('reach', 'wrerr_beside_budget', 'wrerr:1:%d' % k, '0:%d:started' % k)
            c.act('hold', row, row + BEAT - 1)
            c.doorbell(1, k + 1)
            c.act('await_state', '1:%d:started' % k, 200000)
            c.doorbell(0, k + 1)
            c.act('await_held', row, 200000)
            c.act('await_state', tail, 200000)
            c.act('release', row)
        else:
            c.rderr(d.iq + tlm.tile_stride(d.symbols, d.streams), tlm.SLVERR)
            c.act('reach', 'rderr_beside_budget', 'rderr:1:%d' % k, '0:%d:started' % k)
            c.doorbell(0, k + 1)
            c.act('await_state', tail, 200000)
            c.doorbell(1, k + 1)
        c.service(0, 1)
        c.service(1, 1)
        if kind == 'abort':
            c.poll(cell_reg(1, tlm.C_CTRL), 0, 4)
            c.write(cell_reg(1, tlm.C_CTRL), 1)
            pos, (_, _, _, _, comp) = c.record_at(1, k)
            c.replace(pos, aborted(comp, other.dring_base + BEAT * k))
        else:
            assert c.record_at(1, k)[1][4].status in (tlm.ST_READ, tlm.ST_WRITE)
        assert c.record_at(0, k)[1][4].degraded
    c.check_counters()
    return c


# Resets in the first cycles after a kill and after a completion

RESET_PHASES = ('abort', 'write error', 'noise read error', 'completion')


@builder
def reset_after_kill():
    c = TimedCase('reset_after_kill', 'reduced', 'at a mean memory latency of 4 cycles, the block and the memory are '
                  'reset in the cycles right after an abort write, after the completion of a job killed by a write '
                  'error, after one killed by a noise read error and after a normal completion; each time every cell '
                  '0 register reads its reset value, and the reprogrammed cell runs the next job bit-exact',
                  timeout=400000)
    cs = c.add_cell(0, 0x4A_0000_0000, 8 * MIB, dring_size=8, cring_size=8)
    jobs = [c.add_job(0, long_job(1340 + k, prb_count=2), mode=1, cap=16, budget=10 ** 6, slot=740 + k,
                      tag=0x5F300000 + k) for k in range(len(RESET_PHASES))]
    last = c.add_job(0, mid_job(1350, prb_count=2, symbols=2, snr_db=10), mode=0, cap=1, budget=0, slot=750,
                     tag=0x5F300010)
    base = cs.dring_base
    rings = [cs.alloc(32 * cs.cring_size) for _ in range(len(RESET_PHASES))]
    for ring in rings:
        c.regions.append((ring, ring + 32 * cs.cring_size - 1))
    c.start()
    c.act('memlat', 4, 4)

    for k, kind in enumerate(RESET_PHASES):
        d = jobs[k]
        if kind == 'write error':
            c.wrerr(d.llr, tlm.SLVERR)
        elif kind == 'noise read error':
            c.rderr(d.noise, tlm.SLVERR)
        c.doorbell(0, 1)
        if kind == 'abort':
            c.act('abort_at', 0, '-', PORT_GAP, 20000, '0:started')
            c.act('reset', 1)

            # The abort's record is never written, and the job's bytes are partly written or not.
            pos, (_, _, _, job, _) = c.record_at(0, 0)
            del c.block.records[pos]
            c.extra_partial += job.outputs
            c.extra_regions += [(b, b + n - 1) for b, n in tlm.output_spans(d)]
        else:
            c.service(0, 1)
            c.act('reset', 1)
            if kind != 'completion':
                assert c.record_at(0, 0)[1][4].status in (tlm.ST_READ, tlm.ST_WRITE)
        c.old_records += c.block.records
        c.block = Block(c.mem, **c.params)
        for off, value in sorted(CELL_RESET.items()):
            c.expect(cell_reg(0, off), value)
        c.expect(tlm.R_STATUS, 1)

        # the next descriptor becomes entry 0, with a completion ring of its own
        cs.dring_base = base + BEAT * (k + 1)
        cs.cring_base = rings[k]
        c.program(cs)
        c.write(tlm.R_CTRL, 1)
    c.doorbell(0, 1)
    c.service(0, 1)
    c.check_counters()
    assert c.block.records[-1][4].tag == last.tag
    return c


# Deadlines and aborts that arrive while a completion record waits for its write response

HELD_DEADLINE = 5000
HELD_WAIT = 8000


@builder
def record_held_races():
    c = TimedCase('record_held_races', 'reduced', 'at a mean memory latency of 4 cycles, the write response of a '
                  'completion record is held while the job\'s %d-cycle deadline passes with abort_on_deadline, which '
                  'is no miss; while the record of a valid job is held, and again that of a job killed by a write '
                  'error, the cell is aborted with its next job in flight, and both records keep their status'
                  % HELD_DEADLINE, timeout=400000)
    cs = c.add_cell(0, 0x4B_0000_0000, 8 * MIB, dring_size=8, cring_size=8)
    c.add_cell(1, 0x4B_1000_0000, MIB)
    c.add_job(0, mid_job(1360, prb_count=1, symbols=2, snr_db=10), mode=1, cap=16, budget=10 ** 6,
              deadline=HELD_DEADLINE, slot=760, tag=0x5F400000)
    c.add_job(0, mid_job(1361, prb_count=1, symbols=2, snr_db=10), mode=0, cap=1, budget=0, slot=761,
              tag=0x5F400001)
    c.add_job(0, long_job(1362, prb_count=4), mode=1, cap=16, budget=10 ** 6, slot=762, tag=0x5F400002)
    failing = c.add_job(0, mid_job(1363, prb_count=1, symbols=2, snr_db=10), mode=1, cap=16, budget=10 ** 6,
                        slot=763, tag=0x5F400003)
    c.add_job(0, long_job(1364, prb_count=4), mode=1, cap=16, budget=10 ** 6, slot=764, tag=0x5F400004)
    c.add_job(0, mid_job(1365, prb_count=2, symbols=2, snr_db=10), mode=1, cap=16, budget=10 ** 6, slot=765,
              tag=0x5F400005)
    c.add_job(1, mid_job(1366, prb_count=4, symbols=4, snr_db=8), mode=1, cap=16, budget=10 ** 6, slot=766,
              tag=0x5F410000)
    c.start()
    c.act('memlat', 4, 4)
    c.write(cell_reg(0, tlm.C_CTRL), 3)
    c.write(cell_reg(0, tlm.C_IRQ_ENABLE), 7)
    c.doorbell(1)

    def record_beat(index):
        return cs.cring_base + 64 * (index // 2)

    # deadline while the record is held
    beat = record_beat(0)
    c.act('hold', beat, beat + BEAT - 1)
    c.doorbell(0, 1)
    c.act('await_held', beat, 20000)
    c.wait(HELD_WAIT)
    c.expect(cell_reg(0, tlm.C_STATUS), 1, 0xF)
    c.expect(cell_reg(0, tlm.C_IRQ_STATUS), 0, 4)
    c.expect(cell_reg(0, tlm.C_CNT_DLMISS), 0)
    c.act('release', beat)
    c.service(0, 1)

    # abort while the record of a valid job, and then of a job killed by a write error, is held
    c.wrerr(failing.llr, tlm.SLVERR)
    for first in (1, 3):
        beat = record_beat(first)
        c.act('hold', beat, beat + BEAT - 1)
        c.doorbell(0, first + 2)
        c.act('await_held', beat, 20000)
        c.act('abort_at', 0, '-', PORT_GAP, 20000, '%d:seen' % (first + 1))
        c.block.write(cell_reg(0, tlm.C_CTRL), 2)
        c.act('release', beat)
        c.service(0, 2)
        c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
        c.expect(cell_reg(0, tlm.C_DRING_CONS), first + 2)
        c.write(cell_reg(0, tlm.C_CTRL), 3)
        pos, (_, _, _, _, comp) = c.record_at(0, first + 1)
        c.replace(pos, aborted(comp, cs.dring_base + BEAT * (first + 1)))
    assert c.record_at(0, 1)[1][4].status == tlm.ST_OK
    assert c.record_at(0, 3)[1][4].status == tlm.ST_WRITE
    c.doorbell(0, 6)
    c.service(0, 1)
    c.service(1, 1)
    c.check_counters()
    c.read_dlmiss({})
    return c


# Doorbells in the first cycles after a completion record is answered

AFTER_RECORD_KINDS = ('completion', 'write error', 'deadline', 'abort')
AFTER_RECORD_GAPS = (0, 2, 4, 8)
AFTER_RECORD_DEADLINE = 1000


@builder
def doorbell_after_record():
    rounds = [(kind, gap) for kind in AFTER_RECORD_KINDS for gap in AFTER_RECORD_GAPS]
    c = TimedCase('doorbell_after_record', 'reduced', 'at a mean memory latency of 4 cycles, the write response of '
                  'the record of each job of cell 0 is held and released, and the next job is rung %s cycles later, '
                  'so that it lands as the cell falls idle; the held record is of a job that completes, one killed '
                  'by a write error, one killed by a %d-cycle deadline and one aborted, after which the cell is '
                  'enabled and rung at once; cell 1 runs long jobs beside'
                  % (', '.join(map(str, AFTER_RECORD_GAPS)), AFTER_RECORD_DEADLINE), timeout=600000)
    cs = c.add_cell(0, 0x4C_0000_0000, 16 * MIB, dring_size=32, cring_size=32)
    c.add_cell(1, 0x4C_1000_0000, 8 * MIB)
    descs = []
    for r, (kind, gap) in enumerate(rounds):
        jd = long_job(1400 + r, prb_count=2) if kind in ('deadline', 'abort') else \
            mid_job(1400 + r, prb_count=1, symbols=4, snr_db=8)
        descs.append(c.add_job(0, jd, mode=r & 1 if kind == 'completion' else 1, cap=16, budget=10 ** 6,
                               deadline=AFTER_RECORD_DEADLINE if kind == 'deadline' else 0, slot=770 + r,
                               tag=0x5F500000 + r))
    last = c.add_job(0, mid_job(1420, prb_count=2, symbols=2, snr_db=10), mode=1, cap=16, budget=10 ** 6,
                     slot=790, tag=0x5F5000FF)
    for i in range(2):
        c.add_job(1, long_job(1430 + i, prb_count=8), mode=1, cap=16, budget=10 ** 6, slot=791, tag=0x5F510000 + i)
    c.start()
    c.act('memlat', 4, 4)
    c.write(cell_reg(0, tlm.C_CTRL), 3)
    c.doorbell(1)

    def record_beat(index):
        return cs.cring_base + 64 * (index // 2)

    for r, (kind, gap) in enumerate(rounds):
        if kind == 'write error':
            c.wrerr(descs[r].llr, tlm.SLVERR)
    beat = record_beat(0)
    c.act('hold', beat, beat + BEAT - 1)
    c.doorbell(0, 1)
    for r, (kind, gap) in enumerate(rounds):
        if kind == 'abort':
            c.act('abort_at', 0, '-', PORT_GAP, 20000, '%d:started' % r)
            c.block.write(cell_reg(0, tlm.C_CTRL), 2)
        c.act('await_held', beat, 20000)
        c.act('release', beat)
        beat = record_beat(r + 1)
        c.act('hold', beat, beat + BEAT - 1)
        if kind == 'abort':
            c.poll(cell_reg(0, tlm.C_CTRL), 0, 4, 20000)
            c.write(cell_reg(0, tlm.C_CTRL), 3)
        elif gap:
            c.wait(gap)
        c.doorbell(0, r + 2)

        # The model has run the next job at its doorbell, while the block still holds its record.
        c.act('service', 0, 1)

        pos, (_, _, _, _, comp) = c.record_at(0, r)
        daddr = cs.dring_base + BEAT * r
        if kind == 'abort':
            c.replace(pos, aborted(comp, daddr))
        elif kind == 'deadline':
            record = tlm.Completion(tlm.ST_DEADLINE, 0, comp.tag, comp.slot, tlm.E_DEADLINE, daddr)
            record.flags = 1
            record.loose |= {'res_done', 'iters', 'degraded'}
            c.replace(pos, record)
        elif kind == 'write error':
            assert comp.status == tlm.ST_WRITE
    c.act('await_held', beat, 20000)
    c.act('release', beat)
    c.act('service', 0, 1)
    c.service(1, 2)
    assert c.record_at(0, len(rounds))[1][4].tag == last.tag
    c.check_counters()
    c.read_dlmiss({0: len(AFTER_RECORD_GAPS)})
    return c


# Every cell aborted in successive register writes while two jobs of each run

@builder
def abort_every_cell():
    c = TimedCase('abort_every_cell', 'reduced', 'at a mean memory latency of 4 cycles, all eight cells run two las '
                  'jobs each and are aborted in successive register writes once the first job of cell 7 has '
                  'been fetched, each abort checked against the kill latency of a lone abort (4 cycles); re-enabled, '
                  'every cell runs one more '
                  'job bit-exact', timeout=400000)
    for cell in range(8):
        c.add_cell(cell, 0x4D_0000_0000 + cell * 0x1000_0000, 4 * MIB)
    for cell in range(8):
        for i in range(2):
            c.add_job(cell, long_job(1440 + 2 * cell + i, prb_count=2), mode=1, cap=16, budget=10 ** 6,
                      slot=800 + cell, tag=0x5F600000 + 16 * cell + i)
        c.add_job(cell, mid_job(1460 + cell, prb_count=1, symbols=2, snr_db=10), mode=cell & 1, cap=16,
                  budget=10 ** 6, slot=810 + cell, tag=0x5F610000 + cell)
    c.start()
    c.act('memlat', 4, 4)

    # The aborts are at least a register write apart, so each finds no other kill pending.
    c.act('kill_latency', LONE_ABORT_LATENCY)
    c.act('doorbells', PORT_GAP, *[v for cell in range(8) for v in (cell, 2)])
    for cell in range(8):
        c.model_doorbell(cell, 2)
    c.act('abort_at', 7, '-', PORT_GAP, 20000, '0:seen')
    c.block.write(cell_reg(7, tlm.C_CTRL), 4)
    for cell in range(7):
        c.write(cell_reg(cell, tlm.C_CTRL), 4)
    for cell in range(8):
        c.service(cell, 2)
        c.poll(cell_reg(cell, tlm.C_CTRL), 0, 4)
        c.expect(cell_reg(cell, tlm.C_DRING_CONS), 2)
    for cell in range(8):
        c.write(cell_reg(cell, tlm.C_CTRL), 1)
        c.doorbell(cell, 3)
    for cell in range(8):
        c.service(cell, 1)
        cs = c.cells[cell]
        for index in range(2):
            pos, (_, _, _, _, comp) = c.record_at(cell, index)
            c.replace(pos, aborted(comp, cs.dring_base + BEAT * index))
            if index:
                c.either_read.add(pos)
    c.check_counters()
    return c


# Errors answered late, after the job's other bursts, then the cell's next job

LATE_KINDS = (('h read error', 100), ('noise read error', 60), ('write error', 200), ('held deadline', 0))
LATE_DEADLINE = 2500


@builder
def late_errors_next():
    c = TimedCase('late_errors_next', 'reduced', 'at a mean memory latency of 20 cycles, jobs of cell 1 with an '
                  'SLVERR on the H read of block 1 or on the noise read, whose burst the memory holds %d and %d '
                  'cycles after it is issued, with an SLVERR on the first LLR row held %d cycles, and with a '
                  '%d-cycle deadline and abort_on_deadline that passes while that row is held; each is followed by a '
                  'valid job of the cell rung right after the completion; cell 2 runs beside'
                  % (LATE_KINDS[0][1], LATE_KINDS[1][1], LATE_KINDS[2][1], LATE_DEADLINE), timeout=200000)
    cs = c.add_cell(1, 0x4E_1000_0000, 4 * MIB, dring_size=16, cring_size=16)
    c.add_cell(2, 0x4E_2000_0000, MIB)
    rounds = []
    for r, (kind, wait) in enumerate(LATE_KINDS):
        jd = mid_job(1470 + r, prb_count=3) if kind != 'held deadline' else long_job(1470 + r, prb_count=1)
        bad = c.add_job(1, jd, mode=1, cap=16, budget=10 ** 6,
                        deadline=LATE_DEADLINE if kind == 'held deadline' else 0, slot=820 + r, tag=0x5F700000 + 2 * r)
        c.add_job(1, mid_job(1480 + r, prb_count=2, symbols=2, snr_db=10), mode=r & 1, cap=16, budget=10 ** 6,
                  slot=830 + r, tag=0x5F700001 + 2 * r)
        rounds.append(bad)
    c.add_job(2, mid_job(1490, prb_count=8, symbols=4, snr_db=10), mode=1, cap=16, budget=10 ** 6, slot=840,
              tag=0x5F710000)
    c.start()
    c.act('memlat', 20, 20)
    c.write(cell_reg(1, tlm.C_CTRL), 3)
    c.doorbell(2)
    for r, (kind, wait) in enumerate(LATE_KINDS):
        d = rounds[r]
        if kind == 'h read error':
            beat = d.h + tlm.block_stride(d.layers, d.streams)
            c.rderr(beat, tlm.SLVERR)
        elif kind == 'noise read error':
            beat = d.noise
            c.rderr(beat, tlm.SLVERR)
        elif kind == 'write error':
            beat = d.llr
            c.wrerr(beat, tlm.SLVERR)
        else:
            beat = d.llr
        c.act('hold', beat, beat + BEAT - 1)
        c.doorbell(1, 2 * r + 1)
        c.act('await_held', beat, 20000)
        if kind == 'held deadline':
            c.poll(cell_reg(1, tlm.C_IRQ_STATUS), 4, 4, 20000)
        else:
            c.wait(wait)
        c.act('release', beat)
        c.service(1, 1)
        c.doorbell(1, 2 * r + 2)
        c.service(1, 1)
        pos, (_, _, _, _, comp) = c.record_at(1, 2 * r)
        if kind == 'held deadline':
            record = tlm.Completion(tlm.ST_DEADLINE, 1, comp.tag, comp.slot, tlm.E_DEADLINE, cs.dring_base + BEAT * 2 * r)
            record.flags = 1
            record.loose |= {'res_done', 'iters', 'degraded'}
            c.replace(pos, record)
            c.write(cell_reg(1, tlm.C_IRQ_STATUS), 4)
        else:
            assert comp.status in (tlm.ST_READ, tlm.ST_WRITE)
        assert c.record_at(1, 2 * r + 1)[1][4].status == tlm.ST_OK
    c.service(2, 1)
    c.check_counters()
    c.read_dlmiss({1: 1})
    return c


# A two-entry completion ring at short memory timing, so every fetch waits for a CRING_CONS write

CRING_SHORT_TIMING = {'cring_full_lat4': (4, 4, 70, 80), 'cring_full_press': (20, 20, 25, 25)}


def cring_full_short(name):
    timing = CRING_SHORT_TIMING[name]
    c = TimedCase(name, 'reduced', 'at read and write latency means of %d and %d cycles with ready %d%% and valid %d%%, '
                  'cell 0 posts 14 descriptors behind a 2-entry completion ring, valid jobs, two failing validation, '
                  'one with a write error and one with a noise read error, so that each fetch follows a CRING_CONS '
                  'write by a few cycles; then an abort of six more with the ring full; cell 1 runs beside' % timing,
                  timeout=400000)
    cs = c.add_cell(0, 0x4F_0000_0000, 8 * MIB, dring_size=32, cring_size=2)
    c.add_cell(1, 0x4F_1000_0000, MIB)
    faults = {}
    for i in range(14):
        if i in (3, 9):
            c.add_job(0, tiny_job(1500 + i), mutate=lambda d: setattr(d, 'cell', 4), images=False, mode=1, cap=4,
                      budget=100, slot=850 + i, tag=0x5F800000 + i)
            continue
        jd = tiny_job(1500 + i) if i % 3 == 0 else mid_job(1500 + i, prb_count=1, symbols=2, snr_db=10)
        d = c.add_job(0, jd, mode=i & 1, cap=8, budget=10 ** 6, slot=850 + i, tag=0x5F800000 + i)
        if i == 5:
            faults[i] = ('wrerr', d.llr)
        elif i == 11:
            faults[i] = ('rderr', d.noise)
    # The aborted jobs are mmse jobs, whose counts the model's run of them leaves at 0.
    for i in range(6):
        c.add_job(0, mid_job(1520 + i, prb_count=2, symbols=4, snr_db=8), mode=0, cap=1, budget=0,
                  slot=870 + i, tag=0x5F800100 + i)
    c.add_job(0, mid_job(1530, prb_count=1, symbols=2, snr_db=10), mode=0, cap=1, budget=0, slot=880,
              tag=0x5F800200)
    c.add_job(1, mid_job(1531, prb_count=6, symbols=4, snr_db=8), mode=1, cap=16, budget=10 ** 6, slot=881,
              tag=0x5F810000)
    c.start()
    c.act('memlat', *timing)
    for kind, addr in faults.values():
        (c.wrerr if kind == 'wrerr' else c.rderr)(addr, tlm.SLVERR)
    c.doorbell(1)
    c.doorbell(0, 14)
    c.service(0, 14)

    # Record indices wrap with the 2-entry ring, so records are found by their order.
    def position(index):
        return [pos for pos, record in enumerate(c.block.records) if record[0] == 0][index]

    for i in faults:
        assert c.block.records[position(i)][4].status in (tlm.ST_READ, tlm.ST_WRITE)

    # The abort must wait for each record's entry, while the host takes them slowly.
    c.doorbell(0, 20)
    c.act('abort_at', 0, '-', PORT_GAP, 20000, '14:started')
    c.wait(3000)
    c.expect(cell_reg(0, tlm.C_CTRL), 4, 4)
    c.service(0, 6)
    c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
    c.expect(cell_reg(0, tlm.C_DRING_CONS), 20)
    for index in range(14, 20):
        pos = position(index)
        c.replace(pos, aborted(c.block.records[pos][4], cs.dring_base + BEAT * index))
        if index > 14:
            c.either_read.add(pos)
    c.write(cell_reg(0, tlm.C_CTRL), 1)
    c.doorbell(0, 21)
    c.service(0, 1)
    c.service(1, 1)
    c.check_counters()
    return c


@builder
def cring_full_lat4():
    return cring_full_short('cring_full_lat4')


@builder
def cring_full_press():
    return cring_full_short('cring_full_press')


# Locked registers written as soon as the cell falls idle after a completion, an abort, a write
# error and a completion write error

RELOCK_KINDS = ('completion', 'abort', 'write error', 'ring error')


@builder
def relock_after_kill():
    c = TimedCase('relock_after_kill', 'reduced', 'at a mean memory latency of 4 cycles, cell 0 is disabled right after '
                  'a completion, after an abort ends, after the completion of a job killed by a write error, and '
                  'once idle after a completion write error; the descriptor and completion ring registers written '
                  'then must take effect, and the next job runs bit-exact from the new rings', timeout=400000)
    cs = c.add_cell(0, 0x50_0000_0000, 8 * MIB, dring_size=8, cring_size=8)
    c.add_cell(1, 0x50_1000_0000, MIB)
    jobs = []
    for k, kind in enumerate(RELOCK_KINDS):
        jd = long_job(1540 + k, prb_count=2) if kind == 'abort' else mid_job(1540 + k, prb_count=2, symbols=2,
                                                                                   snr_db=10)
        jobs.append(c.add_job(0, jd, mode=0 if kind == 'abort' else 1, cap=16, budget=10 ** 6, slot=890 + k,
                              tag=0x5F900000 + k))
    last = c.add_job(0, mid_job(1550, prb_count=1, symbols=2, snr_db=10), mode=1, cap=16, budget=10 ** 6, slot=899,
                     tag=0x5F9000FF)
    base = cs.dring_base
    rings = [cs.alloc(32 * cs.cring_size) for _ in RELOCK_KINDS]
    for ring in rings:
        c.regions.append((ring, ring + 32 * cs.cring_size - 1))
    c.add_job(1, mid_job(1551, prb_count=6, symbols=4, snr_db=8), mode=1, cap=16, budget=10 ** 6, slot=898,
              tag=0x5F910000)
    c.start()
    c.act('memlat', 4, 4)
    c.doorbell(1)

    for k, kind in enumerate(RELOCK_KINDS):
        d = jobs[k]
        if kind == 'write error':
            c.wrerr(d.llr, tlm.SLVERR)
        elif kind == 'ring error':
            c.wrerr(cs.cring_base, tlm.SLVERR)
        c.doorbell(0, 1)
        if kind == 'abort':
            c.act('abort_at', 0, '-', PORT_GAP, 20000, '0:started')
            c.block.write(cell_reg(0, tlm.C_CTRL), 0)
            c.service(0, 1)
            c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
            pos, (_, _, _, _, comp) = c.record_at(0, 0)
            c.replace(pos, aborted(comp, cs.dring_base))
        elif kind == 'ring error':
            # The job's bytes are written, and its record fails.
            c.poll(cell_reg(0, tlm.C_STATUS), 4, 5)
            c.act('wrerr', cs.cring_base, 0)
            del c.mem.write_errors[cs.cring_base]
            job = tlm.run_job(d, c.mem, 4)
            c.extra_partial += job.outputs
            c.extra_regions += [(b, b + n - 1) for b, n in tlm.output_spans(d)]
            c.write(cell_reg(0, tlm.C_IRQ_STATUS), 7)
        else:
            c.service(0, 1)
            c.write(cell_reg(0, tlm.C_CTRL), 0)
            if kind == 'write error':
                assert c.record_at(0, 0)[1][4].status == tlm.ST_WRITE

        # the next descriptor becomes entry 0 of the ring, and the records go to a new ring
        cs.dring_base = base + BEAT * (k + 1)
        cs.cring_base = rings[k]
        for off, value in ((tlm.C_DRING_BASE_LO, cs.dring_base & 0xFFFFFFFF), (tlm.C_DRING_SIZE, cs.dring_size),
                           (tlm.C_CRING_BASE_LO, cs.cring_base & 0xFFFFFFFF), (tlm.C_CRING_SIZE, cs.cring_size)):
            c.act('write', cell_reg(0, off), value)
        for off, value in ((tlm.C_DRING_BASE_LO, cs.dring_base & 0xFFFFFFFF), (tlm.C_DRING_PROD, 0),
                           (tlm.C_DRING_CONS, 0), (tlm.C_CRING_BASE_LO, cs.cring_base & 0xFFFFFFFF),
                           (tlm.C_CRING_PROD, 0), (tlm.C_CRING_CONS, 0)):
            c.expect(cell_reg(0, off), value)
        c.write(cell_reg(0, tlm.C_CTRL), 1)

        # The model takes the new rings as if the block had started over, and has taken cell 1's
        # record before that.
        if k == 0:
            assert c.block.take_completions(1) == 1
        c.old_records += c.block.records
        c.block = Block(c.mem, **c.params)
        script = list(c.actions)
        c.program(cs)
        c.write(tlm.R_CTRL, 1)
        c.actions = script
    c.doorbell(0, 1)
    c.service(0, 1)
    c.act('service', 1, 1)
    for off in (tlm.C_DRING_CONS, tlm.C_CRING_PROD, tlm.C_STATUS):
        c.read(cell_reg(0, off))
    assert c.block.records[-1][4].tag == last.tag
    return c


# Counters, read-only registers and ring bases

def charged_cycles(size, jd, mode):
    """CNT_CYCLES of a job, the tile charges of the interface specification (Scheduling and sharing)."""
    per_block = 1 << jd.chblk
    layer_bits = (1 << jd.layers) - 1
    searched = mode == 1 and jd.tp & layer_bits != layer_bits
    re_cycles = -(-jd.streams // 16) + 1 + (1 if searched and jd.tp & layer_bits else 0)
    total = 0
    for prb in range(jd.prb_count):
        first = prb - prb % per_block
        tiles = min(per_block, jd.prb_count - first)
        total += max(-(-CHAN_BLOCK_CYCLES[size] // tiles), jd.symbols * 12 * re_cycles)
    return total


CHAN_BLOCK_CYCLES = {'full': 391, 'reduced': 101}
READ_ONLY = (tlm.C_STATUS, tlm.C_DRING_CONS, tlm.C_CRING_PROD, tlm.C_ERR_CODE, tlm.C_ERR_ADDR_LO, tlm.C_ERR_ADDR_HI,
             tlm.C_CNT_CYCLES, tlm.C_CNT_ITERS, tlm.C_CNT_DEGRADED, tlm.C_CNT_DLMISS, tlm.C_CNT_JOBS)
COUNTER_OFFSETS = (tlm.C_CNT_CYCLES, tlm.C_CNT_ITERS, tlm.C_CNT_DEGRADED, tlm.C_CNT_DLMISS, tlm.C_CNT_JOBS)


@builder
def counters_sticky():
    c = TimedCase('counters_sticky', 'reduced', 'cell 1 runs three jobs, moves both ring bases with its indices '
                  'kept, then halts on a descriptor ring placed above its window and on a doorbell past the ring size; '
                  'writes to every read-only '
                  'register, ring size writes, an abort and the global enable leave the counters and the error '
                  'registers alone, and a reset clears them')
    cell = 1
    cs = c.add_cell(cell, 0x61_0000_0000, 4 * MIB, dring_size=8, cring_size=4)
    moved_dring = cs.alloc(64 * 8)
    moved_cring = cs.alloc(32 * 4)
    c.regions.append((moved_cring, moved_cring + 32 * 4 - 1))
    ran = []
    budget_job = mid_job(1501, prb_count=1, symbols=2, qm=(3, 3, 3, 3), snr_db=2)
    c.add_job(cell, budget_job, mode=1, cap=4, budget=20, slot=601, tag=0xC5710000)
    ran.append((budget_job, 1))
    late_job = mid_job(1502, prb_count=2, symbols=1, qm=(1, 0, 1, 2), snr_db=12)
    c.add_job(cell, late_job, mode=0, cap=1, budget=0, deadline=1, slot=602, tag=0xC5710001)
    ran.append((late_job, 0))
    c.write_descriptor(cell, Descriptor(cell=3, slot=603, tag=0xC5710002))

    # descriptor 3 sits in the moved ring, at the entry the kept index points to
    moved_job = tiny_job(1504)
    home, cs.dring_base = cs.dring_base, moved_dring
    c.add_job(cell, moved_job, mode=1, cap=4, budget=100, slot=604, tag=0xC5710003)
    cs.dring_base = home
    ran.append((moved_job, 1))
    c.start()
    c.write(cell_reg(cell, tlm.C_IRQ_ENABLE), 7)

    c.doorbell(cell, 3)
    c.service(cell, 3)
    c.record_at(cell, 1)[1][4].flags |= 1
    c.write(cell_reg(cell, tlm.C_IRQ_STATUS), 7)

    # both bases moved while disabled, the indices stay at 3
    c.write(cell_reg(cell, tlm.C_CTRL), 0)
    c.write(cell_reg(cell, tlm.C_DRING_BASE_LO), moved_dring & 0xFFFFFFFF)
    c.write(cell_reg(cell, tlm.C_CRING_BASE_LO), moved_cring & 0xFFFFFFFF)
    for off in (tlm.C_DRING_PROD, tlm.C_DRING_CONS, tlm.C_CRING_PROD, tlm.C_CRING_CONS):
        c.read(cell_reg(cell, off))
    c.write(cell_reg(cell, tlm.C_CTRL), 1)
    c.doorbell(cell, 4)
    c.service(cell, 1)
    assert c.block.records[-1][2] == moved_cring + 32 * 3

    # a descriptor ring above the window halts the cell with the whole address recorded
    outside = cs.win_limit + 1 + 0x1000
    c.write(cell_reg(cell, tlm.C_CTRL), 0)
    c.write(cell_reg(cell, tlm.C_DRING_BASE_LO), outside & 0xFFFFFFFF)
    c.write(cell_reg(cell, tlm.C_DRING_BASE_HI), outside >> 32)
    c.write(cell_reg(cell, tlm.C_CTRL), 1)
    c.doorbell(cell, 5)
    halted_at(c, cell, tlm.RING_DESC_WINDOW)
    assert c.block.cells[cell].err_addr == outside + BEAT * 4

    cycles = sum(charged_cycles(c.size, jd, mode) for jd, mode in ran)
    expected = {off: c.block.read(cell_reg(cell, off)) for off in READ_ONLY}
    expected[tlm.C_CNT_CYCLES] = cycles
    expected[tlm.C_CNT_DLMISS] = 1
    assert expected[tlm.C_CNT_JOBS] == 4 and expected[tlm.C_CNT_DEGRADED] != 0

    def read_all():
        for off in READ_ONLY:
            c.expect(cell_reg(cell, off), expected[off])

    read_all()
    for pattern in (0, 0xFFFFFFFF):
        for off in READ_ONLY:
            c.write(cell_reg(cell, off), pattern)
    read_all()

    # a later 0x84 replaces the whole error record, its address 0
    c.write(cell_reg(cell, tlm.C_DRING_PROD), 13)
    c.wait(20)
    assert c.block.cells[cell].err_code == tlm.RING_OVERFLOW
    for off in (tlm.C_ERR_CODE, tlm.C_ERR_ADDR_LO, tlm.C_ERR_ADDR_HI):
        expected[off] = c.block.read(cell_reg(cell, off))
    read_all()
    c.read(cell_reg(cell, tlm.C_DRING_PROD))

    # ring sizes clear their indices and nothing else
    c.write(cell_reg(cell, tlm.C_CRING_SIZE), 8)
    c.write(cell_reg(cell, tlm.C_DRING_SIZE), 16)
    for off in (tlm.C_DRING_PROD, tlm.C_DRING_CONS, tlm.C_CRING_PROD, tlm.C_CRING_CONS):
        c.read(cell_reg(cell, off))
        expected[off] = 0
    read_all()

    # an abort with nothing posted, the halt cleared, the global enable cleared and set
    c.write(cell_reg(cell, tlm.C_CTRL), 4)
    c.poll(cell_reg(cell, tlm.C_CTRL), 0, 4)
    c.write(cell_reg(cell, tlm.C_CTRL), 1)
    c.write(tlm.R_CTRL, 0)
    c.write(tlm.R_CTRL, 1)
    c.write(cell_reg(cell, tlm.C_IRQ_STATUS), 7)
    expected[tlm.C_STATUS] = 0
    c.wait(200)
    read_all()
    c.expect(cell_reg(cell, tlm.C_CTRL), 1)

    c.act('reset', 2)
    c.old_records += c.block.records
    c.block = Block(c.mem, **c.params)
    for off, value in sorted(CELL_RESET.items()):
        c.expect(cell_reg(cell, off), value)
    return c


# Doorbells that repeat the producer index or carry bits above it

DOORBELL_GAP = 30000


@builder
def doorbell_repeat():
    c = TimedCase('doorbell_repeat', 'reduced', 'a doorbell written again three times with the same index posts '
                  'nothing, so the doorbell %d cycles later keeps its own time and descriptor 1 meets its deadline; '
                  'then producer indices with bits above 2*DRING_SIZE-1 set' % DOORBELL_GAP, timeout=600000)
    cell = 2
    c.add_cell(cell, 0x62_0000_0000, 4 * MIB, dring_size=8, cring_size=8)
    c.add_job(cell, mid_job(1511, prb_count=1, symbols=2, snr_db=12), mode=0, cap=1, budget=0, slot=611,
              tag=0xD0B10000)
    c.add_job(cell, mid_job(1512, prb_count=1, symbols=2, snr_db=12), mode=0, cap=1, budget=0,
              deadline=DOORBELL_GAP // 2, slot=612, tag=0xD0B10001)
    c.add_job(cell, tiny_job(1513), mode=1, cap=4, budget=100, slot=613, tag=0xD0B10002)
    for i in range(3):
        c.write_descriptor(cell, Descriptor(cell=7, slot=614 + i, tag=0xD0B10003 + i))
    c.start()
    c.write(cell_reg(cell, tlm.C_CTRL), 0)
    c.write(cell_reg(cell, tlm.C_IRQ_ENABLE), 7)

    c.doorbell(cell, 1)
    for _ in range(3):
        c.wait(50)
        c.doorbell(cell, 1)
    c.wait(DOORBELL_GAP)
    c.doorbell(cell, 2)
    c.wait(100)
    c.write(cell_reg(cell, tlm.C_CTRL), 1)
    c.service(cell, 2)
    c.expect(cell_reg(cell, tlm.C_STATUS), 0, 8)

    # index bits above 2*DRING_SIZE-1 are dropped, including on a doorbell that wraps
    c.write(cell_reg(cell, tlm.C_DRING_PROD), 0xFFFFFFF3)
    c.read(cell_reg(cell, tlm.C_DRING_PROD))
    c.service(cell, 1)
    c.write(cell_reg(cell, tlm.C_DRING_PROD), 0x7F0 | 6)
    c.read(cell_reg(cell, tlm.C_DRING_PROD))
    c.service(cell, 3)
    c.read(cell_reg(cell, tlm.C_STATUS))
    c.read(cell_reg(cell, tlm.C_ERR_CODE))
    c.check_counters()
    c.read_dlmiss({})
    return c


# Coalescing around a set bit

COALESCE_TIMER = 3000


@builder
def coalesce_pending():
    c = TimedCase('coalesce_pending', 'reduced', 'completions that arrive while IRQ_STATUS[0] is set stay pending '
                  'through its W1C and set it by count and by the %d-cycle timer, and irq follows IRQ_ENABLE and W1C '
                  'one cycle after the write' % COALESCE_TIMER)
    cell = 0
    c.add_cell(cell, 0x63_0000_0000, MIB, dring_size=32, cring_size=32)
    for i in range(16):
        c.write_descriptor(cell, Descriptor(cell=6, slot=620 + i, tag=0xC0A20000 + i))
    c.start()
    c.act('memlat', 20, 20)
    coalesce = cell_reg(cell, tlm.C_COALESCE)
    irq_status = cell_reg(cell, tlm.C_IRQ_STATUS)
    enable = cell_reg(cell, tlm.C_IRQ_ENABLE)
    prod = cell_reg(cell, tlm.C_CRING_PROD)

    # by count, with two completions held over a W1C
    c.write(coalesce, 4)
    c.doorbell(cell, 4)
    c.poll(irq_status, 1, 1, 5000)
    c.doorbell(cell, 6)
    c.poll(prod, 6)
    c.wait(500)
    c.expect(irq_status, 1)
    c.write(irq_status, 1)
    c.expect(irq_status, 0)
    c.doorbell(cell, 8)
    c.poll(prod, 8)
    c.poll(irq_status, 1, 1, 100)
    c.write(irq_status, 1)

    # by timer, from a completion counted while the bit was still set
    c.write(coalesce, COALESCE_TIMER << 8 | 4)
    c.doorbell(cell, 12)
    c.poll(irq_status, 1, 1, 2000)
    c.doorbell(cell, 13)
    c.poll(prod, 13)
    c.wait(COALESCE_TIMER // 2)
    c.write(irq_status, 1)
    c.expect(irq_status, 0)
    c.wait(1000)
    c.expect(irq_status, 0)
    c.wait(800)
    c.expect(irq_status, 1)

    # irq one cycle after the write, for enables and W1C
    c.act('irq_follow', cell, '%03X' % enable, 4, 1, 0)
    c.act('irq_follow', cell, '%03X' % enable, 1, 0, 1)
    c.act('irq_follow', cell, '%03X' % irq_status, 1, 1, 0)
    c.write(enable, 0)
    c.write(coalesce, 1)
    c.doorbell(cell, 14)
    c.poll(irq_status, 1, 1, 5000)
    c.expect(tlm.R_IRQ_SUMMARY, 0)
    c.act('irq_follow', cell, '%03X' % enable, 6, 0, 0)
    c.act('irq_follow', cell, '%03X' % enable, 7, 0, 1)
    c.expect(tlm.R_IRQ_SUMMARY, 1 << cell)
    c.act('irq_follow', cell, '%03X' % irq_status, 1, 1, 0)
    c.write(cell_reg(cell, tlm.C_CRING_CONS), 14)
    c.check_counters()
    c.read_dlmiss({})
    return c


@builder
def overflow_in_flight():
    c = TimedCase('overflow_in_flight', 'reduced', 'a doorbell that posts more than DRING_SIZE descriptors while two '
                  'jobs of cell 3 run halts the cell with 0x84 and keeps the index written; both jobs finish '
                  'bit-exact with their records, and a correct index and re-enable serve descriptor 2')
    cell = 3
    c.add_cell(cell, 0x64_0000_0000, 4 * MIB, dring_size=4, cring_size=4)
    for i in range(2):
        c.add_job(cell, mid_job(1521 + i, prb_count=3, symbols=4, snr_db=8), mode=1, cap=16, budget=10 ** 6,
                  slot=631 + i, tag=0x0F840000 + i)
    c.add_job(cell, tiny_job(1523), mode=1, cap=4, budget=100, slot=633, tag=0x0F840002)
    c.start()
    c.doorbell(cell, 2)
    c.act('await_state', '%d:1:open' % cell, 200000)
    c.expect(cell_reg(cell, tlm.C_CRING_PROD), 0)
    c.write(cell_reg(cell, tlm.C_DRING_PROD), 7)
    c.expect(cell_reg(cell, tlm.C_DRING_PROD), 7)

    # halted and disabled, but busy with its jobs, so the context stays locked
    c.act('write_ignored', cell_reg(cell, tlm.C_DRING_SIZE), 8)
    c.act('write_ignored', cell_reg(cell, tlm.C_DRING_BASE_LO), 0x40)
    c.expect(cell_reg(cell, tlm.C_STATUS), 5, 5)
    c.read(cell_reg(cell, tlm.C_DRING_SIZE))
    c.read(cell_reg(cell, tlm.C_DRING_BASE_LO))
    halted_at(c, cell, tlm.RING_OVERFLOW)
    c.write(cell_reg(cell, tlm.C_CRING_CONS), 2)
    c.doorbell(cell, 3)
    c.write(cell_reg(cell, tlm.C_IRQ_STATUS), 7)
    c.write(cell_reg(cell, tlm.C_CTRL), 1)
    c.service(cell, 1)
    c.read(cell_reg(cell, tlm.C_STATUS))
    c.check_counters()
    return c


@builder
def abort_write_ignored():
    c = TimedCase('abort_write_ignored', 'reduced', 'an abort of three posted descriptors waits on a full 2-entry '
                  'completion ring while two more are posted; writes of CTRL 4 and 0 during it change nothing, so '
                  'the abort ends at index 3 and the two later descriptors run after re-enable; locked writes '
                  'during the abort are ignored')
    cell = 4
    c.add_cell(cell, 0x65_0000_0000, 2 * MIB, dring_size=8, cring_size=2)
    for i in range(3):
        c.write_descriptor(cell, Descriptor(cell=cell, slot=641 + i, tag=0xAB0A0000 + i))
    c.add_job(cell, tiny_job(1544), mode=1, cap=4, budget=100, slot=644, tag=0xAB0A0003)
    c.write_descriptor(cell, Descriptor(cell=2, slot=645, tag=0xAB0A0004))
    c.start()
    ctrl = cell_reg(cell, tlm.C_CTRL)
    c.write(ctrl, 0)
    c.doorbell(cell, 3)
    c.write(ctrl, 4)
    c.poll(cell_reg(cell, tlm.C_CRING_PROD), 2)
    c.wait(200)
    c.read(ctrl)
    c.read(cell_reg(cell, tlm.C_STATUS))
    c.doorbell(cell, 5)
    c.write(ctrl, 4)
    c.write(ctrl, 0)

    # the context stays locked while the abort keeps the cell busy
    for off, value in ((tlm.C_DRING_SIZE, 16), (tlm.C_CRING_SIZE, 4), (tlm.C_WIN_LIMIT_LO, 0x3F),
                       (tlm.C_CRING_BASE_LO, 0x40)):
        c.act('write_ignored', cell_reg(cell, off), value)
    c.wait(100)
    c.read(ctrl)
    c.read(cell_reg(cell, tlm.C_CRING_PROD))
    for off in (tlm.C_DRING_SIZE, tlm.C_CRING_SIZE, tlm.C_WIN_LIMIT_LO, tlm.C_CRING_BASE_LO, tlm.C_DRING_PROD):
        c.read(cell_reg(cell, off))
    c.service(cell, 3)
    c.poll(ctrl, 0, 4)
    for off in (tlm.C_CTRL, tlm.C_STATUS, tlm.C_DRING_CONS, tlm.C_DRING_PROD):
        c.read(cell_reg(cell, off))
    c.write(ctrl, 1)
    c.service(cell, 2)
    c.check_counters()
    return c


@builder
def global_disable_fetch_open():
    c = TimedCase('global_disable_fetch_open', 'reduced', 'the global enable cleared while the descriptor fetch of '
                  'cell 6 is held open: the fetched job runs normally, nothing more is fetched in any cell while '
                  'the enable is clear, and both cells run once it is set')
    cs = c.add_cell(6, 0x66_0000_0000, 2 * MIB, dring_size=8, cring_size=8)
    c.add_cell(7, 0x66_1000_0000, MIB)
    c.add_job(6, mid_job(1551, prb_count=2, symbols=2, snr_db=8), mode=1, cap=16, budget=10 ** 6, slot=651,
              tag=0x6D150000)
    c.add_job(6, tiny_job(1552), mode=1, cap=4, budget=100, slot=652, tag=0x6D150001)
    c.add_job(7, tiny_job(1553), mode=0, cap=1, budget=0, slot=653, tag=0x6D150002)
    c.start()
    c.act('hold', cs.dring_base, cs.dring_base + BEAT - 1)
    c.doorbell(6, 1)
    c.act('await_held', cs.dring_base, 20000)
    c.write(tlm.R_CTRL, 0)
    c.expect(tlm.R_STATUS, 0, 1)
    c.act('release', cs.dring_base)
    c.service(6, 1)
    c.doorbell(6, 2)
    c.doorbell(7, 1)
    c.wait(3000)
    c.read(cell_reg(6, tlm.C_DRING_CONS))
    c.read(cell_reg(7, tlm.C_DRING_CONS))
    c.read(tlm.R_STATUS)
    c.write(tlm.R_CTRL, 1)
    c.service(6, 1)
    c.service(7, 1)
    c.check_counters()
    return c


# Random register traffic against the register model, with the block disabled

RANDOM_PLAIN = (tlm.C_WIN_BASE_LO, tlm.C_WIN_BASE_HI, tlm.C_WIN_LIMIT_LO, tlm.C_WIN_LIMIT_HI, tlm.C_DEADLINE,
                tlm.C_DRING_BASE_LO, tlm.C_DRING_BASE_HI, tlm.C_CRING_BASE_LO, tlm.C_CRING_BASE_HI, tlm.C_IRQ_ENABLE,
                tlm.C_COALESCE)
RANDOM_READ_ONLY = (tlm.C_STATUS, tlm.C_DRING_CONS, tlm.C_CRING_PROD, tlm.C_ERR_CODE, tlm.C_ERR_ADDR_LO,
                    tlm.C_ERR_ADDR_HI, tlm.C_CNT_CYCLES, tlm.C_CNT_JOBS)


def random_value(rng, offset, cell_state):
    """A write value for a cell register. Ring sizes and weights with bits set above their field
    are illegal values and must be ignored."""
    if offset in (tlm.C_DRING_SIZE, tlm.C_CRING_SIZE):
        value = rng.choice((2, 4, 8, 16, 1024, 0, 3, 6, 2047, 1 << rng.randrange(11)))
        return value | (rng.getrandbits(21) << 11 if rng.random() < 0.2 else 0)
    if offset == tlm.C_WEIGHT:
        return rng.randrange(16) | (rng.getrandbits(28) << 4 if rng.random() < 0.2 else 0)
    if offset == tlm.C_DRING_PROD:
        size = cell_state.reg(tlm.C_DRING_SIZE)
        return rng.randrange(2 * size) | (rng.getrandbits(32) & ~(2 * size - 1) if rng.random() < 0.5 else 0)
    if offset == tlm.C_CRING_CONS:
        # Only values the reservation bound allows with no record written: the index part is 0
        size = cell_state.reg(tlm.C_CRING_SIZE)
        return rng.getrandbits(32) & ~(2 * size - 1)
    if offset == tlm.C_CTRL:
        return rng.randrange(4) | (rng.getrandbits(28) << 4 if rng.random() < 0.3 else 0)
    if offset == tlm.C_IRQ_STATUS:
        return rng.getrandbits(32)
    return rng.getrandbits(32) if rng.random() < 0.7 else rng.choice((0, 0xFFFFFFFF, 0x3F, 0x40))


def reg_random(seed, operations):
    import random
    rng = random.Random(seed)
    c = TimedCase('reg_random_%d' % seed, 'reduced', '%d random register writes and reads on seed %d with the '
                  'block disabled, plain, with address and data apart, in flight together and with held read '
                  'data, checked against the register model' % (operations, seed))
    c.start()
    c.write(tlm.R_CTRL, 0)
    block = c.block
    writable = RANDOM_PLAIN + (tlm.C_WEIGHT, tlm.C_DRING_SIZE, tlm.C_CRING_SIZE, tlm.C_DRING_PROD, tlm.C_CRING_CONS,
                               tlm.C_CTRL, tlm.C_IRQ_STATUS)
    for _ in range(operations):
        cell = rng.randrange(8)
        roll = rng.random()
        if roll < 0.08:
            offset = rng.choice(RANDOM_READ_ONLY)
            c.write(cell_reg(cell, offset), rng.getrandbits(32))
            continue
        if roll < 0.12:
            addr = rng.choice((rng.randrange(0x014, 0x100, 4), rng.randrange(0x500, 0x1000, 4),
                               cell_reg(cell, rng.choice((0x74, 0x78, 0x7C)))))
            c.write(addr, rng.getrandbits(32))
            c.read(addr)
            continue
        if roll < 0.14:
            c.write(tlm.R_CTRL, rng.getrandbits(32) & ~1)
            continue
        offset = rng.choice(writable)
        addr = cell_reg(cell, offset) | rng.randrange(4)
        value = random_value(rng, offset, block.cells[cell])
        style = rng.random()
        if style < 0.45:
            c.write(addr, value)
        elif style < 0.7:
            old = block.read(addr)
            block.write(addr, value)
            c.act('write_apart', '%03X' % addr, '%08X' % value, '%08X' % old, rng.randint(-24, 24))
        else:
            read_offset = offset
            if offset == tlm.C_DRING_SIZE:
                read_offset = rng.choice((tlm.C_DRING_SIZE, tlm.C_DRING_PROD))
            raddr = cell_reg(cell, read_offset)
            old = block.read(raddr)
            block.write(addr, value)
            c.act('write_read_other', '%03X' % addr, '%08X' % value, '%03X' % raddr, '%08X' % old,
                  '%08X' % block.read(raddr), rng.randrange(7))
        if offset == tlm.C_DRING_PROD:
            # a ring error of the doorbell reaches STATUS and ERR_CODE a few cycles after the write
            c.wait(20)
        if rng.random() < 0.3:
            c.read(cell_reg(cell, rng.choice(writable + RANDOM_READ_ONLY)))
        if rng.random() < 0.05:
            plain = cell_reg(cell, rng.choice((tlm.C_DEADLINE, tlm.C_COALESCE)))
            old = block.read(plain)
            value = rng.getrandbits(32)
            block.write(plain, value)
            c.act('read_held', '%03X' % plain, '%08X' % old, '%08X' % value, rng.choice((8, 20, 60)))
    c.wait(20)
    for addr in (tlm.R_ID, tlm.R_CTRL, tlm.R_STATUS, tlm.R_IRQ_SUMMARY):
        c.read(addr)
    for cell in range(8):
        for offset in sorted(CELL_RESET):
            c.read(cell_reg(cell, offset))
    return c


@builder
def reg_random_1():
    return reg_random(1, 500)


@builder
def reg_random_2():
    return reg_random(2, 500)


@builder
def host_writes_busy():
    import random
    rng = random.Random(7)
    c = TimedCase('host_writes_busy', 'reduced', 'cells 0 to 3 run two jobs each while the host writes WEIGHT, '
                  'DEADLINE, COALESCE, IRQ_ENABLE and W1C of every cell at random on seed 7 and reads them back; '
                  'every job stays bit-exact')
    for cell in range(4):
        c.add_cell(cell, 0x67_0000_0000 + cell * 0x1000_0000, 2 * MIB)
        for k in range(2):
            c.add_job(cell, mid_job(1600 + 2 * cell + k, prb_count=2, symbols=4, snr_db=8), mode=(cell + k) & 1,
                      cap=16, budget=10 ** 6, slot=660 + 2 * cell + k, tag=0x4B570000 + 16 * cell + k)
    c.start()
    for cell in range(4):
        c.doorbell(cell)
    for _ in range(150):
        cell = rng.randrange(8)
        offset = rng.choice((tlm.C_WEIGHT, tlm.C_DEADLINE, tlm.C_COALESCE, tlm.C_IRQ_ENABLE, tlm.C_IRQ_STATUS))
        if offset == tlm.C_WEIGHT:
            value = rng.randrange(16)
        elif offset == tlm.C_DEADLINE:
            # no deadline, or one far beyond any job here
            value = rng.choice((0, rng.randrange(1 << 30, 1 << 32)))
        elif offset == tlm.C_COALESCE:
            # count 0 or 1, so every completion still sets the bit at once
            value = rng.randrange(1 << 24) << 8 | rng.randrange(2)
        elif offset == tlm.C_IRQ_STATUS:
            # bit 0 stays set once a completion has set it, so the services below see their interrupt
            value = rng.getrandbits(32) & ~1
        else:
            value = rng.getrandbits(32)
        c.write(cell_reg(cell, offset), value)
        if offset != tlm.C_IRQ_STATUS and rng.random() < 0.5:
            c.read(cell_reg(cell, offset))
        c.wait(rng.randrange(40))
    for cell in range(8):
        c.write(cell_reg(cell, tlm.C_IRQ_ENABLE), 3)
        c.write(cell_reg(cell, tlm.C_COALESCE), 1)
    for cell in range(4):
        c.service(cell, 2)
    for cell in range(8):
        for off in (tlm.C_WEIGHT, tlm.C_DEADLINE, tlm.C_STATUS):
            c.read(cell_reg(cell, off))
    c.check_counters()
    c.read_dlmiss({})
    return c



# Long stalls and held responses on the manager port

STALL = 4000
HOLD = 30000


@builder
def mem_stalls():
    c = TimedCase('mem_stalls', 'reduced', 'cells 0 and 1 run las jobs while the memory stalls AR, AW, W, R and B '
                  'for %d cycles each; cell 0 is aborted while AW, W and B stall with its job writing, a read of a '
                  'cell 1 job is held for %d cycles while a job of cell 0 is rung, cell 1 is aborted while AR and R '
                  'stall with its job reading, and a read error meets a job whose W beats stall'
                  % (STALL, HOLD), timeout=600000)
    cs = c.add_cell(0, 0x48_0000_0000, 4 * MIB, dring_size=8, cring_size=8)
    c.add_cell(1, 0x48_1000_0000, 4 * MIB, dring_size=8, cring_size=8)
    c.add_job(0, mid_job(1400, prb_count=8), mode=1, cap=16, budget=10 ** 6, slot=700, tag=0x57A10000)
    c.add_job(1, mid_job(1401, prb_count=8), mode=1, cap=16, budget=10 ** 6, slot=701, tag=0x57A10001)
    c.add_job(0, long_job(1402), mode=1, cap=16, budget=10 ** 6, slot=702, tag=0x57A10002)
    c.add_job(0, mid_job(1403, prb_count=3, symbols=2), mode=1, cap=16, budget=10 ** 6, slot=703,
              tag=0x57A10003)
    held = c.add_job(1, mid_job(1404, prb_count=4, symbols=2), mode=0, cap=16, budget=0, slot=704,
                     tag=0x57A10004)
    c.add_job(1, long_job(1405), mode=1, cap=16, budget=10 ** 6, slot=705, tag=0x57A10005)
    c.add_job(1, mid_job(1406, prb_count=2, symbols=2), mode=1, cap=16, budget=10 ** 6, slot=706,
              tag=0x57A10006)
    late = c.add_job(0, mid_job(1407, prb_count=12, symbols=2), mode=1, cap=16, budget=10 ** 6, slot=707,
                     tag=0x57A10007)
    c.start()

    # every channel stalled in turn
    c.doorbell(0, 1)
    c.doorbell(1, 1)
    c.act('await_state', '0:0:admitting', 100000)
    c.act('stall', 'ar', STALL)
    c.act('await_state', '0:0:written', 100000)
    c.act('stall', 'aw', STALL)
    c.wait(STALL + 100)
    c.act('stall', 'w', STALL)
    c.wait(STALL + 100)
    c.act('stall', 'r,b', STALL)
    c.service(0, 1)
    c.service(1, 1)

    # An abort while the job's AW, W and B are stalled: the job cannot complete before the
    # stall ends, so it must complete aborted once its open bursts have their responses.
    c.doorbell(0, 2)
    c.act('await_state', '0:1:written', 200000)
    c.act('stall', 'aw,w,b', STALL)
    c.wait(100)
    c.write(cell_reg(0, tlm.C_CTRL), 4)
    c.service(0, 1)
    c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
    c.write(cell_reg(0, tlm.C_CTRL), 1)

    # a read response held for a long time
    iq_end = held.iq + held.prb_count * tlm.tile_stride(held.symbols, held.streams) - 1
    c.act('hold', held.iq, iq_end)
    c.doorbell(1, 2)
    c.act('await_held', held.iq, 100000)
    c.doorbell(0, 3)
    c.wait(HOLD)
    c.act('release', held.iq)
    c.service(0, 1)
    c.service(1, 1)

    # An abort while AR and R stall with the job's reads open: its open reads are drained and
    # dropped after the stall, and it completes aborted.
    c.doorbell(1, 3)
    c.act('await_state', '1:2:admitting', 100000)
    c.act('stall', 'ar,r', STALL)
    c.wait(20)
    c.write(cell_reg(1, tlm.C_CTRL), 4)
    c.service(1, 1)
    c.poll(cell_reg(1, tlm.C_CTRL), 0, 4)
    c.write(cell_reg(1, tlm.C_CTRL), 1)
    c.doorbell(1, 4)
    c.service(1, 1)

    # A read error on the last tile of a two-turn job while the W beats of its first turn stall
    c.rderr(late.iq + 11 * tlm.tile_stride(late.symbols, late.streams), tlm.SLVERR)
    c.doorbell(0, 4)
    c.act('await_state', '0:3:written', 100000)
    c.act('stall', 'w', STALL)
    c.service(0, 1)

    pos, (_, _, _, job, comp) = c.record_at(0, 1)
    c.replace(pos, aborted(comp, cs.dring_base + BEAT))
    pos, (_, _, _, job, comp) = c.record_at(1, 2)
    c.replace(pos, aborted(comp, c.cells[1].dring_base + 2 * BEAT))
    assert c.record_at(0, 3)[1][4].status == tlm.ST_READ
    c.check_counters()
    return c


@builder
def exokay_mix():
    c = TimedCase('exokay_mix', 'reduced', 'the memory answers EXOKAY in place of OKAY to every read beat and write '
                  'response, and then to half of them, while cells 0 to 2 run las and mmse jobs, one killed by SLVERR '
                  'on an IQ beat and one by DECERR on an LLR write; EXOKAY is a success everywhere, on descriptor '
                  'reads and completion writes too')
    for cell in range(3):
        c.add_cell(cell, 0x49_0000_0000 + cell * 0x1000_0000, 2 * MIB)
    c.add_job(0, mid_job(1410, prb_count=4, symbols=2), mode=1, cap=16, budget=10 ** 6, slot=710, tag=0xE0C00000)
    bad_read = c.add_job(1, mid_job(1411, prb_count=3, symbols=2), mode=1, cap=16, budget=10 ** 6, slot=711,
                         tag=0xE0C00001)
    c.add_job(2, mid_job(1412, prb_count=2, symbols=3), mode=0, cap=16, budget=0, slot=712, tag=0xE0C00002)
    c.add_job(0, mid_job(1413, prb_count=2, symbols=2), mode=0, cap=16, budget=0, slot=713, tag=0xE0C00003)
    bad_write = c.add_job(2, mid_job(1414, prb_count=2, symbols=2), mode=1, cap=16, budget=10 ** 6, slot=714,
                          tag=0xE0C00004)
    c.add_job(1, mid_job(1415, prb_count=1, symbols=2), mode=1, cap=16, budget=10 ** 6, slot=715, tag=0xE0C00005)
    c.start()
    c.act('memlat', 40, 40)
    c.act('exokay', 100)
    c.rderr(bad_read.iq + tlm.tile_stride(2, 16) + 3 * BEAT, tlm.SLVERR)
    for cell in range(3):
        c.doorbell(cell, 1)
    for cell in range(3):
        c.service(cell, 1)
    c.act('exokay', 50)
    c.wrerr(bad_write.llr + BEAT, tlm.DECERR)
    for cell in range(3):
        c.doorbell(cell, 2)
    for cell in range(3):
        c.service(cell, 1)
    assert {(r[0], r[1]): r[4].status for r in c.block.records} == {(0, 0): 0, (1, 0): 2, (2, 0): 0, (0, 1): 0,
                                                                   (1, 1): 0, (2, 1): 3}
    c.check_counters()
    return c

def mode_neighbours(name, size, description, jd):
    c = TimedCase(name, size, description)
    plans = {
        0: [dict(mode=1, cap=16, budget=10 ** 6), dict(mode=0, cap=16, budget=0), dict(mode=1, cap=5, budget=10 ** 6)],
        1: [dict(mode=0, cap=16, budget=0, tp=0b0010), dict(mode=1, cap=16, budget=10 ** 6, tp=0b0010),
            dict(mode=1, cap=9, budget=10 ** 6, tp=0b1001)],
        2: [dict(mode=1, cap=16, budget=10 ** 6), dict(mode=0, cap=1, budget=7), dict(mode=1, cap=3, budget=40)],
        3: [dict(mode=0, cap=16, budget=0), dict(mode=1, cap=16, budget=0), dict(mode=1, cap=1, budget=10 ** 6)],
    }
    for cell, plan in plans.items():
        c.add_cell(cell, 0x21_e000_0000 + cell * 0x100_0000, 2 * MIB)
        first = None
        for i, fields in enumerate(plan):
            inputs = {} if first is None else dict(iq=first.iq, h=first.h, noise=first.noise)
            d = c.add_job(cell, jd, images=first is None, prb_start=200, slot=330 + cell,
                          tag=0x30DE0000 + 16 * cell + i, **inputs, **fields)
            first = first or d
    c.start()

    # Reads answer at once, so the descriptors arrive in doorbell order, and each cell's first job,
    # of the other mode, is still in flight when the next cell starts its first tile.
    c.act('memlat', 0, 0)
    for cell in range(1, 4):
        c.act('reach', 'cell%d_after_cell%d' % (cell, cell - 1), 'iq:%d:0:0' % cell, '%d:0:started' % (cell - 1))
    c.act('doorbells', PORT_GAP, *[v for cell in plans for v in (cell, len(plans[cell]))])
    for cell in plans:
        c.model_doorbell(cell, len(plans[cell]))
    for cell in plans:
        c.service(cell, len(plans[cell]))
    c.check_counters()

    # An las RE with no allowance gives the MMSE soft bits, so iter_budget 0 matches mmse, and an
    # mmse job ignores cap, budget and transform precoding.
    by_job = {(r[0], r[1]): [data for _, data in r[3].outputs] for r in c.block.records}
    mmse = by_job[0, 1]
    assert all(by_job[key] == mmse for key in ((1, 0), (2, 1), (3, 0), (3, 1)))
    assert by_job[0, 0] == by_job[2, 0] != mmse
    return c


@builder
def mode_neighbours_reduced():
    jd = gen.make_job(630, streams=16, layers=4, qm=[3, 0, 2, 1], prb_count=3, symbols=3, snr_db=4)
    return mode_neighbours('mode_neighbours_reduced', 'reduced', 'one 16x4 input in four cells rung together with '
                           'reads answered at once, each cell running las and mmse jobs in turn, with '
                           'transform-precoded layers in cell 1 and iter_budget 0 and cap 1 in cell 3, so that REs '
                           'of both modes meet in every unit', jd)


@builder
def mode_neighbours_full():
    jd = gen.make_job(631, streams=20, layers=8, qm=[3, 0, 2, 1] * 2, prb_count=3, symbols=3, snr_db=4)
    return mode_neighbours('mode_neighbours_full', 'full', 'the las and mmse jobs of mode_neighbours_reduced with a '
                           '20x8 input, whose REs spread over four engines', jd)


# Doorbell overflow against the read data of the last descriptor taken

OVERFLOW_OFFSETS = (0, 1, 2, 3, 4)


@builder
def overflow_after_fetch():
    c = TimedCase('overflow_after_fetch', 'reduced', 'in each of cells 0 to 4, descriptors 0 and 1 of an 8-entry ring '
                  'run and DRING_PROD = 1 is written so that it takes effect %s edges after the read data of '
                  'descriptor 1 is taken, which posts 15 descriptors; the cell halts with 0x84 and IRQ_STATUS[1], '
                  'fetches nothing more and keeps DRING_CONS at 2 while both jobs finish'
                  % ', '.join(map(str, OVERFLOW_OFFSETS)))
    for cell in range(len(OVERFLOW_OFFSETS)):
        c.add_cell(cell, 0x6A_0000_0000 + cell * 0x1000_0000, 4 * MIB, dring_size=8, cring_size=16)
        for i in range(2):
            c.add_job(cell, mid_job(1530 + 2 * cell + i, prb_count=3, symbols=4, snr_db=8), mode=1, cap=16,
                      budget=10 ** 6, slot=640 + cell, tag=0x0F850000 + 16 * cell + i)
    c.start()

    # The read of descriptor 1 is held, and released against the write so that its data lands the
    # given number of edges ahead of it.
    for cell, offset in enumerate(OVERFLOW_OFFSETS):
        entry = c.cells[cell].dring_base + BEAT
        c.act('hold', entry, entry + BEAT - 1)
        c.doorbell(cell, 2)
        c.act('write_at_beat', entry, offset, cell_reg(cell, tlm.C_DRING_PROD), 1)
        c.block.write(cell_reg(cell, tlm.C_DRING_PROD), 1)
        c.poll(cell_reg(cell, tlm.C_STATUS), 4, 4, 300)
        c.read(cell_reg(cell, tlm.C_ERR_CODE))
        c.expect(cell_reg(cell, tlm.C_IRQ_STATUS), 2, 2)
        halted_at(c, cell, tlm.RING_OVERFLOW)
        c.wait(1000)
        for off in (tlm.C_STATUS, tlm.C_DRING_CONS, tlm.C_CRING_PROD):
            c.read(cell_reg(cell, off))
        c.service(cell, 2)
    c.check_counters()
    return c


# Doorbell time of a descriptor taken as the record before it is dropped

DOORBELL_SPACING = 300


@builder
def doorbell_time_abort():
    c = TimedCase('doorbell_time_abort', 'reduced', 'a disabled cell is rung for descriptors 0 and 1 and, %d cycles '
                  'later, for 2 and 3, then aborted, so all four complete unread with 0x51 back to back; the age (C3) '
                  'of every record is no larger than the edges from the doorbell that posted its descriptor to the '
                  'record\'s AW' % DOORBELL_SPACING)
    c.add_cell(0, 0x6B_0000_0000, MIB, dring_size=8, cring_size=8)
    for i in range(4):
        c.write_descriptor(0, Descriptor(cell=0, slot=650 + i, tag=0xDB000000 + i))
    c.start()
    c.write(cell_reg(0, tlm.C_CTRL), 0)
    c.doorbell(0, 2)
    c.wait(DOORBELL_SPACING)
    c.doorbell(0, 4)
    c.write(cell_reg(0, tlm.C_CTRL), 4)
    c.service(0, 4)
    c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
    for index in range(4):
        c.act('c3_bound', 0, index, 1 + index // 2)
    c.check_counters()
    c.read_dlmiss({})
    return c


# Indices cleared by a ring size write, read at the edges around it

@builder
def ring_size_clear_edge():
    c = TimedCase('ring_size_clear_edge', 'reduced', 'three jobs of a cell with 16-entry rings complete and are '
                  'consumed, the cell is disabled and idle, and CRING_SIZE = 2 and then DRING_SIZE = 4 are written, '
                  'each with a read of CRING_PROD or DRING_CONS sampled one edge after the write takes effect in '
                  'cell 0 and at the same edge in cell 1; the index reads 0 from the edge after the write and 3 at '
                  'its edge')
    for cell in (0, 1):
        c.add_cell(cell, 0x6C_0000_0000 + cell * 0x1000_0000, 2 * MIB, dring_size=16, cring_size=16)
        for i in range(3):
            c.add_job(cell, tiny_job(1540 + 3 * cell + i), mode=0, cap=1, budget=0, slot=660 + cell,
                      tag=0x5E000000 + 16 * cell + i)
    c.start()
    for cell, delay in ((0, 1), (1, 0)):
        c.doorbell(cell, 3)
        c.service(cell, 3)
        c.write(cell_reg(cell, tlm.C_CTRL), 0)
        c.poll(cell_reg(cell, tlm.C_STATUS), 0, 1)
        for size_reg, size, index_reg in ((tlm.C_CRING_SIZE, 2, tlm.C_CRING_PROD),
                                          (tlm.C_DRING_SIZE, 4, tlm.C_DRING_CONS)):
            before = c.block.read(cell_reg(cell, index_reg))
            c.block.write(cell_reg(cell, size_reg), size)
            after = c.block.read(cell_reg(cell, index_reg))
            c.act('read_after_write', cell_reg(cell, size_reg), size, cell_reg(cell, index_reg),
                  before if delay == 0 else after, delay)
        for off in (tlm.C_CRING_SIZE, tlm.C_CRING_PROD, tlm.C_CRING_CONS, tlm.C_DRING_SIZE, tlm.C_DRING_PROD,
                    tlm.C_DRING_CONS, tlm.C_STATUS):
            c.read(cell_reg(cell, off))
    c.check_counters()
    return c


# A record that passes its deadline while it waits for the completion writer

WAITING_DEADLINE = 1500
WAITING_RELEASE = 1800


@builder
def deadline_record_waits():
    c = TimedCase('deadline_record_waits', 'reduced', 'at a mean memory latency of 4 cycles, the write response of '
                  'the completion record of cell 0 is held while a small mmse job of cell 1 with a %d-cycle deadline '
                  'finishes, so its record waits for the completion writer; the response is released %d cycles '
                  'after the doorbell of cell 1, and the record, issued past its deadline, must carry the miss flag '
                  'and be counted in CNT_DLMISS, STATUS[3] and IRQ_STATUS[2]' % (WAITING_DEADLINE, WAITING_RELEASE))
    first = c.add_cell(0, 0x6D_0000_0000, MIB)
    c.add_cell(1, 0x6D_1000_0000, MIB)
    c.add_job(0, tiny_job(1550), mode=0, cap=1, budget=0, slot=670, tag=0xDA000000)
    c.add_job(1, mid_job(1551, prb_count=1, symbols=2, snr_db=10), mode=0, cap=1, budget=0,
              deadline=WAITING_DEADLINE, slot=671, tag=0xDA100000)
    c.start()
    c.act('memlat', 4, 4)
    beat = first.cring_base
    c.act('hold', beat, beat + BEAT - 1)
    c.doorbell(0)
    c.act('await_held', beat, 20000)
    c.doorbell(1)
    c.wait(WAITING_RELEASE)
    c.act('release', beat)
    c.poll(cell_reg(1, tlm.C_CRING_PROD), 1)

    # IRQ_STATUS[2] and STATUS[3] are read before the service clears them
    c.expect(cell_reg(1, tlm.C_STATUS), 8, 8)
    c.expect(cell_reg(1, tlm.C_IRQ_STATUS), 4, 4)
    c.expect(cell_reg(1, tlm.C_CNT_DLMISS), 1)
    c.act('record_age', 1, 0, WAITING_DEADLINE + 1, WAITING_RELEASE + 1000)
    c.record_at(1, 0)[1][4].flags |= 1
    c.service(0, 1)
    c.service(1, 1)
    c.expect(cell_reg(1, tlm.C_STATUS), 0)
    c.check_counters()
    c.read_dlmiss({1: 1})
    return c


# REs done of killed jobs, counted from the rows that reached memory

def row_job(seed):
    """16x4 mmse input of one PRB and two symbols, whose single tile takes eight LLR rows."""
    return gen.make_job(seed, streams=16, layers=4, qm=[2, 0, 3, 2], prb_count=1, symbols=2, snr_db=15)


# Cycles after the first write burst of the job to the start of the AW stall, and from there to the abort
ROW_ROUNDS = ((0, 0), (0, 40), (6, 40), (12, 40), (18, 40))


@builder
def abort_rows_aw_held():
    c = TimedCase('abort_rows_aw_held', 'reduced', 'mmse jobs of 1 PRB, 2 symbols and 4 layers in cell 0 aborted '
                  'while the memory holds AWREADY low for 300 cycles, the stall starting %s cycles and the abort '
                  'following %s cycles after the first write burst of the job; the eight LLR rows of the only tile '
                  'that wait in the block are dropped, and each record must count its REs only when every row was '
                  'written'
                  % ('/'.join(str(r[0]) for r in ROW_ROUNDS), '/'.join(str(r[1]) for r in ROW_ROUNDS)))
    cs = c.add_cell(0, 0x4C_0000_0000, 2 * MIB)
    c.add_cell(1, 0x4C_1000_0000, MIB)
    for i in range(len(ROW_ROUNDS)):
        c.add_job(0, row_job(1400 + i), mode=0, cap=1, budget=0, slot=800, tag=0x5F500000 + i)
    c.add_job(1, mid_job(1408, prb_count=2, symbols=2, snr_db=10), mode=1, cap=16, budget=10 ** 6, slot=801,
              tag=0x5F510000)
    c.start()
    c.doorbell(1)
    for i, (before, during) in enumerate(ROW_ROUNDS):
        c.doorbell(0, i + 1)
        c.act('await_state', '0:%d:written' % i, 200000)
        if before:
            c.wait(before)
        c.act('stall', 'aw', 300)
        if during:
            c.wait(during)
        c.block.write(cell_reg(0, tlm.C_CTRL), 4)
        c.act('write', cell_reg(0, tlm.C_CTRL), 4)
        c.service(0, 1)
        c.poll(cell_reg(0, tlm.C_CTRL), 0, 4)
        c.write(cell_reg(0, tlm.C_CTRL), 1)
        pos, (_, _, _, _, comp) = c.record_at(0, i)
        c.replace(pos, aborted(comp, cs.dring_base + BEAT * i))
    c.service(1, 1)
    c.check_counters()
    return c


DRAIN_SWEEP = range(-36, 4)


@builder
def abort_drain_sweep():
    c = TimedCase('abort_drain_sweep', 'reduced', 'with reads and writes answered at once, the same mmse job of '
                  '1 PRB, 2 symbols and 4 layers runs %d times in cell 4: once to measure the cycles from its IQ '
                  'read to its first write burst, then aborted at every cycle from %d before that write to %d '
                  'after it; each record must count REs only for a tile whose every LLR row was written'
                  % (len(DRAIN_SWEEP) + 1, -DRAIN_SWEEP[0], DRAIN_SWEEP[-1]), timeout=1000000)
    cs = c.add_cell(4, 0x4C_4000_0000, 4 * MIB, dring_size=64, cring_size=64)
    jd = row_job(1410)
    first = None
    for i in range(len(DRAIN_SWEEP) + 1):
        inputs = {} if first is None else dict(iq=first.iq, h=first.h, noise=first.noise)
        d = c.add_job(4, jd, images=first is None, mode=0, cap=1, budget=0, slot=810, tag=0x5F540000 + i, **inputs)
        first = first or d
    c.start()
    c.act('memlat', 0, 0, 100, 100)
    c.doorbell(4, 1)
    c.act('event_gap', 'iq:4:0:0', 'written:4:0', 200000)
    c.service(4, 1)
    for i, offset in enumerate(DRAIN_SWEEP, 1):
        c.doorbell(4, i + 1)
        c.act('abort_after', 4, 'iq:4:%d:0' % i, offset, 200000)
        c.block.write(cell_reg(4, tlm.C_CTRL), 4)
        c.service(4, 1)
        c.poll(cell_reg(4, tlm.C_CTRL), 0, 4)
        c.write(cell_reg(4, tlm.C_CTRL), 1)
        pos, (_, _, _, _, comp) = c.record_at(4, i)
        c.replace(pos, aborted(comp, cs.dring_base + BEAT * i))
    c.check_counters()
    return c


# Iteration and degraded counts of a record that waits for the completion writer

@builder
def record_wait_next_job():
    c = TimedCase('record_wait_next_job', 'reduced', 'the write response of a record of cell 0 is held while '
                  'cell 1 runs three jobs, so the record of its first las job (48 REs that converge in one pass) '
                  'waits for the completion writer while the next jobs of cell 1, one of them out of budget, '
                  'search; every record must carry the iterations and degraded REs of its own job')
    cs = c.add_cell(0, 0x4D_0000_0000, MIB)
    c.add_cell(1, 0x4D_1000_0000, 2 * MIB)
    c.add_job(0, mid_job(1420, prb_count=1, symbols=1, snr_db=15), mode=0, cap=1, budget=0, slot=820,
              tag=0x5F600000)
    quick = gen.make_job(1421, streams=2, layers=1, qm=[1], prb_count=2, symbols=2, snr_db=20)
    c.add_job(1, quick, mode=1, cap=14, budget=0xFFFFFFFF, slot=821, tag=0x5F610000)
    c.add_job(1, mid_job(1422, prb_count=2, symbols=2, snr_db=6), mode=1, cap=16, budget=10 ** 6, slot=822,
              tag=0x5F610001)
    c.add_job(1, mid_job(1423, prb_count=2, symbols=2, snr_db=4), mode=1, cap=16, budget=6, slot=823,
              tag=0x5F610002)
    c.start()
    record = cs.cring_base
    c.act('hold', record, record + BEAT - 1)
    c.doorbell(0)
    c.act('await_held', record, 20000)
    c.doorbell(1)
    c.act('await_state', '1:2:written', 200000)
    c.act('release', record)
    c.service(0, 1)
    c.service(1, 3)
    comp = c.record_at(1, 0)[1][4]
    assert comp.iters == 48 and comp.degraded == 0, (comp.iters, comp.degraded)
    comp = c.record_at(1, 2)[1][4]
    assert comp.degraded > 0, comp.degraded
    c.check_counters()
    return c


# Completion ring reservations against CRING_CONS writes

RESERVE_OFFSETS = range(0, 48)


@builder
def cring_cons_reserve():
    c = TimedCase('cring_cons_reserve', 'reduced', 'with reads and writes answered at once, cell 0 runs rounds '
                  'of three small mmse jobs X, Y and Z into a 4-entry completion ring that holds two unconsumed '
                  'records, so that Y reserves the last free entry; the read of X is held and released so that a '
                  'CRING_CONS write consuming one record takes effect %d to %d edges after its beat, one offset per '
                  'round, which passes the cycle Y reserves its entry and the cycles either side (the last round '
                  'checks that the write came no earlier than the read of Y); because Y finds a free entry with '
                  'or without the write, its read must follow the beat of X by the same edges in every round, Z '
                  'must then run and the fourth descriptor must wait with the ring full, so no record is lost or '
                  'written over an unconsumed entry' % (RESERVE_OFFSETS[0], RESERVE_OFFSETS[-1]), timeout=1000000)
    count = 3 * len(RESERVE_OFFSETS) + 3
    cs = c.add_cell(0, 0x4E_0000_0000, MIB, dring_size=256, cring_size=4)
    jd = tiny_job(1700)
    first = None
    for i in range(count):
        inputs = {} if first is None else dict(iq=first.iq, h=first.h, noise=first.noise)
        d = c.add_job(0, jd, images=first is None, mode=0, cap=1, budget=0, slot=900, tag=0x5C000000 + i, **inputs)
        first = first or d
    c.start()
    c.act('memlat', 0, 0, 100, 100)

    def entry(index):
        return cs.dring_base + BEAT * index

    # Two records unconsumed and the fetch of X held, its entry reserved
    c.doorbell(0, 2)
    c.poll(cell_reg(0, tlm.C_CRING_PROD), 2)
    c.act('hold', entry(2), entry(2) + BEAT - 1)
    c.doorbell(0, 3)

    # The model runs X at once, so the ring as the block sees it is followed here
    x = 2
    prod = 2
    for offset in RESERVE_OFFSETS:
        last = offset == RESERVE_OFFSETS[-1]
        if not last:
            c.act('hold', entry(x + 3), entry(x + 3) + BEAT - 1)
        c.doorbell(0, x + 4)
        cons = (prod - 1) % 8
        c.act('write_at_beat', entry(x), offset, cell_reg(0, tlm.C_CRING_CONS), cons)
        c.block.write(cell_reg(0, tlm.C_CRING_CONS), cons)
        c.act('fetch_gap', 0, x + 1)
        if last:
            c.act('fetched_by_write', 0, x + 1)
        assert c.block.read(cell_reg(0, tlm.C_CRING_PROD)) == (prod + 3) % 8
        c.poll(cell_reg(0, tlm.C_CRING_PROD), (prod + 3) % 8, limit=20000)
        c.wait(64)
        for off in (tlm.C_STATUS, tlm.C_DRING_CONS, tlm.C_CRING_PROD, tlm.C_CRING_CONS):
            c.read(cell_reg(0, off))

        # Leaving two records unconsumed lets the fourth descriptor reserve, and it becomes the next X
        prod = (prod + 3) % 8
        c.write(cell_reg(0, tlm.C_CRING_CONS), (prod - 2) % 8)
        x += 3
    c.write(cell_reg(0, tlm.C_CRING_CONS), prod)
    c.poll(cell_reg(0, tlm.C_CRING_PROD), (prod + 1) % 8, limit=20000)
    c.write(cell_reg(0, tlm.C_CRING_CONS), (prod + 1) % 8)
    c.write(cell_reg(0, tlm.C_IRQ_STATUS), 7)
    assert len(c.block.records) == count
    c.check_counters()
    return c


# Write and read channels under fixed ready and valid patterns

def page_job(c, cell, seed, qm=(3, 2, 3, 1), prb_count=16, symbols=4, **fields):
    """A 16x4 mmse job whose LLR and SINR buffers start three beats and one beat below a 4 KiB boundary,
    so that rows of every layer cross pages at different beats."""
    cs = c.cells[cell]
    jd = gen.make_job(seed, streams=16, layers=4, qm=list(qm), prb_count=prb_count, symbols=symbols, snr_db=12)
    stride = symbols * prb_count * 12 * 2 * (1 + max(qm))
    llr = cs.alloc(4 * stride + 8192, align=4096) + 4096 - 3 * BEAT
    sinr = cs.alloc(32 * prb_count + 8192, align=4096) + 4096 - BEAT
    return c.add_job(cell, jd, mode=0, cap=1, budget=0, llr=llr, llr_stride=stride, sinr=sinr, **fields)


# Phases of wr_backpressure: name, memory actions, whether cell 1 runs beside
WRITE_PHASES = (
    ('first W beat of every burst held 40 cycles', (('first_wait', 'w', 40),), True),
    ('W ready every other cycle', (('first_wait', 'w', 0), ('pattern', 'w', 1, 1)), True),
    ('W ready 40 cycles in 440 while AW is always ready', (('pattern', 'w', 40, 400),), False),
    ('AW ready 1 cycle in 101 while W is always ready', (('pattern', 'w', 1, 0), ('pattern', 'aw', 1, 100)), False),
)


@builder
def wr_backpressure():
    c = TimedCase('wr_backpressure', 'reduced', 'with reads answered at once, 16x4 mmse jobs of 16 PRBs and 4 '
                  'symbols whose LLR and SINR buffers cross 4 KiB boundaries write under: %s; every LLR and SINR byte '
                  'and every record must match, with bursts inside 4 KiB pages and W beats after their AW in AW order'
                  % '; '.join(p[0] for p in WRITE_PHASES))
    c.add_cell(0, 0x4E_1000_0000, 2 * MIB)
    c.add_cell(1, 0x4E_2000_0000, 2 * MIB)
    for i, (_, _, beside) in enumerate(WRITE_PHASES):
        page_job(c, 0, 1710 + i, slot=910, tag=0x5C100000 + i)
        if beside:
            page_job(c, 1, 1720 + i, qm=(1, 3, 0, 2), prb_count=8, slot=911, tag=0x5C110000 + i)
    c.start()
    c.act('memlat', 0, 0, 100, 100)
    beside_count = 0
    for i, (_, actions, beside) in enumerate(WRITE_PHASES):
        for a in actions:
            c.act(*a)
        c.doorbell(0, i + 1)
        if beside:
            beside_count += 1
            c.doorbell(1, beside_count)
            c.service(1, 1)
        c.service(0, 1)
    c.check_counters()
    return c


# Beats per 1000 cycles of LLR and SINR bursts with every ready and valid high, as measured on the
# design when the case was written. No write rate is specified, so the case guards against a fall.
PACE_IN_BURST = 781
PACE_OPEN = 701


@builder
def wr_bstall_pace():
    c = TimedCase('wr_bstall_pace', 'reduced', 'write responses of 16x4 mmse jobs with page-crossing LLR and SINR '
                  'buffers held for 1,500 cycles and then let out 1 cycle in 61, so that the eight write IDs fill; '
                  'then, with AW and W always ready and reads and responses answered at once, the W pace of LLR and '
                  'SINR bursts must be at least %d beats per 1000 cycles from first to last beat of a burst and %d '
                  'per 1000 cycles in which a burst has its AW taken and beats left, as measured on the design, '
                  'because Delos-MIMO interface gives no write rate' % (PACE_IN_BURST, PACE_OPEN))
    c.add_cell(0, 0x4E_3000_0000, 2 * MIB)
    c.add_cell(1, 0x4E_4000_0000, 2 * MIB)
    for i in range(2):
        page_job(c, 0, 1730 + i, slot=920, tag=0x5C200000 + i)
        page_job(c, 1, 1735 + i, qm=(2, 2, 1, 0), prb_count=8, slot=921, tag=0x5C210000 + i)
    c.start()
    c.act('memlat', 0, 0, 100, 100)
    c.act('stall', 'b', 1500)
    c.act('pattern', 'b', 1, 60)
    c.doorbell(0, 1)
    c.doorbell(1, 1)
    c.service(0, 1)
    c.service(1, 1)

    c.act('pattern', 'b', 1, 0)
    c.act('w_pace', 'start')
    c.doorbell(0, 2)
    c.doorbell(1, 2)
    c.service(0, 1)
    c.service(1, 1)
    c.act('w_pace', PACE_IN_BURST, PACE_OPEN)
    c.check_counters()
    return c


# Phases of rd_gaps: name and memory actions
READ_PHASES = (
    ('every AR, descriptor fetches included, held 50 cycles before its handshake', (('first_wait', 'ar', 50),)),
    ('AR ready and R valid every other cycle', (('first_wait', 'ar', 0), ('pattern', 'ar', 1, 1),
                                                ('pattern', 'r', 1, 1))),
    ('one R beat in 25 cycles with AR always ready', (('pattern', 'ar', 1, 0), ('pattern', 'r', 1, 24))),
    ('AR ready 1 cycle in 120 with R beats at once', (('pattern', 'r', 1, 0), ('pattern', 'ar', 1, 119))),
)


@builder
def rd_gaps():
    c = TimedCase('rd_gaps', 'reduced', 'with writes answered at once, cells 0 to 2 ring small 16x4 mmse and las '
                  'jobs together in each phase: %s; every LLR, SINR and record must match' %
                  '; '.join(p[0] for p in READ_PHASES))
    for cell in range(3):
        c.add_cell(cell, 0x4E_5000_0000 + cell * 0x1000_0000, 2 * MIB)
    for i in range(len(READ_PHASES)):
        for cell in range(3):
            jd = mid_job(1740 + 4 * i + cell, prb_count=2 + cell, symbols=2 + i % 2)
            c.add_job(cell, jd, mode=cell & 1, cap=8, budget=10 ** 6, slot=930 + cell, tag=0x5C300000 + 16 * i + cell)
    c.start()
    c.act('memlat', 0, 0, 100, 100)
    for i, (_, actions) in enumerate(READ_PHASES):
        for a in actions:
            c.act(*a)
        for cell in range(3):
            c.doorbell(cell, i + 1)
        for cell in range(3):
            c.service(cell, 1)
    c.check_counters()
    return c


if __name__ == '__main__':
    write_cases(BUILDERS, __doc__)
