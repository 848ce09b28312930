Delos-MIMO microarchitecture
============================

Delos-MIMO detects the uplink of one 5G NR carrier with up to 32 receive
streams and 16 layers per resource element (RE). Software posts one 64-byte
descriptor per cell and slot. The block reads the frequency-domain IQ, the
channel estimates and the noise variances over one AXI4 manager port, runs
MMSE followed by a likelihood ascent search (LAS) on every RE, and writes 8-bit
LLRs per layer plus per-layer SINR records. Up to eight cells share the
engines. What software sees is specified in *Delos-MIMO interface*, and every
arithmetic rule in *Delos-MIMO numerics*. This document explains how the units
fit together.

The block has one clock (``clk``, 333 MHz on ASAP7) and one synchronous
active-low reset (``rst_n``), which is also the ARESETn of both AXI
interfaces. There is no second clock domain and no synchronizer.

Units and streams
-----------------

.. code-block:: text

              s_axil                                         m_axi (512 b data, 40 b address)
                |                                                 ^   |
             dl_regs --- cell contexts, doorbells, aborts --+     |   v
                |                                           |   dl_dma   16 reads, 8 writes
             dl_jobq --- fetch, validate, split, admit      |   ^    |        ^
                |                                           |   |    v        |
                |                                         dl_tile  IQ slots, H store, staging
                |                                           |  H      IQ      ^ LLR, SINR
                |                                        dl_chan --> dl_mf --> dl_las --> dl_soft
             dl_cmpl --- completion rings, counters --> irq[7:0]

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Unit
     - Work
   * - dl_regs
     - AXI4-Lite subordinate: global control, eight cell contexts, doorbells,
       aborts, interrupt status and enables, counters.
   * - dl_jobq
     - Descriptor fetch per cell ring, validation against the cell window and
       the size limits, job table, tile and turn generation, admission,
       deadlines, aborts and the kill broadcast.
   * - dl_dma
     - AXI4 manager. Cuts every command into bursts of at most 16 beats that
       never cross 4 KiB or the end of the buffer, checks each burst against
       the cell window and attributes errors to the job that issued them.
   * - dl_tile
     - Four IQ input slots, two H-store entries per cell, and LLR and SINR
       staging reserved per turn and written back in combined bursts.
   * - dl_chan
     - Per channel block: QAM column scaling, Gram matrix, regularization,
       LDL\ :sup:`H` with a pipelined reciprocal, the MMSE matrix A, the
       real-decomposed G with the reciprocals of 2G\ :sub:`pp`, and the
       per-layer bias, SINR and LLR scales.
   * - dl_mf
     - Per RE: H\ :sup:`H` y, the MMSE estimate x = A(H\ :sup:`H` y), the
       sliced start point d0 and the residual z0 = H\ :sup:`H` y - G d0.
   * - dl_las
     - Search engines with 16 RE contexts each, RE dispatch and the MMSE
       bypass.
   * - dl_soft
     - Max-log LLRs from the MMSE estimate or from the final search point,
       clipped to 8 bits and written into staging.
   * - dl_cmpl
     - Completion records in per-cell rings, interrupts, error records and
       per-cell counters.

Every stream between units is a valid/ready handshake, except the
coefficient broadcasts from dl_chan, which the engines and dl_soft always
accept. Every tile and RE carries its job slot, so a kill of one job drops its
work in every unit, and its block slot.
An offer stays put until it is taken, unless its job is killed meanwhile.
Then the sender may withdraw it, and dl_jobq does so for turns, tiles and
blocks from the cycle it marks the job killed, which is one cycle or more
before the kill broadcast.

Jobs, tiles and turns
---------------------

A job is one descriptor. The job table holds 16 jobs, two per cell (one being
admitted while the other drains). A tile is one PRB across the job's symbols,
so at most 168 REs, and RE r of a tile is symbol r/12, subcarrier r mod 12. A
channel block is 1, 2 or 4 PRBs, counted from the job's first PRB.

dl_jobq gives a cell a turn of up to eight consecutive tiles of its current
job. Turns go to the cells by credit per unit of weight as the interface
specification defines it, and the first turn of a cell coming out of idle goes
ahead of the others. A turn always holds whole channel blocks, and a job's
short turn is its first, so the job ends on a full turn. When a turn starts, dl_tile
reserves the LLR and SINR staging of every tile in it, so a tile that has been
admitted can always finish, and a stalled write channel stops admission but
never deadlocks the pipe. dl_chan starts a block only once the block's first
tile has been admitted to dl_tile and its staging is reserved. Without that
rule two blocks that cannot get staging could hold both dl_mf coefficient
banks and stop every cell.

dl_tile decides both offers from flops of its blocks, because its three blocks
are laid out on their own and a path from an input of a block to an output of
the same block without a flop would take the budgets of both neighbours. Only
the job compare of an offered tile lies between the ports of dl_tile and
``tile_ready``. A turn is taken at the earliest in the cycle after it is first
offered, on a fit worked out from the offer in the cycle before. In between,
staging and ring entries can only be freed, so the early check never lets in a
turn that does not fit. The check relies on the rule that an offer stays put
until it is taken, which the dl_tile checker asserts on dl_jobq. dl_jobq
offers the tiles of a turn right after the turn and before its next turn, so
an offered tile always belongs to the newest turn. dl_tile_turns keeps that
turn's job, next tag and window in registers, and dl_tile admits a tile when
the turn is still open, its job matches and the tile queue has room. For
example, a turn offered in cycle 100 into free staging is taken in cycle 101,
and its first tile can be admitted in cycle 102. The first tile of a turn
therefore enters one cycle later than when the turn was taken in the cycle of
its offer, and the admission rate of one tile per cycle is unchanged.

