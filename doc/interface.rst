====================
Delos-MIMO interface
====================

Delos-MIMO detects the uplink of up to eight 5G NR cells. Software describes
each job (one cell, one slot) in a 64-byte descriptor, places it in the cell's
descriptor ring in memory and writes the ring's producer index. The block reads
the descriptor, checks it, reads the IQ samples, the channel blocks and the
noise variances over its AXI4 manager port, and writes one LLR buffer per layer
and one SINR record per channel block. It then writes a 32-byte completion
record into the cell's completion ring and can raise the cell's interrupt.

Everything runs on one clock (``clk``) with one synchronous active-low reset
(``rst_n``). There is no other clock domain. The fixed-point formats of the
data (IQ, H, noise, LLR, SINR) are defined in *Delos-MIMO numerics*. This
document defines everything else that is seen at the ports.

Parameters
==========

All sizes are parameters of ``dl_top``. Two configurations are built, and the
reduced one is wrapped as ``dl_top_reduced`` with the same ports.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 50

   * - Parameter
     - Full
     - Reduced
     - Meaning
   * - ``N_STREAMS``
     - 32
     - 16
     - Largest number of receive streams per RE
   * - ``N_LAYERS``
     - 16
     - 4
     - Largest number of layers per RE
   * - ``MF_COLS``
     - 16
     - 16
     - Streams per dl_mf cycle
   * - ``MF_ROWS``
     - 16
     - 4
     - Layers per dl_mf array
   * - ``CHAN_MACS``
     - 32
     - 8
     - Complex MACs in dl_chan
   * - ``N_ENGINES``
     - 4
     - 1
     - Search engines in dl_las
   * - ``N_LANES``
     - 32
     - 8
     - Lanes per engine (``2*N_LAYERS``)

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 50

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 333 MHz target
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low, also ARESETn of both AXI interfaces
   * - ``s_axil_awaddr``
     - in
     - 12
     - Register write address
   * - ``s_axil_awprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1, 1
     - Write address handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - Write strobes (see `Register access`_)
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1, 1
     - Write data handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - Always OKAY
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1, 1
     - Write response handshake
   * - ``s_axil_araddr``
     - in
     - 12
     - Register read address
   * - ``s_axil_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1, 1
     - Read address handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp``
     - out
     - 2
     - Always OKAY
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1, 1
     - Read data handshake
   * - ``m_axi_awid``, ``m_axi_arid``
     - out
     - 5, 5
     - Transaction IDs (writes 0 to 7, reads 0 to 15)
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - out
     - 40, 40
     - Byte address, always 64-byte aligned
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - out
     - 8, 8
     - Burst length minus one, 0 to 15
   * - ``m_axi_awsize``, ``m_axi_arsize``
     - out
     - 3, 3
     - Always 6 (64 bytes)
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - out
     - 2, 2
     - Always INCR (1)
   * - ``m_axi_awlock``, ``m_axi_arlock``
     - out
     - 1, 1
     - Always 0
   * - ``m_axi_awcache``, ``m_axi_arcache``
     - out
     - 4, 4
     - Always 4'b0011 (normal, non-cacheable, bufferable)
   * - ``m_axi_awprot``, ``m_axi_arprot``
     - out
     - 3, 3
     - Always 0
   * - ``m_axi_awqos``, ``m_axi_arqos``
     - out
     - 4, 4
     - Always 0
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - Write address handshake
   * - ``m_axi_wdata``
     - out
     - 512
     - Write data
   * - ``m_axi_wstrb``
     - out
     - 64
     - Byte strobes, never all zero
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of a write burst
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - Write data handshake
   * - ``m_axi_bid``
     - in
     - 5
     - Write response ID
   * - ``m_axi_bresp``
     - in
     - 2
     - Write response
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     - Write response handshake
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1, 1
     - Read address handshake
   * - ``m_axi_rid``
     - in
     - 5
     - Read data ID
   * - ``m_axi_rdata``
     - in
     - 512
     - Read data
   * - ``m_axi_rresp``
     - in
     - 2
     - Read response per beat
   * - ``m_axi_rlast``
     - in
     - 1
     - Last beat of a read burst
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1, 1
     - Read data handshake
   * - ``irq``
     - out
     - 8
     - One level interrupt per cell

AXI4 manager
------------

Every burst is INCR with 64-byte beats, 1 to 16 beats long, starts on a 64-byte
boundary and never crosses a 4 KiB boundary. At most 16 reads and 8 writes are
outstanding. Every outstanding transaction has its own ID (reads use 0 to 15,
writes 0 to 7 on the write channels), so the memory may return responses in any
order and may interleave the read data of different IDs. The block presents
the W beats of a burst only after that burst's AW handshake, and in AW order.
The memory may hold any response for any time, but a read or write response
that the memory holds stalls the jobs of every cell until it returns.

Write strobes are partial only on the first and last beat of a burst. The
block writes only bytes that belong to an LLR buffer, a SINR record or a
completion record, so padding bytes in memory are never written. Every LLR
byte and every SINR record of a job is written at most once.

A response of OKAY or EXOKAY is a success. SLVERR and DECERR are errors. Their
effect is described in `Errors, aborts and deadlines`_.

Register access
---------------

The AXI4-Lite port handles one write and one read at a time. The next write
address and data are accepted only after the previous write response has been
taken, and the next read address only after the previous read data. AW and W
may arrive in either order or together. Address bits [1:0] are ignored. A write
takes effect only when ``s_axil_wstrb`` is 4'b1111. A write with any other
strobe pattern changes nothing and is still answered with OKAY.

A write takes effect at the clock edge that raises ``s_axil_bvalid`` for it.
The read data is sampled at the clock edge that raises ``s_axil_rvalid``, so a
read that completes at the same edge as a write returns the value from before
the write. Reads and writes to addresses that are not listed return 0 and have
no effect. Writes to read-only registers and to read-only bits are ignored.
Every response is OKAY.

Registers
=========

The register space is 4 KiB. Global registers are placed at 0x000 and the
context of cell ``n`` (0 to 7) at ``0x100 + n*0x80``. All reset values are 0
unless the table says otherwise. Reserved bits read as 0.

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x444C4D31
     - Block identifier ("DLM1")
   * - 0x004
     - PARAMS
     - RO
     - see text
     - [5:0] ``N_STREAMS``, [12:8] ``N_LAYERS``, [18:16] ``N_ENGINES``
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] enable
   * - 0x00C
     - STATUS
     - RO
     - 1
     - [0] idle
   * - 0x010
     - IRQ_SUMMARY
     - RO
     - 0
     - [7:0] current value of ``irq[7:0]``

PARAMS reads 0x00041020 at full size and 0x00010410 at reduced size.

A cell fetches descriptors only while both the global enable and its own
enable are set. Clearing the global enable stops new descriptor fetches in
every cell. Jobs already fetched, and a fetch that a cell has already
requested, run to the end and write their completions, and aborts in progress
continue.

STATUS.idle is 1 when no cell is busy (cell STATUS.busy is 0 in every cell)
and no AXI4 transaction is outstanding on the manager port. Note that with the
global enable set a cell can start a fetch in the cycle after idle was read,
so software clears the enable first when it needs the block to stay idle.

