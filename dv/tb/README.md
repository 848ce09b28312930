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

Random-traffic cases are not committed. `dv/tb/run_random.sh [--small] [--short] [--size full|reduced]
SEED ...` writes one folder per seed with `dv/model/mkrandom.py` into `$BUILD_DIR/random_cases` and
runs them, at full size unless `--size reduced` is given. `--short` draws read latency means of 0 to
60 cycles, write latency means of 0 to 40 and ready and valid percentages down to 15, and gives some
cells descriptors with a deadline of one cycle. The top_random entry of `make test` runs seeds 1 to 3
with `--small`, top_random_short reduced seeds 201 to 208 with `--short`, top_random_stall reduced
seeds 221 to 228 with `--short` while the memory stalls one channel for up to 1,000 cycles every 300
cycles on average and answers EXOKAY on half of its successful responses, and `make random` runs
seeds 101 to 110 and reduced seeds 301 to 340 with `--short`. `RANDOM_CASES` moves the case folder
out of `$BUILD_DIR`, so that two entries that share a build do not write over each other's cases.

The timing sweep is not committed either. `dv/tb/run_timing.sh POINTS SEED ...` copies the reduced
error, abort, deadline, ring and reset cases listed in `dv/tb/timing_variants.py` into
`$BUILD_DIR/timing_cases` with every `memlat` line set to each sweep point, and runs them once per
seed at reduced size.

| Point | Read and write latency means | AR, AW and W ready, R and B valid |
|---|---|---|
| `lat4` | 4 and 4 cycles | 70% and 80% |
| `lat20` | 20 and 20 cycles | 70% and 80% |
| `lat60` | 60 and 40 cycles | 70% and 80% |
| `press` | 20 and 20 cycles | 25% and 25% |
| `press0` | 0 and 0 cycles | 15% and 15% |

The top_timing_reduced entry of `make test` runs `lat4`, `lat60` and `press` on seed 1, and `make
random` all five points on seeds 1 to 4.

The script builds into `$BUILD_DIR/<size>` (default `build/tb`), runs the cases in parallel, prints
one PASS or FAIL line per case with the first errors of a failing case, and ends with
`N passed, N failed`. It exits non-zero when any case fails, when the build fails and when no
case is found. The log of each run is `$BUILD_DIR/<size>/run_<case>.log`.

| Variable | Default | Meaning |
|---|---|---|
| `BUILD_DIR` | `build/tb` | build and log folder |
| `SEED` | 1 | seed of every random choice and of the initial register state |
| `JOBS` | `nproc` | cases run in parallel |
| `CASE_TIMEOUT` | 300 | wall-clock seconds per case before the run is killed, multiplied by `TIMEOUT_SCALE` |
| `TIMEOUT_SCALE` | 8 / `nproc`, rounded up | factor on the case time-out for machines with fewer processors (`make test` sets it, and adds 1 with coverage) |
| `RTL_FILES` | `rtl/dl_<size>.f` | RTL file list |
| `CHECKERS` | `dv/tb/checkers/*.sv` | bound checker files compiled with the design |
| `PLUSARGS` | empty | plusargs added to every run, for example `+MEM_RD_LAT=20` |
| `STOP_ON_FAIL` | empty | when set, no further case starts once one has failed |
| `BUILD_JOBS` | `nproc` | Verilator build threads |
| `REUSE_BUILD` | empty | when set, the cases run on the finished build of the folder, which must have been made with the same options, and nothing is rebuilt |
| `COVERAGE` | empty | when set, the build adds line and user coverage and `dv/coverage/cover_points.sv`, and each run writes `cov_<case>.dat` |
| `OPT_FAST`, `OPT_GLOBAL` | `-O1` | C++ optimization of the model and of the Verilator runtime |

## Harness