An admitted tile waits in a queue of four in dl_tile until one of the four
input slots is free, and the slots are taken in admission order. The IQ read
of a tile starts when it gets its slot, and the slot is freed when dl_mf has
taken the tile's last beat. Because slots, blocks and banks all follow
admission order, the oldest tile always holds a slot and the queue cannot
deadlock. The queue exists for the pace. When a tile took its slot at
admission, the slot was held over the dl_chan latency of its block (about 900
cycles from block start to bank commit) as well as the IQ read and dl_mf,
and four slots then carried only about 470 cycles per tile.

The H of a block is read into one of the cell's own two H-store entries ahead
of time, so a cell coming out of idle never waits behind the traffic of other
cells. Its doorbell starts a fast path, in which the descriptor fetch and the
first channel-block read go to the front of the read queue.

A cell has two H-store entries because with one, the next block's H could be
read only once dl_chan had finished reading the current one. The read then
took a full memory latency per block (about 400 cycles for the later of two
1 KiB bursts at 300 cycles mean latency) on top of the front stage of dl_chan,
and the short capacity case ran at about 700 cycles per tile. With two
entries, both can be read at once, and dl_jobq sends dl_chan the entry that
holds the job's next block. The read index carries the entry above the cell,
so the beats of two reads of one cell can land interleaved and in either
order. A failed or killed read frees its entry. When only one H read of a cell
could be in flight, each read waited for the previous one to land, and the
reads alone took about 510 cycles per block at 300 cycles mean latency. The H
store holds 32 KiB at full size.

dl_dma cuts the commands of dl_jobq and of dl_tile in separate cutters, and
the urgent commands, the other dl_jobq commands and the IQ commands take the
AR channel in that order. An H or noise read therefore waits at most for a
free read ID, never for the rest of an IQ tile of 18 bursts.

A cell reads the noise words of a turn once, into one noise bank. While none
of its turns is open, the bank is filled with the words of the turn it will
take next, so the first block of a turn does not wait a memory latency after
the turn is taken.

Every cell registers the read data and status from dl_dma, and the cycle
count, as they enter it. The cell is laid out once as a hardened block, and an
input of the block reaches its flops before the block's own clock does (50 ps
after the edge against about 200 ps of clock insertion at WC), so every flop
fed straight from an input needs its own hold delay. Without the stage, each
bit of a read beat went into both the descriptor buffer and the noise bank,
and the cycle count into four doorbell records. The stage costs one cycle per
read. Ages do not change, because every time stamp of the cell is taken from
the same registered count.

Every request a cell makes of the parent leaves from a register at its edge
as well. In the parent the eight cells meet the read and completion arbiters,
the validator, the turn scheduler and the block order, whose grants go back
into the cells. When the requests came out of the cells' logic, a request and
its grant crossed the block edge twice in one cycle, and the parent missed
setup by 1,734 ps after CTS. The cell registers these outputs:

.. list-table::
   :header-rows: 1
   :widths: 24 70

   * - Request
     - Edge register
   * - Read request (``rq_valid``)
     - Valid with its fields and the H-store entry, loaded when empty or in
       the cycle of its grant, cleared by the grant.
   * - Completion (``cmp_req``)
     - Valid with the whole record, loaded when empty or in the cycle of its
       acknowledge, cleared by the acknowledge. The age counts on while the
       record waits.
   * - Check (``chk_req``), turn (``turn_req``) and block (``blk_ready``)
     - The request of the cycle before, with the turn fields and the block's
       noise word.
   * - Kill (``kill_req``) and ring error (``err_req``)
     - Already registered in the job slots and the ring.

A read or a completion counts as issued when it moves into the edge
register. The job slot, the ring position and the H-store entry move on in
that cycle, and the register holds the request until the arbiter takes it. A
grant or an acknowledge therefore only clears the register and lets the next
request in. A read that moved into the register before its job was killed
still goes to dl_dma, which treats it as every other command of the killed
job (see Block slots). The check, turn and block
requests follow the cell's state one cycle late. Each is dropped for a cycle
after an event that could end it or change its fields, which are its own take
and a kill of the admitting job. The parent therefore never takes a request
that has moved on, and the bound checker of the cell asserts it. Every request reaches the parent one cycle
later than before.

Block slots
-----------

dl_chan allocates one of eight block slots when it starts a block and writes
into it everything the later units need: A and the scaled H for dl_mf, the
real G with G\ :sub:`pp` and the reciprocals for the engines, and 1/μ, the LLR
scales and 1/σ² for dl_soft. REs of one block may still be searching while
dl_chan works two blocks ahead, so the slot is freed only when the block's
last RE has left dl_soft. dl_chan stalls while no slot is free.

A kill marks work, not job numbers. dl_chan marks every busy slot of the
killed job, dl_mf marks the job's banks and RE contexts, and dl_tile its input
slots and turns, so a job slot can be reused without old work being taken
for the new job. The REs of a killed block never reach dl_soft, so
dl_chan releases that block's slot itself, once the block's bank has been
committed and dl_mf has let it go. The release follows in the next cycle, so
it takes no time of its own beyond dl_chan finishing the block and dl_mf
dropping its REs, and the bound checker asserts this rule instead of a cycle
limit.

dl_dma is the exception. dl_jobq and dl_tile may keep offering a command of a
job after its kill has landed. An IQ tile killed while it waits for a slot
still sends its read, and a row command of the drain can be waiting for the
write engine when the kill comes. dl_dma therefore keeps a killed bit per job
number, and both engines load such a command as killed. They issue no burst
for it and still report it, so the job's reads and writes are counted home.
The write engine also drops the remaining bursts of a command whose job is
killed after it was loaded, and takes their beats from dl_tile without
issuing them. Completion records are never dropped this way. The bit clears
when the job number's next descriptor fetch is loaded, because by then every
read and every dl_tile write of the old job has reported. The bound checker of
dl_dma asserts that rule.