Cell registers
--------------

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - CTRL
     - RW
     - 0
     - [0] enable, [1] abort_on_deadline, [2] abort
   * - 0x04
     - STATUS
     - RO
     - 0
     - [0] busy, [1] aborting, [2] halted, [3] deadline miss
   * - 0x08
     - WIN_BASE_LO
     - RW, locked
     - 0
     - [31:6] window base bits [31:6], [5:0] read 0
   * - 0x0C
     - WIN_BASE_HI
     - RW, locked
     - 0
     - [7:0] window base bits [39:32]
   * - 0x10
     - WIN_LIMIT_LO
     - RW, locked
     - 0x0000003F
     - [31:6] window limit bits [31:6], [5:0] read 0x3F
   * - 0x14
     - WIN_LIMIT_HI
     - RW, locked
     - 0
     - [7:0] window limit bits [39:32]
   * - 0x18
     - WEIGHT
     - RW
     - 1
     - [3:0] weight, 1 to 8
   * - 0x1C
     - DEADLINE
     - RW
     - 0
     - [31:0] default deadline in cycles, 0 for none
   * - 0x20
     - DRING_BASE_LO
     - RW, locked
     - 0
     - [31:6] descriptor ring base bits [31:6], [5:0] read 0
   * - 0x24
     - DRING_BASE_HI
     - RW, locked
     - 0
     - [7:0] descriptor ring base bits [39:32]
   * - 0x28
     - DRING_SIZE
     - RW, locked
     - 2
     - [10:0] entries, a power of two from 2 to 1024
   * - 0x2C
     - DRING_PROD
     - RW
     - 0
     - [10:0] producer index, a write is a doorbell
   * - 0x30
     - DRING_CONS
     - RO
     - 0
     - [10:0] consumer index
   * - 0x34
     - CRING_BASE_LO
     - RW, locked
     - 0
     - [31:5] completion ring base bits [31:5], [4:0] read 0
   * - 0x38
     - CRING_BASE_HI
     - RW, locked
     - 0
     - [7:0] completion ring base bits [39:32]
   * - 0x3C
     - CRING_SIZE
     - RW, locked
     - 2
     - [10:0] entries, a power of two from 2 to 1024
   * - 0x40
     - CRING_PROD
     - RO
     - 0
     - [10:0] completions written
   * - 0x44
     - CRING_CONS
     - RW
     - 0
     - [10:0] completions consumed by software
   * - 0x48
     - IRQ_STATUS
     - W1C
     - 0
     - [0] completion, [1] ring error, [2] deadline miss
   * - 0x4C
     - IRQ_ENABLE
     - RW
     - 0
     - [2:0] enables for the IRQ_STATUS bits
   * - 0x50
     - COALESCE
     - RW
     - 0
     - [7:0] count, [31:8] timer in cycles
   * - 0x54
     - ERR_CODE
     - RO
     - 0
     - [7:0] code of the last ring error
   * - 0x58
     - ERR_ADDR_LO
     - RO
     - 0
     - [31:0] address of the last ring error
   * - 0x5C
     - ERR_ADDR_HI
     - RO
     - 0
     - [7:0] address bits [39:32]
   * - 0x60
     - CNT_CYCLES
     - RO
     - 0
     - Engine cycles charged
   * - 0x64
     - CNT_ITERS
     - RO
     - 0
     - LAS iterations used
   * - 0x68
     - CNT_DEGRADED
     - RO
     - 0
     - Degraded REs
   * - 0x6C
     - CNT_DLMISS
     - RO
     - 0
     - Deadline misses
   * - 0x70
     - CNT_JOBS
     - RO
     - 0
     - Completion records written, counted with CRING_PROD

The registers marked *locked* hold the cell context. They can be written only
while the cell is disabled (CTRL.enable is 0) and not busy (STATUS.busy is 0).
A write at any other time is ignored and the register reads back its old
value. A write of DRING_SIZE or CRING_SIZE with a value that is not a power of
two from 2 to 1024 is also ignored. A write of WEIGHT with 0 or a value above
8 is ignored.

Writing DRING_SIZE (with a legal value, while unlocked) clears DRING_PROD and
DRING_CONS. Writing CRING_SIZE likewise clears CRING_PROD and CRING_CONS.
Writing a base register leaves the indices alone.

The window is the inclusive byte range [WIN_BASE, WIN_LIMIT]. Because the low
six bits of WIN_BASE read 0 and those of WIN_LIMIT read 0x3F, the window always
covers whole 64-byte lines. A window with WIN_LIMIT below WIN_BASE is empty and
every access of the cell fails the window check.

WEIGHT, DEADLINE, COALESCE, IRQ_ENABLE and CRING_CONS can be written at any
time. A new WEIGHT is used from the next deficit refill. A new DEADLINE applies
to descriptors fetched after the write. A new COALESCE applies from the next
cycle.

The counters are 32 bits wide, wrap at 2^32 and are cleared only by reset.

CTRL
^^^^

.. list-table::
   :header-rows: 1
   :widths: 8 20 60

   * - Bit
     - Name
     - Behaviour
   * - 0
     - enable
     - 1 lets the cell fetch descriptors. Writing 0 stops new fetches, and jobs
       already fetched finish normally. A fetch the cell has already
       requested (at most one) is still issued after the write, and its
       descriptor runs normally. Writing 1 clears STATUS.halted. A
       write of 1 while the cell is aborting is ignored.
   * - 1
     - abort_on_deadline
     - 1 kills a job of this cell when it misses its deadline.
   * - 2
     - abort
     - Writing 1 starts an abort (see `Abort`_) and clears enable. Reads 1
       while the abort runs. Writing 0 has no effect, and writing 1 during an
       abort is ignored.

A write that sets both abort and enable starts the abort and leaves enable at 0.

STATUS
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 8 20 60

   * - Bit
     - Name
     - Meaning
   * - 0
     - busy
     - The cell has a descriptor fetch outstanding, a fetched descriptor whose
       completion has not been written, or an abort in progress.
   * - 1
     - aborting
     - An abort is in progress (same as CTRL.abort).
   * - 2
     - halted
     - The cell stopped on a ring error. Cleared by writing CTRL.enable = 1.
   * - 3
     - deadline miss
     - A job of the cell has missed its deadline. Sticky, cleared together with
       IRQ_STATUS[2].

Rings
=====

Each cell owns one descriptor ring and one completion ring in memory. Both
use indices that run modulo ``2*SIZE``, so that the extra bit tells a full
ring from an empty one. Index ``i`` refers to entry ``i mod SIZE``. Register
bits of an index above ``2*SIZE - 1`` are ignored on a write and read as 0.

Descriptor ring and doorbell
----------------------------

Descriptor ``i`` is read from ``DRING_BASE + 64*(i mod DRING_SIZE)``. Software
writes the descriptors into memory and then writes the new producer index to
DRING_PROD. That write is the doorbell, and the edge that raises
``s_axil_bvalid`` for it is the doorbell time used for deadlines, for C3 and
for the latency figure. A write that leaves DRING_PROD unchanged posts nothing.
The number of posted descriptors is
``(DRING_PROD - DRING_CONS) mod 2*DRING_SIZE``. A doorbell that makes this
number larger than DRING_SIZE is a software error and halts the cell with ring
error 0x84. The index written is kept in that case. For this check a
descriptor whose read has been issued already counts as taken, although
DRING_CONS steps only some cycles after its data (below). For example, with
descriptors 0 and 1 posted and the read of descriptor 1 issued, a doorbell
that writes DRING_PROD = 1 posts 15 in a ring of 8 and halts the cell, however
soon after the read it comes. A cell fetches nothing while more than
DRING_SIZE descriptors are posted.

DRING_CONS counts the descriptors the block has taken. It advances when a
descriptor's read data has arrived, or when an abort completes the descriptor
without reading it. For a descriptor read it takes the new value at the fourth
edge after the R handshake of the descriptor's beat, so a register read
sampled at that edge still returns the old value. It steps a cycle later for
each status of another read that dl_dma presents first (see `Abort`_).
Software must not change a descriptor in memory before its completion has been
written, because the block can read it at any time until then. Descriptors are
read with single-beat bursts.

A doorbell can be written at any time. While the cell is disabled, halted or
aborting the producer index moves and the descriptors wait until the cell is
enabled again.

Completion ring
---------------

Completion ``j`` is written to ``CRING_BASE + 32*(j mod CRING_SIZE)`` as half of
one 64-byte beat with the other half's strobes clear. CRING_PROD advances by
one when the record's write response has returned OKAY, at the third edge
after the B handshake of that response. Completions of one cell are written in
the ring order of their descriptors.

Software reads the records and then writes CRING_CONS. It must keep CRING_CONS
between its old value and CRING_PROD, modulo ``2*CRING_SIZE``. Otherwise the
block can overwrite records that have not been read.

A cell takes a descriptor (fetches it, or completes it as aborted) only after
it has reserved a completion entry for it. A reservation is possible while
``(CRING_PROD + reserved - CRING_CONS) mod 2*CRING_SIZE < CRING_SIZE``, where
``reserved`` counts the descriptors taken whose completion has not yet been
written. A full completion ring therefore stalls only its own cell, and a
completion record never overwrites an entry that software has not consumed. A
write of CRING_CONS is seen by the reservation from the next cycle.

Descriptor
==========

A descriptor is 64 bytes, one 512-bit beat, made of sixteen little-endian
32-bit words W0 to W15. Every bit not listed is reserved and must be 0.

