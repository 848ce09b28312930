"""Tests of the transaction-level model against the interface specification."""

import filecmp
import os
import sys

import numpy as np
import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import mkcases  # noqa: E402
from dlmodel import gen, tlm  # noqa: E402
from dlmodel.tlm import Block, Descriptor, Memory, cell_reg  # noqa: E402

MIB = 1 << 20


# Helpers

def setup_cell(block, cell, win_base, win_size=MIB, dring=8, cring=8, enable=True):
    regs = (
        (tlm.C_WIN_BASE_LO, win_base & 0xFFFFFFFF), (tlm.C_WIN_BASE_HI, win_base >> 32),
        (tlm.C_WIN_LIMIT_LO, (win_base + win_size - 1) & 0xFFFFFFFF),
        (tlm.C_WIN_LIMIT_HI, (win_base + win_size - 1) >> 32),
        (tlm.C_DRING_BASE_LO, win_base & 0xFFFFFFFF), (tlm.C_DRING_BASE_HI, win_base >> 32),
        (tlm.C_DRING_SIZE, dring),
        (tlm.C_CRING_BASE_LO, (win_base + 0x10000) & 0xFFFFFFFF), (tlm.C_CRING_BASE_HI, win_base >> 32),
        (tlm.C_CRING_SIZE, cring), (tlm.C_IRQ_ENABLE, 3), (tlm.C_COALESCE, 1),
        (tlm.C_CTRL, int(enable)))
    for off, value in regs:
        block.write(cell_reg(cell, off), value)
    block.write(tlm.R_CTRL, 1)


def place_job(mem, cell, win_base, index, jd, slot=0, dring=8, **fields):
    """Write a job's images at a fixed spot of the window and its descriptor into ring entry index."""
    base = win_base + 0x20000 + 0x10000 * index
    d = Descriptor(cell=cell, streams=jd.streams, layers=jd.layers, qm=jd.qm, tp=jd.tp,
                   prb_count=jd.prb_count, symbols=jd.symbols, chblk=jd.chblk, slot=slot)
    d.llr_stride = tlm.ceil_to(d.max_llr_size(), 64)
    for name, value in fields.items():
        setattr(d, name, value)
    d.iq, d.h, d.noise, d.sinr, d.llr = base, base + 0x8000, base + 0x9000, base + 0x9400, base + 0xA000
    mem.write(d.iq, gen.iq_image(jd))
    mem.write(d.h, gen.h_image(jd))
    mem.write(d.noise, gen.noise_image(jd))
    mem.write(win_base + 64 * (index % dring), d.pack())
    return d


def tiny(seed, **kw):
    args = dict(streams=4, layers=2, qm=[1, 2], prb_count=1, symbols=1, snr_db=12)
    args.update(kw)
    return gen.make_job(seed, **args)


def records(block, cell):
    return [(index, comp) for c, index, _, _, comp in block.records if c == cell]


def llr_bytes(mem, d):
    return [mem.read(a, n) for a, n in tlm.llr_spans(d)]


# Layouts and descriptor format