The SINR record of a block is not marked either. dl_chan finishes every block
it has started, also one of a killed job, and sends the block's SINR record
under its job number, and dl_tile finds the turn of a record by job number and
block. So a job slot takes a new descriptor only once dl_chan has committed the
bank of every block of the slot's last job. Each cell of dl_jobq counts its
slots' blocks from the block handshake to the commit, and meanwhile it fetches
into its other slot. Without the count, a job rung right after a job of its
cell that was killed with two blocks in dl_chan took the same slot, its turn
took the two old records as its own, and its record count never matched its
block count, so the turn was never written. The bound checker of dl_jobq
asserts the rule, and the one of dl_tile_turns that a turn takes one record per
block.

Every unit that takes the kill broadcast registers it where it enters and
acts on it one cycle later. Work of the job that moves on in the cycle of the
broadcast itself (a read beat from dl_dma, an IQ beat from dl_tile, an RE or an
LLR word between the search units) is caught then, because the marks and job
compares of that cycle cover every entry the work can have reached, and the
output valids of dl_mf and dl_soft are masked against the registered kill.

Each engine keeps its own copy of G for all eight slots, because it reads one
column of G every cycle and the coefficients are broadcast only once per
block. Only the columns of the real parts are stored. Column N+l is column l
with its halves swapped and the new upper half negated, so an engine holds
8 x 16 columns of 768 bits at full size.

Pipeline and rates
------------------

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Stage
     - Work per full tile (144 REs, 32x16, 12 symbols)
     - Rate
   * - Read
     - 18 KiB of IQ and 2 KiB of H in about 20 bursts
     - about 460 cycles with all 16 reads in flight at 300 cycles mean latency
   * - dl_chan
     - one 32x16 block on 32 complex MACs
     - at most 480 cycles, designed for 432
   * - dl_mf
     - 144 REs on a 16x16 complex MAC array
     - 3 cycles per RE, 432 cycles
   * - dl_las
     - 144 REs, a few iterations each
     - one iteration per cycle per engine, four engines
   * - dl_soft
     - 144 REs
     - one RE per 3 cycles
   * - Write
     - up to 18 KiB of LLRs
     - one burst sequence per layer-symbol row of a turn

dl_mf sets the pace at one tile per 432 cycles. It spends two cycles on
H\ :sup:`H` y (one 512-bit IQ beat of 16 streams per cycle) and one on
A(H\ :sup:`H` y), and forms G d0 on a separate array of mux-and-negate
constellation multipliers. Las jobs with transform-precoded layers take a
fourth cycle per RE, because those layers are cancelled at their unsliced MMSE
estimate instead of a grid point. dl_mf holds four coefficient banks, filled
by dl_chan and drained in order, so dl_chan prepares the next blocks while
dl_mf works on the current one.

dl_mf is built from slices that are written once and repeated, so that
synthesis maps each of them once. The MAC array is one ``dl_mf_row`` per row,
each with 16 complex MACs (``dl_mf_mac``) and its own adder tree. A row picks
its operand words from its own coefficient RAMs (conj(Hs), A16 or G) and
registers them together with its own copy of the 16 column operands, so no
register drives more than one row. G d0 is formed by one ``dl_mf_gd_row`` per
layer, and the rescaling, slicing and rounding of G\ :sub:`T` x\ :sub:`T` by
one ``dl_mf_result_layer`` per layer. The H, A and G RAMs of the rows sit in
``dl_mf_coef``. ``dl_mf_z0`` forms z0: it holds G d0 with its own copy of the G
rows and the context RAMs of c, G\ :sub:`T` x\ :sub:`T` and z0 listed below.

An RE holds one of eight contexts from its first beat until it leaves. At
full size an RE of an mmse job holds it for 23 cycles when nothing waits: two
beats, five cycles in the array, two cycles in the result layers, the A
product (seven cycles), G d0 (six cycles) and the cycle it leaves in. The
layers need a third cycle for c~ and a second for x and d0, but the A product
and G d0 start before the words are ready and take them straight from the
layers (see below). Eight contexts therefore just carry one RE per three
cycles, and a stage added anywhere on this path would lower the rate. The
words of a context are kept as follows (sizes at full size, for the eight
contexts together).

.. list-table::
   :header-rows: 1
   :widths: 16 12 20 52

   * - Word
     - Bits
     - Storage
     - Reason
   * - Beat sum
     - 2 x 6,144
     - one accumulator, in the result layers
     - Only one RE takes beats at a time and its results leave the array in
       order, so one register of 2 x 48 bits per layer serves every context.
   * - c
     - 7,936
     - ``dl_ram_1r1w``
     - Written two cycles after the last beat leaves the array and read once,
       when z0 is formed.
   * - c~
     - 4,096
     - flops
     - Written three cycles after the last beat leaves the array. The A
       product usually starts a cycle earlier and takes c~ from the layers.
   * - x
     - 4,096
     - flops
     - Read for the G\ :sub:`T` x\ :sub:`T` product and when the RE leaves.
   * - d0
     - 1,280
     - flops
     - Read by G d0 one cycle after its G words arrive, or taken from the
       layers when G d0 starts right after the A product.
   * - G\ :sub:`T` x\ :sub:`T`
     - 8,704
     - ``dl_ram_1r1w``
     - Read once, when z0 is formed. An RE without transform-precoded layers
       gets zeros written at its A product.
   * - z0
     - 8,704
     - ``dl_ram_1r1w``
     - Written when G d0 leaves and read when the RE leaves. The read word is
       the output register of ``mre_z``.

