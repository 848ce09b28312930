"""Bit labels and MMSE LLR signs of the model against py3gpp NR modulation and demodulation."""

import itertools
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dlmodel import constants as K  # noqa: E402
from dlmodel import fixed, gen  # noqa: E402

from py3gpp.nrSymbolDemodulate import nrSymbolDemodulate  # noqa: E402
from py3gpp.nrSymbolModulate import nrSymbolModulate  # noqa: E402

NAMES = ('QPSK', '16QAM', '64QAM', '256QAM')

# py3gpp 0.6.0 demodulates only BPSK, QPSK and 16QAM. 64QAM and 256QAM are checked
# against the nearest point of its modulation table instead.
DEMOD = ('QPSK', '16QAM')


def all_patterns(q):
    bits = K.QM_BITS[q]
    return np.array(list(itertools.product((0, 1), repeat=bits)), dtype=np.int64)


def nr_points(q, patterns):
    return nrSymbolModulate(patterns.reshape(-1), NAMES[q]) * np.sqrt(K.ENERGY[q])


@pytest.mark.parametrize('q', range(4))
def test_labels_match_nr_modulation(q):
    patterns = all_patterns(q)
    points = nr_points(q, patterns)
    for bits, point in zip(patterns, points):
        re, im = int(round(point.real)), int(round(point.imag))
        assert abs(point.real - re) < 1e-9 and abs(point.imag - im) < 1e-9
        assert K.label_of(q, re) == tuple(bits[0::2])
        assert K.label_of(q, im) == tuple(bits[1::2])
        assert K.pam_value(list(bits[0::2])) == re and K.pam_value(list(bits[1::2])) == im

    # the generator maps bits the same way
    ours = gen.nr_modulate(patterns, K.QM_BITS[q]) * np.sqrt(K.ENERGY[q])
    assert np.allclose(ours, points)


def nearest_bits(q, symbols):
    patterns = all_patterns(q)
    table = nr_points(q, patterns) / np.sqrt(K.ENERGY[q])
    index = np.argmin(np.abs(symbols[:, None] - table[None, :]), axis=1)
    return patterns[index]


def mmse_run(seed, snr_db, noiseless):
    """Model MMSE LLRs, unbiased estimates and sent bits of one 16x4 block of 48 REs."""
    qm = [0, 1, 2, 3]
    jd = gen.make_job(seed, streams=16, layers=4, qm=qm, prb_count=1, symbols=4, snr_db=snr_db)
    h = (jd.h[0].real.astype(np.int64), jd.h[0].imag.astype(np.int64))
    if noiseless:
        y = np.rint(jd.x[:, :12, :].reshape(-1, 4) @ jd.h[0].astype(complex))
        noise = 0
    else:
        y = jd.y[0].reshape(-1, 16)
        noise = jd.noise[0]
    coef = fixed.chan_block(h, noise, qm, 0, 4, 16, n_layers=4)
    yq = (np.real(y).astype(np.int64), np.imag(y).astype(np.int64))
    _, d0, x = fixed.mf_batch(coef, yq, 0, 0)
    llr = fixed.soft_batch(coef, x, d0, np.zeros_like(d0), False, 0, 4)
    estimates = []
    for l in range(4):
        m, e = coef['inv_mu'][l]
        u = [fixed.sat_array(fixed.rnd_array(x[:, p] * m, e - fixed.MU_FRAC), fixed.X_MAX) for p in (l, 4 + l)]
        estimates.append((u[0] + 1j * u[1]) / 2 ** fixed.X_FRAC / np.sqrt(K.ENERGY[qm[l]]))
    sent = [jd.bits[l][:, :12, :].reshape(48, -1) for l in range(4)]
    return qm, llr, estimates, sent


@pytest.mark.parametrize('seed', [1, 2])
def test_mmse_llr_signs_noiseless(seed):
    qm, llr, estimates, sent = mmse_run(seed, 30, noiseless=True)
    for l, q in enumerate(qm):
        signs = llr[l] < 0
        assert np.all(llr[l] != 0)
        assert np.array_equal(signs.astype(int), sent[l])
        if NAMES[q] in DEMOD:
            truth = gen.nr_modulate(sent[l], K.QM_BITS[q])
            hard = nrSymbolDemodulate(truth, NAMES[q], DecisionType='hard').reshape(48, -1)
            assert np.array_equal(hard, sent[l])


@pytest.mark.parametrize('seed', [3, 4])
def test_mmse_llr_signs_mild_noise(seed):
    qm, llr, estimates, sent = mmse_run(seed, 22, noiseless=False)
    checked = 0
    for l, q in enumerate(qm):
        u = estimates[l]
        if NAMES[q] in DEMOD:
            soft = nrSymbolDemodulate(u, NAMES[q], nVar=0.1).reshape(48, -1)
            reference = (soft < 0).astype(int)
            clear = np.abs(soft) > 1e-3
        else:
            reference = nearest_bits(q, u)
            # skip estimates within 1e-3 of a decision boundary of either coordinate
            step = 1 / np.sqrt(K.ENERGY[q])
            parts = np.stack([u.real, u.imag], axis=1) / step
            margin = np.abs(parts - 2 * np.round(parts / 2)).min(axis=1) * step
            clear = np.repeat((margin > 1e-3)[:, None], K.QM_BITS[q], axis=1)
        model = llr[l].astype(int)
        use = clear & (model != 0)
        assert np.array_equal((model[use] < 0).astype(int), reference[use])
        checked += use.sum()
        # most bits are also right at this SNR
        assert np.mean((model < 0) == sent[l]) > 0.8
    assert checked > 0.9 * 48 * sum(K.QM_BITS[q] for q in qm)