.. list-table::
   :header-rows: 1
   :widths: 8 12 20 50

   * - Word
     - Bits
     - Field
     - Meaning
   * - W0
     - [2:0]
     - cell
     - Must equal the ring's cell
   * - W0
     - [8]
     - mode
     - 0 mmse, 1 las
   * - W0
     - [31:16]
     - slot
     - NR slot number, returned in the completion
   * - W1
     - [8:0]
     - prb_start
     - First PRB, 0 to 272
   * - W1
     - [24:16]
     - prb_count
     - PRBs, 1 to 273, with prb_start + prb_count <= 273
   * - W2
     - [3:0]
     - symbols
     - OFDM symbols, 1 to 14
   * - W2
     - [13:8]
     - streams
     - Receive streams, 1 to ``N_STREAMS``
   * - W2
     - [20:16]
     - layers
     - Layers, 1 to ``N_LAYERS`` and at most streams
   * - W2
     - [25:24]
     - chblk
     - Channel block size: 0 is 1 PRB, 1 is 2 PRB, 2 is 4 PRB
   * - W3
     - [2l+1:2l]
     - qm
     - Modulation of layer l: 0 QPSK, 1 16QAM, 2 64QAM, 3 256QAM
   * - W4
     - [15:0]
     - tp
     - Transform precoding, bit l for layer l
   * - W4
     - [20:16]
     - cap
     - Iterations per RE, 1 to 16 (also for mmse jobs)
   * - W5
     - [31:0]
     - iter_budget
     - LAS iterations for the whole job
   * - W6
     - [31:0]
     - deadline
     - Cycles from the doorbell, 0 takes the cell's DEADLINE
   * - W7
     - [31:0]
     - llr_stride
     - Bytes between layer buffers
   * - W8
     - [31:0]
     - iq_lo
     - IQ address bits [31:0]
   * - W9
     - [31:0]
     - h_lo
     - H address bits [31:0]
   * - W10
     - [31:0]
     - noise_lo
     - Noise address bits [31:0]
   * - W11
     - [31:0]
     - llr_lo
     - LLR address bits [31:0]
   * - W12
     - [31:0]
     - sinr_lo
     - SINR address bits [31:0]
   * - W13
     - [7:0], [15:8], [23:16], [31:24]
     - iq_hi, h_hi, noise_hi, llr_hi
     - Address bits [39:32]
   * - W14
     - [7:0]
     - sinr_hi
     - SINR address bits [39:32]
   * - W15
     - [31:0]
     - tag
     - Software tag, returned in the completion

Below, ``qm_l`` is the number of bits per symbol of layer l (2, 4, 6 or 8),
``chblk`` is the block size in PRBs and ``nblocks = ceil(prb_count/chblk)``.

Validation
----------

Every descriptor is checked before any of its data is read. A descriptor that
fails gets one completion with status 1 (descriptor error) or 4 (window
error), the code of the failed check in C0[15:8], and no data is read or
written. When several checks fail, the lowest code is reported. Checks 0x01
to 0x0F are format checks. The window checks 0x10 to 0x14 are made only when
every format check has passed.

.. list-table::
   :header-rows: 1
   :widths: 8 8 60

   * - Code
     - Status
     - The descriptor fails when
   * - 0x01
     - 1
     - cell differs from the ring's cell
   * - 0x02
     - 1
     - a reserved bit in W0, W1, W2, W4 or W14 is set
   * - 0x03
     - 1
     - prb_start > 272
   * - 0x04
     - 1
     - prb_count is 0 or above 273
   * - 0x05
     - 1
     - prb_start + prb_count > 273
   * - 0x06
     - 1
     - symbols is 0 or above 14
   * - 0x07
     - 1
     - streams is 0 or above ``N_STREAMS``
   * - 0x08
     - 1
     - layers is 0 or above ``N_LAYERS``
   * - 0x09
     - 1
     - layers > streams
   * - 0x0A
     - 1
     - chblk is 3
   * - 0x0B
     - 1
     - cap is 0 or above 16
   * - 0x0C
     - 1
     - a qm code or tp bit of an unused layer (l >= layers) is non-zero
   * - 0x0D
     - 1
     - any of the five addresses is not a multiple of 64
   * - 0x0E
     - 1
     - layers >= 2 and llr_stride is not a multiple of 64
   * - 0x0F
     - 1
     - layers >= 2 and llr_stride is below the size of the largest layer
       buffer, ``max over l of symbols*prb_count*12*qm_l``
   * - 0x10
     - 4
     - the IQ extent leaves the window
   * - 0x11
     - 4
     - the H extent leaves the window
   * - 0x12
     - 4
     - the noise extent leaves the window
   * - 0x13
     - 4
     - the extent of any layer's LLR buffer leaves the window
   * - 0x14
     - 4
     - the SINR extent leaves the window

With one layer, llr_stride is not used and may hold any value. The block does
not check buffers for overlap. iter_budget and deadline may take any value.

Each extent below starts at its buffer address and is compared as a whole
against the window, with enough bits that an extent running past 2^40 fails.
An extent ``[a, a + e - 1]`` passes when ``a >= WIN_BASE`` and
``a + e - 1 <= WIN_LIMIT``.

.. list-table::
   :header-rows: 1
   :widths: 14 60

   * - Buffer
     - Padded extent ``e`` in bytes
   * - IQ
     - ``prb_count * tile_stride``
   * - H
     - ``nblocks * block_stride``
   * - noise
     - ``ceil(4*nblocks / 64) * 64``
   * - LLR, layer l
     - ``ceil(symbols*prb_count*12*qm_l / 64) * 64``, at ``llr + l*llr_stride``, for every l < layers
   * - SINR
     - ``ceil(32*nblocks / 64) * 64``

Memory layouts
==============

All data is little endian. A job covers the PRBs ``prb_start`` to
``prb_start + prb_count - 1``. Inside a job we number PRBs from 0 (``t`` below
is ``PRB - prb_start``) and symbols from 0 to ``symbols - 1``. The symbols are
the job's own data symbols, packed by software. An RE is addressed by its
subcarrier ``sc`` (0 to 11) within the PRB, and ``r = 12*t + sc`` is its
subcarrier index within the job.

IQ
--

IQ is tile-major, ``[prb][symbol][subcarrier][stream]``. Each stream sample is
one 32-bit word with I in [15:0] and Q in [31:16], both signed. The RE stride
``re_stride`` is 64 bytes when streams <= 16 and 128 bytes otherwise, and the
words after the last stream of an RE are padding that the block ignores.

* ``tile_stride = ceil(symbols*12*re_stride / 1024) * 1024``
* address of stream m of RE (t, s, sc) = ``iq + t*tile_stride + (12*s + sc)*re_stride + 4*m``

H
-

H is ``[block][layer][stream]``, one 32-bit word per entry with I in [15:0]
and Q in [31:16]. H holds the same units as the IQ samples. Entry (l, m) is the
gain from layer l to stream m.

* ``layer_stride`` is 64 bytes when streams <= 16 and 128 bytes otherwise
* ``block_stride = ceil(layers*layer_stride / 1024) * 1024``
* address of entry (b, l, m) = ``h + b*block_stride + l*layer_stride + 4*m``

Blocks are counted from the job's first PRB. Block b covers the job's PRBs
``b*chblk`` to ``min((b+1)*chblk, prb_count) - 1``, so the last block of a job
can be shorter than the others.

Noise
-----

One unsigned 32-bit word per block, the noise variance of block b at
``noise + 4*b``.

LLR
---

