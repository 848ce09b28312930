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

A top case written to reach a race carries its reach check in its own host
script, so it fails when a run does not reach the state it was written for.
The check is made during the run from what the testbench sees at the ports.
A ``reach`` line names an event of one job (its first read error, its first
failed write response, the first IQ read of one of its tiles, its fetch, its
first write burst or its completion) and the job states that must hold in the
cycle the event is first seen. A case fails when a state does not hold then,
or when the event never comes. ``abort_at`` waits for its states and fails
when they are not reached. Where a state would last only a few hundred cycles,
the memory model holds the read data or the write response of the bursts that
touch a given range until the script releases it, so the case reaches the
state at any pace of the block. A held response is one the block is waiting
for, which the AXI protocol allows for any length of time.

A test is *planned* until it exists in the suite. It then shows *passing* or
*failing* as last run in CI, and a failing test stays in the table with its
entry in the known-issues list (``dv/known_failures.txt``).

The statuses below are from the last full run of ``dv/suite.txt``. Model tests
are pytest functions under ``dv/model``, unit tests are the unit_las and
unit_chan entries (full and reduced), and top tests are the case folders under
``dv/tests/cases``, run by top_full or top_reduced as their ``case.txt`` asks.
Where an existing test covers only part of a row, the row names it and says
which part, and the row stays *planned* until the rest is written.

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
       interface specification. Run as pytest
       ``test_tlm.py::test_model_layouts``.
     - model
     - passing
   * - model_labels_py3gpp
     - QAM bit labels and MMSE LLR signs of every modulation agree with py3gpp
       NR modulation and demodulation. Run as pytest ``test_nr_labels.py``,
       with ``test_numerics.py::test_labels_match_nr`` and
       ``test_llr_signs_follow_nr_labels``.
     - model
     - passing
   * - model_vs_double
     - The fixed-point model follows the double-precision model of the same
       algorithm on random 32x16 and 16x4 blocks. Pytest
       ``test_numerics.py::test_fixed_matches_double_at_high_snr`` and
       ``test_mixed_orders_with_power_spread_track_double`` cover 32x16.
       ``test_fixed_matches_double_16x4`` covers 16x4 blocks of 16QAM, 64QAM,
       256QAM and mixed layers at 30 dB, with the SINR within 0.1 dB, the MMSE
       estimate within 0.01, equal search points that match the transmitted
       symbols, and equal LLR signs.
     - model
     - passing
   * - model_las_invariants
     - After every accepted move z equals H^H y - G d exactly, every d stays in
       its layer's grid and the cost strictly falls. Run as pytest
       ``test_numerics.py::test_z_invariant_random`` at 32x16 and 16x4.
     - model
     - passing
   * - model_budget_rules
     - Allowances, kept results and degraded REs follow the budget rule,
       including the cap 4, budget 10 example of the specification. Run as
       pytest ``test_tlm.py::test_model_budget_rules`` and
       ``test_budget_shortcut_matches_rerun``.
     - model
     - passing
   * - model_validation_codes
     - One descriptor per validation code 0x01 to 0x14 gets exactly that code,
       and a descriptor failing several checks gets the lowest. Run as pytest
       ``test_tlm.py::test_model_validation_codes`` (one per code) and
       ``test_validation_codes_are_distinct_and_lowest_wins``.
     - model
     - passing
   * - unit_chan_bitexact
     - dl_chan's G, A, 1/(2G_pp), SINR and scale outputs match the model on
       random blocks at 32x16, 16x4 and small shapes. Run as unit_chan_full
       (32x16) and unit_chan_reduced (16x4), which include five small shapes
       and a run that holds every block slot. The bound checker of
       dl_chan_ldl runs in both and in every top case. It asserts that the M
       rows and the U results never meet at a U RAM write port, that the U
       queue neither overflows nor underflows, that A reads only the W set
       the factorization is not writing, and that the A rows leave in order
       and only while dl_chan_post takes them.
     - unit
     - passing
   * - unit_las_bitexact
     - dl_las final points, iteration counts and degraded flags match the model
       with many REs in flight per engine. Run as unit_las_full and
       unit_las_reduced, whose long 256QAM searches fill an engine.
     - unit
     - passing
   * - unit_las_invariants
     - The bound checker proves z = H^H y - G d, grid membership and falling
       cost after every move on random REs. The dl_las bound checker runs in
       unit_las_full and unit_las_reduced.
     - unit
     - passing
   * - top_smoke_16x4
     - The 16x4 example job completes with status 0 and bit-exact LLRs and
       SINR, in the full and the reduced build. Top case example_16x4 runs the
       example job of the interface specification (cell 5, PRBs 100 to 109, 14
       symbols, the documented descriptor words W0 to W3, buffer addresses and
       llr_stride 13,440) in both builds. Its generator checks the descriptor
       words and padded extents against the specification and that the model
       gives the same expected values at both sizes. Top case
       las_mixed_qm_reduced runs another 16x4 las job.
     - top
     - passing
   * - top_smoke_32x16
     - A 32x16 las job of 8 PRBs completes bit-exact in the full build. Top
       case smoke_32x16_8prb runs 8 PRBs of 4 symbols from PRB 40, with the
       layer modulations of the capacity example (64QAM, 16QAM, QPSK and 256QAM
       in groups of four) at 12 dB. Top cases las_mixed_qm and edge_clamp run
       32x16 las jobs of 2 PRBs.
     - top
     - passing
   * - top_mmse_mode
     - mode=mmse jobs report 0 iterations and 0 degraded REs and match the
       model. Run as top cases mmse (24x12, full) and mmse_reduced (12x4), with
       pytest ``test_tlm.py::test_mmse_and_all_tp_jobs_use_no_iterations`` in
       the model.
     - top
     - passing
   * - top_chblk_shapes
     - 2-PRB and 4-PRB blocks with a short last block, and prb_start 272 with
       one PRB, are bit-exact. Run as top cases chblk1, chblk2, chblk4 (PRB 269
       to 272) and prb272_short_block.
     - top
     - passing
   * - top_random_jobs
     - Random valid jobs on eight cells on fixed seeds, bit-exact, with each
       descriptor completed exactly once and each LLR byte written once. The
       random-traffic cases of top_random_traffic below do this on eight cells,
       with invalid descriptors, errors and aborts mixed in, and the testbench
       fails any byte written twice.
     - top
     - passing
   * - top_determinism
     - A job's LLRs are bit-identical whether it runs alone or beside seven
       busy cells. Pytest ``test_tlm.py::test_determinism_alone_or_shared``
       shows this in the model. At the top, case determinism runs a 32x16 job
       whose budget (three fifths of what its searches need) runs out mid-job,
       first alone and then beside seven busy cells. The testbench compares
       the two runs' LLR buffers, SINR records and completion words C2, C4 and
       C5 byte for byte, and both runs against the model. Run by
       ``make determinism`` (16 PRBs) and in make test (4 PRBs).
     - top
     - passing
   * - top_ring_wrap
     - Rings of 2 and 1024 entries wrap correctly through the modulo 2*size
       indices. Top case cring_full wraps a 2-entry completion ring,
       ring_wrap_1024 wraps 1024-entry descriptor and completion rings (see the
       row of the same name below), and tb_reg_reset_full and
       tb_reg_reset_reduced check that index bits above 2*size-1 are dropped.
     - top
     - passing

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
     - QPSK and 256QAM layers in one RE, with steps clamped at both grid edges.
       Run as pytest ``test_tlm.py::test_model_edge_clamp`` and
       ``test_numerics.py::test_clamp_both_edges_qpsk_and_256qam``.
     - model
     - passing
   * - unit_las_edge_clamp
     - Alternating QPSK and 256QAM layers through dl_las with steps clamped at
       both grid edges, bit-exact. Run as the directed edge block of
       unit_las_full and unit_las_reduced.
     - unit
     - passing
   * - top_edge_clamp
     - A las job with QPSK and 256QAM layers whose searches hit both edges. Run
       as top case edge_clamp (32x16 at -6 dB).
     - top
     - passing
   * - unit_chan_singular
     - A singular block with zero noise variance gives the defined finite
       outputs and one chan_singular_valid pulse with its job. Run as the
       directed blocks of unit_chan_full and unit_chan_reduced with zero
       noise: equal columns, and two blocks whose last layer is an exact
       combination of nearly parallel layers, one with a dropped pivot and one
       that keeps every pivot and must not be flagged. In the model, pytest
       ``test_numerics.py`` checks the equal columns of singular_zero_noise,
       200 random blocks with one copied or negated column, a near-singular
       block that must not be flagged, a block with three dependent columns,
       and 197 blocks with a combined layer, where an unflagged block must
       have the pivot ranges that the numerics state.
     - unit
     - passing
   * - top_singular_zero_noise
     - The same block in a job completes with C0[25] set and bit-exact LLRs.
       Top cases singular_zero_noise (8x4, block 1 with two equal columns)
       and singular_flag (8x4, block 1 with a zero column), both with zero
       noise, expect C0[25] set and bit-exact LLRs.
     - top
     - passing
   * - top_singular_reduced
     - The same in the reduced build, with the singular blocks between blocks
       of other cells. Top case chan_singular_reduced rings three cells
       together: an 8x4 las job whose block 1 has two equal columns, an 8x4
       mmse job whose block 0 has a zero column, both with zero noise, and a
       regular 8x4 las job. The first two completions carry C0[25], the third
       does not, and every output is bit-exact. The generator fails when the
       model does not flag exactly the first two jobs.
     - top
     - passing
   * - top_chan_blocks_mixed
     - Blocks of 1, 2 and 4 PRBs of different cells follow each other through
       dl_chan in the reduced build, bit-exact. Top case chan_blocks_mixed
       rings two las jobs of 2 symbols in each of three cells at once: 16x4 in
       1-PRB blocks, 12x3 in 2-PRB blocks and 8x2 in 4-PRB blocks, of 5 to 7
       PRBs so that most last blocks are short. The memory answers reads at
       once, so the descriptors arrive in doorbell order, and with 2 symbols
       per tile dl_chan sets the pace. Two reach checks fail the case unless
       the first job of cell 0 is still in flight when cell 1 starts its first
       tile, and that of cell 1 when cell 2 starts its first tile. Single
       jobs of each block size run in the full build as chblk1, chblk2 and
       chblk4, and in the reduced build as example_16x4 (4-PRB blocks) and
       turns_reduced (2-PRB blocks). block_slot_interleave interleaves four
       cells in 1-PRB blocks in the reduced build.
     - top
     - passing
   * - top_kill_mid_chan
     - A host abort of a job whose block is in dl_chan, with the block of
       another cell right behind it. Top case kill_mid_chan (reduced build)
       runs five rounds. In each, cell 0 rings a 16x4 las job of one 4-PRB
       block, singular with zero noise, and cell 1 a 2-PRB job in one block.
       The memory holds the H and noise reads of both jobs until both blocks
       are queued, then lets them land together. Cell 0 is aborted 8, 48, 88,
       136 or 184 cycles after its reads have landed, which spans the 96-cycle
       back-to-back time of a reduced block in dl_chan and the stages behind
       it, and ``abort_at`` requires the job to be in flight with nothing
       written. Every killed job completes as aborted, every job of cell 1
       completes bit-exact without C0[25] (the killed block is not reported),
       and a last job of cell 0 after re-enable is bit-exact. Blocks that
       wait for dl_chan when their job is killed are covered at full size by
       kill_block_waiting.
     - top
     - passing
   * - unit_las_budget_mid_tile
     - The budget runs out in the middle of a tile. Allowances and degraded REs
       match the model. Three directed 256QAM blocks of unit_las_full and
       unit_las_reduced: a budget that runs out mid-block with cap 6 while the
       block's REs occupy every engine and finish out of order, a budget that
       ends exactly on an RE boundary, and iter_budget 0. The testbench fails
       if the first block did not reach every engine or left in RE order. The
       bound checker keeps a shadow of every pool and checks the allowances
       against it and each wait against the bound of the specification. Pytest
       ``test_tlm.py::test_budget_mid_tile`` checks the rule in the model.
     - unit
     - passing
   * - unit_las_certain_slack
     - A parked RE searches up to its certain slack. One that converges there
       leaves with the model's result, and one that reaches it undecided
       waits and ends as the model says. A directed job of three 256QAM REs
       in unit_las_full and unit_las_reduced, as in the budget example of the
       interface specification: RE 0 searches long at cap 16, the budget
       leaves RE 1 two iterations more than it needs, and RE 2 gets the two
       left and needs more. The testbench fails unless a parked RE left
       converged within its limit and one stalled at a limit above 0.
     - unit
     - passing
   * - unit_las_park_all
     - Every context of every engine holds a parked RE, and the oldest parked
       RE of each job is still decided. Two jobs of unit_las_full and
       unit_las_reduced park half of the contexts each while their first REs
       wait in the engine output queues behind a stalled dl_soft. The oldest
       parked RE of each job searches a slack of 3 without converging. The
       testbench fails unless every context was seen parked, and the bound
       checker checks each wait against the bound of the specification.
     - unit
     - passing
   * - top_budget_mid_tile
     - The same at the top, with C4 and C5 matching the model. Run as top case
       budget_midtile.
     - top
     - passing
   * - top_budget_park_beside
     - A budget wait beside another cell's tiles holds no RE of the other cell.
       Top case budget_park_beside (reduced build) rings a cell 1 job of 24
       PRBs of 16QAM at 20 dB with cap 4 and a budget that covers every RE,
       and then a cell 0 job of 2 PRBs, 12 symbols and four 256QAM layers at
       -14 dB with cap 8, whose budget runs out at RE 276, 11 REs before the
       end of its second tile. The REs parked behind RE 276 wait for its
       search, so they are still parked when the REs of cell 1's next turn
       arrive. The reach check needs an RE of cell 1 to enter an engine while
       an RE of cell 0 has been parked for 32 cycles, with both jobs in
       flight. The case also fails when, during a park, an RE of another job
       waits at the dl_las input for more than 384 cycles (three searches at
       cap 8), not counting cycles in which dl_las holds an RE at its input or
       dl_soft holds off a result. Both jobs are bit-exact with C4 and C5
       matching the model. It passed at seeds 1 to 4, with 8 REs of cell 0
       parked and 40 to 43 REs of cell 1 entering beside them.
     - top
     - passing
   * - top_budget_hold_beside
     - A job that runs out of budget with more undecided REs than it may park,
       while REs of another cell pass through the same engines, gives the
       same LLRs, SINR and iteration and degraded counts as when it runs
       alone. Top case budget_hold_beside (reduced build) runs a cell 0 job of
       2 PRBs, 12 symbols and four 256QAM layers at -14 dB with cap 16 alone,
       and then again beside a cell 1 job of 24 PRBs of 16QAM at 20 dB with
       cap 4. The generator takes the iterations per RE from the model and
       sets the budget so that 8 iterations are left for an RE 30 REs before
       the end of the job that needs 8 passes or more, and none for the REs
       after it. Those REs are undecided until the searches ahead of them are
       over, so the job parks ``8 x N_ENGINES`` of them and holds the next at
       the dl_las input. Once that RE has its 8 iterations, every later RE
       gets 0 at once, while the REs parked behind it wait for its search and
       cell 1's next turn arrives. The reach check (``hold_beside``) needs an
       RE of cell 1 to enter an engine while cell 0 still has REs parked from
       a park that reached the limit and held an RE, with both jobs in flight.
       ``park_progress`` allows an RE of another job 768 cycles at the dl_las
       input during a park (three searches at cap 16). Both runs are
       bit-exact with C2, C4 and C5 matching the model, and the testbench
       also compares the LLR buffers, the SINR records and C2, C4 and C5 of the
       two runs byte for byte. At seeds 1 to 5 the case parked 8 REs at most,
       held the input for 988 to 1,007 cycles over the two runs, and 29 to 35
       REs of cell 1 entered beside the parked REs. Top case
       budget_hold_beside_full runs the same at full size, with the RE 54 REs
       before the end of the job. At seeds 1 to 3 it parked 32 REs at most,
       held the input for 956 cycles, and 114 REs of cell 1 entered beside the
       parked REs.
     - top
     - passing
   * - top_budget_hold_pair
     - Two jobs that wait for their budgets at the same time share the
       contexts of dl_las and both give the model's results. Top case
       budget_hold_pair (reduced build) runs the cell 0 job of
       budget_hold_beside and, right behind its turn, a 1-PRB job of the
       same shape in cell 1 whose budget leaves 8 iterations to RE 1 once RE 0
       has left with its cap. Reads answer at once, so the two turns follow
       each other in doorbell order. The reach check (``park_pair``) needs
       both jobs to have REs parked at once, more than ``8 x N_ENGINES``
       together. At seeds 1 to 6 the two jobs held 15 of the 16 contexts
       parked at once, and both jobs are bit-exact with C2, C4 and C5
       matching the model. Top case budget_hold_pair_full runs the same at
       full size, where at seeds 1 to 3 the two jobs held 47 of the 64
       contexts parked at once.
     - top
     - passing
   * - top_budget_hold_abort
     - A host abort of a job that has REs parked for its budget and one held
       at the dl_las input. Top case budget_hold_abort (reduced build) runs
       the job and the cell 1 job of budget_hold_beside and aborts cell 0 as
       soon as dl_las holds an RE at its input (``abort_at`` state
       ``holding``). Cell 1 completes bit-exact, and the same job of cell 0,
       run again after re-enable, matches the model in its LLRs, SINR and C2,
       C4 and C5, so the kill left nothing of the job in the engines or the
       budget pool.
     - top
     - passing
   * - top_abort_search_contexts
     - A host abort of one cell while its REs hold search contexts. The
       contexts are freed, the cell's descriptors complete as aborted in ring
       order, and the other cells stay bit-exact. Run as top case
       abort_contexts: two 32x16 256QAM jobs of cell 0 and four more posted
       descriptors are aborted while cells 1 to 3 run, once job 0 has
       requested every IQ byte and job 1 part of its IQ (``abort_at``). The
       memory holds the response to job 0's first LLR beat until the abort,
       so job 0 is still in flight whatever the pace. The first record must
       carry code 0x50 with its tag and slot, and each later one either 0x50
       with its tag or 0x51 with tag 0, because the fetch point depends on
       timing. The bound checkers of
       dl_las and dl_chan see the contexts and block slots released. The
       unit_las_full run also kills a job while its REs hold contexts and one
       of its REs waits for the budget pool.
     - top
     - passing
   * - top_decerr_mid_burst
     - A DECERR in the middle of a read burst of one cell. The job completes
       with status 2 and the address of the failing beat, and the other cells
       stay bit-exact. Run as top case rderr_decerr (beat 5 of the second IQ
       burst of tile 1), by decerr_h_four_cells (beat 7 of the second H burst
       of a 32x16 block while three other cells run), and by the kill_rderr_*
       cases (several jobs of one cell killed by SLVERR or DECERR in tiles 0
       to 5, then valid jobs).
     - top
     - passing
   * - top_hot_input
     - Full-scale IQ of +32767 and -32768 on every stream drives the numeric
       limits, and each result follows the numerics exactly. Top case
       hot_input_reduced runs one 16x4 input of alternating QPSK and 256QAM
       layers in four 1-PRB blocks. Block 0 has a channel of a few LSB, so c
       saturates at both ends in its real and imaginary parts, and c~, x and
       the unbiased estimate u with it.
       Block 1 has full-scale channel and IQ with zero noise, block 2 the
       noise word 0xFFFFFFFF and block 3 a clean signal with zero noise, so
       LLRs clip at +127 and -127 and z passes 2^30. The same input runs as las
       at cap 16 (steps clamped at both grid edges), las at cap 1, las with
       iter_budget 0, mmse, las with layers 0 and 3 transform-precoded, las
       with a budget that runs out at RE 30 in tile 1, and las with
       iter_budget 1. The generator checks
       every one of these limits in the model, and that the las job with
       iter_budget 0 writes the same LLRs and SINR as the mmse job, because
       an RE without allowance falls back to the MMSE soft bits. Every job is
       bit-exact with C4 and C5 matching.
     - top
     - passing
   * - top_hot_input_full
     - The same at full size, where an RE of more than 16 streams takes two
       dl_mf column passes. Top case hot_input_full runs a 32x4 job with a
       channel of 1 or 2 LSB whose block 0 holds +32767 on the I parts of
       streams 0 to 15 and -32768 on those of streams 16 to 31. Each 16-stream
       half of the matched filter lies beyond the range of c while their sum
       does not, so c must saturate the exact sum only. Block 1 is full scale
       on every stream. The job runs as las and mmse, and a 32x16 job at the
       corners of hot_input_reduced runs as las and with layers 0 and 15
       transform-precoded. All bit-exact.
     - top
     - passing
   * - top_shift_extremes
     - Matched-filter shifts at both ends. Top case shift_extremes_reduced runs
       a 1x1 256QAM job whose channel of 1 LSB gives the block shift -29 and
       a left shift of 11 under full-scale IQ (c saturates), and a 16x4 job
       whose full-scale QPSK layers sit beside 256QAM layers of 1 LSB and, in
       block 1, a zero column, so their shifts reach 30 and 42 and their
       pivots are dropped (C0[25]). The 16x4 job runs as las and mmse. All
       bit-exact. The case found that the model rounded the MMSE LLRs of a
       dropped 256QAM pivot to -1, because its LLR scale exponent is 47 and
       the rounding shift of 65 overflowed the model's 64-bit arithmetic. The
       design wrote 0, as the numerics give, and the model now rounds such
       shifts exactly (model_rounding_long_shifts).
     - top
     - passing
   * - top_tp_las_reduced
     - Transform-precoded layers in a las job of the reduced build. Top case
       tp_las_reduced runs a 16x4 input at -2 dB whose layers 1 and 2 (16QAM
       and 256QAM) are transform-precoded beside searched QPSK and 64QAM
       layers, 3 PRBs of 14 symbols in 2-PRB blocks, with an ample
       iter_budget, one that runs out in tile 1 and 0. All bit-exact with C4
       and C5 matching.
     - top
     - passing
   * - top_shift_sweep
     - The matched-filter shift 16 - t_l + s at every value from -11 to 29 and
       at 31. Top case shift_sweep_reduced runs jobs of 16 one-PRB blocks, one
       symbol each, whose last layer has a channel of 2^k LSB in block k: a
       1x1 256QAM job, a 12x1 QPSK job, and two 16x2 jobs with a QPSK layer at
       half and at full scale beside a 256QAM layer. Block k holds IQ at the
       level of its channel, and every fourth block full-scale IQ. The
       generator checks the shifts in the model, and the jobs alternate las
       and mmse, all bit-exact.
     - top
     - passing
   * - top_numeric_fuzz
     - Random jobs whose blocks each take their own numeric extremes.
       ``fuzz_job`` in ``dv/model/mkcases.py`` draws the shape, qm, tp, mode,
       cap and budget of each job, and for each block a channel level of 2^0
       to 2^15 LSB per column (some columns zero), IQ at that level, at a
       random level or at full scale, and a noise word of 0, 1, the true
       variance, a random word or 0xFFFFFFFF. Top cases numeric_fuzz_reduced
       (12 jobs, seed 340) and numeric_fuzz_full (6 jobs up to 32x16, seed
       341) are bit-exact. Seeds 400 to 439 in the reduced build and 500 to
       511 in the full build, run once outside the suite, passed too.
     - top
     - passing
   * - top_padding_ignored
     - Padding in the input buffers is never used. Top case
       padding_garbage_reduced fills every byte the block must ignore with
       random values: the words after the last stream of each RE and H row,
       the layer rows after the last layer of a block, the rest of each tile
       and block stride, and the noise words after the last block. It runs a
       5x3 las job in 2-PRB blocks, a 1x1 mmse job, a 12x4 las job with a
       transform-precoded layer in a 4-PRB block and a 16x2 las job. The
       generator checks that the model's results do not change with the
       padding, and every job is bit-exact.
     - top
     - passing
   * - top_padding_ignored_full
     - The same at full size with 17x16 las, 20x5 mmse and 31x13 las jobs,
       where the second dl_mf column pass of an RE sees one, four and 15
       streams beside padding. Top case padding_garbage_full.
     - top
     - passing
   * - top_page_cross
     - Buffers that start 64 or 128 bytes below a 4 KiB boundary. Top case
       page_cross_reduced places every buffer of three jobs so that IQ tiles,
       H blocks, the 80 bytes of noise words of a 20-block job, SINR records
       and the LLR rows of every layer run across boundaries, with
       llr_strides that put each layer at another offset: a 20-PRB las job of
       1-PRB blocks, a 3-PRB mmse job of 13 symbols with 256QAM layers, and a
       5-PRB las job of 4-PRB blocks from PRB 267. The AXI checker fails a
       burst across 4 KiB, and every job is bit-exact.
     - top
     - passing
   * - top_page_cross_full
     - The same with more than 16 streams, where a buffer an odd number of
       beats below a boundary puts the two 64-byte halves of an RE or of an H
       row into different bursts, which the memory may answer in either order.
       Top case page_cross_full runs a 32x16 las job, a 20x5 mmse job of 13
       symbols in 2-PRB blocks and a 17x4 las job of 14 symbols at PRB 272.
     - top
     - passing
   * - top_addr_carry
     - Buffer addresses carry into bits 32 and up. Top case addr_carry_reduced
       gives cell 6 a 26 GiB window and places a 20-PRB las job so that its
       IQ runs across 2^32, its H across 3 x 2^32, its noise words across
       4 x 2^32 and, with llr_stride 0xC0000000, its layer-1 LLR buffer across
       2^33, where the layer offsets need more than 32 bits. A 2-PRB mmse job
       of 14 symbols has a tile across 5 x 2^32 and llr_stride 0x80000000. The
       generator checks that no two buffers share a byte, and both jobs are
       bit-exact.
     - top
     - passing
   * - top_window_carry
     - Window checks use the whole 40-bit sum. Top case window_carry gives
       cell 2 the window 2^32 to 2^33 - 1. A job whose buffers are stacked
       against its last byte is bit-exact, and descriptors whose IQ, H, noise,
       layer-3 LLR or SINR extent runs past 2^33, where the low 32 bits of the
       end wrap to the bottom of the window, fail with 0x10 to 0x14 at the
       extent's start. An mmse descriptor with cap 0 fails with 0x0B.
     - top
     - passing
   * - top_shape_sweep
     - Every descriptor shape the build takes, bit-exact. Top case
       shape_sweep_reduced runs one small job for every layer count from 1 to
       4 with every stream count from the layer count to 16 (58 jobs), dealt
       over eight cells that ring together. Each job draws its modulations, a
       transform-precoding mask (a quarter of the jobs), mode, cap, budget,
       block size, one or two symbols and PRBs, and its first PRB. Top case
       shape_sweep_full does the same at full size for every layer count from
       1 to 16, each with as many streams as layers, 16, 17 and 32 streams and
       a random count below and above 16 (93 jobs). The output buffers of
       both cases start at 0x80, which no LLR takes, so a byte the block does
       not write fails even where its expected value is 0. Each cell's
       CNT_CYCLES must equal the sum of its tile charges as the interface
       specification gives them (Scheduling and sharing), which depend on the
       streams, the mode, the mask and the block size. The generator fails
       unless every pair is present and completes with status 0. Outside the
       suite, seeds 700 to 730 of the reduced case, seeds 750 to 757 of a full
       case with three random stream counts per layer count, and seeds 800
       and 801 of a full case with all 392 pairs passed, the last two at
       testbench seeds 1 and 2.
     - top
     - passing
   * - top_symbols_prbs
     - Every symbol count with PRB counts, block sizes and first PRBs that
       give every first-turn length and every LLR row offset. Top case
       symbols_prbs_reduced runs symbol counts 1 to 14 on three cells, each
       with its own PRB count from 1 to 17, block size and first PRB (0, the
       last PRB of the carrier or random), las and mmse. The generator fails
       unless first turns of 1 to 7 tiles occur (the PRBs beyond a multiple of
       eight, rounded up to whole blocks) and LLR rows start at every
       multiple of 8 bytes within a beat. Output buffers start at 0x80, and
       CNT_CYCLES is checked as in top_shape_sweep.
     - top
     - passing
   * - top_prb_span
     - Jobs over the whole carrier, where PRB, block and tile numbers pass 255.
       Top case prb_span_reduced runs a 2x1 QPSK las job of 273 one-PRB
       blocks, a 3x2 las job of 256QAM and 16QAM in 69 four-PRB blocks whose
       iter_budget runs out exactly at the end of tile 260, and a 1x1 256QAM
       mmse job of 200 PRBs of 2 symbols from PRB 73. All bit-exact, with the
       degraded count of the second job 144.
     - top
     - passing
   * - top_tp_masks
     - Every transform-precoding mask with and without search. Top case
       tp_masks_reduced runs one 12x4 input of all four modulations under all
       16 masks as las in cell 0 and as mmse in cell 1, and under two masks
       with a budget that runs out in tile 1. Top case tp_masks_full runs a
       24x16 input as las with no layer, each single layer and every layer
       transform-precoded, with only layer 0, 7, 8 or 15 searched, and with
       the masks 0x5555, 0xAAAA, 0x00FF and 0xFF00. Besides the bit-exact
       check, the generator checks the numerics rules in the model: a
       transform-precoded layer and every layer of an mmse job carry the LLRs
       of the mmse job whatever the mask, the SINR records do not depend on
       mode or mask, and a las job with every layer transform-precoded uses no
       iteration. CNT_CYCLES is checked as in top_shape_sweep, so the fourth
       dl_mf cycle per RE of a searched job with transform-precoded layers is
       charged under every mask.
     - top
     - passing
   * - top_mode_neighbours
     - mmse and las REs of different cells meet in every unit. Top case
       mode_neighbours_reduced rings four cells back to back with reads
       answered at once, each running three jobs of one 16x4 input that
       alternate mmse and las, with transform-precoded layers in cell 1 and
       iter_budget 0 and cap 1 in cell 3. Reach checks fail the case unless
       each cell's first job, of the other mode, has started when the next
       cell reads its first tile. The generator checks that the las job with
       iter_budget 0 writes the same LLRs and SINR as the mmse jobs. It passed
       at seeds 1 to 6. Top case mode_neighbours_full runs the same jobs with
       a 20x8 input at full size, where it passed at seeds 1 to 3.
     - top
     - passing
   * - top_budget_tile_edge
     - Budgets that run out at a tile boundary. Top case
       budget_tile_edge_reduced runs one 16x4 las job of ten one-symbol PRBs in
       2-PRB blocks at cap 8 with an iter_budget one iteration below, equal to
       and one above the iterations of tiles 0 and 1 (the first turn and the
       first block) and of tiles 0 to 4 (inside a turn and a block), equal to
       and one below the whole job's need, of three tiles at cap 1, of 0 at
       cap 16, and of 2^31 - 1 and 2^31. A descriptor with cap 0 then fails
       with 0x0B. The generator checks the iterations and that exactly the REs
       after the tile are degraded when the budget ends on the boundary. Top
       case budget_tile_edge_full runs the same with a 24x12 job, whose REs
       spread over four engines. All bit-exact with C4 and C5 matching.
     - top
     - passing
   * - top_value_limits
     - Channel, IQ and noise words at their limits. Top case
       value_limits_reduced runs 16x4, 4x4 and 1x1 jobs of eight one-PRB
       blocks: an all-zero channel with noise 0, 1 and 0xFFFFFFFF, every
       channel and IQ entry at -32768-32768j with zero noise, channels of rank
       2 with noise 0 and 1, a channel of rank layers-1 with a noise variance
       of 1/256 of its strongest column, and a full-scale channel under zero
       IQ, each as las at cap 16, mmse and las at cap 1. Top case
       value_limits_full runs the same blocks in a 32x16 and a 16x16 job. From
       the numerics the generator expects LLRs of 0 in every all-zero block,
       the SINR of a dropped pivot (-72.23 dB) in the all-zero blocks with
       noise 0 and 1 and below -40 dB with noise 0xFFFFFFFF, every pivot after
       the first dropped in the equal-column block and none in the rank
       layers-1 block, and C0[25] in every job. All bit-exact, with output
       buffers starting at 0x80.
     - top
     - passing
   * - top_nr_order
     - LLR byte order and NR bit labels, and the SINR records, against an
       independent computation. Top cases nr_order_reduced (16x4, 9x3 and
       16x1) and nr_order_full (32x16 and 20x7) run clean jobs of every
       modulation at 32 dB as las and mmse. Besides the bit-exact check, the
       generator reads each LLR at the byte ``(s*prb_count*12 + r)*qm + k`` of
       the interface specification and requires it non-zero with the sign of
       bit k as the channel generator modulated it, and requires every SINR
       entry within 0.1 dB of the unbiased MMSE SINR computed in double
       precision from the quantized channel and noise word, and 0 past the
       last layer.
     - top
     - passing
   * - top_x_shift_negative
     - x shifts below 0 and c exponents at their top. No earlier case gave an
       x shift v_l below 0 or a c exponent above 25. Top case x_shift_reduced
       runs four 256QAM layers of nearly parallel full-scale columns whose
       pivots are kept while their x shifts reach -1, under clean and
       full-scale IQ with noise words of 0 and 16, as las, mmse and las with
       layers 0 and 2 transform-precoded. Top case x_shift_full does the same
       with sixteen layers, whose x shifts reach -2, and with copies of one
       column turned by 45 degrees per layer, whose c exponents reach 27. The
       generator checks both limits and a saturated x in the model, and every
       job is bit-exact.
     - top
     - passing
   * - top_z_wide
     - z0 and z past 2^31, where no earlier case went beyond 2^30.1. Top case
       z_wide_full runs a 32x16 las job of strongly correlated real 256QAM
       columns of 24 LSB with layer 0 sent at +480 grid units and the
       transform-precoded layers 1 to 15 at -30. The start of layer 0 is
       clamped at 15 and the estimates of the other layers are cancelled, so
       in both blocks the largest magnitude of z0 and of z at the final points
       lies above 2^31, which the generator checks in the model (about
       2^31.3). The same input runs with layers 0 and 1 searched, and as mmse.
       All bit-exact.
     - top
     - passing
   * - top_clamp_mix
     - Steps of QPSK and of 256QAM layers cut by the edge rule at both grid
       edges, also in one RE. Following the moves of every earlier case of
       ``dv/model/mkcases.py`` in the model, only hot_input_full had an RE
       with both kinds cut, and no reduced case had one, because an MMSE start
       mostly lies on the side of the optimum. Top case
       clamp_mix_reduced runs a 16x4 las job of alternate QPSK and 256QAM
       layers whose columns are correlated with a shared column, the 256QAM
       ones stronger, and in which three symbols in ten are sent 1.5 to 5
       times beyond their grid, so the start often lies on the wrong side of a
       far optimum. It runs at cap 16 and cap 3. The generator follows every
       winning move in the model and fails unless QPSK and 256QAM steps are
       cut at both edges and at least two REs have both kinds cut. Top case
       clamp_mix_full runs the same with a 32x16 job. All bit-exact.
     - top
     - passing
   * - top_staging_14sym
     - Turns of 14-symbol tiles fill the LLR staging. Each RE keeps 8 bytes
       per layer in staging, so at full size a 14-symbol tile takes 21,504
       bytes, and two turns of eight such tiles take the whole 336 KiB. No
       earlier case had tiles of more than 12 symbols with 16 layers. Top case
       staging_14sym_full rings a 16x16 mmse job of 17 PRBs (turns of 1, 8 and
       8 tiles) and a 20x16 las job of 12 PRBs in 4-PRB blocks (turns of 4 and
       8) together on two cells, and staging_14sym_reduced does the same with
       16x4 and 12x4 jobs. All bit-exact.
     - top
     - passing
   * - top_noise_clip
     - sigma^2 clipped at 2^47 - 1, so that 1/sigma^2 takes its largest
       exponent, 62, which no earlier case of ``dv/model/mkcases.py`` reached
       (60 at most). Top case noise_clip_reduced runs a 16x4 job whose channel
       columns hold two taps of one LSB, so the block shift is -21, under
       noise words of 2^30, 0xFFFFFFFF, 2^31 and 2^26, with full-scale IQ and
       IQ at the noise level, as las, mmse and las with a transform-precoded
       layer. Top case noise_clip_full does the same with a 32x16 job. The
       generator checks the clip, the exponent and a saturated Lambda in the
       model, and every job is bit-exact.
     - top
     - passing
   * - top_scale_carry
     - The rule that an LLR scale mantissa rounding up to 2^16 becomes 2^15
       with the exponent one lower. Following dl_chan in the model over every
       block of the earlier cases of ``dv/model/mkcases.py``, no layer took
       this rule. Top case scale_carry_reduced runs a 16x4 block whose noise
       word of 36,451,275 (found by a search over noise words) makes the
       mantissa of its 64QAM layer carry, as mmse, las with iter_budget 0 and
       las, so the MMSE soft bits of that layer use the carried scale. Top
       case scale_carry_full does the same with a 32x4 block. The generator
       checks the carry in the model, and every job is bit-exact.
     - top
     - passing
   * - top_l_saturated
     - L and W at their saturation limit of 2^25 - 1. Following dl_chan in the
       model over every block of the earlier cases of ``dv/model/mkcases.py``,
       neither L nor W ever saturated, and neither did U or A. Top case
       l_sat_reduced runs four blocks of a 16x4 job whose columns are strongly
       correlated with one shared column and one of them 2^-6 to 2^-10 as
       strong, so that L saturates below that pivot in every block and W in
       some, while every pivot is kept, under noise words of 0, 1 and 32, as
       las, mmse and las with layer 0 transform-precoded. Top case l_sat_full
       runs two such blocks of a 32x16 job with four weak layers. The model
       reports the largest L and W entry of a block (``l_peak``, ``w_peak``),
       and the generator checks both limits. Every job is bit-exact. No
       stimulus we tried saturated A.
     - top
     - passing
   * - top_corner_fuzz
     - Random jobs whose blocks draw the numeric corners of the cases above.
       ``corner_fuzz_job`` in ``dv/model/mkcases.py`` draws the shape, mode,
       mask, cap and budget of each job, and for each block a channel kind
       (Rayleigh at a random level, nearly parallel, correlated with weak
       columns, one-LSB taps, full scale, or with zero columns), a noise word
       (0, 1, from the channel power, random or 0xFFFFFFFF) and IQ that is
       clean, sent up to five times beyond the grid, full scale, at the noise
       level or zero. Top cases corner_fuzz_reduced (12 jobs, seed 750) and
       corner_fuzz_full (6 jobs, seed 751) are bit-exact, with output buffers
       starting at 0x80. Outside the suite, seeds 1000 to 1039 in the reduced
       build (16 jobs each) and 1100 to 1115 in the full build (10 jobs each)
       passed at testbench seeds 1 and 2, and seeds 1000 to 1019 and 1100 to
       1107 also at read and write latency means of 4 cycles, at 25% ready and
       valid, and with random stalls and EXOKAY responses.
     - top
     - passing
   * - top_single_layer_stride
     - With one layer llr_stride is not used. Top case
       single_layer_stride_reduced runs one-layer jobs with llr_stride 1,
       0xFFFFFFFF, 0x12345677 and 64, which is below the buffer size. All
       validate and are bit-exact.
     - top
     - passing

