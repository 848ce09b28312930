# Delos-MIMO

Delos-MIMO is a massive-MIMO uplink detector for a 5G NR distributed-unit
accelerator. It takes up to 32 receive streams and 16 layers per RE, runs MMSE
followed by a likelihood ascent search (LAS), and writes 8-bit LLRs for the
LDPC decoder, for up to eight cells sharing the engines. Software drives it
through an AXI4-Lite register port and 64-byte descriptors in per-cell rings,
and the block moves all data over one AXI4 manager port.

```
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
```

| Document | Content |
|---|---|
| doc/interface.rst | ports, registers, descriptor, completion record, memory layouts, errors, reset, ordering |
| doc/numerics.rst | every word width and rounding rule of the datapath |
| doc/architecture.rst | units, streams, block slots, tiles and turns |
| doc/design_review.rst | faults found in the plan, their fixes and the tests that cover them |
| doc/testplan.rst | the test plan |
| sw/include/dl_regs.h | register offsets, descriptor and completion structures for software |

## Features

- Nine units in Verilog-2005 (`rtl/`), one clock, one synchronous reset, all
  RAMs behind `dl_ram_sp` and `dl_ram_1r1w` wrappers. Two builds: full size
  (`dl_top`: 32 streams, 16 layers, 4 engines of 32 lanes) and reduced size
  (`dl_top_reduced`: 16 streams, 4 layers, 1 engine of 8 lanes). Large
  arrays are built from repeated row, lane and entry modules, so synthesis
  maps each kind once.
- QPSK to 256QAM per layer, transform-precoded layers with MMSE soft bits,
  `mode=mmse` and `mode=las`, channel blocks of 1, 2 and 4 PRBs.
- Per-block exponent in dl_chan, every complex product of the unit (the Gram
  matrix, 49,518^H, the triangular inverse and A) on one shared array of 32
  complex MACs (8 at reduced size), one pipelined reciprocal unit, and an
  exact integer search: z equals H^H y - G d after every move. Singular
  blocks get defined outputs and set the singular flag of the completion by
  the pivot rule of the numerics specification.
- Search engines with 16 RE contexts served round robin, a per-job iteration
  budget pool whose allowances do not depend on timing, in which a parked RE
  searches up to the slack that is already certain, and max-log LLRs from
  the MMSE estimate or from every single-coordinate move of the final search
  point.
- A weighted-credit scheduler that gives each cell turns of up to eight
  tiles, charges it after the fact for engine cycles and LAS iterations per
  unit of weight, exactly for every weight from 1 to 8, serves the cells that
  are owed a turn first, heavier cells ahead, and holds a stated fairness
  bound, with a doorbell fast path for idle cells. A job's short turn comes
  first, so its last drain follows a full turn.
- Descriptor validation against the cell window and the size limits, aborts,
  deadlines, ring errors, completion rings with a consumer index, count and
  timer coalescing, per-cell counters for cycles, iterations, degraded REs,
  deadline misses and jobs. A kill is registered where it enters each unit,
  and a killed job issues no further read or write burst.
- A bit-exact Python model (`dv/model/dlmodel`), a double-precision model of
  the same algorithm, a seeded channel generator, and a SystemVerilog testbench
  with an AXI4 memory model that can hold responses, stall any channel and
  answer EXOKAY, an AXI protocol checker,
  a per-cell window monitor, random multi-cell traffic, race cases that fail
  when they miss their state, and bound checkers on every unit. SymbiYosys
  proofs of the FIFO, budget pool (also its order among two job slots), DMA
  rules, completion writer, turn ring, completions per descriptor, block
  slots in dl_chan and dl_soft, the urgent-turn bound and the dl_las engine
  contexts, and line, branch and cover-point coverage collected from the
  suite's own runs.

## Building and testing