c and G\ :sub:`T` x\ :sub:`T` are read one cycle before G d0 leaves
``dl_mf_gd``, which gives its tag one stage ahead for that purpose, so forming
z0 takes no extra cycle.

``dl_mf_result_layer`` and ``dl_mf_gd_row`` are laid out as blocks of their
own on the port budgets of the SDC, so each registers its inputs before any
long logic and its outputs before they leave. A result layer registers the
array result and its controls on entry, forms c, x, d0 and
G\ :sub:`T` x\ :sub:`T` in the next cycle and registers them, and registers
c~ one cycle after c. It also keeps its layer's beat sum. The context state
still moves on with the array result itself, and the work that starts before
a word reaches the context takes it from the layers instead:

.. list-table::
   :header-rows: 1
   :widths: 14 36 50

   * - Word
     - Leaves the layers
     - Taken from the layers by
   * - c~
     - three cycles after the last beat leaves the array, one after c
     - an A product that starts in that cycle or one cycle before. In the
       second case c~ goes to the MACs without the operand register.
   * - x
     - two cycles after the A product leaves the array
     - a G\ :sub:`T` x\ :sub:`T` product that starts in that cycle or one
       cycle before, the same way
   * - d0
     - two cycles after the A product leaves the array
     - G d0 that started one cycle before, which is as early as it can start

A row of G d0 takes its G words a cycle ahead of d0 and registers them. For
this dl_mf reads the G copy in ``dl_mf_z0`` every cycle for the context that
G d0 points at in the next cycle. d0 then only picks two multiples of each G
word (0, g, 2g or 3g and 0, 4g, 8g or 12g) and negates them, and the two
picks are added with the entry sums a cycle later. So none of these
registers adds a cycle to the time an RE holds its context.

This holds when reads are quick. At 300 cycles mean read latency the reads
set the pace instead. A tile takes 20 read bursts (18 of IQ, 2 of H), and a
burst holds its read ID for about 360 cycles on average, because its 16 beats
share the R channel with the other bursts in flight. Sixteen IDs then carry
one tile per about 460 cycles. The short capacity case runs at 432 cycles per
tile with zero read latency and at about 466 with 300.

dl_chan itself is three stages deep, so up to three blocks are in flight in
it. The front stage reads H twice (once for each column's peak, once for the
scaling), forms the Gram matrix and writes the rounded G rows into the G
store. The factor stage runs LDL\ :sup:`H`, the inverse W = L\ :sup:`-1` and
its scaled copy V = D\ :sup:`-1` W, and broadcasts G to the engines. The
result stage forms A = W\ :sup:`H` V row by row, normalizes each row for the
dl_mf bank, then forms μ, the SINR and the LLR scales, broadcasts them to
dl_soft, writes the SINR record and commits the bank. Every reciprocal goes
through one restoring divider that takes one input per cycle. A pivot always
takes the divider first, and the G diagonals of dl_chan_coef and the layer
values of the result stage use the cycles the pivots leave free.

dl_chan itself keeps the block command, the stage hand-over, the copies each
stage takes of its block and the divider. The rest sits in one module per
function:

.. list-table::
   :header-rows: 1

   * - Module
     - Holds
   * - dl_chan_slots
     - the block slots, the bank order and the kill marks
   * - dl_chan_front
     - dl_chan_gram, the raw Gram RAMs, the block shift, the regularizer and
       noise, and the G store
   * - dl_chan_factor
     - dl_chan_ldl (with dl_chan_scaler, dl_chan_wstore and dl_chan_ainv)
       and the MAC array
   * - dl_chan_coef
     - the G passes for the c exponents, the dl_mf bank and dl_las
   * - dl_chan_result
     - the result stage's copies and dl_chan_post

dl_chan_front keeps its own copies of the layer count, the qm and the noise
word, and of the finalization row, loaded in the same cycles as those of
dl_chan. The regularizer and the rounding of a G row take most of a cycle,
and with these registers in dl_chan they did not fit the port budget of
dl_chan_front as a block of the layout.

The other edges of the layout blocks are registered inside the blocks, so
that every input reaches a flop and every output leaves one within the port
budget (*Synthesis and timing on ASAP7*, section Constraints):

.. list-table::
   :header-rows: 1

   * - Edge
     - Register
     - Effect on timing
   * - results of the MAC array into dl_chan_ldl and dl_chan_front
     - the array's output registers, now one set in each block
     - none
   * - regularizer into dl_chan_ldl
     - a copy taken when the factorization starts
     - none
   * - f out of dl_chan_ldl
     - registered, and final by the time the block is factored
     - none
   * - H beat into the peak pass of dl_chan_gram
     - registered on entry
     - the peak pass ends one cycle later, the Gram pass starts as before
   * - row peak out of and row shift into dl_chan_anorm
     - the entry magnitudes and the row shift
     - a row of A reaches the dl_mf bank one cycle later

The first Gram beat looks up its column shift two cycles after its read, so
the Gram pass can start in the same cycle as before. The last column's shift
is then written in the cycle before that lookup, which a block of one layer
needs. The rows of A are written to the dl_mf bank long before the bank is
committed, which happens after the layer values, so no commit moves. Every
other output of dl_chan leaves in the same cycle as before.

Complex MAC array
~~~~~~~~~~~~~~~~~

Every complex product of dl_chan is taken on one array of CHAN_MACS complex
MACs (``dl_chan_array``, 32 at full size and 8 at reduced size): the Gram
entries of the front stage, the U and W dot products of the factor stage and
the A entries of the result stage. Each MAC (``dl_chan_cmac``) multiplies a
26-bit by a 33-bit complex operand, a·b or conj(a)·b, which covers the widest
use (L times U in the factorization), and can round its product by a shift of
its own before the sum, which only the A terms use.

