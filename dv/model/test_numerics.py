"""Checks of the bit-exact datapath model against its numerics rules."""

import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dlmodel import constants as K  # noqa: E402
from dlmodel import double, fixed, gen  # noqa: E402


def rayleigh_block(rng, layers, streams, q, snr_db, res, agc=4096):
    """Quantized channel, IQ and noise word, plus the float originals."""
    qm = q if isinstance(q, list) else [q] * layers
    sigma2 = 10 ** (-snr_db / 10)
    h = (rng.standard_normal((layers, streams)) + 1j * rng.standard_normal((layers, streams))) / np.sqrt(2)
    sym = np.empty((res, layers), dtype=complex)
    for l in range(layers):
        grid = np.array(K.PAM_GRID[qm[l]])
        sym[:, l] = (rng.choice(grid, res) + 1j * rng.choice(grid, res)) / np.sqrt(K.ENERGY[qm[l]])
    noise = np.sqrt(sigma2 / 2) * (rng.standard_normal((res, streams)) + 1j * rng.standard_normal((res, streams)))
    y = sym @ h + noise
    gain = agc * np.sqrt(2) / np.sqrt(layers + sigma2)
    quant = lambda v: np.clip(np.rint(gain * v.real), -32768, 32767) + 1j * np.clip(np.rint(gain * v.imag), -32768, 32767)
    return dict(h=h, y=y, sigma2=sigma2, sym=sym, qm=qm, hq=quant(h), yq=quant(y),
                noise=int(min(2 ** 32 - 1, round(gain * gain * sigma2 * 16))))


def synthetic_coef(gpp, pam_max, n_layers):
    """Diagonal G with the given per-coordinate diagonal, every coordinate searched."""
    gpp = np.array(gpp, dtype=np.int64)
    rinv = [fixed.recip(2 * int(v)) for v in gpp]
    return {'n_layers': n_layers, 'g': np.diag(gpp), 'gpp': gpp,
            'rinv_m': np.array([r[0] for r in rinv], dtype=np.int64),
            'rinv_e': np.array([r[1] for r in rinv], dtype=np.int64),
            'pam_max': np.array(pam_max, dtype=np.int64),
            'search': np.ones(len(gpp), dtype=bool)}


# Reciprocal unit

def test_recip_zero_and_negative():
    assert fixed.recip(0) == (0, 0)
    assert fixed.recip(-1) == (0, 0)
    assert fixed.recip(-(1 << 40)) == (0, 0)


def test_recip_range_and_error():
    rng = np.random.default_rng(1)
    values = [1, 2, 3, (1 << 47) - 1, 1 << 46] + [int(v) for v in rng.integers(1, 1 << 47, 2000)]
    for x in values:
        m, e = fixed.recip(x)
        assert 1 << 15 <= m < 1 << 16
        assert m * x <= (1 << e) - 1 < (m + 1) * x


def test_rounding_is_odd_symmetric():
    for v in range(-40, 41):
        for n in range(0, 4):
            assert fixed.rnd(-v, n) == -fixed.rnd(v, n)
    assert fixed.rnd(3, 1) == 2 and fixed.rnd(-3, 1) == -2 and fixed.rnd(5, 2) == 1
    arr = np.arange(-40, 41, dtype=np.int64)
    assert [fixed.rnd(int(v), 3) for v in arr] == list(fixed.rnd_array(arr, 3))


def test_rounding_long_shifts():
    values = np.array([-(1 << 62), -(1 << 44) - 3, -5, 0, 7, (1 << 44) + 1, (1 << 62) - 1], dtype=np.int64)
    for n in (0, 1, 30, 61, 62, 63, 64, 65, 70):
        assert list(fixed.rnd_array(values, n)) == [fixed.rnd(int(v), n) for v in values], n
    shifts = np.array([65, 63, 3, 64, 66, 1, 62], dtype=np.int64)
    assert list(fixed.rnd_array(values, shifts)) == [fixed.rnd(int(v), int(n)) for v, n in zip(values, shifts)]