def test_model_layouts():
    # full-rank 32x16 example
    d = Descriptor(cell=2, mode=1, slot=9, prb_start=0, prb_count=273, symbols=12, streams=32, layers=16,
                   chblk=0, qm=[2] * 4 + [1] * 4 + [0] * 4 + [3] * 4, tp=0, cap=16, budget=400000,
                   deadline=150000, llr_stride=314496, iq=0x2_4000_0000, h=0x2_4080_0000,
                   noise=0x2_4090_0000, llr=0x2_4100_0000, sinr=0x2_4091_0000)
    w = d.words()
    assert w[:8] == [0x00090102, 0x01110000, 0x0010200C, 0xFF0055AA, 0x00100000, 0x00061A80,
                     0x000249F0, 0x0004CC80]
    assert w[8:15] == [0x40000000, 0x40800000, 0x40900000, 0x41000000, 0x40910000, 0x02020202, 0x00000002]
    spans = d.extents()
    assert [s[2] for s in spans[:3]] == [5031936, 559104, 1152]
    assert spans[-1][2] == 8768
    assert spans[3 + 8][2] == 78656
    assert d.iq_addr(5, 3, 7, 20) == 0x2_4001_7DD0
    assert d.h_addr(5, 9, 20) == 0x2_4080_2CD0
    assert d.llr_addr(13, 3, 67) == 0x2_413F_97B8
    assert d.llr_addr(15, 11, 273 * 12 - 1, 7) == 0x2_414C_C7FF
    assert tlm.validate(d, 2, 0x2_4000_0000, 0x2_47FF_FFFF, 32, 16) == (tlm.ST_OK, 0, 0)
    assert Descriptor.unpack(d.pack()).words() == w

    # 16x4 example
    d = Descriptor(cell=5, mode=1, slot=3, prb_start=100, prb_count=10, symbols=14, streams=16, layers=4,
                   chblk=2, qm=[0, 1, 2, 3], cap=16, llr_stride=13440, iq=0x8000_0000, h=0x8002_0000,
                   noise=0x8002_1000, sinr=0x8002_1040, llr=0x8002_2000)
    assert d.words()[:4] == [0x00030105, 0x000A0064, 0x0204100E, 0x000000E4]
    spans = d.extents()
    assert [s[2] for s in spans] == [112640, 3072, 64, 3392, 6720, 10112, 13440, 128]
    assert spans[6][1] == 0x8002_BD80 and spans[6][1] + d.llr_size(3) - 1 == 0x8002_F1FF
    assert d.nblocks() == 3
    for reduced in (False, True):
        n_streams, n_layers = (16, 4) if reduced else (32, 16)
        assert tlm.validate(d, 5, 0x8000_0000, 0x8003_FFFF, n_streams, n_layers)[1] == 0
    d.llr_stride = 10112
    assert tlm.validate(d, 5, 0x8000_0000, 0x8003_FFFF, 32, 16)[1] == tlm.E_STRIDE_SIZE


# Descriptor checks

@pytest.mark.parametrize('kind', list(mkcases.BAD_KINDS))
def test_model_validation_codes(kind):
    case = mkcases.BUILDERS['bad_desc_' + kind]()
    (_, bad), (_, good) = records(case.block, 0)
    assert bad.status in (tlm.ST_DESC, tlm.ST_WINDOW)
    assert (bad.status == tlm.ST_WINDOW) == (bad.code >= 0x10)
    assert bad.res_done == bad.iters == bad.degraded == 0
    if bad.status == tlm.ST_DESC:
        assert bad.err_addr == case.cells[0].dring_base
    assert good.status == tlm.ST_OK

    # no data read for the rejected descriptor: only the ring and the valid job's buffers
    ring = case.cells[0].dring_base
    job = [j for _, _, _, j, _ in case.block.records if j is not None][0]
    allowed = [(ring, ring + 128)] + [(s, s + n) for _, s, n in job.desc.extents()]
    for a, n in case.block.mem.read_log:
        assert any(s <= a and a + n <= e for s, e in allowed), hex(a)


def test_validation_codes_are_distinct_and_lowest_wins():
    codes = [mkcases.BUILDERS['bad_desc_' + k]().block.records[0][4].code for k in mkcases.BAD_KINDS]
    assert codes == list(range(0x01, 0x15))

    d = Descriptor(cell=1, prb_count=1, symbols=1, streams=2, layers=1, chblk=3, cap=0)
    assert tlm.validate(d, 0, 0, (1 << 40) - 1, 32, 16)[1] == tlm.E_CELL
    d.cell = 0
    assert tlm.validate(d, 0, 0, (1 << 40) - 1, 32, 16)[1] == tlm.E_CHBLK
    d.chblk = 0
    assert tlm.validate(d, 0, 0, (1 << 40) - 1, 32, 16)[1] == tlm.E_CAP


def test_window_error_address_is_extent_start():
    case = mkcases.BUILDERS['bad_desc_window_llr']()
    comp = case.block.records[0][4]
    d = Descriptor.unpack(case.initial.read(case.cells[0].dring_base, 64))
    failing = [s for code, s, n in d.extents() if code == tlm.E_WIN_LLR and s + n - 1 > case.cells[0].win_limit]
    assert comp.err_addr == failing[0]


# Budget

