"""Transaction-level model of the Delos-MIMO block, from register writes to memory."""

import struct

import numpy as np

from . import fixed

BEAT = 64
QM_BITS = (2, 4, 6, 8)
ID_VALUE = 0x444C4D31

# completion status
ST_OK = 0
ST_DESC = 1
ST_READ = 2
ST_WRITE = 3
ST_WINDOW = 4
ST_ABORTED = 5
ST_DEADLINE = 6

# descriptor check codes (0x01 to 0x0F give status 1, 0x10 to 0x14 status 4)
E_CELL = 0x01
E_RESERVED = 0x02
E_PRB_START = 0x03
E_PRB_COUNT = 0x04
E_PRB_END = 0x05
E_SYMBOLS = 0x06
E_STREAMS = 0x07
E_LAYERS = 0x08
E_LAYERS_STREAMS = 0x09
E_CHBLK = 0x0A
E_CAP = 0x0B
E_UNUSED_LAYER = 0x0C
E_ALIGN = 0x0D
E_STRIDE_ALIGN = 0x0E
E_STRIDE_SIZE = 0x0F
E_WIN_IQ = 0x10
E_WIN_H = 0x11
E_WIN_NOISE = 0x12
E_WIN_LLR = 0x13
E_WIN_SINR = 0x14

# run-time codes
E_READ_IQ = 0x20
E_READ_H = 0x21
E_READ_NOISE = 0x22
E_WRITE = 0x30
E_BURST_WINDOW = 0x18
E_ABORT_READ = 0x50
E_ABORT_UNREAD = 0x51
E_DEADLINE = 0x60

# AXI error responses
SLVERR = 2
DECERR = 3

# global registers
R_ID = 0x000
R_PARAMS = 0x004
R_CTRL = 0x008
R_STATUS = 0x00C
R_IRQ_SUMMARY = 0x010

# cell registers, offsets from 0x100 + 0x80 * cell
CELL_BASE = 0x100
CELL_SPAN = 0x80
C_CTRL = 0x00
C_STATUS = 0x04
C_WIN_BASE_LO = 0x08
C_WIN_BASE_HI = 0x0C
C_WIN_LIMIT_LO = 0x10
C_WIN_LIMIT_HI = 0x14
C_WEIGHT = 0x18
C_DEADLINE = 0x1C
C_DRING_BASE_LO = 0x20
C_DRING_BASE_HI = 0x24
C_DRING_SIZE = 0x28
C_DRING_PROD = 0x2C
C_DRING_CONS = 0x30
C_CRING_BASE_LO = 0x34
C_CRING_BASE_HI = 0x38
C_CRING_SIZE = 0x3C
C_CRING_PROD = 0x40
C_CRING_CONS = 0x44
C_IRQ_STATUS = 0x48
C_IRQ_ENABLE = 0x4C
C_COALESCE = 0x50
C_ERR_CODE = 0x54
C_ERR_ADDR_LO = 0x58
C_ERR_ADDR_HI = 0x5C
C_CNT_CYCLES = 0x60
C_CNT_ITERS = 0x64
C_CNT_DEGRADED = 0x68
C_CNT_DLMISS = 0x6C
C_CNT_JOBS = 0x70

# ring error codes (ERR_CODE)
RING_READ = 0x80
RING_DESC_WINDOW = 0x81
RING_WRITE = 0x82
RING_CMPL_WINDOW = 0x83
RING_OVERFLOW = 0x84


def cell_reg(cell, offset):
    return CELL_BASE + CELL_SPAN * cell + offset


