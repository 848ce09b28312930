#!/usr/bin/env python3
"""Writes the directed tb_* case folders, whose expected values follow from the register
and completion definitions alone and need no model run."""

import os
import struct
import sys

BEAT = 64
FULL_PARAMS = 0x00041020
REDUCED_PARAMS = 0x00010410

# cell register offsets
CTRL, STATUS, WIN_BASE_LO, WIN_BASE_HI, WIN_LIMIT_LO, WIN_LIMIT_HI = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14
WEIGHT, DEADLINE, DRING_BASE_LO, DRING_BASE_HI, DRING_SIZE, DRING_PROD = 0x18, 0x1C, 0x20, 0x24, 0x28, 0x2C
DRING_CONS, CRING_BASE_LO, CRING_BASE_HI, CRING_SIZE, CRING_PROD, CRING_CONS = 0x30, 0x34, 0x38, 0x3C, 0x40, 0x44
IRQ_STATUS, IRQ_ENABLE, COALESCE, ERR_CODE, ERR_ADDR_LO, ERR_ADDR_HI = 0x48, 0x4C, 0x50, 0x54, 0x58, 0x5C
CNT_CYCLES, CNT_ITERS, CNT_DEGRADED, CNT_DLMISS, CNT_JOBS = 0x60, 0x64, 0x68, 0x6C, 0x70

CELL_RESET = {
    CTRL: 0, STATUS: 0, WIN_BASE_LO: 0, WIN_BASE_HI: 0, WIN_LIMIT_LO: 0x3F, WIN_LIMIT_HI: 0,
    WEIGHT: 1, DEADLINE: 0, DRING_BASE_LO: 0, DRING_BASE_HI: 0, DRING_SIZE: 2, DRING_PROD: 0,
    DRING_CONS: 0, CRING_BASE_LO: 0, CRING_BASE_HI: 0, CRING_SIZE: 2, CRING_PROD: 0, CRING_CONS: 0,
    IRQ_STATUS: 0, IRQ_ENABLE: 0, COALESCE: 0, ERR_CODE: 0, ERR_ADDR_LO: 0, ERR_ADDR_HI: 0,
    CNT_CYCLES: 0, CNT_ITERS: 0, CNT_DEGRADED: 0, CNT_DLMISS: 0, CNT_JOBS: 0,
}


def reg(cell, offset):
    return 0x100 + 0x80 * cell + offset


def ceil_to(value, unit):
    return -(-value // unit) * unit


class Folder:
    def __init__(self, name, size, description):
        self.name = name
        self.size = size
        self.description = description
        self.lines = []
        self.beats = {}
        self.expect = {}
        self.regions = []
        self.windows = []

    def host(self, text):
        self.lines.append(text)

    def write(self, addr, data):
        self.host('write %03X %08X' % (addr, data))

    def read(self, addr, value, mask=0xFFFFFFFF):
        self.host('read %03X %08X %08X' % (addr, value & mask, mask))

    def put(self, addr, data):
        for i, byte in enumerate(data):
            a = addr + i
            beat = self.beats.setdefault(a - a % BEAT, bytearray(BEAT))
            beat[a % BEAT] = byte

    def want(self, addr, data, mask_bytes):
        for i, byte in enumerate(data):
            if not mask_bytes[i]:
                continue
            a = addr + i
            entry = self.expect.setdefault(a - a % BEAT, [bytearray(BEAT), 0])
            entry[0][a % BEAT] = byte
            entry[1] |= 1 << (a % BEAT)

    def save(self, root):
        folder = os.path.join(root, self.name)
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, 'case.txt'), 'w') as f:
            f.write('size=%s\ndescription=%s\n' % (self.size, self.description))
        with open(os.path.join(folder, 'host.txt'), 'w') as f:
            f.write('# %s\n' % self.description)
            f.write('\n'.join(self.lines) + '\n')
        with open(os.path.join(folder, 'mem.hex'), 'w') as f:
            for addr in sorted(self.beats):
                f.write('%010X %s\n' % (addr, bytes(reversed(self.beats[addr])).hex().upper()))
        with open(os.path.join(folder, 'expect.hex'), 'w') as f:
            for addr in sorted(self.expect):
                data, mask = self.expect[addr]
                f.write('%010X %s %016X\n' % (addr, bytes(reversed(data)).hex().upper(), mask))
        with open(os.path.join(folder, 'regions.txt'), 'w') as f:
            for base, limit in self.regions:
                f.write('%010X %010X\n' % (base, limit))
            for cell, base, limit in self.windows:
                f.write('window %d %010X %010X\n' % (cell, base, limit))


def descriptor(cell, slot, tag, iq, h, noise, llr, sinr, prb_start=0, prb_count=2, symbols=2,
               streams=4, layers=1, chblk=0, qm=0, tp=0, cap=1, mode=0, budget=0, deadline=0,
               llr_stride=0, w0_extra=0):
    words = [
        cell | mode << 8 | slot << 16 | w0_extra,
        prb_start | prb_count << 16,
        symbols | streams << 8 | layers << 16 | chblk << 24,
        qm,
        tp | cap << 16,
        budget,
        deadline,
        llr_stride,
        iq & 0xFFFFFFFF, h & 0xFFFFFFFF, noise & 0xFFFFFFFF, llr & 0xFFFFFFFF, sinr & 0xFFFFFFFF,
        (iq >> 32) | (h >> 32) << 8 | (noise >> 32) << 16 | (llr >> 32) << 24,
        sinr >> 32,
        tag,
    ]
    return struct.pack('<16I', *words)