| File | Content |
|---|---|
| `tb_top.sv` | clock (333 MHz), reset, `dl_top`, case runner, window monitor, watchdog |
| `axi_mem.sv` | sparse AXI4 memory with random latency, backpressure and error injection |
| `axil_host.sv` | AXI4-Lite write and read tasks with random channel skew and ready gaps |
| `tb_races.sv` | host actions timed against the block (strobes, aimed W1C writes, aborts at a job state), included in `tb_top.sv` |
| `axi_checker.sv` | protocol assertions, bound into `dl_top` |
| `checkers/` | assertions on internal streams, bound into the units |
| `tb_cases.py` | writes the directed `tb_*` case folders |
| `run_random.sh` | writes random-traffic cases for given seeds with `dv/model/mkrandom.py` into the build folder and runs them |
| `timing_variants.py`, `run_timing.sh` | copy the reduced error and abort cases into the build folder at other memory timings, and run them on given seeds |
| `perf_monitor.sv` | doorbell, first H read and completion times, channel beats and unit tile rates, and a pace probe with the busy, blocked and starved cycles of each handshake on the tile path and the times of every block's steps, bound into `dl_top` |
| `run_perf.sh` | writes the performance cases with `dv/model/mkperf.py`, runs them and calls `perf_report.py` |
| `perf_report.py` | reduces the `PERF` lines of the logs to one `figure` line per figure, with notes on where the cycles of a tile go |
| `sched_trace.sv` | scheduler trace, bound into `dl_jobq_sched` and `dl_jobq_cell` when added to `CHECKERS`, printing every pick with the credits and the credit lost at the cap, and each cell's job boundaries, under `+SCHED_TRACE` |
| `sched_trace.py` | sums up such a trace: pick order, picks made with a negative credit, the turn gaps of chosen cells and the credit lost at the cap |

A case passes when every host read matches, every expected byte matches, the memory falls quiet
after the last host action, every `reach` line has met its states, and no assertion, region or
window check has fired. Bytes in
`partial.hex` (outputs of killed jobs) may hold either the expected value or their initial value.

The memory draws each read burst's latency uniformly from 0 to twice the mean and each write
response's latency likewise, so the means are 300 and 100 cycles. Read beats of different IDs are
interleaved beat by beat and write responses return out of order. A burst that touches a beat
armed by `rderr` answers the error on that beat only, and the other beats of the burst carry their
data. A write burst that touches a beat armed by `wrerr` answers the error in its response and
leaves that beat unchanged.

The harness also watches the manager port as a whole:
* every byte written with its strobe set must lie in a `regions.txt` range
* every burst must lie inside the window of the cell that issued it (see below)
* no byte may be written twice between resets, except inside a completion ring (rings wrap)
* a completion record must not be written to an entry software has not consumed, that is an entry from the last
  CRING_CONS written by the host up to the records answered OKAY so far
* after a reset the block must stay off the port until a DRING_PROD register is written
* a descriptor read and a completion write are single beats, and a completion record sets the strobes
  of exactly one half of its beat
* a completion record with a non-zero status reports as REs done (C2) exactly `12 x symbols` for each
  tile of its job whose every LLR byte was stored by write bursts answered OKAY, and 0 for a
  descriptor that failed validation

On the register port, a handshake of any channel at an edge where `rst_n` is low fails the case.
The protocol checker expects the host to keep its valids low during reset, except while
`reset_requests` holds its requests through one, which the interface specification allows.

The issuing cell of a burst is found from its address. Reads inside a cell's descriptor ring
and writes inside its completion ring belong to that cell, with the ring placement taken from
the host's register writes. The harness decodes every descriptor from its read data and keeps
the padded extents of its buffers, so a data burst belongs to the cell whose fetched descriptor
covers it. A burst that belongs to no ring and no fetched descriptor fails, and so does a burst
outside its cell's window. A completion record closes its job (matched by cell and tag), and
the harness then fails on any later burst into that job's buffers, on a record issued while a
read or write of the job is still open, on a record with status 1 or 4 whose job read data, and
on a record with code 0x51 whose descriptor was read.
When buffers of open jobs overlap, their bursts are checked against those jobs' windows only.

The memory model is reset with the block, except in `reset_block`, where it keeps running and
must hold no open transaction when the reset starts.

## Host actions