Targets
=======

The target tests are case folders that ``dv/model/mkperf.py`` writes into the
build folder from fixed seeds, so no memory image is committed. The script
``dv/tb/run_perf.sh`` runs them in the full build and reduces the logs to one
line per figure, ``figure <case>.<name> <value> target <target> PASS|MISS``. A
case passes when the testbench finds no error and every figure passes. A
figure that cannot be computed, for example because a sample or a log line is
missing, is a miss.

Each test runs at two scales. ``make capacity``, ``make sharing``,
``make isolation``, ``make latency`` and ``make determinism`` run the full
size outside CI. The short versions run in ``make test`` as the suite entry
perf_short, with the same checks on smaller jobs. The short capacity jobs
cover 48 PRBs against ``150,000*48/273 + 2,500`` cycles, and the short sharing
windows are 66,600 cycles long with 4-symbol tiles in place of 12-symbol ones,
so that a window still holds several scheduler rounds. A 66,600-cycle window
is too short for the 2-point target, so the short sharing cases check instead
that no cell's combined charge strays from ``T*w/sum(w)`` by more than the
fairness bound of the interface specification (Scheduling and sharing),
``w*(A + 3*Q) + 3*K*w/sum(w) + (1 - w/sum(w))*(L + 2*P)``, with ``L``, ``P``
and ``K`` taken from the cells' charges per job. ``perf_report.py`` reads the
bound and its constants from that section, so the check follows the text, and
a bound it cannot find or evaluate fails the case. The 2-point target is
checked over 333,000-cycle windows by ``make sharing``, which also reports the
bound of every cell in points of its worst window.

