# Coverage

Coverage is collected from the suite's own simulations. `make test` runs `dv/run_suite.py` with
`--coverage` (the default, `COVERAGE=0` turns it off), which sets `COVERAGE=1` for every entry.
The top testbench and the unit testbenches are then built with Verilator line and user coverage,
the top build also compiles `cover_points.sv`, and every run writes its own data file
(`cov_<case>.dat` beside the top build, `coverage.dat` in a unit build folder). `make coverage`
builds and runs nothing. It merges the files of the last `make test` with `verilator_coverage` and
reports them against the 90% target of the requirements.

perf_short is the one entry without coverage. It clears `COVERAGE` in its suite entry and runs
on a full-size build of its own, because its cases added no line, branch or cover point to the
rest of the suite and ran about three times slower with coverage.

Two suite entries run cases that exist for coverage, on the top builds of the other entries:

| Entry | Build | Cases |
|---|---|---|
| cover_reduced | top_reduced | `cases/reg_locked`, the reduced-size cases of `mkcover.py` and the random-traffic seeds of `random_seeds.txt` at reduced size |
| cover_full | top_full | `cases/reg_locked` and the full-size case of `mkcover.py` |

`run_cases.sh` writes these cases into the build folder and runs them. They are checked against
the model like every other case, so they also run when coverage is off.

## Merge

`run_coverage.sh` takes the suite's build folder (`BUILD`, default `build`). `run_suite.py` clears
the data files and case results of the entries it runs, and after a run with coverage it writes
`logs/coverage_entries.txt` with every entry and its verdict. The merge fails when that file is
missing or lacks an entry of `dv/suite.txt`, so a run with `--only` or without coverage is never
reported. It also fails when a passing case wrote no data, when no data is found and when
`verilator_coverage` cannot merge or annotate. Data of failing cases is merged and listed. The
merged file, the annotated sources and `holes.txt` go to `coverage/` in the build folder.

## Report

`report.py` reads the merged file and prints, per file of `rtl/` and in total, the lines and the
branches hit. Points are summed over instances and over both builds, so a line counts as hit when
any instance in either build ran it. A source line is hit when every block that holds it ran
(Verilator counts each `case` item as a block), and every arm of an `if` and of a `?:` counts as a
branch. A file below 90% is marked `MISS`. Every unhit line and branch is written to `holes.txt`.

The target fails when the total line or branch figure is below 90%, when a cover point is neither
hit nor listed, on a line of the coverage file that does not parse, on a bad exclusion or
`points.txt` row, on an exclusion that matches no point, and when a cover point of `points.txt`
is missing from the data.

## Exclusions

`exclusions.txt` has one row per exclusion: the file, the kind of point (`line`, `branch`, `any`
or a Verilator arm name such as `else` or `cond_then`), a regular expression on the source text of
the point's lines, and the reason. Rows match by content, so they follow their line while the RTL
changes. A row that matches nothing is listed as such in the report and should then be removed.
`verilator coverage_off` is not used in the RTL.

## Cover points

`cover_points.sv` holds the covergroups of the test plan's cover points, bound into dl_top,
dl_regs, dl_jobq, dl_jobq_cell, dl_las, dl_las_engine and dl_las_lane. Verilator counts every bin
in the coverage file under the covergroup's name, summed over instances. `get_coverage()` returns 0
in this Verilator, so the report reads the bins from the merged file.

`points.txt` lists the bins as regular expressions. A row with a name alone must match bins in the
data, and each of them must be hit. A row with a name, a bar and a reason lists one bin that is
allowed to stay unhit. The report prints it with its reason and asks for the row to be removed once
the bin is hit.

Code 0x18 (`window_burst`) is listed as unreachable. Only the window check of dl_dma raises it,
for a job's H, noise or IQ read or its LLR or SINR write, and validation in dl_jobq keeps every
such command inside the cell's window while the window registers are locked. The dl_dma checker
asserts this in every top test: every command of a live job lies inside its window
(`a_rdc_in_window`, `a_irc_in_window`, `a_wrc_in_window`), and a window refusal reaches only a
descriptor fetch or a completion record, which raise ring errors instead (`a_rds_window_ring`,
`a_wrs_window_ring`). It is an assertion in simulation, not a proof.

| File | Content |
|---|---|
| `run_coverage.sh` | merge, annotation and report of the last suite run |
| `run_cases.sh` | writes and runs the cases of cover_reduced and cover_full |
| `report.py` | per-file line and branch figures, exclusions, holes and cover points |
| `exclusions.txt` | excluded points with their reasons |
| `cover_points.sv` | covergroups of the test plan's cover points |
| `points.txt` | bins that the report lists and requires, and the unhit bins with their reasons |
| `random_seeds.txt` | reduced-size random-traffic seeds |
| `mkcover.py` | writes the directed cases: `layer_qm_rotation` (every modulation on every layer position, full size), `short_block` (a block of three tiles), `enable_during_abort` (an enable written during an abort) and `doorbell_records` (a doorbell with every doorbell record in use) |
| `cases/reg_locked` | window and ring base registers of an enabled cell ignore writes |