def test_model_budget_rules():
    # cap 4, iter_budget 10: converges after 3, then 4 passes without converging, then starved
    allowances, iters, kept, degraded = tlm.budget_walk(
        [3, 4, 4, 2, 1], [True, False, False, True, True], 4, 10, 0)
    assert allowances == [4, 4, 3, 0, 0]
    assert iters == [3, 4, 3, 0, 0] and sum(iters) == 10
    assert kept == [True, True, False, False, False]
    assert degraded == [False, False, True, True, True]

    # the example of the specification, RE 2 needing more than its 3 passes
    allowances, iters, kept, degraded = tlm.budget_walk(
        [3, 4, 5, 1], [True, False, True, True], 4, 10, 0)
    assert allowances == [4, 4, 3, 0] and iters == [3, 4, 3, 0] and sum(iters) == 10
    assert degraded == [False, False, True, True]

    # an RE converging exactly on its last allowed pass keeps its result
    assert tlm.budget_walk([3], [True], 8, 3, 0)[2] == [True]


def test_budget_shortcut_matches_rerun():
    from dlmodel import fixed
    jd = gen.make_job(7, streams=16, layers=8, qm=[2, 3] * 4, prb_count=1, symbols=2, snr_db=6)
    h = (jd.h[0].real.astype(np.int64), jd.h[0].imag.astype(np.int64))
    coef = fixed.chan_block(h, jd.noise[0], jd.qm, 0, 8, 16)
    y = jd.y[0].reshape(-1, 16)
    z0, d0, x = fixed.mf_batch(coef, (y.real.astype(np.int64), y.imag.astype(np.int64)), 1, 0)
    _, _, full, conv, _ = fixed.las_batch(coef, z0, d0, 8)
    for r in range(len(full)):
        for allowance in range(1, 9):
            _, _, it, c, _ = fixed.las_batch(coef, z0[r], d0[r], allowance)
            assert it[0] == min(full[r], allowance)
            assert c[0] == (conv[r] and full[r] <= allowance)


def test_model_small_budget():
    case = mkcases.BUILDERS['small_budget']()
    job = case.block.records[0][3]
    comp = job.completion
    assert job.desc.prb_count * job.desc.symbols * 12 == 144 and job.desc.budget == 1465
    assert comp.degraded == 0
    assert comp.iters == sum(r[4] for r in job.re_results) <= 1465
    assert all(r[3] == 16 for r in job.re_results)


def test_singular_block_sets_completion_flag():
    case = mkcases.BUILDERS['singular_zero_noise']()
    comp = case.block.records[0][3].completion
    assert comp.status == 0
    assert comp.words()[0] >> 25 & 1 == 1 and comp.words()[0] >> 24 & 1 == 0
    case = mkcases.BUILDERS['las_mixed_qm']()
    assert case.block.records[0][3].completion.words()[0] >> 25 & 1 == 0


def test_budget_mid_tile():
    case = mkcases.BUILDERS['budget_midtile']()
    job = case.block.records[0][3]
    d, comp = job.desc, job.completion
    res = job.re_results
    first = next(i for i, r in enumerate(res) if r[5])
    per_tile = d.symbols * 12
    assert per_tile < first < 2 * per_tile - 1
    assert all(r[5] for r in res[first:]) and not any(r[5] for r in res[:first])
    assert comp.iters == d.budget and comp.degraded == len(res) - first
    assert 0 < res[first][3] < d.cap

    # unlimited budget: the same LLRs before the first degraded RE
    d_full = Descriptor.unpack(d.pack())
    d_full.budget = 10 ** 6
    d_mmse = Descriptor.unpack(d.pack())
    d_mmse.mode = 0
    full = tlm.detect(d_full, case.initial)['outputs']
    mmse = tlm.detect(d_mmse, case.initial)['outputs']
    for l in range(d.layers):
        q = d.qm_bits(l)
        for i, (p, s, sc, _, _, deg) in enumerate(res):
            index = (s * d.prb_count * 12 + p * 12 + sc) * q
            got = job.outputs[l][1][index:index + q]
            # degraded REs fall back to exactly the MMSE soft bits
            assert got == (mmse if deg else full)[l][1][index:index + q]