@pytest.mark.parametrize('q', [0, 1, 2, 3])
def test_dropped_pivot_mmse_llrs_are_zero(q):
    # A 256QAM layer gets an LLR scale exponent of 47 here, so its rounding shift is 65.
    h = np.zeros((2, 4), dtype=complex)
    h[0] = [30000, -20000j, 12000, 5000]
    coef = fixed.chan_block(h, 0, [1, q], 0, 2, 4, n_layers=4)
    assert coef['dropped'][1] and coef['mu'][1] == 1
    rng = np.random.default_rng(q)
    y = rng.integers(-30000, 30000, size=(24, 4)) + 1j * rng.integers(-30000, 30000, size=(24, 4))
    z0, d0, x = fixed.mf_batch(coef, y, 0, 0)
    soft = fixed.soft_batch(coef, x, d0, z0, False, 0, 2)
    assert not soft[1].any()


# Lane

@pytest.mark.parametrize('q', [0, 1, 2, 3])
def test_lane_step_against_brute_force(q):
    rng = np.random.default_rng(10 + q)
    m = K.PAM_MAX[q]
    grid = np.array(K.PAM_GRID[q])
    for _ in range(3000):
        gpp = int(rng.integers(1, 1 << 22))
        d = int(rng.choice(grid))
        z = int(rng.integers(-40, 41) * gpp + rng.integers(-gpp, gpp + 1))
        lam, f = fixed.lane_step(z, d, gpp, fixed.recip(2 * gpp), m)
        assert lam % 2 == 0 and abs(d + lam) <= m
        assert f == lam * lam * gpp - 2 * lam * z
        best = min(int(v - d) ** 2 * gpp - 2 * int(v - d) * z for v in grid)
        assert f <= best + gpp // 256 + 1
        assert f <= 0


def test_lane_step_zero_diagonal_never_moves():
    assert fixed.lane_step(123456, 1, 0, fixed.recip(0), 15) == (0, 0)


# Search

def check_search(coef, z0, d0, res):
    """Invariant, cost and range checks on one searched RE."""
    g = coef['g']
    searched = coef['search']
    d = np.array(d0, dtype=np.int64)
    z = np.array(z0, dtype=np.int64)
    for s, lam, f in res['moves']:
        assert searched[s] and lam != 0 and f < 0
        assert f == lam * lam * int(g[s, s]) - 2 * lam * int(z[s])
        z = z - lam * g[:, s]
        d[s] += lam
        assert abs(d[s]) <= coef['pam_max'][s] and d[s] % 2 == 1
        assert np.array_equal(z, np.asarray(z0) - g @ (d - np.asarray(d0)))
        assert np.abs(z).max() < 1 << (fixed.Z_W - 1)
    assert np.array_equal(d, res['d']) and np.array_equal(z, res['z'])
    assert np.array_equal(res['d'][~searched], np.asarray(d0)[~searched])


@pytest.mark.parametrize('n_layers,streams,tp', [(16, 32, 0), (4, 16, 0), (16, 32, 0x0081), (4, 16, 0x4)])
def test_z_invariant_random(n_layers, streams, tp):
    rng = np.random.default_rng(20 + n_layers + tp)
    for trial in range(6):
        layers = n_layers if trial % 2 == 0 else n_layers - 1
        qm = [int(v) for v in rng.integers(0, 4, layers)]
        blk = rayleigh_block(rng, layers, streams, qm, float(rng.uniform(-5, 25)), 8)
        coef = fixed.chan_block(blk['hq'], blk['noise'], qm, tp, layers, streams, n_layers=n_layers)
        assert np.abs(coef['g']).max() <= 1 << 22
        for r in range(8):
            z0, d0, x = fixed.mf_re(coef, blk['yq'][r], 1, tp)
            res = fixed.las_re(coef, z0, d0, 16, qm, tp, layers)
            check_search(coef, z0, d0, res)
            assert res['iters'] <= 16
            assert res['converged'] == (res['iters'] > len(res['moves']))


def test_pure_noise_and_hot_input_stay_in_range():
    rng = np.random.default_rng(5)
    for scale_h, scale_y in [(1, 30000), (3, 20000), (20000, 30000), (30000, 30000)]:
        h = rng.integers(-scale_h, scale_h + 1, (16, 32)) + 1j * rng.integers(-scale_h, scale_h + 1, (16, 32))
        coef = fixed.chan_block(h, 1 << 20, [3] * 8 + [0] * 8, 0x0003, 16, 32)
        for _ in range(4):
            y = rng.integers(-scale_y, scale_y + 1, 32) + 1j * rng.integers(-scale_y, scale_y + 1, 32)
            z0, d0, x = fixed.mf_re(coef, y, 1, 0x0003)
            assert np.abs(x).max() <= fixed.X_MAX
            res = fixed.las_re(coef, z0, d0, 16, coef['qm'], 0x0003, 16)
            check_search(coef, z0, d0, res)