The channel is i.i.d. Rayleigh at 6 dB per layer and stream, where the model's
64QAM BER at 32x16 is 1.3e-2, inside the accuracy range. Pure-noise inputs
carry no signal and report their true noise variance, and on them about three
quarters of the searches run to the cap of 16. The memory model runs with its
defaults (read latency mean 300, write latency mean 100, 70 % ready and 80 %
valid) unless the test says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 26 52 8 10

   * - Test
     - What it shows
     - Level
     - Status
   * - top_capacity
     - The capacity example descriptor of the interface specification (cell
       2, slot 9, 273 PRBs, 32x16, 12 symbols, cap 16, iter_budget 400,000)
       completes within 150,000 cycles of its doorbell, counted to the write
       response of its completion record, and every output is bit-exact. The
       completion's deadline flag is left to this figure. The test also
       reports the read and write beats per tile against the 432-cycle tile
       pace (R5, R11), dl_chan's own work per block from its busiest stage
       (at most 480) with its waits for dl_mf banks, H and tiles reported
       apart, and the cycles per tile at the last RE of each tile leaving
       dl_mf and dl_las (at most 549, the pace the target needs). Case
       capacity. The last full run (``make capacity``) took 132,728 cycles at
       467.9 cycles per tile, bit-exact, with dl_chan working 386 cycles per
       block.
     - top
     - passing
   * - top_capacity_noise
     - The same job on pure noise, where the budget runs out, within 150,000
       cycles and bit-exact (R6). Case capacity_noise. The last full run
       took 147,461 cycles, bit-exact. The short run misses its scaled target
       (known failure).
     - top
     - full run passing
   * - top_capacity_wlat300
     - The same job with a 300-cycle mean write latency completes bit-exact,
       and its cycles and write beats per tile are reported (R5). The
       requirements give no write latency, so the cycles have no target.
       Case capacity_wlat300.
     - top
     - passing
   * - top_sharing_equal
     - Eight backlogged cells of one job shape and statistics, weights
       4:2:1:1:1:1:1:1. The host reads CNT_CYCLES and CNT_ITERS of every cell
       18 times per 333,000-cycle window. Over every sliding window that ends
       before a cell runs short of work, each cell's cycle share, iteration
       share and combined share (``cycles + iterations/4``) lie within 2 points
       of ``w/sum(w)``, and every output is bit-exact. Case sharing_equal.
     - top
     - passing
   * - top_sharing_mixed_shapes
     - The same with 6-symbol jobs beside 12-symbol jobs, 8 to 32 streams, 8
       to 16 layers and every chblk. The combined share of each cell is within
       2 points (R7). Case sharing_mixed.
     - top
     - passing
   * - top_sharing_odd_weights
     - Four backlogged cells of one job shape weighted 3, 5, 7 and 1, whose
       charge factors ``840/w`` are not powers of two. Over every
       sliding 66,600-cycle window of the run, each cell's combined charge
       lies within the fairness bound of the interface specification of
       ``T*w/sum(w)``, and every output is bit-exact. Case sharing_odd, which
       checks the bound at both scales, because the 2-point target is set for
       the weights 4:2:1:1:1:1:1:1 only. The short run holds one window and
       four samples more, so it gives three sliding windows. In its last run
       (``dv/tb/run_perf.sh short sharing_odd``, the command of perf_short)
       the worst deviations were 207, 1,017, 874 and 1,005 cycles against
       bounds of 3,702, 5,002, 6,193 and 2,454, with the weight-1 cell at a
       combined share of 4.7 % against 6.25 %.
     - top
     - short run passing, full run not made
   * - top_isolation_noise_cell
     - Cell 0 runs pure-noise jobs at cap 16 with a budget of 10^8 beside seven
       cells, each with one capacity-shaped job whose deadline is eight times
       its share of 150,000 cycles plus 20,000 (1,220,000 at full size). No
       other cell counts a deadline miss, their completions carry no miss flag
       and every output is bit-exact (R8). Case isolation. The short run
       passes. The last full run (``make isolation``) had no deadline miss,
       with the slowest of the seven jobs done after 999,667 cycles, and every
       output bit-exact.
     - top
     - passing
   * - top_latency_eight_ring
     - Eight idle cells ring back to back with capacity-shaped jobs (three
       rounds at full size). The register port takes one write at a time, so
       the doorbells land a few cycles apart. Every cell's first H read is
       issued within 2,500 cycles of its doorbell (R3). Case latency_eight.
     - top
     - passing
   * - top_latency_idle_vs_backlog
     - Seven cells backlogged with capacity-shaped jobs while idle cell 7 rings
       a 1-PRB job 24 times (6 in the short run) at offsets spread over a
       turn, and waits for its completion each time. Every first H read is
       issued within 2,500 cycles of the doorbell (R3). Case latency_backlog.
     - top
     - passing
   * - model_ber
     - Uncoded BER at 32x16 with 16QAM and 64QAM lies within 0.25 dB of the
       double-precision model where BER is between 10^-1.5 and 10^-2. Runs
       outside CI (``make ber``), which reports the gap for both
       constellations.
     - model
     - passing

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
     - R1. Several cells interleaved with long searches stay bit-exact, and the
       bound checker sees no block slot reallocated while an RE refers to it.
       Top cases block_slot_interleave (reduced build, two 12-PRB 16x4 jobs of
       4 symbols per cell) and block_slot_interleave_full (full build, two
       12-PRB 32x16 jobs of 2 symbols per cell) ring four cells together with
       every layer 256QAM at 2 dB, cap 16 and 1-PRB blocks, so that every job
       takes two turns and the scheduler has four backlogged cells. A reach
       check fails the case unless cells 1 to 3 have issued LLR writes of
       their first jobs when cell 0 issues the first IQ read of its second
       job. Every output is bit-exact. The bound checkers of dl_chan and
       dl_las, with their block slot checks, run in every top case. The block slot checks
       also run in both unit tests, and unit_chan holds every slot in one run.
     - top
     - passing
   * - model_tp_no_worse
     - R2. With a transform-precoded layer present, the searched layers are no
       worse than MMSE. Run as pytest
       ``test_numerics.py::test_search_with_transform_precoded_layers_beats_mmse``.
     - model
     - passing
   * - top_tp_layers
     - R2. A las job with transform-precoded layers is bit-exact and runs at 4
       dl_mf cycles per RE. Top case tp_layers (20x8, layers 0, 2 and 7
       transform-precoded) is bit-exact. Performance case tp_rate runs a 20x8
       las job with the same layers transform-precoded, 8 PRBs of 12 symbols in
       4-PRB blocks at 25 dB, so that dl_mf sets the pace, and reduces the
       spacing of the last RE of each tile leaving dl_mf to cycles per RE
       (target at most 4). It runs in perf_short and in ``make perf``, and the
       last run (``dv/tb/run_perf.sh short tp_rate``) measured 4.0 cycles per
       RE, bit-exact.
     - top
     - passing
   * - top_window_top_13sym
     - R4. A 13-symbol job and a 1-PRB, 1-symbol job (cases sym13_top and
       small_1prb_1sym) placed against the top of the cell window complete with
       status 0. The AXI checker sees no burst crossing 4 KiB or leaving the
       window. The AXI checker and the window check of the testbench run in
       every top case.
     - top
     - passing
   * - top_field_limits
     - Descriptor fields at their limits. Top case limits_reduced (reduced
       build) runs a 1x1 256QAM job of 14 symbols at PRB 272 in a short 4-PRB
       block with cap 1, iter_budget 0xFFFFFFFF, slot 0xFFFF and tag
       0xFFFFFFFF, a 16x4 las job of 13 symbols in 2-PRB blocks with
       iter_budget 0, whose 468 REs are all degraded with no iteration, a 4x4
       las job with every layer transform-precoded placed against the window
       top, and an mmse job ending at PRB 272 whose llr_stride of 192 equals its
       largest layer buffer. All four are bit-exact.
     - top
     - passing
   * - top_budget_edges
     - The budget rule at its edges and at odd caps, with two budgeted jobs of
       one cell in flight. Top case budget_edges (reduced build) runs the same
       16x4 job twice in each of cells 0 to 2 at caps 5, 7 and 13, once with
       iter_budget equal to the iterations the model says it needs, which
       leaves no RE degraded, and once with one iteration less, which
       degrades at least one. Cell 3 runs it at cap 16 with half its need and
       with an iter_budget of 1. All eight jobs are rung together and are
       bit-exact, with C4, C5, CNT_ITERS and CNT_DEGRADED as the model gives.
     - top
     - passing
   * - top_field_limits_full
     - Shapes at the full-size limits. Top case limits_full (full build) runs a
       17x16 las job at PRB 271 in a 2-PRB block with layers 0 and 15
       transform-precoded, where an RE spans two 64-byte halves and two dl_mf
       column passes, a 16x16 mmse job with as many layers as streams, a 32x1
       256QAM las job of 14 symbols in a 4-PRB block at cap 1 with IQ and LLR
       against the window top, and a 31x13 las job with iter_budget 0, whose
       24 REs are all degraded. All four are bit-exact.
     - top
     - passing
   * - top_window_top_40bit
     - Extents are compared with enough bits that one running past 2^40 fails.
       Top case window_top_40bit (reduced build) gives cell 3 the window 0 to
       0xFF_FFFF_FFFF. A job whose SINR, LLR, noise, H and IQ buffers are
       stacked against the last byte is bit-exact. Descriptors whose IQ, H,
       noise, layer-1 LLR or SINR extent starts inside the window and ends
       past 2^40 fail with 0x10 to 0x14 at the extent's start, and one whose
       layer-2 LLR buffer starts at exactly 2^40 fails with 0x13 (its error
       address, which C6 and C7 cannot hold, is not compared).
     - top
     - passing
   * - unit_chan_cycles
     - R6. dl_chan takes at most 480 cycles per 32x16 block and reports its
       cycles per block against the 432-cycle design goal. Both unit_chan runs
       print the cycles per block on an idle unit and back to back, and the run
       script fails unit_chan_full when the largest commit-to-commit interval
       of full-size blocks sent back to back is above 480 cycles or is not
       printed. The last run of unit_chan_full printed a mean of 391 and a
       largest interval of 464 cycles, the first block after the
       slot-exhaustion blocks, with every other interval at 388.
     - unit
     - passing
   * - top_sharing_unequal_stats
     - R8 and S4. Eight backlogged cells, the weight-4 cell fed pure noise at
       cap 16 and the others at the accuracy SNR. The combined charge
       ``CNT_CYCLES + CNT_ITERS/N_ENGINES`` of every cell stays within 2 points
       of its weight over every two-slot window. The cycle and iteration
       shares are printed but not checked. Case sharing_noise, run by
       ``make sharing`` and in make test.
     - top
     - passing
   * - top_reset_mid_traffic
     - R9. Reset with all cells busy and the memory reset too. Afterwards every
       register reads its reset value and a new job is bit-exact. Top case
       reset_all_busy (reduced build) reads STATUS.busy as 1 in all eight cells
       and then resets the block and the memory. ID, PARAMS, the global
       registers and every register of every cell must then read their reset
       values, a new job in cell 3 is bit-exact, and the output bytes of the
       cut jobs hold either their final or their initial value. Top case
       tb_reset_midtraffic resets one cell's job and runs a new descriptor, and
       unit_las_full resets dl_las in mid-traffic.
     - top
     - passing
   * - top_reset_quiesce
     - R9. Global enable cleared, STATUS.idle awaited, then the block alone is
       reset while the memory keeps running. No stale response reaches the
       block and a new job is bit-exact. Run as top case reset_quiesce, with
       jobs running in cells 0 and 1 when the enable is cleared, which the
       case checks by reading STATUS.busy of both cells just before. The
       testbench checks that the memory holds no open transaction when the
       reset starts.
     - top
     - passing
   * - top_reset_first_cycle
     - R9. An AXI4-Lite write and read in the first cycle after reset are
       accepted and answered, and the first doorbell's reads follow at once.
       While rst_n is low no ready or valid named in the specification is
       asserted. Top case tb_first_cycle covers register writes and reads in
       the first cycle after reset, and a write and a read of one register
       presented together in that cycle. In top case reset_all_busy the first
       doorbell after the reset must be followed by the cell's first H read
       within 2,500 cycles, the latency figure of the specification. The last
       run took 5 cycles to the descriptor read and 51 to the first H read. The
       AXI checker asserts the quiet ports while rst_n is low in every top
       case.
     - top
     - passing
   * - top_abort_in_flight
     - R10. Descriptors posted with jobs draining, admitting and fetched, then
       an abort and a doorbell right after it. Every descriptor up to the abort
       index completes once with status 5 in ring order, the new descriptor
       runs only after re-enable, and the other cells stay bit-exact. Top case
       abort_in_flight (reduced build) first runs descriptors 0 to 9 of cell 0,
       which fail the cell check, then posts 10 to 17 and aborts once job 10
       has requested every IQ byte without completing and job 11 has requested
       part of its IQ. The memory holds the response to job 10's first LLR
       beat until the abort, so job 10 cannot complete before job 11 starts
       reading, whatever the pace. Records 10 and 11 must carry code 0x50
       with their tag and slot, and 12 to 17 code 0x51 with tag and slot 0.
       After re-enable it posts 19 and 20 and aborts while job 18 drains and
       the fetch of 19 is open, with the response to job 18's first LLR beat
       and the read data of descriptor 19 held until the abort. Record 18
       carries 0x50, 19 carries 0x50 with zero counts and nothing written,
       and 20 carries 0x51. Each abort is followed by a doorbell in the next
       register write, which must take effect at most 3 cycles after the
       abort. For 500 cycles after each abort DRING_CONS and CRING_PROD stay
       at the abort index and CTRL and STATUS read 0, and the descriptor
       posted during the second abort then completes bit-exact. Cells 1 to 3
       run two jobs each across both aborts, bit-exact. The testbench fails
       the case when a state is not reached within 200,000 cycles or is left
       during the abort write. The three states of the finding cannot meet at
       one abort, because a cell holds two jobs. The case also passed with
       seeds 2 to 4, at 30 and 20 cycles mean read and write latency and at
       1,000 and 400 (``dv/tb/run_tests.sh reduced`` with ``SEED`` and
       ``PLUSARGS`` set). Pytest ``test_tlm.py::test_abort_order`` checks the
       completion order and a doorbell during the abort in the model. Top case
       abort_contexts aborts search contexts, and abort_fetch aborts once the
       first fetch is outstanding, with its read data held until the abort.
     - top
     - passing
   * - top_two_bank_deadlock
     - S1. All layers 256QAM and 12 symbols, two seven-tile turns hold staging,
       then two idle cells ring. Every job completes, because blocks are
       admitted only whole. Run as top cases stage_pressure and
       stage_pressure_abort, with 12-symbol 16x16 jobs on cells 0 and 1. A
       reach check fails the case unless the big jobs of cells 0 and 1 are
       still in flight when the descriptors of cells 2 and 3 are fetched (only
       cell 0 in stage_pressure_abort, where cell 1 may have completed its
       abort by then).
     - top
     - passing
   * - model_small_budget
     - S2. A 1-PRB job with cap 16 and iter_budget 1,465. No RE is degraded
       when the searches converge early, and the iterations match. Run as
       pytest ``test_tlm.py::test_model_small_budget``.
     - model
     - passing
   * - top_small_budget
     - S2. The same job at the top, bit-exact, with C4 and C5 matching. Run as
       top case small_budget.
     - top
     - passing
   * - model_abort_cring_full
     - S3. A 64-entry descriptor ring, a 16-entry completion ring, 64
       descriptors posted, then an abort. The host consumes slowly. Run as
       pytest ``test_tlm.py::test_model_abort_cring_full``.
     - model
     - passing
   * - top_abort_cring_full
     - S3. The same at the top. All 64 completions arrive once each in ring
       order, none is lost or overwritten, and only this cell stalls. Run as
       top case abort_cring_full. The abort waits until the first fetch is
       outstanding, and the memory holds that fetch's read data until the
       abort has been written. The host waits 3,000 cycles with the
       completion ring full while cell 1 completes a job, and then consumes
       all 64 records. The memory check sees only the last 16 records, because the ring wraps.
       The others are checked through CRING_PROD, DRING_CONS and CNT_JOBS.
     - top
     - passing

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
     - Every register reads its reset value, ID and PARAMS in both builds. Run
       as top cases tb_reg_reset_full and tb_reg_reset_reduced.
     - top
     - passing
   * - top_regs_access
     - Partial strobes, unmapped addresses, read-only registers, illegal ring
       sizes and weights are ignored. A read at the same edge as a write
       returns the old value. The cases tb_reg_reset_full and
       tb_reg_reset_reduced cover unmapped addresses, read-only registers, ring
       sizes, weights and address bits 1:0. Top case tb_reg_write_read presents
       30 writes each together with a read of the same register, the read
       delayed by 0 to 6 cycles, and checks the old or new value by the edges
       that raised RVALID and BVALID. It fails unless the pairs include a read
       whose RVALID rose before BVALID, one at the same edge and one after. Top case tb_reg_strobe writes every
       register class (global and cell CTRL, read-only, WEIGHT, DEADLINE,
       COALESCE, IRQ_ENABLE, the locked window and ring registers, DRING_SIZE
       and CRING_SIZE, DRING_PROD, CRING_CONS and IRQ_STATUS) with the strobes
       0, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x7 and 0xE and checks that nothing
       changes: no abort starts, a partial doorbell posts nothing in 3,000
       cycles, a partial ring-size write clears no index, and a set IRQ_STATUS
       bit stays set.
     - top
     - passing
   * - top_regs_locked
     - Writes of window and ring registers while the cell is enabled or busy
       are ignored and read back the old value. The cases tb_reg_reset_full and
       tb_reg_reset_reduced cover an enabled cell, and pytest
       ``test_tlm.py::test_locked_registers_and_index_wrap`` covers the model.
       Top case locked_busy disables cell 0 while its job runs and, with
       STATUS.busy reading 1, writes all ten window and ring registers. Each
       must read its old value, the ring-size writes must leave DRING_PROD
       alone, and the job completes bit-exact. Once STATUS.busy reads 0 the
       writes take effect.
     - top
     - passing
   * - top_desc_validation
     - Every validation code 0x01 to 0x14 with status and error address, and no
       data read for a rejected descriptor. The codes, statuses and error
       addresses are covered by top_desc_codes below. The testbench fails a
       record with status 1 or 4 when data reads were matched to that
       descriptor's buffers alone, in every top case.
     - top
     - passing
   * - top_desc_codes_reduced
     - Validation at the reduced-size limits, and the lowest code when several
       checks fail. Top case bad_desc_reduced_limits (reduced build) posts
       descriptors one past the limits (17 streams, 5 layers, 15 symbols,
       cap 17, prb_count 274, prb_start 273) and descriptors that fail
       two checks: symbols 0 with the LLR buffer outside the window (0x06), a
       misaligned H address with IQ outside the window (0x0D), a reserved bit
       of W4 with cap 0 (0x02), llr_stride too small with H below the window
       (0x0F), H and SINR both outside the window (0x11), a qm code of an
       unused layer with an unaligned llr_stride (0x0C), layers above streams
       with chblk 3 (0x09), and a reserved bit of W14 (0x02). Each gets one
       record with the code the model gives, and a valid 16x4 job of 14
       symbols at PRB 272 follows bit-exact.
     - top
     - passing
   * - top_cring_full
     - A full completion ring stalls its own cell only, and the cell resumes
       when CRING_CONS is written. Run as top case cring_full (five jobs into a
       2-entry ring beside cell 1), with pytest
       ``test_tlm.py::test_cring_full_stalls_only_its_cell`` in the model.
     - top
     - passing
   * - top_ring_errors
     - Ring errors 0x80 to 0x84 halt the cell with ERR_CODE, ERR_ADDR and
       IRQ_STATUS[1], and re-enable resumes from the documented indices. Run
       as top case ring_errors (0x84 and 0x80 in cell 0 with recovery, 0x82,
       0x81 and 0x83 in cells 1 to 3), with pytest
       ``test_tlm.py::test_ring_errors`` in the model.
     - top
     - passing
   * - top_irq_coalesce
     - Count and timer coalescing, including count 0 and 1, the timer example
       of the specification, and irq following IRQ_ENABLE. Run as top case
       coalesce_irq. The timer phase has count 4, timer 2,000 and three
       completions, and the interrupt must rise 2,000 to 2,008 cycles after
       the write response of the first record.
     - top
     - passing
   * - top_ring_wrap
     - 1,030 descriptors through 1024-entry descriptor and completion rings,
       with valid jobs at entries 1020 to 1023. Both rings wrap, and the
       records written after the wrap replace the first six. Run as top case
       ring_wrap_1024 at a mean read latency of 30 cycles.
     - top
     - passing
   * - top_irq_w1c_race
     - A W1C write and a new event in the same cycle leave the bit set. Top
       case w1c_race (reduced build) aims a W1C write of IRQ_STATUS[2] at the
       edge of a deadline miss, from 2 cycles before to 2 cycles after, and of
       IRQ_STATUS[0] at the edge of a coalescing-timer expiry (count 2, timer
       300), from 1 cycle before to 1 cycle after. A first run of each event
       measures its edge through irq, which follows IRQ_STATUS one cycle later.
       Afterwards the bit must read 1 when the write took effect at or before
       the event and 0 when it came later, and STATUS[3] must read the same as
       IRQ_STATUS[2]. The case fails when a write misses the edge it was aimed
       at. The deadline jobs are bit-exact with C0[24] set. Top case
       w1c_ring_error (reduced build) does the same for IRQ_STATUS[1], aimed
       from 2 cycles before to 2 cycles after the ring error 0x81 of a
       descriptor ring placed below the window. Each round halts the cell on
       descriptor 0 and checks ERR_CODE, ERR_ADDR and DRING_CONS, then writes
       DRING_SIZE to clear the indices and enables the cell again.
     - top
     - passing
   * - top_counters
     - CNT_JOBS, CNT_ITERS, CNT_DEGRADED and CNT_DLMISS match the model, and
       CNT_CYCLES matches the tile charges. The generated top cases read back
       CNT_JOBS against the model, and CNT_ITERS and CNT_DEGRADED wherever no
       killed job makes them depend on timing. CNT_DLMISS is read back in the
       error, deadline, interrupt and random cases. Top case sched_counters
       reads back CNT_CYCLES of two cells against the tile charges of the
       interface specification, summed by its generator ``dv/tb/jobq_cases.py``.
     - top
     - passing
   * - top_doorbells_same_time
     - Doorbells of two cells in successive cycles are both served. The
       register port applies one write at a time, so two doorbells never share
       a cycle (*Delos-MIMO interface*, Ordering), and this design takes a
       write every 3 cycles at best. Top case doorbells_back_to_back writes six
       doorbells of cell 0, one descriptor each, so that the doorbell records
       merge, and then doorbells of cells 1 to 7, each in the next write the
       port takes. It fails if a doorbell takes effect more than 3 cycles after
       the one before, and all 13 jobs are bit-exact.
     - top
     - passing
   * - top_cring_no_overwrite
     - A completion record never overwrites an entry that software has not
       consumed (*Delos-MIMO interface*, Completion ring). The testbench counts
       the records of each cell answered OKAY and keeps the last CRING_CONS
       the host wrote, both reset by a CRING_SIZE write and by reset, and
       fails any record written to an entry between them, in every top case.
       A case written to break the rule behind the block's back (CRING_CONS
       written without the testbench knowing) fails on both records that
       followed.
     - top
     - passing
   * - top_ring_window_edges
     - Ring entries are checked against the window one at a time. Top case
       ring_window_edges (reduced build) places a descriptor ring of 8 entries
       so that entry 3 ends on WIN_LIMIT. Descriptors 0 to 3 complete
       bit-exact and descriptor 4 halts the cell with 0x81 at the address just
       past the limit, with DRING_CONS at 4. A completion ring of 4 entries
       whose entry 1 ends on the limit takes two records, and the third job
       halts the cell with 0x83 while its data is written. A 4-entry
       descriptor ring behind a 2-entry completion ring is then posted exactly
       full twice, so both indices wrap, and one descriptor more gives 0x84
       with the written index kept. Writing a legal producer index and
       CTRL.enable resumes the cell.
     - top
     - passing
   * - top_empty_window
     - A window with WIN_LIMIT below WIN_BASE fails every access. Top case
       tb_empty_window (reduced build) rings a cell whose limit is one line
       below its base. The cell halts with 0x81 on descriptor 0 without
       reading it, and irq follows IRQ_STATUS[1]. Once the halted cell's
       limit is written again, it completes the descriptor (status 1, code
       0x01).
     - top
     - passing
   * - top_irq_coalesce_limits
     - Coalescing at the limits of COALESCE. Top case coalesce_limits (reduced
       build) runs 513 descriptors that fail the cell check through 256-entry
       rings. With count 255, 254 pending completions leave IRQ_STATUS[0]
       clear for 2,000 cycles and the 255th sets it. With timer 1 the
       interrupt must rise 1 to 9 cycles after the record's write response.
       With timer 0xFFFFFF and count 3, two completions leave the bit clear
       for 3,000 cycles, and a write of timer 100 then sets it within 8
       cycles, because the oldest completion has been pending longer. Count
       255 beside the longest timer sets the bit at the 255th completion.
     - top
     - passing
   * - top_weights_odd
     - WEIGHT writes of 10 and 12 to 15 are ignored, and the weights 3, 5, 6
       and 7 leave results and counters exact. Top case weights_odd (reduced
       build) writes the ignored values to four cells, then weights them 3,
       5, 6 and 7, rings two las or mmse jobs of 1-, 2- and 4-PRB blocks in
       each and writes the weights in reverse order while the jobs run. Every
       job is bit-exact and CNT_CYCLES of each cell equals the tile charges
       that ``dv/tb/jobq_cases.py`` sums from the interface specification.
     - top
     - passing
   * - top_doorbell_first_cycle
     - Doorbells in the first cycle after reset and in the write right after
       a re-enable. Top case doorbell_first_cycle (reduced build) resets the
       block and the memory while cells 0 to 2 run and cell 3 aborts into a
       full completion ring, then writes DRING_PROD of the disabled cell 0 in
       the first cycle after reset. With DRING_SIZE left at its reset value,
       the cell is programmed and enabled, and the job runs bit-exact. The
       cell then runs a job rung in the write after CTRL.enable that follows
       an abort, and one rung right after the global enable is set again.
     - top
     - passing
   * - top_disable_fetch_open
     - Clearing CTRL.enable while a fetch is outstanding runs the fetched
       descriptor normally (*Delos-MIMO interface*, Ordering). Top case
       disable_fetch_open (reduced build) holds the read data of descriptor
       0, so that STATUS.busy reads 1 and STATUS.idle 0, clears the enable,
       releases the data and expects a bit-exact job, then no fetch for 3,000
       cycles of a descriptor posted while disabled. With the global enable
       clear, nothing is fetched and STATUS.idle reads 1, and an abort of four
       posted descriptors into a full 2-entry completion ring, started by a
       write of CTRL 5, still runs with enable at 0. Writes of CTRL 1 and 5
       during the abort leave CTRL at 4, and after the abort CTRL reads 0. A job rung after both
       enables are set again is bit-exact.
     - top
     - passing
   * - top_regs_apart
     - AW and W of one write may arrive apart in either order, and read data
       held by the host keeps the value of its RVALID edge. Top case
       tb_reg_apart (reduced build) writes DEADLINE of cell 1 with W trailing
       or leading AW by 0 to 40 cycles, a doorbell and the global CTRL 12
       cycles apart. From 8 cycles apart a read made before the second half
       must return the old value, and BVALID must not rise before both
       handshakes. It then holds RREADY low for 12 to 300 cycles while the
       register is written, and the held data must be the old value, the next
       read must not be taken before the held data, and it must return the new
       value.
     - top
     - passing
   * - top_regs_write_held
     - The next write is taken only after the previous write response
       (*Delos-MIMO interface*, Register access). Top case tb_reg_write_held
       (reduced build) holds BREADY low for 40 and 200 cycles, reads the
       register during the hold (it must return the new value, because a
       write takes effect at its BVALID edge) and presents the next write,
       whose AW and W must not be taken before the held response. A read made
       once they are taken must return the first value until the second
       BVALID.
     - top
     - passing
   * - top_regs_reset_requests
     - An AXI4-Lite request made while ``rst_n`` is low is taken only after the
       reset ends, and a reset drops open transactions (*Delos-MIMO
       interface*, Reset). Top case tb_reg_reset_requests (reduced build)
       presents a write and a read from the first edge of a reset of 1 to 6
       cycles, of the block and memory and of the block alone, and holds them.
       No handshake may happen while ``rst_n`` is low, the write must take
       effect after the reset and the read must return the reset value. A
       write response and read data left waiting at a reset must not come
       back afterwards, and half a write (its address or its data alone) cut
       by a reset must leave no trace in the next write. The testbench now
       fails any register port handshake at an edge with ``rst_n`` low, in
       every top case.
     - top
     - passing
   * - top_regs_alias
     - Writes to unlisted addresses change nothing and reads of them give 0.
       Top case tb_reg_alias (reduced build) gives every read-write register of
       the eight cells its own value, writes all ones and then 0xB to each of
       the 787 unlisted words (0x014 to 0x0FC, offsets 0x74 to 0x7C of every
       cell, 0x500 to 0xFFC), reads each of them as 0 and then reads every
       register of every cell back.
     - top
     - passing
   * - top_regs_write_read_other
     - A write and a read of a register the write changes, in flight
       together, for the registers with side effects. Top case
       tb_reg_write_read_other (reduced build) pairs, with the read 0 to 6
       cycles after the write, a W1C of IRQ_STATUS[1] after ring error 0x84
       with a read of IRQ_STATUS, a write of CTRL.enable with a read of
       STATUS.halted, a DRING_SIZE write with a read of DRING_PROD, and writes
       of WIN_LIMIT_LO and DRING_PROD with reads of their masked values. The
       read must return the old value when its RVALID rose no later than
       BVALID. It also writes the strobe patterns 0x5, 0x6, 0x9, 0xA, 0xB and
       0xD, which tb_reg_strobe leaves out, to DEADLINE, CTRL, IRQ_STATUS,
       DRING_SIZE, WEIGHT and the global CTRL, and nothing changes.
     - top
     - passing
   * - top_regs_random
     - Random register traffic with the block disabled agrees with the
       register model of ``dv/model/dlmodel/tlm.py``. Top cases reg_random_1
       and reg_random_2 (reduced build, written by ``dv/model/mktiming.py``
       on seeds 1 and 2) each make 500 random operations over the eight
       cells: writes of every writable cell register with random values and
       address bits 1:0 (ring sizes and weights legal and illegal, some with
       bits set above their field, which makes the value illegal, producer
       indices with and without bits above the index, some of which halt the
       cell with 0x84, enable bits that lock and unlock the context, W1C),
       writes of read-only registers, unlisted addresses and the global CTRL
       with its enable clear. Each write is made plain, with AW and W up to 24
       cycles apart, or in flight with a read of the register (or of
       DRING_PROD for a DRING_SIZE write), and some reads hold their data. A
       random read follows about one write in three, and every register of
       every cell is read at the end.
     - top
     - passing
   * - top_counters_sticky
     - The counters and the error registers are cleared only by reset, and
       writing a ring base leaves the indices alone. Top case counters_sticky
       (reduced build) runs a las job whose budget runs out, an mmse job that
       misses a 1-cycle deadline at fetch and a descriptor failing validation
       in cell 1, moves both ring bases while the cell is disabled (the
       indices stay at 3, and descriptor 3 is fetched from the moved ring and
       its record written to the moved ring's entry 3), then halts the cell
       with 0x81 on a descriptor ring placed above the window (ERR_ADDR_HI
       0x61). A later doorbell past the ring size must replace the record
       with 0x84 and ERR_ADDR 0. Writes of 0 and all ones to every read-only register, CRING_SIZE
       and DRING_SIZE writes, an abort, re-enable and the global enable
       cleared and set leave CNT_CYCLES (the tile charges), CNT_ITERS,
       CNT_DEGRADED, CNT_DLMISS, CNT_JOBS and the error registers unchanged,
       and a reset returns every register of the cell to its reset value.
     - top
     - passing
   * - top_doorbell_repeat
     - A write that leaves DRING_PROD unchanged posts nothing, and index bits
       above ``2*DRING_SIZE - 1`` are dropped. Top case doorbell_repeat
       (reduced build) writes DRING_PROD 1 of a disabled cell, writes it again
       three times 50 cycles apart and writes 2 30,000 cycles later.
       Descriptor 1 has a deadline of 15,000 cycles, which it meets only when
       it counts from the last doorbell. Had the repeats taken doorbell
       records, the last doorbell would merge into the newest of four and the
       job would miss. Producer indices 0xFFFFFFF3 and 0x7F6 then post one
       and three more descriptors of an 8-entry ring without a ring error.
     - top
     - passing
   * - top_irq_coalesce_pending
     - Completions counted while IRQ_STATUS[0] is set stay pending through
       its W1C, and irq follows IRQ_ENABLE and IRQ_STATUS one cycle later. Top
       case coalesce_pending (reduced build) sets the bit by count 4, takes
       two more completions, clears the bit, and two further completions set
       it again. With count 4 and timer 3,000 a completion counted while the
       bit is set must set it again 3,000 cycles later although the bit was
       cleared 1,500 cycles after it. Writes of IRQ_ENABLE (4, 1, 6, 7) and
       W1C must change ``irq`` exactly at the edge after the write took
       effect, and a completion with IRQ_ENABLE 0 sets the bit without
       raising ``irq`` or IRQ_SUMMARY.
     - top
     - passing
   * - top_host_writes_busy
     - WEIGHT, DEADLINE, COALESCE, IRQ_ENABLE and IRQ_STATUS can be written
       at any time. Top case host_writes_busy (reduced build) rings two las or
       mmse jobs in each of cells 0 to 3 and makes 150 random writes of these
       registers of all eight cells on seed 7, 0 to 40 cycles apart, half of
       them read back (weights 0 to 15, deadlines 0 or beyond 2^30 cycles,
       coalescing counts 0 and 1 with random timers, W1C of bits 1 and 2).
       Every job stays bit-exact and no deadline is missed.
     - top
     - passing
   * - top_overflow_in_flight
     - A doorbell that posts more than DRING_SIZE descriptors while jobs run
       halts the cell, and the jobs in flight finish. Top case
       overflow_in_flight (reduced build) writes DRING_PROD 7 to a 4-entry
       ring of cell 3 while its two 3-PRB las jobs run. The cell halts with
       0x84 and the written index kept, writes of DRING_SIZE and
       DRING_BASE_LO while it is halted but busy are ignored, both jobs
       complete bit-exact with
       their records, and a correct index and re-enable serve descriptor 2.
     - top
     - passing
   * - top_overflow_after_fetch
     - A doorbell counts the descriptors posted from the DRING_CONS that the
       read data of the last descriptor taken has advanced. Top case
       overflow_after_fetch (reduced build) runs descriptors 0 and 1 of an
       8-entry ring in each of cells 0 to 4 and holds the read of descriptor
       1. The memory then releases it so that DRING_PROD = 1 takes effect 0
       to 4 edges after its R beat, one offset per cell, which posts 15
       descriptors. Each cell must halt with 0x84 and IRQ_STATUS[1], keep
       DRING_CONS at 2 and fetch nothing more while both jobs finish.
     - top
     - passing
   * - top_ring_size_clear_edge
     - A ring size write clears the indices at the edge it takes effect.
       Top case ring_size_clear_edge (reduced build) consumes three jobs of a
       cell with 16-entry rings, disables it and waits for STATUS.busy 0. It
       then writes CRING_SIZE = 2 and DRING_SIZE = 4, each with a read of
       CRING_PROD or DRING_CONS sampled one edge after the write in cell 0,
       which must return 0, and at the same edge in cell 1, which must return
       the old 3.
     - top
     - passing
   * - top_abort_write_ignored
     - Writing CTRL.abort during an abort, or writing 0, changes nothing.
       Top case abort_write_ignored (reduced build) aborts three posted
       descriptors of cell 4 into a 2-entry completion ring, posts two more
       while the abort waits for the ring, writes CTRL 4 and 0, and then
       DRING_SIZE, CRING_SIZE, WIN_LIMIT_LO and CRING_BASE_LO, which must be
       ignored because the abort keeps the cell busy. It then consumes the
       records. The abort ends at index 3 with three 0x51
       records, and after re-enable the two later descriptors run.
     - top
     - passing
   * - top_global_disable_fetch_open
     - Clearing the global enable while a descriptor fetch is outstanding
       runs the fetched job normally and fetches nothing more. Top case
       global_disable_fetch_open (reduced build) holds the fetch of a job of
       cell 6, clears the global enable (STATUS.idle reads 0), releases the
       fetch and expects the job bit-exact, then posts to cells 6 and 7, which
       fetch nothing for 3,000 cycles while STATUS.idle reads 1, and run once
       the enable is set.
     - top
     - passing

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
     - SLVERR and DECERR on IQ, H and noise reads give status 2 with codes 0x20
       to 0x22, REs done a multiple of symbols*12, and counted tiles bit-exact.
       Pytest ``test_tlm.py::test_read_errors`` covers the three codes in the
       model. At the top, rderr_decerr covers DECERR on IQ (see
       top_decerr_mid_burst), decerr_h_four_cells DECERR on H, and
       rderr_nth_burst SLVERR on beat 9 of the third IQ burst of a tile and
       DECERR on the last beat of the second H burst of a block, armed by burst
       number because the burst cut belongs to the block. Its error addresses
       are masked for that reason. Top case noise_sinr_errors covers SLVERR on
       the noise read (code 0x22).
     - top
     - passing
   * - top_write_errors
     - SLVERR and DECERR on LLR and SINR writes give status 3, code 0x30, and
       no access of the job follows its completion. Pytest
       ``test_tlm.py::test_write_error`` covers an SLVERR on the SINR write in
       the model. Top cases kill_wrerr_first and kill_wrerr_row cover SLVERR
       and DECERR on LLR writes of several jobs followed by valid jobs, and
       wrerr_midturn an LLR row of tile 4 in the middle of an 8-PRB turn. The
       testbench fails any burst into a job's buffers after its completion
       record, in every top case. Top case noise_sinr_errors covers DECERR on
       the SINR record of block 1.
     - top
     - passing
   * - top_random_traffic
     - Eight cells with random valid and invalid descriptors over every shape
       (streams, layers, per-layer qm, transform-precoded layers, chblk 1, 2
       and 4, PRB ranges, 1 to 14 symbols, both modes, cap and budget),
       random memory latency and backpressure, random SLVERR and DECERR on
       reads and writes, and random aborts. Each descriptor gets exactly one
       completion, outputs of completed jobs are bit-exact and written once,
       and no burst leaves its cell's window. Cases are generated in the build
       folder by ``dv/model/mkrandom.py``. The top_random entry of make test
       runs seeds 1 to 3 with short jobs, and ``make random`` runs seeds 101 to
       110 with longer ones, and all thirteen seeds pass. Two faults first
       seen on these seeds have their own top cases. In tile_after_last_block
       a 2-PRB job in one 4-PRB block has its second tile admitted after its
       block went to dl_chan and after the cell fetched its next job, which
       must still read its own first IQ tile. Its reach check fails the case
       unless the next descriptor has arrived when the first IQ read of tile 1
       is issued. In kill_block_waiting a read error kills a job while its
       block waits for dl_chan, so dl_jobq withdraws the block and the dl_chan
       checker expects the job's kill broadcast to follow. Its reach check
       fails the case unless cell 1's job has written nothing when the error
       arrives, so that its block is still ahead in the pipe.
     - top
     - passing
   * - top_random_reduced
     - Random traffic of seed 36 in the reduced build, written by
       ``dv/model/mkrandom.py --size reduced --small``. A DECERR on an H read
       kills a job of cell 6 while dl_tile still offers the job's next IQ
       tile, and dl_dma takes that command after the kill has landed. dl_dma
       must load it as killed, so no beat of the job reaches dl_tile, which the
       dl_dma bound checker asserts. Top case kill_rderr_held_iq reaches the
       same path at full size with a DECERR on beat 4 of the job's first IQ
       burst at 300 cycles mean latency, and a later job on the killed job
       number checks that the mark clears. Its reach check fails the case
       unless part of the job's IQ is still unrequested when the error
       arrives. Reduced-size seeds 1 to 48 pass.
     - top
     - passing
   * - top_kill_staged_rows
     - A job killed while LLR rows of it are still staged issues no write
       burst after the kill, and its REs done count only written tiles. Top
       case kill_staged_rows (reduced build) runs three two-turn 16x4 256QAM
       jobs in cell 0 while the memory holds the write responses of each
       job's LLR buffers, so the drain stops with rows staged. The first job
       is killed by an SLVERR on the first IQ beat of its second turn, whose
       read data is held until the first turn's writes are held (a reach check
       requires a write burst of the job before the error). Its 500 cycles
       count from the last beat of the failing burst, because the cell may
       learn of the read status only then. The second is
       aborted once it has issued a write burst, and the third has a
       30,000-cycle deadline with abort_on_deadline, which must still lie
       ahead when its writes are held. From 500 cycles after the read error
       or the deadline miss, and from 18 cycles after the abort (the kill
       latency of *Delos-MIMO interface*, Abort), the testbench fails any new
       write burst of the job, the held responses are then released, and the
       record must carry status 2, 5 or
       6 with REs done no larger than the tiles whose LLR bytes were all
       stored by bursts that answered OKAY. A valid job then completes
       bit-exact. The case found that a row burst waiting for a write ID was
       issued after the kill once the held responses were released, which
       dl_dma_wr now drops with the killed-job marks. It passes in
       ``make test``.
     - top
     - passing
   * - top_wrerr_pair
     - Write errors of two cells within the kill latency of each other kill
       both jobs and nothing else. Top case wrerr_pair (reduced build) fails
       the first LLR row of a two-turn job in cells 0 and 1 in three rounds.
       The memory holds both error responses until both bursts are out and
       then delivers them 1, 3 and 6 cycles apart, which the case checks, so
       the second error reaches the block before the first kill can have
       landed. Both jobs must complete once with status 3, no byte of their
       second turns may be written, their REs done may count only tiles whose
       LLR bytes were all stored by bursts that answered OKAY, and cells 2 and
       3 stay bit-exact. The last run fails its reach check in every round.
       While the memory holds one cell's failing response, the other cell's
       rows are never issued (20,000 cycles), because a drain starts its next
       turn only after every response of the turn before has returned, so
       the two failing bursts are never open together.
     - top
     - failing
   * - top_abort_idle_cell
     - An abort of a disabled cell with posted descriptors completes them all
       with code 0x51 and no memory read. Top case abort_idle covers the
       completions (top_abort_idle below). The testbench fails a record with
       code 0x51 whose descriptor was read, and any data read outside the
       buffers of a fetched descriptor, in every top case.
     - top
     - passing
   * - top_deadline_miss
     - A missed deadline sets C0[24], STATUS[3], IRQ_STATUS[2] and CNT_DLMISS,
       and the job still completes with status 0. Run as top case
       deadline_count, with a 3,800-cycle deadline from W6 in cell 0 and from
       the DEADLINE register in cell 2, both passing while the 32x16 jobs
       compute. Every byte and CNT_DLMISS are exact, and STATUS[3] clears with
       IRQ_STATUS[2].
     - top
     - passing
   * - top_deadline_kill
     - With abort_on_deadline the job is killed and completes with status 6.
       Run as top case deadline_abort. A 32x16 job is killed by a
       3,800-cycle deadline (record exact except REs done and counts, its
       bytes either correct or unwritten), a job with a 1-cycle deadline
       completes with status 6 and zero counts, a job without a deadline then
       completes bit-exact, and CNT_DLMISS reads 2.
     - top
     - passing
   * - top_deadline_same_cycle
     - A job rerun with its deadline equal to its measured age at completion
       issue is not counted as a miss. Top case deadline_same_cycle (reduced
       build) runs a 16x4 job with the memory at zero latency and always ready,
       then reruns it 30 times with the DEADLINE register set to the commonest
       age (C3) that the earlier reruns reported, and one cycle less on every
       other rerun, because the age spreads over about 30 cycles with the
       phase of the doorbell. Thirty reruns are the most that the 32-entry
       rings hold beside the first run. Each record must carry C0[24]
       exactly when its age is above its deadline, the reruns must include one
       issued in the cycle its deadline was reached and one issued a cycle
       later, and CNT_DLMISS must equal the number of flagged records. In the
       last run of the case two records were issued at their deadline, one
       a cycle after it, and 22 were flagged.
     - top
     - passing
   * - top_deadline_merge
     - Five doorbells with four records held. The descriptors of the merged
       doorbell count from the earlier time. Top case deadline_merge (reduced
       build) writes five doorbells 20,000 cycles apart to a disabled cell, one
       descriptor each, and then enables it. Descriptor 4 has a 10,000-cycle
       deadline, which has passed from the fourth doorbell but not from the
       fifth, so its record must carry C0[24]. Descriptor 3 has a 30,000-cycle
       deadline, which has passed only from an earlier doorbell than its own,
       so its record must not. CNT_DLMISS must read 1, and every job is bit-
       exact.
     - top
     - passing
   * - top_deadline_exempt
     - Deadlines apply only to descriptors that pass validation, W6 overrides
       DEADLINE, and DEADLINE is taken at fetch time. Top case deadline_exempt
       (reduced build) sets DEADLINE to 1 with abort_on_deadline in cell 0. A
       descriptor failing the cell check, one failing the LLR window check
       and three aborted unread must carry no miss, a job with W6 of
       1,000,000 completes normally, and a job with W6 of 0 completes with
       status 6 and C0[24] and writes nothing (that it reads no data is not
       checked). A job fetched while DEADLINE
       is 0 keeps no deadline when DEADLINE is set to 1 during its run, and
       the next descriptor is killed at fetch. CNT_DLMISS reads 2. In cell 1,
       five writes of an unchanged DRING_PROD follow the first doorbell, and a
       descriptor rung 20,000 cycles later with a deadline of 15,000 must not
       miss, which it would if the rewrites had filled the four doorbell
       records.
     - top
     - passing
   * - top_deadline_records_drop
     - A doorbell record is dropped once DRING_CONS reaches its index.
       Top case deadline_records_drop (reduced build) writes four doorbells,
       100 cycles apart, to a disabled cell, enables it and takes the four
       completions, then after 8,000 cycles rings a descriptor with a
       4,000-cycle deadline, which must not miss. Had the four records stayed
       held, the doorbell would have merged into the newest of them and the
       job would count from that earlier time. The same follows with three
       records, and CNT_DLMISS reads 0.
     - top
     - passing
   * - top_deadline_at_fetch
     - Without abort_on_deadline, a job fetched after its deadline misses it at
       once, runs to the end and is counted once. Top case deadline_at_fetch
       (reduced build) sets DEADLINE of cell 0 to 1 and runs a las job of 3
       PRBs, an mmse job with W6 of 1 and a small las job. STATUS[3],
       IRQ_STATUS[2] and irq follow the first miss, every job is bit-exact
       with C0[24] set, and CNT_DLMISS reads 3. A job of cell 1 without a
       deadline carries no flag.
     - top
     - passing
   * - top_abort_beside_rderr
     - An abort of one cell and read-error kills of another in the same few
       cycles, while two more cells run out of budget. Top case
       abort_rderr_budget (reduced build) aborts cell 0 in three rounds, with
       its job admitting, draining or with its fetch open, and releases a
       held IQ burst of a job of cell 1 that answers SLVERR, DECERR and SLVERR
       on its first beat 0, 2 and 5 cycles after the abort write. Cells 2 and
       3 run 16x4 las jobs whose iter_budget runs out meanwhile. Each aborted
       record carries 0x50, each cell 1 record status 2, and cells 2 and 3
       are bit-exact with degraded REs. The case also passed with seeds 2 to
       5.
     - top
     - passing
   * - top_abort_kill_latency
     - The kill latency of an abort with no other kill pending, edge 3 for
       slot 0 and edge 4 for slot 1 (*Delos-MIMO interface*, Abort). Top case
       abort_kill_latency (reduced build) aborts cell 0 eight times at a mean
       memory latency of 20 cycles, with its 16-PRB las job admitting or with
       LLR rows already written, and re-enables the cell after each abort.
       With ``kill_latency 4`` the testbench fails any burst of the job
       presented more than 4 cycles after the edge that applies the abort.
       The case passed with seeds 1 to 6. The latest bursts came 3 cycles
       after the abort, and a bound of 2 fails the case.
     - top
     - passing
   * - top_abort_fetch_error
     - A descriptor fetch that answers an error during an abort completes with
       0x51, and the cell halts when the abort ends. Top case
       abort_fetch_error (reduced build) holds the read of descriptor 0 with
       SLVERR armed, aborts three posted descriptors and then releases the
       read. All three records carry status 5 (the second may carry 0x50 if
       it was fetched), DRING_CONS reaches the abort index, and the cell then
       reads halted with ERR_CODE 0x80 at the descriptor's address. Enabled
       again, it runs the next descriptor bit-exact.
     - top
     - passing
   * - top_cring_error_kills
     - A completion write error kills the cell's other job in flight without
       a record. Top case cring_error_kills (reduced build) fails the record
       of a short job of cell 0 with SLVERR while a long las job of the cell
       runs. The cell halts with 0x82, CRING_PROD and CNT_JOBS stay at 0,
       DRING_CONS reads 2, and from 500 cycles after the halt any write burst
       of the long job fails the case. After CRING_SIZE is written and the
       cell enabled, the next job completes bit-exact into entry 0, and cell
       1 stays bit-exact.
     - top
     - passing
   * - top_kill_next_job_fast
     - A write error, a deadline kill, an abort and a noise read error each
       leave the next job of the cell unharmed at a mean memory latency of 20
       cycles. Top case kill_next_job_fast (reduced build) kills four long las
       jobs of cell 0 with abort_on_deadline set, by SLVERR on the first LLR
       row, by a 1,500-cycle deadline, by an abort and by SLVERR on the noise
       read, and rings a valid job of the cell right after each completion.
       Every valid job is bit-exact, the killed records carry status 3, 6, 5
       and 2, and CNT_DLMISS reads 1.
     - top
     - passing
   * - top_kill_first_cause
     - Of two kill causes of one job, the first decides the status. Top case
       kill_first_cause (reduced build) aborts a job while one of its IQ bursts,
       armed with SLVERR, is held, and releases the burst 500 cycles later
       (status 5). It then kills a 12-PRB job by SLVERR on the first IQ beat of
       its second turn while the write response of its first LLR row is held,
       waits for the last beat of the failing burst and 1,500 cycles more, and
       aborts the cell before releasing the row (status 2, code 0x20). Last, a 3,000-cycle deadline with abort_on_deadline kills
       a job while its SLVERR burst is held (status 6). The case passed with
       seeds 1 to 4. A first version aborted the second job while another IQ
       burst of it was still held, and then the job completed with status 5 on
       two seeds of three, although its error response had come 500 cycles
       before the abort (README, known issues).
     - top
     - passing
   * - top_kill_rderr_next_job
     - A read-error kill leaves the next job of the cell unharmed. Top case
       kill_rderr_next_job (both builds) runs an mmse job of cell 1 killed by
       SLVERR on IQ tile 1 at a mean memory latency of 20 cycles and rings a
       valid job of the cell right after the completion, then the same with
       las jobs. The valid job must complete bit-exact. It hung until a job
       slot waited for dl_chan to commit the blocks of its killed job before
       taking a new descriptor, and passes on seeds 1 to 5 at both sizes.
     - top
     - passing
   * - top_kill_rderr_late_next
     - The same with the failing burst returned late. Top case
       kill_rderr_late_next (reduced build) runs four rounds in which a 3-PRB
       job of cell 1 gets SLVERR on the first IQ beat of tile 2, 1, 2 or 0,
       held 100, 100, 30 or 60 cycles while the job's later bursts return,
       and a valid job of the cell follows each. The valid job of one round
       hung, for the same cause, until that change, and the case passes on
       seeds 1 to 5.
     - top
     - passing
   * - top_kill_next_short
     - Every kind of kill but the IQ read error leaves the job beside it and
       the next job of the cell unharmed at short memory timing. Top cases
       kill_next_lat4 (read and write latency means of 4 cycles) and
       kill_next_press (20 cycles, AR, AW and W ready and R and B valid in 25%
       of cycles), reduced build, kill seven 2-PRB las jobs of cell 0 with
       abort_on_deadline set: by SLVERR on an H read, DECERR on the noise
       read, SLVERR on the first LLR row, DECERR on the SINR record of block
       1, a 1,500-cycle deadline, a deadline of 1 cycle (killed at fetch) and
       an abort. A valid job of the cell is posted with each killed job but
       the aborted one, and the next valid job is rung right after the
       completions. Every valid job is bit-exact, the killed records carry
       status 2, 2, 3, 3, 6, 6 and 5, and CNT_DLMISS reads 2. Both passed with
       seeds 1 to 16.
     - top
     - passing
   * - top_budget_out_beside_kill
     - A job that runs out of budget stays exact while a job of its shape in
       another cell is killed. Top case budget_out_beside_kill (reduced build,
       read and write latency means of 4 cycles) runs three rounds of a 2-PRB
       256QAM las job of cell 0 at cap 16 whose iter_budget runs out 30 REs
       before its end, in its last tile. Once cell 0 has requested all its IQ
       (the ``await_state`` host action), so that the last tile searches,
       cell 1 is aborted with its 2-PRB job of the same shape in flight, a
       1-PRB job of cell 1 rung ahead of cell 0 is killed by SLVERR on its
       first LLR row, whose write response is held until then, and a 2-PRB
       job of cell 1 rung then is killed by SLVERR on its second IQ tile. A
       reach check requires cell 0's job in flight at each error. Every job of
       cell 0 matches the model with degraded REs, and ``park_progress``
       holds throughout. The case passed with seeds 1 to 30. Whether REs park
       depends on timing, so the first versions, which waited for a parked RE
       or for an RE held at the dl_las input, missed on some seeds. The case
       is tied to its own timing and left out of the sweep below.
     - top
     - passing
   * - top_reset_after_kill
     - A reset in the first cycles after a kill or a completion leaves no
       trace. Top case reset_after_kill (reduced build, latency means of 4
       cycles) resets the block and the memory for one cycle right after an
       abort write, right after the completion of a job killed by SLVERR on
       its first LLR row, of one killed by SLVERR on its noise read, and of a
       job that completed. Each time every register of cell 0 and STATUS read
       their reset values, the block stays off the manager port until the
       next doorbell, and the reprogrammed cell runs the next job bit-exact
       into a completion ring of its own. The case found that the dl_cmpl
       checker's ``a_prod_step`` compared CRING_PROD with its value from
       before a one-cycle reset, which the checker now leaves out. It passed with seeds 1 to 16.
     - top
     - passing
   * - top_record_held_races
     - A deadline or an abort that arrives while a completion record waits
       for its write response does not change the record. Top case
       record_held_races (reduced build, latency means of 4 cycles) holds the
       write response of a record while the job's 5,000-cycle deadline passes
       with abort_on_deadline set, which must count no miss, and then aborts
       the cell twice while the held record belongs to a valid job and to a
       job killed by a write error, each time with the cell's next job in
       flight. The held records keep status 0 and 3, the next jobs complete
       with 0x50, DRING_CONS reaches the abort index, and a last job is
       bit-exact. It passed with seeds 1 to 16.
     - top
     - passing
   * - top_deadline_record_waits
     - A record that waits for the completion writer past its deadline is a
       miss. Top case deadline_record_waits (reduced build, latency means of
       4 cycles) holds the write response of a record of cell 0 while a
       small mmse job of cell 1 with a 1,500-cycle deadline finishes, and
       releases it 1,800 cycles after the doorbell of cell 1. The record of
       cell 1 must report an age above 1,500 with C0[24] set, and CNT_DLMISS,
       STATUS[3] and IRQ_STATUS[2] must show the miss.
     - top
     - passing
   * - top_doorbell_time_abort
     - A descriptor counts its age from the doorbell that posted it, also
       when it is taken in the cycle that drops the record of the doorbell
       before. Top case doorbell_time_abort (reduced build) rings a disabled
       cell for descriptors 0 and 1 and, 300 cycles later, for 2 and 3, then
       aborts it, so the four complete unread back to back. The age (C3) of
       each record may be no larger than the edges from its doorbell to the
       record's AW.
     - top
     - passing
   * - top_doorbell_after_record
     - A doorbell that lands as the cell falls idle starts its job. Top case
       doorbell_after_record (reduced build, latency means of 4 cycles) holds
       the write response of the record of each of 16 jobs of cell 0 and
       rings the next job 0, 2, 4 or 8 cycles after its release (about 4 to
       12 cycles after the response reaches the block). The held record is of
       a job that completed, one killed by SLVERR on its first LLR row, one
       killed by a 1,000-cycle deadline and one aborted, after which the cell
       is enabled and rung at once. Cell 1 runs two 8-PRB jobs beside. Every
       record matches, and CNT_DLMISS reads 4. It passed with seeds 1 to 16.
     - top
     - passing
   * - top_abort_every_cell
     - Aborts of all eight cells in successive register writes each keep the
       kill latency of a lone abort. Top case abort_every_cell (reduced build,
       latency means of 4 cycles) rings two las jobs in every cell and aborts
       the cells one after the other once the first job of cell 7 has been
       fetched. With ``kill_latency 4`` the testbench fails any burst of a
       killed job presented more than 4 cycles after its abort took effect.
       Every job completes with status 5 (the second of each cell with 0x50 or
       0x51), and each cell then runs one job bit-exact. It passed with seeds 1 to 16.
     - top
     - passing
   * - top_late_errors_next
     - Errors answered after the job's other bursts leave the next job of the
       cell unharmed. Top case late_errors_next (reduced build, latency means
       of 20 cycles) runs jobs of cell 1 with SLVERR on the H read of block 1
       or on the noise read, each burst held 100 and 60 cycles while the
       job's other reads return, with SLVERR on the first LLR row held 200
       cycles, and with a 2,500-cycle deadline and abort_on_deadline that
       passes while that row is held (status 6). The next job of the cell is
       rung right after each completion and is bit-exact. It passed with seeds 1 to 16.
     - top
     - passing
   * - top_cring_full_short
     - Fetches that follow CRING_CONS writes by a few cycles take their
       reservations correctly. Top cases cring_full_lat4 and cring_full_press
       (reduced build, the timings of top_kill_next_short) post 14
       descriptors of cell 0 behind a 2-entry completion ring, among them two
       failing validation, one with a write error and one with a noise read
       error, and take the records as they come. Six more are then aborted
       into the full ring, which must still read CTRL.abort 3,000 cycles
       later, and complete as the host consumes them. The testbench fails any
       record written over an entry that software has not consumed. Both passed with seeds 1 to 16.
     - top
     - passing
   * - top_relock_after_kill
     - The locked registers of a cell can be written as soon as it falls
       idle. Top case relock_after_kill (reduced build, latency means of 4
       cycles) disables cell 0 right after a completion, after an abort has
       ended, after the completion of a job killed by a write error, and,
       after a completion write error (0x82), once STATUS reads halted and not
       busy. DRING_BASE, DRING_SIZE, CRING_BASE and CRING_SIZE written then
       must read back with both index pairs cleared, and the next job runs
       bit-exact from the new rings. It passed with seeds 1 to 16.
     - top
     - passing
   * - top_timing_sweep
     - The reduced error, abort, deadline, ring and reset cases hold at other
       memory timings. ``dv/tb/timing_variants.py`` copies 21 of them into
       the build folder with every ``memlat`` line replaced by the sweep
       point: lat4 (latency means 4 and 4 cycles), lat20 (20 and 20), lat60
       (60 and 40), press (20 and 20 with AR, AW and W ready and R and B valid
       in 25% of cycles) and press0 (0 and 0 at 15%). The suite entry
       top_timing_reduced runs lat4, lat60 and press on seed 1, and ``make
       random`` all five points on seeds 1 to 4. All points passed on seeds 1
       to 16 after two fixes of the cases: kill_first_cause and
       kill_staged_rows had counted their settling time from the release of
       the failing IQ burst, and at press0 its other beats took over 1,000
       cycles to arrive. The read-error kill decides the status only once the
       cell learns of the read status, so both now wait for the burst's last
       beat. kill_rderr_next_job, kill_rderr_late_next and wrerr_pair are left
       out because they fail on the design at any timing, and the cases whose
       reach checks need their own timing (chan_blocks_mixed,
       deadline_same_cycle, budget_hold_pair, budget_out_beside_kill) are
       left out too, because their reach checks fail at the other points.
     - top
     - passing
   * - top_random_short
     - Random multi-cell traffic at short memory timing. ``dv/model/mkrandom.py
       --short`` draws read latency means of 0 to 60 cycles, write latency
       means of 0 to 40 and ready and valid percentages down to 15, gives some
       cells descriptors with a deadline of 1 cycle (killed at fetch with
       abort_on_deadline, run to the end with C0[24] otherwise), and puts an
       IQ read error only on the last job of a cell, because the next job
       after an IQ read-error kill can hang (top_kill_rderr_next_job). The
       suite entry top_random_short runs reduced seeds 201 to 208, and ``make
       random`` seeds 301 to 340. All passed.
     - top
     - passing
   * - top_random_stall
     - Random multi-cell traffic while the memory stalls its channels. The
       suite entry top_random_stall runs the ``--short`` random cases of
       reduced seeds 221 to 228 with ``+MEM_STALL_GAP=300`` (one channel
       stalled for 1 to 1,000 cycles every 300 cycles on average) and
       ``+MEM_EXOKAY_PCT=50``. All pass. Reduced seeds 301 to 340 also
       passed once with the same settings, and every reduced directed case
       passed with ``+MEM_STALL_GAP=500`` except deadline_same_cycle, whose
       check needs fixed memory timing, and wrerr_pair, a known failure.
     - top
     - passing
   * - top_page_cross_errors
     - Errors on beats next to a 4 KiB boundary keep to their job. Top case
       page_cross_errors places the buffers of six 20-PRB las jobs of cell 0
       64 bytes below boundaries and answers SLVERR on the first IQ beat past
       one (0x20), DECERR on the noise words of blocks 16 to 19 (0x22) and on
       H block 4 (0x21), each at the address of that beat, SLVERR on the SINR
       records of blocks 2 and 3 and DECERR on the first layer-0 LLR beat
       past a boundary (status 3). The sixth job is bit-exact. Cell 3 meets DECERR on
       its first descriptor read and halts with 0x80, then runs it once
       enabled, cell 5 meets DECERR on its first completion write and halts
       with 0x82, and cell 2 stays bit-exact beside them.
     - top
     - passing
   * - top_noise_mid_burst
     - Read errors inside the noise words. Top case noise_mid_burst runs jobs
       of 40 one-PRB blocks of cell 4, whose 160 bytes of noise words take
       three beats in one 4 KiB page, with SLVERR on the middle beat and
       DECERR on the last. Both complete with status 2, code 0x22 and the
       address of the failing beat, a valid job follows bit-exact, and cell 6
       stays bit-exact beside them.
     - top
     - passing
   * - top_cring_half_beat
     - Completion rings whose base is 32 bytes past a beat. Top case
       cring_half_beat places the rings of cells 0 to 2 at a base that is a
       multiple of 32 but not of 64, so record j takes the upper half of a
       beat when j is even. Cell 0 wraps a 2-entry ring twice with five jobs,
       cell 1 writes three records into an 8-entry ring beside it, and cell 2
       writes three records into a 4-entry ring whose last entry lies 32
       bytes past its window, where it halts with 0x83 and that entry's
       address. The harness fails a record that sets the strobes of anything
       but its own half beat. The suite runs it at its own memory timing
       only. It also passed at every point of ``dv/tb/timing_variants.py``
       and at mean latencies of 4 to 60 cycles on seeds 1 to 3, run by hand.
     - top
     - passing
   * - top_cring_window_busy
     - A completion entry past the window top halts its own cell only, while
       other cells write records. Top case cring_window_busy (reduced build,
       mean memory latency of 40 cycles) rings five jobs of cell 0 into a
       2-entry ring and three of cell 1, while cell 2 writes two records into
       a 4-entry ring whose entry 2 lies past its window top. Cell 2 must halt
       with 0x83 at that entry, and cells 0 and 1 must get every record
       bit-exact. The window check of dl_dma answers the refused record
       before its data beat is taken, and dl_cmpl must keep that response.
       Beside the suite's run, the case passed at every point of
       ``dv/tb/timing_variants.py`` and at mean latencies of 4 to 60 cycles
       on seeds 1 to 3, run by hand (it had hung in 6 of 36 such runs).
     - top
     - passing
   * - top_dring_window_busy
     - A descriptor entry past the window top beside other cells' traffic.
       Top case dring_window_busy (reduced build, mean memory latency of 40
       cycles) places cell 2's 4-entry descriptor ring so that entry 2 lies
       past its window top and rings three descriptors while cells 0 and 1
       write records. Cell 2 runs its first two jobs bit-exact and halts with
       0x81 at that entry, and cells 0 and 1 get every record. The same setup
       passed at latencies of 4 to 60 cycles and seeds 1 to 3.
     - top
     - passing
   * - top_cring_cons_reserve
     - A CRING_CONS write that meets a reservation in the same cycle leaves
       the ring count exact, as do writes a cycle before and after. Top case
       cring_cons_reserve (reduced build, reads and writes answered at once)
       runs 48 rounds of three small mmse jobs X, Y and Z in cell 0 into a
       4-entry completion ring that holds two unconsumed records, so that Y
       takes the last free entry. The read of X is held and released so that
       a CRING_CONS write consuming one record takes effect 0 to 47 edges
       after its beat, one offset per round. On the present design Y's read
       follows that beat by 37 edges, and a round in which the ring was full
       showed Y's read 8 edges after the write that freed its entry, so Y
       reserves about 30 edges after the beat, inside the sweep. The last
       round checks that its write came after Y's read. Y finds a free entry
       with or without the write, so its read must follow the beat by the
       same number of edges in every round. Z must run, the fourth
       descriptor must wait with STATUS.busy at 0 and DRING_CONS and
       CRING_PROD at their model values, and no record may be written over
       an unconsumed entry. The reservation itself is not seen at the ports.
     - top
     - passing
   * - top_cring_window_wstall
     - The same halt while W is stalled with another cell's write bursts
       waiting. Top case cring_window_wstall holds the LLR write response of
       the third job of cell 2, whose completion entry lies past the window
       top, while cell 1 writes a 16-PRB job, stalls W for 3,000 cycles and
       releases the response. Cell 2 halts with 0x83 at the entry, and cell
       1 completes bit-exact.
     - top
     - passing
   * - top_mem_stalls
     - Long stalls of every channel of the manager port. Top case mem_stalls
       (``stall`` action of the memory model) keeps AR, AW, W, R and B
       stalled for 4,000 cycles each while cells 0 and 1 run las jobs. It then
       aborts cell 0 while the AW, W and B of its writing job stall, so the
       job completes aborted (0x50) only after the stall, holds an IQ read of
       a cell 1 job for 30,000 cycles while cell 0 rings another job, aborts
       cell 1 while AR and R stall with its job reading, and kills a
       two-turn job of cell 0 with SLVERR on its last tile while the W beats
       of its first turn stall. The AXI checker holds every presented burst to
       its handshake rules and the 16 reads and 8 writes outstanding, each
       abort is held to the kill latency of *Delos-MIMO interface*, Abort,
       and every other job is bit-exact.
     - top
     - passing
   * - top_write_backpressure
     - The write side under fixed W, AW and B patterns. Top case
       wr_backpressure (reduced build, reads answered at once) runs 16x4
       mmse jobs whose LLR and SINR buffers cross 4 KiB boundaries at
       different beats, with the first W beat of every burst held 40 cycles,
       W ready every other cycle, W ready 40 cycles in 440 while AW is always
       ready (up to four AWs wait for their data), and AW ready 1 cycle in
       101 while W is always ready. Top case wr_bstall_pace holds every write
       response for 1,500 cycles and then lets one out every 61 cycles, so all
       eight write IDs are taken. Every LLR, SINR and record byte must match
       the model, and the AXI checker holds each burst to its page, length,
       strobes and W order.
     - top
     - passing
   * - top_write_pace
     - The W pace of LLR and SINR bursts does not fall. Delos-MIMO interface
       gives no write rate, so the second half of wr_bstall_pace measures it
       with AW and W always ready and reads and responses answered at once:
       432 beats in 553 cycles from first to last beat of each burst (781 per
       1,000) and in 616 cycles with a burst open (701 per 1,000), the same
       on seeds 1 to 4. The case fails below those figures.
     - top
     - passing
   * - top_read_gaps
     - The read side under fixed AR and R patterns. Top case rd_gaps
       (reduced build, writes answered at once) rings small las and mmse jobs
       of cells 0 to 2 together under each of: every AR, descriptor fetches
       included, held 50 cycles before its ready, AR ready and R valid every
       other cycle, one R beat every 25 cycles, and AR ready 1 cycle in 120.
       Random gaps were already run by the press timings, the short random
       seeds and mem_stalls.
     - top
     - passing
   * - top_exokay
     - EXOKAY is a success. Top case exokay_mix has the memory answer EXOKAY
       in place of OKAY on every read beat and write response, and then on
       half of them, while cells 0 to 2 run las and mmse jobs. Descriptor
       reads, data and completion records all count as successful, every job
       is bit-exact, and SLVERR on an IQ beat and DECERR on an LLR write still
       kill their jobs with status 2 and 3.
     - top
     - passing
   * - top_kill_res_done
     - A killed job reports as REs done exactly ``12 x symbols`` for each tile
       whose every LLR byte was written by bursts answered OKAY. The harness
       checks this on every record with a non-zero status in every case, from
       the write bursts and responses it saw at the port. Top case
       abort_rows_aw_held (reduced build) aborts five mmse jobs of 1 PRB, 2
       symbols and 4 layers in cell 0 while the memory holds AWREADY low for
       300 cycles, the stall starting 0 to 18 cycles after the job's first
       write burst, so that rows of the only tile that wait in the block are
       dropped by the kill. Top case abort_drain_sweep (reduced build) runs
       the same job shape 41 times in cell 4 with reads and writes answered
       at once. The first run measures the cycles from the job's IQ read to
       its first write burst (``event_gap``), and the others abort the job at
       each cycle from 36 before that write to 3 after it (``abort_after``), so
       one of them lands as the turn starts to drain.
     - top
     - passing
   * - top_record_counts
     - The iterations and degraded REs of a record (C4, C5) are those of its
       own job. Top case record_wait_next_job (reduced build) holds the write
       response of a record of cell 0 while cell 1 runs a las job of 48 REs
       that converge in one pass and then two more las jobs, one with an
       iter_budget of 6. The first record of cell 1 waits for the completion
       writer while the later jobs search. Top case cring_error_slot_reuse
       (reduced build) answers SLVERR to the first record of cell 2 while its
       second job searches pure noise at cap 16. The cell halts with 0x82 and
       drops that job. Software waits for STATUS.busy 0, moves the descriptor
       ring, writes both ring sizes, clears IRQ_STATUS and sets CTRL.enable,
       and the three las jobs it then posts must match the model.
     - top
     - passing

