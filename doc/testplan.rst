====================
Delos-MIMO test plan
====================

Every test is written from *Delos-MIMO interface* and *Delos-MIMO numerics*,
and its expected values come from the bit-exact model or from an independent
implementation, never from the RTL. Model tests run the Python model alone,
unit tests run one unit in its own testbench (dl_chan and dl_las only), and top
tests run ``dl_top`` with the AXI memory model, the host model and the bound
checkers. Top tests check every completion record and every written byte
against the model unless the test says otherwise. They start from a random
initial state of every flop and run with random memory latency, backpressure
on every channel and assertions on.

A test is *planned* until it exists in the suite. It then shows *passing* or
*failing* as last run in CI, and a failing test stays in the table with its
entry in the known-issues list.

Function
========

.. list-table::
   :header-rows: 1
   :widths: 26 52 8 10

   * - Test
     - What it shows
     - Level
     - Status
   * - model_layouts
     - The addresses and padded extents of the 32x16 and 16x4 examples of the
       interface specification.
     - model
     - planned
   * - model_labels_py3gpp
     - QAM bit labels and MMSE LLR signs of every modulation agree with py3gpp
       NR modulation and demodulation.
     - model
     - planned
   * - model_vs_double
     - The fixed-point model follows the double-precision model of the same
       algorithm on random 32x16 and 16x4 blocks.
     - model
     - planned
   * - model_las_invariants
     - After every accepted move z equals H^H y - G d exactly, every d stays
       in its layer's grid and the cost strictly falls.
     - model
     - planned
   * - model_budget_rules
     - Allowances, kept results and degraded REs follow the budget rule,
       including the cap 4, budget 10 example of the specification.
     - model
     - planned
   * - model_validation_codes
     - One descriptor per validation code 0x01 to 0x14 gets exactly that code,
       and a descriptor failing several checks gets the lowest.
     - model
     - planned
   * - unit_chan_bitexact
     - dl_chan's G, A, 1/(2G_pp), SINR and scale outputs match the model on
       random blocks at 32x16, 16x4 and small shapes.
     - unit
     - planned
   * - unit_las_bitexact
     - dl_las final points, iteration counts and degraded flags match the
       model with many REs in flight per engine.
     - unit
     - planned
   * - unit_las_invariants
     - The bound checker proves z = H^H y - G d, grid membership and falling
       cost after every move on random REs.
     - unit
     - planned
   * - top_smoke_16x4
     - The 16x4 example job completes with status 0 and bit-exact LLRs and
       SINR, in the full and the reduced build.
     - top
     - planned
   * - top_smoke_32x16
     - A 32x16 las job of 8 PRBs completes bit-exact in the full build.
     - top
     - planned
   * - top_mmse_mode
     - mode=mmse jobs report 0 iterations and 0 degraded REs and match the
       model.
     - top
     - planned
   * - top_chblk_shapes
     - 2-PRB and 4-PRB blocks with a short last block, and prb_start 272 with
       one PRB, are bit-exact.
     - top
     - planned
   * - top_random_jobs
     - Random valid jobs on eight cells on fixed seeds, bit-exact, with each
       descriptor completed exactly once and each LLR byte written once.
     - top
     - planned
   * - top_determinism
     - A job's LLRs are bit-identical whether it runs alone or beside seven
       busy cells.
     - top
     - planned
   * - top_ring_wrap
     - Rings of 2 and 1024 entries wrap correctly through the modulo 2*size
       indices.
     - top
     - planned

Corner cases of the requirements
================================

.. list-table::
   :header-rows: 1
   :widths: 26 52 8 10

   * - Test
     - What it shows
     - Level
     - Status
   * - model_edge_clamp
     - QPSK and 256QAM layers in one RE, with steps clamped at both grid
       edges.
     - model
     - planned
   * - unit_las_edge_clamp
     - The same REs through dl_las, bit-exact.
     - unit
     - planned
   * - top_edge_clamp
     - A las job with QPSK and 256QAM layers whose searches hit both edges.
     - top
     - planned
   * - unit_chan_singular
     - A singular block with zero noise variance gives the defined finite
       outputs and the singular flag.
     - unit
     - planned
   * - top_singular_zero_noise
     - The same block in a job completes with C0[25] set and bit-exact LLRs.
     - top
     - planned
   * - unit_las_budget_mid_tile
     - The budget runs out in the middle of a tile. Allowances and degraded
       REs match the model.
     - unit
     - planned
   * - top_budget_mid_tile
     - The same at the top, with C4 and C5 matching the model.
     - top
     - planned
   * - top_abort_search_contexts
     - A host abort of one cell while its REs hold search contexts. The
       contexts are freed, the cell's descriptors complete as aborted in ring
       order, and the other cells stay bit-exact.
     - top
     - planned
   * - top_decerr_mid_burst
     - A DECERR in the middle of a read burst of one cell. The job completes
       with status 2 and the address of the failing beat, and the other cells
       stay bit-exact.
     - top
     - planned

