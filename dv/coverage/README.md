# Coverage

`make coverage` builds the top testbench at both sizes and the unit testbenches with Verilator
line and user coverage (`COVERAGE=1` in `dv/tb/run_tests.sh` and the unit `run.sh` scripts), runs
them, merges every run with `verilator_coverage` and reports against the 90% target of the
requirements. It runs outside CI because the two coverage builds of the top testbench take most of
its time.

The runs are grouped by build and the three groups run side by side:

| Group | Build | Runs |
|---|---|---|
| top_reduced | top testbench, reduced size | every case with `size=reduced` or `size=any`, the folders under `cases/`, the reduced-size cases of `mkcover.py` and the random-traffic seeds of `random_seeds.txt` |
| top_full | top testbench, full size | the cases named in `full_cases.txt` and the full-size cases of `mkcover.py` |
| units | dl_chan, dl_las (reduced size) and dl_jobq_sched unit testbenches | their usual vectors |

The unit testbenches run at reduced size only. At full size they reached no RTL line or branch
that the full-size top cases missed. The full-size list was chosen the same way: the cases that add
lines or branches to the reduced runs, the validation cases for the error codes, and the cases
that hit a cover point nothing else hits.

## Report

`report.py` reads the merged file and prints, per file of `rtl/` and in total, the lines and the
branches hit. Points are summed over instances and over both builds, so a line counts as hit when
any instance in either build ran it. A source line is hit when every block that holds it ran
(Verilator counts each `case` item as a block), and every arm of an `if` and of a `?:` counts as a
branch. Below 90% a file or total is marked
`MISS`, which is reported but does not fail the target. Every unhit line and branch is written to
`holes.txt` in the build folder, and annotated sources go to `annotated/`.

The target fails when a run fails, when no coverage file was written, when the merge fails, on a
line of the coverage file that does not parse, on a bad exclusion row and when a cover point of
`points.txt` is missing from the data.

## Exclusions

`exclusions.txt` has one row per exclusion: the file, the kind of point (`line`, `branch`, `any`
or a Verilator arm name such as `else` or `cond_then`), a regular expression on the source text of
the point's lines, and the reason. Rows match by content, so they follow their line while the RTL
changes. A row that matches nothing is listed as such in the report and should then be removed.
`verilator coverage_off` is not used in the RTL.

## Cover points

`cover_points.sv` holds the covergroups of the test plan's cover points, bound into dl_top,
dl_regs, dl_jobq, dl_jobq_cell, dl_las, dl_las_engine and dl_las_lane. It is compiled into the top
testbench only when `COVERAGE` is set. Verilator counts every bin in the coverage file under the
covergroup's name, summed over instances. `get_coverage()` returns 0 in this Verilator, so the
report reads the bins from the merged file, and `points.txt` lists the bins that must be present.

| File | Content |
|---|---|
| `run_coverage.sh` | builds, runs, merge and report |
| `report.py` | per-file line and branch figures, exclusions, holes and cover points |
| `exclusions.txt` | excluded points with their reasons |
| `cover_points.sv` | covergroups of the test plan's cover points |
| `points.txt` | bins that the report lists and requires |
| `full_cases.txt` | full-size cases of `dv/tests/cases` that are run |
| `random_seeds.txt` | reduced-size random-traffic seeds |
| `mkcover.py` | writes the directed cases into the build folder: `layer_qm_rotation` (every modulation on every layer position, full size), `short_block` (a block of three tiles), `enable_during_abort` (an enable written during an abort) and `doorbell_records` (a doorbell with every doorbell record in use) |
| `cases/reg_locked` | window and ring base registers of an enabled cell ignore writes |
