#!/usr/bin/env python3
"""Block commands, H images and expected dl_chan outputs from the bit-exact model."""
import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from dlmodel import fixed  # noqa: E402

K_LCF, K_SCF, K_SINR, K_FLAG, K_MFH, K_DONE, K_HDONE, K_MFG, K_MFA = range(9)
SIZES = {"full": (32, 16), "reduced": (16, 4)}

# Killed blocks take a job of their own, so the kill hits no other block
KILL_NONE, KILL_EARLY, KILL_COMMIT = range(3)
KILL_JOB = 15


def pack(fields):
    """fields: (value, width) pairs, most significant first."""
    out = 0
    for value, width in fields:
        out = (out << width) | (int(value) & ((1 << width) - 1))
    return out


def random_h(rng, layers, streams, level, equal_columns=False):
    h = rng.normal(size=(layers, streams)) + 1j * rng.normal(size=(layers, streams))
    h *= level / np.sqrt(2)
    hi = np.clip(np.rint(h.real), -32768, 32767).astype(np.int64)
    hq = np.clip(np.rint(h.imag), -32768, 32767).astype(np.int64)
    if equal_columns and layers >= 2:
        hi[1] = hi[0]
        hq[1] = hq[0]
    return hi, hq


def combined_h(seed, layers, streams, level):
    """Layers 1 to layers-2 nearly parallel to layer 0, the last an exact integer combination of the others."""
    rng = np.random.default_rng(seed)
    h = (rng.normal(size=(layers, streams)) + 1j * rng.normal(size=(layers, streams))) * level / np.sqrt(2)
    offset = 10 ** rng.uniform(-3, -1)
    for l in range(1, layers - 1):
        h[l] = h[0] * rng.uniform(-2, 2) + offset * level * (rng.normal(size=streams) + 1j * rng.normal(size=streams))
    hi = np.clip(np.rint(h.real), -32767, 32767).astype(np.int64)
    hq = np.clip(np.rint(h.imag), -32767, 32767).astype(np.int64)
    weights = rng.integers(1, 3, size=layers - 1) * rng.choice([-1, 1], size=layers - 1)
    hi[layers - 1] = weights @ hi[:layers - 1]
    hq[layers - 1] = weights @ hq[:layers - 1]
    return hi, hq


