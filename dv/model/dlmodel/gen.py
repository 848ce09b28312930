"""Seeded radio-channel generator (y = Hx + n) and the memory images of one job."""

import struct

import numpy as np

from .tlm import QM_BITS, block_count, block_stride, ceil_to, chblk_prbs, re_stride, tile_stride

# The receiver AGC puts the RMS of each of I and Q of y at 4096 LSB, 18 dB below full scale.
AGC_RMS = 4096.0
NOISE_FRACTION_BITS = 4


def nr_modulate(bits, qm_bits):
    """QAM symbols with the bit labels of the NR physical-channel modulation tables."""
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, qm_bits)
    s = 1 - 2 * bits
    half = qm_bits // 2

    # innermost bit first: 256QAM real part is s0 (8 - s2 (4 - s4 (2 - s6)))
    re = s[:, 2 * (half - 1)].astype(float)
    im = s[:, 2 * (half - 1) + 1].astype(float)
    for i in range(half - 2, -1, -1):
        re = s[:, 2 * i] * (2 ** (half - 1 - i) - re)
        im = s[:, 2 * i + 1] * (2 ** (half - 1 - i) - im)
    energy = {2: 2, 4: 10, 6: 42, 8: 170}[qm_bits]
    return (re + 1j * im) / np.sqrt(energy)


def quantize(values):
    q = np.rint(np.asarray(values))
    re = np.clip(q.real, -32768, 32767).astype(np.int64)
    im = np.clip(q.imag, -32768, 32767).astype(np.int64)
    return re + 1j * im


class JobData:
    """Channel, symbols and quantized observations of one job."""

    def __init__(self, streams, layers, qm, tp, prb_count, symbols, chblk):
        self.streams = streams
        self.layers = layers
        self.qm = list(qm)
        self.tp = tp
        self.prb_count = prb_count
        self.symbols = symbols
        self.chblk = chblk
        self.nblocks = block_count(prb_count, chblk)
        self.h = None       # [block][layer][stream] int complex
        self.y = None       # [prb][symbol][subcarrier][stream] int complex
        self.noise = None   # [block] noise word
        self.bits = None    # per layer: [symbol][job subcarrier][bit]
        self.x = None       # [symbol][job subcarrier][layer] transmitted complex values


def make_job(seed, streams, layers, qm, tp=0, prb_count=1, symbols=1, chblk=0, snr_db=20.0,
             kind='rayleigh', singular_blocks=()):
    """Draw one job.

    kind: 'rayleigh' (i.i.d. CN(0,1) channel), 'noise' (y is noise only).
    snr_db is the per-layer SNR at one receive stream. Blocks listed in singular_blocks
    get two equal channel columns (layers 0 and 1) and zero noise.
    """
    rng = np.random.default_rng(seed)
    jd = JobData(streams, layers, qm, tp, prb_count, symbols, chblk)
    nsc = 12 * prb_count
    snr = 10 ** (snr_db / 10)
    h_scale = AGC_RMS * np.sqrt(2) / np.sqrt(layers + 1 / snr)
    sigma2 = h_scale ** 2 / snr

    # symbols, with DFT spreading on transform-precoded layers
    jd.bits = []
    x = np.zeros((symbols, nsc, layers), dtype=complex)
    for l in range(layers):
        qb = QM_BITS[qm[l]]
        b = rng.integers(0, 2, size=(symbols, nsc, qb))
        jd.bits.append(b)
        sym = nr_modulate(b.reshape(-1, qb), qb).reshape(symbols, nsc)
        if tp >> l & 1:
            sym = np.fft.fft(sym, axis=1) / np.sqrt(nsc)
        x[:, :, l] = sym
    jd.x = x

    # channel per block
    hf = (rng.standard_normal((jd.nblocks, layers, streams))
          + 1j * rng.standard_normal((jd.nblocks, layers, streams))) / np.sqrt(2)
    for b in singular_blocks:
        if layers > 1:
            hf[b, 1] = hf[b, 0]
    jd.h = quantize(hf * h_scale)

    # observations
    y = np.zeros((prb_count, symbols, 12, streams), dtype=complex)
    noise_words = []
    per_block = chblk_prbs(chblk)
    for b in range(jd.nblocks):
        if b in singular_blocks:
            s2 = 0.0
        elif kind == 'noise':
            s2 = 2 * AGC_RMS ** 2
        else:
            s2 = sigma2
        noise_words.append(min(2 ** 32 - 1, int(round(s2 * 2 ** NOISE_FRACTION_BITS))))
        hb = jd.h[b].astype(complex)
        for p in range(b * per_block, min((b + 1) * per_block, prb_count)):
            shape = (symbols, 12, streams)
            sig = x[:, 12 * p:12 * p + 12, :] @ hb if kind == 'rayleigh' else np.zeros(shape)
            n = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * np.sqrt(s2 / 2)
            y[p] = sig + n
    jd.y = quantize(y)
    jd.noise = noise_words
    return jd


# Memory images

def _pack_iq(values, width):
    out = bytearray(width)
    for s, v in enumerate(values):
        out[4 * s:4 * s + 4] = struct.pack('<hh', int(v.real), int(v.imag))
    return out


def iq_image(jd):
    rs = re_stride(jd.streams)
    ts = tile_stride(jd.symbols, jd.streams)
    img = bytearray(jd.prb_count * ts)
    for p in range(jd.prb_count):
        for s in range(jd.symbols):
            for sc in range(12):
                off = p * ts + (s * 12 + sc) * rs
                img[off:off + rs] = _pack_iq(jd.y[p, s, sc], rs)
    return bytes(img)


def h_image(jd):
    rs = re_stride(jd.streams)
    bs = block_stride(jd.layers, jd.streams)
    img = bytearray(jd.nblocks * bs)
    for b in range(jd.nblocks):
        for l in range(jd.layers):
            off = b * bs + l * rs
            img[off:off + rs] = _pack_iq(jd.h[b, l], rs)
    return bytes(img)


def noise_image(jd):
    img = bytearray(ceil_to(4 * jd.nblocks, 64))
    struct.pack_into('<%dI' % jd.nblocks, img, 0, *jd.noise)
    return bytes(img)