def completion(status, code, cell, tag, slot, err_addr):
    """Record of a job that read no data, and the byte mask without the cycle word C3."""
    words = [status | code << 8 | cell << 16, tag, 0, 0, 0, 0, err_addr & 0xFFFFFFFF,
             (err_addr >> 32) | slot << 16]
    mask = [1] * 32
    mask[12:16] = [0] * 4
    return struct.pack('<8I', *words), mask


def program_cell(case, cell, win_base, win_limit, dring, dring_size, cring, cring_size):
    case.write(reg(cell, WIN_BASE_LO), win_base & 0xFFFFFFFF)
    case.write(reg(cell, WIN_BASE_HI), win_base >> 32)
    case.write(reg(cell, WIN_LIMIT_LO), win_limit & 0xFFFFFFFF)
    case.write(reg(cell, WIN_LIMIT_HI), win_limit >> 32)
    case.write(reg(cell, DRING_BASE_LO), dring & 0xFFFFFFFF)
    case.write(reg(cell, DRING_BASE_HI), dring >> 32)
    case.write(reg(cell, DRING_SIZE), dring_size)
    case.write(reg(cell, CRING_BASE_LO), cring & 0xFFFFFFFF)
    case.write(reg(cell, CRING_BASE_HI), cring >> 32)
    case.write(reg(cell, CRING_SIZE), cring_size)
    case.write(reg(cell, IRQ_ENABLE), 1)
    case.write(reg(cell, CTRL), 1)


def read_reset_values(case, params):
    case.read(0x000, 0x444C4D31)
    case.read(0x004, params)
    case.read(0x008, 0)
    case.read(0x00C, 1)
    case.read(0x010, 0)
    for cell in range(8):
        for offset, value in sorted(CELL_RESET.items()):
            case.read(reg(cell, offset), value)