The array has two lane groups of N_LAYERS MACs. Each group is split into a
low and a high half of N_LAYERS/2 lanes with their own partial sums, and
the group adds the two halves when one operation holds both. An operand
always sits at the lane of its index k, so an operation's span follows from
its terms alone:

.. list-table::
   :header-rows: 1

   * - Operation
     - Terms
     - Span
   * - U(i, j)
     - k < j
     - low half if j <= N/2, otherwise the whole group
   * - W(j, h)
     - h <= k < j
     - low half if j <= N/2, high half if h >= N/2, otherwise the whole group
   * - A(l, m), m >= l
     - k >= m
     - high half if m >= N/2, otherwise the whole group
   * - Gram pass
     - N_LAYERS streams
     - one free low half and one free high half, in either group

So up to four short dot products finish in one cycle, for example a U
product of an early pivot in the low half of group 0, an A entry of a late
column in its high half and a Gram pass in group 1. The results come back
in four slots, one per half, each with the requester's tag and source. They
leave the array unregistered, and dl_chan_ldl and dl_chan_front each take
them into registers of their own.

No other complex product is taken in dl_chan. The real scalers that stay
beside the array are:

.. list-table::
   :header-rows: 1

   * - Scaler
     - Real products at full size
   * - QAM column scaling (dl_chan_hscale), H part times C\ :sub:`l`, 16 by 17 bits
     - 32 (16 streams of a beat, I and Q)
   * - column shift, peak times C\ :sub:`l` in the peak pass, 17 by 17 bits
     - 1
   * - regularizer (dl_chan_lambda), noise word times P\ :sub:`l`, 32 by 20 bits
     - 16
   * - pivot reciprocal applied by the L scaler (dl_chan_lscale), 33 by 17 bits,
       for the columns of L and the rows of V
     - 2
   * - bias ν = Λ\ :sub:`l` A\ :sub:`ll` in dl_chan_post, 39 by 48 bits
     - 1
   * - LLR scale and SINR record (dl_chan_layer), μ times m, the product
       times P\ :sub:`l`, and the dB constant
     - 3

The reciprocal itself is a restoring divider without a multiplier, and the A
normalization for dl_mf (dl_chan_anorm) takes only shifts.

The issue stage gives the halves out every cycle in a fixed priority:

1. the factorization of block k, at most one product per cycle (each operand
   vector is one read of the factor RAMs), always in group 0;
2. the Gram of block k + 1, one or two passes of the same entry;
3. the A entries of block k − 1, one or two entries of a W word.

A requester reads its operand RAMs in the issue cycle and hands the words to
the array one cycle later. Every half has the same latency, so the results
of one requester come back in issue order. The factorization keeps its
operand hazards as before: a dot product issues only once the valid bits of
every U, L and W word it reads are set, and its priority means the pivot
chain never waits for the array. The Gram reads only the front stage's own
buffers and column store, and A reads only the W and V set of the block
before, which the factor stage no longer writes.

The Gram comes before A because the next factorization waits for the next
Gram, while A only has to finish before the factor stage hands over its
following block, which leaves it most of a block time. With A first, a block
that entered an idle front stage beside a busy factor stage (after the
block slots ran out, for example) saw its Gram stretched by 100 cycles, and
the interval to the block before reached 516 cycles in the unit testbench.

The work per 32x16 block, counted in half operations:

.. list-table::
   :header-rows: 1

   * - Work
     - Products
     - Operations
     - Halves
   * - Gram, 136 entries of 32 streams
     - 4,352
     - 272 passes
     - 544
   * - U, column j has 16 − j entries of j terms
     - 680
     - 136 (16 of column 0 without terms)
     - 164
   * - W, row j has j entries of up to j terms
     - 680
     - 120
     - 176
   * - A, 136 entries of the upper triangle, 16 − m terms each
     - 816
     - 136
     - 172
   * - total
     - 6,528
     - 664
     - 1,056

At full lane occupancy the products take 204 cycles, and the halves 264
cycles. The pivot chain sets the pace instead. Column j + 1 of U cannot start
before L\ :sub:`j+1,j` is known, which takes one cycle of operand read, four
MAC stages, two stages of partial sums, the rounding and pivot test, the
reciprocal, the queue read and two stages of the L scaler, about 24 cycles
per pivot and 388 cycles per block as measured. In those cycles the array
offers 1,552 halves, the factorization takes 340 of them, and the Gram and A
of the neighbouring blocks need 716, so they fit.

A block's size in PRBs does not change its dl_chan work. Back-to-back blocks
of 1-PRB jobs give dl_mf one tile per block (432 cycles), so dl_chan must
keep up at 432 cycles per block. Blocks of 2- and 4-PRB jobs give dl_mf two
and four tiles, and dl_chan then waits for banks instead.

Where D\ :sup:`-1` is applied
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A = W\ :sup:`H` D\ :sup:`-1` W needs the pivot reciprocal m\ :sub:`k` once
per term. We apply it once per element instead, to a scaled copy
V = D\ :sup:`-1` W kept beside W. Row k of V is row k of W times
m\ :sub:`k`, rounded by a fixed 9 bits so that it fits 33 bits, and its
diagonal is m\ :sub:`k` · 2\ :sup:`9`. The L scaler forms it. After the
pivot reciprocal of column k is back, the scaler takes the U entries of
column k (which give column k of L, as before) and then the W entries of row
k (which give row k of V). Both wait in one queue in the order they were
formed, 120 products each per block at 16 layers, so the scaler is busy 240
cycles per block and the L entry of the next pivot is always at the head
when its reciprocal returns. The exact rules are in the numerics
specification (Inverse).

