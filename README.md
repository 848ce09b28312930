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
  (`dl_top_reduced`: 16 streams, 4 layers, 1 engine of 8 lanes).
- QPSK to 256QAM per layer, transform-precoded layers with MMSE soft bits,
  `mode=mmse` and `mode=las`, channel blocks of 1, 2 and 4 PRBs.
- Per-block exponent in dl_chan, LDL^H with one pipelined reciprocal unit, and
  an exact integer search: z equals H^H y - G d after every move. Singular
  blocks get defined outputs and set the singular flag of the completion.
- Search engines with 16 RE contexts served round robin, a per-job iteration
  budget pool whose allowances do not depend on timing, and max-log LLRs from
  the MMSE estimate or from every single-coordinate move of the final search
  point.
- A weighted-deficit scheduler that gives each cell turns of up to eight
  tiles and charges it after the fact for engine cycles and LAS iterations,
  with a doorbell fast path for idle cells.
- Descriptor validation against the cell window and the size limits, aborts,
  deadlines, ring errors, completion rings with a consumer index, count and
  timer coalescing, per-cell counters for cycles, iterations, degraded REs,
  deadline misses and jobs. A kill is registered where it enters each unit.
- A bit-exact Python model (`dv/model/dlmodel`), a double-precision model of
  the same algorithm, a seeded channel generator, and a SystemVerilog testbench
  with an AXI4 memory model, an AXI protocol checker, a per-cell window
  monitor, random multi-cell traffic and bound checkers on every unit.

## Building and testing

The test command is `make test`. `.ci/run` installs what the checks import and
runs `make lint`, `make test`, `make elab` and `make mutants` in that order.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds; waivers in `dv/lint/waivers.vlt` |
| `make test` | every entry of `dv/suite.txt`: model tests, the dl_chan, dl_las and scheduler unit testbenches, the top-level cases at both sizes, three random-traffic seeds and the short performance cases, then one closing line `N passed, N failed` |
| `make elab` | Yosys (read_slang) elaborates both builds and fails on any latch, combinational loop, undriven or multiply driven net |
| `make mutants` | runs every row of the mutant table `dv/mutants/mutants.tsv` against its reduced-size test, and fails on a survivor, a gone line, a row without a verdict or a third unproved waiver (`dv/mutants/README.md`) |
| `make ber` | accuracy of the bit-exact model against the double model (outside CI) |
| `make random` | ten more random-traffic seeds at full size (outside CI) |
| `make capacity`, `make sharing`, `make isolation`, `make latency`, `make determinism`, `make perf` | the full-size performance cases (outside CI, long) |
| `make synth`, `make synth-unit` | ASAP7 synthesis and timing (`syn/README.md`) |
| `make cases` | regenerates the model-written cases in `dv/tests/cases/` |

Tools: Verilator 5, slang, Yosys with read_slang and eqy, Python 3 with NumPy,
pytest and py3gpp 0.6.0.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| BER gap, 32x16 16QAM, BER 10^-2 to 10^-1.5 | at most 0.001 dB | within 0.25 dB | `make ber` |
| BER gap, 32x16 64QAM, BER 10^-2 to 10^-1.5 | at most 0.002 dB | within 0.25 dB | `make ber` |
| Top-level cases, full size | 67 of 67 pass | all | `make test` (top_full) |
| Top-level cases, reduced size | 9 of 9 pass | all | `make test` (top_reduced) |
| Random multi-cell traffic, full size | 3 of 3 seeds pass | all | `make test` (top_random) |
| Capacity, requirements' example descriptor, doorbell to completion | 155,084 cycles (541.9 per tile), bit-exact | at most 150,000 | `make capacity` (capacity) |
| Capacity on pure noise, every search to the cap | 162,659 cycles, bit-exact | at most 150,000 | `make capacity` (capacity_noise) |
| Capacity at a 300-cycle mean write latency | 314,960 cycles, bit-exact | reported only | `make capacity` (capacity_wlat300) |
| Read and write channel beats per tile, capacity job | 320.1 and 198.5 | within the pace | `make capacity` (capacity) |
| Doorbell to first tile, idle cell beside seven backlogged cells | at most 698 cycles over 24 samples | at most 2,500 | `make latency` (latency_backlog) |
| Doorbell to first tile, eight idle cells ringing together | at most 666 cycles over 24 samples | at most 2,500 | `make latency` (latency_eight) |
| Isolation, pure-noise cell beside seven 12-PRB jobs with deadlines | no deadline miss, bit-exact | no miss | `make test` (perf_short/isolation) |
| Determinism, 16-PRB job with a budget running out, alone and beside seven busy cells | 0 bytes differ, bit-exact | identical | `make determinism` |
| Sharing, 4:2:1:1:1:1:1:1, equal shapes, 66,600-cycle windows | worst combined shares 0.367, 0.148 and up to 0.109 | w/sum(w) within 2 points | `make test` (perf_short/sharing_equal) |
| dl_chan cycles per 32x16 block, back to back | 416 | at most 480, goal 432 | `make test` (unit_chan_full) |
| dl_las iterations per cycle, one engine with 16 REs | 0.983 | 1 | `make test` (unit_las_full) |
| dl_soft cycles per RE | 1.99 | at most 3 | `make test` (unit_las_full) |
| Mutant table, 30 rows of deliberate test bugs | 26 killed, 2 proved equivalent by eqy, 2 waived | every row killed, proved or waived (at most two) | `make mutants` |