def reg_reset(size, params):
    case = Folder('tb_reg_reset_%s' % size, size,
                  'register reset values, read-back, reserved bits, locking and decode')
    case.host('timeout 200000')
    read_reset_values(case, params)

    # unlisted addresses
    for addr in (0x014, 0x0FC, 0x174, 0x17C, 0x500, 0x7F0, 0xFFC):
        case.read(addr, 0)
        case.write(addr, 0xFFFFFFFF)
        case.read(addr, 0)

    # read-back in cell 2
    c = 2
    case.write(reg(c, WIN_BASE_LO), 0x12345678)
    case.read(reg(c, WIN_BASE_LO), 0x12345640)
    case.write(reg(c, WIN_BASE_HI), 0xFFFFFFAB)
    case.read(reg(c, WIN_BASE_HI), 0xAB)
    case.write(reg(c, WIN_LIMIT_LO), 0x9ABCDE00)
    case.read(reg(c, WIN_LIMIT_LO), 0x9ABCDE3F)
    case.write(reg(c, WIN_LIMIT_HI), 0x00000112)
    case.read(reg(c, WIN_LIMIT_HI), 0x12)
    case.write(reg(c, DEADLINE), 0xDEADBEEF)
    case.read(reg(c, DEADLINE), 0xDEADBEEF)
    case.write(reg(c, DRING_BASE_LO), 0x1234567F)
    case.read(reg(c, DRING_BASE_LO), 0x12345640)
    case.write(reg(c, DRING_BASE_HI), 0x1FF)
    case.read(reg(c, DRING_BASE_HI), 0xFF)
    case.write(reg(c, CRING_BASE_LO), 0x1234567F)
    case.read(reg(c, CRING_BASE_LO), 0x12345660)
    case.write(reg(c, CRING_BASE_HI), 0x1FE)
    case.read(reg(c, CRING_BASE_HI), 0xFE)
    case.write(reg(c, IRQ_ENABLE), 0xFFFFFFFF)
    case.read(reg(c, IRQ_ENABLE), 0x7)
    case.write(reg(c, IRQ_ENABLE), 0)
    case.write(reg(c, COALESCE), 0xFFFFFFFF)
    case.read(reg(c, COALESCE), 0xFFFFFFFF)
    case.write(reg(c, COALESCE), 0x00012304)
    case.read(reg(c, COALESCE), 0x00012304)
    case.write(reg(c, CTRL), 0xFFFFFFFA)
    case.read(reg(c, CTRL), 0x2)
    case.write(reg(c, CTRL), 0)

    # weight accepts 1 to 8 only
    case.write(reg(c, WEIGHT), 5)
    case.read(reg(c, WEIGHT), 5)
    case.write(reg(c, WEIGHT), 0)
    case.read(reg(c, WEIGHT), 5)
    case.write(reg(c, WEIGHT), 9)
    case.read(reg(c, WEIGHT), 5)
    case.write(reg(c, WEIGHT), 8)
    case.read(reg(c, WEIGHT), 8)

    # ring sizes accept powers of two from 2 to 1024
    case.write(reg(c, DRING_SIZE), 16)
    case.read(reg(c, DRING_SIZE), 16)
    for bad in (0, 1, 3, 12, 2048):
        case.write(reg(c, DRING_SIZE), bad)
        case.read(reg(c, DRING_SIZE), 16)
    case.write(reg(c, DRING_SIZE), 1024)
    case.read(reg(c, DRING_SIZE), 1024)
    case.write(reg(c, CRING_SIZE), 8)
    case.read(reg(c, CRING_SIZE), 8)
    for bad in (0, 6, 4096):
        case.write(reg(c, CRING_SIZE), bad)
        case.read(reg(c, CRING_SIZE), 8)

    # index bits above 2*SIZE-1 are dropped, and a size write clears both indices
    case.write(reg(c, CRING_SIZE), 4)
    case.write(reg(c, CRING_CONS), 0x7FD)
    case.read(reg(c, CRING_CONS), 0x5)
    case.write(reg(c, CRING_SIZE), 8)
    case.read(reg(c, CRING_CONS), 0)
    case.read(reg(c, CRING_PROD), 0)
    case.write(reg(c, DRING_PROD), 3)
    case.read(reg(c, DRING_PROD), 3)
    case.write(reg(c, DRING_SIZE), 2)
    case.read(reg(c, DRING_PROD), 0)
    case.read(reg(c, DRING_CONS), 0)

    # read-only registers ignore writes
    case.write(0x000, 0)
    case.read(0x000, 0x444C4D31)
    case.write(0x004, 0)
    case.read(0x004, params)
    case.write(0x00C, 0)
    case.read(0x00C, 1)
    case.write(0x010, 0xFF)
    case.read(0x010, 0)
    for offset in (STATUS, DRING_CONS, CRING_PROD, ERR_CODE, ERR_ADDR_LO, ERR_ADDR_HI, CNT_CYCLES, CNT_ITERS,
                   CNT_DEGRADED, CNT_DLMISS, CNT_JOBS):
        case.write(reg(c, offset), 0x5)
        case.read(reg(c, offset), 0)
    case.write(reg(c, IRQ_STATUS), 0xFFFFFFFF)
    case.read(reg(c, IRQ_STATUS), 0)
    case.write(0x008, 0xFFFFFFFE)
    case.read(0x008, 0)

    # address bits [1:0] are ignored
    case.write(reg(c, WEIGHT) + 3, 3)
    case.read(reg(c, WEIGHT), 3)
    case.read(reg(c, WEIGHT) + 2, 3)

    # locked context while the cell is enabled, global enable off so nothing is fetched
    case.write(reg(c, CTRL), 1)
    case.read(reg(c, CTRL), 1)
    case.write(reg(c, WIN_BASE_LO), 0)
    case.read(reg(c, WIN_BASE_LO), 0x12345640)
    case.write(reg(c, DRING_SIZE), 8)
    case.read(reg(c, DRING_SIZE), 2)
    case.write(reg(c, CRING_BASE_HI), 0)
    case.read(reg(c, CRING_BASE_HI), 0xFE)
    case.write(reg(c, WEIGHT), 7)
    case.read(reg(c, WEIGHT), 7)
    case.write(reg(c, CTRL), 0)
    case.read(reg(c, STATUS), 0)
    case.write(reg(c, WIN_BASE_LO), 0x40)
    case.read(reg(c, WIN_BASE_LO), 0x40)

    # decode: cell 7 writes leave cell 6 alone
    case.write(reg(7, DEADLINE), 0x77777777)
    case.read(reg(7, DEADLINE), 0x77777777)
    case.read(reg(6, DEADLINE), 0)
    case.read(reg(c, DEADLINE), 0xDEADBEEF)

    # reset returns every register to its reset value
    case.host('reset 2')
    read_reset_values(case, params)
    return case


def first_cycle(size):
    case = Folder('tb_first_cycle', size, 'register accesses in the first cycle after reset')
    case.host('timeout 50000')
    case.write(reg(2, WEIGHT), 4)
    case.read(reg(2, WEIGHT), 4)
    case.host('reset 1')
    case.read(reg(2, WEIGHT), 1)
    case.write(reg(5, DEADLINE), 0x1234)
    case.read(reg(5, DEADLINE), 0x1234)
    case.host('reset 5')
    case.write(reg(5, DEADLINE), 0x5678)
    case.read(reg(5, DEADLINE), 0x5678)
    case.host('reset 1')
    case.read(reg(5, DEADLINE), 0)
    case.read(0x00C, 1)

    # a write and a read of one register together in the first cycle
    case.host('reset 2')
    case.host('write_read %03X %08X %08X' % (reg(6, DEADLINE), 0x13579BDF, 0))
    case.read(reg(6, DEADLINE), 0x13579BDF)
    return case


def write_read(size):
    """A write and a read of the same register in flight together, with random channel skew."""
    case = Folder('tb_reg_write_read', size, 'register write and read of one register in flight together')
    case.host('timeout 100000')
    old = {reg(3, DEADLINE): 0, reg(3, COALESCE): 0, reg(3, WEIGHT): 1}
    for i in range(30):
        addr = (reg(3, DEADLINE), reg(3, COALESCE), reg(3, WEIGHT))[i % 3]
        value = 1 + (i * 7) % 8 if addr == reg(3, WEIGHT) else (0x9E3779B9 * (i + 1)) & 0xFFFFFFFF
        case.host('write_read %03X %08X %08X %d' % (addr, value, old[addr], i % 7))
        old[addr] = value
        if i % 4 == 3:
            case.host('wait %d' % (i % 5))
    case.host('write_read_summary')
    for addr, value in sorted(old.items()):
        case.read(addr, value)
    return case