An A term is then conj(W\ :sub:`kl`) V\ :sub:`km` on one MAC, rounded by
the lane's own shift 27 + e\ :sub:`k` − f, which is at least 5. The shifts
are loaded when the A rows of a block start, together with a lane enable:
lane k takes part only while k is below the block's layer count and pivot k
was kept, so the rows of W and V that an earlier block with more layers left
in the set never reach A. Row l forms only its entries m >= l, taking column
l of W from a register and the word of V. Every entry above the diagonal is
also kept, conjugated, in a store of 120 entries at 16 layers, and the rows
below take their entries left of the diagonal from there, so A is Hermitian
bit for bit and each entry is formed once. The imaginary part of a diagonal
entry is zero. A row leaves two cycles after its last entry is back, with
the entries of unused layers zero. A dropped pivot has m\ :sub:`k` = 0, so
its row of V is zero and its lane is disabled.

V is stored like W, one RAM per row with two columns per word and two sets,
written by the L scaler and read only by the A rows of the set's block. A
block is factored once every pivot is back, every row of W is written and
the last row of V is written.

Special cases
~~~~~~~~~~~~~

A singular block runs exactly like any other. The pivot test sits in the
rounding stage behind the array, a dropped pivot gets (0, 0), its L column
and its V row are zero, and the block's flag goes to the completion as
before.

A kill does not stop a block inside dl_chan. The block finishes its array
work and its bank, and its slot is released by the kill rule above, so no
operation of a killed block is ever left in the array for a later block to
take as its own.

Blocks of 1-, 2- and 4-PRB jobs follow each other in the three stages
without a gap of their own. The factor stage starts block k + 1 in the cycle
after block k moved to the result stage. A of block k then reads W and V set
k mod 2, while block k + 1 writes the other set. Block k + 2 can only start
once the result stage has taken block k and is free, and by then A of block
k is complete, so a set is never written while A reads it.

.. list-table:: dl_chan block timing, 32 streams and 16 layers
   :header-rows: 1

   * - Figure
     - Cycles
   * - front stage, alone / beside a factorization
     - 225 / 300
   * - factor stage
     - 388
   * - result stage, A rows included
     - 260
   * - back to back, per block, mean
     - 391
   * - back to back, largest interval
     - 464
   * - idle unit, block start to last coefficient
     - 874

The figures were taken from the dl_chan unit testbench
(``SIZE=full bash dv/unit/dl_chan/run.sh``, the last three as it prints them,
the stage times from its ``+debug`` trace). The largest interval is the first
full block after the slot-exhaustion blocks of the testbench: it entered the
front stage while the block before it was being factored, so its Gram ran
beside that factorization, while the block before it had the array to itself.
Of the other ten intervals the testbench measures, six are 388 cycles, the
steady state, and four lie between 319 and 433 cycles. At reduced size the
testbench gives a mean of 103 and a largest interval of 117 cycles. Before
the array was shared, the unit held three sets of complex multipliers (the Gram MACs,
16 U and W lanes and 32 A term lanes) and took 342 cycles per block back to
back.

The peak pass registers each H beat on entry and finds each column's peak
with a compare tree over the 32 parts of the beat, registered after its
first two levels. The raw Gram entries then
wait in one RAM per layer until the block shift is known. Word r of RAM m holds
the upper-triangle entry of layers m and r, so every entry is written twice,
once into each of its layers' RAMs, and the row of G finalized in a cycle reads
one word from every RAM. For example, entry (2, 5) goes to word 5 of RAM 2 and
to word 2 of RAM 5, and row 5 finds it in RAM 2 and conjugates it. At full
size each RAM holds 16 words of 80 bits.

Work that repeats per stream, per layer or per product is written once as a
slice module and instanced for every lane, so that a reader sees one lane and
the synthesis flow maps it once:

.. list-table::
   :header-rows: 1

   * - Module
     - One instance does
     - Instances at full size
   * - dl_chan_hscale
     - scales one stream of an H beat by its column's QAM factor and shift
     - 16
   * - dl_chan_cmac
     - one complex MAC of the shared array, 26 by 33 bits, with the A term's
       rounding shift
     - 32
   * - dl_chan_gentry
     - rounds one entry of a G row to the block exponent
     - 16
   * - dl_chan_lambda
     - forms one layer's regularizer from the noise word
     - 16
   * - dl_chan_anorm
     - scales one entry of an A row for dl_mf and normalizes it to the row's peak
     - 16

Factor storage
~~~~~~~~~~~~~~

Every operand vector of a dot product is one word from each of a set of
small RAMs, so no select wider than one word is needed:

.. list-table::
   :header-rows: 1

   * - Store
     - Organization
     - Read per cycle
   * - G
     - one ``dl_ram_1r1w`` of 32 rows of 768 bits, two blocks deep, written
       by the front stage one row per cycle
     - one row, by dl_chan_coef
   * - U
     - one RAM per column k below the diagonal (15 RAMs, 15 - k words of
       66 bits), first loaded with the same entries of M
     - word i - k - 1 of every RAM, row i of U, and M\ :sub:`ij` from RAM j
   * - L
     - one RAM per column, laid out as U, 52-bit words
     - row j of L
   * - W
     - one RAM per row j (15 RAMs, columns 2w and 2w + 1 in word w, 104
       bits), two sets
     - word w of every RAM, that is two columns of W
   * - V
     - laid out as W, two sets, written by the L scaler
     - word w of every RAM, with the word of W at the same address
   * - scaler queue
     - one RAM of 32 words of 66 bits, the entries of U below the diagonal
       and of W left of it, in the order they are formed
     - the head, for the L scaler once its pivot is back
   * - upper triangle of A
     - one RAM per column l and column parity (29 RAMs, 124 words of 96
       bits), entry (l, m) conjugated in RAM (l, m mod 2)
     - one word of each RAM of the row's parity, the entries left of the
       diagonal of one row, as it leaves