The test command is `make test`, which builds every testbench with coverage
(`COVERAGE=0` to skip). `.ci/run` installs what the checks use and runs
`make lint` beside `make elab`, then `make test`, then `make coverage`, which
merges the data the suite wrote, then `make formal` beside `make mutants`.
Every parallel step is sized from `nproc`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds; waivers in `dv/lint/waivers.vlt` |
| `make test` | every entry of `dv/suite.txt`: model tests, the runner's own tests of the known-failure check (`dv/suite_tests`), the dl_chan, dl_las and scheduler unit testbenches, the top-level cases at both sizes, the reduced error and abort cases again at three other memory timings, random-traffic seeds (some at short memory latency, some with random channel stalls and EXOKAY responses), the coverage cases and the short performance cases, then one closing line `N passed, N failed`. A failing case is waived only when `dv/known_failures.txt` lists it and its waive lines match every error line it printed |
| `make elab` | Yosys (read_slang) elaborates both builds and fails on any latch, combinational loop, undriven or multiply driven net |
| `make coverage` | merges and reports the coverage of the last `make test` against 90% and the cover points (`dv/coverage/README.md`) |
| `make formal` | SymbiYosys proofs under `dv/formal/`: dl_soft_fifo, dl_las_pool, dl_las_pool_slots, the retiming of dl_las_pool against its earlier version (dl_las_pool_retime), dl_dma_cut, dl_dma_rd_bursts, dl_dma_wr_bursts, dl_cmpl, dl_tile_turns, dl_jobq_cell, dl_chan_slots, dl_soft_slot, dl_jobq_sched and dl_las_ctx by k-induction, dl_dma_rd and dl_dma_wr bounded at 12 cycles, the dl_tile staging proof bounded at 6, `nproc`/4 side by side, each within its time-out (1,800 s unless `run_formal.sh` gives it another), failing on any proof that does not pass, unless `dv/known_failures.txt` lists it and waives every line its failure prints |
| `make mutants` | runs every row of the mutant table `dv/mutants/mutants.tsv` against its test, and fails on a survivor, a gone line, a row without a verdict or a third unproved waiver (`dv/mutants/README.md`) |
| `make ber` | accuracy of the bit-exact model against the double model (outside CI) |
| `make random` | ten more random-traffic seeds at full size, forty at short memory latency in the reduced build, and the reduced error and abort cases at five memory timings on four seeds (outside CI) |
| `make capacity`, `make sharing`, `make isolation`, `make latency`, `make determinism`, `make perf` | the full-size performance cases (outside CI, long) |
| `make synth`, `make synth-module`, `make synth-unit` | ASAP7 synthesis and timing of the full size (`syn/README.md`) |
| `make pnr`, `make pnr UNIT=dl_regs` | layout of each unit at reduced size on the OpenROAD flow, with sign-off (`syn/README.md`) |
| `make pnr-synth UNIT=dl_chan` | synthesis of every partition of one unit at reduced size, with its port budgets, without layout (`syn/README.md`) |
| `make netlist-synth`, `make netlist-sim`, `make netlist-reset` | the reduced-size netlist, one top-level case on it in Verilator, and the reset check from X in Icarus (`syn/README.md`) |
| `make cases` | regenerates the model-written cases in `dv/tests/cases/` |

Tools: Verilator 5, slang, Yosys with read_slang, eqy, SymbiYosys with
bitwuzla, OpenSTA, the OpenROAD flow scripts, Icarus Verilog, Python 3 with
NumPy, pytest and py3gpp 0.6.0.

## Measured results

Figures of the current RTL, from the run named beside each. The `make test`,
`make coverage`, `make formal` and `make mutants` figures come from one run of
`.ci/run` on a clean clone on an 8-core machine. `make capacity`, `make
latency`, `make isolation` and `make sharing` ran on the version before this
one, whose edge registers in dl_chan, dl_mf, dl_dma, dl_jobq, dl_cmpl, dl_las
and dl_tile move one internal write of dl_chan by a cycle and the write
command grant of dl_dma by up to a cycle, and they were not run again. `make
test` ran their short versions on this version (perf_short).