Tests outside the plan
======================

These tests exist in the suite and either add checks the plan did not list or
pass on their own while the planned row they belong to is still open.

.. list-table::
   :header-rows: 1
   :widths: 26 52 8 10

   * - Test
     - What it shows
     - Level
     - Status
   * - model_recip
     - The reciprocal gives (0, 0) for zero and negative inputs, and its
       mantissa and exponent bound 1/x over the whole input range. Pytest
       ``test_numerics.py::test_recip_zero_and_negative`` and
       ``test_recip_range_and_error``.
     - model
     - passing
   * - model_rounding
     - Rounding is odd-symmetric, and the array form agrees with the scalar
       one. Pytest ``test_numerics.py::test_rounding_is_odd_symmetric``.
     - model
     - passing
   * - model_rounding_long_shifts
     - The array rounding agrees with the scalar one for shifts past 62 bits,
       and the MMSE LLRs of a dropped pivot are 0 for every QAM order. Pytest
       ``test_numerics.py::test_rounding_long_shifts`` and
       ``test_dropped_pivot_mmse_llrs_are_zero``.
     - model
     - passing
   * - model_lane_step
     - Each lane's step matches a brute-force search over its grid for every
       modulation, and a zero diagonal never moves. Pytest
       ``test_numerics.py::test_lane_step_against_brute_force`` and
       ``test_lane_step_zero_diagonal_never_moves``.
     - model
     - passing
   * - model_hot_input
     - Pure noise and full-scale inputs keep every value inside its width.
       Pytest
       ``test_numerics.py::test_pure_noise_and_hot_input_stay_in_range``.
     - model
     - passing
   * - model_zero_channel
     - A zero channel gives zero SINR and matched-filter outputs for unused
       layers, and its search converges in one pass. Pytest
       ``test_numerics.py::test_zero_channel_and_unused_layers``.
     - model
     - passing
   * - model_tie
     - Of two moves with equal cost, the lower layer index is taken. Pytest
       ``test_numerics.py::test_tie_takes_lowest_index``.
     - model
     - passing
   * - unit_las_tie
     - The same tie rule through dl_las, bit-exact. The directed tie block of
       unit_las_full and unit_las_reduced.
     - unit
     - passing
   * - model_allowance_final_pass
     - The final pass that finds no move counts against the RE's allowance.
       Pytest ``test_numerics.py::test_allowance_counts_final_pass``.
     - model
     - passing
   * - unit_las_allowance
     - 256QAM REs at 3 dB with allowances of 1 to 3, bit-exact. A directed
       block of unit_las_full and unit_las_reduced.
     - unit
     - passing
   * - unit_las_mmse_rate
     - 96 mmse REs back to back through dl_soft, bit-exact. The testbench
       prints the cycles per RE. The last block of unit_las_full and
       unit_las_reduced.
     - unit
     - passing
   * - unit_chan_levels
     - Very weak and full-scale channels and a noise variance of 0xFFFFFFFF
       through dl_chan, bit-exact. Directed blocks of unit_chan_full and
       unit_chan_reduced.
     - unit
     - passing
   * - model_detect_per_re
     - The job model agrees with a plain per-RE loop over the numerics for las,
       las with a transform-precoded layer, and mmse. Pytest
       ``test_tlm.py::test_detect_matches_per_re_model``.
     - model
     - passing
   * - model_window_err_addr
     - A window error reports the start of the failing extent. Pytest
       ``test_tlm.py::test_window_error_address_is_extent_start``.
     - model
     - passing
   * - model_case_folders
     - The committed case folders match ``dv/model/mkcases.py`` and parse,
       every compared byte lies inside the writable regions and every output
       byte is compared. The reduced cases give the same results at full size.
       Pytest ``test_tlm.py::test_cases_regenerate``,
       ``test_case_files_parse``, ``test_case_expectations_cover_outputs`` and
       ``test_reduced_cases_hold_at_full_size``.
     - model
     - passing
   * - top_las_mixed_qm
     - Las jobs with QPSK to 256QAM per layer, bit-exact at 32x16 in the full
       build and 16x4 in the reduced build. Top cases las_mixed_qm and
       las_mixed_qm_reduced.
     - top
     - passing
   * - top_tp_layers_exact
     - A 20x8 las job with layers 0, 2 and 7 transform-precoded, bit-exact. Top
       case tp_layers.
     - top
     - passing
   * - top_desc_codes
     - One case per validation code 0x01 to 0x14, each completing with its
       status, code and error address and followed by a valid job (top cases
       bad_desc_*). Case tb_bad_descriptor posts four failing descriptors to
       cell 3 and reads the ring indices and counters afterwards.
     - top
     - passing
   * - top_abort_idle
     - A disabled cell with three posted descriptors is aborted, a doorbell
       arrives during the abort and the cell is re-enabled. Every completion
       matches the model. Top case abort_idle.
     - top
     - passing
   * - top_stage_pressure_abort
     - The stage_pressure case with cell 1 aborted after its first turn has
       started. The abort waits until cell 1 has requested IQ of its job
       (``abort_at``). The killed job's bytes hold either their final or their
       initial value, and the other three cells stay bit-exact. Top case
       stage_pressure_abort.
     - top
     - passing
   * - top_first_cycle_regs
     - Register writes and reads in the first cycle after each of three resets
       of different lengths are accepted and answered. Top case tb_first_cycle.
     - top
     - passing
   * - top_reset_reprogram
     - A reset 5,500 cycles into a 24-PRB job, after which DRING_PROD, CNT_JOBS
       and the global enable read zero and the reprogrammed cell completes a
       new descriptor (a window error on purpose). Top case
       tb_reset_midtraffic, which reads STATUS.busy as 1 and CRING_PROD as 0
       just before the reset, so the job is still running.
     - top
     - passing
   * - unit_jobq_sched
     - dl_jobq_sched alone, with a testbench sequencer that admits eight tiles
       per turn at the pace of the busiest unit and returns each RE's
       iterations 2,000 cycles later. Two cells weighted 2:1 take turns 2:1
       within two turns and the weight-1 cell never gets two turns in a row.
       With weights 4:2:1:1:1:1:1:1, every combined-charge share stays within 2
       points of its weight over every 333,000-cycle window for one shape, a
       noisy weight-4 cell, a noisy weight-1 cell and mixed shapes. A cell
       coming out of idle takes the next turn. Two further runs of 10,000,000
       cycles use every weight WEIGHT can take (weights 1 to 8, and, as entry
       unit_jobq_sched_odd, the odd weights 3, 5 and 7 beside others with
       mixed shapes and searches). In them every cell's combined charge over
       every window between two 5,000-cycle samples, the whole run included,
       stays within the fairness bound of the interface specification
       (Scheduling and sharing), and the bound checker asserts that the
       credits and the round accumulator balance exactly (``a_balance``). A
       weight charged more than about 0.4 to 1.5 % off its share over the
       run breaks the bound, the heavier weights at the lower figure. Weights 9
       to 15 are never written to WEIGHT, which ignores them, so they reach
       the scheduler only at the unit's port, and we hold them to the same
       rule. The charges come from the testbench model, not from dl_tile,
       dl_mf and dl_las. The top-level sharing rows above measure the real
       charges.
     - unit
     - passing
   * - top_two_jobs_chblk4
     - One cell rings two 8-PRB 32x16 las jobs of 4 symbols in 4-PRB blocks
       with one doorbell, so the cell holds both jobs at once. Both complete
       bit-exact. Found while sizing the sharing runs, and run in make test as
       perf_short/two_jobs_chblk4.
     - top
     - passing