@pytest.mark.parametrize('mode,tp,budget', [(1, 0, 40), (1, 0b0100, 10 ** 6), (0, 0, 0)])
def test_detect_matches_per_re_model(mode, tp, budget):
    """The job model against a plain per-RE loop over the numerics API, bytes placed by address."""
    from dlmodel import fixed
    jd = gen.make_job(50, streams=6, layers=3, qm=[0, 3, 1], tp=tp, prb_count=3, symbols=2, chblk=1, snr_db=6)
    mem = Memory()
    block = Block(mem)
    setup_cell(block, 0, 0x7_0000_0000)
    d = place_job(mem, 0, 0x7_0000_0000, 0, jd, mode=mode, cap=5, budget=budget, prb_start=200)
    block.write(cell_reg(0, tlm.C_DRING_PROD), 1)
    comp = records(block, 0)[0][1]

    used = degraded = 0
    for p in range(d.prb_count):
        b = p // 2
        coef = fixed.chan_block(jd.h[b], jd.noise[b], jd.qm, tp, 3, 6)
        assert mem.read(d.sinr + 32 * b, 32) == np.array(
            list(coef['sinr_record'][:3]) + [0] * 13, dtype='<i2').tobytes()
        for s in range(d.symbols):
            for sc in range(12):
                z0, d0, x = fixed.mf_re(coef, jd.y[p, s, sc], mode, tp)
                use_search, point, residual = False, d0, z0
                if mode:
                    allowance = max(0, min(d.cap, budget - used))
                    if allowance:
                        res = fixed.las_re(coef, z0, d0, allowance, jd.qm, tp, 3)
                        used += res['iters']
                        point, residual = res['d'], res['z']
                        use_search = res['converged'] or allowance == d.cap
                    degraded += not use_search
                soft = fixed.soft_re(coef, x, point, residual, use_search, jd.qm, tp, 3)
                for l in range(3):
                    q = d.qm_bits(l)
                    assert mem.read(d.llr_addr(l, s, 12 * p + sc), q) == np.asarray(soft[l], np.int8).tobytes()
    assert (comp.status, comp.iters, comp.degraded, comp.res_done) == (0, used, degraded, 72)
    if mode and budget < 100:
        assert degraded > 0


def test_mmse_and_all_tp_jobs_use_no_iterations():
    mem = Memory()
    block = Block(mem)
    setup_cell(block, 0, 0x1_0000_0000)
    jd = tiny(3, layers=2, tp=0b11)
    place_job(mem, 0, 0x1_0000_0000, 0, jd, mode=1, cap=16, budget=100)
    place_job(mem, 0, 0x1_0000_0000, 1, tiny(4), mode=0, cap=16, budget=100)
    block.write(cell_reg(0, tlm.C_DRING_PROD), 2)
    comps = [c for _, c in records(block, 0)]
    assert [(c.status, c.iters, c.degraded) for c in comps] == [(0, 0, 0), (0, 0, 0)]


def clamped_steps(case):
    """Count lanes whose step the edge rule changed, by (qm, edge, taken as the move)."""
    from dlmodel import fixed
    job = case.block.records[0][3]
    d = job.desc
    n = case.params['n_layers']
    stride = tlm.re_stride(d.streams)
    noise = np.frombuffer(case.initial.read(d.noise, 4 * d.nblocks()), dtype='<u4')
    counts = {}
    for b in range(d.nblocks()):
        raw = case.initial.read(d.h_addr(b, 0), tlm.block_bytes(d.layers, d.streams))
        coef = fixed.chan_block(tlm.read_words(raw, d.streams, stride), int(noise[b]), d.qm[:d.layers], d.tp,
                                d.layers, d.streams, n_layers=n)
        for p in range(b << d.chblk, min((b + 1) << d.chblk, d.prb_count)):
            raw = case.initial.read(d.iq_addr(p, 0, 0), tlm.tile_bytes(d.symbols, d.streams))
            z0, d0, _ = fixed.mf_batch(coef, tlm.read_words(raw, d.streams, stride), 1, d.tp)
            _, _, _, _, moves = fixed.las_batch(coef, z0, d0, d.cap, coef['search'], record=True)
            for r, path in enumerate(moves):
                z, point = z0[r].copy(), d0[r].copy()
                for q, lam, _ in path + [(None, 0, 0)]:
                    free = 2 * fixed.rnd_array(z * coef['rinv_m'], coef['rinv_e'])
                    step, _ = fixed.lanes_array(z, point, coef['gpp'], coef['rinv_m'], coef['rinv_e'],
                                                coef['pam_max'])
                    for lane in np.nonzero((free != step) & coef['search'])[0]:
                        key = (d.qm[lane % n], 'top' if free[lane] > 0 else 'bottom', lane == q)
                        counts[key] = counts.get(key, 0) + 1
                    if q is None:
                        break
                    z = z - lam * coef['g'][:, q]
                    point[q] += lam
    return counts