def bad_descriptors(size):
    """Four descriptors in cell 3 that fail validation, each with one completion."""
    case = Folder('tb_bad_descriptor', size, 'descriptors failing validation complete with their codes')
    cell = 3
    win_base, win_limit = 0x10000000, 0x1003FFFF
    dring, cring = 0x10000000, 0x10001000
    iq, h, noise, sinr, llr = 0x10010000, 0x10020000, 0x10021000, 0x10021040, 0x10022000
    case.windows.append((cell, win_base, win_limit))
    case.regions.append((cring, cring + 4 * 32 - 1))

    jobs = [
        # (descriptor fields, status, code, error address)
        (dict(cell=5, slot=0x11, tag=0xA0000001), 1, 0x01, dring + 0 * BEAT),
        (dict(cell=3, slot=0x12, tag=0xA0000002, w0_extra=1 << 3), 1, 0x02, dring + 1 * BEAT),
        (dict(cell=3, slot=0x13, tag=0xA0000003, chblk=3), 1, 0x0A, dring + 2 * BEAT),
        (dict(cell=3, slot=0x14, tag=0xA0000004, llr=0x10040000), 4, 0x13, 0x10040000),
    ]
    for index, (fields, status, code, err_addr) in enumerate(jobs):
        args = dict(iq=iq, h=h, noise=noise, llr=llr, sinr=sinr)
        args.update(fields)
        case.put(dring + index * BEAT, descriptor(**args))
        record, mask = completion(status, code, cell, args['tag'], args['slot'], err_addr)
        case.want(cring + 32 * index, record, mask)

    case.host('timeout 400000')
    program_cell(case, cell, win_base, win_limit, dring, 4, cring, 4)
    case.write(0x008, 1)
    case.host('doorbell %d 4' % cell)
    case.host('service %d 4' % cell)
    case.read(reg(cell, DRING_CONS), 4)
    case.read(reg(cell, CRING_PROD), 4)
    case.read(reg(cell, CRING_CONS), 4)
    case.read(reg(cell, CNT_JOBS), 4)
    case.read(reg(cell, CNT_ITERS), 0)
    case.read(reg(cell, CNT_DEGRADED), 0)
    case.read(reg(cell, ERR_CODE), 0)
    case.read(reg(cell, STATUS), 0)
    case.read(reg(cell, IRQ_STATUS), 0)
    case.read(0x010, 0)
    return case


def reset_midtraffic(size):
    """A running job is cut by reset, then a new job in the same cell completes normally."""
    case = Folder('tb_reset_midtraffic', size, 'reset during a job, then a new job after reprogramming')
    cell = 0
    win_base, win_limit = 0x20000000, 0x200FFFFF
    dring, dring_after, cring = 0x20000000, 0x20000200, 0x20000400
    iq, h, noise, sinr, llr = 0x20010000, 0x20060000, 0x20062000, 0x20063000, 0x20070000
    prb_count, symbols, layers = 24, 14, 4
    llr_stride = symbols * prb_count * 12 * 2
    nblocks = ceil_to(prb_count, 4) // 4
    case.windows.append((cell, win_base, win_limit))
    case.regions.append((cring, cring + 4 * 32 - 1))
    case.regions.append((sinr, sinr + 32 * nblocks - 1))
    case.regions.append((llr, llr + layers * llr_stride - 1))

    # IQ and H hold a simple nonzero pattern so the datapath has work to do.
    tile_stride = ceil_to(symbols * 12 * 64, 1024)
    for p in range(prb_count):
        for r in range(symbols * 12):
            words = [((p * 7 + r * 3 + m * 5) % 200 - 100) & 0xFFFF | (((p + r + 11 * m) % 160 - 80) & 0xFFFF) << 16
                     for m in range(16)]
            case.put(iq + p * tile_stride + r * 64, struct.pack('<16I', *words))
    for b in range(nblocks):
        for layer in range(layers):
            words = [(300 * ((layer + m + b) % 3) + 50) & 0xFFFF | ((-40 * ((m * layer + b) % 5)) & 0xFFFF) << 16
                     for m in range(16)]
            case.put(h + b * 1024 + layer * 64, struct.pack('<16I', *words))
    case.put(noise, struct.pack('<%dI' % nblocks, *([4000] * nblocks)))

    running = descriptor(cell=cell, slot=0x21, tag=0xB0000001, iq=iq, h=h, noise=noise, llr=llr, sinr=sinr,
                         prb_count=prb_count, symbols=symbols, streams=16, layers=layers, chblk=2,
                         llr_stride=llr_stride)
    case.put(dring, running)
    after = descriptor(cell=cell, slot=0x22, tag=0xB0000002, iq=iq, h=0x20100000, noise=noise, llr=llr,
                       sinr=sinr, prb_count=prb_count, symbols=symbols, streams=16, layers=layers, chblk=2,
                       llr_stride=llr_stride)
    case.put(dring_after, after)
    record, mask = completion(4, 0x11, cell, 0xB0000002, 0x22, 0x20100000)
    case.want(cring, record, mask)

    case.host('timeout 600000')
    program_cell(case, cell, win_base, win_limit, dring, 4, cring, 4)
    case.write(0x008, 1)
    case.host('doorbell %d 1' % cell)
    case.host('wait 5500')

    # the job must still be running when the reset comes
    case.read(reg(cell, STATUS), 1, 1)
    case.read(reg(cell, CRING_PROD), 0)
    case.host('reset 3')
    case.read(reg(cell, DRING_PROD), 0)
    case.read(reg(cell, CNT_JOBS), 0)
    case.read(0x008, 0)
    program_cell(case, cell, win_base, win_limit, dring_after, 4, cring, 4)
    case.write(0x008, 1)
    case.host('doorbell %d 1' % cell)
    case.host('service %d 1' % cell)
    case.read(reg(cell, DRING_CONS), 1)
    case.read(reg(cell, CRING_PROD), 1)
    case.read(reg(cell, CNT_JOBS), 1)
    return case