The G store is read three times per block. The first pass gives the c
exponents and the diagonal to dl_chan_coef and the rows of M to dl_chan_ldl,
which writes the strict lower triangle into the U RAMs and keeps the
diagonal. U\ :sub:`i0` equals M\ :sub:`i0`, so column 0 of U is never
written back, and the later columns come back only after every row of M is
in, so the two never meet at a write port. The second pass writes the rows to
the dl_mf bank and the third broadcasts the columns to dl_las. The
diagonals of U, L and W are never stored, because U\ :sub:`jj` goes straight
to the reciprocal unit and the others are one.

W and V have two sets because A of one block is read from them while the
next block writes its own. The factorization writes the set it took at its
start, and the A rows read the other. Row l of A begins at the word that
holds column l, whose entries of W are kept in a register for the rest of the
row, and then reads every later word that holds a used column once, so at 16
layers row l takes 8 - l/2 words, one or two entries per cycle. A row of an
unused layer is one empty operation. The pivot reciprocals, exponents and
lane enables that A needs are copied when A starts, because the next block
overwrites them. The scaler walks the queue in the order it was filled: for
pivot p, the rows p + 1 and up of column p of U, then the columns 0 to p - 1
of row p of W, so it needs no tag per entry.

The store of the upper triangle takes the two entries of one A issue, which
are the adjacent columns 2w and 2w + 1 of one row, in two RAMs, and gives a
row the entries of its own column from every row above it in one cycle. We
therefore keep entry (l, m) at word m/2 of RAM (l, m mod 2), less the first
word that RAM holds, so each RAM takes at most one write and one read per
cycle. For example, entries (3, 8) and (3, 9) come back together and go to
word 2 of RAM (3, even) and word 2 of RAM (3, odd), whose first words hold
columns 4 and 5. Row 9 then reads one word of each RAM (l, odd) with l < 9,
from word 4 of RAM (0, odd) to word 0 of RAM (8, odd). The read is issued
in the cycle the row's last entry is back, and every entry it reads came back
at least one cycle earlier, because rows are issued in order and every half
of the array has the same latency. The bound checker of dl_chan_ldl asserts
that the entries back in one cycle are of one row and of different parity.
A RAM that needs a single
word is given two, the smallest depth of the wrapper, which makes 124 words
for 120 entries. At full size every RAM holds at most 768 bits and is built
from flops, but the row select moves into the RAMs' own 8-word read and the
write select of each entry goes away.

The A rows go to dl_chan_post with a valid/hold handshake. dl_chan_ainv
issues no A word while dl_chan_post holds, and dl_chan_post takes every row
of a block once it has started it. dl_chan_post keeps only the diagonal of
A, for ν and μ. The rows themselves are normalized on the way and written to
the dl_mf bank, so the bank holds A long before it is committed.

Search engines
--------------

An engine has one lane per real coordinate. Each lane takes its step from z
times the stored reciprocal of 2G\ :sub:`pp`, clamps it at the constellation
edge, and evaluates the exact cost change of the move. A comparator tree picks
the smallest cost change, lowest coordinate on ties, and the move is taken
only when it is negative. The update of z by one column of G is exact in
integer arithmetic, so z equals H\ :sup:`H` y - G d after every move.

The loop from context read to write-back is 15 stages deep at full size:
the context RAM read, five lane stages, one stage per tree level, then the read
of g\ :sub:`s`, the product, the update and the write-back. 16 RE contexts are
served round robin, so with 16 REs present an engine does one iteration per
cycle. An RE leaves when a pass finds no move, when it reaches its allowance,
or when its job is killed. REs of mmse jobs and REs with no allowance bypass
the engines, and a parked context stalls once it reaches its search limit.

Allowances
----------

The allowance of an RE is the smaller of the cap and the job's budget less the
iterations used by all earlier REs of the job. Because the allowance depends
only on the job's own REs, a job's LLRs are the same whether it runs alone or
beside seven other cells. dl_las keeps a pool for every job slot, loaded with
the job's budget when its first channel block goes to dl_chan. The pool holds
the slack (the budget less the iterations used and the allowances
outstanding), the number of the job's REs searching with an allowance, an
upper bound on what the job can still hand out (the budget less the
iterations used and one iteration for every such RE), the count and order of
its parked REs and the search limit of the oldest one. An RE is dispatched at
once with the full cap while the slack covers the cap and nothing of its job
is parked, with the exact slack when none of its job's REs is searching, and
with 0 when the upper bound does not exceed the REs parked ahead of it. An
RE's iterations go back to the pool when its result is taken from the engine,
and a kill empties the job's pool.

The pool is a block of its own in the layout, so it answers for the RE in the
dl_las input register from registers of its own. An RE from dl_mf passes an
edge register of dl_las before the input register, so the pool is asked about
it from flops. The pool registers budgets and kills at its own edge and its
decisions at its outputs, which keeps every path through its pins within one
side of the port budget. It works the answer out one cycle ahead, from the job
and cap that the input register takes next and from that job's tables as the
updates of the cycle leave them, so the answer is the one the rules give in
the cycle it is used, also while the input stalls. The updates that come from
the pool's own registers are applied first, and the takes, parks and
decisions of the cycle, which arrive late, only pick among flags kept for each
case and take one charge from the low bits of the slack.

Any other RE is parked. It goes to an engine like any other RE and takes a
context, marked parked, with a sequence number from its job's pool and a
search limit, which is the slack for the oldest parked RE of a job and 0 for
the others. Nothing that the REs ahead of it do can bring its allowance below
that limit, and a search with a larger allowance repeats the moves of a
smaller one, so the parked RE searches like any other until it reaches its
limit. It then stalls, and its passes make no move and count no iteration. If
a pass finds no move first, the RE has its final result and leaves. It
carries allowance 0, so no credit is returned for it, and its engine reports
its job, sequence number and iterations to the pool, which takes the
iterations from the slack and the bound and counts the RE off as the oldest
parked one of its job.

