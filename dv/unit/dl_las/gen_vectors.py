#!/usr/bin/env python3
"""Stimulus and expected results of the dl_las unit test, from the bit-exact model."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, '..', '..', 'model'))

from dlmodel import constants as K  # noqa: E402
from dlmodel import fixed  # noqa: E402
from dlmodel import tlm  # noqa: E402

GZ_W = 24
Z_W = 34
D_W = 5
X_W = 16
N_SLOTS = 8
AGC_RMS = 4096.0
UNLIMITED = 0xFFFFFFFF


def pack(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (int(v) & ((1 << width) - 1)) << (i * width)
    return word


def hexw(value, bits):
    return format(value, '0%dx' % ((bits + 3) // 4))


class Writer:
    def __init__(self, n_layers, out):
        self.n = n_layers
        self.lanes = 2 * n_layers
        self.stim = open(os.path.join(out, 'stim.txt'), 'w')
        self.expect = open(os.path.join(out, 'expect.txt'), 'w')
        self.slot_job = [None] * N_SLOTS
        self.next_slot = 0
        self.next_id = 0
        self.count = 0
        self.killable = False
        self.cut = 0
        self.budget = {}
        self.used = {}
        self.kinds = dict(full=0, short_kept=0, short_degraded=0, zero=0)

    def job_budget(self, job, budget):
        self.stim.write('B %x %x\n' % (job, budget))
        self.budget[job] = budget
        self.used[job] = 0

    def drain(self):
        self.stim.write('D\n')

    def block(self, coef, job):
        slot = self.next_slot
        self.next_slot = (self.next_slot + 1) % N_SLOTS
        if self.slot_job[slot] is not None:
            self.stim.write('W %x\n' % slot)
        self.slot_job[slot] = job
        g = coef['g']
        for col in range(self.n):
            gcol = pack(g[:, col], GZ_W)
            m, e = coef['rinv'][col]
            self.stim.write('C %x %x %s %x %x\n' % (slot, col, hexw(gcol, self.lanes * GZ_W), m, e))
        sm, se = coef['inv_sigma2']
        for l in range(self.n):
            mm, me = coef['inv_mu'][l]
            lm, le = coef['llr_scale'][l]
            self.stim.write('S %x %x %x %x %x %x %x %x %x\n' % (
                slot, l, int(coef['gpp'][l]), mm, me, lm, le & 0x7F, sm, se))
        return slot

    def re(self, coef, slot, job, mode, z0, d0, x, cap, last_of_block, layers, tp, qm, degrade=None):
        ident = self.next_id
        self.next_id += 1
        tag, re_index = ident >> 8, ident & 255
        qm_word = pack(list(qm) + [0] * (self.n - len(qm)), 2)
        allowance = 0
        full = None
        if mode == 1:
            full = fixed.las_re(coef, z0, d0, cap, qm, tp, layers)
            allowances, spent, kept, _ = tlm.budget_walk([full['iters']], [full['converged']], cap,
                                                        self.budget[job], self.used[job])
            allowance = allowances[0]
            self.used[job] += spent[0]
        if mode == 1 and allowance > 0:
            res = full if allowance == cap else fixed.las_re(coef, z0, d0, allowance, qm, tp, layers)
            d, z, iters, conv = res['d'], res['z'], res['iters'], res['converged']
            searched = bool(conv or allowance == cap)
            assert iters == spent[0] and searched == kept[0], 'budget rule and search disagree'
            self.cut += int(not conv)
            degraded = not searched
            if allowance == cap:
                self.kinds['full'] += 1
            else:
                self.kinds['short_kept' if searched else 'short_degraded'] += 1
        else:
            d, z, iters, searched = d0, z0, 0, False
            degraded = mode == 1
            self.kinds['zero'] += int(mode == 1)
        soft = fixed.soft_re(coef, x, d, z, searched, qm, tp, layers)
        llr = 0
        for l in range(layers):
            for k, v in enumerate(soft[l]):
                llr |= (int(v) & 255) << (64 * l + 8 * k)
        self.stim.write('R %x %x %x %x %x %x %x %x %x %s %s %s\n' % (
            ident, job, slot, mode, tp, qm_word, layers, cap, int(last_of_block),
            hexw(pack(z0, Z_W), self.lanes * Z_W), hexw(pack(d0, D_W), self.lanes * D_W),
            hexw(pack(x, X_W), self.lanes * X_W)))
        self.expect.write('E %x %x %x %x %x %x %s %s %s\n' % (
            ident, int(self.killable), iters, int(searched), int(degraded), slot,
            hexw(pack(z, Z_W), self.lanes * Z_W), hexw(pack(d, D_W), self.lanes * D_W),
            hexw(llr, self.n * 64)))
        self.count += 1
        return iters


def qam_points(rng, qm, count):
    """Grid points (odd integers) of random symbols, one row per RE, per layer and part."""
    top = np.array([K.PAM_MAX[q] for q in qm])
    re = 2 * rng.integers(0, (top + 1) // 2 * 2, size=(count, len(qm))) - top
    im = 2 * rng.integers(0, (top + 1) // 2 * 2, size=(count, len(qm))) - top
    return re, im


def channel(rng, streams, layers, kind='rayleigh'):
    h = (rng.standard_normal((layers, streams)) + 1j * rng.standard_normal((layers, streams)))
    h *= AGC_RMS / np.sqrt(2 * layers)
    if kind == 'singular' and layers >= 2:
        h[1] = h[0]
    return np.rint(h.real) + 1j * np.rint(h.imag)


def observe(rng, h, qm, points, snr_db):
    re, im = points
    scale = np.array([1 / np.sqrt(K.ENERGY[q]) for q in qm])
    sym = (re + 1j * im) * scale
    y = sym @ h
    sigma = np.sqrt(np.mean(np.abs(y) ** 2) / 10 ** (snr_db / 10)) if snr_db is not None else 0
    y = y + sigma * (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape)) / np.sqrt(2)
    y = np.clip(np.rint(y.real), -32768, 32767) + 1j * np.clip(np.rint(y.imag), -32768, 32767)
    noise = int(round(sigma ** 2 * 16)) if snr_db is not None else 0
    return y, noise


def random_block(w, rng, job, streams, count, mode, cap, layers=None, qm=None, tp=0, snr_db=None,
                 kind='rayleigh'):
    n = w.n
    layers = layers if layers is not None else int(rng.integers(1, n + 1))
    qm = qm if qm is not None else [int(q) for q in rng.integers(0, 4, size=layers)]
    snr_db = snr_db if snr_db is not None or kind == 'singular' else float(rng.uniform(0, 30))
    h = channel(rng, streams, layers, kind)
    points = qam_points(rng, qm, count)
    y, noise = observe(rng, h, qm, points, snr_db)
    if kind == 'singular':
        noise = 0
    coef = fixed.chan_block(h, noise, qm, tp, layers, streams, n_layers=n)
    slot = w.block(coef, job)
    for r in range(count):
        z0, d0, x = fixed.mf_re(coef, y[r], mode, tp)
        c = cap if np.isscalar(cap) else int(cap[r])
        w.re(coef, slot, job, mode, z0, d0, x, c, r == count - 1, layers, tp, qm)


def first_pass(coef, z0, d0):
    lam, f = fixed.lanes_array(np.asarray(z0), np.asarray(d0), coef['gpp'], coef['rinv_m'],
                               coef['rinv_e'], coef['pam_max'])
    free = 2 * fixed.rnd_array(np.asarray(z0) * coef['rinv_m'], coef['rinv_e'])
    return lam, f, free


def edge_block(w, rng, job, streams, count, cap):
    """QPSK and 256QAM layers with the search pushed past both edges."""
    n = w.n
    layers = n
    qm = [0 if l % 2 else 3 for l in range(layers)]
    h = channel(rng, streams, layers)
    coef = fixed.chan_block(h, 0x400, qm, 0, layers, streams, n_layers=n)
    slot = w.block(coef, job)
    top = np.array([K.PAM_MAX[q] for q in qm] * 2)
    g = coef['g']
    clamped_up = clamped_down = False
    for r in range(count):
        side = rng.choice([-1, 1], size=2 * n)
        target = side * (top + 2 * rng.integers(1, 4, size=2 * n))
        d0 = -side * top
        if r % 2:
            d0 = side * (top - 2 * (top > 1))
        z0 = g @ (target - d0)
        x = np.clip(target * 1024, -32767, 32767)
        _, _, free = first_pass(coef, z0, d0)
        clamped_up |= bool((d0 + free > top).any())
        clamped_down |= bool((d0 + free < -top).any())
        w.re(coef, slot, job, 1, z0, d0, x, cap, r == count - 1, layers, 0, qm)
    assert clamped_up and clamped_down, 'edge case does not reach both edges'


def tie_block(w, rng, job, streams, count, cap):
    """Two coupled coordinates with equal G_pp and equal z: the lower one must win."""
    n = w.n
    layers = n
    qm = [1] * layers
    h = np.zeros((layers, streams), dtype=complex)
    for l in range(layers):
        h[l, l % streams] = 3000
    h[0, 2 % streams] += 1500
    h[1, 2 % streams] += 1500
    coef = fixed.chan_block(h, 0x40, qm, 0, layers, streams, n_layers=n)
    slot = w.block(coef, job)
    g = coef['g']
    for r in range(count):
        target = np.zeros(2 * n, dtype=np.int64)
        target[0] = target[1] = 2 * int(rng.integers(1, 3)) + 1
        d0 = np.full(2 * n, -1, dtype=np.int64)
        d0[2:n] = 1
        d0[n:] = 1
        target[2:] = d0[2:]
        z0 = g @ (target - d0)
        x = target * 1024
        lam, f, _ = first_pass(coef, z0, d0)
        assert f[0] == f[1] and f[0] < 0 and f[0] <= f.min(), 'tie case has no tie'
        w.re(coef, slot, job, 1, z0, d0, x, cap, r == count - 1, layers, 0, qm)


def budget_block(w, rng, job, streams, count, cap, pick_budget, snr_db):
    """256QAM REs of one job whose budget comes from their usage with the full cap."""
    n = w.n
    qm = [3] * n
    h = channel(rng, streams, n)
    points = qam_points(rng, qm, count)
    y, noise = observe(rng, h, qm, points, snr_db)
    coef = fixed.chan_block(h, noise, qm, 0, n, streams, n_layers=n)
    res = [fixed.mf_re(coef, y[r], 1, 0) for r in range(count)]
    full = [fixed.las_re(coef, z0, d0, cap, qm, 0, n)['iters'] for z0, d0, _ in res]
    budget = pick_budget([int(u) for u in np.cumsum(full)])
    w.job_budget(job, budget)
    slot = w.block(coef, job)
    for r, (z0, d0, x) in enumerate(res):
        w.re(coef, slot, job, 1, z0, d0, x, cap, r == count - 1, n, 0, qm)
    return budget


def certain_slack_block(w, rng, job, streams, cap):
    """Three REs of one job as in the budget example of the interface specification. RE 0
    searches long at the cap. RE 1 is parked with the slack left, which is two iterations
    more than it needs, and converges within it. RE 2 is parked behind it, gets the two
    iterations left once RE 1 is gone, does not converge in them and waits for RE 0."""
    n = w.n
    qm = [3] * n
    count = 64
    h = channel(rng, streams, n)
    points = qam_points(rng, qm, count)
    y, noise = observe(rng, h, qm, points, 6)
    coef = fixed.chan_block(h, noise, qm, 0, n, streams, n_layers=n)
    res = [fixed.mf_re(coef, y[r], 1, 0) for r in range(count)]
    full = [fixed.las_re(coef, z0, d0, cap, qm, 0, n) for z0, d0, _ in res]
    first = max(range(count), key=lambda r: full[r]['iters'])
    second = min((r for r in range(count) if r != first and full[r]['converged']),
                 key=lambda r: full[r]['iters'])
    need = full[second]['iters']
    third = next(r for r in range(count) if r not in (first, second) and full[r]['iters'] > 2)
    # RE 0 must still search while RE 1 converges and RE 2 uses its two iterations
    assert full[first]['iters'] >= need + 5, 'certain-slack case has no long first RE'
    w.job_budget(job, cap + need + 2)
    slot = w.block(coef, job)
    for i, r in enumerate((first, second, third)):
        z0, d0, x = res[r]
        w.re(coef, slot, job, 1, z0, d0, x, cap, i == 2, n, 0, qm)


def park_all_blocks(w, rng, streams, engines):
    """Every context of every engine parked: two jobs each park half of the contexts
    while their first REs, at the cap, wait in the engine output queues behind a
    stalled dl_soft. The oldest parked RE of each job searches the slack of 3 left
    by them without converging, and the others wait with nothing certain. The oldest
    parked RE of each job must still get its allowance."""
    n = w.n
    held = 2 if engines > 1 else 1
    park = 8 * engines
    cap = 16
    slack = 3
    budget = held * cap + slack
    # the rule that gives 0 must not decide any of the parked REs
    assert budget - held > park
    w.stim.write('Q 0\n')
    w.killable = True
    random_block(w, rng, 0, streams, 64, 0, 16)
    w.killable = False
    w.stim.write('G 0\n')
    qm = [3] * n
    jobs = (12, 13)
    count = held + park
    per_job = []
    for job in jobs:
        w.job_budget(job, budget)
        h = channel(rng, streams, n)
        points = qam_points(rng, qm, count + 16)
        y, noise = observe(rng, h, qm, points, 8)
        coef = fixed.chan_block(h, noise, qm, 0, n, streams, n_layers=n)
        slot = w.block(coef, job)
        res = [fixed.mf_re(coef, y[r], 1, 0) for r in range(count + 16)]
        # the first parked RE must not converge within the slack
        stays = [r for r in range(held, count + 16)
                 if not fixed.las_re(coef, res[r][0], res[r][1], slack, qm, 0, n)['converged']]
        assert stays, 'no RE searches past the slack'
        res[held], res[stays[0]] = res[stays[0]], res[held]
        per_job.append((job, coef, slot, res[:count]))
    order = [(j, r) for j in range(2) for r in range(held)]
    order += [(j, r) for r in range(held, count) for j in range(2)]
    for j, r in order:
        job, coef, slot, res = per_job[j]
        z0, d0, x = res[r]
        w.re(coef, slot, job, 1, z0, d0, x, cap, r == count - 1, n, 0, qm)
    w.stim.write('Y 20000\n')
    w.stim.write('K 0\n')
    w.stim.write('G 20\n')


def middle_budget(used):
    budget = used[-1] * 11 // 20
    return budget + 1 if budget in used else budget


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--size', choices=('full', 'reduced'), default='full')
    parser.add_argument('--seed', type=int, default=20261)
    parser.add_argument('--blocks', type=int, default=24)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    n = 16 if args.size == 'full' else 4
    streams = 32 if args.size == 'full' else 16
    rng = np.random.default_rng(args.seed)
    w = Writer(n, args.out)
    job = 0
    for j in range(16):
        w.job_budget(j, UNLIMITED)

    # directed blocks
    edge_block(w, rng, 1, streams, 12, 16)
    tie_block(w, rng, 2, streams, 8, 16)
    random_block(w, rng, 3, streams, 16, 1, 16, layers=n, qm=[1] * n, kind='singular')
    random_block(w, rng, 4, streams, 16, 1, 16, layers=n, qm=[0, 3] * (n // 2), snr_db=8)
    random_block(w, rng, 5, streams, 16, 1, 16, layers=n, tp=0b0101 if n == 4 else 0x0F0F, snr_db=15)
    random_block(w, rng, 6, streams, 24, 1, [1 + r % 3 for r in range(24)], layers=n, qm=[3] * n,
                 snr_db=3)
    random_block(w, rng, 7, streams, 12, 0, 16)

    # long searches, to fill an engine
    full = [3] * n
    random_block(w, rng, 9, streams, 64 if n == 16 else 24, 1, 16, layers=n, qm=full, snr_db=2)

    # budget running out in the middle of a tile, on an RE boundary, and a
    # budget of 0
    long_block = 64 if n == 16 else 24
    budget_block(w, rng, 12, streams, long_block, 6, middle_budget, 4)
    budget_block(w, rng, 13, streams, long_block, 16, lambda used: used[2 * len(used) // 3 - 1], 4)
    budget_block(w, rng, 14, streams, 12, 16, lambda used: 0, 4)

    # a job killed while its REs hold contexts and one of them waits for the
    # budget pool, with other jobs around it
    w.stim.write('A f\n')
    w.job_budget(15, 100)
    w.killable = True
    random_block(w, rng, 15, streams, 24, 1, 16, layers=n, qm=full, snr_db=2)
    w.killable = False
    random_block(w, rng, 10, streams, 8, 1, 16)

    w.drain()
    certain_slack_block(w, rng, 8, streams, 16)
    w.drain()
    park_all_blocks(w, np.random.default_rng(args.seed + 1), streams, 1 if n == 4 else 4)

    # jobs 8 and 12 to 14 start again with a budget that never runs out
    w.drain()
    for j in (8, 12, 13, 14):
        w.job_budget(j, UNLIMITED)

    # random blocks of several jobs back to back
    for b in range(args.blocks):
        if b == args.blocks // 2:
            # reset in mid-traffic: everything in flight is dropped and every
            # block slot is free again
            w.stim.write('X 5\n')
            w.slot_job = [None] * N_SLOTS
            for j in range(16):
                w.job_budget(j, UNLIMITED)
        job = 8 + b % 7
        mode = 0 if rng.random() < 0.1 else 1
        cap = int(rng.integers(1, 17))
        tp = int(rng.integers(0, 1 << n)) if rng.random() < 0.2 else 0
        random_block(w, rng, job, streams, int(rng.integers(4, 40)), mode, cap, tp=tp)

    # mmse REs back to back, to measure the soft output rate
    w.stim.write('G 0\n')
    random_block(w, rng, 11, streams, 96, 0, 16, layers=n, qm=full)

    w.stim.write('END\n')
    w.expect.write('END\n')
    assert w.cut > 0, 'no RE reaches its allowance'
    assert w.kinds['short_degraded'] > 0 and w.kinds['zero'] > 0, 'budget cases cut no RE'
    print('%d REs, %d stopped by their allowance' % (w.count, w.cut))
    print('budget: %(full)d REs with the cap, %(short_kept)d kept and %(short_degraded)d degraded '
          'below the cap, %(zero)d with allowance 0' % w.kinds)


if __name__ == '__main__':
    main()
