Design review
=============

The architecture was reviewed before any RTL was written. The reviewers had
only the requirements and the plan, and each finding below came with a
concrete failing case. A second reading of the plan added the findings S1 to
S4. The move of dl_chan onto one shared array of complex MACs was reviewed the
same way before its RTL, which gave A1 to A4, and A5 was found when the RTL was
first measured. Every finding was fixed in the plan or in the specification, and the table
names the test or run that must show it. A test marked *planned* does not
exist yet.

.. list-table::
   :header-rows: 1
   :widths: 5 38 12 25 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The soft-output coefficients of a block lived only in the two dl_mf
       banks. With REs of tile k still searching, dl_chan overwrote the bank
       with block k+2, and dl_soft scaled tile k's LLRs with another block's
       values.
     - data corruption
     - Block slots. Every per-block coefficient lives in a slot that dl_chan
       allocates and dl_soft frees after the block's last RE. Every RE carries
       its slot number.
     - Bound checker in dl_las: no slot rewritten or released while an RE
       refers to it. Top-level cases with several cells (rderr_decerr,
       stage_pressure), and block_slot_interleave and
       block_slot_interleave_full with cells interleaved and long searches.
   * - R2
     - A transform-precoded layer was sliced to a grid point and frozen, so z
       carried the slicing error as false residual and degraded the other
       layers.
     - wrong output
     - Such layers are cancelled at their unsliced MMSE estimate in a fourth
       dl_mf cycle per RE. Their own LLRs are MMSE soft bits.
     - Top-level case tp_layers, bit-exact against the model. The model-level
       check that searched layers are no worse than MMSE is planned.
   * - R3
     - Eight idle cells ringing at one slot boundary. With one input slot
       freed per tile period, the eighth cell started after about 4,400
       cycles against the 2,500 target.
     - missed target
     - Doorbell fast path: the descriptor fetch and the first channel-block
       read go to the front of the read queue, and each cell has its own
       H-store entry. A tile starts when its first channel-block read is
       issued.
     - Top cases latency_eight (eight idle cells ringing back to back) and
       latency_backlog (an idle cell ringing beside seven backlogged cells),
       run by ``make latency`` and in make test. Status: passing, with at most
       706 cycles in the full runs of ``make latency`` and 607 in the short
       runs of make test.
   * - R4
     - A 13-symbol job or a small H block read past the end of its buffer or
       across a 4 KiB boundary and killed a valid job at the top of its
       window.
     - protocol violation
     - KiB-rounded tile and H strides, bursts cut at 4 KiB and at the buffer
       end, window check on every cut burst, validation of padded extents.
     - Cases small_1prb_1sym and sym13_top against the top of the window; AXI
       checker assertion on 4 KiB crossings.
   * - R5
     - With eight cells sharing, LLR write combining covered one tile, every
       tile needed 192 write bursts and eight outstanding writes fell 3.4
       times short of the pace.
     - missed target
     - Turns of up to eight tiles of one job with staging reserved for the
       whole turn. Each layer-symbol row of a turn is one burst sequence.
     - Top cases capacity and sharing_equal report the write beats per tile,
       and capacity_wlat300 runs the capacity job at a 300-cycle write
       latency (``make capacity``, ``make sharing``, short versions in make
       test). Status: passing for the capacity job, which needs 132,728
       cycles with 199.6 write beats per tile. The requirements give no write
       latency, so capacity_wlat300 checks completion and bit-exactness and
       reports its cycles without a target.
   * - R6
     - On input where every search runs to the cap, dl_chan at 480 cycles per
       block set the pace and the capacity job needed about 151,000 cycles.
     - missed target
     - dl_chan is designed for 432 cycles per block so that dl_mf sets the
       pace. A job's short turn is taken first, so the job ends on a full
       turn and only one drain follows its last search, where a job ending
       on a one-tile turn waited for two.
     - dl_chan unit test reports a mean of 391 and at most 464 cycles per
       32x16 block back to back on the shared MAC array (342 before, with
       three sets of multipliers, and 416 before A moved to the result stage).
       Top case capacity_noise (``make capacity``) reports dl_chan's own work
       per block apart from its waits for dl_mf banks. Status: passing. The
       job takes 147,461 cycles, bit-exact, with dl_chan working 386 cycles
       per block. While the budget lasts the engines run every search to the
       cap and set a pace of about 520 cycles per tile, so dl_chan waits 220
       cycles per block for a dl_mf bank. The short version in make test still
       fails, because its 48-PRB target leaves less room for the start and
       the last drain.
   * - R7
     - The sharing charge counted dl_mf cycles only. A cell posting 6-symbol
       jobs beside 12-symbol jobs took half the pipe at weight 4.
     - missed target
     - The charge is the larger of the tile's share of its block's dl_chan
       cycles and its dl_mf cycles, plus iterations divided by the number of
       engines. Credit is kept per unit of weight and refilled in 64-cycle
       quanta, and a turn goes to the cell with the most credit, so the
       weight-4 cell no longer banks two turns of credit and spends them back
       to back.
     - Top case sharing_mixed (``make sharing``, short version in make test
       against the fairness bound of the interface specification). Status:
       the short run passes, with every cell within its bound (the largest
       deviation 3,198 cycles against 4,017), and the full run keeps every
       combined share within 1.0 point of its weight. The hang of a cell holding two jobs of multi-PRB blocks that
       this run first met is fixed, and top case two_jobs_chblk4 passes.
   * - R8
     - One deficit per cell cannot hold the cycle share and the iteration share
       at the same time when cells see different channels.
     - missed target as worded
     - Settled by S4 below: the share is defined on the combined charge.
     - Top cases sharing_noise and isolation (``make sharing``,
       ``make isolation``, short versions in make test). Status: isolation
       passes in the short run. The short sharing_noise run stays within the
       fairness bound (the weight-4 cell at most 2,773 cycles from its
       weighted part against a bound of 6,609), and its full run keeps every
       combined share within 1.4 points of its weight.
   * - R9
     - Reset in mid-traffic without resetting the memory: a stale R burst was
       taken as the next descriptor and stale B responses corrupted the write
       count.
     - data corruption, hang
     - rst_n is the ARESETn of both AXI interfaces. A reset of the block alone
       needs a quiesce first (enable cleared, idle awaited).
     - Top-level cases tb_reset_midtraffic (reset in mid-traffic with the
       memory reset too, then a new job), reset_quiesce (enable cleared, idle
       awaited, the block alone reset with the memory running, then a new
       job) and tb_first_cycle (a register write and read together in the
       first cycle), and reset_all_busy (block and memory reset with all
       eight cells running, every register at its reset value afterwards, a
       new job bit-exact). The AXI checker asserts quiet ports during reset.
   * - R10
     - Host abort with descriptors 10 to 17 posted and a fetch in flight:
       descriptors 12 to 17 never completed, and a doorbell right after the
       abort started a stale job.
     - lost completions
     - The abort latches the producer index. Every descriptor up to it gets
       one aborted completion in ring order without data reads. Doorbells
       during the abort are served after re-enable.
     - Model test of abort ordering. Top-level cases abort_idle (doorbell
       during the abort), stage_pressure_abort (abort while other cells
       run, their outputs bit-exact) and abort_contexts (eight descriptors of
       which two are searching, a doorbell right after the abort, re-enable)
       and abort_fetch (the first descriptor's fetch outstanding at the
       abort, completed with code 0x50 and not validated). Case
       abort_in_flight (one job draining while the next admits, then a
       drain with the next fetch open) holds a write response and a
       descriptor read until the abort, so it reaches both states at any
       pace, and passes.
   * - R11
     - Reading the noise word per tile put the read channel at 441 cycles per
       tile, above the 432-cycle pace.
     - missed target
     - The noise words are read once per turn.
     - Top case capacity reports the read beats per tile, 320 against the
       432-cycle pace (``make capacity``). Status: passing for this figure.
       The reads still set the pace of the capacity job at about 470 cycles
       per tile, because each of the 16 read IDs is held about 360 cycles
       per burst, so the plan's 400 cycles per tile was optimistic.
   * - S1
     - All layers 256QAM with 12 symbols, so a tile needs 18 KiB of staging.
       Two seven-tile turns hold 252 KiB. Two idle cells ring, their H is read
       and dl_chan fills both dl_mf banks with their blocks, which cannot get
       staging. The turns holding staging cannot get a bank, and every cell
       hangs.
     - hang
     - dl_chan starts a block only when the block's first tile has been
       admitted to dl_tile and staging is reserved for every tile of the
       block. Turns and the
       fast path admit whole blocks. H is still prefetched early.
     - Top-level case stage_pressure (two cells of 256QAM jobs holding
       staging, two idle cells ringing, one with a 4-PRB block).
   * - S2
     - A one-PRB job with cap 16 and a budget of 1,465 iterations. Allowances
       were subtracted as granted, so the last 52 REs got none and fell back
       to MMSE while only about 370 iterations were used.
     - wrong output
     - The allowance of an RE is the smaller of the cap and the budget less
       the iterations used by every earlier RE of the job. An RE may start at
       once while the budget less used and outstanding allowances covers a
       full cap, and waits for earlier REs otherwise, so the result does not
       depend on timing.
     - Model tests of the one-PRB budget case and of a budget running out
       mid-tile. The dl_las unit test runs a budget running out mid-block over
       all four engines, one ending on an RE boundary and a budget of 0. The
       top-level cases budget_midtile and determinism (a budget running out
       mid-job, alone and beside seven busy cells) pass.
   * - S3
     - A 64-entry descriptor ring and a 16-entry completion ring, 64
       descriptors posted, then an abort. The block had nowhere to put 48 of
       the completions and no rule said whether to wrap or wait.
     - lost completions
     - Each cell has a completion consumer index. A completion entry is
       reserved before a descriptor is fetched or completed as aborted, and a
       full completion ring stalls only its own cell.
     - Model tests of a full completion ring and of an abort into one.
       Top-level case cring_full (five jobs into a two-entry ring).
   * - S4
     - Eight backlogged cells, the weight-4 cell fed noise at 16 iterations
       per RE. Equalizing the combined charge gives it 22% of engine cycles
       and 53% of iterations against a 33% weight.
     - missed target as worded
     - The share is specified on the combined charge (engine cycles plus
       iterations divided by the number of engines). The scheduler refills
       credits to hold it, and the counters report both parts.
     - Top case sharing_noise checks the combined share and prints the cycle
       and iteration shares (``make sharing``, short version in make test
       against the fairness bound). Status: the short run passes, and the
       full run keeps the weight-4 noise cell's combined share at 0.3473.
   * - A1
     - The pivot chain of the shared array, counted from the plan's stages
       with an 18-cycle divider and a 3-cycle L scaler, comes to 28 cycles per
       pivot and about 460 cycles per 32x16 block, which misses the 432-cycle
       goal and leaves the scheduler's charge of 416 cycles below the real
       time.
     - missed target
     - None to the chain. The chain measures 24 cycles per pivot and 388
       cycles per block, because the divider, the MAC stages and the L scaler
       overlap less than the count assumed. The charge constant of the
       scheduler follows the measured back-to-back times, 391 cycles at full
       size and 101 at reduced size.
     - dl_chan unit testbench at both sizes, which prints the back-to-back
       intervals and fails above 480 cycles. Status: passing, mean 391 and at
       most 464 at full size, mean 103 and at most 117 at reduced size.
   * - A2
     - A 4-layer block two blocks after a 16-layer block factors on the same W
       and V set, whose rows 4 to 15 still hold the earlier block. The A
       entries enabled lanes up to 15 and added its terms to the later job.
     - data corruption
     - The per-lane A shifts come with a lane enable, loaded when the A rows
       start: lane k takes part only when k is below the layer count and
       pivot k was kept. A dropped lane's shift is never formed, so no
       negative shift reaches a lane.
     - dl_chan unit testbench, bit-exact against the model: a 1-layer block
       and a 3-layer block factor on the sets of the 16-layer blocks two
       ahead of them. Status: passing.
   * - A3
     - The divider is shared with the G diagonals and the result stage. If
       their 16 or 32 inputs went first, a pivot could wait up to 32 cycles,
       and one such wait per block would pass 480 cycles.
     - missed target
     - A pivot always takes the divider in the cycle it asks, and the other
       requesters take only the cycles the pivots leave free.
     - Bound assertion in dl_chan: a pivot request is always the divider's
       input. Status: passing in the unit testbench and the top cases.
   * - A4
     - The block timing table of the plan held a count and an estimate under
       a sentence that called its figures measured.
     - documentation
     - The table gives the figures of the unit testbench and says which run
       gave them.
     - Review of the dl_chan timing table in the microarchitecture.
   * - A5
     - With A ahead of the Gram, the first full block after the unit had run
       out of block slots entered the front stage beside a busy factor stage
       and its A rows. Its Gram took 100 cycles longer than alone, and the
       interval to the block before reached 516 cycles.
     - missed target
     - The Gram of the next block comes before the A entries of the block
       before, because the next factorization waits for it, while A has most
       of a block time left.
     - dl_chan unit testbench, largest back-to-back interval. Status: 464
       cycles.

Checked and found to hold: allowances never go negative and do not depend on
timing, a singular block with zero noise, the edge clamp with QPSK and 256QAM
in one RE, the absence of deadlock through staging holds once blocks are
admitted whole, the length of the LDL^H chain, the search loop depth, and the
write load of a single job.