def cring_fail_abort(size):
    """A completion write error halts the cell, and an abort of the halted cell then ends at its first record."""
    case = Folder('tb_cring_fail_abort', size, 'a failed completion write halts the cell, then an abort of 999 '
                  'posted descriptors ends at once')
    cell = 2
    win_base, win_limit = 0x30000000, 0x3003FFFF
    dring, cring = 0x30000000, 0x30010000
    case.windows.append((cell, win_base, win_limit))
    case.regions.append((cring, cring + 8 * 32 - 1))

    # The descriptor names another cell, so it fails validation and reads no data
    case.put(dring, descriptor(cell=5, slot=0x31, tag=0xC0000001, iq=0x30020000, h=0x30030000,
                               noise=0x30031000, llr=0x30032000, sinr=0x30031040))
    case.want(cring, bytes(32), [1] * 32)

    case.host('timeout 400000')
    program_cell(case, cell, win_base, win_limit, dring, 1024, cring, 8)
    case.host('wrerr %010X 2' % cring)
    case.write(0x008, 1)
    case.host('doorbell %d 1' % cell)
    case.host('wait 2000')
    case.read(reg(cell, CTRL), 0)
    case.read(reg(cell, STATUS), 4)
    case.read(reg(cell, IRQ_STATUS), 2)
    case.read(reg(cell, ERR_CODE), 0x82)
    case.read(reg(cell, ERR_ADDR_LO), cring)
    case.read(reg(cell, DRING_CONS), 1)
    case.read(reg(cell, CRING_PROD), 0)

    # The abort's first record meets the failed ring, so the abort ends there and every
    # descriptor up to the abort index is dropped. Walking all 999 would take thousands of cycles.
    case.host('doorbell %d 1000' % cell)
    case.write(reg(cell, CTRL), 4)
    case.host('wait 300')
    case.read(reg(cell, CTRL), 0)
    case.read(reg(cell, STATUS), 4)
    case.read(reg(cell, DRING_CONS), 1000)
    case.read(reg(cell, CRING_PROD), 0)
    case.read(reg(cell, CNT_JOBS), 0)
    return case


STROBES = (0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x7, 0xE)


def reg_strobes(size):
    """Writes with any strobe pattern but 4'b1111 change nothing and are answered OKAY."""
    case = Folder('tb_reg_strobe', size, 'partial write strobes on every register class change nothing')
    case.host('timeout 300000')

    def partial(addr, data, old):
        for strobe in STROBES:
            case.host('write_strobe %03X %08X %X' % (addr, data, strobe))
        case.read(addr, old)

    # global control and read-only registers
    partial(0x008, 1, 0)
    partial(0x000, 0, 0x444C4D31)
    c = 5
    partial(reg(c, STATUS), 0xF, 0)
    partial(reg(c, CNT_JOBS), 0xF, 0)

    # plain read-write registers, each first written whole
    for offset, whole, other in ((WEIGHT, 3, 8), (DEADLINE, 0x12345678, 0xEDCBA987), (COALESCE, 0x00010203, 0xFFFFFFFF),
                                 (IRQ_ENABLE, 5, 2)):
        case.write(reg(c, offset), whole)
        partial(reg(c, offset), other, whole)
    case.host('write_strobe %03X %08X F' % (reg(c, DEADLINE), 0x0BADCAFE))
    case.read(reg(c, DEADLINE), 0x0BADCAFE)

    # locked context while unlocked, ring sizes and their index clearing
    for offset, whole, other, back in ((WIN_BASE_LO, 0x12345640, 0xFFFFFFC0, 0x12345640),
                                       (WIN_BASE_HI, 0x12, 0xFF, 0x12),
                                       (WIN_LIMIT_LO, 0x2345673F, 0xFFFFFFFF, 0x2345673F),
                                       (WIN_LIMIT_HI, 0x34, 0xFF, 0x34),
                                       (DRING_BASE_LO, 0x45678900, 0xFFFFFFC0, 0x45678900),
                                       (DRING_BASE_HI, 0x56, 0xFF, 0x56),
                                       (CRING_BASE_LO, 0x678901E0, 0xFFFFFFE0, 0x678901E0),
                                       (CRING_BASE_HI, 0x78, 0xFF, 0x78)):
        case.write(reg(c, offset), whole)
        partial(reg(c, offset), other, back)
    case.write(reg(c, DRING_SIZE), 8)
    case.write(reg(c, DRING_PROD), 3)
    partial(reg(c, DRING_SIZE), 16, 8)
    case.read(reg(c, DRING_PROD), 3)
    partial(reg(c, DRING_PROD), 5, 3)
    case.write(reg(c, CRING_SIZE), 4)
    case.write(reg(c, CRING_CONS), 6)
    partial(reg(c, CRING_SIZE), 32, 4)
    case.read(reg(c, CRING_CONS), 6)
    partial(reg(c, CRING_CONS), 1, 6)

    # control: neither enable nor abort takes effect
    partial(reg(c, CTRL), 1, 0)
    partial(reg(c, CTRL), 4, 0)
    case.read(reg(c, STATUS), 0)

    # a partial doorbell posts nothing, and a partial W1C leaves the bit set
    cell = 4
    win_base, win_limit = 0x40000000, 0x4003FFFF
    dring, cring = 0x40000000, 0x40001000
    case.windows.append((cell, win_base, win_limit))
    case.regions.append((cring, cring + 4 * 32 - 1))
    case.put(dring, descriptor(cell=2, slot=0x41, tag=0xC4000001, iq=0x40010000, h=0x40020000, noise=0x40021000,
                               llr=0x40022000, sinr=0x40021040))
    record, mask = completion(1, 0x01, cell, 0xC4000001, 0x41, dring)
    case.want(cring, record, mask)
    program_cell(case, cell, win_base, win_limit, dring, 4, cring, 4)
    case.write(0x008, 1)
    partial(reg(cell, DRING_PROD), 1, 0)
    case.host('wait 3000')
    case.read(reg(cell, DRING_CONS), 0)
    case.read(reg(cell, CRING_PROD), 0)
    case.read(reg(cell, STATUS), 0)
    case.host('doorbell %d 1' % cell)
    case.host('poll %03X 00000001 FFFFFFFF 100000' % reg(cell, CRING_PROD))
    case.host('wait 4')
    case.read(reg(cell, IRQ_STATUS), 1)
    partial(reg(cell, IRQ_STATUS), 1, 1)
    case.read(0x010, 1 << cell)
    partial(reg(cell, CRING_CONS), 1, 0)
    case.write(reg(cell, CRING_CONS), 1)
    case.write(reg(cell, IRQ_STATUS), 1)
    case.read(reg(cell, IRQ_STATUS), 0)
    case.read(reg(cell, DRING_CONS), 1)
    case.read(reg(cell, CNT_JOBS), 1)
    return case