Layer l has its own buffer at ``llr + l*llr_stride`` of
``symbols*prb_count*12*qm_l`` bytes. The bytes run by symbol, then by
subcarrier index r, then by bit, so bit k (0 to ``qm_l - 1``, in the NR bit
order of the layer's modulation) of RE (r, s) is at byte
``(s*prb_count*12 + r)*qm_l + k``. Each LLR is a signed byte, and a positive
value means bit 0 is more likely.

SINR
----

The record of block b is 32 bytes at ``sinr + 32*b``. It holds sixteen
16-bit values in two's complement, layer l at byte ``2*l``, in the format of
*Delos-MIMO numerics* (SINR in dB). Values of layers at or above ``layers``
are 0.

Example: a full-rank 32x16 job
------------------------------

We take the capacity job in cell 2, whose window is
0x2_4000_0000 to 0x2_47FF_FFFF. It covers 273 PRBs from PRB 0, 12 symbols, 32
streams, 16 layers and 1-PRB blocks. Layers 0 to 3 are 64QAM, 4 to 7 16QAM, 8
to 11 QPSK and 12 to 15 256QAM.

.. list-table::
   :header-rows: 1
   :widths: 10 16 50

   * - Word
     - Value
     - Content
   * - W0
     - 0x00090102
     - cell 2, las, slot 9
   * - W1
     - 0x01110000
     - prb_start 0, prb_count 273
   * - W2
     - 0x0010200C
     - 12 symbols, 32 streams, 16 layers, chblk 1 PRB
   * - W3
     - 0xFF0055AA
     - qm codes 2,2,2,2,1,1,1,1,0,0,0,0,3,3,3,3
   * - W4
     - 0x00100000
     - no transform precoding, cap 16
   * - W5
     - 0x00061A80
     - iter_budget 400,000
   * - W6
     - 0x000249F0
     - deadline 150,000
   * - W7
     - 0x0004CC80
     - llr_stride 314,496
   * - W8 to W12
     - 0x40000000, 0x40800000, 0x40900000, 0x41000000, 0x40910000
     - iq, h, noise, llr, sinr bits [31:0]
   * - W13, W14
     - 0x02020202, 0x00000002
     - address bits [39:32]

The RE stride is 128 bytes, a tile holds 12*12*128 = 18,432 bytes, already a
whole number of KiB, so the tile stride is 18,432 and the IQ extent is
273*18,432 = 5,031,936 bytes. The layer stride is 128 bytes and a block holds
2,048 bytes, so the H extent is 559,104 bytes. There are 273 blocks, so the
noise extent is 1,152 bytes (1,092 rounded up) and the SINR extent 8,768 bytes
(8,736 rounded up). A 256QAM layer buffer holds 12*273*12*8 = 314,496 bytes,
which is the smallest legal llr_stride here. A QPSK layer buffer holds 78,624
bytes and its padded extent is 78,656.

Some addresses:

* stream 20 of PRB 5, symbol 3, subcarrier 7 is read at 0x2_4001_7DD0
  (0x2_4000_0000 + 5*18,432 + 43*128 + 80)
* H entry of block 5, layer 9, stream 20 is at 0x2_4080_2CD0
* the eight LLRs of layer 13 for that RE (r = 67) start at 0x2_413F_97B8
  (``llr + 13*314,496 + (3*3,276 + 67)*8``)
* the last LLR byte of layer 15 is at 0x2_414C_C7FF, inside the window

Example: a 16x4 job
-------------------

This job is in cell 5 with the window 0x0_8000_0000 to 0x0_8003_FFFF. It runs
in both builds. It covers PRBs 100 to 109 (prb_start 100, prb_count 10), 14
symbols, 16 streams, 4 layers with QPSK, 16QAM, 64QAM and 256QAM, and 4-PRB
blocks, in las mode. The descriptor words W0 to W3 are 0x00030105, 0x000A0064,
0x0204100E and 0x000000E4.

.. list-table::
   :header-rows: 1
   :widths: 12 18 18 40

   * - Buffer
     - Address
     - Padded extent
     - Derivation
   * - IQ
     - 0x0_8000_0000
     - 112,640
     - RE stride 64, tile 14*12*64 = 10,752 rounded to 11,264, times 10 PRBs
   * - H
     - 0x0_8002_0000
     - 3,072
     - 4 layers of 64 bytes = 256, rounded to 1,024, times 3 blocks
   * - noise
     - 0x0_8002_1000
     - 64
     - 3 words = 12 bytes
   * - SINR
     - 0x0_8002_1040
     - 128
     - 3 records = 96 bytes
   * - LLR
     - 0x0_8002_2000
     - 3,392, 6,720, 10,112, 13,440
     - ``14*120*qm_l`` bytes for qm_l = 2, 4, 6, 8 (3,360 to 13,440)

The largest layer buffer is 13,440 bytes, so llr_stride must be at least
13,440 (0x3480). With that stride the layer 3 buffer starts at 0x0_8002_BD80
and ends at 0x0_8002_F1FF. With llr_stride = 10,112 the descriptor fails with
code 0x0F. The three blocks cover job PRBs 0 to 3, 4 to 7 and 8 to 9
(absolute PRBs 100 to 109), and the noise word of the short last block is at
0x0_8002_1008.

Job execution
=============

Search and budget
-----------------

The numeric results of a job are defined in *Delos-MIMO numerics*. The rules
below also decide the iteration and degraded counts of the completion, so they
are given here.

* One iteration is one pass of an RE through the lanes, including the final
  pass that finds no move.
* The REs of a job are ordered by PRB, then symbol, then subcarrier.
* RE number i gets the allowance ``a_i = min(cap, iter_budget - U_i)``, where
  ``U_i`` is the number of iterations used by all earlier REs of the job
  (``a_i`` is never below 0).
* An RE that converges (a pass finds no move) within ``a_i`` iterations keeps
  its search result. So does an RE that uses all ``a_i`` iterations when
  ``a_i = cap``.
* An RE with ``a_i < cap`` that does not converge, or with ``a_i = 0``, falls
  back to MMSE soft bits and is counted as degraded.
* The iterations an RE used count in every case.

Jobs with mode 0 (mmse) use no iterations and have no degraded REs. A las job
in which every layer is transform-precoded is run as an mmse job.

For example, take cap 4 and iter_budget 10. RE 0 gets 4 and converges after
3. RE 1 gets 4 and uses all 4 without converging, and keeps its result because
its allowance was the cap. RE 2 gets 3, uses all 3 without converging and is
degraded. Every later RE gets 0 and is degraded. The completion reports 10
iterations and the degraded REs from RE 2 on.

The results never depend on timing, because hardware gives an RE its
allowance only once ``a_i`` is certain, gives the REs of one job their
allowances in RE order, and lets an RE search ahead of its allowance only as
far as it is certain to reach. For each job it keeps the iterations used by
its REs that have left the search (``used``), the number of its REs searching
with an allowance (``searching``), the sum of their allowances
(``outstanding``) and the slack ``iter_budget - used - outstanding``. An RE
that reaches the search engines with ``parked`` earlier REs of its job waiting
gets, by the first rule that holds:

* the cap, when ``parked = 0`` and the slack is at least the cap,
* the slack, when ``parked = 0`` and ``searching = 0``,
* 0, when ``iter_budget - used - searching <= parked``, because every RE
  still searching and every waiting RE that gets an allowance uses at least
  one iteration.

Otherwise the RE is parked. It takes a context of an engine, and the REs
behind it, of its own job and of every other job, keep entering the engines.
A parked RE searches up to its certain slack, the part of its allowance that
no earlier RE of its job can take away. For the oldest parked RE of a job
this is the slack, because the REs ahead of it use at most their allowances.
For every other parked RE it is 0, because the oldest one may still get the
cap, which is more than the slack while it waits. The certain
slack of the oldest parked RE grows as REs ahead of it return iterations, and
its search limit is raised with it.

A parked RE that converges within its certain slack leaves with its search
result and the iterations it used, without waiting for its allowance. This is
the result that its final allowance would give, because a search with a
larger allowance makes the same moves. A parked RE that reaches its certain
slack without converging waits in its context. The oldest parked RE of a job gets
its allowance by the same rules, with ``parked = 0``, once one of them holds.
It then searches on from where it stopped, or leaves when it has already used
the whole allowance (with allowance 0 it leaves with no iteration). The other
parked REs of the job follow in RE order. At most one parked RE gets its
allowance or a raised limit per cycle. An allowance goes to the lowest job
slot among those that can get one, and a limit is raised only in a cycle in
which no job can get an allowance, again for the lowest job slot.

A job parks at most ``8 x N_ENGINES`` REs, half of all contexts, so one job
that waits leaves at least half of the contexts to the others. An RE that
would be parked beyond that limit is held at the input of the engines, and
the REs behind it wait as well until the oldest parked RE of its job has its
allowance or has left. An RE enters an engine only when the engine has a free
context or a context whose RE has its allowance, so an RE with an allowance
always reaches a context and leaves.

A parked RE waits only for REs of its own job that already have an
allowance, never for another parked RE or for a free context. The oldest
parked RE of a job therefore gets its allowance or leaves within
``32 x cap + 320`` cycles of becoming the oldest (832 cycles with cap 16),
also when every context of every engine holds a parked RE. A held RE is taken
within the same bound from the start of its hold. Cycles in which the
soft-output stage holds off a search result are not counted. A job whose
iter_budget covers all its REs at the full cap never parks.

For example, take cap 16 and iter_budget 20, with REs 0 to 2 of one job
arriving back to back. RE 0 gets 16, which leaves a slack of 4. RE 1 finds RE
0 searching and ``20 - 0 - 1 = 19`` above its 0 parked REs, so it is parked
and may search 4 iterations. RE 2 is parked behind it (19 is above 1) with a
certain slack of 0. REs of other jobs enter the engines meanwhile.

* Say RE 1 converges after 2 iterations. It leaves with its result, and RE 2
  becomes the oldest parked RE with a certain slack of ``20 - 2 - 16 = 2``.
  RE 2 does not converge in those 2 iterations and waits. RE 0 converges
  after 3 iterations, which leaves a slack of ``20 - 5 = 15`` with nothing
  searching, so RE 2 gets 15 and searches on from its third iteration.
* Say instead that RE 1 uses its 4 iterations without converging and waits.
  RE 0 converges after 3 iterations, the slack becomes 17, and RE 1 gets 16
  and searches on from its fifth iteration. RE 2 is now the oldest parked RE,
  with a certain slack of ``20 - 3 - 16 = 1``, and searches 1 iteration. RE 1
  uses all 16 iterations without converging and keeps its result. If RE 2
  converged in its iteration, it has left with its result. Otherwise it gets
  the last iteration, has used it already and leaves degraded. An RE of the
  job that arrives after that finds ``20 - 19 - 1 = 0`` and gets 0 at once.

In both cases the allowances, results and counts are those of the rule
``a_i = min(cap, iter_budget - U_i)``, whatever the timing.

A job that runs out of budget mid-tile goes the same way on a larger scale.
Once the budget nears its end, the slack falls below the cap while up to 64
REs of the job search at the cap. The next RE is parked with the slack as its
limit, and the REs behind it with a limit of 0. Each time the oldest one
converges within its limit, the next one becomes the oldest with what is
left. As the REs ahead leave and return what they did not use, the oldest
parked RE gets the cap while the slack covers it, and the exact remainder
once nothing of the job is searching. When ``iter_budget - used - searching``
is no more than the REs parked, every later RE gets 0 at once and takes the
bypass. An RE that arrives while the job has ``8 x N_ENGINES`` REs parked is
held at the input, which happens when the oldest parked RE stays at its limit
while that many more REs of the job arrive.

Parking can be seen inside dl_las (``u_las`` in ``dl_top``), where a testbench
may probe it:

.. list-table::
   :header-rows: 1

   * - Signal
     - Asserted
   * - ``park_valid``, ``park_job``
     - for one cycle as an RE of job slot ``park_job`` is parked
   * - ``resolve_valid``, ``resolve_job``, ``resolve_allowance``
     - for one cycle as the oldest parked RE of ``resolve_job`` gets its
       allowance
   * - ``early_leave``
     - one bit per job slot, for one cycle as the oldest parked RE of that job
       is counted off after it left converged without an allowance
   * - ``hold_valid``
     - in every cycle an RE is held at the input, with its job slot on
       ``park_job``
   * - ``engine_take_valid``, ``engine_take_job``
     - for one cycle as an RE of ``engine_take_job`` enters an engine, parked
       or with an allowance

The count of parked REs of a job rises with ``park_valid`` and falls with
``resolve_valid`` and ``early_leave``. Several jobs can have a bit of
``early_leave`` set in one cycle, beside a decision for another job. The
bound checker of dl_las asserts the rules
(``a_wait_exact``, ``a_allowance_exact``, ``a_limit_exact``,
``a_raise_exact``) and the bounds (``a_wait_bounded`` for the oldest parked
RE, ``a_hold_bounded`` for a held RE).

Scheduling and sharing
----------------------

A job is cut into tiles of one PRB across all its symbols. Tiles are started in
PRB order and each cell runs at most two jobs at a time. The scheduler gives a
cell turns of up to eight consecutive tiles of one job, always whole channel
blocks. Only the first and the last turn of a job can be shorter. The first
turn takes the PRBs beyond a multiple of eight, rounded up to whole blocks,
and every later turn takes eight tiles, or what is left at the end. A job of
273 PRBs in 1-PRB blocks is therefore taken as one tile and then 34 turns of
eight, and a job of 10 PRBs in 4-PRB blocks as turns of 4 and 6 tiles. The
short turn comes first because a turn's LLR rows are written only once all
its tiles are staged, so a job that ended on a short turn would wait for two
drains after its last search.

Each cell is charged for what it used. The cycle charge of a tile is the
larger of its share of its block's dl_chan cycles (the block's cycles divided
by the tiles in the block, rounded up) and its dl_mf cycles. dl_mf takes
``ceil(streams/MF_COLS) + 1`` cycles per RE, plus one for a las job with
transform-precoded layers and at least one layer that is not. The iteration
charge is the number of LAS iterations. The combined charge of a cell is its
cycle charge plus its iterations divided by ``N_ENGINES``. CNT_CYCLES and
CNT_ITERS count the two parts. Cycles are counted when a tile is admitted and
iterations when an RE leaves the search.

