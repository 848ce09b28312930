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
  an exact integer search: z equals H^H y - G d after every move.
- Search engines with 16 RE contexts served round robin, max-log LLRs from the
  MMSE estimate or from every single-coordinate move of the final search point.
- Descriptor validation against the cell window and the size limits, aborts,
  deadlines, ring errors, completion rings with a consumer index, count and
  timer coalescing, per-cell counters for iterations, degraded REs, deadline
  misses and jobs.
- A bit-exact Python model (`dv/model/dlmodel`), a double-precision model of
  the same algorithm, a seeded channel generator, and a SystemVerilog testbench
  with an AXI4 memory model, an AXI protocol checker and bound checkers on
  every unit.

## Building and testing

The test command is `make test`. `.ci/run` installs what the checks import and
runs `make lint`, `make test` and `make elab` in that order.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds; waivers in `dv/lint/waivers.vlt` |
| `make test` | every entry of `dv/suite.txt`: model tests, the dl_chan and dl_las unit testbenches and the top-level cases at both sizes, then one closing line `N passed, N failed` |
| `make elab` | Yosys (read_slang) elaborates both builds and fails on any latch, combinational loop, undriven or multiply driven net |
| `make ber` | accuracy of the bit-exact model against the double model (outside CI) |
| `make cases` | regenerates the model-written cases in `dv/tests/cases/` |
| `make mutants` | runs the active rows of the mutant table `dv/mutants/mutants.tsv` (not yet part of `.ci/run`, see known issues) |

Tools: Verilator 5, slang, Yosys with read_slang, Python 3 with NumPy, pytest
and py3gpp 0.6.0.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| BER gap, 32x16 16QAM, BER 10^-2 to 10^-1.5 | at most 0.001 dB | within 0.25 dB | `make ber` |
| BER gap, 32x16 64QAM, BER 10^-2 to 10^-1.5 | at most 0.002 dB | within 0.25 dB | `make ber` |
| Top-level cases, full size | 47 of 48 pass (`budget_midtile` fails, see known issues) | all | `make test` (top_full) |
| Top-level cases, reduced size | 6 of 6 pass | all | `make test` (top_reduced) |
| dl_chan cycles per 32x16 block, back to back | 416 | at most 480, goal 432 | `make test` (unit_chan_full) |
| dl_las iterations per cycle, one engine with 16 REs | 0.978 | 1 | `make test` (unit_las_full) |
| dl_soft cycles per RE | 1.99 | at most 3 | `make test` (unit_las_full) |

Unit timing before placement at the slow corner (WC), 3.0 ns clock, ideal
clocks and no wire load, from `make synth-unit UNIT=<module> PARAMS=...`:

| Unit | Parameters | Cells | Worst setup slack |
|---|---|---|---|
| dl_las_lane | default | 6,481 | +1,098 ps |
| dl_las_engine | N_LAYERS 4, N_LANES 8 | 82,330 | +948 ps |
| dl_las_tree | N_LANES 32 | 9,256 | +1,548 ps |
| dl_soft_coord | default | 36,700 | +533 ps |
| dl_recip | default | 9,254 | +1,224 ps |
| dl_chan_mac | 8 lanes | 72,653 | +356 ps |
| dl_mf_array | 1 row | 171,741 | +135 ps |
| dl_dma_cut | default | 1,763 | +1,779 ps |

## Known issues

| Item | Reason |
|---|---|
| Per-job budget pool not built | dl_las takes every RE's allowance from the cap, so a job whose budget runs out still searches every RE to the cap. The top-level case `budget_midtile` fails for this reason and is listed in `dv/known_failures.txt`. |
| Weighted scheduler not built | dl_jobq serves cells round robin. WEIGHT is stored but not used, and CNT_CYCLES reads 0. The sharing and isolation targets are not measured. |
| Capacity and latency targets not measured | no capacity or latency test exists yet. |
| Singular flag not reported | dl_chan raises its singular flag but nothing carries it to the completion record, so C0[25] is always 0. The model's pivot threshold also misses some exactly singular blocks (two equal columns with zero noise gave a pivot of 40 against a threshold of 25). |
| REs done after a write error | a write error in a turn reports no REs of that turn as done, even a tile whose rows were all written when only the second burst of a row split at 4 KiB failed. The interface specification counts such a tile. |
| Kills mid-search by deadline | deadline kills are not covered by a top-level case, because the model cannot predict when they land. Aborts in flight are covered by `stage_pressure_abort` only. |
| Killed-slot release bound | the bound checker expects a killed block's slot back within 12,000 cycles. The figure is an estimate, and a stalled write channel could trip it without a leak. |
| Combinational kill path | in dl_las_engine, `kill_valid` and `kill_job` reach the output valid without a register. |
| Staging is 336 KiB | each RE's LLRs are kept as one whole word of 8 bytes per layer, so no byte-mask writes are needed. The plan called for about 256 KiB. |
| Full-size synthesis not finished | `make synth` on `dl_top` was stopped after 15 minutes in Yosys. The unit runs suggest over three million cells and hours of mapping. Only the units above have been timed, before placement. |
| No layout | `make pnr` does not exist yet. |
| Few RAM macro shapes | the ASAP7 platform has no 1R1W macro deeper than 128 words or wider than 64 bits, so the full size maps its RAMs onto about 960 small macros. |
| dl_mf input timing | `dl_mf_array` has +135 ps before placement on a path from its coefficient input into a multiplier. It is the first path expected to fail after placement. |
| Testbench limits | the host issues one register access at a time, no case uses the Nth-burst read error, and the window monitor accepts a burst inside any cell's window rather than the issuing cell's. The testbench files are not Verible-formatted, because the formatter reflows the properties badly. |
| py3gpp demodulation | py3gpp 0.6.0 demodulates up to 16QAM only, so 64QAM and 256QAM LLR signs are checked against the nearest point of its modulation table. |
| Mutants not in CI | the 30-row table is drawn and committed, and two rows are waived as equivalent (3, 4). In the last local run mutant 2 was killed, but mutants 1, 5 and 6 ran into the 300-second wall-clock limit per case instead of the testbench's cycle watchdog, which is no kill. Those runs had up to 24 full-size simulations sharing 8 cores, and whether the cases were only slow or the testbench stopped advancing time is not yet known. `make mutants` stays out of `.ci/run` until every row ends with a verdict. |
| No coverage or formal targets | not built yet. |
