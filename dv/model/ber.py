#!/usr/bin/env python3
"""Uncoded BER of the bit-exact model against the double model on i.i.d. Rayleigh channels."""

import argparse
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dlmodel import constants as K  # noqa: E402
from dlmodel import double, fixed  # noqa: E402

STREAMS = 32
LAYERS = 16
CAP = 16
RES_PER_BLOCK = 48
AGC_RMS = 4096          # rms of each of I and Q of y, 18 dB below full scale
BER_LOW = 10 ** -2
BER_HIGH = 10 ** -1.5
TARGETS = (10 ** -2, 10 ** -1.75, 10 ** -1.5)
GAP_LIMIT = 0.25
SEED = 20260


def symbol_table(q):
    """Grid values of every qm-bit label, real and imaginary part, in NR bit order."""
    k = K.PAM_BITS[q]
    labels = np.arange(1 << (2 * k))
    bits = (labels[:, None] >> (2 * k - 1 - np.arange(2 * k))[None, :]) & 1
    re = np.array([K.pam_value(list(b[0::2])) for b in bits])
    im = np.array([K.pam_value(list(b[1::2])) for b in bits])
    return bits, re + 1j * im


def hard_errors(llr, bits):
    """Bit errors from LLR signs; an LLR of exactly zero counts as half an error."""
    wrong = np.where(bits == 0, llr < 0, llr > 0)
    return wrong.sum() + 0.5 * (llr == 0).sum()


def run_blocks(args):
    q, snr_db, chunk, nblocks = args
    rng = np.random.default_rng([SEED, q, int(round(snr_db * 100)) + 10000, chunk])
    bits_table, points = symbol_table(q)
    sigma2 = 10 ** (-snr_db / 10)
    energy = K.ENERGY[q]
    qm = [q] * LAYERS
    errors = np.zeros(2)
    nbits = 0
    for _ in range(nblocks):
        h = (rng.standard_normal((LAYERS, STREAMS)) + 1j * rng.standard_normal((LAYERS, STREAMS))) / np.sqrt(2)
        labels = rng.integers(0, len(points), (RES_PER_BLOCK, LAYERS))
        sym = points[labels] / np.sqrt(energy)
        noise = np.sqrt(sigma2 / 2) * (rng.standard_normal((RES_PER_BLOCK, STREAMS))
                                       + 1j * rng.standard_normal((RES_PER_BLOCK, STREAMS)))
        y = sym @ h + noise
        bits = bits_table[labels]

        # AGC and int16 quantization
        gain = AGC_RMS * np.sqrt(2) / np.sqrt(LAYERS + sigma2)
        hq = np.clip(np.rint(gain * h.real), -32768, 32767) + 1j * np.clip(np.rint(gain * h.imag), -32768, 32767)
        yq = np.clip(np.rint(gain * y.real), -32768, 32767) + 1j * np.clip(np.rint(gain * y.imag), -32768, 32767)
        noise_word = int(min(2 ** 32 - 1, round(gain * gain * sigma2 * 16)))

        coef = fixed.chan_block(hq, noise_word, qm, 0, LAYERS, STREAMS)
        z0, d0, x = fixed.mf_batch(coef, yq, 1, 0)
        d, z, iters, conv, _ = fixed.las_batch(coef, z0, d0, CAP)
        llr = fixed.soft_batch(coef, x, d, z, True)
        errors[0] += sum(hard_errors(llr[l], bits[:, l]) for l in range(LAYERS))

        coef = double.chan_block(h, sigma2, qm, 0, LAYERS, STREAMS)
        z0, d0, x = double.mf_batch(coef, y, 1, 0)
        d, z, iters, conv = double.las_batch(coef, z0, d0, CAP)
        llr = double.soft_batch(coef, x, d, z, True)
        errors[1] += sum(hard_errors(llr[l], bits[:, l]) for l in range(LAYERS))
        nbits += bits.size
    return q, snr_db, errors, nbits


def measure(pool, q, snrs, blocks, chunks):
    tasks = [(q, s, c, blocks // chunks) for s in snrs for c in range(chunks)]
    totals = {}
    for q_, s, err, nb in pool.imap_unordered(run_blocks, tasks):
        e, n = totals.get(s, (np.zeros(2), 0))
        totals[s] = (e + err, n + nb)
    return {s: (totals[s][0] / totals[s][1]) for s in snrs}


def snr_at(snrs, ber, target):
    """SNR where the BER curve crosses target, interpolated linearly in log BER."""
    lb = np.log10(np.maximum(ber, 1e-12))
    t = np.log10(target)
    for i in range(len(snrs) - 1):
        if (lb[i] - t) * (lb[i + 1] - t) <= 0 and lb[i] != lb[i + 1]:
            return snrs[i] + (snrs[i + 1] - snrs[i]) * (lb[i] - t) / (lb[i] - lb[i + 1])
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--blocks', type=int, default=192, help='channel blocks per SNR point')
    parser.add_argument('--jobs', type=int, default=min(8, os.cpu_count() or 1))
    parser.add_argument('--step', type=float, default=1.0, help='SNR step of the fine sweep in dB')
    args = parser.parse_args()
    start = time.time()
    ok = True
    with multiprocessing.Pool(args.jobs) as pool:
        for q in (1, 2):
            name = ('QPSK', '16QAM', '64QAM', '256QAM')[q]

            # Coarse sweep on a small sample to find the window
            coarse = list(np.arange(-4.0, 34.0, 2.0))
            rates = measure(pool, q, coarse, args.jobs, args.jobs)
            lo = max([s for s in coarse if rates[s][1] > BER_HIGH * 1.6], default=coarse[0])
            hi = min([s for s in coarse if rates[s][1] < BER_LOW / 1.6], default=coarse[-1])
            snrs = list(np.arange(lo, hi + args.step / 2, args.step))

            rates = measure(pool, q, snrs, args.blocks, args.jobs)
            fx = np.array([rates[s][0] for s in snrs])
            db = np.array([rates[s][1] for s in snrs])
            print(f'{name}, 32x16, las cap {CAP}, {args.blocks * RES_PER_BLOCK} REs per point')
            print('  SNR dB   BER fixed   BER double')
            for s, a, b in zip(snrs, fx, db):
                print(f'  {s:6.1f}   {a:.3e}   {b:.3e}')
            for t in TARGETS:
                sd = snr_at(snrs, db, t)
                sf = snr_at(snrs, fx, t)
                if sd is None or sf is None:
                    print(f'  BER {t:.2e}: not crossed in the sweep')
                    ok = False
                    continue
                gap = sf - sd
                print(f'  BER {t:.2e}: double {sd:6.2f} dB, fixed {sf:6.2f} dB, gap {gap:+.3f} dB')
                ok &= abs(gap) <= GAP_LIMIT
    print(f'time {time.time() - start:.0f} s')
    print('ber: PASS' if ok else 'ber: FAIL')
    return 0 if ok else 1


if __name__ == '__main__':
    sys.exit(main())