The block's dl_chan cycles are a constant of the build, the back-to-back time
of a full block: 391 cycles at full size and 101 at reduced size. For example, a
32x16 tile of 12 symbols in a 1-PRB block is charged ``max(391, 144*3) = 432``
cycles, and a 6-symbol tile of the same shape in a 4-PRB block
``max(98, 72*3) = 216``.

Every cell with a job in flight holds a credit, counted per unit of weight in
units of ``1/(840*N_ENGINES)`` cycle. A charge is divided by the cell's weight
as it is counted: it is multiplied by ``840/w``, which is an integer for every
weight from 1 to 8 (840 is their least common multiple), so no rounding error
builds up however long a cell runs. The credit is 30 bits wide with sign and
saturates at ``-2^29`` units. The scheduler runs in rounds of quantum
``Q = 64`` cycles. A round ends each time the cells with a job in flight have
together been charged ``Q*sum(w)`` cycles since the last round ended, and then
every such cell gets ``Q`` cycles of credit. At most one round ends per cycle,
and charges beyond it wait in the round accumulator for the next. A credit is
held at or below eight refills (``A = 512`` cycles), so a cell that has a job
in flight but cannot take turns banks little. A new WEIGHT is used from the
next refill. WEIGHT is never 0, because a write of 0 is ignored.

A cell is owed a turn while its credit is at least 0, because the refills
have then covered everything it was charged. A turn goes to a cell that asks
for one and is owed one, and among several such cells to the one with the
highest rank, which is its credit less a lead of ``A/(2*w)``. Only when no
cell that asks is owed a turn does the turn go to the cell with the most
credit. Ties go to the cell that follows the last one served in round-robin
order.

The lead lets an owed heavy cell go ahead of an owed light cell that holds up
to ``A/2`` more credit, because a heavy cell falls behind its share w times as
fast while it waits. Because the lead is at most half the cap, a cell at the
cap still ranks above every owed cell with less than half the cap, so it does
not wait there long. For example, with eight backlogged cells weighted
4:2:1:1:1:1:1:1 and equal turns, the weight-4 cell takes four turns in every
twelve and the weight-2 cell two, and the weight-1 cells take the turns
between them. In a trace of the sharing case with equal shapes the weight-4
cell waits at most four turns between two of its turns, against six under the
earlier rule below, and its worst combined share over a 333,000-cycle window
was 0.3258. With the cells' requests registered at their edge and the tile
admission answered from registers it is 0.3245 (``make sharing``), within the
2 points. In the earlier trace 172 of the 378 picks after the
first 20 still found no owed cell asking and went to the most credit, partly
because the cells lost 11,219 cycles of charge at the cap in their first
turns, which lowers the mean credit per unit of weight by 935 cycles (see the
Fairness bound below).

The pick used to go to the cell with the most credit, owed or not. With equal
shapes each weight-1 cell falls by a whole turn of credit when it is served,
so at many picks none of them was near the top. In a trace of the scheduler
over the sharing case with equal shapes, 207 of the 378 picks after the first
20 went to a cell with a negative credit, 28 of them to the weight-4 cell,
which gains back a turn four times as fast as a weight-1 cell. It took three
turns at every second turn and then waited five or six before its fourth (53
of its turns came two turns after the one before, 21 three and 25 five or
six), and in the worst 333,000-cycle window its combined share was 0.3201
against 0.3333. The other causes we traced were small. The weight-4 cell asked
again 3,267 to 4,273 cycles after its turn was taken, once its next job had
been fetched and validated, while a turn lasts about 3,800 cycles, so neither
the job boundary nor the limit of two jobs per cell kept the weight-4 cell
from a turn it was owed. After the start it lost 2,773 cycles of charge at the
cap over 1,420,000 cycles, about 0.2 points per window, most of it in the few
cycles between a pick near the cap and the charge of its first tile. The
weight-1 cells reach 0.0909 in some windows because a window holds eight of
their turns of eight tiles out of 88, which is within their 2 points.