def test_clamp_both_edges_qpsk_and_256qam():
    # Orthogonal columns: layer 0 QPSK, layer 1 256QAM, so G is diagonal
    n = 4
    h = np.zeros((2, 16), dtype=complex)
    h[0, 0:8] = 2000
    h[1, 8:16] = 2000 + 1000j
    qm = [0, 3]
    coef = fixed.chan_block(h, 0, qm, 0, 2, 16, n_layers=n)
    assert not coef['singular']
    for sign in (1, -1):
        # Targets beyond the grid edges: QPSK at -3*sign, 256QAM at +21*sign (real parts)
        c = np.zeros(2 * n, dtype=np.int64)
        c[0] = -3 * sign * coef['gpp'][0]
        c[1] = 21 * sign * coef['gpp'][1]
        d0 = np.zeros(2 * n, dtype=np.int64)
        d0[[0, 1, 4, 5]] = [sign, -15 * sign, 1, 1]
        c[4] = coef['gpp'][4]
        c[5] = coef['gpp'][5]
        z0 = c - coef['g'] @ d0
        res = fixed.las_re(coef, z0, d0, 16, qm, 0, 2)
        check_search(coef, z0, d0, res)
        steps = {s: lam for s, lam, f in res['moves']}
        assert steps[1] == 30 * sign and steps[0] == -2 * sign
        assert res['d'][1] == 15 * sign and res['d'][0] == -sign
        assert res['converged']
        for p in (0, 1):
            lam, f = fixed.lane_step(int(res['z'][p]), int(res['d'][p]), int(coef['gpp'][p]),
                                     coef['rinv'][p], int(coef['pam_max'][p]))
            assert lam == 0


def test_tie_takes_lowest_index():
    coef = synthetic_coef([1000] * 8, [3] * 8, 4)
    z0 = np.array([0, 0, 4000, 0, 0, 4000, 0, 0], dtype=np.int64)
    d0 = np.full(8, -1, dtype=np.int64)
    res = fixed.las_re(coef, z0, d0, 16, [1] * 4, 0, 4)
    assert [m[0] for m in res['moves']] == [2, 5]
    assert res['moves'][0][2] == res['moves'][1][2]


def test_allowance_counts_final_pass():
    coef = synthetic_coef([1000] * 8, [3] * 8, 4)
    z0 = np.array([4000, 0, 0, 0, 0, 0, 0, 0], dtype=np.int64)
    d0 = np.full(8, -1, dtype=np.int64)
    res = fixed.las_re(coef, z0, d0, 16, [1] * 4, 0, 4)
    assert res['iters'] == 2 and res['converged'] and len(res['moves']) == 1
    res = fixed.las_re(coef, z0, d0, 1, [1] * 4, 0, 4)
    assert res['iters'] == 1 and not res['converged']
    res = fixed.las_re(coef, z0, d0, 0, [1] * 4, 0, 4)
    assert res['iters'] == 0 and not res['converged'] and np.array_equal(res['d'], d0)


# Channel block

def test_singular_block_zero_noise():
    rng = np.random.default_rng(7)
    col = rng.integers(-3000, 3000, 32) + 1j * rng.integers(-3000, 3000, 32)
    h = rng.integers(-3000, 3000, (16, 32)) + 1j * rng.integers(-3000, 3000, (16, 32))
    h[5] = col
    h[9] = col
    h[12] = 2 * col
    qm = [0, 1, 2, 3] * 4
    coef = fixed.chan_block(h, 0, qm, 0, 16, 32)
    assert coef['singular']
    assert coef['dropped'][9] and coef['dropped'][12] and not coef['dropped'][5]
    assert all(1 <= v < 1 << fixed.MU_FRAC for v in coef['mu'])
    assert np.abs(coef['a'][0]).max() <= fixed.B_MAX and np.abs(coef['a'][1]).max() <= fixed.B_MAX
    y = rng.integers(-20000, 20000, 32) + 1j * rng.integers(-20000, 20000, 32)
    z0, d0, x = fixed.mf_re(coef, y, 1, 0)
    res = fixed.las_re(coef, z0, d0, 16, qm, 0, 16)
    check_search(coef, z0, d0, res)
    for use_search in (False, True):
        llr = fixed.soft_re(coef, x, res['d'], res['z'], use_search, qm, 0, 16)
        assert [len(v) for v in llr] == [K.QM_BITS[q] for q in qm]
        assert all(np.abs(v.astype(int)).max() <= 127 for v in llr)