def empty_window(size):
    """A window whose limit is below its base fails every access, the descriptor read first."""
    case = Folder('tb_empty_window', size, 'a window with WIN_LIMIT below WIN_BASE halts the cell with 0x81 on its '
                  'first descriptor, and the cell runs once the window is repaired')
    cell = 4
    win_base, win_limit = 0x50000000, 0x5003FFFF
    dring, cring = 0x50000000, 0x50001000
    case.windows.append((cell, win_base, win_limit))
    case.regions.append((cring, cring + 2 * 32 - 1))
    case.put(dring, descriptor(cell=1, slot=0x51, tag=0xE5000001, iq=0x50010000, h=0x50020000, noise=0x50021000,
                               llr=0x50022000, sinr=0x50021040))
    record, mask = completion(1, 0x01, cell, 0xE5000001, 0x51, dring)
    case.want(cring, record, mask)

    case.host('timeout 200000')
    program_cell(case, cell, win_base, win_base - 0x40, dring, 2, cring, 2)
    case.read(reg(cell, WIN_LIMIT_LO), win_base - 1)
    case.write(reg(cell, IRQ_ENABLE), 3)
    case.write(0x008, 1)
    case.host('doorbell %d 1' % cell)
    case.host('poll %03X 00000004 00000005 20000' % reg(cell, STATUS))
    case.read(reg(cell, CTRL), 0)
    case.read(reg(cell, ERR_CODE), 0x81)
    case.read(reg(cell, ERR_ADDR_LO), dring)
    case.read(reg(cell, ERR_ADDR_HI), 0)
    case.read(reg(cell, DRING_CONS), 0)
    case.read(reg(cell, CRING_PROD), 0)
    case.read(reg(cell, IRQ_STATUS), 2)
    case.read(0x010, 1 << cell)

    # the halted cell is disabled and idle, so its window can be written again
    case.write(reg(cell, WIN_LIMIT_LO), win_limit)
    case.read(reg(cell, WIN_LIMIT_LO), win_limit)
    case.write(reg(cell, IRQ_STATUS), 2)
    case.write(reg(cell, CTRL), 1)
    case.read(reg(cell, STATUS), 0, 4)
    case.host('service %d 1' % cell)
    case.read(reg(cell, DRING_CONS), 1)
    case.read(reg(cell, CRING_PROD), 1)
    case.read(reg(cell, CNT_JOBS), 1)
    case.read(reg(cell, ERR_CODE), 0x81)
    return case