The first turn of a job of an idle cell goes ahead of every other turn,
whatever the credits hold, and is charged like any other. A cell that becomes
idle has its credit set to 0, so it neither banks credit nor carries debt into
its next job.

Fairness bound
^^^^^^^^^^^^^^

The share of a cell ``c`` is its combined charge ``C`` over a window divided
by the window's total ``T`` over all cells. The bound below holds while every
cell in flight asks for turns, no WEIGHT changes, one round (``Q*sum(w)``
cycles) is at least the largest tile charge ``K``, and no credit has been lost
at the cap since the cells came into flight. Credit lost at the cap lowers the
share of the cell that lost it by the loss times w, and it lowers the balance
below by the same amount, so a cell picked when none is owed a turn can then
hold less than the bound assumes.

Because every charge lowers the credit by exactly ``840/w`` units per unit of
charge, the credits weighted by ``w`` always add up to minus the round
accumulator, which holds less than one round plus ``K``. Over a window, ``C - T*w/sum(w)`` is therefore ``w`` times the fall
of the cell's credit, plus less than ``w*Q + K*w/sum(w)`` from the rounds in
progress at the two ends.

The credit never exceeds ``A``. A cell takes a turn either owed, with a
credit of at least 0, or when no cell that asks is owed one, as the cell with
the most credit, and the balance puts the largest credit of all cells above
``-Q - K/sum(w)``. Either way the cell holds at least that much at the pick.
From the pick on, the cell is charged the turn, at most ``L``, and
the iterations of its REs that were admitted before the pick and had not yet
left the search. Those REs wait in the tile queue and input slots of dl_tile
(eight tiles), in dl_mf, in the engines or in dl_soft, so they belong to at
most two turns and bring at most ``2*P``. Every cycle the cell is charged
also counts towards the rounds, so of a charge ``X`` the cell gets back at
least ``X/sum(w) - Q - K/sum(w)`` in refills. Together, the deviation of a
backlogged cell over a window of any length is bounded by

``|C - T*w/sum(w)| <= w*(A + 3*Q) + 3*K*w/sum(w) + (1 - w/sum(w))*(L + 2*P)``

where ``L`` is the combined charge of the cell's largest turn, ``P`` the
iteration part of one of its turns (``iterations/N_ENGINES``) and ``K`` the
largest tile charge of any cell in flight. The bound holds at any window
length, and in points it shrinks as ``1/T``.

For example, take eight backlogged 32x16 cells weighted 4:2:1:1:1:1:1:1 with
12-symbol tiles in 1-PRB blocks at the accuracy SNR, where a search takes about
3.3 iterations per RE. A turn is charged ``L = 3,456 + 945`` cycles with
``P = 945`` and ``K = 432``, so the bound is 7,442 cycles for the weight-4
cell, 6,867 for the weight-2 cell and 6,579 for a weight-1 cell. At a pace of
470 cycles per tile, a 333,000-cycle window holds about 390,000 cycles of
combined charge, and the bounds come to 1.9, 1.8 and 1.7 points.

On pure noise at cap 16 a turn carries about ``P = 4,400`` cycles of
iterations, and the bound of a weight-4 noisy cell beside Rayleigh cells comes
to about 14,300 cycles. A 333,000-cycle window then holds about 450,000 cycles
of combined charge, so the bound is 3.2 points. The charge in flight is
then most of the bound. Charging iterations as the engines spend them would
take only the part already searched out of it, because the REs waiting in
dl_tile and dl_mf are still uncharged at the pick. Holding a cell back until
its earlier turns have left the search would take all of it, but a turn
leaves the search about two turns after its pick, so a cell could then take
no more than one turn in three while others ask, where a weight-2 cell beside
a weight-1 cell needs two in three. Shorter turns would cut ``L`` and ``P``
but double the LLR write bursts per tile. We keep full turns and charge
iterations as REs leave the search, so for a noisy weight-4 cell the 2-point
target rests on the measured share.

The table gives the bound of every cell of the three sharing cases of the
test plan, in cycles and in points of that cell's worst 333,000-cycle window,
as ``make sharing`` computes it from each cell's charge per turn. The
measured combined shares of the same run lie within 0.95 points of their
weights with equal and mixed shapes and within 1.19 points on noise.

.. list-table::
   :header-rows: 1
   :widths: 10 11 11 11 11 11 11 11 11

   * - Case
     - Cell 0
     - Cell 1
     - Cell 2
     - Cell 3
     - Cell 4
     - Cell 5
     - Cell 6
     - Cell 7
   * - equal
     - 7,502 (1.93)
     - 7,029 (1.79)
     - 6,784 (1.73)
     - 6,687 (1.72)
     - 6,747 (1.73)
     - 6,722 (1.73)
     - 6,723 (1.73)
     - 6,905 (1.77)
   * - mixed
     - 6,300 (1.58)
     - 5,545 (1.39)
     - 6,784 (1.70)
     - 5,968 (1.49)
     - 5,038 (1.25)
     - 3,071 (0.77)
     - 5,078 (1.28)
     - 6,032 (1.50)
   * - noise
     - 14,346 (3.15)
     - 7,029 (1.55)
     - 6,784 (1.51)
     - 6,687 (1.49)
     - 6,747 (1.51)
     - 6,722 (1.50)
     - 6,723 (1.50)
     - 6,905 (1.54)

A channel block is admitted as a whole. It starts in dl_chan only when its
first tile has been admitted to dl_tile and LLR and SINR staging is reserved
for every tile of the block. Turns and the doorbell fast path both admit whole blocks, so
the coefficient banks of dl_mf are never held by a block that cannot proceed.

A tile starts in the cycle ``m_axi_arvalid`` is first asserted for the first
read of its channel block, which is the block's first H, noise or IQ read,
whichever comes first. A cell is idle when it has no job in flight. When
an enabled idle cell rings its doorbell, its descriptor read and its first
channel-block read go ahead of queued reads.

Completion record
=================

Every descriptor taken by a cell gets exactly one completion record, of 32
bytes in eight little-endian words. The one exception is a cell that halts on
a completion ring error (see `Ring errors`_).

.. list-table::
   :header-rows: 1
   :widths: 8 12 60

   * - Word
     - Bits
     - Field
   * - C0
     - [7:0]
     - status
   * - C0
     - [15:8]
     - error code, 0 when the status is 0
   * - C0
     - [18:16]
     - cell
   * - C0
     - [24]
     - deadline missed
   * - C0
     - [25]
     - singular block seen (defined in *Delos-MIMO numerics*)
   * - C1
     - [31:0]
     - tag from W15
   * - C2
     - [31:0]
     - REs done, the REs whose LLRs were written
   * - C3
     - [31:0]
     - cycles from the doorbell to the issue of this record, saturating
   * - C4
     - [31:0]
     - LAS iterations used
   * - C5
     - [31:0]
     - degraded REs
   * - C6
     - [31:0]
     - error address bits [31:0]
   * - C7
     - [7:0]
     - error address bits [39:32]
   * - C7
     - [31:16]
     - slot from W0

All other bits are 0. For a job that completes with status 0, C2 is
``symbols*prb_count*12`` and C6, C7[7:0] are 0. The cycle count is not
predicted by the reference model.

An RE is counted in C2 when every LLR byte of its tile has been written and
acknowledged with OKAY. A job that is killed therefore reports a multiple of
``symbols*12``. Every LLR byte the block writes holds its correct value, so the
counted tiles of a killed job match the model exactly and the other bytes of
its buffers either hold their correct value or were not written. C4 and C5
count the job's own REs only, and C4 and C5 of a killed job count the REs that
left the search before the kill. Both start from 0 with each descriptor, so a
record that waits for the completion writer is not changed by the next job of
its job slot.

Status and error codes
----------------------

