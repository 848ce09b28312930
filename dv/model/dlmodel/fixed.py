"""Bit-exact model of the detection datapath (dl_chan, dl_mf, dl_las, dl_soft)."""

import numpy as np

from . import constants as K

# Word widths
GZ_W = 24           # G, signed; |G| <= 2^22 after the block shift
G_BITS = 22
Z_W = 34            # z0 and z, signed; never saturates
C_MAX = (1 << 30) - 1
D_W = 5
X_W = 16            # x and the unbiased estimate, Q5.10
X_FRAC = 10
X_MAX = (1 << 15) - 1
CT_FRAC = 10        # normalized matched filter c~ for the A product, Q5.10
CT_MAX = (1 << 15) - 1
C_EXP_HEAD = 4
B_BITS = 15
B_MAX = (1 << 15) - 1
HS_BITS = 15
HS_MAX = (1 << 15) - 1
NOISE_FRAC = 4
LAMBDA_FRAC = 8
LAMBDA_MAX = (1 << 38) - 1
A_SPAN = 20
A_MAX = (1 << 47) - 1
U_MAX = (1 << 32) - 1
L_FRAC = 18
L_MAX = (1 << 25) - 1
V_SHIFT = 9           # V = D^-1 Linv keeps 33 bits
PIVOT_DROP = 12
MU_FRAC = 24
MU_MAX = (1 << 24) - 1
SIGMA2_MAX = (1 << 47) - 1
RECIP_BITS = 16
LLR_FRAC = 2        # one LSB is 1/4 in natural-log units
LLR_MAX = 127
WIDE_SHIFT = 62     # longest shift rnd_array takes on int64


# Rounding and saturation

def rnd(v, n):
    """Round v / 2^n to nearest, ties away from zero; n <= 0 is an exact left shift."""
    if n <= 0:
        return v << -n
    return (v + (1 << (n - 1)) - (1 if v < 0 else 0)) >> n


def rnd_array(v, n):
    """rnd() on int64 arrays; n is a scalar or an array of shifts (0 passes v through)."""
    v = np.asarray(v, dtype=np.int64)
    n = np.asarray(n, dtype=np.int64)
    if n.ndim == 0 and int(n) <= 0:
        return v << -int(n)
    pos = np.clip(n, 1, WIDE_SHIFT)
    half = np.left_shift(np.int64(1), pos - 1)
    out = np.where(n > 0, (v + half - (v < 0)) >> pos, v << np.maximum(-n, 0))

    # int64 cannot hold the rounding constant of a longer shift (an LLR scale exponent can
    # reach 47, so e_L + 18 = 65), so those few entries are rounded on Python integers.
    if np.any(n > WIDE_SHIFT):
        values, shifts = np.broadcast_arrays(v, n)
        wide = shifts > WIDE_SHIFT
        out[wide] = [rnd(int(a), int(k)) for a, k in zip(values[wide], shifts[wide])]
    return out


def sat(v, limit):
    return max(-limit, min(limit, v))


def sat_array(v, limit):
    return np.clip(v, -limit, limit)


def rescale_sat(v, n, limit):
    """sat(rnd(v, n), limit) without int64 overflow on large left shifts."""
    n = np.asarray(n, dtype=np.int64)
    left = np.maximum(-n, 0)
    clipped = np.clip(v, -(limit >> left) - 1, (limit >> left) + 1)
    return sat_array(np.where(n < 0, clipped << left, rnd_array(v, n)), limit)


def bitlen(v):
    return int(v).bit_length()


# Reciprocal unit