def reg_apart(size):
    """Write address and data far apart, and held read data."""
    case = Folder('tb_reg_apart', size, 'write address and data apart in either order, and read data held while '
                  'the register changes and the next read waits')
    case.host('timeout 100000')
    addr = reg(1, DEADLINE)
    old = 0
    for i, lead in enumerate((0, 1, -1, 2, -2, 3, -3, 8, -8, 17, -17, 40, -40)):
        value = (0x3C6EF372 * (i + 1)) & 0xFFFFFFFF
        case.host('write_apart %03X %08X %08X %d' % (addr, value, old, lead))
        case.read(addr, value)
        old = value

    # a doorbell of a disabled cell and the global enable, both apart
    case.write(reg(4, DRING_SIZE), 8)
    case.host('write_apart %03X %08X %08X %d' % (reg(4, DRING_PROD), 0xFFFFFFF5, 0, 12))
    case.read(reg(4, DRING_PROD), 5)
    case.read(reg(4, DRING_CONS), 0)
    case.host('write_apart %03X %08X %08X %d' % (0x008, 0, 0, -12))
    case.read(0x008, 0)

    # held read data
    case.write(reg(6, COALESCE), 0x00ABCD07)
    case.host('read_held %03X %08X %08X 40' % (addr, old, 0x33333333))
    case.host('read_held %03X %08X %08X 300' % (reg(6, COALESCE), 0x00ABCD07, 0x00000001))
    case.host('read_held %03X %08X %08X 12' % (reg(4, DRING_PROD), 5, 6))
    case.read(reg(4, DRING_CONS), 0)
    case.read(0x00C, 1)
    return case


def reg_write_held(size):
    """The next write waits for the response of the one before."""
    case = Folder('tb_reg_write_held', size, 'write responses held while the next write is presented, which '
                  'must not be taken before the response, and reads during the hold')
    case.host('timeout 50000')
    case.host('write_held %03X %08X %08X 40' % (reg(6, COALESCE), 0x00123405, 0x00ABCD07))
    case.read(reg(6, COALESCE), 0x00ABCD07)
    case.host('write_held %03X %08X %08X 200' % (reg(1, DEADLINE), 0x11111111, 0x22222222))
    case.read(reg(1, DEADLINE), 0x22222222)
    return case


def reg_reset_requests(size):
    """Register requests presented during reset and held until it ends."""
    case = Folder('tb_reg_reset_requests', size, 'a register write and read held through a reset of the block and '
                  'memory and through a reset of the block alone, each taken only after the reset, responses '
                  'waiting at a reset dropped, and half a write cut by a reset')
    case.host('timeout 50000')
    case.write(reg(2, DEADLINE), 0x1111)
    case.write(reg(2, WEIGHT), 6)
    case.host('reset_requests reset 1 %03X %08X %03X %08X' % (reg(2, DEADLINE), 0xABCD0123, reg(2, WEIGHT), 1))
    case.read(reg(2, DEADLINE), 0xABCD0123)
    case.read(reg(2, WEIGHT), 1)

    case.write(reg(3, COALESCE), 0x55)
    case.host('reset_requests reset 6 %03X %08X %03X %08X' % (reg(3, DRING_PROD), 1, 0x000, 0x444C4D31))
    case.read(reg(3, DRING_PROD), 1)
    case.read(reg(3, COALESCE), 0)
    case.read(reg(3, DRING_CONS), 0)

    case.write(reg(7, WIN_LIMIT_LO), 0x12345600)
    case.host('reset_requests block 1 %03X %08X %03X %08X' % (reg(7, WIN_BASE_LO), 0x00ABC0C0, reg(7, WIN_LIMIT_LO),
                                                               0x3F))
    case.read(reg(7, WIN_BASE_LO), 0x00ABC0C0)
    case.read(reg(7, WIN_LIMIT_LO), 0x3F)
    case.host('reset_requests block 4 %03X %08X %03X %08X' % (0x008, 1, 0x00C, 1))
    case.read(0x008, 1)
    case.write(0x008, 0)
    case.read(0x00C, 1)
    case.read(reg(3, DRING_PROD), 0)

    # a write response and read data waiting when the reset starts
    case.host('reset_held reset 2 %03X %08X %08X' % (reg(4, DEADLINE), 0x0BAD0001, 0x600D0001))
    case.host('reset_held block 1 %03X %08X %08X' % (reg(4, DEADLINE), 0x0BAD0002, 0x600D0002))
    case.read(reg(4, WEIGHT), 1)

    # half a write cut by a reset, then a whole write of another register
    for kind, length, half in (('reset', 1, 'aw'), ('reset', 3, 'w'), ('block', 2, 'aw'), ('block', 1, 'w')):
        case.host('reset_half %s %d %s %03X %08X' % (kind, length, half, reg(5, DEADLINE), 0x0BAD0BAD))
        case.write(reg(5, COALESCE), 0x00C0FFEE)
        case.read(reg(5, DEADLINE), 0)
        case.read(reg(5, COALESCE), 0x00C0FFEE)
        case.write(reg(5, DEADLINE), 0x00000123)
        case.read(reg(5, DEADLINE), 0x00000123)
        case.read(reg(5, COALESCE), 0x00C0FFEE)
    return case


# Register values written before the unmapped sweep, chosen so that each register's value is unique
def alias_values(cell):
    return {
        WIN_BASE_LO: 0x10000040 * (cell + 1) & 0xFFFFFFC0, WIN_BASE_HI: 0x10 + cell,
        WIN_LIMIT_LO: (0x0F000000 + 0x40000 * cell) | 0x3F, WIN_LIMIT_HI: 0x20 + cell,
        WEIGHT: cell + 1, DEADLINE: 0xDEAD0000 + cell, DRING_BASE_LO: 0x30000000 + 0x1000 * cell,
        DRING_BASE_HI: 0x30 + cell, DRING_SIZE: 4 << cell % 4, CRING_BASE_LO: 0x40000020 + 0x1000 * cell,
        CRING_BASE_HI: 0x40 + cell, CRING_SIZE: 2 << (cell + 1) % 4, IRQ_ENABLE: cell % 8 & 7,
        COALESCE: 0xC0000000 | cell << 8 | cell,
    }