Targets
=======

.. list-table::
   :header-rows: 1
   :widths: 26 52 8 10

   * - Test
     - What it shows
     - Level
     - Status
   * - top_capacity
     - The 32x16 capacity job on an i.i.d. Rayleigh channel completes within
       150,000 cycles at a 300-cycle mean read latency. Reports read and
       write channel occupancy (R5, R11).
     - top
     - planned
   * - top_capacity_noise
     - The capacity job on pure noise, where every search runs to the cap,
       within 150,000 cycles (R6).
     - top
     - planned
   * - top_capacity_wlat300
     - The capacity job with a 300-cycle mean write latency. The figure is
       reported (R5).
     - top
     - planned
   * - top_sharing_equal
     - Eight backlogged cells of one job shape and statistics, weights
       4:2:1:1:1:1:1:1. Every combined-charge share stays within 2 points of
       its weight over every two-slot window. Reports write-channel
       occupancy (R5, R8).
     - top
     - planned
   * - top_sharing_mixed_shapes
     - The same with 6-symbol and 12-symbol jobs and mixed chblk across
       cells (R7).
     - top
     - planned
   * - top_isolation_noise_cell
     - One cell fed pure noise makes no other cell miss its deadline (R8).
     - top
     - planned
   * - top_latency_eight_ring
     - Eight idle cells ring in successive cycles while other traffic holds
       the read credits. Every first tile starts within 2,500 cycles (R3).
     - top
     - planned
   * - top_latency_idle_vs_backlog
     - One idle cell rings against seven backlogged cells and starts within
       2,500 cycles (R3).
     - top
     - planned
   * - model_ber
     - Uncoded BER at 32x16 with 16QAM and 64QAM lies within 0.25 dB of the
       double-precision model where BER is between 10^-1.5 and 10^-2. Runs
       outside CI (``make ber``).
     - model
     - planned

Design review
=============

Each finding of *Delos-MIMO design review* has the tests below. Findings R3,
R5, R6, R7 and R11 are covered by the target tests above, which carry the
finding's number.

.. list-table::
   :header-rows: 1
   :widths: 26 52 8 10

   * - Test
     - What it shows
     - Level
     - Status
   * - top_block_slot_interleave
     - R1. Several cells interleaved with long searches stay bit-exact, and
       the bound checker sees no block slot reallocated while an RE refers
       to it.
     - top
     - planned
   * - model_tp_no_worse
     - R2. With a transform-precoded layer present, the searched layers are
       no worse than MMSE.
     - model
     - planned
   * - top_tp_layers
     - R2. A las job with transform-precoded layers (case tp_layers) is
       bit-exact and runs at 4 dl_mf cycles per RE.
     - top
     - planned
   * - top_window_top_13sym
     - R4. A 13-symbol job and a 1-PRB, 1-symbol job (cases sym13_top and
       small_1prb_1sym) placed against the top of the cell window complete
       with status 0. The AXI checker sees no
       burst crossing 4 KiB or leaving the window.
     - top
     - planned
   * - unit_chan_cycles
     - R6. dl_chan takes at most 480 cycles per 32x16 block and reports its
       cycles per block for each shape against the 432-cycle design goal.
     - unit
     - planned
   * - top_sharing_unequal_stats
     - R8 and S4. Eight backlogged cells, the weight-4 cell fed noise. The
       combined charge ``CNT_CYCLES + CNT_ITERS/N_ENGINES`` of every cell
       stays within 2 points of its weight over every two-slot window.
     - top
     - planned
   * - top_reset_mid_traffic
     - R9. Reset with all cells busy and the memory reset too. Afterwards
       every register reads its reset value and a new job is bit-exact.
     - top
     - planned
   * - top_reset_quiesce
     - R9. Global enable cleared, STATUS.idle awaited, then the block alone
       is reset while the memory keeps running. No stale response reaches
       the block and a new job is bit-exact.
     - top
     - planned
   * - top_reset_first_cycle
     - R9. An AXI4-Lite write and read in the first cycle after reset are
       accepted and answered, and the first doorbell's reads follow at once.
       While rst_n is low no ready or valid named in the specification is
       asserted.
     - top
     - planned
   * - top_abort_in_flight
     - R10. Descriptors 10 to 17 posted, job 10 draining, 11 admitting and
       the fetch of 12 outstanding, then an abort and a doorbell two cycles
       later. Descriptors 10 to 17 complete once each with status 5 in ring
       order (0x50 for 10 to 12, 0x51 for the rest), the new descriptor runs
       only after re-enable, and the other cells stay bit-exact.
     - top
     - planned
   * - top_two_bank_deadlock
     - S1. All layers 256QAM and 12 symbols, two seven-tile turns hold
       staging, then two idle cells ring. Every job completes, because blocks
       are admitted only whole.
     - top
     - planned
   * - model_small_budget
     - S2. A 1-PRB job with cap 16 and iter_budget 1,465. No RE is degraded
       when the searches converge early, and the iterations match.
     - model
     - planned
   * - top_small_budget
     - S2. The same job at the top, bit-exact, with C4 and C5 matching.
     - top
     - planned
   * - model_abort_cring_full
     - S3. A 64-entry descriptor ring, a 16-entry completion ring, 64
       descriptors posted, then an abort. The host consumes slowly.
     - model
     - planned
   * - top_abort_cring_full
     - S3. The same at the top. All 64 completions arrive once each in ring
       order, none is lost or overwritten, and only this cell stalls.
     - top
     - planned