.. list-table::
   :header-rows: 1
   :widths: 8 20 30 40

   * - Status
     - Name
     - Error codes
     - Error address
   * - 0
     - ok
     - 0
     - 0
   * - 1
     - descriptor error
     - 0x01 to 0x0F (`Validation`_)
     - descriptor address in the ring
   * - 2
     - read error
     - 0x20 IQ, 0x21 H, 0x22 noise
     - address of the first beat with an error response
   * - 3
     - write error
     - 0x30 LLR or SINR write
     - address of the burst with the error response
   * - 4
     - window error
     - 0x10 to 0x14 (`Validation`_), 0x18 burst refused by the DMA window check
     - start of the extent, or of the refused burst (for 0x13 the start of
       the lowest failing layer's buffer, modulo 2^40)
   * - 5
     - aborted
     - 0x50 descriptor was read, 0x51 descriptor was not read
     - descriptor address in the ring
   * - 6
     - deadline kill
     - 0x60
     - descriptor address in the ring

For a descriptor error or a window error found by validation, C2, C4 and C5
are 0. For a completion with code 0x51 the tag and slot are 0, because the
descriptor was never read. Software matches it by its ring position.

Code 0x18 is a second line of defence. The DMA checks every burst as cut
against the window, and a job that passed validation cannot produce such a
burst while its window registers are locked.

Interrupts
==========

Each cell drives one level interrupt. ``irq[n]`` is registered and follows
``|(IRQ_STATUS & IRQ_ENABLE)`` of cell n one cycle later. IRQ_SUMMARY reads the
``irq`` outputs.

.. list-table::
   :header-rows: 1
   :widths: 8 16 60

   * - Bit
     - Event
     - Set when
   * - 0
     - completion
     - the coalescing rule below fires
   * - 1
     - ring error
     - the cell halts on a ring error
   * - 2
     - deadline miss
     - a job of the cell misses its deadline (see `Deadlines`_)

IRQ_STATUS bits are set whatever IRQ_ENABLE holds. Writing 1 clears a bit and
writing 0 leaves it. When a write of 1 and a new event for the same bit fall in
the same cycle, the event wins and the bit stays set.

Coalescing
----------

A completion is *pending* from the cycle CRING_PROD counts it until
IRQ_STATUS[0] is next set. Every time IRQ_STATUS[0] is set, all pending
completions stop being pending. The bit is set when either of these holds:

* the number of pending completions reaches ``count`` (``count`` of 0 or 1
  means every completion sets the bit at once), or
* ``timer`` is non-zero and ``timer`` cycles have passed since the oldest
  pending completion was counted.

With ``count`` above 1 and ``timer`` 0 the bit is set only by the count.
Completions of every status are counted alike. For example, with count 4 and
timer 2,000, three completions at cycles 100, 150 and 400 set the bit at cycle
2,100.

A completion whose count sets the bit does not stay pending. A completion
counted in the cycle the timer sets the bit stays pending, as the first of the
next group, unless ``count`` is 0 or 1. ``count`` is compared when a
completion is counted, so a lower count takes effect with the next
completion. For example, with three completions pending and count 8, a write
of count 2 leaves the bit clear, and the next completion sets it.

Errors, aborts and deadlines
============================

.. list-table::
   :header-rows: 1
   :widths: 24 60

   * - Event
     - Effect
   * - Descriptor fails validation
     - One completion, status 1 or 4 with the code of the check. No data is
       read or written.
   * - SLVERR or DECERR on a data read
     - The rest of the burst is accepted and dropped. The job is killed and
       completes with status 2.
   * - SLVERR or DECERR on a data write
     - The job is killed and completes with status 3.
   * - Burst outside the window
     - The burst is never issued. The job is killed and completes with
       status 4, code 0x18.
   * - Error on a descriptor read or completion write
     - The cell halts (see `Ring errors`_).
   * - Host abort
     - See `Abort`_.
   * - Deadline passes
     - CNT_DLMISS counts it, STATUS[3] and IRQ_STATUS[2] are set and the job's
       completion has C0[24] set. With abort_on_deadline the job is also
       killed and completes with status 6, unless its record has already been
       issued (see `Deadlines`_).

A kill drops every tile and RE of the job in every unit. The job's outstanding
reads are drained and their data discarded. A write burst whose AW has been
issued finishes with all of its beats, and every other LLR and SINR write of
the job is dropped. This includes a row whose write was already waiting for a
free write ID or command entry when the kill took effect. The completion is
issued only after every read and write of the job has its response, so no
access of the job follows its completion. A job that meets a second error after it was killed
keeps the status of the first. Errors of one job never change the data or the
status of any other job.

A cell runs its jobs in two job slots. The slot of a killed job takes a new
descriptor only once dl_chan has finished every channel block of the job that
it had started, which can be after the job's completion. The cell meanwhile
fetches into its other slot, so a descriptor waits only when both slots are
held this way.

A write error stops the job's writes at the turn that failed. Rows of that turn
already being written may still complete, but no further row of it starts, and
no LLR or SINR byte of a later turn of the job is written. Every job is held on
its own. When the writes of two jobs fail within a few cycles of each other,
for example turn 3 of a job of cell 0 and then turn 5 of a job of cell 1 before
the first job's kill has taken effect, neither job writes a byte of a later
turn, both complete once with status 3, and the LLRs of every other job stay
exact.

Abort
-----

Writing CTRL.abort = 1 latches the cell's producer index (DRING_PROD at that
write) as the abort index and clears CTRL.enable. The cell stops fetching. Its
jobs in flight are killed, and every descriptor up to the abort index gets
exactly one completion with status 5, in ring order:

* jobs in flight, and a descriptor whose fetch was outstanding at the abort,
  complete with code 0x50 and carry their tag and slot (a descriptor that
  arrives after the abort is neither validated nor started)
* descriptors that were never read complete with code 0x51 and take their
  completion entry without any memory read

An aborted completion still needs a reserved completion entry, so an abort
into a full completion ring waits for software to consume records. The abort
ends when every descriptor up to the abort index has its completion written.
DRING_CONS then equals the abort index, CTRL.abort and STATUS.aborting read 0
and the cell stays disabled. The two bits clear at the fifth edge after the B
handshake of the last record's write response. Doorbells written during the
abort move DRING_PROD, and those descriptors are served after software sets
CTRL.enable again. An abort also runs while the global enable is clear.

The kill of an abort reaches the manager port within a fixed number of
cycles, because it passes one register at each step. Count the edge that
applies the CTRL write (the edge that raises ``s_axil_bvalid``) as edge 0. No
read or write burst of a killed job is presented on the manager port after
edge 3 + q, where q is the number of kills that dl_jobq broadcasts ahead of
the job's own.

.. list-table::
   :header-rows: 1
   :widths: 10 60

   * - Edge
     - Step
   * - 0
     - dl_regs applies the write and raises the cell's abort pulse for one
       cycle.
   * - 1
     - The cell marks both of its job slots killed. From this edge it starts
       no H or noise read for them, and dl_jobq offers no further turn, tile
       or block of them. A read that the cell started before this edge can
       still reach dl_dma, where the steps below apply to it as to every
       other command of the job.
   * - 2 + q
     - dl_jobq broadcasts the job's kill. It sends one kill per cycle, the
       pending one with the lowest job number (2 x cell + slot) first.
   * - 3 + q
     - Every unit that takes the broadcast registers it. From this cycle
       dl_dma drops every burst of the job that it has not issued and loads
       any later command of the job as killed. A burst that dl_dma issued in
       the cycle before is presented at this edge, and it is the last one.

The two slots of the cell are killed in the same cycle, so slot 1 normally
waits one cycle behind slot 0. An abort with no other kill pending presents
its last burst by edge 3 for slot 0 and edge 4 for slot 1. Each job holds at
most one pending kill, so when every job of the block is killed in the same
cycle, 15 kills go ahead of the last one and the bound is edge 18. This bound
holds as long as no kill of a lower-numbered job is raised again (by a further
error of that job) while the job waits. A burst presented by the bound keeps
ARVALID or AWVALID until its handshake, as AXI requires, and a write burst
whose AW has been accepted sends all of its beats. A kill from a read error, a
write error or a deadline takes the same steps from edge 1 on, counted from
the cycle in which the cell learns of its cause: the failed turn from dl_tile,
the age reaching the deadline, or the read status from dl_dma.

Here a read is one request of a unit (the IQ of one tile, the H of one channel
block or one noise read), which dl_dma cuts into one or more bursts. dl_dma
presents its status, with the first error of any of its bursts, at the second
edge after the R handshake of the last beat of its last burst to return. A
burst of the same read that the memory holds therefore delays the status of a
failed burst. dl_dma presents one status per cycle, so a status can also wait
a cycle for each other read whose status is due in the same cycle and goes
first. The cell registers the read status before it uses it, so it learns of a
read error one cycle after dl_dma presents the status, at the third edge after
that R handshake.