Formal proofs
=============

``make formal`` proves these properties with SymbiYosys on single units at
small sizes. Each is a property of the unit's ports, and the same property runs
as concurrent SVA in the unit's bound checker in every top test, except where a
row says otherwise. A proof in mode *prove* is a k-induction proof at the given
depth and holds for every reachable state. A *bounded* proof holds only for the
given number of cycles after reset. The statuses are from the last run of
``make formal``, and the setup is described in the testbench README under
Formal proofs.

.. list-table::
   :header-rows: 1
   :widths: 16 50 14 8 12

   * - Proof
     - Property
     - Mode
     - Depth
     - Status
   * - dl_soft_fifo
     - Two tracked entries, pushed in that order: each is shown only while it
       is held, at most once, never after its job's kill, and not before the
       earlier one. A held entry of a live job stays held until it is shown.
       (``a_a_inside``, ``a_b_inside``, ``a_order``, ``h_held_a``,
       ``h_held_b``; SVA ``a_fifo_order``)
     - prove
     - 8
     - passing
   * - dl_soft_fifo
     - No entry of a job is shown in the cycle of its kill
       (``a_kill_masked``; SVA ``a_fifo_kill_masked``).
     - prove
     - 8
     - passing
   * - dl_soft_fifo
     - ``used`` never exceeds DEPTH+2 and is not 0 while an entry is held.
       With ``m_ready`` high for three cycles, ``used`` falls below its value
       three cycles earlier plus the pushes since, so an entry leaves
       (``a_used_range``, ``a_used_counts``, ``a_progress``; SVA
       ``a_fifo_used``, ``a_fifo_progress``).
     - prove
     - 8
     - passing
   * - dl_las_pool
     - Every allowance given to the tracked job, at once or to a parked RE, is
       at most its cap, and the iterations used plus the allowances out plus
       the new one stay at or below the budget (``a_within_cap``,
       ``a_within_budget``; SVA ``a_take_within_cap``,
       ``a_take_within_budget``, ``a_resolve_within_budget``).
     - prove
     - 2
     - passing
   * - dl_las_pool
     - An allowance below the cap is given only when none of the job's REs is
       searching, and it is the budget less the iterations used. An
       allowance of 0 is given only when the REs searching and parked ahead
       could use all that is left (``a_short_exact``, ``a_zero_sound``; SVA
       ``a_short_take_exact``, ``a_zero_sound``).
     - prove
     - 2
     - passing
   * - dl_las_pool
     - An RE is parked exactly when no rule decides it and its job has fewer
       than the parking limit parked, held at the input when the job is at
       the limit, and otherwise gets the allowance the rules give. A parked RE
       gets the slack as its search limit when none of its job is parked
       ahead, and 0 otherwise. Parked REs are numbered in order, and the
       oldest parked RE of the job is decided by the same rules, in order.
       Its limit is raised to the slack only when it cannot be decided, and
       no limit reaches into what earlier REs may still use. An RE that
       leaves converged before its allowance is counted off as the oldest.
       The proof has one job slot with 8-bit budgets. That a decision is
       never later than one of a job with a higher number, and a raise never
       comes before a decision of any job or a raise of a lower one, is
       proved by dl_las_pool_slots below (``a_wait_allowed``,
       ``a_allowance``, ``a_limit``, ``a_seq``, ``a_resolve``, ``a_raise``,
       ``a_resolve_first``,
       ``a_limit_within_budget``, ``a_early_counted``; SVA ``a_wait_exact``,
       ``a_allowance_exact``, ``a_limit_exact``, ``a_seq``,
       ``a_resolve_exact``, ``a_raise_exact``, ``a_resolve_first``,
       ``a_limit_within_budget``, ``a_leave_oldest``, ``a_early_counted``).
     - prove
     - 2
     - passing
   * - dl_las_pool_retime
     - The pool with its query answered from registers gives every output in
       every cycle from the first reset on that the pool gave when it formed
       the query from its tables in the same cycle, with 16 job slots and
       32-bit budgets at N_ENGINES 1 and 4. The miter models the dl_las
       input register, holds reset in the first cycle, lets it come again at
       any time and leaves every other input free (``a_outputs_equal``, with
       the shared state equal as helpers ``h_tables_equal``,
       ``h_leave_equal``, ``h_last_equal`` and ``h_credit_equal``).
   * - dl_las_pool_slots
     - Every property of the dl_las_pool rows above, on the same wrapper with
       two job slots and 8-bit budgets. The oldest parked RE of the lowest
       job that can be decided is decided, and only when no job can be
       decided is the limit of the lowest job that can be raised raised
       (``a_resolve_first``; SVA ``a_resolve_first``).
     - prove
     - 2
     - passing
   * - dl_dma_cut
     - The bursts of each command follow in address order with consecutive
       offsets and the command's tag, commands in the order taken, each burst
       as long as 16 beats, the 4 KiB page and the rest of the command allow,
       ``burst_last`` on the last, and a zero-beat command as one refused
       burst (``a_order``, ``a_length``, ``a_zero``, ``a_no_stray``; SVA
       ``a_cut_burst``).
     - prove
     - 5
     - passing
   * - dl_dma_cut
     - No burst crosses a 4 KiB boundary (``a_page``), and the window verdict
       is true exactly when the whole burst lies in the command's window
       (``a_window``; SVA ``a_cut_burst``).
     - prove
     - 5
     - passing
   * - dl_dma_cut
     - An offered burst holds until taken, and with ``burst_ready`` high a
       taken command shows a burst within three cycles (``a_held``,
       ``a_progress``; SVA ``a_cut_held``, ``a_cut_progress``).
     - prove
     - 5
     - passing
   * - dl_dma_rd
     - Every AR uses an ID below 16 that is not open, so at most 16 reads are
       outstanding (``a_arid_free``, ``a_reads_bound``; SVA ``a_arid_free``
       in the dl_dma checker and the read count of the AXI checker).
     - bounded
     - 12
     - passing
   * - dl_dma_rd
     - Every AR burst starts on a beat, is 1 to 16 beats and stays in its 4 KiB
       page (``a_burst_shape``), and lies in the window of its command
       (``a_burst_window``; SVA ``ar_shape`` and ``ar_4k`` of the AXI checker,
       and the window monitor of the testbench).
     - bounded
     - 12
     - passing
   * - dl_dma_rd
     - Every read data beat carries the job and destination of the command
       whose burst fetched it. The memory of the proof returns each beat's
       address as its data (``a_data_route``). There is no SVA counterpart,
       because simulated data does not carry its address. The top tests
       compare every written byte, which catches a misrouted beat only
       through its effect on the outputs.
     - bounded
     - 12
     - passing
   * - dl_dma_wr
     - Every AW uses an ID below 8 that is not open, so at most 8 writes are
       outstanding (``a_awid_free``, ``a_writes_bound``; SVA ``a_awid_free``
       in the dl_dma checker and the write count of the AXI checker).
     - bounded
     - 12
     - passing
   * - dl_dma_wr
     - Every AW burst starts on a beat, is 1 to 16 beats, stays in its 4 KiB
       page (``a_burst_shape``) and lies in the window of its command
       (``a_burst_window``; SVA ``aw_shape`` and ``aw_4k`` of the AXI checker,
       and the window monitor of the testbench).
     - bounded
     - 12
     - passing
   * - dl_dma_wr
     - W beats follow their AW, in AW order, with WLAST on the last beat of
       each burst (``a_w_order``; SVA of the AXI checker on W ahead of AW and
       on WLAST), and every write status names a job with a command open
       (``a_status_job``; the SVA ``a_wrs_balance`` counts per source only).
     - bounded
     - 12
     - passing
   * - dl_dma_wr
     - A W beat stays on the channel with its data, strobes and WLAST until
       WREADY, also when the next beat waits in the skid register
       (``a_w_hold``; SVA ``a_w_hold`` and ``a_w_skid_behind`` in the dl_dma
       checker).
     - bounded
     - 12
     - passing
   * - dl_dma_rd_bursts
     - The ID, burst shape and window properties of the dl_dma_rd rows above
       (``a_arid_free``, ``a_reads_bound``, ``a_burst_shape``,
       ``a_burst_window``) for every reachable state, on the same wrapper
       without ``a_data_route``.
     - prove
     - 4
     - passing
   * - dl_dma_wr_bursts
     - The ID, burst shape, window and status properties of the dl_dma_wr
       rows above (``a_awid_free``, ``a_writes_bound``, ``a_burst_shape``,
       ``a_burst_window``, ``a_status_job``) for every reachable state, on
       the same wrapper without ``a_w_order``.
     - prove
     - 4
     - passing
   * - dl_cmpl
     - One completion is in hand at a time, and each one taken retires
       exactly once, for its own cell, after one record command and one data
       beat. A retire without the failed flag follows a good write response
       (``a_one_at_a_time``, ``a_retire_once``, ``a_retire_good``,
       ``a_write_once``, ``a_write_cell``, ``a_retire_bad``; SVA
       ``a_cmpl_one_held``, ``a_cmpl_retire_held``, ``a_cmpl_retire_good``,
       ``a_cmpl_write_once``). The status of the completion plays no part, so
       aborted and killed jobs are covered alike.
     - prove
     - 6
     - passing
   * - dl_cmpl
     - For a tracked cell, the record lands at entry CRING_PROD mod
       CRING_SIZE in the half of the beat its address selects, and CRING_PROD
       moves by one modulo 2*CRING_SIZE in the cycle after each good response,
       together with the retire (``a_ring_entry``, ``a_ring_half``,
       ``a_prod``; SVA ``a_cmpl_ring_entry``, ``a_cmpl_prod_moves``,
       ``a_prod_step``).
     - prove
     - 6
     - passing
   * - dl_tile_turns
     - Turns are released in the order they were accepted, with the job,
       cell, tiles, symbols and staging base they were accepted with, and
       ``turn_ready`` is low while eight turns are held (``a_ring_order``,
       ``a_ring_full``; SVA ``a_turn_order``, ``a_turn_ring_full``).
     - prove
     - 3
     - passing
   * - dl_tile_turns
     - A staging write comes only from an LLR of a turn that is still held
       and not killed (``a_write_owner``). That the write lands in a group its
       own turn still holds is checked only by the SVA ``a_stage_write_held``,
       because its proof needs the products of the fill stage, which the
       solvers did not get through in the time allowed.
     - prove
     - 3
     - passing
   * - dl_tile_staging
     - A reservation fits beside the groups that live turns still hold
       (``a_reserve_fits``). Live turns hold their staging back to back from
       the oldest one's base, so no group is reserved twice. The SVA
       ``a_stage_reserve_once`` keeps a map of every group and checks the
       same in simulation.
     - bounded
     - 6
     - passing
   * - dl_jobq_cell
     - A job slot takes a descriptor only once the completion of its last
       one has been taken or dropped, every completion taken is one owed by a
       slot, the older one first, and a completion of an unread entry comes
       only in an abort with both slots free (``a_fetch_free``,
       ``a_cmp_owed``, ``a_unread_abort``). Once both slots are free nothing
       is owed (``a_idle_settled``), so every descriptor taken gets exactly
       one completion unless its fetch fails with a ring error or a failed
       record write drops it, as the interface specification defines (SVA of
       the same names in the dl_jobq_cell checker). A completion counts as
       taken, and a fetch as started, when it moves into the cell's edge
       register, and the read request and the completion record there hold
       with their fields until the arbiter takes them (``a_rq_held``,
       ``a_cmp_held``). The checker also asserts that a waiting record only
       ages and gains its miss flag, and that the registered check, turn and
       block requests match the cell's state (``a_cmp_aged``,
       ``a_cmp_flags``, ``a_chk_current``, ``a_turn_current``,
       ``a_blk_current``).
     - prove
     - 4
     - passing
   * - dl_chan_slots
     - No coefficient broadcast to dl_las or dl_soft and no bank commit goes
       to a slot from its bank commit until dl_soft frees it, or, for a killed
       block, until dl_mf has let its bank go after the commit
       (``a_lcf_free``, ``a_scf_free``, ``a_commit_free``; SVA
       ``a_lcf_not_held``, ``a_scf_not_held``, ``a_commit_not_held``).
     - prove
     - 4
     - passing
   * - dl_soft_slot
     - The slot of a block is not freed while the block's last RE is in
       dl_soft, and is freed in the cycle after that RE's LLRs leave. The RE
       leaves once, with its job, and never after its kill, so a killed
       block's slot is not freed here (``a_not_early``, ``a_freed``,
       ``a_leave``; SVA ``a_release_when_empty`` in the dl_soft checker).
     - prove
     - 4
     - passing
   * - dl_jobq_sched
     - While a cell asks for an urgent first turn, at most eight turns of
       other cells are taken before its own (one picked just before it asked,
       and each other urgent cell once), and the idle sequencer waits at most
       four cycles for each pick (``a_passed``, ``a_idle_run``,
       ``a_idle_bounded``; SVA ``a_urgent_passed`` and ``a_urgent_idle`` in
       the dl_jobq checker).
     - prove
     - 8
     - passing
   * - dl_las_ctx
     - A tracked RE stays in the input buffer until it takes a context, and
       that context is neither released nor given another RE until the RE
       leaves for the output queue or its job is killed, parked or not. It
       leaves once, with its own job, slot and tag, never after its kill, and
       with its allowance (the pool's broadcast one if it was parked) and at
       most that many iterations. One that leaves while still parked has
       converged within its limit, carries allowance 0 and is reported to the
       pool with its job, number and iterations (``a_buf_held``,
       ``a_ctx_held``, ``a_ctx_not_taken``, ``a_leave``, ``a_leave_event``,
       ``a_leave_next``; SVA
       ``a_ctx_single``, ``a_ctx_emit_live``, ``a_ctx_conserved`` and
       ``a_ctx_kill_frees`` in ``dl_ctx_checker``).
     - prove
     - 4
     - passing

The dl_cmpl proof tracks one cell and drives every cell with one ring base
and size. It assumes that a write response comes only after the record's
command and data, and that a ring is not cleared while its cell has a
completion in hand, as the register rules of the interface specification
allow. The dl_tile_turns proofs replace the stage RAMs with a model without
storage and watch the write port. They assume the drain releases only the
oldest turn, never a row and the turn in one cycle, and never while an LLR of
that turn is on its way to staging. In the design the drain waits for a
complete or killed turn, and completion counts the LLRs written, which is what
keeps the two apart. That count is a product of tiles and symbols, and the
solvers did not get through it, so the proofs take its outcome as the rule.
They also assume that an offered turn stays put until it is taken or
withdrawn, because dl_tile_turns checks the fit of a turn in the cycle before
it takes it. The SVA ``a_turn_offer_hold`` checks that rule on dl_jobq in
simulation.

The dl_las_pool proof assumes that a job's budget never arrives in the cycle
of the job's kill. ``a_budget_not_killed`` in the dl_las checker asserts this
at the pool's inputs in every top test, and also for the kill broadcast one
cycle before the pool sees it.

The last five proofs of the table close properties that were checked only in
simulation before. Each is a k-induction proof, so it holds for every
reachable state and needs no argument for its depth.

* dl_jobq_cell runs one cell with its two job slots, where the slot
  completions and the unread completions of an abort compete for one port.
  The neighbours follow the handshakes, a descriptor status comes only for a
  fetch in flight, a retire only for a completion taken, and the ring is
  cleared only while the cell is idle, which the register rules of the
  interface specification guarantee. The proof needs helpers on the slot
  states and the older-slot pointer.
* dl_chan_slots runs dl_chan with 4 streams, 4 layers and 4 MACs, the
  smallest size that elaborates, with all eight slots, so three blocks in
  flight meet the frees of committed slots. dl_soft frees only a committed
  slot that has not been released. A kill before the commit is taken from
  ``mfb_done_killed``.
* dl_soft_slot runs dl_soft with 2 layers and its queue of eight as built,
  and tracks the last RE of a block in one slot, known by a tag and RE
  index no other RE carries. No RE of the slot enters while the last RE of
  the slot's previous block is inside, until the slot is freed or that
  block's kill has reached dl_soft, which is what dl_chan and the order of
  dl_las give. The helpers list every place an RE can be (the hold
  register, each pipeline stage, the queue's head slots, its RAM read and
  its RAM window).
* Together the two block-slot proofs give the rule from the bank commit to
  the free. Two links are still simulation checks only: that dl_mf makes the
  REs of a block only after its commit, and that dl_las passes the block's
  last RE after all its others (``a_last_is_last`` in the dl_las checker).
* dl_jobq_sched runs all eight cells. The sequencer of dl_jobq is modelled
  as it is built: it takes a pick in every idle cycle in which the picked
  cell still asks, admits tiles only while it runs a turn, and stays idle
  until it takes the next pick. Every request is held until its turn is
  taken. A kill withdraws a request in the design, which the proof leaves
  out, so the SVA restarts its idle count then. The bound is on turns and
  idle cycles, not on the time a turn takes in dl_tile.
* dl_las_ctx runs one engine with 2 layers (4 lanes), all 16 contexts and
  the engine as it parks REs. The comparator tree's candidate and cost are
  cut points, so every pass may or may not move, and the coefficients and
  search state play no part. The tracked RE is the one carrying a tag no
  other RE carries. Allowance broadcasts come freely, and no parked RE
  enters with the job and number of one still parked in the engine, as the
  pool numbers them. REs may arrive from the first cycle after
  reset. An earlier form of the wrapper assumed none did in the first 16
  cycles, because the loop's context numbers were not reset and a bounded run
  without that assumption found an RE written into a context that still had
  a pass in the loop. The loop control is now reset, and the proof holds
  without the assumption.

Five of the wrappers were also run by hand in cover mode, to see that the
states their proofs rely on are reached: a slot freed after its last RE with
an earlier RE of the slot ahead of it, and a last RE killed while the queue
holds entries (dl_soft_slot), a second completion with both slots owed and
an unread completion (dl_jobq_cell), a bank commit at step 81 (dl_chan_slots
at 2 layers, on dl_chan before its rebuild, where the reuse of a freed slot
was not reached within 15 minutes), and an RE that leaves after several
passes, one killed in its context, a context taken by a new RE in the cycle
its RE leaves, a parked RE that gets its allowance and leaves after
searching, and one killed while parked (dl_las_ctx). The pool wrapper with
two job slots reaches, at step 6, a cycle in which the tracked job could be
decided and a cycle in which its limit could be raised, each while a decision
goes to the other job. In dl_jobq_sched a bound
of three idle cycles per pick fails with a trace from reset, so the bound of
four is tight.

Each proof was timed alone on one processor (``taskset``), with the shared
machine at a load average of about 20, so the base case and the induction
step of a k-induction proof, which SymbiYosys starts as two processes, shared
that processor.

.. list-table::
   :header-rows: 1

   * - Proof
     - Time
   * - dl_soft_fifo
     - 3 s
   * - dl_las_pool
     - 388 s
   * - dl_las_pool_slots
     - 377 s
   * - dl_dma_cut
     - 23 s
   * - dl_dma_rd
     - 51 s
   * - dl_dma_wr
     - 8 s
   * - dl_dma_rd_bursts
     - 7 s
   * - dl_dma_wr_bursts
     - 162 s
   * - dl_cmpl
     - 2 s
   * - dl_tile_turns
     - 2 s
   * - dl_tile_staging
     - 7 s
   * - dl_jobq_cell
     - 2 s
   * - dl_chan_slots
     - 3 s
   * - dl_soft_slot
     - 21 s
   * - dl_jobq_sched
     - 2 s
   * - dl_las_ctx
     - 18 s
   * - dl_las_pool_retime
     - 220 s

The last ``make formal BUILD=build`` passed all 13 proofs in 426 s with two
side by side, of which dl_las_pool took 393 s. Since then the pool lets
parked REs search up to their certain slack, and its proof was cut down to
one job slot and 8-bit budgets at depth 2. The table gives its time and that
of dl_las_ctx after that change, on one processor as above (the pool proof
took 407 s there before). Without ``taskset`` it passed in 315 s, again nearly
all of it in one solver call of the induction step. With two job slots the
same step ran past ten minutes with bitwuzla and yices, and ``abc pdr`` had
not finished either when the runs were stopped by hand. With two job slots
and 6-bit budgets it closed in 377 s and with 7-bit budgets in 497 s, on one
processor, on the pool that formed its query in the same cycle. The pool
with the registered query splits the bound into its low 7 bits and the rest,
so it needs budgets of at least 8 bits, and there dl_las_pool_slots closes
in 255 s, so the order among job slots is proved with two job slots and
8-bit budgets. At 6 bits yices and boolector had not finished after 10 and
8 minutes, and at depth 1 the induction fails, so the proof runs bitwuzla
at depth 2. With dl_las_pool_slots,
dl_dma_rd_bursts and dl_dma_wr_bursts added, ``make formal`` with two proofs
side by side passed all 16 in 362 s, of which dl_las_pool took 134 s,
dl_las_pool_slots 184 s and dl_dma_wr_bursts 171 s, on the shared machine
at a load average of about 8. The proof time-out of ``make formal`` is 1,800 s, so that the pool proofs also finish on two processors beside the mutant runs.

The balance of credits in dl_jobq_sched (``a_balance`` in the scheduler
checker of ``dl_jobq_checker.sv``) has no proof. Its induction step needs no
invariant, because the balance of one cycle follows from the state of the
cycle before, but the solver must show that 840 times the new accumulator
and w times each new credit equal the old terms plus the charges, which is
the distributive law over 64-bit products. We ran the property at depth 2 on
dl_jobq_sched with one engine, all eight cells and no assumption, and
stopped bitwuzla after 7 minutes and yices after 4. We then split the
balance into one lemma per term (840 times the accumulator, w times the
credit of each cell, the two charges in flight and the refill), to prove the
balance from the lemmas in a second run. The charge and refill lemmas closed
in 2 to 4 s and the lemma of one cell's credit in 148 s (eight are needed).
The accumulator lemma had not finished after 240 s with bitwuzla and yices
and after 150 s with boolector and ABC pdr, and the balance from the lemmas
had not finished after 15 minutes with bitwuzla with the scheduler in the
proof, nor after 10 minutes (bitwuzla) and 5 minutes (yices) on the checker
alone. The core of the accumulator lemma, 840 (a + b + c - d) against
840 a + 840 b + 840 c - 840 d on the checker's registers, had not finished
after 200 s with bitwuzla either, while bitwuzla decides the same identity in
about a second when it is written by hand. Yosys moves the three low zero
bits of 840 out of each product, so the solver no longer sees one product of
a sum. With 840 fed to the checker as an input assumed equal to it, which
keeps every product whole, the whole property still had not finished after
10 minutes. We think the clamps that the new credits pass through keep the
solver from rewriting the sums there. None of these runs is in
``make formal``.

We also ran the two DMA proofs in mode prove at depth 12, without helpers.
The dl_dma_wr step fails on ``a_w_order`` from a state in which the proof
counts 31 bursts with W beats to come while the engine's W queue is empty,
which no run reaches, because every AW takes an entry of that queue. Without
``a_w_order`` it fails on ``a_status_job``, and without that on the burst
shape and window. The dl_dma_rd step fails on ``a_data_route``, where the
proof's memory and the engine's table of open reads start unrelated. With
helpers on the three stages of every cutter (each holds a burst of one 64 KiB
region, on a beat, inside its page and with that region's window) and on the
ID table (an ID is busy while the memory holds it open, and the AR or AW
register holds a busy ID that is not open), the ID, shape and window
properties close by k-induction at depth 4 in dl_dma_rd_bursts and
dl_dma_wr_bursts. At depth 2 the ID helper of dl_dma_wr fails. The status job closes too
once the proof's count of open commands per job is tied to the command
table and widened to five bits. All 16 commands can belong to one job, and
the four-bit count the wrapper had before would wrap there, which no run of
12 cycles reaches. The data route and the W order still need helpers that
tie the proof's records to the read ID table and the W queue, so they stay
bounded at 12 cycles.

dl_las_pool_retime came after that run. It passed in 220 s beside the
dl_las_pool proof (185 s), without ``taskset`` on the shared machine, as
``dv/formal/run_formal.sh dl_las_pool_retime dl_las_pool``. Its induction
needs depth 2, because a clocked assertion samples the cycle before the one
it is checked in, and the query registers at the last step then follow from
shared state that the helpers hold equal.

Some progress properties are checked only in simulation or not at all. The
bounds of the interface specification on the wait of the oldest parked RE and
of an RE held at the dl_las input are ``a_wait_bounded`` and
``a_hold_bounded`` in the dl_las checker, without a proof. The urgent first turn has no bound on the
time from the doorbell, because that includes the descriptor fetch and the H
read. The release of every turn has no bound checked, and only the
testbench's cycle watchdog stops a test that hangs.

Coverage
========

Coverage is collected in CI from the simulations of ``make test``. The suite
builds the top testbench at both sizes and every unit testbench with Verilator
line and user coverage, every case and unit run writes its own data file, and
``make coverage`` merges the files of the last suite run and reports them. Two
entries run cases that exist for coverage on the top builds: cover_reduced runs
``dv/coverage/cases``, the reduced-size cases of ``dv/coverage/mkcover.py`` and
eight reduced-size random-traffic seeds, and cover_full runs the full-size ones.
The target is 90 % of the lines and of the branches of ``rtl/`` in total, and
a file below 90 % is reported. Every exclusion is listed with its reason in
``dv/coverage/exclusions.txt``. ``make coverage`` fails below the target, on a
cover point that is neither hit nor listed with its reason in
``dv/coverage/points.txt``, and on data it cannot find or parse.

The cover points are covergroups in ``dv/coverage/cover_points.sv``, bound into
the units, and each must be hit or listed with its reason:

* every completion status and every error code of the specification, with the
  ring errors 0x80 to 0x84
* every modulation on every layer position, and every chblk code
* a completion ring full, a wrap of each ring, and an abort with a fetch
  outstanding
* a W1C write meeting an event, and a deadline meeting a completion
* 16 read and 8 write transactions outstanding together
* read data of different IDs interleaved, and every response type

The corner cases of the requirements have points of their own:

* a block with QPSK and 256QAM layers, and a step clamped at the lower and at
  the upper grid edge in a QPSK and in a 256QAM lane
* a singular block in a job whose blocks have zero noise variance
* an RE given part of its cap by the budget pool, an RE given none, and an RE
  waiting for the pool
* a kill while an engine holds search contexts of the killed job
* a DECERR on a read beat that is neither the first nor the last of its burst
* every search context of an engine in use, and the block FIFO of dl_jobq full

The figures below are from one run of ``.ci/run`` on a clean clone at eight
processors, on the merged RTL of this revision. The run reached 98.9 % of the
lines (2,208 of 2,233) and 98.4 % of the branches (1,534 of 1,559) of ``rtl/``,
and hit 137 of the 139 cover points. Two files are below 90 %. In
dl_jobq_sched (84.9 % of its lines) the weight table rows of weights 3, 5, 6,
7, 10 and 12 to 15 are never read, because no case uses those weights, and in
dl_chan_lambda (83.3 % of its branches) the arm for a shift of zero or less is
never taken. unit_jobq_sched has since been given every weight from 1 to
8, and the weight table of dl_jobq_sched now holds only those, because WEIGHT
ignores writes of 0 and above 8. The block FIFO of
dl_jobq now fills, and the W1C race and the deadline meeting a completion are hit. Two bins
were not hit in that run. Code 0x18 (window_burst) is raised only by the window
check of dl_dma, and validation keeps every command of an admitted job inside
its window, which the dl_dma checker asserts in every top test
(``a_rdc_in_window``, ``a_irc_in_window``, ``a_wrc_in_window``,
``a_rds_window_ring``, ``a_wrs_window_ring``), so it stays listed in
``points.txt`` as unreachable. A W1C write of
IRQ_STATUS[1] in the cycle of a ring error had no case then. Case
w1c_ring_error now aims at it, and its own run with coverage hit the bin, so the
bin is no longer listed.

Instrumentation makes the builds and the simulations slower. At two
processors the full-size top build took 937 s with coverage and 551 s without,
and the seven entries model, unit_las_full, unit_las_reduced, unit_chan_full,
unit_chan_reduced, unit_jobq_sched and top_reduced took 2,295 s with coverage
(summed over the entries) and 1,130 s without, of which unit_chan_full alone
took 1,170 s and 271 s. The perf_short case sharing_mixed took about 500 s
with coverage and 145 s without. perf_short therefore runs on a build of its
own without coverage, because its twelve cases add no line, branch or cover
point to the rest of the suite (checked by merging the run without them). The
full-size unit entries stay instrumented, because they add a few saturation
lines and branches of dl_chan and dl_chan_layer that no top case reaches.

Continuous integration
======================

``.ci/run`` installs the Debian and Python packages that the checks use, then
runs ``make lint`` beside ``make elab``, ``make test`` with coverage,
``make coverage``, and ``make formal`` beside ``make mutants``. It runs with an
empty ``HOME``. Every parallel step is sized in the Makefile from ``nproc``,
with at least one job:

.. list-table::
   :header-rows: 1

   * - Setting
     - Rule
     - 8 processors
     - 2 processors
   * - ``make -j`` of lint and elab
     - nproc
     - 8
     - 2
   * - ``TEST_JOBS`` (suite entries side by side)
     - (nproc + 2) / 3, at least 2 (1 on one processor)
     - 3
     - 2
   * - ``JOBS`` and ``BUILD_JOBS`` of each entry
     - nproc
     - 8
     - 2
   * - ``TIMEOUT_SCALE`` (entry and case time-outs)
     - 8 / nproc rounded up, plus 1 with coverage
     - 2
     - 5
   * - ``MUTANT_JOBS`` (mutants side by side)
     - (nproc + 1) / 3, at least 2 (1 on one processor)
     - 3
     - 2
   * - ``BUILD_JOBS`` of a mutant
     - nproc / MUTANT_JOBS rounded up
     - 3
     - 1
   * - ``FORMAL_JOBS`` (proofs side by side)
     - nproc / 4
     - 2
     - 1

The aim is 30 minutes at eight processors, and the limit is 120 minutes at two.
On two processors the waived mutants are located but not run
(``--skip-waived``), because a waived row's survival says nothing about the
tests.

On a clean clone with an empty ``HOME`` on the eight-processor machine,
``.ci/run`` passed in 20.4 minutes (``make test`` 515 s, ``make formal``
beside ``make mutants`` 644 s). At two processors (``taskset -c 0,1``) the
same steps took about 42 minutes, measured in two parts (``make test`` 734 s,
``make formal`` beside ``make mutants`` 1,717 s, of which the dl_las_pool
proof alone took 1,161 s). We keep a two-processor run under 60 minutes as
the suite grows, well inside the limit.