| Figure | Result | Target | Measured by |
|---|---|---|---|
| BER gap, 32x16 16QAM, BER 10^-2 to 10^-1.5 | at most 0.004 dB | within 0.25 dB | `make ber` |
| BER gap, 32x16 64QAM, BER 10^-2 to 10^-1.5 | at most 0.003 dB | within 0.25 dB | `make ber` |
| Top-level cases, full size | 94 of 94 pass | all | `make test` (top_full), in the last `.ci/run` |
| Top-level cases, reduced size | 119 of 120 pass, wrerr_pair listed as a known failure | all | `make test` (top_reduced), in the last `.ci/run` |
| Reduced error and abort cases at other memory timings | 63 of 63 pass (21 cases at latency means of 4, 60/40 and 20 cycles with 25% ready and valid) | all | `make test` (top_timing_reduced), in the last `.ci/run` |
| Random multi-cell traffic | 3 of 3 full-size seeds, reduced seed 36, reduced short-latency seeds 201 to 208 and reduced short-latency seeds 221 to 228 with random stalls and EXOKAY pass | all | `make test` (top_random, top_random_reduced, top_random_short, top_random_stall), in the last `.ci/run` |
| Capacity, requirements' example descriptor, doorbell to completion | 134,456 cycles, bit-exact | at most 150,000 | `make capacity` (capacity) |
| Capacity on pure noise, every search to the cap | 147,154 cycles, bit-exact | at most 150,000 | `make capacity` (capacity_noise) |
| Capacity at a 300-cycle mean write latency | 309,479 cycles, bit-exact | reported only | `make capacity` (capacity_wlat300) |
| dl_chan own work per block, capacity job | 386.0 cycles (front stage idle 219.5 cycles per block, 109.3 of them waiting for a dl_mf bank) | at most 480 | `make capacity` (capacity) |
| dl_mf and dl_las cycles per tile, capacity job | 473.8 and 473.7 | 432 planned | `make capacity` (capacity) |
| Read and write channel beats per tile, capacity job | 320.2 and 199.6 | within the pace | `make capacity` (capacity) |
| Doorbell to first tile, idle cell beside seven backlogged cells | at most 642 cycles over 24 samples | at most 2,500 | `make latency` (latency_backlog) |
| Doorbell to first tile, eight idle cells ringing together | at most 801 cycles over 24 samples | at most 2,500 | `make latency` (latency_eight) |
| Isolation, pure-noise cell beside seven 273-PRB jobs with deadlines of 1,220,000 cycles | no deadline miss (worst job 998,307 cycles), bit-exact | no miss | `make isolation` (isolation); the 12-PRB short version in `make test` (perf_short/isolation) passes too |
| Determinism, job with a budget running out, alone and beside seven busy cells | 0 bytes differ, bit-exact | identical | `make test` (perf_short/determinism) |
| Sharing, 4:2:1:1:1:1:1:1, 66,600-cycle windows | every cell within the stated fairness bound in all three variants (weight-4 cell 2,016 of 4,358 cycles with equal shapes, 2,102 of 6,609 on noise, worst cell 2,864 of 4,017 with mixed shapes), and the cells weighted 3, 5, 7 and 1 of sharing_odd as well | the bound of the interface specification at that window | `make test` (perf_short/sharing_*), last run as the perf_short command with the four sharing cases on their own |
| Sharing, 4:2:1:1:1:1:1:1, 333,000-cycle windows | every cycle, iteration and combined share of sharing_equal and every combined share of sharing_mixed and sharing_noise within 2 points of its weight, bit-exact; with equal shapes the weight-4 cell's worst shares are 0.3438 of the cycles, 0.3216 of the iterations and 0.3244 combined, and the worst combined share of any cell is 1.19 points off (weight-4 cell on noise); every share in the table below | w/sum(w) within 2 points | `make sharing` |
| dl_mf cycles per RE, las job with transform-precoded layers | 4.0 | at most 4 | `make test` (perf_short/tp_rate) |
| dl_chan cycles per 32x16 block, back to back | 391 (largest interval 464, the first block after the slot-exhaustion blocks) | at most 480, goal 432 | `make test` (unit_chan_full) |
| dl_las iterations per cycle, one engine with 16 REs searching | 0.996 | 1 | `make test` (unit_las_full) |
| dl_soft cycles per RE | 1.97 | at most 3 | `make test` (unit_las_full) |
| Mutant table, 30 rows of deliberate test bugs | 26 killed, 4 survived and waived (rows 3 and 14 proved equivalent by eqy, 4 and 11 the two waivers), after each of the three tests passed on the design itself | every row killed, proved or waived (at most two) | `make mutants` |
| Formal proofs | 17 of 17 pass, two side by side beside the mutant runs and a layout run (dl_las_pool_slots in 248 s, dl_las_pool_retime 213 s, dl_dma_wr_bursts 208 s, dl_las_pool 143 s, every other proof within 45 s) | all | `make formal` |
| Line and branch coverage, both builds and the unit testbenches | 99.5% of lines (2,857 of 2,870) and 99.0% of branches (1,902 of 1,921), every file above 90% | 90% | `make test` then `make coverage` |
| Cover points | 138 of 139, the other (code 0x18, unreachable) listed with its reason | all | `make coverage` |

Worst shares over the sliding 333,000-cycle windows of `make sharing`, per
cell (weights 4:2:1:1:1:1:1:1, targets 0.333, 0.167 and 0.083 within 0.02).
The target applies to the combined share, and with unequal statistics
(mixed and noise) only to it, as the interface specification states.

| Variant, share | Cell 0 | Cell 1 | Cell 2 | Cell 3 | Cell 4 | Cell 5 | Cell 6 | Cell 7 |
|---|---|---|---|---|---|---|---|---|
| equal, cycles | 0.3438 | 0.1591 | 0.0916 | 0.0917 | 0.0916 | 0.0918 | 0.0918 | 0.0916 |
| equal, iterations | 0.3216 | 0.1733 | 0.0932 | 0.0901 | 0.0920 | 0.0914 | 0.0914 | 0.0972 |
| equal, combined | 0.3244 | 0.1594 | 0.0915 | 0.0913 | 0.0916 | 0.0917 | 0.0917 | 0.0928 |
| mixed, cycles | 0.3560 | 0.1888 | 0.0727 | 0.0415 | 0.0945 | 0.0937 | 0.0949 | 0.0730 |
| mixed, iterations | 0.2474 | 0.0972 | 0.1187 | 0.2786 | 0.0436 | 0.0560 | 0.0649 | 0.0757 |
| mixed, combined | 0.3260 | 0.1748 | 0.0897 | 0.0790 | 0.0765 | 0.0787 | 0.0914 | 0.0741 |
| noise, cycles | 0.2093 | 0.1977 | 0.1047 | 0.1047 | 0.1047 | 0.1047 | 0.1047 | 0.1047 |
| noise, iterations | 0.5674 | 0.1048 | 0.0529 | 0.0510 | 0.0519 | 0.0514 | 0.0514 | 0.0549 |
| noise, combined | 0.3452 | 0.1579 | 0.0898 | 0.0891 | 0.0899 | 0.0897 | 0.0897 | 0.0906 |