If the outstanding descriptor fetch returns an error during an abort, the
descriptor completes with code 0x51, and the cell records the ring error and
halts when the abort ends.

Deadlines
---------

The deadline of a descriptor is W6, or the cell's DEADLINE register at fetch
time when W6 is 0. When both are 0 the job has no deadline. The job's age
counts from its doorbell. A job misses its deadline when its age reaches the
deadline before its completion record is issued. A record is issued in the
cycle it leaves its job slot for the completion writer, ahead of its memory
write, and C3 holds the age in that cycle. A record that the completion writer
(dl_cmpl) does not take in the next cycle ages on in C3 until it is taken,
while it waits at the cell's edge of dl_jobq and in its completion arbiter,
and its deadline applies in both places until then. When both happen in the
same cycle the completion wins, so a record whose C3 equals the deadline is no
miss and one with C3 above it is a miss. A record that misses while it waits
keeps its status, with or without abort_on_deadline, because its job has
finished. A miss is counted once per job, at the moment it
happens. A descriptor fetched after its deadline has passed misses it once it
passes validation, and with abort_on_deadline it completes with status 6
without any data read. Deadlines apply only to descriptors that pass
validation, so descriptors that fail validation or complete as aborted without
being read never miss.

IRQ_STATUS[2] is set at the end of the cycle after the one in which the miss
happens. That is the first cycle in which the age equals the deadline or, for
a descriptor fetched after its deadline, the cycle in which it passes
validation. For example, with a doorbell applied at edge D and a deadline of N
cycles, the age equals N in the cycle that starts at edge D + N + 1, and the
bit is set at edge D + N + 3. For a record that misses while it waits in the
completion arbiter of dl_jobq, the bit is set one cycle later.

Each cell keeps up to four doorbell records, each a producer index and a time.
A doorbell adds a record, and a record is dropped once DRING_CONS reaches its
index. A doorbell that finds four records held raises the index of the newest
record instead and keeps that record's time. A record is dropped at the edge
after DRING_CONS takes the index, the fifth edge after the R handshake of the
descriptor's beat, and a doorbell acts one edge after it is applied. A
doorbell applied up to the third edge after that R handshake therefore still
finds the record held, and can merge into the newest record. A descriptor's
doorbell time is the time of the oldest record whose index lies beyond the
descriptor. Descriptors posted by a merged doorbell therefore count from an
earlier time, and their deadlines can only be reported early, never late. C3
uses the same doorbell time.

Ring errors
-----------

Descriptor reads and completion writes are checked against the cell's window
like all other accesses. A failure halts the cell: CTRL.enable is cleared,
STATUS.halted and IRQ_STATUS[1] are set, and ERR_CODE and ERR_ADDR record the
failure.

.. list-table::
   :header-rows: 1
   :widths: 8 40 40

   * - Code
     - Cause
     - ERR_ADDR
   * - 0x80
     - SLVERR or DECERR on a descriptor read
     - descriptor address
   * - 0x81
     - descriptor entry outside the window
     - descriptor address
   * - 0x82
     - SLVERR or DECERR on a completion write
     - completion entry address
   * - 0x83
     - completion entry outside the window
     - completion entry address
   * - 0x84
     - doorbell posts more than DRING_SIZE descriptors
     - 0

After a descriptor error (0x80, 0x81) DRING_CONS stays at the failed
descriptor, which is fetched again once the cell is enabled. Jobs already in
flight finish and write their completions. The same holds after 0x84.
Software recovers from 0x84 by writing a correct DRING_PROD, or by writing
DRING_SIZE, which clears both indices, before it sets CTRL.enable.

After a completion error (0x82, 0x83) CRING_PROD stays at the failed entry,
the cell's other jobs in flight are killed, and their completions are not
written, because the ring can no longer be trusted. Software then finds the
lost descriptors between the ring position of CRING_PROD and DRING_CONS. The
cell stays busy until those jobs are drained. Software recovers by waiting
until STATUS.busy is 0, writing DRING_SIZE and CRING_SIZE, which clear the
indices, clearing IRQ_STATUS[1] and setting CTRL.enable.

An abort also runs on a halted cell. After 0x84, however, software writes a
correct DRING_PROD, or DRING_SIZE, before it writes CTRL.abort, because the
abort takes DRING_PROD as its abort index. If a completion write fails during
the abort, the abort ends at once and the remaining descriptors up to the
abort index get no completion. DRING_CONS then equals the abort index.

Ordering
========

Where two requests can meet, the outcome is as follows.

.. list-table::
   :header-rows: 1
   :widths: 34 60

   * - Requests
     - Outcome
   * - Register read and register write in flight together
     - Order is free, except that a read completing at the same edge as a
       write returns the old value (`Register access`_).
   * - Doorbell and abort of the same cell
     - Register writes are applied one at a time. A doorbell before the abort
       write is covered by the abort. A doorbell after it moves DRING_PROD and
       is served only after re-enable.
   * - Write of a locked register while the cell is enabled or busy
     - Ignored, the register reads back its old value.
   * - Doorbells of two cells in successive cycles
     - Both are served, in either order. The register port applies at most one
       write per cycle, so two doorbells never share a cycle.
   * - Jobs of one cell
     - Complete in ring order.
   * - Jobs of different cells
     - Complete in any order.
   * - Job's last write response and its completion
     - The completion record is issued after the last response of the job.
   * - W1C write and a new event on the same bit, same cycle
     - The event wins, the bit stays set.
   * - Abort while a descriptor fetch is outstanding
     - The fetch completes, the descriptor is not started, and it completes
       with status 5, code 0x50.
   * - Abort and a job that has already issued its completion
     - The job keeps its own status.
   * - Deadline and completion in the same cycle
     - The completion wins, no miss.
   * - Two kill causes for one job
     - The first one decides the status. In the same cycle the lower status
       number wins.
   * - CRING_CONS write and a reservation in the same cycle
     - The reservation uses the old value.
   * - Clearing CTRL.enable while a fetch is requested or outstanding
     - The fetch is issued and the descriptor is run normally.

Reset
=====

``rst_n`` is sampled on the rising edge of ``clk`` and must be held low for at
least one cycle. It is also the ARESETn of the AXI4-Lite and AXI4 interfaces,
so the host port, the fabric and the memory behind the manager port reset with
the block and drop their open transactions.

While ``rst_n`` is low:

* ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are 0
* ``s_axil_bvalid`` and ``s_axil_rvalid`` are 0
* ``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_arvalid`` are 0
* ``irq`` is 0

In the first cycle with ``rst_n`` high every port follows its normal rules, and
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` may already be 1.
An AXI4-Lite access presented in that cycle is accepted.

A reset returns every register to its reset value, including the cell
contexts, the ring indices and the counters. Every job in flight is dropped
without a completion, and posted descriptors are forgotten because DRING_PROD
returns to 0. The block issues no memory access after reset until software
enables a cell and rings its doorbell. Memory contents are not changed.

The block has a single clock domain. Resetting the block alone, while the
fabric and memory keep running, is allowed only when the block is quiet:
software clears the global CTRL.enable, waits for STATUS.idle and for its own
last AXI4-Lite response, and then asserts ``rst_n``. An AXI4-Lite request made
while ``rst_n`` is low is not accepted until the reset ends.

Measured figures
================

.. list-table::
   :header-rows: 1
   :widths: 16 60

   * - Figure
     - Measured from, to
   * - Capacity
     - The doorbell time to the write response of the completion record.
       Target 150,000 cycles for the 32x16 example at a mean read latency of
       300 cycles.
   * - Latency
     - The doorbell of an enabled idle cell to the start of its first tile (see
       `Scheduling and sharing`_). Target 2,500 cycles under any load.
   * - Sharing
     - The change of ``CNT_CYCLES + CNT_ITERS/N_ENGINES`` of each cell over a
       333,000-cycle window. Target within 2 points of ``w/sum(w)``.
   * - Unit rates
     - The 480 cycles per 32x16 block of dl_chan and the 3 cycles per RE of
       dl_mf are rates of the units, and the ports show them only through the
       capacity figure. The unit testbenches measure dl_chan per block
       (``make test``, unit_chan_full) and the search engines and dl_soft
       (unit_las_full). In the top-level testbench, perf_short measures dl_mf
       per RE of a las job with transform-precoded layers, and
       ``make capacity`` measures dl_mf and dl_las per tile of the capacity
       job from their own handshakes, and the read and write beats per tile
       at the manager port.