def ceil_to(value, unit):
    return -(-value // unit) * unit


# Memory layouts

def re_stride(streams):
    return 64 if streams <= 16 else 128


def tile_bytes(symbols, streams):
    return symbols * 12 * re_stride(streams)


def tile_stride(symbols, streams):
    return ceil_to(tile_bytes(symbols, streams), 1024)


def block_bytes(layers, streams):
    return layers * re_stride(streams)


def block_stride(layers, streams):
    return ceil_to(block_bytes(layers, streams), 1024)


def chblk_prbs(code):
    return 1 << code


def block_count(prb_count, chblk_code):
    return -(-prb_count // chblk_prbs(chblk_code))


class Descriptor:
    """Field view of one 64-byte descriptor; unknown bits stay in the raw words."""

    def __init__(self, **fields):
        self.cell = 0
        self.mode = 1
        self.slot = 0
        self.prb_start = 0
        self.prb_count = 1
        self.symbols = 1
        self.streams = 1
        self.layers = 1
        self.chblk = 0
        self.qm = [0] * 16
        self.tp = 0
        self.cap = 16
        self.budget = 0
        self.deadline = 0
        self.llr_stride = 0
        self.iq = 0
        self.h = 0
        self.noise = 0
        self.llr = 0
        self.sinr = 0
        self.tag = 0
        self.extra = [0] * 16
        for name, value in fields.items():
            if not hasattr(self, name):
                raise AttributeError(name)
            setattr(self, name, value)
        self.qm = list(self.qm) + [0] * (16 - len(self.qm))

    def words(self):
        w = [0] * 16
        w[0] = (self.cell & 7) | (self.mode & 1) << 8 | (self.slot & 0xFFFF) << 16
        w[1] = (self.prb_start & 0x1FF) | (self.prb_count & 0x1FF) << 16
        w[2] = ((self.symbols & 0xF) | (self.streams & 0x3F) << 8
                | (self.layers & 0x1F) << 16 | (self.chblk & 3) << 24)
        w[3] = sum((q & 3) << (2 * l) for l, q in enumerate(self.qm))
        w[4] = (self.tp & 0xFFFF) | (self.cap & 0x1F) << 16
        w[5] = self.budget & 0xFFFFFFFF
        w[6] = self.deadline & 0xFFFFFFFF
        w[7] = self.llr_stride & 0xFFFFFFFF
        addrs = (self.iq, self.h, self.noise, self.llr, self.sinr)
        for i, a in enumerate(addrs):
            w[8 + i] = a & 0xFFFFFFFF
        w[13] = sum(((a >> 32) & 0xFF) << (8 * i) for i, a in enumerate(addrs[:4]))
        w[14] = (self.sinr >> 32) & 0xFF
        w[15] = self.tag & 0xFFFFFFFF
        return [(x | e) & 0xFFFFFFFF for x, e in zip(w, self.extra)]

    def pack(self):
        return struct.pack('<16I', *self.words())

    @classmethod
    def unpack(cls, data):
        w = struct.unpack('<16I', bytes(data))
        d = cls()
        d.cell = w[0] & 7
        d.mode = w[0] >> 8 & 1
        d.slot = w[0] >> 16
        d.prb_start = w[1] & 0x1FF
        d.prb_count = w[1] >> 16 & 0x1FF
        d.symbols = w[2] & 0xF
        d.streams = w[2] >> 8 & 0x3F
        d.layers = w[2] >> 16 & 0x1F
        d.chblk = w[2] >> 24 & 3
        d.qm = [w[3] >> (2 * l) & 3 for l in range(16)]
        d.tp = w[4] & 0xFFFF
        d.cap = w[4] >> 16 & 0x1F
        d.budget = w[5]
        d.deadline = w[6]
        d.llr_stride = w[7]
        hi = [w[13] >> (8 * i) & 0xFF for i in range(4)] + [w[14] & 0xFF]
        d.iq, d.h, d.noise, d.llr, d.sinr = (w[8 + i] | hi[i] << 32 for i in range(5))
        d.tag = w[15]
        used = [0xFFFF0107, 0x01FF01FF, 0x031F3F0F, 0xFFFFFFFF, 0x001FFFFF] + [0xFFFFFFFF] * 9 + [0xFF, 0xFFFFFFFF]
        d.extra = [x & ~u & 0xFFFFFFFF for x, u in zip(w, used)]
        return d

    # derived sizes
    def qm_bits(self, layer):
        return QM_BITS[self.qm[layer]]

    def nblocks(self):
        return block_count(self.prb_count, self.chblk)

    def llr_size(self, layer):
        return self.symbols * self.prb_count * 12 * self.qm_bits(layer)

    def iq_addr(self, t, s, sc, m=0):
        return self.iq + t * tile_stride(self.symbols, self.streams) + (12 * s + sc) * re_stride(self.streams) + 4 * m

    def h_addr(self, b, l, m=0):
        return self.h + b * block_stride(self.layers, self.streams) + l * re_stride(self.streams) + 4 * m

    def llr_addr(self, l, s, r, k=0):
        return self.llr + l * self.llr_stride + (s * self.prb_count * 12 + r) * self.qm_bits(l) + k

    def max_llr_size(self):
        return max(self.llr_size(l) for l in range(self.layers))

    def extents(self):
        """(check code, start, padded length) of every buffer, in check order."""
        nb = self.nblocks()
        spans = [
            (E_WIN_IQ, self.iq, self.prb_count * tile_stride(self.symbols, self.streams)),
            (E_WIN_H, self.h, nb * block_stride(self.layers, self.streams)),
            (E_WIN_NOISE, self.noise, ceil_to(4 * nb, BEAT)),
        ]
        for l in range(self.layers):
            spans.append((E_WIN_LLR, self.llr + l * self.llr_stride, ceil_to(self.llr_size(l), BEAT)))
        spans.append((E_WIN_SINR, self.sinr, ceil_to(32 * nb, BEAT)))
        return spans


def format_check(d, ring_cell, n_streams, n_layers):
    """Code of the lowest failing format check, 0 when all pass."""
    unused = range(min(d.layers, 16), 16)
    checks = (
        (E_CELL, d.cell != ring_cell),
        (E_RESERVED, any(d.extra[w] for w in (0, 1, 2, 4, 14))),
        (E_PRB_START, d.prb_start > 272),
        (E_PRB_COUNT, not 1 <= d.prb_count <= 273),
        (E_PRB_END, d.prb_start + d.prb_count > 273),
        (E_SYMBOLS, not 1 <= d.symbols <= 14),
        (E_STREAMS, not 1 <= d.streams <= n_streams),
        (E_LAYERS, not 1 <= d.layers <= n_layers),
        (E_LAYERS_STREAMS, d.layers > d.streams),
        (E_CHBLK, d.chblk == 3),
        (E_CAP, not 1 <= d.cap <= 16),
        (E_UNUSED_LAYER, any(d.qm[l] or d.tp >> l & 1 for l in unused)),
        (E_ALIGN, any(a % BEAT for a in (d.iq, d.h, d.noise, d.llr, d.sinr))),
        (E_STRIDE_ALIGN, d.layers >= 2 and d.llr_stride % BEAT != 0),
    )
    for code, failed in checks:
        if failed:
            return code
    if d.layers >= 2 and d.llr_stride < d.max_llr_size():
        return E_STRIDE_SIZE
    return 0


def validate(d, ring_cell, win_base, win_limit, n_streams, n_layers):
    """(status, code, error address start) of the descriptor checks; code 0 when valid."""
    code = format_check(d, ring_cell, n_streams, n_layers)
    if code:
        return ST_DESC, code, None
    for code, start, length in d.extents():
        if start < win_base or start + length - 1 > win_limit:
            return ST_WINDOW, code, start
    return ST_OK, 0, 0


class Memory:
    """Sparse byte memory in 64-byte beats, with error responses by beat address."""

    def __init__(self):
        self.beats = {}
        self.read_errors = {}
        self.write_errors = {}
        self.read_log = []

    def read(self, addr, length):
        self.read_log.append((addr, length))
        out = bytearray(length)
        pos = 0
        while pos < length:
            a = addr + pos
            base = a - a % BEAT
            n = min(length - pos, base + BEAT - a)
            beat = self.beats.get(base)
            if beat is not None:
                out[pos:pos + n] = beat[a - base:a - base + n]
            pos += n
        return bytes(out)

    def write(self, addr, data):
        pos = 0
        while pos < len(data):
            a = addr + pos
            base = a - a % BEAT
            n = min(len(data) - pos, base + BEAT - a)
            beat = self.beats.setdefault(base, bytearray(BEAT))
            beat[a - base:a - base + n] = data[pos:pos + n]
            pos += n

    def read_error(self, addr, length):
        """(address, kind) of the first beat in the range that answers an error."""
        for base in range(addr - addr % BEAT, addr + length, BEAT):
            if base in self.read_errors:
                return base, self.read_errors[base]
        return None

    def write_error(self, addr, length):
        for base in range(addr - addr % BEAT, addr + length, BEAT):
            if base in self.write_errors:
                return base, self.write_errors[base]
        return None

    def copy(self):
        other = Memory()
        other.beats = {a: bytearray(b) for a, b in self.beats.items()}
        other.read_errors = dict(self.read_errors)
        other.write_errors = dict(self.write_errors)
        return other


class Completion:
    def __init__(self, status, cell, tag=0, slot=0, code=0, err_addr=0):
        self.status = status
        self.code = code
        self.cell = cell
        self.tag = tag
        self.slot = slot
        self.flags = 0
        self.res_done = 0
        self.iters = 0
        self.degraded = 0
        self.err_addr = err_addr
        # fields whose value depends on timing in a killed job
        self.loose = set()

    def words(self):
        return [
            (self.status & 0xFF) | (self.code & 0xFF) << 8 | (self.cell & 7) << 16 | (self.flags & 0xFF) << 24,
            self.tag & 0xFFFFFFFF,
            self.res_done & 0xFFFFFFFF,
            0,
            self.iters & 0xFFFFFFFF,
            self.degraded & 0xFFFFFFFF,
            self.err_addr & 0xFFFFFFFF,
            (self.err_addr >> 32 & 0xFF) | (self.slot & 0xFFFF) << 16,
        ]

    def byte_mask(self):
        """32 flags, one per record byte: True where the testbench compares."""
        mask = [True] * 32
        loose_words = {'res_done': [2], 'iters': [4], 'degraded': [5], 'err_addr': [6]}
        words = [3]
        for name in self.loose:
            words += loose_words.get(name, [])
        for w in words:
            mask[4 * w:4 * w + 4] = [False] * 4
        if 'err_addr' in self.loose:
            mask[28] = False
        if 'flags' in self.loose:
            mask[3] = False
        return mask

    def pack(self):
        return struct.pack('<8I', *self.words())


class Job:
    """One validated job: its completion and the bytes it writes."""

    def __init__(self, desc, completion):
        self.desc = desc
        self.completion = completion
        self.outputs = []     # (addr, bytes): LLR buffers then SINR records
        self.partial = False  # killed: each output byte is either written with this value or untouched
        self.re_results = []  # per RE in job order: (prb, symbol, subcarrier, allowance, iters, degraded)


def read_words(data, count, stride):
    """I and Q int64 arrays [entry][word] of IQ words laid out with the given byte stride."""
    words = np.frombuffer(data, dtype='<i2').reshape(-1, stride // 4, 2)
    return words[:, :count, 0].astype(np.int64), words[:, :count, 1].astype(np.int64)


def llr_spans(d):
    return [(d.llr + l * d.llr_stride, d.llr_size(l)) for l in range(d.layers)]


def output_spans(d):
    return llr_spans(d) + [(d.sinr, 32 * d.nblocks())]


def first_read_error(d, mem):
    """(code, beat address) of the first data read that answers an error, in job read order."""
    nb = d.nblocks()
    err = mem.read_error(d.noise, 4 * nb)
    if err:
        return E_READ_NOISE, err[0]
    per_block = chblk_prbs(d.chblk)
    for b in range(nb):
        err = mem.read_error(d.h + b * block_stride(d.layers, d.streams), block_bytes(d.layers, d.streams))
        if err:
            return E_READ_H, err[0]
        for p in range(b * per_block, min((b + 1) * per_block, d.prb_count)):
            err = mem.read_error(d.iq + p * tile_stride(d.symbols, d.streams), tile_bytes(d.symbols, d.streams))
            if err:
                return E_READ_IQ, err[0]
    return None


def budget_walk(full_iters, converged, cap, budget, used):
    """Allowances, iterations, kept search results and degraded flags of REs in order.

    full_iters and converged come from searching each RE with the full cap. A search
    with a smaller allowance makes the same passes, so an RE whose allowance is below the
    cap keeps its result only if it converged within that allowance.
    """
    allowances, iters, kept, degraded = [], [], [], []
    for full, done in zip(full_iters, converged):
        allowance = max(0, min(cap, budget - used))
        if allowance == cap or (done and full <= allowance):
            spent, keep = int(full), allowance > 0
        else:
            spent, keep = allowance, False
        allowances.append(allowance)
        iters.append(spent)
        kept.append(keep)
        degraded.append(not keep)
        used += spent
    return allowances, iters, kept, degraded


def detect(d, mem, n_layers=16, numerics=fixed):
    """LLR buffers, SINR records and counts of a job, from the memory content alone."""
    nb = d.nblocks()
    per_block = chblk_prbs(d.chblk)
    stride = re_stride(d.streams)
    qm = d.qm[:d.layers]
    layer_bits = (1 << d.layers) - 1
    search = d.mode == 1 and d.tp & layer_bits != layer_bits
    llr = [bytearray(d.llr_size(l)) for l in range(d.layers)]
    sinr = bytearray(32 * nb)
    noise = struct.unpack('<%dI' % nb, mem.read(d.noise, 4 * nb))
    used = 0
    degraded = 0
    singular = False
    re_results = []

    for b in range(nb):
        raw = mem.read(d.h + b * block_stride(d.layers, d.streams), block_bytes(d.layers, d.streams))
        coef = numerics.chan_block(read_words(raw, d.streams, stride), noise[b], qm, d.tp, d.layers,
                                   d.streams, n_layers=n_layers)
        singular |= bool(coef['singular'])
        record = [int(v) & 0xFFFF for v in coef['sinr_record']][:d.layers]
        sinr[32 * b:32 * b + 2 * len(record)] = struct.pack('<%dH' % len(record), *record)

        for p in range(b * per_block, min((b + 1) * per_block, d.prb_count)):
            raw = mem.read(d.iq + p * tile_stride(d.symbols, d.streams), tile_bytes(d.symbols, d.streams))
            z0, d0, x = numerics.mf_batch(coef, read_words(raw, d.streams, stride), int(search), d.tp)
            count = d.symbols * 12
            iters = [0] * count
            use_search = [False] * count
            point, residual = d0, z0
            allowances = [0] * count
            flags = [False] * count
            if search:
                # Search every RE with the full cap, then apply the budget in RE order.
                point, residual, full_iters, converged, _ = numerics.las_batch(
                    coef, z0, d0, d.cap, numerics.search_mask(d.tp, d.layers, n_layers))
                allowances, iters, use_search, flags = budget_walk(full_iters, converged, d.cap, d.budget, used)
                used += int(sum(iters))
            degraded += sum(flags)
            for r in range(count):
                re_results.append((p, r // 12, r % 12, allowances[r], iters[r], flags[r]))

            soft = numerics.soft_batch(coef, x, point, residual, use_search, d.tp, d.layers)
            for l in range(d.layers):
                q = d.qm_bits(l)
                rows = np.asarray(soft[l], dtype=np.int8).reshape(d.symbols, 12 * q)
                for s in range(d.symbols):
                    start = (s * d.prb_count * 12 + p * 12) * q
                    llr[l][start:start + 12 * q] = rows[s].tobytes()

    outputs = [(d.llr + l * d.llr_stride, bytes(llr[l])) for l in range(d.layers)]
    outputs.append((d.sinr, bytes(sinr)))
    return dict(outputs=outputs, iters=used, degraded=degraded, singular=singular, re_results=re_results)


def run_job(desc, mem, n_layers=16, numerics=fixed):
    """Run one validated job against the memory; the caller applies job.outputs when it is not partial."""
    d = desc
    comp = Completion(ST_OK, d.cell, d.tag, d.slot)
    job = Job(d, comp)
    result = detect(d, mem, n_layers, numerics)
    job.outputs = result['outputs']
    job.re_results = result['re_results']
    comp.iters = result['iters']
    comp.degraded = result['degraded']
    comp.flags = 2 if result['singular'] else 0
    comp.res_done = d.prb_count * d.symbols * 12

    # A killed job reports the tiles written before the kill, which depends on timing.
    read_err = first_read_error(d, mem)
    write_err = None
    for addr, data in job.outputs:
        write_err = write_err or mem.write_error(addr, len(data))
    if read_err:
        comp.status = ST_READ
        comp.code, comp.err_addr = read_err
        comp.loose |= {'res_done', 'iters', 'degraded', 'flags'}
        job.partial = True
    elif write_err:
        comp.status = ST_WRITE
        comp.code = E_WRITE
        comp.err_addr = write_err[0]
        comp.loose |= {'res_done', 'iters', 'degraded', 'flags', 'err_addr'}
        job.partial = True
    return job


class CellState:
    def __init__(self):
        self.regs = {C_WIN_LIMIT_LO: 0x3F, C_WEIGHT: 1, C_DRING_SIZE: 2, C_CRING_SIZE: 2}
        self.aborting = False
        self.abort_index = 0
        self.halted = False
        self.irq_status = 0
        self.pending_irq = 0
        self.counters = dict(cycles=0, iters=0, degraded=0, dlmiss=0, jobs=0)
        self.err_code = 0
        self.err_addr = 0

    def reg(self, offset):
        return self.regs.get(offset, 0)


LOCKED = (C_WIN_BASE_LO, C_WIN_BASE_HI, C_WIN_LIMIT_LO, C_WIN_LIMIT_HI, C_DRING_BASE_LO,
          C_DRING_BASE_HI, C_DRING_SIZE, C_CRING_BASE_LO, C_CRING_BASE_HI, C_CRING_SIZE)

COUNTERS = {C_CNT_CYCLES: 'cycles', C_CNT_ITERS: 'iters', C_CNT_DEGRADED: 'degraded',
            C_CNT_DLMISS: 'dlmiss', C_CNT_JOBS: 'jobs'}


def legal_ring_size(value):
    return 2 <= value <= 1024 and value & (value - 1) == 0


class Block:
    """Register-level model. A register write runs every job it makes possible to the end,
    because results do not depend on timing. Cycles, deadlines and the coalescing timer
    are not modelled."""

    def __init__(self, mem, n_streams=32, n_layers=16, n_engines=4, numerics=fixed):
        self.mem = mem
        self.n_streams = n_streams
        self.n_layers = n_layers
        self.n_engines = n_engines
        self.numerics = numerics
        self.global_ctrl = 0
        self.cells = [CellState() for _ in range(8)]
        self.records = []  # completions in write order: (cell, ring index, address, Job or None, Completion)

    # register access
    def read(self, addr):
        addr &= 0xFFC
        if addr == R_ID:
            return ID_VALUE
        if addr == R_PARAMS:
            return self.n_streams | self.n_layers << 8 | self.n_engines << 16
        if addr == R_CTRL:
            return self.global_ctrl
        if addr == R_STATUS:
            return int(not any(self.busy(c) for c in range(8)))
        if addr == R_IRQ_SUMMARY:
            return sum(1 << c for c in range(8) if self.irq_line(c))
        if CELL_BASE <= addr < CELL_BASE + 8 * CELL_SPAN:
            c, off = divmod(addr - CELL_BASE, CELL_SPAN)
            return self._cell_read(c, off)
        return 0

    def _cell_read(self, c, off):
        cs = self.cells[c]
        if off == C_CTRL:
            return (cs.reg(C_CTRL) & 3) | int(cs.aborting) << 2
        if off == C_STATUS:
            return int(self.busy(c)) | int(cs.aborting) << 1 | int(cs.halted) << 2
        if off == C_IRQ_STATUS:
            return cs.irq_status
        if off == C_ERR_CODE:
            return cs.err_code
        if off == C_ERR_ADDR_LO:
            return cs.err_addr & 0xFFFFFFFF
        if off == C_ERR_ADDR_HI:
            return cs.err_addr >> 32 & 0xFF
        if off in COUNTERS:
            return cs.counters[COUNTERS[off]] & 0xFFFFFFFF
        if off in (C_DRING_PROD, C_DRING_CONS, C_CRING_PROD, C_CRING_CONS):
            return cs.reg(off)
        if off in LOCKED or off in (C_WEIGHT, C_DEADLINE, C_IRQ_ENABLE, C_COALESCE):
            return cs.reg(off)
        return 0

    def write(self, addr, data):
        addr &= 0xFFC
        data &= 0xFFFFFFFF
        if addr == R_CTRL:
            self.global_ctrl = data & 1
        elif CELL_BASE <= addr < CELL_BASE + 8 * CELL_SPAN:
            c, off = divmod(addr - CELL_BASE, CELL_SPAN)
            self._cell_write(c, off, data)
        self.advance()

    def _cell_write(self, c, off, data):
        cs = self.cells[c]
        unlocked = not cs.reg(C_CTRL) & 1 and not self.busy(c)
        if off == C_CTRL:
            if data & 4 and not cs.aborting:
                cs.aborting = True
                cs.abort_index = cs.reg(C_DRING_PROD)
                cs.regs[C_CTRL] = data & 2
            elif cs.aborting:
                cs.regs[C_CTRL] = (cs.reg(C_CTRL) & 1) | (data & 2)
            else:
                cs.regs[C_CTRL] = data & 3
                if data & 1:
                    cs.halted = False
        elif off in LOCKED:
            if not unlocked:
                return
            if off in (C_DRING_SIZE, C_CRING_SIZE):
                # the whole written value must be legal, not only the field
                if not legal_ring_size(data):
                    return
                cs.regs[off] = data
                if off == C_DRING_SIZE:
                    cs.regs[C_DRING_PROD] = cs.regs[C_DRING_CONS] = 0
                else:
                    cs.regs[C_CRING_PROD] = cs.regs[C_CRING_CONS] = 0
            elif off in (C_WIN_BASE_LO, C_DRING_BASE_LO):
                cs.regs[off] = data & 0xFFFFFFC0
            elif off == C_WIN_LIMIT_LO:
                cs.regs[off] = data | 0x3F
            elif off == C_CRING_BASE_LO:
                cs.regs[off] = data & 0xFFFFFFE0
            else:
                cs.regs[off] = data & 0xFF
        elif off == C_WEIGHT:
            if 1 <= data <= 8:
                cs.regs[off] = data
        elif off in (C_DEADLINE, C_COALESCE):
            cs.regs[off] = data
        elif off == C_IRQ_ENABLE:
            cs.regs[off] = data & 7
        elif off == C_IRQ_STATUS:
            cs.irq_status &= ~data & 7
        elif off == C_CRING_CONS:
            cs.regs[off] = data & (2 * cs.reg(C_CRING_SIZE) - 1)
        elif off == C_DRING_PROD:
            size = cs.reg(C_DRING_SIZE)
            cs.regs[off] = data & (2 * size - 1)
            if (cs.regs[off] - cs.reg(C_DRING_CONS)) % (2 * size) > size:
                self._ring_error(c, RING_OVERFLOW, 0)

    # state
    def busy(self, c):
        # jobs run to the end inside one register write, so only an abort stays in progress
        return self.cells[c].aborting

    def irq_line(self, c):
        cs = self.cells[c]
        return bool(cs.irq_status & cs.reg(C_IRQ_ENABLE))

    def posted(self, c):
        cs = self.cells[c]
        return (cs.reg(C_DRING_PROD) - cs.reg(C_DRING_CONS)) % (2 * cs.reg(C_DRING_SIZE))

    def _reservable(self, c):
        cs = self.cells[c]
        size = cs.reg(C_CRING_SIZE)
        return (cs.reg(C_CRING_PROD) - cs.reg(C_CRING_CONS)) % (2 * size) < size

    def window(self, c):
        cs = self.cells[c]
        base = cs.reg(C_WIN_BASE_LO) | cs.reg(C_WIN_BASE_HI) << 32
        limit = cs.reg(C_WIN_LIMIT_LO) | cs.reg(C_WIN_LIMIT_HI) << 32
        return base, limit

    def in_window(self, c, addr, length):
        base, limit = self.window(c)
        return addr >= base and addr + length - 1 <= limit

    def advance(self):
        progress = True
        while progress:
            progress = False
            for c in range(8):
                while self._step_cell(c):
                    progress = True

    def _ring_error(self, c, code, addr):
        cs = self.cells[c]
        cs.halted = True
        cs.regs[C_CTRL] = cs.reg(C_CTRL) & ~1
        cs.err_code = code
        cs.err_addr = addr
        cs.irq_status |= 2

    def _desc_addr(self, c, index):
        cs = self.cells[c]
        base = cs.reg(C_DRING_BASE_LO) | cs.reg(C_DRING_BASE_HI) << 32
        return base + BEAT * (index % cs.reg(C_DRING_SIZE))

    def _step_cell(self, c):
        cs = self.cells[c]
        size = cs.reg(C_DRING_SIZE)
        cons = cs.reg(C_DRING_CONS)

        # abort: complete every descriptor up to the abort index without reading it
        if cs.aborting:
            if cons == cs.abort_index:
                cs.aborting = False
                return True
            if not self._reservable(c):
                return False
            daddr = self._desc_addr(c, cons)
            comp = Completion(ST_ABORTED, c, code=E_ABORT_UNREAD, err_addr=daddr)
            cs.regs[C_DRING_CONS] = (cons + 1) % (2 * size)
            if not self._write_completion(c, comp, None):
                # the abort ends at once, and DRING_CONS still ends at the abort index
                cs.regs[C_DRING_CONS] = cs.abort_index
                cs.aborting = False
            return True

        enabled = self.global_ctrl & 1 and cs.reg(C_CTRL) & 1 and not cs.halted
        if not enabled or self.posted(c) == 0 or not self._reservable(c):
            return False

        daddr = self._desc_addr(c, cons)
        if not self.in_window(c, daddr, BEAT):
            self._ring_error(c, RING_DESC_WINDOW, daddr)
            return False
        if self.mem.read_error(daddr, BEAT):
            self._ring_error(c, RING_READ, daddr)
            return False
        desc = Descriptor.unpack(self.mem.read(daddr, BEAT))
        cs.regs[C_DRING_CONS] = (cons + 1) % (2 * size)

        job = None
        win_base, win_limit = self.window(c)
        status, code, where = validate(desc, c, win_base, win_limit, self.n_streams, self.n_layers)
        if status == ST_DESC:
            comp = Completion(ST_DESC, c, desc.tag, desc.slot, code, daddr)
        elif status == ST_WINDOW:
            comp = Completion(ST_WINDOW, c, desc.tag, desc.slot, code, where)
        else:
            job = run_job(desc, self.mem, self.n_layers, self.numerics)
            comp = job.completion

            # every RE leaves the search whether or not the record is written later
            cs.counters['iters'] += comp.iters
            cs.counters['degraded'] += comp.degraded
            if not job.partial:
                for addr, data in job.outputs:
                    self.mem.write(addr, data)
        self._write_completion(c, comp, job)
        return True

    def _write_completion(self, c, comp, job):
        cs = self.cells[c]
        size = cs.reg(C_CRING_SIZE)
        prod = cs.reg(C_CRING_PROD)
        base = cs.reg(C_CRING_BASE_LO) | cs.reg(C_CRING_BASE_HI) << 32
        addr = base + 32 * (prod % size)
        if not self.in_window(c, addr, 32):
            self._ring_error(c, RING_CMPL_WINDOW, addr)
            return False
        if self.mem.write_error(addr, 32):
            self._ring_error(c, RING_WRITE, addr)
            return False
        self.mem.write(addr, comp.pack())
        self.records.append((c, prod, addr, job, comp))
        cs.regs[C_CRING_PROD] = (prod + 1) % (2 * size)
        cs.counters['jobs'] += 1

        # coalescing by count only, the timer is not modelled
        cs.pending_irq += 1
        if cs.pending_irq >= max(1, cs.reg(C_COALESCE) & 0xFF):
            cs.irq_status |= 1
            cs.pending_irq = 0
        return True

    # host helpers
    def take_completions(self, c):
        """Consume every completion written so far, as the host's interrupt service does."""
        cs = self.cells[c]
        size = cs.reg(C_CRING_SIZE)
        prod = self.read(cell_reg(c, C_CRING_PROD))
        taken = (prod - cs.reg(C_CRING_CONS)) % (2 * size)
        self.write(cell_reg(c, C_CRING_CONS), prod)
        self.write(cell_reg(c, C_IRQ_STATUS), 1)
        return taken