def pivot_ratio(coef, l):
    """D_l / M_ll of a kept pivot, from its reciprocal."""
    m, e = coef['pivot'][l]
    return (1 << e) / m / int(coef['g'][l, l])


def test_equal_columns_zero_noise_flagged():
    # Block 1 of the top case singular_zero_noise: layers 0 and 1 share one column
    qm = [1, 1, 2, 0]
    jd = gen.make_job(116, streams=8, layers=4, qm=qm, prb_count=2, symbols=1, snr_db=12, singular_blocks=(1,))
    assert jd.noise[1] == 0
    coef = fixed.chan_block(jd.h[1], 0, qm, 0, 4, 8, n_layers=4)
    assert coef['singular']
    assert coef['dropped'] == [False, True, False, False]
    assert coef['pivot'][1] == (0, 0) and int(coef['g'][1, 1]) == 1839400
    assert not fixed.chan_block(jd.h[0], jd.noise[0], qm, 0, 4, 8, n_layers=4)['singular']

    # Defined outputs of the dropped layer
    a_re, a_im = coef['a']
    assert not a_re[1].any() and not a_im[1].any() and not a_re[:, 1].any() and not a_im[:, 1].any()
    assert coef['mu'][1] == 1
    assert coef['sinr_record'][1] == (-18492) & 0xFFFF
    rng = np.random.default_rng(5)
    y = rng.integers(-20000, 20000, 8) + 1j * rng.integers(-20000, 20000, 8)
    z0, d0, x = fixed.mf_re(coef, y, 0, 0)
    assert x[1] == 0 and x[5] == 0
    llr = fixed.soft_re(coef, x, d0, z0, False, qm, 0, 4)
    assert not llr[1].any()


def test_copied_columns_always_flagged():
    rng = np.random.default_rng(21)
    for trial in range(200):
        layers = int(rng.integers(2, 17))
        streams = int(rng.integers(layers, 33))
        level = 10 ** rng.uniform(0.3, 4.2)
        h = (rng.standard_normal((layers, streams)) + 1j * rng.standard_normal((layers, streams))) * level
        h = np.clip(np.rint(h.real), -32767, 32767) + 1j * np.clip(np.rint(h.imag), -32767, 32767)
        j = int(rng.integers(1, layers))
        h[j] = h[int(rng.integers(0, j))] * (1 if trial % 2 else -1)
        qm = [int(q) for q in rng.integers(0, 4, layers)]
        coef = fixed.chan_block(h, 0, qm, 0, layers, streams)
        assert coef['dropped'] == [l == j for l in range(layers)], trial


def test_near_singular_block_not_flagged():
    # Layer 1 is layer 0 plus a small offset, so its pivot keeps about 2^-10 of its diagonal
    rng = np.random.default_rng(31)
    h = rng.integers(-3000, 3000, (4, 16)) + 1j * rng.integers(-3000, 3000, (4, 16))
    h[1] = h[0] + rng.integers(-100, 100, 16) + 1j * rng.integers(-100, 100, 16)
    qm = [0, 0, 1, 1]
    coef = fixed.chan_block(h, 0, qm, 0, 4, 16, n_layers=4)
    assert not coef['singular']
    assert 2 ** -11 < pivot_ratio(coef, 1) < 2 ** -9

    # Without noise the MMSE estimate still slices to the sent symbols
    bits = rng.integers(0, 2, (48, 12))
    sent = np.zeros((48, 4), dtype=complex)
    for l, q in enumerate(qm):
        for r in range(48):
            re, im = nr_value(list(bits[r, :K.QM_BITS[q]]))
            sent[r, l] = re + 1j * im
    scale = np.array([1 / np.sqrt(K.ENERGY[q]) for q in qm])
    y = (sent * scale) @ h
    y = np.rint(y.real) + 1j * np.rint(y.imag)
    z0, d0, x = fixed.mf_batch(coef, y, 1, 0)
    assert np.array_equal(d0[:, :4], sent.real.astype(np.int64))
    assert np.array_equal(d0[:, 4:], sent.imag.astype(np.int64))


