# Top-level testbench

The testbench runs `dl_top` against an AXI4 memory model and an AXI4-Lite host, and replays one
case folder per run. Each folder under `dv/tests/cases/` holds the initial memory, the host actions
and the expected memory in the format described in `dv/tests/cases/README.md`. The simulation
loads the files at run time, so one Verilator build per size serves every case of that size.

```
dv/tb/run_tests.sh full              # every case with size=full or size=any
dv/tb/run_tests.sh reduced
dv/tb/run_tests.sh full dv/tests/cases/mmse dv/tests/cases/tb_first_cycle
```

The script builds into `$BUILD_DIR/<size>` (default `build/tb`), runs the cases in parallel, prints
one PASS or FAIL line per case with the first errors of a failing case, and ends with
`N passed, N failed`. It exits non-zero when any case fails, when the build fails and when no
case is found. The log of each run is `$BUILD_DIR/<size>/run_<case>.log`.

| Variable | Default | Meaning |
|---|---|---|
| `BUILD_DIR` | `build/tb` | build and log folder |
| `SEED` | 1 | seed of every random choice and of the initial register state |
| `JOBS` | `nproc` | cases run in parallel |
| `CASE_TIMEOUT` | 300 | wall-clock seconds per case before the run is killed |
| `RTL_FILES` | `rtl/dl_<size>.f` | RTL file list |
| `CHECKERS` | `dv/tb/checkers/*.sv` | bound checker files compiled with the design |
| `PLUSARGS` | empty | plusargs added to every run, for example `+MEM_RD_LAT=20` |
| `STOP_ON_FAIL` | empty | when set, no further case starts once one has failed |
| `BUILD_JOBS` | 0 (all cores) | Verilator build threads |
| `OPT_FAST`, `OPT_GLOBAL` | `-O1` | C++ optimization of the model and of the Verilator runtime |

## Harness

| File | Content |
|---|---|
| `tb_top.sv` | clock (333 MHz), reset, `dl_top`, case runner, window monitor, watchdog |
| `axi_mem.sv` | sparse AXI4 memory with random latency, backpressure and error injection |
| `axil_host.sv` | AXI4-Lite write and read tasks with random channel skew and ready gaps |
| `axi_checker.sv` | protocol assertions, bound into `dl_top` |
| `checkers/` | assertions on internal streams, bound into the units |
| `tb_cases.py` | writes the directed `tb_*` case folders |

A case passes when every host read matches, every expected byte matches, the memory falls quiet
after the last host action, and no assertion, region or window check has fired. Bytes in
`partial.hex` (outputs of killed jobs) may hold either the expected value or their initial value.

The memory draws each read burst's latency uniformly from 0 to twice the mean and each write
response's latency likewise, so the means are 300 and 100 cycles. Read beats of different IDs are
interleaved beat by beat and write responses return out of order. A burst that touches a beat
armed by `rderr` answers the error on that beat only, and the other beats of the burst carry their
data. A write burst that touches a beat armed by `wrerr` answers the error in its response and
leaves that beat unchanged.

The harness also watches the manager port as a whole:
* every byte written with its strobe set must lie in a `regions.txt` range
* every burst must lie inside one cell window
* no byte may be written twice between resets, except inside a completion ring (rings wrap)
* after a reset the block must stay off the port until a DRING_PROD register is written

## Plusargs

| Plusarg | Default | Meaning |
|---|---|---|
| `+CASE=<dir>` | none | case folder (required) |
| `+WATCHDOG=<cycles>` | 2,000,000 | cycle limit, replaced by the case's `timeout` line |
| `+WATCHDOG_CAP=<cycles>` | off | upper bound on the cycle limit, whatever the case asks for (mutant runs) |
| `+MEM_RD_LAT=<cycles>` | 300 | mean read latency |
| `+MEM_WR_LAT=<cycles>` | 100 | mean write response latency |
| `+MEM_READY_PCT=<n>` | 70 | percentage of cycles with AR, AW and W ready |
| `+MEM_VALID_PCT=<n>` | 80 | percentage of cycles in which a due R beat or B response is offered |
| `+MEM_RDERR_NTH=<n>` | off | the n-th read burst answers an error on its first beat |
| `+MEM_RDERR_KIND=<2 or 3>` | 2 | SLVERR or DECERR for `MEM_RDERR_NTH` |
| `+HOST_READY_PCT=<n>` | 80 | percentage of cycles with BREADY and RREADY |
| `+TRACE_AXI` | off | print every handshake on both ports |
