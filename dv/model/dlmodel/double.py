"""Double-precision model of the detection algorithm, without quantization."""

import numpy as np

from . import constants as K
from .fixed import search_mask


def round_away(v):
    return np.sign(v) * np.floor(np.abs(v) + 0.5)


def chan_block(h, noise_var, qm, tp_mask, layers, streams, n_layers=16):
    """h complex [layers][streams] in y units, noise_var = E|n|^2 in y units squared."""
    n = n_layers
    qm = [int(q) for q in qm[:layers]] + [0] * (n - layers)
    h = np.asarray(h, dtype=complex)[:layers, :streams]
    scale = np.array([1 / np.sqrt(K.ENERGY[q]) for q in qm[:layers]])
    hs = np.zeros((n, streams), dtype=complex)
    hs[:layers] = h * scale[:, None]
    gc = np.conj(hs) @ hs.T
    g = np.block([[gc.real, -gc.imag], [gc.imag, gc.real]])
    lam = np.zeros(n)
    lam[:layers] = noise_var * scale ** 2
    m = gc[:layers, :layers] + np.diag(lam[:layers])
    try:
        a_used = np.linalg.inv(m)
        singular = False
    except np.linalg.LinAlgError:
        a_used = np.linalg.pinv(m)
        singular = True
    a = np.zeros((n, n), dtype=complex)
    a[:layers, :layers] = a_used
    mu = np.zeros(n)
    mu[:layers] = np.clip(1 - lam[:layers] * a_used.diagonal().real, 1e-12, 1 - 1e-12)
    sinr = mu / (1 - mu)
    energy = np.array([K.ENERGY[q] for q in qm], dtype=float)
    return {
        'n_layers': n, 'layers': layers, 'streams': streams, 'qm': qm, 'tp_mask': int(tp_mask),
        'hs': hs, 'g': g, 'gpp': np.diag(g).copy(), 'a': a, 'lam': lam,
        'sigma2': max(noise_var, 1e-300), 'mu': mu, 'sinr': sinr,
        'llr_scale': sinr / energy,
        'sinr_db': np.where(np.arange(n) < layers, 10 * np.log10(sinr), 0.0),
        'singular': singular,
        'pam_max': np.array([K.PAM_MAX[q] for q in qm] * 2, dtype=float),
        'search': search_mask(int(tp_mask), layers, n),
    }


def mf_batch(coef, y, mode, tp_mask):
    n = coef['n_layers']
    layers = coef['layers']
    y = np.atleast_2d(np.asarray(y, dtype=complex))[:, :coef['streams']]
    cc = y @ np.conj(coef['hs']).T
    c = np.concatenate([cc.real, cc.imag], axis=1)
    xc = cc @ coef['a'].T
    x = np.concatenate([xc.real, xc.imag], axis=1)
    searched = search_mask(tp_mask, layers, n)
    pam_max = coef['pam_max']
    d0 = np.clip(2 * np.floor(x / 2) + 1, -pam_max, pam_max)
    d0 = np.where(searched, d0, 0.0)
    z0 = c - d0 @ coef['g'].T
    if mode == 1:
        tp = np.array([l < layers and (tp_mask >> l) & 1 for l in range(n)] * 2, dtype=bool)
        if tp.any():
            z0 = z0 - np.where(tp, x, 0.0) @ coef['g'].T
    return z0, d0, x


def mf_re(coef, y, mode, tp_mask):
    z0, d0, x = mf_batch(coef, np.asarray(y)[None, :], mode, tp_mask)
    return z0[0], d0[0], x[0]


def lane_step(z_p, d_p, gpp, m):
    lam = 2 * round_away(z_p / (2 * gpp)) if gpp > 0 else 0.0
    if d_p + lam > m:
        lam = m - d_p
    elif d_p + lam < -m:
        lam = -m - d_p
    return lam, lam * lam * gpp - 2 * lam * z_p