def combined_layer_blocks(seed, trials):
    """Zero noise, the last layer an exact integer combination of 2 to 5 earlier layers, which are
    nearly parallel to the first of them by an offset of 10^-3.5 to 10^0.5 of the level."""
    rng = np.random.default_rng(seed)
    for _ in range(trials):
        layers = int(rng.integers(3, 17))
        streams = int(rng.integers(layers, 33))
        level = 10 ** rng.uniform(1.5, 3.8)
        h = (rng.standard_normal((layers, streams)) + 1j * rng.standard_normal((layers, streams))) * level / np.sqrt(2)
        parts = sorted(int(v) for v in rng.choice(layers - 1, int(rng.integers(2, min(5, layers - 1) + 1)),
                                                 replace=False))
        offset = 10 ** rng.uniform(-3.5, 0.5)
        for k in parts[1:]:
            h[k] = h[parts[0]] * rng.uniform(-2, 2) + offset * level * (rng.standard_normal(streams) +
                                                                      1j * rng.standard_normal(streams))
        h = np.clip(np.rint(h.real), -32767, 32767) + 1j * np.clip(np.rint(h.imag), -32767, 32767)
        weights = rng.integers(-2, 3, len(parts))
        weights[weights == 0] = 1
        h[layers - 1] = sum(int(w) * h[k] for w, k in zip(weights, parts))
        if np.abs(h[layers - 1].real).max() > 32767 or np.abs(h[layers - 1].imag).max() > 32767:
            continue
        qm = [int(q) for q in rng.integers(0, 4, layers)]
        yield parts, fixed.chan_block(h, 0, qm, 0, layers, streams)


def test_combined_layers_flag():
    # A dependent layer escapes the flag only when a layer it is built from lost more than 4 bits
    # itself, and then keeps a pivot below 2^-6 of its diagonal, as the numerics state
    flagged = unflagged = 0
    for parts, coef in combined_layer_blocks(11, 200):
        if coef['singular']:
            flagged += 1
            continue
        unflagged += 1
        last = coef['layers'] - 1
        assert min(pivot_ratio(coef, k) for k in parts) < 2 ** -4
        assert 2 ** -12 < pivot_ratio(coef, last) < 2 ** -6
    assert flagged > 150 and unflagged >= 3


def test_zero_channel_and_unused_layers():
    coef = fixed.chan_block(np.zeros((3, 8)), 160, [1, 1, 1], 0, 3, 8, n_layers=4)
    assert list(coef['sinr_record'][3:]) == [0]
    assert coef['gpp'][3] == 0 and coef['gpp'][7] == 0
    z0, d0, x = fixed.mf_re(coef, np.full(8, 1000 + 1000j), 1, 0)
    assert d0[3] == 0 and d0[7] == 0 and not x.any()
    res = fixed.las_re(coef, z0, d0, 16, [1] * 3, 0, 3)
    assert res['iters'] == 1 and res['converged']


# Labels and LLR signs

def nr_value(bits):
    """TS 38.211 5.1 modulation of one symbol, unnormalized (real, imag)."""
    b = [1 - 2 * v for v in bits]
    if len(bits) == 2:
        return b[0], b[1]
    if len(bits) == 4:
        return b[0] * (2 - b[2]), b[1] * (2 - b[3])
    if len(bits) == 6:
        return b[0] * (4 - b[2] * (2 - b[4])), b[1] * (4 - b[3] * (2 - b[5]))
    return (b[0] * (8 - b[2] * (4 - b[4] * (2 - b[6]))), b[1] * (8 - b[3] * (4 - b[5] * (2 - b[7]))))


@pytest.mark.parametrize('q', [0, 1, 2, 3])
def test_labels_match_nr(q):
    nbits = K.QM_BITS[q]
    for label in range(1 << nbits):
        bits = [(label >> (nbits - 1 - i)) & 1 for i in range(nbits)]
        re, im = nr_value(bits)
        assert K.label_of(q, re) == tuple(bits[0::2])
        assert K.label_of(q, im) == tuple(bits[1::2])