| Action | Meaning |
|---|---|
| `write ADDR DATA` | register write, checks an OKAY response |
| `read ADDR VALUE MASK` | register read, compares the masked value |
| `poll ADDR VALUE MASK LIMIT` | reads every 16 cycles until the masked value matches, fails after LIMIT cycles |
| `write_read ADDR DATA OLD [DELAY]` | a write and a read of one register in flight together, the read presented DELAY cycles after the write; the read must return OLD when its RVALID rose no later than BVALID, and DATA otherwise |
| `wait N` | N cycles |
| `doorbell CELL PROD` | DRING_PROD write, PROD in decimal |
| `service CELL N` | takes N completions on interrupts, writing CRING_CONS and clearing IRQ_STATUS |
| `irq_timer CELL TIMER SLACK` | waits for `irq[CELL]` and checks that it rose TIMER to TIMER+SLACK cycles after the write response of the first completion record written after the action began |
| `rderr ADDR KIND`, `wrerr ADDR KIND` | arms the beat at ADDR with SLVERR (2) or DECERR (3), or disarms it with 0 |
| `rderr_burst BASE LIMIT NTH BEAT KIND` | the NTH read burst that starts inside BASE..LIMIT answers KIND on beat BEAT, or on its last beat when shorter; an arm that never fires fails the case |
| `memlat READ WRITE [READY VALID]` | new mean latencies, and optionally the ready and valid percentages of the memory |
| `stall CHANNELS N` | the memory takes no handshake on the named channels (`ar`, `aw`, `w`, `r`, `b`, separated by commas) for the next N cycles, while the script runs on |
| `pattern CHANNEL HIGH LOW` | from the next cycle the memory lets the channel (`ar`, `aw`, `w` ready or `r`, `b` valid) through for HIGH cycles and holds it off for LOW, over and over; LOW 0 ends the pattern |
| `first_wait CHANNEL N` | every AR or AW, or the first W beat of every burst (`ar`, `aw`, `w`), gets its ready only once it has been presented for N cycles (0 ends it) |
| `stalls GAP` | from now on the memory stalls one channel drawn at random for 1 to 1,000 cycles, on average every GAP cycles (0 stops it) |
| `exokay PERCENT` | from now on the memory answers EXOKAY in place of OKAY on that share of its read beats and write responses |
| `reset N` | block and memory reset for N cycles |
| `reset_block N` | block-only reset for N cycles with the memory running |
| `timeout N` | cycle watchdog |
| `write_strobe ADDR DATA STRB` | register write with the given `WSTRB` (hex), checks an OKAY response |
| `write_ignored ADDR DATA` | register write that the block must ignore, so the testbench keeps the ring placement it had |
| `doorbells GAP CELL PROD ...` | DRING_PROD writes with no channel skew and no ready gaps of the host, each of which must take effect at most GAP cycles after the one before |
| `w1c_race CELL BIT PROD OFFSET` | rings the doorbell and writes 1 to IRQ_STATUS[BIT] OFFSET cycles after the edge of the event that sets it (a ring error for bit 1 and a deadline miss for bit 2, both timed from the doorbell, the coalescing timer after the next completion for bit 0), then checks that the bit stays set unless the write came later; `calibrate` in place of OFFSET measures the event's delay from `irq` first |
| `abort_at CELL PROD GAP LIMIT INDEX:STATE ...` | waits until the descriptor at each ring INDEX is in its STATE, then writes CTRL.abort and at once a doorbell PROD that must take effect at most GAP cycles after the abort (PROD `-` writes no doorbell); STATE is `fetch_open` (its read issued, no data yet), `fetched`, `admitting` (some of its IQ requested), `draining` (every IQ byte requested, no completion), `started` (admitting or draining), `seen` (fetched at least), `open` (fetched, no completion), `written` (a write burst of the job issued), `unwritten` or `holding` (started, while dl_las holds an RE of any job at its input) |
| `reach NAME EVENT CELL:INDEX:STATE ...` | in the cycle EVENT is first seen, every job state must hold (STATE as for `abort_at`); EVENT is `rderr:CELL:INDEX` (first error read beat of the job), `wrerr:CELL:INDEX` (first failed write response), `iq:CELL:INDEX:TILE` (first IQ read of the tile), `fetched:CELL:INDEX`, `written:CELL:INDEX` (first write burst), `done:CELL:INDEX`, `park_beside` (the first RE of a job with no parked RE that enters a dl_las engine while another job has had an RE parked for 32 cycles), `hold_beside` (the same entry while the other job still has REs parked from a park in which one of its REs was held at the dl_las input with `8 x N_ENGINES` REs of the job parked) or `park_pair` (the first cycle in which two jobs or more have REs parked, more than `8 x N_ENGINES` together); the case fails when a state does not hold then or the event never comes |
| `park_progress LIMIT` | from now on, while a job has an RE parked for its budget, an RE of another job must not wait at the dl_las input for more than LIMIT cycles, not counting cycles in which dl_las holds an RE at its input or dl_soft holds off a search result |
| `hold BASE LIMIT` | the memory holds the read data and the write response of every burst that touches BASE..LIMIT until `release BASE` |
| `await_held BASE LIMIT [COUNT]` | waits until COUNT (default 1) transactions are held by the range at BASE, and fails after LIMIT cycles |
| `await_state CELL:INDEX:STATE LIMIT` | waits until the job at ring INDEX of CELL is in STATE (as for `abort_at`), and fails after LIMIT cycles |
| `await_delivered BASE LIMIT` | waits until every released read of the range at BASE has sent its last beat, and fails after LIMIT cycles |
| `release_spaced GAP FIRST SECOND` | releases two held write responses so that the block receives them GAP cycles apart, and fails when they arrive more than one cycle off |
| `freeze CELL INDEX` | from now on any write burst of the job at ring INDEX fails the case |
| `tiles_written CELL INDEX` | completion record INDEX must report REs done as a multiple of symbols*12 and no more tiles than have every LLR byte stored by write bursts that answered OKAY |
| `unwritten BASE LIMIT` | no byte of the range may have been written since reset |
| `identical A B LENGTH` | the two memory ranges must hold the same bytes |
| `write_read_other WADDR DATA RADDR OLD NEW DELAY` | as `write_read`, with the read of RADDR, which must return OLD when its RVALID rose no later than BVALID and NEW otherwise |
| `write_apart ADDR DATA OLD LEAD` | one write whose AW leads its W by LEAD cycles (W first when negative); from 8 cycles apart a read of ADDR is made before the second half is presented and must return OLD, and BVALID must not rise before both handshakes |
| `write_held ADDR FIRST SECOND HOLD` | writes FIRST and holds BREADY low for HOLD cycles after BVALID; a read during the hold must return FIRST, the write of SECOND presented during the hold must not be taken before the response, and a read once it is taken must return FIRST until the second BVALID |
| `read_held ADDR OLD NEW HOLD` | reads ADDR and holds RREADY low for HOLD cycles after RVALID while ADDR is written with NEW; the held data must be OLD, a second read presented meanwhile must not be taken before it, and that read must return NEW |
| `reset_requests KIND N WADDR DATA RADDR VALUE` | a reset of N cycles (`reset` with the memory, `block` without) with a write of WADDR and a read of RADDR presented from its first edge and held; neither may be taken before the reset ends, the write must be answered OKAY and the read must return VALUE |
| `reset_held KIND N ADDR DATA LATER` | a write and a read of ADDR left waiting for BREADY and RREADY when a reset of N cycles starts; neither response may come back in the 32 cycles after it, and a write of LATER then reads back |
| `reset_half KIND N HALF ADDR DATA` | presents the address (`aw`) or the data (`w`) of a write alone for up to 12 cycles, then a reset of N cycles in which the host drops it; no write response may follow in the 32 cycles after the reset |
| `irq_follow CELL ADDR DATA OLD NEW` | writes ADDR (IRQ_ENABLE or IRQ_STATUS); `irq[CELL]` must be OLD as sampled at the edge after the write took effect and NEW from the next edge on |
| `write_read_summary` | the `write_read` pairs so far must include a read whose RVALID rose before BVALID, one at the same edge and one after |
| `c3_deadline CELL FIRST LAST DELTA` | writes DEADLINE with the commonest age (C3) of the cell's completion records FIRST to LAST, the smallest of equally common ones, plus DELTA |
| `deadline_check CELL INDEX` | completion record INDEX must carry the miss flag C0[24] exactly when its age (C3) is above the DEADLINE last written by `c3_deadline` |
| `deadline_summary CELL` | the checked records must include one issued in the cycle its deadline was reached and one issued a cycle later, and CNT_DLMISS must equal the number of flagged records |
| `first_reads CELL LIMIT` | after a doorbell, the cell's first H read must be issued within LIMIT cycles |
| `write_at_beat BASE OFFSET ADDR DATA` | waits for a read held by the range at BASE, releases it ahead of every other read and applies the register write of DATA to ADDR exactly OFFSET edges after the edge at which its first beat is taken; a write that misses its edge fails the case |
| `fetch_gap CELL INDEX` | waits for the read of descriptor INDEX presented after the beat of the last `write_at_beat`; the edges from that beat to the read must be the same at every `fetch_gap` of the case |
| `fetched_by_write CELL INDEX` | as `fetch_gap`, and the read must have been presented no later than the last `write_at_beat` write |
| `w_pace start`, `w_pace BURST OPEN` | starts the W pace of LLR and SINR bursts, or checks it: the beats per 1,000 cycles from the first to the last beat of each burst must be at least BURST, and per 1,000 cycles in which such a burst has its AW taken and beats left at least OPEN |
| `read_after_write WADDR DATA RADDR VALUE DELAY` | writes DATA to WADDR and reads RADDR with its data sampled exactly DELAY edges after the edge at which the write took effect (0 is the same edge, which returns the old value); the read must return VALUE |
| `c3_bound CELL RECORD DOORBELL` | the age (C3) of completion record RECORD must be at most the edges from the DOORBELL-th DRING_PROD write of the cell (from 1) to the record's AW, both counted since reset, so the case must keep its ring sizes |
| `record_age CELL RECORD MIN MAX` | completion record RECORD must report an age (C3) of MIN to MAX cycles |
| `event_gap FROM TO LIMIT` | waits for two port events of jobs and keeps the cycles from the first to the second as the gap of `abort_after`; an event is `iq:CELL:INDEX:TILE`, `written:CELL:INDEX`, `rderr:CELL:INDEX` or `wrerr:CELL:INDEX` as for `reach`, and one not seen within LIMIT cycles fails the case |
| `abort_after CELL EVENT OFFSET LIMIT` | waits for EVENT (as for `event_gap`) and starts a CTRL.abort write of CELL the gap plus OFFSET cycles after it, with the host's fixed timing, so that successive values of OFFSET move the abort by one cycle |
| `kill_latency N` | for the aborts that follow, a burst of a killed job presented more than N cycles after the abort write took effect fails the case, in place of 18 |