def h_beats(rng, hi, hq, layers, streams):
    stride = 64 if streams <= 16 else 128
    image = bytearray(rng.integers(0, 256, size=layers * stride, dtype=np.uint8).tobytes())
    for l in range(layers):
        for s in range(streams):
            word = (int(hi[l, s]) & 0xFFFF) | ((int(hq[l, s]) & 0xFFFF) << 16)
            image[l * stride + 4 * s:l * stride + 4 * s + 4] = word.to_bytes(4, "little")
    return [int.from_bytes(image[64 * b:64 * b + 64], "little") for b in range(len(image) // 64)]


def block_items(coef, cmd, n_layers, entry):
    n = n_layers
    lanes = 2 * n
    idx_w = max(1, (n - 1).bit_length())
    layers, streams = cmd["layers"], cmd["streams"]
    items = []

    g = coef["g"]
    for p in range(lanes):
        gcol = pack([(g[q, p], 24) for q in reversed(range(lanes))])
        m, e = coef["rinv"][p]
        items.append((K_LCF, pack([(p, 5), (gcol, lanes * 24), (e, 6), (m, 16)])))

    sm, se = coef["inv_sigma2"]
    for l in range(n):
        mm, me = coef["inv_mu"][l] if l < layers else (0, 0)
        lm, le = coef["llr_scale"][l] if l < layers else (0, 0)
        gpp = int(coef["gpp"][l])
        items.append((K_SCF, pack([(l, 4), (gpp, 23), (me, 6), (mm, 16), (le, 7), (lm, 16), (se, 6), (sm, 16)])))

    record = [int(v) for v in coef["sinr_record"]] + [0] * (16 - n)
    items.append((K_SINR, pack([(cmd["job"], 4), (cmd["block"], 9)] + [(v, 16) for v in reversed(record)])))
    if coef["singular"] and cmd["kill"] != KILL_EARLY:
        items.append((K_FLAG, cmd["job"]))

    hs_re, hs_im = coef["hs"]
    beats = 2 if streams > 16 else 1
    for l in range(layers):
        for beat in range(beats):
            words = []
            for k in range(16):
                s = 16 * beat + k
                if s < streams:
                    words.append(pack([(hs_im[l, s], 16), (hs_re[l, s], 16)]))
                else:
                    words.append(0)
            data = pack([(w, 32) for w in reversed(words)])
            items.append((K_MFH, pack([(l, idx_w), (beat, 1), (data, 512)])))
    for l in range(n):
        row = pack([(pack([(g[n + l, m], 24), (g[l, m], 24)]), 48) for m in reversed(range(n))])
        data = pack([(int(coef["c_shift"][l]), 8), (int(coef["c_exp"][l]), 8), (row, n * 48)])
        items.append((K_MFG, pack([(l, idx_w), (data, n * 48 + 16)])))
    a_re, a_im = coef["a"]
    for l in range(n):
        row = pack([(pack([(a_im[l, m], 16), (a_re[l, m], 16)]), 32) for m in reversed(range(n))])
        data = pack([(int(coef["a_xshift"][l]), 8), (row, n * 32)])
        items.append((K_MFA, pack([(l, idx_w), (data, n * 32 + 8)])))

    items.append((K_DONE, pack([(cmd["job"], 4), (layers, 5), (cmd["qm_word"], 32), (cmd["tp"], 16),
                                (cmd["mode"], 1), (cmd["cap"], 5), (cmd["ntiles"], 3), (cmd["block"], 9)])))
    items.append((K_HDONE, entry))
    return items


def make_blocks(rng, n_streams, n_layers):
    """(layers, streams, qm codes, noise, level, equal_columns, gap, hold) per block."""
    plan = []
    full = (n_layers, n_streams)

    def qms(layers, kind="mixed"):
        if kind == "mixed":
            return [int(q) for q in rng.integers(0, 4, size=layers)]
        return [kind] * layers

    def noise_for(level, snr_db):
        return int(round(level * level * 16 / 10 ** (snr_db / 10)))

    # back to back full blocks, mixed orders including QPSK and 256QAM
    for _ in range(4):
        plan.append(dict(shape=full, qm=qms(n_layers), noise=noise_for(1000, 20), level=1000, gap=0, hold=5))
    plan.append(dict(shape=full, qm=[0, 3] * (n_layers // 2), noise=noise_for(3000, 25), level=3000, gap=0, hold=5))
    plan.append(dict(shape=full, qm=qms(n_layers), noise=0, level=2000, gap=3, hold=5))
    plan.append(dict(shape=full, qm=qms(n_layers), noise=0, level=2000, gap=0, hold=5, equal=True))
    plan.append(dict(shape=full, qm=qms(n_layers), noise=0, level=2000, gap=0, hold=5, equal=True, kill=KILL_EARLY))
    plan.append(dict(shape=full, qm=qms(n_layers), noise=noise_for(20, 10), level=20, gap=7, hold=5))
    plan.append(dict(shape=full, qm=qms(n_layers), noise=noise_for(30000, 30), level=30000, gap=0, hold=5))
    plan.append(dict(shape=full, qm=qms(n_layers), noise=0xFFFFFFFF, level=100, gap=0, hold=5))
    # small shapes
    for layers, streams in ((1, 1), (min(3, n_layers), 5), (2, min(17, n_streams)), (n_layers, n_streams // 2 + 1),
                            (n_layers, min(16, n_streams))):
        plan.append(dict(shape=(layers, streams), qm=qms(layers), noise=noise_for(500, 15), level=500, gap=1, hold=5))
    # slot exhaustion: nine blocks whose slots are held for a long time
    for i in range(9):
        plan.append(dict(shape=full, qm=qms(n_layers), noise=noise_for(800, 18), level=800, gap=0,
                         hold=6000 if i < 8 else 5))
    for i in range(3):
        plan.append(dict(shape=full, qm=qms(n_layers), noise=noise_for(1500, 22), level=1500, gap=0, hold=5,
                         kill=KILL_COMMIT if i == 1 else KILL_NONE))
    # zero noise, last layer an exact combination of nearly parallel layers: one seed per size where a
    # pivot is dropped and one where the rounding of the earlier layers keeps every pivot
    seeds = {16: ((0, True), (80, False)), 4: ((0, True), (158, False))}[n_layers]
    for seed, singular in seeds:
        plan.append(dict(shape=full, qm=[1] * n_layers, noise=0, level=1000, gap=0, hold=5,
                         combine=seed, singular=singular))
    # H of a few LSBs: the block shift falls below -16, so the regularizer is a left shift of the noise
    plan.append(dict(shape=full, qm=[0] * n_layers, noise=40, level=1, gap=0, hold=5))
    return plan


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--size", choices=sorted(SIZES), default="full")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="vectors.txt")
    parser.add_argument("--only", type=int, default=None, help="keep one block of the plan")
    args = parser.parse_args()

    n_streams, n_layers = SIZES[args.size]
    rng = np.random.default_rng(args.seed)
    lines = []
    for b, spec in enumerate(make_blocks(rng, n_streams, n_layers)):
        layers, streams = spec["shape"]
        qm = spec["qm"]
        qm_word = sum(q << (2 * l) for l, q in enumerate(qm))
        tp = int(rng.integers(0, 1 << layers))
        kill = spec.get("kill", KILL_NONE)
        job = KILL_JOB if kill != KILL_NONE else int(rng.integers(0, KILL_JOB))
        cmd = dict(job=job, kill=kill, cell=int(rng.integers(0, 8)), layers=layers, streams=streams,
                   qm_word=qm_word, tp=tp, mode=int(rng.integers(0, 2)), cap=int(rng.integers(1, 17)),
                   noise=spec["noise"], ntiles=int(rng.integers(1, 5)), block=int(rng.integers(0, 512)))
        hi, hq = random_h(rng, layers, streams, spec["level"], spec.get("equal", False))
        if "combine" in spec:
            hi, hq = combined_h(spec["combine"], layers, streams, spec["level"])
        beats = h_beats(rng, hi, hq, layers, streams)
        if args.only is not None and b != args.only:
            continue
        coef = fixed.chan_block((hi, hq), cmd["noise"], qm, tp, layers, streams, n_layers=n_layers)
        if "singular" in spec and coef["singular"] != spec["singular"]:
            sys.exit("block %d: singular flag %d, planned %d" % (b, coef["singular"], spec["singular"]))
        lines.append("B %x %x %x %x %x %x %x %x %x %x %x %d %d %d %d" % (
            cmd["job"], cmd["cell"], layers, streams, qm_word, tp, cmd["mode"], cmd["cap"], cmd["noise"],
            cmd["ntiles"], cmd["block"], spec["gap"], spec["hold"], len(beats), kill))
        for i, beat in enumerate(beats):
            lines.append("H %d %x" % (i, beat))
        for kind, value in block_items(coef, cmd, n_layers, b % 8):
            lines.append("X %d %x" % (kind, value))
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