def test_model_edge_clamp():
    counts = clamped_steps(mkcases.BUILDERS['edge_clamp']())
    for q in (0, 3):
        for edge in ('top', 'bottom'):
            assert counts.get((q, edge, False), 0) > 0, (q, edge)
    # 256QAM moves that the edge rule shortened, at both edges
    assert counts.get((3, 'top', True), 0) > 0 and counts.get((3, 'bottom', True), 0) > 0


# Errors

@pytest.mark.parametrize('target,code', [('noise', tlm.E_READ_NOISE), ('h', tlm.E_READ_H), ('iq', tlm.E_READ_IQ)])
def test_read_errors(target, code):
    mem = Memory()
    block = Block(mem)
    setup_cell(block, 0, 0x2_0000_0000)
    jd = tiny(5, prb_count=3, symbols=2, chblk=1)
    d = place_job(mem, 0, 0x2_0000_0000, 0, jd, mode=1, cap=16, budget=100, tag=77)
    bad = {'noise': d.noise, 'h': d.h_addr(1, 1), 'iq': d.iq_addr(2, 1, 3)}[target]
    mem.read_errors[bad - bad % 64] = tlm.DECERR
    place_job(mem, 0, 0x2_0000_0000, 1, tiny(6), mode=1, cap=16, budget=100)
    block.write(cell_reg(0, tlm.C_DRING_PROD), 2)
    (_, first), (_, second) = records(block, 0)
    assert (first.status, first.code, first.err_addr, first.tag) == (tlm.ST_READ, code, bad - bad % 64, 77)
    assert {'res_done', 'iters', 'degraded'} <= first.loose
    assert second.status == tlm.ST_OK
    job = block.records[0][3]
    assert job.partial and all(not any(b) for b in llr_bytes(mem, d))


def test_write_error():
    mem = Memory()
    block = Block(mem)
    setup_cell(block, 0, 0x2_0000_0000)
    d = place_job(mem, 0, 0x2_0000_0000, 0, tiny(8), mode=1, cap=16, budget=100)
    mem.write_errors[d.sinr] = tlm.SLVERR
    block.write(cell_reg(0, tlm.C_DRING_PROD), 1)
    comp = records(block, 0)[0][1]
    assert (comp.status, comp.code) == (tlm.ST_WRITE, tlm.E_WRITE)
    assert 'err_addr' in comp.loose


def test_ring_errors():
    mem = Memory()
    block = Block(mem)
    setup_cell(block, 0, 0x2_0000_0000, dring=4)
    place_job(mem, 0, 0x2_0000_0000, 0, tiny(9), dring=4, mode=1, cap=16, budget=100)
    mem.read_errors[0x2_0000_0040] = tlm.SLVERR
    place_job(mem, 0, 0x2_0000_0000, 2, tiny(10), dring=4, mode=1, cap=16, budget=100)
    block.write(cell_reg(0, tlm.C_DRING_PROD), 3)
    assert len(records(block, 0)) == 1
    assert block.read(cell_reg(0, tlm.C_ERR_CODE)) == tlm.RING_READ
    assert block.read(cell_reg(0, tlm.C_ERR_ADDR_LO)) == 0x0000_0040
    assert block.read(cell_reg(0, tlm.C_STATUS)) & 4 and block.read(cell_reg(0, tlm.C_IRQ_STATUS)) & 2
    assert block.read(cell_reg(0, tlm.C_DRING_CONS)) == 1

    # the failed descriptor is fetched again after re-enable
    del mem.read_errors[0x2_0000_0040]
    place_job(mem, 0, 0x2_0000_0000, 1, tiny(11), dring=4, mode=1, cap=16, budget=100)
    block.write(cell_reg(0, tlm.C_CTRL), 1)
    assert len(records(block, 0)) == 3 and block.read(cell_reg(0, tlm.C_DRING_CONS)) == 3

    # a doorbell posting more than the ring holds
    block.write(cell_reg(0, tlm.C_DRING_PROD), 3 + 5)
    assert block.read(cell_reg(0, tlm.C_ERR_CODE)) == tlm.RING_OVERFLOW
    assert block.read(cell_reg(0, tlm.C_ERR_ADDR_LO)) == 0