`park_beside`, `hold_beside`, `park_pair` and `park_progress` read the park probes of dl_las that the interface
specification names (Job execution, Search and budget). `run_tests.sh` compiles them in, with
`DL_LAS_PARK_PROBES`, only when the RTL's `dl_las.v` declares `park_valid`. In a build without them
these actions fail the case.

Every CTRL write with the abort bit, whether from `abort_at` or a plain `write`, also checks the
kill latency of *Delos-MIMO interface*, section Abort: a read or write burst of any job of the cell that was
open at the write and is presented on the manager port more than 18 cycles (`KILL_LATENCY` in
`tb_races.sv`) after the write took effect fails the case. A burst counts from the cycle its
ARVALID or AWVALID was first seen, not from its handshake. A `kill_latency` line sets a tighter bound for the
aborts after it.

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
| `+MEM_STALL_GAP=<n>` | 0 | mean cycles between random stalls of one channel for 1 to 1,000 cycles, 0 for none |
| `+MEM_EXOKAY_PCT=<n>` | 0 | percentage of successful read beats and write responses answered EXOKAY |
| `+MEM_RDERR_NTH=<n>` | off | the n-th read burst answers an error on its first beat |
| `+MEM_RDERR_KIND=<2 or 3>` | 2 | SLVERR or DECERR for `MEM_RDERR_NTH` |
| `+HOST_READY_PCT=<n>` | 80 | percentage of cycles with BREADY and RREADY |
| `+TRACE_AXI` | off | print every handshake on both ports |
| `+SCHED_TRACE` | off | print the scheduler trace of `sched_trace.sv`, when that file is compiled in |