Each cycle the pool picks one job whose oldest parked RE can now be decided
by the same rules, lowest job first. When there is none, it picks the lowest
job whose slack has grown past the limit of its oldest parked RE and raises
the limit to the slack. It broadcasts the job, sequence number, allowance or
limit and whether the decision is final to every engine one cycle later. The
engine whose context or input buffer holds that RE sets its allowance or
limit, and a final broadcast clears the mark. An RE that has already used its
whole allowance, or that got 0, leaves at its next pass and is degraded. A
parked RE can converge in the cycle its allowance is decided, before the
broadcast reaches it. The pool keeps its last decision for one cycle, and a
report that names that RE is settled like a credit of that allowance. When
the broadcast reaches the engine in the cycle the RE leaves, the engine sends
the allowance with the result and reports nothing. A job with a report in
flight is skipped for one cycle, so its oldest RE is never decided twice.

We park in the contexts because the REs behind a waiting RE are mostly of the
same job and tile, so a side buffer would have to hold a whole turn. The
bound of the pool keeps this small. After the first allowance below the cap,
the job has fewer than cap iterations left, so at most that many of its later
REs can be parked, and the rest get 0 and take the bypass.

A job parks at most half of all contexts (``8 x N_ENGINES``, counted in the
pool), and an RE beyond that is held in the dl_las input register. To keep
the engines free of deadlock, dl_las hands an RE to an engine only when the
engine has a free context or one whose RE has its allowance, so an RE with an
allowance never sits in an engine buffer behind 16 parked contexts. A parked
RE waits only for its own job's REs with an allowance, and those always
finish, so the oldest parked RE is decided even when every context holds a
parked RE. The dl_las unit testbench builds that case at both sizes.

Memory and RAMs
---------------

Every RAM sits behind a ``dl_ram_sp`` (one port) or ``dl_ram_1r1w`` wrapper
with whole-word writes, because the ASAP7 macros have no byte masks. A read of
``dl_ram_sp`` shows its word after the next rising edge, and ``rd_data`` holds
in every other cycle, writes included.

The large stores are built from many small macros, and an address or enable
net that reached all of them was the slowest path of dl_tile (an address of the
eight staging banks reaches 384 macros). Each bank of staging, each IQ slot
and each context RAM of an engine therefore gets its own registered copy of
its address and enables, formed one cycle ahead, so one flop drives at most
48 macros. This adds one cycle to a staging read, which dl_tile_pack absorbs
in one more request stage, and one cycle each to the IQ write and the IQ read.
The H store registers the read request of dl_chan the same way and sends the
word on straight from the RAM, so dl_chan still gets it two cycles after its
request.
These cycles only lengthen the tile path inside dl_tile, and no rule at the
ports depends on them. The IQ store is one RAM per input slot for the same
reason. The LLR
staging keeps each RE's LLRs as one word of 8 bytes per layer, so it is
written without masks and reserved by REs rather than bytes. Two of the
largest turns (2 x 1,344 REs) fit, so one turn fills while the other drains.
That is 336 KiB at full size, more than the 256 KiB of the plan. When a turn
is complete, dl_tile shifts each layer-symbol row into place and writes it with
byte strobes.

The drain walks a turn symbol by symbol, and the layers of a symbol one after
the other. The REs of a symbol sit together in staging, so their words are
freed as soon as the last layer's row of that symbol has been read, and the
rest of the turn is freed with the turn report. A drain of an eight-tile
capacity turn takes more than 3,000 cycles, because it reads each RE word once
per layer and issues 192 row commands. When staging was freed only at the end
of the drain, a turn could be reserved only after the whole drain of the turn
two before it, and the short capacity case lost about 1,300 cycles at every
turn boundary. A capacity turn needs 144 of the 336 groups, so the next one
can now be reserved once eight of the twelve symbols of the oldest turn are
read. The drain sets up the next layer's row of a symbol while it issues the
current one, so a row costs one cycle more than its groups.

Because a row spans every tile of its turn, a tile counts as done only when
every row of the turn was issued and no failed burst carried any of its bytes.
dl_tile gives each row command a tag with the layer's qm and the row's first
byte within its beat, and dl_dma answers each command with the span of beats
that were not written, because their burst failed, was refused by the window
check or was dropped without an AW after the job's kill. The drain marks the
tiles that such a span touches and reports the REs of the other tiles. Bursts
of a row leave in order, so a kill drops a tail of the row and only the tiles
in that tail are lost. For example, a 256QAM row of eight tiles
that starts 512 bytes below a 4 KiB boundary leaves as two bursts. When only
the second burst fails, tiles 5 to 7 are lost and tiles 0 to 4 still count.
A row is at most 13 beats and leaves as at most two bursts, so the span never
covers a burst that succeeded. After a failed status the drain marks the job
and holds its next turn until the kill from dl_jobq lands, so no row of the
job is written after its write error has been seen. The mark is kept per job
number, because a turn of another job can drain and fail in the cycles before
the first kill lands. With a single marker, the second failure replaced the
first, and the first job's next turn was written. A kill that lands in the
cycle a turn's drain starts stops the drain before its first command.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size (``dl_top``)
     - Reduced size (``dl_top_reduced``)
   * - Streams, layers
     - 32, 16
     - 16, 4
   * - dl_mf array
     - 16x16 complex MACs
     - 4x16
   * - dl_chan MACs
     - 32 complex
     - 8
   * - dl_las
     - 4 engines of 32 lanes
     - 1 engine of 8 lanes