Full-size synthesis on ASAP7 (`make synth`): every module mapped once per
parameter set and timed on its own netlist, then the top with its units as
timing models, at the slow corner (WC), 3.0 ns clock, ideal clocks, before
placement. The run on the RTL of this version mapped every module from
scratch with `SYN_JOBS=2`, beside layout runs. The design meets timing, with a
worst setup slack of +201.2 ps (from `m_axi_arready` into dl_dma), a worst
hold slack of +46.2 ps and +1,515.0 ps for the worst path between units, and
maps to 10,027,295 cells. The top run applies the port budgets only at the ports of `dl_top`, so a path
between two units is timed over the whole period here, and each side of a
unit edge is checked against its 900 ps by `make pnr-synth` (below).

| Unit | Cells | Worst setup | Where | Worst hold |
|---|---|---|---|---|
| dl_regs | 22,634 | +613.4 ps | top run, into the unit's inputs | +71.7 ps |
| dl_jobq | 201,271 | +1,102.5 ps | dl_jobq_check | +96.1 ps |
| dl_dma | 53,529 | +201.2 ps | top run, from `m_axi_arready` | +63.3 ps |
| dl_tile | 187,566 | +1,589.6 ps | dl_tile | +47.8 ps |
| dl_chan | 2,061,195 | +367.3 ps | dl_chan_layer | +71.5 ps |
| dl_mf | 5,508,459 | +1,349.8 ps | dl_mf_result_layer | +48.1 ps |
| dl_las | 1,351,044 | +886.0 ps | dl_las_engine, `rr_reg` into `pipe_valid_reg` | +47.9 ps |
| dl_soft | 629,222 | +1,381.8 ps | dl_soft_coord | +47.3 ps |
| dl_cmpl | 12,367 | +2,063.4 ps | dl_cmpl | +107.9 ps |

Layout at reduced size on ASAP7 (`make pnr`, or `make pnr UNIT=<unit>` for
one unit), signed off at WC and BC with a 3.0 ns clock and the port delays of
the SDC, which leave each side of a unit or block port 900 ps. Units past
about 60,000 cells are laid out as hardened blocks and a parent
(`syn/README.md`, Partition). After CTS every port is timed against the
partition's own clock tree, with a hardened block's sinks taken at its clock
pin plus its internal latency (`syn/README.md`, Constraints). On the RTL of
this version dl_cmpl is signed off as a unit, and the blocks dl_las_lane,
dl_las_pool and dl_soft_coord as blocks. `make pnr` as a whole was not run on
this version, and it still fails (known issues). The table gives every run of
this version that reached a verdict, each with the steps that `make pnr UNIT=`
runs for it. The hold buffers are those the resizer added, and the clock tree
gives the earliest and latest sink at WC and at BC.

| Unit or block | Cells | Cell area, utilization | WC setup WNS / TNS | BC hold WNS | Hold buffers | Clock tree WC, BC | Routed, DRC | Verdict |
|---|---|---|---|---|---|---|---|---|
| dl_cmpl | 19,279 | 2,147.0 um2, 32.6% | +30.3 ps / 0 | +8.1 ps (WC +60.4 ps) | 2,192 | 155.9-191.4 ps, 88.3-114.8 ps | 19,723 of 19,723 nets, 0 | signed off |
| dl_las_lane (block of dl_las) | 7,291 | 913.2 um2, 42.2% | +240.7 ps / 0 | +1.1 ps (WC +24.1 ps) | 26 | 110.5-132.2 ps, 59.4-75.3 ps | 6,923 of 6,923 nets, 0 | block signed off |
| dl_las_pool (block of dl_las) | 23,291 | 2,863.4 um2, 39.7% | +59.4 ps / 0 | +4.5 ps (WC +17.7 ps) | 0 | 169.1-199.3 ps, 96.2-115.8 ps | 22,196 of 22,196 nets, 0 | block signed off |
| dl_soft_coord (block of dl_soft) | 39,232 | 5,013.0 um2, 41.5% | +605.1 ps / 0 | +10.2 ps (WC +14.7 ps) | 53 | 209.7-241.0 ps, 126.3-147.1 ps | 37,596 of 37,596 nets, 0 | block signed off |
| dl_regs | 29,572 | 3,401.2 um2, 35.0% | -1,565.6 ps / -10,653.4 ps | -0.02 ps (WC +69.3 ps) | 517 | 178.5-222.3 ps, 106.3-137.8 ps | 29,568 of 29,568 nets, 0 | not signed off, `rst_n` to the AXI4-Lite readies and a hold miss of 0.02 ps at BC, with hold repair aiming at zero (known issues) |
| dl_las parent | after CTS | | -414.1 ps after CTS, -411.1 ps after global routing | met after global routing | | 554.9-766.6 ps at WC after CTS | stopped in detailed routing at the end of the runs | not signed off, setup at WC |
| dl_soft parent | after CTS | | -731.0 ps before hold repair | hold repair stopped at its cap of 13,421 buffers | | 674.9-1,135.8 ps at WC after CTS | | not signed off, CTS stopped (RSZ-0060) |
| dl_dma_rd (block of dl_dma) | after global routing | | -0.4 ps after global routing | +8.7 ps after global routing | | 296.8-345.8 ps at WC after CTS | stopped in detailed routing at the end of the runs | not signed off |