Unit timing before placement at the slow corner (WC), 3.0 ns clock, ideal
clocks and no wire load. The rows marked earlier were measured on an earlier
revision of the RTL, before the kill broadcast was registered and the widths
were named, and have not been run again.

| Unit | Parameters | Cells | Worst setup slack | Measured by |
|---|---|---|---|---|
| dl_las (pool, queue, one engine) | N_LAYERS 4, N_LANES 8, N_ENGINES 1 | 113,836 | +1,116 ps | `make synth-unit` |
| dl_jobq_sched | default | 6,327 | +981 ps | `make synth-unit` |
| dl_mf_array, full size, `dl_mf_mac` as timing models | 16x16 | not counted | +1,400 ps | `make synth-module-sta` |
| dl_mf_mac, one complex MAC | default | 10,844 | +641 ps | `make synth-module-sta` |
| dl_las_lane (earlier) | default | 6,481 | +1,098 ps | `make synth-unit` |
| dl_las_tree (earlier) | N_LANES 32 | 9,256 | +1,548 ps | `make synth-unit` |
| dl_soft_coord (earlier) | default | 36,700 | +533 ps | `make synth-unit` |
| dl_recip (earlier) | default | 9,254 | +1,224 ps | `make synth-unit` |
| dl_chan_mac (earlier) | 8 lanes | 72,653 | +356 ps | `make synth-unit` |
| dl_dma_cut (earlier) | default | 1,763 | +1,779 ps | `make synth-unit` |

## Known issues

