# Mutants

Every row of `mutants.tsv` is a deliberate test bug: one RTL line, its original text, the faulty
text and the test that must catch it. `make mutants` copies the tree once per row, puts the fault
into the copy, and runs the row's test from `tests.txt` there. The product RTL is never changed.
Rows of the units listed in `active.txt` run side by side, one per three processors and at least
two by default (`--jobs`, one on a single processor).

The runner finds the drawn line by carrying its number through `git diff` from the commit that
first held the row, so a line that only moved is still found even when a line with the same text
sits nearby. Without git history it takes the nearest line with the same text. A row whose line
was edited away is reported as `line gone` and must leave the table. Its place is drawn again with
`draw.py --units UNIT=1`, which appends a new row. Row 31 (`dl_mf_array`) left this way when the MAC
array was rebuilt from row modules, and row 34 replaced it. Row 6 (`dl_jobq_admit`) left when the
widths of `dl_jobq` were named, and row 35 replaced it. Rows 9 (`dl_dma_rd`) and 28 (`dl_soft_coord`)
left the same way when the widths of those files were named, and rows 37 and 38 replaced them.
Row 38 (`dl_soft`, a generate loop bound) left because it does not build, and row 39 replaced it.
Rows 19 (`dl_chan_gram`) and 36 (`dl_chan_tree`) left when dl_chan moved to one shared MAC array,
and rows 40 and 41 replaced them. Row 5 (`dl_jobq`) left when dl_jobq came to compare every
cell's block with the head for the port budgets, and row 42 replaced it. Row 43 (`dl_dma_rd`, the
reset value of the preference between dl_jobq and IQ commands) was drawn when a grant register in
`dl_dma_wr` had removed the line of row 8. That change was taken back before it landed, so row 8
came back and row 43 left the table. In its one run row 43 survived: the preference is read only
while every one of the 32 command entries is in use, and the 16 read IDs and the three cutters
never let that many commands be open. An id is never given twice, so a new row takes the next number
after every id the table has ever held.
`run_mutants.py --locate` prints where each row lands today without running anything.

## Tests

| Test | Build | Cycle cap |
|---|---|---|
| `top_reduced` | `dl_top_reduced` with the reduced-size cases that `tests.txt` does not leave out, one at a time, stopping at the first failure | 30,000 per case |
| `unit_chan_reduced` | dl_chan unit testbench at reduced size | 40,000 |
| `unit_las_reduced` | dl_las and dl_soft unit testbench at reduced size | 12,000 |

Each build is compiled without C++ optimization, because a mutant run is mostly build time, and
gets an equal share of the processors (`BUILD_JOBS`, rounded up). The cycle caps are three to five
times the longest passing run, so a mutant that hangs the design ends on the testbench's cycle
watchdog after a few seconds of simulation. The wall-clock limits in `tests.txt` are only a safety
net.

## Verdicts

| Verdict | Meaning | Fails `make mutants` |
|---|---|---|
| `killed` | a check of the test failed: a compare, a host read, a bound checker assertion or a unit testbench count | no |
| `killed (cycle watchdog)` | the testbench's cycle watchdog ended the run | no |
| `survived, waived` | the test passed and the row is listed in `waivers.txt` | no |
| `waived, not run` | the row is listed in `waivers.txt`, its line was found, and `--skip-waived` kept it from running | no |
| `survived` | the test passed | yes |
| `line gone` | the drawn line is no longer in the file | yes |
| `no verdict (...)` | a build error, a simulator crash, a wall-clock time-out or a test that printed no result | yes |

Before any row runs, every test that a row names runs once on the design itself, and a test that does not pass there stops `make mutants` without a verdict, because its failures would count as kills. This check was added when the data-path cases, some of which run past the cycle cap of `top_reduced`, made every row look killed by the watchdog, the four equivalent rows included. A build error or a wall-clock time-out is never counted as a kill. `make mutants` passes
`--skip-waived` on two processors or fewer to fit the CI time limit. A waived row is equivalent or
argued so, and its survival says nothing about the tests, so only its line is checked.

## Waivers and proofs

A surviving row is either killed by a new directed test, which also joins the regular suite, or
shown to be equivalent and listed in `waivers.txt` with its reason. Four rows of the table are
equivalent (3, 4, 11 and 14). Rows 3 and 14 are proved equivalent by eqy. Rows 4 and 11 are the
two waivers the requirement allows, because their eqy proofs did not finish or cannot be posed at
module level. `make mutants` fails when more than two rows are waived without a proof.

`run_mutants.py --prove [--only IDS]` proves waived rows with eqy. It compares the mutated module
with the original, each read together with the other RTL files. eqy splits a module into one
partition per output and register bit, so a proof takes from ten minutes to hours, and the proofs
are not part of `make mutants`.

| Row | Module | Proof |
|---|---|---|
| 3 | dl_regs | proved equivalent by eqy |
| 4 | dl_jobq_cell | none, see the reason in `waivers.txt` |
| 11 | dl_tile_pack | eqy run stopped after 78 of 6,124 partitions, all proved. Yosys `equiv_simple` proves it at N_LAYERS 16 and 4 |
| 14 | dl_cmpl | proved equivalent by eqy |

Row 29 (`dl_soft_fifo`) was caught by the full-size case `kill_rderr_tile5`, the only case whose kill reached a dl_soft queue entry in the cycle it moved to the head. Once the cells of dl_jobq registered their requests at their edge, that case no longer did, and the row survived it. In a run of the whole reduced set on the mutated copy, doorbell_after_record and kill_next_press, which `top_reduced` runs, failed on it (as did abort_in_flight, abort_kill_latency and page_cross_errors, which it leaves out), so the row now names `top_reduced`.