## Performance cases

`dv/tb/run_perf.sh short|full [CASE ...]` writes the cases into `$BUILD_DIR/cases_<scale>` (default
`build/perf`) and runs them against the testbench build in `TB_BUILD` (default `$BUILD_DIR/tb`). A
performance case folder also holds `perf.txt`, which names the completion rings, the H buffers, the
cells whose doorbells are latency samples and the figures to compute, and may hold `plusargs.txt`.
The monitor stays silent in a case without `perf.txt`. Three host actions serve these cases:

| Action | Meaning |
|---|---|
| `sample PERIOD COUNT` | read CNT_CYCLES and CNT_ITERS of every cell every PERIOD cycles, COUNT times |
| `counters` | read the five counters of every cell once |
| `same A B LENGTH` | count the bytes that differ between two memory ranges |

The scheduler trace of a sharing case is taken on a build of its own, for example:

    CHECKERS="$(ls $PWD/dv/tb/checkers/*.sv) $PWD/dv/tb/sched_trace.sv" PLUSARGS=+SCHED_TRACE \
      BUILD_DIR=build/trace bash dv/tb/run_perf.sh full sharing_equal
    python3 dv/tb/sched_trace.py build/trace/tb/full/run_sharing_equal.log

## Formal proofs

`make formal` runs `dv/formal/run_formal.sh`, which runs every SymbiYosys proof under `dv/formal/`
(as many at a time as `JOBS`, default `nproc`) and ends with `N passed, N failed`. A proof
passes only when SymbiYosys reports PASS. A missing tool fails the target. A failed, undecided or erroneous proof and a time-out (`PROOF_TIMEOUT`, 1,800 seconds, or the proof's own in the table at the top of `run_formal.sh`)
fail it as well, unless the proof is listed in `dv/known_failures.txt` as `formal/<proof>` and
the waive lines of the listing match its verdict line and every `failed assertion` and `ERROR` line
of its log. Such a proof still counts as failed but lets the target pass. A listing that waives
only `FAIL <proof> \(FAIL, .*` does not cover a time-out or an error of the same proof. Logs and traces go to
`$BUILD_DIR/<proof>` (default `build/formal`), and `dv/formal/run_formal.sh dl_dma_cut` runs one
proof.

Each folder holds a `.sby` file and a wrapper `<module>_formal.sv` that instantiates the module at a
small size. Yosys reads the files with `read_slang`, and the SymbiYosys flow takes immediate
assumptions and clocked `assert property` statements of one expression only, so we write every
property that way. The wrapper holds reset in the first cycle and releases it for good, drives
the inputs freely under `assume` statements that follow the handshake rules of the ports, and
keeps its own shadow of what the outputs must show. Values that must stay fixed for a run (a
tracked job, two tracked FIFO entries, a window) are wrapper inputs assumed equal to their value
of the previous cycle.

`dl_las_pool_retime` holds a miter in place of a wrapper. It runs the pool against
`dl_las_pool_ref.v`, a copy of the pool from before its query was registered, which is kept
in that folder only and answers for the dl_las input register in the same cycle. The miter
models that register, so both pools are asked about the same RE, and asserts that every output
matches, with the state the two pools share held equal as the induction's helpers.

| Proof | Size | Engine | Mode, depth |
|---|---|---|---|
| `dl_soft_fifo` | WIDTH 6, DEPTH 4, job in bits 5:2, two tracked entries | bitwuzla | k-induction, 8 |
| `dl_las_pool` | N_ENGINES 1, one job slot, BUDGET_W 8, one tracked job | bitwuzla | k-induction, 2 |
| `dl_las_pool_retime` | N_ENGINES 1 and 4 side by side, 16 job slots, 32-bit budgets | bitwuzla | k-induction, 2 |
| `dl_las_pool_slots` | the `dl_las_pool` wrapper with N_JOBS 2 and BUDGET_W 8 | bitwuzla | k-induction, 2 |
| `dl_dma_cut` | TAG_W 2, a queue of four commands | bitwuzla | k-induction, 5 |
| `dl_dma_rd` | as built (32 commands, 16 IDs), one window slice per 64 KiB region | bitwuzla | bounded, 12 cycles after reset |
| `dl_dma_wr` | as built (16 commands, 8 IDs), one window slice per 64 KiB region | bitwuzla | bounded, 12 cycles after reset |
| `dl_dma_rd_bursts`, `dl_dma_wr_bursts` | the `dl_dma_rd` and `dl_dma_wr` wrappers without `a_data_route` and `a_w_order` | bitwuzla | k-induction, 4 |
| `dl_cmpl` | as built (8 cells), one tracked cell, one ring base and size for every cell | bitwuzla | k-induction, 6 |
| `dl_tile_turns` | N_LAYERS 1 (the table is 8 turns and 336 groups as built), stage RAMs without storage | bitwuzla | k-induction, 3 |
| `dl_tile_staging` | as `dl_tile_turns`, built with `STAGING` defined | yices | bounded, 6 cycles after reset |
| `dl_jobq_cell` | one cell with `dl_jobq_admit`, its index free and fixed for the run | bitwuzla | k-induction, 4 |
| `dl_chan_slots` | N_STREAMS 4, N_LAYERS 4, CHAN_MACS 4, eight slots as built | bitwuzla | k-induction, 4 |
| `dl_soft_slot` | N_LAYERS 2, queue of 8 as built, one tracked slot and last RE | bitwuzla | k-induction, 4 |
| `dl_jobq_sched` | as built (8 cells), N_ENGINES 1, one tracked cell | bitwuzla | k-induction, 8 |
| `dl_las_ctx` | one engine, N_LAYERS 2, SIDE_W 2, 16 contexts, tree candidate and cost cut | bitwuzla | k-induction, 4 |

The ID, shape and window properties of the two DMA engines and the write status job are also
proved by k-induction, with helpers on every cutter stage, the ID table and the command table. The
data route and the W order need helpers on the read ID table and the W queue that are not written
yet, so the full proofs are bounded at 12 cycles after reset. There
the first burst can leave about five cycles after reset, so only a handful of bursts are covered.
The bound on outstanding transactions rests on the ID property (every new burst takes a free ID
below 16 or 8), which the induction proofs show for every reachable state.

The properties are written from the ports. Induction also needs helper invariants on the
module's own registers (the `h_` assertions: where a tracked entry sits in the FIFO, the pool
counters of the tracked job, the contents of each cutter stage). They name internal registers, so
a change to those registers needs the helpers updated, while the port properties stay as they
are. The `dl_las_ctx` proof also follows the engine's own insert and emit to know which context
holds the tracked RE, because no port shows it, and its script makes the comparator tree's
candidate and cost Yosys cut points, so every pass may or may not move. Each port property also
runs in simulation as concurrent SVA in a bound checker: `dl_soft_fifo_checker.sv`,
`dl_dma_cut_checker.sv`, the pool checker in `dl_las_checker.sv`, `dl_cmpl_checker.sv`,
`dl_turns_checker.sv`, the cell checker and the urgent-turn bound in `dl_jobq_checker.sv`, the
held slots in `dl_chan_checker.sv`, the slot release in `dl_soft_checker.sv` and the contexts in
`dl_ctx_checker.sv`.

The two dl_tile_turns proofs share one wrapper. The staging property is a separate, bounded proof
because its induction did not finish, while the ring proof closes in seconds without it.