def test_lost_record_still_counts_iterations():
    mem = Memory()
    block = Block(mem)
    setup_cell(block, 0, 0x2_0000_0000)
    d = place_job(mem, 0, 0x2_0000_0000, 0, tiny(12, snr_db=3), mode=1, cap=16, budget=1000)
    mem.write_errors[0x2_0001_0000] = tlm.SLVERR
    block.write(cell_reg(0, tlm.C_DRING_PROD), 1)
    assert not block.records
    assert block.read(cell_reg(0, tlm.C_ERR_CODE)) == tlm.RING_WRITE
    job = tlm.run_job(d, mem)
    assert job.completion.iters > 0
    assert block.read(cell_reg(0, tlm.C_CNT_ITERS)) == job.completion.iters
    assert block.read(cell_reg(0, tlm.C_CNT_DEGRADED)) == job.completion.degraded
    assert block.read(cell_reg(0, tlm.C_CNT_JOBS)) == 0


def test_failed_record_ends_abort_at_abort_index():
    mem, block, _ = ring_of_jobs(6, dring=8, cring=8, enable=False)
    block.write(cell_reg(0, tlm.C_DRING_PROD), 5)
    mem.write_errors[0x4_0001_0000 + 64] = tlm.DECERR
    block.write(cell_reg(0, tlm.C_CTRL), 4)
    got = records(block, 0)
    assert [(c.status, c.code) for _, c in got] == [(5, tlm.E_ABORT_UNREAD)] * 2
    assert block.read(cell_reg(0, tlm.C_ERR_CODE)) == tlm.RING_WRITE
    assert block.read(cell_reg(0, tlm.C_CRING_PROD)) == 2
    assert block.read(cell_reg(0, tlm.C_DRING_CONS)) == 5
    assert block.read(cell_reg(0, tlm.C_CTRL)) & 4 == 0


def test_locked_registers_and_index_wrap():
    block = Block(Memory())
    setup_cell(block, 1, 0x3_0000_0000, dring=2, cring=2)
    block.write(cell_reg(1, tlm.C_WIN_BASE_LO), 0x1234)
    assert block.read(cell_reg(1, tlm.C_WIN_BASE_LO)) == 0
    block.write(cell_reg(1, tlm.C_CTRL), 0)
    block.write(cell_reg(1, tlm.C_DRING_SIZE), 3)
    assert block.read(cell_reg(1, tlm.C_DRING_SIZE)) == 2
    block.write(cell_reg(1, tlm.C_WIN_LIMIT_LO), 0x100)
    assert block.read(cell_reg(1, tlm.C_WIN_LIMIT_LO)) == 0x13F
    block.write(cell_reg(1, tlm.C_CRING_CONS), 0x7)
    assert block.read(cell_reg(1, tlm.C_CRING_CONS)) == 3


# Rings and aborts

def ring_of_jobs(count, dring, cring, enable=True):
    mem = Memory()
    block = Block(mem)
    setup_cell(block, 0, 0x4_0000_0000, dring=dring, cring=cring, enable=enable)
    setup_cell(block, 1, 0x5_0000_0000)
    descs = [place_job(mem, 0, 0x4_0000_0000, 0, tiny(20), dring=dring, mode=1, cap=4, budget=50,
                       slot=0, tag=0)]
    # every descriptor shares one set of buffers, only the tag differs
    for i in range(1, count):
        d = Descriptor.unpack(descs[0].pack())
        d.tag = i
        d.slot = i
        mem.write(0x4_0000_0000 + 64 * (i % dring), d.pack())
        descs.append(d)
    return mem, block, descs


def consume(block, cell, count):
    cs = block.cells[cell]
    size = cs.reg(tlm.C_CRING_SIZE)
    cons = cs.reg(tlm.C_CRING_CONS)
    block.write(cell_reg(cell, tlm.C_CRING_CONS), (cons + count) % (2 * size))


def test_cring_full_stalls_only_its_cell():
    mem, block, _ = ring_of_jobs(5, dring=8, cring=2)
    place_job(mem, 1, 0x5_0000_0000, 0, tiny(21), mode=1, cap=4, budget=50)
    block.write(cell_reg(0, tlm.C_DRING_PROD), 5)
    block.write(cell_reg(1, tlm.C_DRING_PROD), 1)
    assert len(records(block, 0)) == 2 and len(records(block, 1)) == 1
    assert block.read(cell_reg(0, tlm.C_DRING_CONS)) == 2
    consume(block, 0, 1)
    assert len(records(block, 0)) == 3
    consume(block, 0, 2)
    consume(block, 0, 2)
    got = records(block, 0)
    assert [c.tag for _, c in got] == [0, 1, 2, 3, 4]
    assert [i for i, _ in got] == [0, 1, 2, 3, 0]