def las_batch(coef, z0, d0, allowance, searched=None):
    z = np.array(z0, dtype=float, ndmin=2)
    d = np.array(d0, dtype=float, ndmin=2)
    batch = z.shape[0]
    allowance = np.broadcast_to(np.asarray(allowance), (batch,))
    if searched is None:
        searched = coef['search']
    g = coef['g']
    gpp = coef['gpp']
    pam_max = coef['pam_max']
    safe = np.where(gpp > 0, gpp, 1.0)
    iters = np.zeros(batch, dtype=np.int64)
    converged = np.zeros(batch, dtype=bool)
    rows = np.arange(batch)
    while True:
        active = ~converged & (iters < allowance)
        if not active.any():
            break
        lam = np.where(gpp > 0, 2 * round_away(z / (2 * safe)), 0.0)
        lam = np.where(d + lam > pam_max, pam_max - d, lam)
        lam = np.where(d + lam < -pam_max, -pam_max - d, lam)
        f = lam * lam * gpp - 2 * lam * z
        f_eff = np.where(searched & (lam != 0), f, np.inf)
        best = np.argmin(f_eff, axis=1)
        f_best = f_eff[rows, best]
        iters += active
        move = active & (f_best < 0)
        converged |= active & ~move
        step = np.where(move, lam[rows, best], 0.0)
        z -= step[:, None] * g[:, best].T
        d[rows, best] += step
    return d, z, iters, converged


def las_re(coef, z0, d0, allowance, qm, tp_mask, layers):
    searched = search_mask(tp_mask, layers, coef['n_layers'])
    d, z, iters, converged = las_batch(coef, z0, d0, allowance, searched)
    return {'d': d[0], 'z': z[0], 'iters': int(iters[0]), 'converged': bool(converged[0])}


def soft_batch(coef, x, d, z, use_search, tp_mask=None, layers=None):
    """LLRs per layer (float, natural-log units, positive for bit 0), NR bit order."""
    n = coef['n_layers']
    layers = coef['layers'] if layers is None else layers
    tp_mask = coef['tp_mask'] if tp_mask is None else tp_mask
    x = np.array(x, dtype=float, ndmin=2)
    d = np.array(d, dtype=float, ndmin=2)
    z = np.array(z, dtype=float, ndmin=2)
    use_search = np.broadcast_to(np.asarray(use_search, dtype=bool), (x.shape[0],))
    result = []
    for l in range(layers):
        q = coef['qm'][l]
        grid = np.array(K.PAM_GRID[q], dtype=float)
        bits = np.array(K.PAM_LABEL[q])
        coords = []
        for p in (l, n + l):
            u = x[:, p] / coef['mu'][l]
            dist = (u[:, None] - grid[None, :]) ** 2
            llr = []
            for i in range(bits.shape[1]):
                d1 = np.where(bits[:, i] == 1, dist, np.inf).min(axis=1)
                d0 = np.where(bits[:, i] == 0, dist, np.inf).min(axis=1)
                llr.append((d1 - d0) * coef['llr_scale'][l])
            if not (tp_mask >> l) & 1 and use_search.any():
                lam = grid[None, :] - d[:, p][:, None]
                f = lam * lam * coef['gpp'][p] - 2 * lam * z[:, p][:, None]
                here = np.argmin(np.abs(grid[None, :] - d[:, p][:, None]), axis=1)
                for i in range(bits.shape[1]):
                    bit_now = bits[here, i]
                    same = bits[None, :, i] == bit_now[:, None]
                    f_same = np.minimum(np.where(same, f, np.inf).min(axis=1), 0.0)
                    f_flip = np.where(~same, f, np.inf).min(axis=1)
                    delta = np.where(bit_now == 0, f_flip - f_same, f_same - f_flip)
                    llr[i] = np.where(use_search, delta / coef['sigma2'], llr[i])
            coords.append(llr)
        out = []
        for i in range(K.PAM_BITS[q]):
            out.append(coords[0][i])
            out.append(coords[1][i])
        result.append(np.stack(out, axis=1))
    return result


def soft_re(coef, x, d, z, use_search, qm, tp_mask, layers):
    return [r[0] for r in soft_batch(coef, x, d, z, use_search, tp_mask, layers)]