| Item | Reason |
|---|---|
| Capacity target missed | the example descriptor takes 155,084 cycles against 150,000 (`make capacity`), at 541.9 cycles per tile where the plan expects 432. Two changes were made (two H-store entries per cell, and a read cutter of its own for dl_jobq reads, which took the pace from about 700 cycles per tile to 542). About 12 of the 16 reads are in flight on average. The next H read of a cell still starts only when dl_chan releases an entry, and at zero read latency the pace is still 466 cycles per tile, for a reason not yet found. On pure noise the job takes 162,659 cycles. The short versions in `make test` are listed in `dv/known_failures.txt`. |
| Capacity at a 300-cycle write latency | 314,960 cycles (`make capacity`), with 7.5 of the 8 writes in flight. Eight outstanding writes carry the pace only up to a write-response latency of about 140 cycles, as the architecture document states. The requirements give no write latency, so this figure is reported, not a target. |
| Sharing target not met | with eight backlogged cells weighted 4:2:1:1:1:1:1:1, the worst combined shares over the short run's 66,600-cycle windows are 0.367 for the weight-4 cell and up to 0.109 for weight-1 cells with equal shapes, and 0.384 and 0.394 for the weight-4 cell with mixed shapes and on noise (`make test`, perf_short). The full run over 333,000-cycle windows (`make sharing`) has not finished on the current RTL, so the target figure is not measured. The short versions in `make test` (66,600-cycle windows) are listed in `dv/known_failures.txt`. Iteration charges arrive after the next turn may already be picked, so a cell can take one turn on a stale deficit, and a cell with a job in flight that cannot take turns banks up to four refills. |
| Budget waits hold the dl_las input | an RE whose job's budget no longer covers a full cap waits in the dl_las input register until earlier REs of its job leave, and every other job's REs wait behind it, for up to 32 x cap + 320 cycles per wait. |
| Held write-error turn | dl_tile holds a job's next turn after a write error until its kill lands, with one marker. A second job's failed turn finishing in the few cycles before the first kill lands would overwrite it. No test reaches this. |
| Timing-dependent regressions | cases `tile_after_last_block` and `kill_block_waiting` reach their path through read latency and the dl_mf pace, so a pacing change can stop them reaching it while they still pass. |
| Singular blocks not flagged | a layer built from several earlier, badly conditioned layers can keep a pivot far above the threshold of the numerics specification and is not flagged. |
| Killed-slot release bound | the bound checker expects a killed block's slot back within 12,000 cycles. The figure is an estimate, and a stalled write channel could trip it without a leak. |
| Model after a failed completion write | the transaction-level model adds CNT_ITERS and CNT_DEGRADED only when a record is written, where the specification counts iterations as each RE leaves the search. After a failed completion write during an abort the model also leaves DRING_CONS one past the failed entry, where the RTL moves it to the abort index as the specification says. Case `ring_errors` corrects its expected values, and `tlm.py` is not yet changed. |
| Staging is 336 KiB | each RE's LLRs are kept as one whole word of 8 bytes per layer, so no byte-mask writes are needed. The plan called for about 256 KiB. |
| Full-size synthesis not finished | `make synth` maps each unique module once, but only 9 of the 77 modules were mapped. `dl_chan_coef` runs out of memory in techmap on part-selects at a computed index into its 12,288-bit `gmat`, and `dl_chan_layer` has the same pattern on a 24,576-bit vector, so both need a mux select in the RTL. Whole-netlist timing in OpenSTA does not fit the machine without extracted timing models (`dl_mf_array` alone grew past 5.8 GB). No per-unit slack, paths between units or macro count of the full size come from a run. |
| No layout | `make pnr` does not exist yet. |
| Few RAM macro shapes | the ASAP7 platform has no 1R1W macro deeper than 128 words or wider than 64 bits, so the full size maps its RAMs onto about 960 small macros (544 `fakeregfile_128x64`, 411 `fakeregfile_32x46` and 4 `fakeregfile_64x64`, counted from the elaborated design). The IQ store would take 12 one-port `fakeram7_256x256` instead of 96 macros, and each LLR staging bank 8 instead of 48, if reads and writes of one bank never meet in a cycle. The shallow wide RAMs use 25 to 50% of their macros' depth. |
| dl_mf_array fan-out | each column operand register drives all 16 rows. The array has +1,400 ps before placement, and the registers may need duplicating after it. |
| Testbench limits | the host issues one register access at a time except in `write_read`, and bursts are matched to a cell by address, so a stray burst into another open job's buffer of another cell would pass. Some test plan rows are still planned: a write-1-to-clear race, doorbells of two cells in successive cycles, partial strobes, and an abort that meets a draining job, an admitting job and a fetch at once. The testbench files are not Verible-formatted, because the formatter reflows the properties badly. |
| py3gpp demodulation | py3gpp 0.6.0 demodulates up to 16QAM only, so 64QAM and 256QAM LLR signs are checked against the nearest point of its modulation table. |
| Mutant waivers | four rows are equivalent. Rows 3 and 14 are proved by eqy. Rows 4 and 11 are the two waivers: 11 is proved by Yosys `equiv_simple` at both sizes while its eqy run takes hours, and 4 rests on a written argument. The eqy proofs are not part of CI. |
| CI time | `.ci/run` took 23.3 minutes on 8 cores while other long simulations shared the machine, against an aim of 10 minutes. `make test` took about 11 minutes of it (the short performance cases 5.5) and `make mutants` 9. |
| No coverage or formal targets | not built yet. |