def test_abort_order():
    mem, block, descs = ring_of_jobs(6, dring=8, cring=2)
    block.write(cell_reg(0, tlm.C_DRING_PROD), 5)
    assert len(records(block, 0)) == 2
    block.write(cell_reg(0, tlm.C_CTRL), 4 | 1)
    assert block.read(cell_reg(0, tlm.C_CTRL)) == 4
    assert block.read(cell_reg(0, tlm.C_STATUS)) & 3 == 3

    # a doorbell during the abort is not covered by it
    block.write(cell_reg(0, tlm.C_DRING_PROD), 6)
    while block.read(cell_reg(0, tlm.C_CTRL)) & 4:
        consume(block, 0, 1)
    got = records(block, 0)
    assert [(c.status, c.code) for _, c in got] == [(0, 0)] * 2 + [(5, tlm.E_ABORT_UNREAD)] * 3
    assert [c.err_addr for _, c in got[2:]] == [0x4_0000_0000 + 64 * i for i in (2, 3, 4)]
    assert all(c.tag == 0 and c.slot == 0 for _, c in got[2:])
    assert block.read(cell_reg(0, tlm.C_DRING_CONS)) == 5
    assert block.read(cell_reg(0, tlm.C_CTRL)) == 0

    consume(block, 0, 2)
    assert len(records(block, 0)) == 5
    block.write(cell_reg(0, tlm.C_CTRL), 1)
    assert records(block, 0)[-1][1].tag == 5 and records(block, 0)[-1][1].status == 0


def test_model_abort_cring_full():
    mem, block, _ = ring_of_jobs(64, dring=64, cring=16)
    place_job(mem, 1, 0x5_0000_0000, 0, tiny(22), mode=1, cap=4, budget=50)
    block.write(cell_reg(0, tlm.C_DRING_PROD), 64)
    block.write(cell_reg(0, tlm.C_CTRL), 4)
    block.write(cell_reg(1, tlm.C_DRING_PROD), 1)
    assert len(records(block, 1)) == 1
    steps = 0
    while len(records(block, 0)) < 64:
        consume(block, 0, 3)
        steps += 1
        assert steps < 64
    got = records(block, 0)
    assert [i for i, _ in got] == [n % 32 for n in range(64)]
    assert [c.status for _, c in got] == [0] * 16 + [5] * 48
    assert [c.err_addr for _, c in got[16:]] == [0x4_0000_0000 + 64 * i for i in range(16, 64)]
    assert not block.read(cell_reg(0, tlm.C_CTRL)) & 4


# Determinism

def test_determinism_alone_or_shared():
    jd = gen.make_job(30, streams=16, layers=8, qm=[0, 3, 1, 2] * 2, prb_count=2, symbols=2, snr_db=8)
    fields = dict(mode=1, cap=6, budget=60, tag=99)

    mem = Memory()
    block = Block(mem)
    setup_cell(block, 0, 0x6_0000_0000)
    alone = place_job(mem, 0, 0x6_0000_0000, 0, jd, **fields)
    block.write(cell_reg(0, tlm.C_DRING_PROD), 1)
    ref = records(block, 0)[0][1]
    ref_out = [mem.read(a, n) for a, n in tlm.output_spans(alone)]

    # the same job as the second one of cell 5, beside seven other cells
    mem = Memory()
    block = Block(mem)
    bases = [0x10_0000_0000 + c * 0x1000_0000 for c in range(8)]
    for c in range(8):
        setup_cell(block, c, bases[c])
        place_job(mem, c, bases[c], 0, tiny(41 + c), mode=c & 1, cap=4, budget=30)
    shared = place_job(mem, 5, bases[5], 1, jd, **fields)
    for c in range(8):
        block.write(cell_reg(c, tlm.C_DRING_PROD), 2 if c == 5 else 1)
    got = records(block, 5)[-1][1]
    assert (got.status, got.iters, got.degraded, got.res_done) == (ref.status, ref.iters, ref.degraded, ref.res_done)
    assert ref.degraded > 0
    assert [mem.read(a, n) for a, n in tlm.output_spans(shared)] == ref_out