def reg_alias(size):
    """Writes to every unlisted address leave every register alone, and reads of them give 0."""
    case = Folder('tb_reg_alias', size, 'writes of all ones and of a pattern to every unlisted address change no '
                  'register, and every unlisted address reads 0')
    case.host('timeout 300000')
    for cell in range(8):
        for offset, value in sorted(alias_values(cell).items()):
            case.write(reg(cell, offset), value)

    unlisted = list(range(0x014, 0x100, 4))
    for cell in range(8):
        unlisted += [reg(cell, offset) for offset in (0x74, 0x78, 0x7C)]
    unlisted += list(range(0x500, 0x1000, 4))
    for pattern in (0xFFFFFFFF, 0x0000000B):
        for addr in unlisted:
            case.write(addr, pattern)
    for addr in unlisted:
        case.read(addr, 0)

    case.read(0x000, 0x444C4D31)
    case.read(0x008, 0)
    case.read(0x00C, 1)
    case.read(0x010, 0)
    for cell in range(8):
        values = dict(CELL_RESET)
        values.update(alias_values(cell))
        for offset, value in sorted(values.items()):
            case.read(reg(cell, offset), value)
    return case


STROBES_REST = (0x5, 0x6, 0x9, 0xA, 0xB, 0xD)


def reg_write_read_other(size):
    """A write and a read of a register it changes in flight together, for the registers with side effects."""
    case = Folder('tb_reg_write_read_other', size, 'W1C, a ring size that clears the producer index, cell enable '
                  'and halt, locked and masked registers, each written with a read of what the write changes in '
                  'flight, and the strobe patterns not tried elsewhere')
    case.host('timeout 200000')
    c = 5
    delays = (0, 1, 2, 3, 4, 5, 6)

    def pair(waddr, data, raddr, old, new, delay):
        case.host('write_read_other %03X %08X %03X %08X %08X %d' % (waddr, data, raddr, old, new, delay))

    # W1C of the ring error bit and the halt cleared by enable, with the global enable clear
    for delay in delays:
        case.write(reg(c, DRING_SIZE), 2)
        case.host('doorbell %d 3' % c)
        case.read(reg(c, STATUS), 4)
        case.read(reg(c, ERR_CODE), 0x84)
        pair(reg(c, IRQ_STATUS), 2, reg(c, IRQ_STATUS), 2, 0, delay)
        case.host('doorbell %d 0' % c)
        pair(reg(c, CTRL), 1, reg(c, STATUS), 4, 0, delay)
        pair(reg(c, CTRL), 0, reg(c, CTRL), 1, 0, delay)
    case.read(reg(c, DRING_PROD), 0)

    # a ring size write clears the index read
    for delay in delays:
        case.write(reg(c, DRING_SIZE), 8)
        case.host('doorbell %d 5' % c)
        pair(reg(c, DRING_SIZE), 16, reg(c, DRING_PROD), 5, 0, delay)

    # masked and locked read-back
    for delay in delays:
        value = 0x01234500 + 0x10000 * delay
        pair(reg(c, WIN_LIMIT_LO), value, reg(c, WIN_LIMIT_LO), 0x3F if delay == 0 else (value - 0x10000) | 0x3F,
             value | 0x3F, delay)
        pair(reg(c, DRING_PROD), 0xFFFFFFE0 | delay, reg(c, DRING_PROD), 0 if delay == 0 else delay - 1, delay,
             delay)
    case.host('write_read_summary')

    # the strobe patterns that tb_reg_strobe leaves out
    case.write(reg(c, DEADLINE), 0x600DF00D)
    case.write(reg(c, DRING_SIZE), 2)
    case.host('doorbell %d 3' % c)
    case.read(reg(c, IRQ_STATUS), 2)
    for strobe in STROBES_REST:
        for addr, data in ((reg(c, DEADLINE), 0), (reg(c, CTRL), 5), (reg(c, IRQ_STATUS), 7), (reg(c, DRING_SIZE), 8),
                           (reg(c, WEIGHT), 2), (0x008, 1)):
            case.host('write_strobe %03X %08X %X' % (addr, data, strobe))
    for addr, value in ((reg(c, DEADLINE), 0x600DF00D), (reg(c, CTRL), 0), (reg(c, STATUS), 4),
                        (reg(c, IRQ_STATUS), 2), (reg(c, DRING_SIZE), 2), (reg(c, DRING_PROD), 3),
                        (reg(c, WEIGHT), 1), (0x008, 0)):
        case.read(addr, value)
    return case


def main():
    root = sys.argv[1] if len(sys.argv) > 1 else os.path.join(os.path.dirname(__file__), '..', 'tests', 'cases')
    cases = [
        reg_reset('full', FULL_PARAMS),
        reg_reset('reduced', REDUCED_PARAMS),
        first_cycle('any'),
        write_read('any'),
        bad_descriptors('any'),
        reset_midtraffic('any'),
        cring_fail_abort('any'),
        reg_strobes('any'),
        empty_window('reduced'),
        reg_apart('reduced'),
        reg_write_held('reduced'),
        reg_reset_requests('reduced'),
        reg_alias('reduced'),
        reg_write_read_other('reduced'),
    ]
    for case in cases:
        case.save(root)
        print(os.path.join(root, case.name))


if __name__ == '__main__':
    main()