Registers, rings and interrupts
===============================

.. list-table::
   :header-rows: 1
   :widths: 26 52 8 10

   * - Test
     - What it shows
     - Level
     - Status
   * - top_regs_reset
     - Every register reads its reset value, ID and PARAMS in both builds.
     - top
     - planned
   * - top_regs_access
     - Partial strobes, unmapped addresses, read-only registers, illegal ring
       sizes and weights are ignored. A read at the same edge as a write
       returns the old value.
     - top
     - planned
   * - top_regs_locked
     - Writes of window and ring registers while the cell is enabled or busy
       are ignored and read back the old value.
     - top
     - planned
   * - top_desc_validation
     - Every validation code 0x01 to 0x14 with status and error address,
       and no data read for a rejected descriptor.
     - top
     - planned
   * - top_cring_full
     - A full completion ring stalls its own cell only, and the cell resumes
       when CRING_CONS is written.
     - top
     - planned
   * - top_ring_errors
     - Ring errors 0x80 to 0x84 halt the cell with ERR_CODE, ERR_ADDR and
       IRQ_STATUS[1], and re-enable resumes from the documented indices.
     - top
     - planned
   * - top_irq_coalesce
     - Count and timer coalescing, including count 0 and 1, the timer
       example of the specification, and irq following IRQ_ENABLE.
     - top
     - planned
   * - top_irq_w1c_race
     - A W1C write and a new event in the same cycle leave the bit set.
     - top
     - planned
   * - top_counters
     - CNT_JOBS, CNT_ITERS, CNT_DEGRADED and CNT_DLMISS match the model, and
       CNT_CYCLES matches the tile charges.
     - top
     - planned
   * - top_doorbells_same_time
     - Doorbells of two cells in successive cycles are both served.
     - top
     - planned

Errors and deadlines
====================

.. list-table::
   :header-rows: 1
   :widths: 26 52 8 10

   * - Test
     - What it shows
     - Level
     - Status
   * - top_read_errors
     - SLVERR and DECERR on IQ, H and noise reads give status 2 with codes
       0x20 to 0x22, REs done a multiple of symbols*12, and counted tiles
       bit-exact.
     - top
     - planned
   * - top_write_errors
     - SLVERR and DECERR on LLR and SINR writes give status 3, code 0x30, and
       no access of the job follows its completion.
     - top
     - planned
   * - top_abort_idle_cell
     - An abort of a disabled cell with posted descriptors completes them all
       with code 0x51 and no memory read.
     - top
     - planned
   * - top_deadline_miss
     - A missed deadline sets C0[24], STATUS[3], IRQ_STATUS[2] and
       CNT_DLMISS, and the job still completes with status 0.
     - top
     - planned
   * - top_deadline_kill
     - With abort_on_deadline the job is killed and completes with status 6.
     - top
     - planned
   * - top_deadline_same_cycle
     - A job rerun with its deadline equal to its measured age at completion
       issue is not counted as a miss.
     - top
     - planned
   * - top_deadline_merge
     - Five doorbells with four records held. The descriptors of the merged
       doorbell count from the earlier time.
     - top
     - planned

Cover points
============

Coverage is collected in every top test. Besides line and branch coverage,
these points must each be hit:

* every completion status and every error code of the specification
* every modulation on every layer position, and every chblk code
* a completion ring full, a ring wrap, and an abort with a fetch outstanding
* a W1C write meeting an event, and a deadline meeting a completion
* 16 read and 8 write transactions outstanding together
* read data of different IDs interleaved, and every response type