def recip(x):
    """1/x as (m, e) with 1/x ~ m * 2^-e and 2^15 <= m < 2^16; (0, 0) for x <= 0."""
    x = int(x)
    if x <= 0:
        return (0, 0)
    e = x.bit_length() + RECIP_BITS - 1
    return (((1 << e) - 1) // x, e)


def log2q(v):
    """log2(v) in units of 2^-12 for v >= 1, from the 256-entry table."""
    n = bitlen(v) - 1
    index = ((v << 8) >> n) & 255
    return (n << K.LOG2_FRAC) + K.LOG2_TABLE[index]


# Complex helpers on (re, im) integer pairs

def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def cmulc(a, b):
    """conj(a) * b"""
    return (a[0] * b[0] + a[1] * b[1], a[0] * b[1] - a[1] * b[0])


def _as_iq(h):
    if isinstance(h, tuple):
        return np.asarray(h[0], dtype=np.int64), np.asarray(h[1], dtype=np.int64)
    h = np.asarray(h)
    return np.rint(h.real).astype(np.int64), np.rint(h.imag).astype(np.int64)


def search_mask(tp_mask, layers, n_layers):
    """True for the real coordinates the search may move."""
    lanes = [l < layers and not (tp_mask >> l) & 1 for l in range(n_layers)]
    return np.array(lanes + lanes, dtype=bool)


# dl_chan

def chan_block(h, noise_word, qm, tp_mask, layers, streams, n_layers=16):
    """Per channel block coefficients. h is complex [layers][streams] or a (re, im) pair of int arrays."""
    n = n_layers
    hi, hq = _as_iq(h)
    hi = hi[:layers, :streams]
    hq = hq[:layers, :streams]
    qm = [int(q) for q in qm[:layers]] + [0] * (n - layers)
    noise_word = int(noise_word)

    # Column scaling, each column normalized to 16 bits
    scale = np.array([K.COL_SCALE[q] for q in qm[:layers]], dtype=np.int64)[:, None]
    peak = np.maximum(np.abs(hi).max(axis=1, initial=0), np.abs(hq).max(axis=1, initial=0))
    col_shift = np.array([bitlen(int(v)) - HS_BITS for v in peak * scale[:, 0]], dtype=np.int64)
    hs_i = sat_array(rnd_array(hi * scale, col_shift[:, None]), HS_MAX)
    hs_q = sat_array(rnd_array(hq * scale, col_shift[:, None]), HS_MAX)

    # Gram, exact, then one block exponent for every entry
    gram_re = hs_i @ hs_i.T + hs_q @ hs_q.T
    gram_im = hs_i @ hs_q.T - hs_q @ hs_i.T
    level = [bitlen(int(gram_re[l, l])) + 2 * int(col_shift[l]) - 2 * K.COL_SCALE_FRAC
             for l in range(layers) if gram_re[l, l] > 0]
    shift = max(level) - G_BITS if level else 0
    entry_shift = 2 * K.COL_SCALE_FRAC - col_shift[:, None] - col_shift[None, :] + shift
    g_re = rnd_array(gram_re, entry_shift)
    g_im = rnd_array(gram_im, entry_shift)
    gc_re = np.zeros((n, n), dtype=np.int64)
    gc_im = np.zeros((n, n), dtype=np.int64)
    gc_re[:layers, :layers] = g_re
    gc_im[:layers, :layers] = g_im
    g = np.block([[gc_re, -gc_im], [gc_im, gc_re]])
    gpp = np.concatenate([np.diag(gc_re), np.diag(gc_re)])

    # Regularizer and noise in G units
    lam = [0] * n
    for l in range(layers):
        lam[l] = min(LAMBDA_MAX, rnd(noise_word * K.COL_POWER[qm[l]],
                                     K.COL_POWER_FRAC + NOISE_FRAC - LAMBDA_FRAC + shift))
    sigma2 = max(1, min(SIGMA2_MAX, rnd(noise_word, NOISE_FRAC + shift)))

    # LDL^H of M = G + Lambda
    mat = [[(int(g_re[i, j]), int(g_im[i, j])) for j in range(layers)] for i in range(layers)]
    for l in range(layers):
        mat[l][l] = (mat[l][l][0] + rnd(lam[l], LAMBDA_FRAC), 0)
    u = [[(0, 0)] * layers for _ in range(layers)]
    lf = [[(0, 0)] * layers for _ in range(layers)]
    pivot = [(0, 0)] * layers
    dropped = [False] * layers
    for j in range(layers):
        for i in range(j, layers):
            acc_re = acc_im = 0
            for k in range(j):
                t = cmul(u[i][k], (lf[j][k][0], -lf[j][k][1]))
                acc_re += t[0]
                acc_im += t[1]
            u[i][j] = (sat(mat[i][j][0] - rnd(acc_re, L_FRAC), U_MAX),
                       sat(mat[i][j][1] - rnd(acc_im, L_FRAC), U_MAX))
        dj = u[j][j][0]
        dropped[j] = dj <= (mat[j][j][0] >> PIVOT_DROP)
        pivot[j] = (0, 0) if dropped[j] else recip(dj)
        m, e = pivot[j]
        for i in range(j + 1, layers):
            lf[i][j] = (sat(rnd(u[i][j][0] * m, e - L_FRAC), L_MAX),
                        sat(rnd(u[i][j][1] * m, e - L_FRAC), L_MAX))

    # Inverse of the unit triangle
    linv = [[(0, 0)] * layers for _ in range(layers)]
    for j in range(layers):
        linv[j][j] = (1 << L_FRAC, 0)
        for i in range(j + 1, layers):
            acc_re = acc_im = 0
            for k in range(j, i):
                t = cmul(lf[i][k], linv[k][j])
                acc_re += t[0]
                acc_im += t[1]
            linv[i][j] = (sat(-rnd(acc_re, L_FRAC), L_MAX), sat(-rnd(acc_im, L_FRAC), L_MAX))

    # V = D^-1 Linv, rows scaled by their pivot reciprocal and rounded by V_SHIFT
    vs = [[(0, 0)] * layers for _ in range(layers)]
    for k in range(layers):
        mk = pivot[k][0]
        vs[k][k] = (mk << (L_FRAC - V_SHIFT), 0)
        for j in range(k):
            vs[k][j] = (rnd(linv[k][j][0] * mk, V_SHIFT), rnd(linv[k][j][1] * mk, V_SHIFT))

    # A = Linv^H V in units of 2^-a_frac, upper triangle from its terms, the
    # lower one mirrored
    kept = [pivot[k][1] for k in range(layers) if not dropped[k]]
    a_frac = min(max(kept), min(kept) + A_SPAN) + 2 if kept else 0
    a = [[(0, 0)] * layers for _ in range(layers)]
    for l in range(layers):
        for m_ in range(l, layers):
            acc_re = acc_im = 0
            for k in range(m_, layers):
                if dropped[k]:
                    continue
                t = cmulc(linv[k][l], vs[k][m_])
                term_shift = 2 * L_FRAC - V_SHIFT + pivot[k][1] - a_frac
                acc_re += rnd(t[0], term_shift)
                acc_im += rnd(t[1], term_shift)
            if m_ == l:
                acc_im = 0
            a[l][m_] = (sat(acc_re, A_MAX), sat(acc_im, A_MAX))
            a[m_][l] = (a[l][m_][0], -a[l][m_][1])

    # Bias, SINR and LLR scales per layer
    mu = [0] * n
    inv_mu = [(0, 0)] * n
    llr_scale = [(0, 0)] * n
    sinr_record = np.zeros(n, dtype=np.uint16)
    for l in range(layers):
        if dropped[l]:
            nu = MU_MAX
        else:
            nu = max(1, min(MU_MAX, rnd(lam[l] * a[l][l][0], a_frac + LAMBDA_FRAC - MU_FRAC)))
        mu[l] = (1 << MU_FRAC) - nu
        inv_mu[l] = recip(mu[l])
        m1, e1 = recip(nu)
        prod = mu[l] * m1 * K.COL_POWER[qm[l]]
        nb = prod.bit_length()
        ls_m = rnd(prod, nb - 16)
        ls_e = e1 + K.COL_POWER_FRAC - (nb - 16)
        if ls_m == 1 << 16:
            ls_m, ls_e = 1 << 15, ls_e - 1
        llr_scale[l] = (ls_m, ls_e)
        db = rnd((log2q(mu[l]) - log2q(nu)) * K.DB_PER_LOG2, 16)
        sinr_record[l] = db & 0xFFFF

    # A as stored for dl_mf: columns scaled by 2^c_exp, rows normalized to 16 bits
    c_exp = [0] * n
    for m_ in range(layers):
        reach = sum((abs(int(gc_re[m_, q])) + abs(int(gc_im[m_, q]))) * K.PAM_MAX[qm[q]]
                    for q in range(layers))
        c_exp[m_] = max(0, bitlen(reach) - C_EXP_HEAD)
    a_re = np.zeros((n, n), dtype=np.int64)
    a_im = np.zeros((n, n), dtype=np.int64)
    x_shift = [0] * n
    for l in range(layers):
        row = [(a[l][m_][0] << c_exp[m_], a[l][m_][1] << c_exp[m_]) for m_ in range(layers)]
        peak = max(max(abs(v[0]), abs(v[1])) for v in row)
        row_shift = peak.bit_length() - B_BITS
        for m_ in range(layers):
            a_re[l, m_] = sat(rnd(row[m_][0], row_shift), B_MAX)
            a_im[l, m_] = sat(rnd(row[m_][1], row_shift), B_MAX)
        x_shift[l] = a_frac + CT_FRAC - X_FRAC - row_shift

    # Search lanes
    rinv = [recip(2 * int(gpp[p])) for p in range(2 * n)]
    hs_re = np.zeros((n, streams), dtype=np.int64)
    hs_im = np.zeros((n, streams), dtype=np.int64)
    hs_re[:layers] = hs_i
    hs_im[:layers] = hs_q

    return {
        'n_layers': n, 'layers': layers, 'streams': streams, 'qm': qm, 'tp_mask': int(tp_mask),
        'shift': shift, 'col_shift': col_shift,
        'c_shift': np.concatenate([K.COL_SCALE_FRAC - col_shift + shift,
                                   np.zeros(n - layers, dtype=np.int64)]),
        'hs': (hs_re, hs_im), 'g': g, 'gpp': gpp,
        'rinv': rinv, 'rinv_m': np.array([r[0] for r in rinv], dtype=np.int64),
        'rinv_e': np.array([r[1] for r in rinv], dtype=np.int64),
        'lam': lam, 'sigma2': sigma2, 'inv_sigma2': recip(sigma2),
        'pivot': pivot, 'dropped': dropped, 'a_frac': a_frac,
        'a': (a_re, a_im), 'a_xshift': np.array(x_shift, dtype=np.int64),
        'c_exp': np.array(c_exp, dtype=np.int64),
        'mu': mu, 'inv_mu': inv_mu, 'llr_scale': llr_scale,
        'sinr_record': sinr_record,
        'singular': any(dropped),
        'l_peak': max((max(abs(v[0]), abs(v[1])) for row in lf for v in row), default=0),
        'w_peak': max((max(abs(linv[i][j][0]), abs(linv[i][j][1])) for i in range(layers) for j in range(i)),
                      default=0),
        'pam_max': np.array([K.PAM_MAX[q] for q in qm] * 2, dtype=np.int64),
        'search': search_mask(int(tp_mask), layers, n),
    }


# dl_mf

def mf_batch(coef, y, mode, tp_mask):
    """Matched filter, MMSE estimate, slice and z0 for a batch of REs y[re][stream] (complex or pair)."""
    n = coef['n_layers']
    layers = coef['layers']
    streams = coef['streams']
    yi, yq = _as_iq(y)
    yi = np.atleast_2d(yi)[:, :streams]
    yq = np.atleast_2d(yq)[:, :streams]
    hs_re, hs_im = coef['hs']

    c_re = rescale_sat(yi @ hs_re.T + yq @ hs_im.T, coef['c_shift'], C_MAX)
    c_im = rescale_sat(yq @ hs_re.T - yi @ hs_im.T, coef['c_shift'], C_MAX)
    c = np.concatenate([c_re, c_im], axis=1)

    # MMSE estimate in grid units, Q5.10
    ct_re = sat_array(rnd_array(c[:, :n] << CT_FRAC, coef['c_exp']), CT_MAX)
    ct_im = sat_array(rnd_array(c[:, n:] << CT_FRAC, coef['c_exp']), CT_MAX)
    a_re, a_im = coef['a']
    x_re = sat_array(rnd_array(ct_re @ a_re.T - ct_im @ a_im.T, coef['a_xshift']), X_MAX)
    x_im = sat_array(rnd_array(ct_re @ a_im.T + ct_im @ a_re.T, coef['a_xshift']), X_MAX)
    x = np.concatenate([x_re, x_im], axis=1)

    # Slice searched coordinates to the nearest odd grid point
    searched = search_mask(tp_mask, layers, n)
    pam_max = coef['pam_max']
    d0 = np.clip(2 * (x >> (X_FRAC + 1)) + 1, -pam_max, pam_max)
    d0 = np.where(searched, d0, 0)

    z0 = c - d0 @ coef['g'].T
    if mode == 1:
        tp = np.array([l < layers and (tp_mask >> l) & 1 for l in range(n)] * 2, dtype=bool)
        if tp.any():
            z0 = z0 - rnd_array(np.where(tp, x, 0) @ coef['g'].T, X_FRAC)
    return z0, d0, x


def mf_re(coef, y, mode, tp_mask):
    if isinstance(y, tuple):
        y = (np.asarray(y[0])[None, :], np.asarray(y[1])[None, :])
    else:
        y = np.asarray(y)[None, :]
    z0, d0, x = mf_batch(coef, y, mode, tp_mask)
    return z0[0], d0[0], x[0]


# dl_las

def lane_step(z_p, d_p, gpp, rinv, m):
    """One lane: step, edge clamp and exact cost change. m is the largest grid value M-1."""
    rm, re = rinv
    lam = 2 * rnd(z_p * rm, re) if re else 0
    if d_p + lam > m:
        lam = m - d_p
    elif d_p + lam < -m:
        lam = -m - d_p
    return lam, lam * lam * gpp - 2 * lam * z_p


def lanes_array(z, d, gpp, rinv_m, rinv_e, pam_max):
    lam = 2 * rnd_array(z * rinv_m, rinv_e)
    lam = np.where(d + lam > pam_max, pam_max - d, lam)
    lam = np.where(d + lam < -pam_max, -pam_max - d, lam)
    return lam, lam * lam * gpp - 2 * lam * z


def las_batch(coef, z0, d0, allowance, searched=None, record=False):
    """Search a batch of REs of one block. Returns d, z, iters, converged and, if asked, the moves."""
    z = np.array(z0, dtype=np.int64, ndmin=2)
    d = np.array(d0, dtype=np.int64, ndmin=2)
    batch = z.shape[0]
    allowance = np.broadcast_to(np.asarray(allowance, dtype=np.int64), (batch,))
    if searched is None:
        searched = coef['search']
    g = coef['g']
    iters = np.zeros(batch, dtype=np.int64)
    converged = np.zeros(batch, dtype=bool)
    moves = [[] for _ in range(batch)]
    rows = np.arange(batch)
    while True:
        active = ~converged & (iters < allowance)
        if not active.any():
            break
        lam, f = lanes_array(z, d, coef['gpp'], coef['rinv_m'], coef['rinv_e'], coef['pam_max'])
        valid = searched & (lam != 0)
        f_eff = np.where(valid, f, np.iinfo(np.int64).max)
        best = np.argmin(f_eff, axis=1)
        f_best = f_eff[rows, best]
        lam_best = lam[rows, best]
        iters += active
        move = active & (f_best < 0)
        converged |= active & ~move
        step = np.where(move, lam_best, 0)
        z -= step[:, None] * g[:, best].T
        d[rows, best] += step
        if record:
            for r in np.nonzero(move)[0]:
                moves[r].append((int(best[r]), int(lam_best[r]), int(f_best[r])))
    return d, z, iters, converged, moves


def las_re(coef, z0, d0, allowance, qm, tp_mask, layers):
    searched = search_mask(tp_mask, layers, coef['n_layers'])
    d, z, iters, converged, moves = las_batch(coef, z0, d0, allowance, searched, record=True)
    return {'d': d[0], 'z': z[0], 'iters': int(iters[0]), 'converged': bool(converged[0]),
            'moves': moves[0]}


# dl_soft

def _pam_arrays(q):
    grid = np.array(K.PAM_GRID[q], dtype=np.int64)
    bits = np.array(K.PAM_LABEL[q], dtype=np.int64)
    return grid, bits


def mmse_llr(u, q, scale):
    """MMSE max-log LLRs of one real coordinate for a batch. u in Q5.10 grid units."""
    grid, bits = _pam_arrays(q)
    dist = (u[:, None] - (grid << X_FRAC)[None, :]) ** 2
    big = np.iinfo(np.int64).max
    out = []
    for i in range(bits.shape[1]):
        d1 = np.where(bits[:, i] == 1, dist, big).min(axis=1)
        d0 = np.where(bits[:, i] == 0, dist, big).min(axis=1)
        out.append(sat_array(rnd_array((d1 - d0) * scale[0], scale[1] + 2 * X_FRAC - LLR_FRAC),
                             LLR_MAX))
    return out


def search_llr(z_p, d_p, gpp, q, inv_sigma2):
    """Search max-log LLRs of one real coordinate from the final point, for a batch."""
    grid, bits = _pam_arrays(q)
    lam = grid[None, :] - d_p[:, None]
    f = lam * lam * gpp - 2 * lam * z_p[:, None]
    here = np.argmax(grid[None, :] == d_p[:, None], axis=1)
    big = np.iinfo(np.int64).max
    out = []
    for i in range(bits.shape[1]):
        bit_now = bits[here, i]
        same = bits[None, :, i] == bit_now[:, None]
        f_same = np.minimum(np.where(same, f, big).min(axis=1), 0)
        f_flip = np.where(~same, f, big).min(axis=1)
        delta = np.where(bit_now == 0, f_flip - f_same, f_same - f_flip)
        out.append(sat_array(rnd_array(delta * inv_sigma2[0], inv_sigma2[1] - LLR_FRAC), LLR_MAX))
    return out


def soft_batch(coef, x, d, z, use_search, tp_mask=None, layers=None):
    """LLRs per layer for a batch: list over layers of int8 arrays [re][qm bits] in NR bit order."""
    n = coef['n_layers']
    layers = coef['layers'] if layers is None else layers
    tp_mask = coef['tp_mask'] if tp_mask is None else tp_mask
    x = np.array(x, dtype=np.int64, ndmin=2)
    d = np.array(d, dtype=np.int64, ndmin=2)
    z = np.array(z, dtype=np.int64, ndmin=2)
    use_search = np.broadcast_to(np.asarray(use_search, dtype=bool), (x.shape[0],))
    result = []
    for l in range(layers):
        q = coef['qm'][l]
        m, e = coef['inv_mu'][l]
        coords = []
        for p in (l, n + l):
            u = sat_array(rnd_array(x[:, p] * m, e - MU_FRAC), X_MAX)
            llr = mmse_llr(u, q, coef['llr_scale'][l])
            if not (tp_mask >> l) & 1 and use_search.any():
                s = search_llr(z[:, p], d[:, p], int(coef['gpp'][p]), q, coef['inv_sigma2'])
                llr = [np.where(use_search, a, b) for a, b in zip(s, llr)]
            coords.append(llr)
        bits = []
        for i in range(K.PAM_BITS[q]):
            bits.append(coords[0][i])
            bits.append(coords[1][i])
        result.append(np.stack(bits, axis=1).astype(np.int8))
    return result


def soft_re(coef, x, d, z, use_search, qm, tp_mask, layers):
    return [r[0] for r in soft_batch(coef, x, d, z, use_search, tp_mask, layers)]