@pytest.mark.parametrize('q', [0, 1, 2, 3])
def test_llr_signs_follow_nr_labels(q):
    """Noiseless REs over every symbol of the constellation, both LLR kinds."""
    rng = np.random.default_rng(30 + q)
    nbits = K.QM_BITS[q]
    layers, streams = 4, 16
    h = (rng.standard_normal((layers, streams)) + 1j * rng.standard_normal((layers, streams))) / np.sqrt(2)
    gain = 2000
    hq = np.rint(gain * h.real) + 1j * np.rint(gain * h.imag)
    coef = fixed.chan_block(hq, 16, [q] * layers, 0, layers, streams, n_layers=4)
    for label in range(1 << nbits):
        bits = [(label >> (nbits - 1 - i)) & 1 for i in range(nbits)]
        re, im = nr_value(bits)
        sym = np.full(layers, (re + 1j * im) / np.sqrt(K.ENERGY[q]))
        y = gain * (sym @ h)
        yq = np.rint(y.real) + 1j * np.rint(y.imag)
        z0, d0, x = fixed.mf_re(coef, yq, 1, 0)
        res = fixed.las_re(coef, z0, d0, 16, [q] * layers, 0, layers)
        for use_search in (False, True):
            llr = fixed.soft_re(coef, x, res['d'], res['z'], use_search, [q] * layers, 0, layers)
            for l in range(layers):
                assert list(np.sign(llr[l].astype(int))) == [1 - 2 * b for b in bits]


# Fixed against double

def test_fixed_matches_double_at_high_snr():
    rng = np.random.default_rng(40)
    for q in (1, 2):
        blk = rayleigh_block(rng, 16, 32, q, 30.0, 48)
        qm = blk['qm']
        fc = fixed.chan_block(blk['hq'], blk['noise'], qm, 0, 16, 32)
        dc = double.chan_block(blk['h'], blk['sigma2'], qm, 0, 16, 32)
        sinr = fc['sinr_record'].view(np.int16) / 256
        assert np.abs(sinr - dc['sinr_db']).max() < 0.1
        z0, d0, x = fixed.mf_batch(fc, blk['yq'], 1, 0)
        zd, dd, xd = double.mf_batch(dc, blk['y'], 1, 0)
        assert np.abs(x / 1024 - xd).max() < 0.01
        d, z, iters, conv, _ = fixed.las_batch(fc, z0, d0, 16)
        d2, z2, iters2, conv2 = double.las_batch(dc, zd, dd, 16)
        assert np.array_equal(d, d2)
        truth = np.concatenate([blk['sym'].real, blk['sym'].imag], axis=1) * np.sqrt(K.ENERGY[q])
        assert np.array_equal(d, np.rint(truth))
        llr = fixed.soft_batch(fc, x, d, z, True)
        llr2 = double.soft_batch(dc, xd, d2, z2, True)
        for a, b in zip(llr, llr2):
            assert np.array_equal(np.sign(a.astype(int)), np.sign(b))


def test_fixed_matches_double_16x4():
    rng = np.random.default_rng(41)
    for q in (1, 2, 3, [0, 1, 2, 3]):
        blk = rayleigh_block(rng, 4, 16, q, 30.0, 48)
        qm = blk['qm']
        fc = fixed.chan_block(blk['hq'], blk['noise'], qm, 0, 4, 16)

        # the double model takes log10 of the zero SINR of unused layers before masking it
        with np.errstate(divide='ignore'):
            dc = double.chan_block(blk['h'], blk['sigma2'], qm, 0, 4, 16)
        sinr = fc['sinr_record'].view(np.int16)[:4] / 256
        assert np.abs(sinr - dc['sinr_db'][:4]).max() < 0.1
        z0, d0, x = fixed.mf_batch(fc, blk['yq'], 1, 0)
        zd, dd, xd = double.mf_batch(dc, blk['y'], 1, 0)
        assert np.abs(x / 1024 - xd).max() < 0.01
        d, z, iters, conv, _ = fixed.las_batch(fc, z0, d0, 16)
        d2, z2, iters2, conv2 = double.las_batch(dc, zd, dd, 16)
        assert np.array_equal(d, d2)
        scale = np.sqrt([K.ENERGY[v] for v in qm])
        truth = np.concatenate([blk['sym'].real * scale, blk['sym'].imag * scale], axis=1)
        assert np.array_equal(np.concatenate([d[:, :4], d[:, 16:20]], axis=1), np.rint(truth))
        llr = fixed.soft_batch(fc, x, d, z, True)
        llr2 = double.soft_batch(dc, xd, d2, z2, True)
        for a, b in zip(llr, llr2):
            assert np.array_equal(np.sign(a.astype(int)), np.sign(b))