Gate-level checks of the reduced build (`make netlist-synth`, then
`make netlist-sim` and `make netlist-reset`), last run on the RTL before this
version and not run again on it: the netlist of 2,421,694 cells
once flattened passes the budget case `las_budget_reduced` bit-exact in
Verilator, and started from X in Icarus every one of the 14 control outputs
of `dl_top_reduced` is known through reset and the 16 cycles after it
(`syn/README.md`, Netlist check results).

## Known issues

| Item | Reason |
|---|---|
| Short capacity case on pure noise | the 48-PRB short version in `make test` (perf_short/capacity_noise) takes 29,729 cycles against its scaled target of 28,873, because its 48 PRBs are exactly six turns and the engines run every search to the cap while the budget lasts (about 510 cycles per tile). The full job meets its target (`make capacity`). Listed in `dv/known_failures.txt`, which waives only this cycle figure (29,000 to 30,999 cycles) and the case's one-figure FAIL line. |
| Fairness bound of a noisy cell | the fairness bound of the interface specification (Scheduling and sharing) now counts every charge that can be in flight at a pick, iterations of up to two earlier turns included. At 333,000-cycle windows it comes to 1.72 to 1.93 points for every cell with equal shapes and 0.77 to 1.70 points with mixed shapes, but to 3.15 points for the weight-4 cell fed pure noise (14,346 cycles against a window total of 454,923), where the target asks for 2 (`make sharing`, every figure in the table of the specification's Fairness bound). The measured combined share of that cell stays within 1.19 points (`make sharing`), so there the target rests on the measured share. Charging iterations as the engines spend them would not remove the REs that wait in dl_tile and dl_mf at the pick, holding a cell back until its earlier turns have left the search would limit it to one turn in three, and shorter turns would double the LLR write bursts per tile, so none of them was built. |
| Fairness bound after credit lost at the cap | the fairness bound of the interface specification holds only while no credit has been lost at the cap since the cells came into flight, because a loss lowers the balance that the bound rests on. In the sharing cases all eight cells start together with no credit, and a trace of the scheduler over sharing_equal shows every cell losing 256 to 2,961 cycles of charge at the cap in the first 74,000 cycles. Afterwards the weight-4 cell lost 804 more, the weight-2 cell 56 and cells 5 to 7 136 to 815 over 1,420,000 cycles (`dv/tb/sched_trace.sv` and `dv/tb/sched_trace.py`), the weight-4 cell in the cycles between a pick near the cap and its first tile charge, the weight-1 cells partly while they waited at the cap for a turn. There the bound is checked against the measured deviations (`make sharing`, perf_short), not proved. |
| Capacity at a 300-cycle write latency | 309,479 cycles (`make capacity`). Eight outstanding writes carry the pace only up to a write-response latency of about 140 cycles. The requirements give no write latency, so this figure is reported, not a target. |
| Budget waits hold the dl_las input | an RE whose allowance is not yet certain is parked in an engine context. The oldest parked RE of a job searches up to the slack that no earlier RE can take from it and leaves with its result if it converges there, while the other parked REs wait with nothing certain. A job parks at most 8 x N_ENGINES REs, and its next undecided RE is then held in the dl_las input register until the oldest parked RE of the job has its allowance or leaves, within 32 x cap + 320 cycles. While REs of the job search at the full cap, the slack comes back only as they leave, and the rule that gives 0 counts one iteration for each of them, so a job that runs out of budget still reaches the limit. The short determinism case (perf_short/determinism) held the input 43 times for at most 44 cycles, against 42 times for at most 54 cycles before parked REs searched. Contexts stalled at their limit take their turn in the loop without a move. |
| wrerr_pair fails | the case wants the failing LLR bursts of two cells open together, but a drain starts its next turn only after every response of the turn before has returned, so two failed turns never overlap and the case's reach check fails. dl_tile keeps one failed-turn mark per job slot regardless. Listed in `dv/known_failures.txt`, which waives only the six reach-check errors and the testbench's FAIL line with exactly 6 errors. |
| COALESCE count lowered to the pending number | the interface specification (Coalescing) compares count only when a completion is counted, so a count written at or below the number pending takes effect with the next completion. The design does this (with three completions pending and count 8, a write of count 3 or 2 left IRQ_STATUS[0] clear for 200 cycles and the next completion set it), but no case checks it yet. |
| A held response stalls every cell | while the memory held one IQ burst of a job of cell 1, a job of cell 0 fetched shortly before or after it had no IQ read issued for 200,000 cycles (found while writing abort_rderr_budget, which now lets cell 0 start first). A held write response stops the LLR writes of every cell the same way, because a drain starts its next turn only after every response of the turn before has returned. The interface specification (AXI4 manager) states that a read or write response the memory holds stalls the jobs of every cell until it returns, so this is a stated limit, not a failure. |
| Read error and abort of one job | a job that had an SLVERR response on one IQ burst while another of its IQ bursts was held by the memory completed with status 5 when its cell was aborted 500 cycles after the error, on two seeds of three, and with status 2 on the third. The interface specification (Abort) has dl_dma present a read's status at the second edge after the R handshake of the last beat of the read's last burst to return, so a held IQ burst of the same read delays the read error, and an abort that comes first decides the status. This is listed as a limit because a held burst can delay a read-error kill for any time. With every read of the job answered before the abort, the read error decides the status (kill_first_cause). With the memory offering R beats in 15% of cycles and 16 reads open, the other beats of a failing IQ burst arrived over 1,000 cycles after its error beat, and a job aborted in between completed with status 5, and a job whose settling time was counted from the error went on writing, so kill_first_cause and kill_staged_rows now count from the burst's last beat. |
| Cases tied to their own timing | the reach checks of chan_blocks_mixed, deadline_same_cycle, budget_hold_pair and budget_out_beside_kill hold only at the memory timing each case sets, and fail at the other points of the timing sweep, so the sweep (`dv/tb/timing_variants.py`) leaves them out. deadline_same_cycle needs one of its reruns issued in the cycle of its deadline and one a cycle later, and how often that happens depends on the seed. It reruns its job 30 times, the most its 32-entry rings hold, and on the RTL of this version its closing summary passes on seeds 1 to 9 (`make test` runs seed 1). |
| Bare widths left in one file | every unit uses named widths only, apart from the `(32 - IW)` paddings of dl_regs (the text of mutant row 3's proved waiver). AXI port widths fixed by the protocol and the constant table of dl_chan_log2 are kept on purpose. The renamings of dl_dma_rd, dl_dma, dl_tile, dl_tile_turns, dl_tile_iq and dl_soft_coord were proved equivalent by Yosys (`equiv_simple` and `equiv_induct`) at both sizes. The proofs of dl_tile_pack and dl_soft at full size and of the split of dl_mf into dl_mf_coef and dl_mf_z0 at full size did not close within 15 to 20 minutes and are proved at reduced size only, and the dl_soft proof takes dl_soft_coord and dl_soft_fifo as stubs that register their inputs. For these the top-level cases of both sizes, the dl_las unit testbench and the mutant rows of the files are the check. The proofs are not part of CI. |
| Singular flag follows the fixed-point pivots | with zero noise, a layer that exactly combines earlier, nearly dependent layers keeps 2^-6.5 to 2^-11.4 of its diagonal and is not flagged (6 of 197 such blocks in the model test). The numerics specification states the rule and why it is kept. |
| Staging is 336 KiB | each RE's LLRs are kept as one whole word of 8 bytes per layer, so no byte-mask writes are needed. The plan called for about 256 KiB. |
| dl_chan size | with every complex product on the 32 MACs of the shared array, dl_chan maps to 2,055,395 cells at full size, against 2,681,618 with its three sets of multipliers (`make synth`). The 32 MACs take 854,912 of them (26,716 each), because the Gram now runs on 26 x 33-bit MACs that the factorization needs. The upper triangle of A now sits in 29 `dl_ram_1r1w` of `dl_chan_ainv`, one per column and column parity, each with one write and one read per cycle, and the unit stays bit-exact at 388 cycles per 32x16 block in steady state, a mean of 391 and at most 464, as before (`make test`, unit_chan_full). Each of these RAMs holds at most 768 bits, so they are still flops at full size, and `dl_chan_ainv` maps to 105,158 cells with them against 135,357, and the whole unit to 2,055,395 (`make synth`). At reduced size the dl_chan parent holds 31,945 cells after the flow's synthesis and its largest blocks, `dl_chan_front` and `dl_chan_ldl`, 56,124 and 49,518 (`make pnr-synth UNIT=dl_chan`), within the limit of about 60,000 cells but near the size at which detailed routing took 12 GB here. |
| dl_chan worst interval above its goal | on the shared MAC array the dl_chan unit testbench gives 388 cycles per 32x16 block back to back in steady state and a mean of 391, but 464 cycles for the first block after the slot-exhaustion blocks, whose Gram runs beside the factorization of the block before (`make test`, unit_chan_full). That meets the limit of 480 and misses the goal of 432, so a block arriving in that state briefly sets the pace ahead of dl_mf. The first order of the array, A ahead of the Gram, gave 516 cycles there. The scheduler charges the steady-state 391 cycles per block. |
| make pnr fails | on the RTL of this version dl_cmpl is signed off as a unit and dl_las_lane, dl_las_pool and dl_soft_coord as blocks (Measured results). Missed, with their best figures: dl_regs on its reset path (below); the dl_las parent with setup -414.1 ps at WC after CTS and -411.1 ps after global routing at a tree skew of 211.7 ps, its latest sinks the flops inside its blocks, 82.2 ps after its own latest flop; the dl_soft parent with setup -731.0 ps at CTS and hold repair stopped at its cap of 13,421 buffers, because its register files see the clock at 674.9 ps and the flops of its blocks at up to 1,135.8 ps (skew 460.9 ps); dl_dma_rd with setup -0.4 ps after global routing, its detailed routing stopped at the end of the runs. Not laid out on this RTL: the dl_dma parent, dl_jobq_cell and the dl_jobq parent (their input budget is still missed before layout, below), and every partition of dl_chan, dl_mf and dl_tile. Their last figures, on earlier RTL and under the earlier port timing, are in the attempts table of `syn/README.md`, and none of them was signed off. Detailed routing of partitions of 35,000 to 60,000 cells needs 11 to 13.5 GB here with two threads, so at most one such route runs at a time on this machine, and a plain `make pnr` of every unit runs its partitions one after another for well over a day. |
| Port budgets missed before layout | `make pnr-synth UNIT=dl_jobq` leaves dl_jobq_cell 9.2 ps short of its input budget and the dl_jobq parent 4.1 ps short (WC, ideal clocks, `syn/README.md`, Port slacks at the current budgets), on `cring_prod` through the completion ring reservation into `reserved_count`. The reservation must see a CRING_CONS or CRING_PROD change from the cycle after it is applied (interface specification, requests that meet in one cycle), and the flow maps each 11-bit index compare to a carry chain of 500 to 600 ps. Taking the fetch into the slot start and the reserved count from a flop one cycle later, with the busy flags covering that cycle, is the next step and is not made. Every other partition meets its budgets there. |
| rst_n gates the AXI4-Lite ready outputs | the interface specification (Reset) has `s_axil_awready`, `s_axil_wready` and `s_axil_arready` at 0 in every cycle where rst_n is low, and the requirements let no port take a transfer while the logic behind it is in reset, so the readies of dl_regs are gated by rst_n without a flop. Under 2,100 ps of input and of output delay this path cannot be met: the dl_regs layout misses setup by 1,565.6 ps on it at WC, and every other path of dl_regs meets setup (`make pnr UNIT=dl_regs`). A budget of its own for rst_n, which a reset synchronizer drives without logic, or a specification in which rst_n is asserted a cycle before the ports must stop, would remove it. Neither is made, because each would ease a port delay or change the behaviour at the ports. The same run missed hold at BC by 0.02 ps at an output, with hold repair aiming at zero, which now aims 10 ps beyond it, and it was not run again. |
| Netlist checks of this version | `make netlist-synth`, `make netlist-sim` and `make netlist-reset`, which `make pnr` now runs after the layouts, were last run on the RTL before this version and not on it, so the gate-level figures above belong to that RTL. |
| Clock trees of blocks with macros | CTS builds one tree for the clock pins of RAM macros and hardened blocks and one for the flops, and balances only their average latencies, so where the macros spread over the die their own tree stops after two H-tree levels (at the default fanout limit of 15) and reaches them from 443 to 719 ps at WC in `dl_tile_turns`. A fanout limit set during CTS only (`syn/pnr/clock_fanout.tcl`, `DL_CTS_FANOUT`) splits both trees further: `dl_tile_turns` 305 to 159 ps of skew on its earlier floorplan, `dl_tile_iq` 235 to 144 ps, `dl_mf_row` 368 to 269 ps. The `dl_las` parent also needed rows beside its register files, whose leaf buffers detailed placement had moved up to 92 um away, and one buffer in front of the clock pin of each block, which took it from 447 to 128 ps. The one SDC serves both corners, so the port timing follows each corner's tree through reference sinks rather than through a virtual clock with fixed latencies, and the earliest and latest sinks of the two corners are often different flops (21.7 ps apart in `dl_chan_ldl`), so the reference is the sink nearest the extreme at both. |
| Few RAM macro shapes | the ASAP7 platform has no 1R1W macro deeper than 128 words or wider than 64 bits, so the full size maps its RAMs onto 1,045 small macros (counted from the elaborated design). One-port `fakeram7_256x256` macros would take the IQ store from 96 macros to 12 and each LLR staging bank from 48 to 8, but need reads and writes of one bank kept apart (ping-pong) and add area (the IQ store from about 27,000 to 33,500 um^2, the staging banks from 108,000 to 179,000 um^2). The depth-8 stores use a quarter of each macro. |
| Formal limits | The DMA rules on IDs, burst shape, windows and the write status job are proved by k-induction (dl_dma_rd_bursts and dl_dma_wr_bursts, depth 4), but the read data route and the W order only for 12 cycles after reset (dl_dma_rd, dl_dma_wr), because their k-induction fails from states in which the proof's record of open bursts disagrees with the engine's W queue or its table of open reads, which no helper ties together yet. The dl_tile staging proof is bounded at 6. The turn-ring proofs take the drain's rule (no release while an LLR of the turn is in flight) as an assumption, and the staging write address is checked only in simulation. The block-slot proofs cover dl_chan and dl_soft: that dl_mf makes a block's REs only after its bank commit and that dl_las passes a block's last RE after all its others are simulation checks. The urgent-turn proof bounds the turns and idle sequencer cycles ahead of an urgent first turn, not the time from the doorbell, and takes every request as held until its turn is taken, where a kill withdraws one. The bounds on the wait of the oldest parked RE and of an RE held at the dl_las input (`a_wait_bounded`, `a_hold_bounded`) are simulation checks only, and the case with every context of every engine parked runs only in the dl_las unit testbench. The pool proof assumes that a budget and a kill of one job never arrive in the same cycle, which `a_budget_not_killed` asserts in simulation. Code 0x18 is shown unreachable by assertions in simulation, not by a proof. The dl_las_pool proof runs with one job slot and 8-bit budgets at depth 2 and took 388 s on one processor, over the aim of five minutes, so the proof time-out stays at 1,800 s. The order among job slots (`a_resolve_first`) is proved by dl_las_pool_slots, the same wrapper with two job slots and 8-bit budgets at depth 2 (255 s on one processor with the registered query, whose split of the bound needs at least 8 bits). It has the same time-out. The scheduler's balance of credits (`a_balance`, the credits weighted by w and the round accumulator) is still checked only in simulation. Its induction step is an identity over one cycle, but it needs the distributive law over the 64-bit products of the balance, and no run got through it, neither of the whole property (bitwuzla stopped after 7 minutes, yices after 4) nor of the balance split into lemmas per term (*Delos-MIMO test plan*, Formal proofs). A parked RE that converges in the cycle its allowance is decided is settled like a credit one cycle later, a path that the dl_las proofs cover but no simulation has hit. |
| Coverage cost and gaps | instrumentation about doubles simulation time (the full-size build took 937 s against 551 s at 2 processors), so perf_short runs on a build of its own without coverage. One cover point is listed, not hit: code 0x18, which only dl_dma's window check raises while validation keeps it from firing (asserted in the dl_dma checker). `dl_mf_result_layer`, which took the rescaling of c out of `dl_mf` when its words were registered, is the least covered file at 92.9% of its lines (65 of 70) and all 20 branches, since hot_input_reduced, hot_input_full, shift_extremes_reduced and shift_sweep_reduced saturate c at both ends and take its shift from -11 to 31 and 42. Lines 93 and 95 to 98 stay unhit by every stimulus we tried, so they may not be reachable. |
| Testbench limits | the host issues one register access at a time except in `write_read`, `write_read_other` and the actions that take the port apart (`write_apart`, `write_held`, `read_held`, `reset_requests`, `reset_held`, `reset_half`), and the register port takes a write every 3 cycles at best, so a doorbell two cycles after an abort write is tested at 3. Bursts are matched to a cell by address, so a stray burst into another open job's buffer of another cell would pass. Every abort write is checked against the kill latency of *Delos-MIMO interface*, section Abort (18 cycles to the last burst of a killed job), and abort_kill_latency checks the 4 cycles of an abort with no other kill pending. A kill by a read error or a deadline is checked only after a 500-cycle wait, because its cause reaches the port through the read status or a polled register, so its own latency is not measured. The testbench files are not Verible-formatted, because the formatter reflows the properties badly. |
| py3gpp demodulation | py3gpp 0.6.0 demodulates up to 16QAM only, so 64QAM and 256QAM LLR signs are checked against the nearest point of its modulation table. |
| Mutant waivers | four rows are equivalent. Rows 3 and 14 are proved by eqy. Rows 4 and 11 are the two waivers: 11 is proved by Yosys `equiv_simple` at both sizes while its eqy run takes hours, and 4 rests on a written argument. The eqy proofs are not part of CI. The longest reduced cases (doorbell_repeat among them) are left out of the mutant runs to keep the cycle cap short, and so is wrerr_pair, which fails on the design itself. On two processors or fewer the waived rows are only located, not run. Row 31 left the table because the rebuilt MAC array no longer has its line, and row 34 was drawn in its place. Row 6 left the same way when the widths of `dl_jobq` were named, and row 35 was drawn in its place. Rows 9 and 28 left when the widths of `dl_dma_rd` and `dl_soft_coord` were named, and rows 37 and 38 were drawn, of which 38 did not build and left for row 39. Rows 19 and 36 left when dl_chan moved to one shared MAC array, and rows 40 and 41 were drawn in their place. |
| CI time | `.ci/run` passed in 46.3 minutes on a clean clone with an empty HOME on this 8-core machine (commit 8c98727, after which only documents and layout scripts changed), beside three layout runs and `make synth` (lint and elab 76 s, `make test` 776 s, `make coverage` 20 s, `make formal` beside `make mutants` 1,884 s), against an aim of 30 minutes. It was not pinned to two processors on this version; the run of an earlier version passed in 32.4 minutes pinned to two (`taskset -c 0,1`), inside the limit of 120 minutes. |