# Case folders

def test_cases_regenerate(tmp_path):
    committed = os.path.join(HERE, '..', 'tests', 'cases')
    assert os.path.isdir(committed), 'dv/tests/cases is missing'
    for name in mkcases.BUILDERS:
        mkcases.BUILDERS[name]().write_folder(str(tmp_path))
    names = mkcases.generated_folders(committed)
    assert names == sorted(mkcases.BUILDERS)
    for name in names:
        ours = sorted(os.listdir(tmp_path / name))
        assert ours == sorted(os.listdir(os.path.join(committed, name))), name
        match, mismatch, errors = filecmp.cmpfiles(os.path.join(committed, name), tmp_path / name, ours,
                                                   shallow=False)
        assert not mismatch and not errors, (name, mismatch, errors)


def test_case_expectations_cover_outputs():
    case = mkcases.BUILDERS['las_mixed_qm']()
    exact, partial = case.expected()
    d = case.block.records[0][3].desc
    covered = sum(bin(mask).count('1') for _, mask in exact.values())
    assert covered == sum(n for _, n in tlm.output_spans(d)) + 28
    assert not partial


ACTIONS = {'write': 2, 'read': 3, 'wait': 1, 'doorbell': 2, 'service': 2, 'rderr': 2, 'wrerr': 2,
           'reset': 1, 'timeout': 1}

# actions timed against the block, with their smallest number of fields
TIMED = {'reach': 2, 'abort_at': 5}


def parse_case(folder):
    """Read a case folder in the test case format; every line must parse."""
    beats = {}
    with open(os.path.join(folder, 'mem.hex')) as f:
        for line in f:
            addr, data = line.split()
            assert len(addr) == 10 and len(data) == 128 and int(addr, 16) % 64 == 0
            beats[int(addr, 16)] = bytes(reversed(bytes.fromhex(data)))
    expect = []
    for name in ('expect.hex', 'partial.hex'):
        path = os.path.join(folder, name)
        if os.path.exists(path):
            with open(path) as f:
                for line in f:
                    addr, data, mask = line.split()
                    assert len(addr) == 10 and len(data) == 128 and len(mask) == 16
                    expect.append((int(addr, 16), bytes(reversed(bytes.fromhex(data))), int(mask, 16)))
    regions, windows = [], {}
    with open(os.path.join(folder, 'regions.txt')) as f:
        for line in f:
            fields = line.split()
            if fields[0] == 'window':
                windows[int(fields[1])] = (int(fields[2], 16), int(fields[3], 16))
            else:
                regions.append((int(fields[0], 16), int(fields[1], 16)))
    with open(os.path.join(folder, 'host.txt')) as f:
        for line in f:
            fields = line.split('#')[0].split()
            if fields and fields[0] in TIMED:
                assert len(fields) >= TIMED[fields[0]] + 1, line
            elif fields:
                assert len(fields) == ACTIONS[fields[0]] + 1, line
                for value in fields[1:]:
                    int(value, 16)
    meta = dict(line.strip().split('=', 1) for line in open(os.path.join(folder, 'case.txt')))
    assert meta['size'] in ('full', 'reduced') and meta['description']
    return beats, expect, regions, windows


@pytest.mark.parametrize('name', sorted(mkcases.BUILDERS))
def test_case_files_parse(name):
    folder = os.path.join(HERE, '..', 'tests', 'cases', name)
    beats, expect, regions, windows = parse_case(folder)
    case = mkcases.BUILDERS[name]()
    assert beats == {a: bytes(b) for a, b in case.initial.beats.items() if any(b)}

    # every compared byte may be written, and lies in its cell's window
    for addr, _, mask in expect:
        for i in range(64):
            if mask >> i & 1:
                a = addr + i
                assert any(lo <= a <= hi for lo, hi in regions), hex(a)
                assert any(lo <= a <= hi for lo, hi in windows.values()), hex(a)


@pytest.mark.parametrize('name', [n for n in sorted(mkcases.BUILDERS) if n.endswith('_reduced')])
def test_reduced_cases_hold_at_full_size(name, monkeypatch):
    from dlmodel import case as case_module
    reduced = mkcases.BUILDERS[name]().expected()
    monkeypatch.setitem(case_module.SIZES, 'reduced', case_module.SIZES['full'])
    assert mkcases.BUILDERS[name]().expected() == reduced