def test_mixed_orders_with_power_spread_track_double():
    """Weak 256QAM layers next to strong QPSK ones, 20 dB spread, at high SNR."""
    rng = np.random.default_rng(50)
    layers, streams, res = 16, 32, 24
    mismatch = total = 0
    for _ in range(4):
        qm = [int(v) for v in rng.integers(0, 4, layers)]
        power = 10 ** (-rng.uniform(0, 20, layers) / 20)
        h = (rng.standard_normal((layers, streams)) + 1j * rng.standard_normal((layers, streams))) / np.sqrt(2)
        h *= power[:, None]
        sigma2 = 10 ** -3.5
        sym = np.stack([(rng.choice(K.PAM_GRID[q], res) + 1j * rng.choice(K.PAM_GRID[q], res))
                        / np.sqrt(K.ENERGY[q]) for q in qm], axis=1)
        y = sym @ h + np.sqrt(sigma2 / 2) * (rng.standard_normal((res, streams)) + 1j * rng.standard_normal((res, streams)))
        gain = 4096 * np.sqrt(2) / np.sqrt(np.sum(power ** 2) + sigma2)
        quant = lambda v: np.rint(gain * v.real) + 1j * np.rint(gain * v.imag)
        fc = fixed.chan_block(quant(h), int(round(gain * gain * sigma2 * 16)), qm, 0, layers, streams)
        dc = double.chan_block(quant(h) / gain, sigma2, qm, 0, layers, streams)
        z0, d0, x = fixed.mf_batch(fc, quant(y), 1, 0)
        zd, dd, xd = double.mf_batch(dc, quant(y) / gain, 1, 0)
        assert np.abs(x).max() < fixed.X_MAX
        assert np.sqrt(np.mean((x / 1024 - xd) ** 2)) < 0.05
        d, z, iters, conv, _ = fixed.las_batch(fc, z0, d0, 16)
        d2, z2, iters2, conv2 = double.las_batch(dc, zd, dd, 16)
        mismatch += (d != d2).sum()
        total += d.size
    assert mismatch <= total // 500


def test_search_with_transform_precoded_layers_beats_mmse():
    """Searched layers gain over MMSE when the transform-precoded layers are cancelled at x_T."""
    rng = np.random.default_rng(60)
    layers, streams, res, tp = 16, 32, 48, 0x000F
    errors = {0: 0, 1: 0}
    for _ in range(3):
        h = (rng.standard_normal((layers, streams)) + 1j * rng.standard_normal((layers, streams))) / np.sqrt(2)
        sigma2 = 10 ** 0.1
        sym = (rng.choice(K.PAM_GRID[1], (res, layers)) + 1j * rng.choice(K.PAM_GRID[1], (res, layers))) / np.sqrt(10)
        sym[:, :4] = (rng.standard_normal((res, 4)) + 1j * rng.standard_normal((res, 4))) / np.sqrt(2)
        y = sym @ h + np.sqrt(sigma2 / 2) * (rng.standard_normal((res, streams)) + 1j * rng.standard_normal((res, streams)))
        gain = 4096 * np.sqrt(2) / np.sqrt(layers + sigma2)
        quant = lambda v: np.rint(gain * v.real) + 1j * np.rint(gain * v.imag)
        coef = fixed.chan_block(quant(h), int(round(gain * gain * sigma2 * 16)), [1] * layers, tp, layers, streams)
        truth = np.concatenate([sym.real, sym.imag], axis=1) * np.sqrt(10)
        for mode in (0, 1):
            z0, d0, x = fixed.mf_batch(coef, quant(y), mode, tp)
            if mode:
                d, z, iters, conv, _ = fixed.las_batch(coef, z0, d0, 16)
            else:
                d = np.clip(2 * (x >> 11) + 1, -3, 3)
            searched = coef['search']
            errors[mode] += (d[:, searched] != truth[:, searched]).sum()
    assert 0 < errors[1] < errors[0]
