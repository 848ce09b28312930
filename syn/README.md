# Synthesis and timing on ASAP7

The design is synthesized with the stock OpenROAD flow scripts in `$FLOW_HOME` on the ASAP7 platform, from one configuration (`syn/asap7/config.mk`) and one set of constraints (`syn/asap7/constraints.sdc`). The unit runs read the RTL through Yosys's slang front end and the full-size run through its Verilog front end, because that one derives one module per parameter set where slang gives every instance a module of its own. Both replace the RAM wrappers by the macro-mapped views in `syn/asap7/`. OpenSTA then times the netlist at the slow corner (WC) with `syn/sta.tcl`.

## Targets

| Target | Design | Typical run time |
|---|---|---|
| `make synth` | full-size `dl_top`, one Yosys run per unique module, one OpenSTA run per module, then the top with its units as timing models | 31.5 minutes from scratch with `SYN_JOBS=2` |
| `make synth-module SYN_MODULE=dl_soft_coord` | one module of the full-size build and everything below it, mapped and timed as in `make synth` | minutes to hours |
| `make synth-unit UNIT=dl_las_engine PARAMS="N_LAYERS 4 N_LANES 8"` | one module through the OpenROAD flow, with top-level parameter overrides | 1 minute to over an hour |

`make synth` is not part of CI. `SYN_JOBS` sets how many Yosys or OpenSTA runs go in parallel, by default the processor count or one run per 3 GB of memory (`SYN_JOB_KB`), whichever is smaller, and `SYN_TOP` picks another top for a quick trial of the same flow (for example `SYN_TOP=dl_dma`, about 4 minutes). `SYN_MEM_KB` caps the virtual memory of each Yosys run, and `SYN_SKIP` holds name patterns of modules that are not to be mapped (`SYN_SKIP=dl_chan_coef%`). `PARAMS` of `synth-unit` takes name and value pairs, and `SYN_CORES` (default 3) sets the flow's core count.

`make synth` fails when a module is skipped or cannot be mapped, when any timing run cannot write its report, and when the slack of any run is negative. The reports of everything that could be timed are still written, and `make -k synth` goes on past a failed module to time the rest.

## Full-size build

A flat run of `dl_top` would map over three million cells in one ABC call, most of them copies: 4 engines of 32 search lanes, 16 soft-bit units and 256 complex MACs in `dl_mf_array`. The whole netlist does not fit OpenSTA on a shared machine either, because timing `dl_mf_array` alone (2.8 million cells) grew past 5.8 GB. We therefore map every module once per parameter set, time it once on its own netlist, and hand its parent an extracted timing model in its place.

1. `syn/hier/elab.tcl` elaborates `dl_top` with the Yosys Verilog frontend, which derives one module per unique parameter set. Each derived module is renamed to its base name plus the parameter values (`dl_dma_cut_TAG_W4`) or the first eight digits of the frontend's parameter hash (`dl_las_lane_6fa9e51b`). `modules.txt` lists the modules with the largest first, counting a multiplier as 100 cells, and `hierarchy.txt` gives the modules that each one instances.
2. `syn/hier/unit.tcl` maps each module with the modules below it as black boxes, with the same steps and ABC script as the OpenROAD flow's synthesis (`-noabc` coarse synthesis, Kogge-Stone adders, `dfflibmap`, `abc_speed` at 3,000 ps). Two steps are added. A few rounds of `opt -full`, `wreduce` and `peepopt` run first, because a part-select at a computed index (`lambda[sum_col_reg*LAMBDA_W+:LAMBDA_W]` in `dl_chan_dotsum`) otherwise reaches techmap as a shifter over the whole vector with a 32-bit shift. A memory above 4,096 bits outside the RAM wrappers stops the run, as it does in the OpenROAD flow, unless it can only be built from flops. That is the case for an array with at least one read port per word, which is read in parallel.
3. `syn/hier/model.tcl` times every module below the top on its own netlist, with its submodules replaced by their models, and writes the module's own model (OpenSTA `write_timing_model`).
4. `syn/hier/sta.tcl` times `dl_top` with its units as models under `constraints.sdc`, and gathers the figures of each unit.
5. The module netlists are joined into `netlist.v`, and `syn/hier/cells.py` counts the cells of every unit including its submodules and the RAM macros by shape, from the statistics that each module run writes.

Optimization stops at module boundaries, so constant or unused ports of a repeated module are not trimmed per instance.

Every step is a file target, so a run that was stopped resumes with what is missing. Elaboration runs again after any RTL change, but each module netlist depends only on `rtlil/<module>.il`, the module's elaborated text, which is rewritten only when that text changes. The text is written with private names numbered per module and without source attributes, because the frontend's name counter runs over the whole design and the attributes carry line numbers. For example, after a change to one expression of `dl_dma_cut.v` and a blank line added to `dl_regs.v`, only `dl_dma_cut_TAG_W4` and `dl_dma_cut_TAG_W5` had new text. A module's timing run and every run above it then follow from the changed netlist. A change to `unit.tcl` takes effect once the netlists in `modules/` are removed.

### What each run covers

| Run | Paths timed | Constraints |
|---|---|---|
| Module run, `timing/<module>/` | from the flops, RAM macros and submodule model outputs of the module to its flops, RAM macros and submodule model inputs | `clk` only, ports left free |
| Top run, `sta/` | every path of the top netlist, between top-level ports, the top's own flops and the pins of the unit models | `constraints.sdc` |

Each register-to-register or macro path is therefore timed once, in the run of the lowest module that holds both of its ends. A path from an input port of a module into its logic is timed in the parent's run, through the setup and hold margins of the module's model.

The port budgets of `constraints.sdc` therefore apply in `make synth` only at the ports of `dl_top`. A path between two units is timed through both unit models against the whole period, so its slack is what is left after the logic on both sides, with ideal clocks and no wire. The budget of each side of a unit edge is checked by the layout's synthesis (`make pnr-synth`, Partition).

A model keeps, for each port:

| Port | Kept | Lost |
|---|---|---|
| Input | setup and hold margin to `clk`, the worst over every flop, macro and submodule input the port reaches, as one value | the margin's dependence on the input slew, because the model is built with an ideal edge at the port |
| Output | delay from `clk`, the latest path only, as a table over the load | the earliest path, so a hold check in the parent sees the latest delay and is optimistic |
| Input to output | the largest delay of a path through the module without a flop, as a table over the load | the smallest delay, as above |
| Every port | its pin capacitance | |

Paths wholly inside the module are not in the model at all, because its own run times them. A parent's report ends at the model pin, so the endpoint inside the module is found in the module's own reports.

The figures agree closely with a flat run. On `dl_dma` (49,466 cells) the flat netlist with `syn/sta.tcl` gives a setup WNS of +963.3 ps and a hold WNS of +62.2 ps, and the bottom-up flow gives +970.4 ps and +62.0 ps. The 7 ps are the slew of the port driver, which the model margins do not see.

### Per-unit figures

A unit is an instance of the top. Its setup figure is the lesser of two slacks. The first is the worst setup slack of the module runs in its subtree, and a module that appears in several places gives the same figure to every instance. The second is the worst path of the top run that ends at an input pin of the unit model, whether it starts at a top-level port, in the top or in another unit. The hold figure is formed the same way. The worst path between units is the worst path of the top run from the `clk` pin of one unit model to an input pin of another.

### Results

Results go to `$(BUILD)/synth/dl_top/`:

| File | Contents |
|---|---|
| `modules/<module>.v`, `.log`, `.stat` | netlist, Yosys log and cell statistics of each module |
| `rtlil/<module>.il` | elaborated text of each module, which the netlist depends on |
| `timing/<module>/summary.txt` | setup and hold WNS of the module run, with the start and end of each worst path |
| `timing/<module>/setup.rpt`, `hold.rpt` | the worst setup and hold path of the module run |
| `timing/<module>/setup_violations.rpt`, `hold_violations.rpt` | every endpoint with negative slack |
| `timing/<module>/model.lib` | the extracted timing model |
| `cells.txt` | cells of the top and of each unit including submodules, RAM macros by shape |
| `sta/summary.txt` | design-wide setup and hold WNS, the worst path between units, and one line per unit with its cells, setup and hold figures and where they come from |
| `sta/setup.rpt`, `hold.rpt`, `setup_violations.rpt`, `hold_violations.rpt` | the same reports for the top run |
| `sta/between_units.rpt` | the worst path into each unit from another unit |
| `sta/reset.rpt` | worst path from `rst_n` |

## Full-size status

`make synth` finishes with its top run, and the full-size design meets timing before placement at WC. The last run, `make synth BUILD=... SYN_JOBS=2` on the RTL of this version from scratch, beside layout runs on the same 8-core machine, gives a worst setup slack of +201.2 ps at the ports of `dl_top` (from `m_axi_arready` into `dl_dma`), +367.3 ps inside `dl_chan_layer`, a worst hold slack of +46.2 ps, +1,515.0 ps for the worst path between units (from `u_las/mre_ready` into `u_mf`) and -2,011.3 ps on the reset net before it is cut. The design maps to 10,027,295 cells.

| Unit | Cells | Worst setup (ps) | From | Worst hold (ps) |
|---|---|---|---|---|
| `dl_regs` | 20,727 | +477.0 | top run, into the unit's inputs | +71.6 |
| `dl_jobq` | 195,805 | +1,102.5 | `dl_jobq_check`, from `desc_reg` into `tile_llr_bytes` | +99.2 |
| `dl_dma` | 50,084 | +198.9 | top run, from `m_axi_arready` | +63.3 |
| `dl_tile` | 186,823 | +568.8 | top run, into the unit's inputs | +47.8 |
| `dl_chan` | 2,052,173 | +106.2 | `dl_chan_layer` | +71.5 |
| `dl_mf` | 5,606,057 | +549.2 | `dl_mf`, `gd_ctx_reg` into the G d0 operand of `dl_mf_z0` | +48.1 |
| `dl_las` | 1,348,825 | +886.0 | `dl_las_engine`, from `rr_reg` into `pipe_valid_reg` | +47.9 |
| `dl_soft` | 632,982 | +1,418.4 | `dl_soft_coord`, from `scale_m6_reg` into `scaled_reg` | +47.3 |
| `dl_cmpl` | 11,869 | +648.7 | top run, into the unit's inputs | +104.5 |

The top run applies the port budgets only at the ports of `dl_top` (What each run covers), so the figures of `dl_regs`, `dl_dma` and `dl_cmpl` come from those ports and carry the full 2,100 ps of their maximum delays. A path between two units keeps the whole period there.

The module figures below were measured by `make synth-module` runs before the last stage and are kept for the paths they name.

| Unit | Worst setup inside (ps) | Where | Worst hold inside (ps) |
|---|---|---|---|
| `dl_tile` | +1,207.7 | `dl_tile`, from the `dl_tile_turns` model output `tail_ntiles` into the `dl_tile_drain` model | +47.8 |
| `dl_las` | +876.5 | `dl_las_engine`, from `rr_reg` into `pipe_valid_reg` | +47.9 |
| `dl_soft` | +1,040.0 | `dl_soft`, into a `dl_soft_coord` model input | +47.3 |
| `dl_dma` | +1,801.5 | `dl_dma_wr`, into `cmd_err_end_reg` | +98.8 |
| `dl_cmpl` | +2,114.8 | `dl_cmpl` | +103.1 |
| `dl_regs` | +2,011.8 | `dl_regs` | +95.6 |

### Address copies

Before placement, `dl_tile` had three negative paths: -4,233.7 ps in `dl_tile_turns`, -3,703.8 ps in `dl_tile` and -641.8 ps in `dl_tile_iq`. Each ended on one unbuffered net of a staging or IQ-store address or enable that reached 96 or 384 RAM macros (240 fF per staging bank), while the logic before it fitted the period. Because the module runs see the macros as pins with no wire load, such a net shows up as one slow gate output. We therefore register a copy of the address and enables per RAM, one cycle ahead, so each flop drives a bounded number of macros:

| Store | Copies | Macros per copy |
|---|---|---|
| `dl_tile_turns` staging, write and read | one per bank, 8 | 48 |
| `dl_tile_iq` IQ store, now one RAM per slot, write and read | one per slot, 4 | 24 |
| `dl_las_engine` state A, state B and side data | one per RAM | 28, 28 and 13 |

A staging address copy now drives 240.5 fF with 489.1 ps from clock to output and +2,460.9 ps of slack into the RAM model. Copies that load in the same cycles carry `keep` on their `always` block, because Yosys merges flops with equal inputs. The worst path of `dl_tile_turns` now runs from `fill1_re_reg` through the group arithmetic into `bank_wr_group_reg`. In `dl_las_engine` the worst path went from +99.9 ps to +555.3 ps with the copies alone, because Yosys merged the round-robin counter `rr_reg` into its copy `state_a_rd_ctx_reg`, which has the same input, so one flop still drove the context muxes as well as the state A read address. With `keep` on the counter as well, the two stay apart (four `rr_reg` and four `state_a_rd_ctx_reg` flops in the netlist of `make synth-module SYN_MODULE=dl_las_engine_d3a699d2`), and the worst path, from `rr_reg` into `pipe_valid_reg`, has +876.5 ps.

Every module run that finished:

| Module | Instances | Cells | Setup WNS (ps) | Hold WNS (ps) |
|---|---|---|---|---|
| `dl_tile_pack_N_LAYERS16` | 1 | 58,452 | +2,255.1 | +97.0 |
| `dl_las_engine_d3a699d2` | 4 | 54,505 | +876.5 | +47.9 |
| `dl_soft_coord` | 16 | 36,318 | +1,199.1 | +73.8 |
| `dl_las_e3fb1084` | 1 | 32,075 | +996.9 | +67.2 |
| `dl_dma_rd` | 1 | 27,040 | +1,989.0 | +99.3 |
| `dl_las_pool_ac711e4a` | 1 | 25,381 | +1,056.6 | +111.1 |
| `dl_tile_turns_N_LAYERS16` | 1 | 24,957 | +1,694.9 | +47.8 |
| `dl_tile_iq` | 1 | 21,649 | +2,255.7 | +77.6 |
| `dl_regs_e3db6885` | 1 | 21,161 | +2,011.8 | +95.6 |
| `dl_cmpl` | 1 | 17,427 | +2,114.8 | +103.1 |
| `dl_dma_wr` | 1 | 16,322 | +1,801.5 | +98.8 |
| `dl_soft_31d5cc7b` | 1 | 16,151 | +1,040.0 | +47.3 |
| `dl_las_queue_4a4d5ba2` | 5 | 16,126 | +2,520.0 | +104.0 |
| `dl_las_tree_72650faf` | 4 | 11,333 | +2,353.5 | +101.5 |
| `dl_soft_fifo_58374225` | 1 | 9,825 | +2,133.0 | +104.0 |
| `dl_jobq_cell` | 8 | 9,436 | +1,787.1 | +95.6 |
| `dl_jobq_sched_b6521219` | 1 | 9,277 | +1,559.2 | +99.2 |
| `dl_jobq_check_858bdba1` | 1 | 9,194 | +1,102.5 | +101.4 |
| `dl_ram_1r1w_088c145f` | 8 | 7,010 | +2,634.5 | +107.7 |
| `dl_las_lane_6fa9e51b` | 128 | 6,486 | +1,676.5 | +73.8 |
| `dl_jobq_admit` | 8 | 4,569 | +1,783.0 | +104.1 |
| `dl_ram_1r1w_b303eeaf` | 8 | 4,052 | +2,710.0 | +101.8 |
| `dl_tile_drain` | 1 | 3,700 | +1,997.2 | +101.1 |
| `dl_ram_1r1w_d2c18005` | 1 | 3,605 | +2,713.8 | +101.8 |
| `dl_ram_1r1w_189569ee` | 1 | 3,524 | +2,639.8 | +105.4 |
| `dl_ram_1r1w_e7891100` | 4 | 3,516 | +2,636.5 | +107.7 |
| `dl_ram_1r1w_33220925` | 1 | 3,432 | +2,713.9 | +101.8 |
| `dl_ram_1r1w_6ff831aa` | 4 | 2,489 | +2,710.0 | +101.8 |
| `dl_ram_1r1w_8f8bde27` | 4 | 2,339 | +2,710.0 | +101.8 |
| `dl_ram_1r1w_4d803456` | 4 | 1,924 | +2,710.0 | +101.8 |
| `dl_dma_cut_TAG_W4` | 1 | 1,794 | +2,297.7 | +99.4 |
| `dl_dma_cut_TAG_W5` | 3 | 1,723 | +2,241.1 | +103.2 |
| `dl_ram_1r1w_581a0d3f` | 1 | 831 | +2,710.0 | +101.8 |
| `dl_dma_pick_750c469a` | 1 | 78 | none | none |
| `dl_dma` | 1 | 52 | +2,003.7 | +194.9 |
| `dl_dma_pick_e1a65020` | 2 | 35 | none | none |
| `dl_dma_pick_0d85ebcb` | 1 | 17 | none | none |
| `dl_tile_N_LAYERS16` | 1 | 17 | +1,207.7 | +124.7 |

The scheduler was changed after that run, so that cells still owed a turn go first, ranked by credit less a lead per weight (*Delos-MIMO interface*, section Scheduling and sharing). `make synth-module SYN_MODULE=dl_jobq_sched_04442ec1 SYN_JOBS=1` maps it to 11,871 cells with +1,134.5 ps of setup slack (from `t2_valid_reg` into a credit register) and +99.5 ps of hold slack.

Cells are those of the module itself, without its submodules. A module without flops (`dl_dma_pick`) has no path of its own and reports none. The rest is held up as follows:

| Module | Reason |
|---|---|
| `dl_chan` and its submodules | measured one module at a time after the split into lane modules, see below |
| `dl_jobq` | the unit module itself has not been timed, only its submodules |

### dl_mf

`dl_mf` maps now. It used to stop the flow on its context arrays, while `dl_mf_gd` and `dl_mf_result` each formed a whole matrix in one module, so `dl_mf_gd` passed 4 GB in techmap and `dl_mf_result` had not finished mapping after 45 minutes. The MAC array, G d0 and the per-layer results are now rows and layers that are mapped once (*Delos-MIMO microarchitecture*, section Pipeline and rates). The arrays of `dl_mf` above 4,096 bits at full size went as follows:

| Array | Bits | Now |
|---|---|---|
| `ctx_acc_re_reg`, `ctx_acc_im_reg` | 8 x 768 each | one accumulator of 2 x 768 bits in flops, because only one RE takes beats at a time and its results leave the array in order |
| `ctx_c_reg` | 8 x 992 | `dl_ram_1r1w` (`u_ctx_c`), read one cycle before G d0 leaves `dl_mf_gd` |
| `ctx_gtx_reg` | 8 x 1,088 | `dl_ram_1r1w` (`u_ctx_gtx`), read with c |
| `ctx_z_reg` | 8 x 1,088 | `dl_ram_1r1w` (`u_ctx_z`), whose read word is the `mre_z` register |

`ctx_ct_reg` and `ctx_x_reg` (8 x 512 bits each) and `ctx_d_reg` (8 x 160) stay in flops, because they are not above 4,096 bits. The bank arrays are at most 4 x 128 bits. The three new RAMs take 70 `fakeregfile_32x46` macros (22 + 24 + 24). The A and G coefficient RAMs no longer carry the row shifts, which `dl_mf` keeps in its bank registers, and stay in flops as before.

`dl_mf` and every module below it were mapped and timed with `make synth-module SYN_MODULE=<module> SYN_JOBS=1 SYN_MEM_KB=6000000`, one module after another from the bottom up, on a machine shared with other simulation and synthesis runs. Wall time and peak memory are those of `/usr/bin/time -v` around each call, so they include the module's timing run, and for `dl_sum_tree_801bf78a` a new elaboration of `dl_top` (2.5 minutes, 439 MB).

| Module | Instances | Cells | Setup WNS (ps) | Hold WNS (ps) | Wall time | Peak memory |
|---|---|---|---|---|---|---|
| `dl_mf_2b037cf6` | 1 | 98,224 | +640.3 | +71.5 | 10 min 59 s | 822 MB |
| `dl_mf_gd_row_3151fb7c` | 16 | 69,976 | +1,496.4 | +103.6 | 15 min 46 s | 401 MB |
| `dl_ram_1r1w_71467389` (H, 8 x 512) | 16 | 21,548 | +2,748.6 | +103.9 | 2 min 18 s | 222 MB |
| `dl_mf_result_layer_SUM_W48` | 16 | 18,522 | none | none | 7 min 50 s | 245 MB |
| `dl_ram_1r1w_8b718c6b` (G, 4 x 768) | 32 | 15,539 | +2,779.0 | +104.0 | 1 min 31 s | 219 MB |
| `dl_mf_mac_46e644d9` | 256 | 10,844 | +1,456.3 | +115.4 | 6 min 38 s | 219 MB |
| `dl_ram_1r1w_e3841b3c` (A, 4 x 512) | 16 | 10,363 | +2,779.0 | +104.0 | 1 min 39 s | 219 MB |
| `dl_sum_tree_801bf78a` | 16 | 7,917 | +1,799.2 | +112.0 | 7 min 13 s | 439 MB |
| `dl_sum_tree_2434ca99` | 16 | 5,136 | +1,928.6 | +112.8 | 2 min 32 s | 218 MB |
| `dl_ram_1r1w_4d5a9d09` (G_T x_T and z0) | 2 | 3,533 | +2,693.3 | +101.8 | 52 s | 218 MB |
| `dl_ram_1r1w_5b73a5a3` (c) | 1 | 3,222 | +2,713.8 | +101.8 | 47 s | 218 MB |
| `dl_mf_row_df80f914` | 16 | 2,356 | +1,456.9 | +81.6 | 38 s | 218 MB |
| `dl_mf_array_941bd486` | 1 | 80 | +2,854.3 | +73.8 | 9 min 13 s | 300 MB |
| `dl_mf_gd_080bc4ee` | 1 | 42 | +2,854.3 | +73.8 | 30 s | 218 MB |

The widths of the dl_mf files are now named. Against the RTL before, the elaborated text (`rtlil/`) of every dl_mf module is the same apart from function result names, which carry source line numbers, and the name of `dl_mf_gd`, now `dl_mf_gd_c488b681` for its `SUM_W` parameter. The figures above therefore stand and were not measured again.

The Yosys run of `dl_mf` took 8 min 21 s and 392 MB, and the rest of its wall time and memory went to its timing run. Its worst setup path runs from the context pointer of G d0 through the read of d0 into `dl_mf_gd`, where the last gate (`AO21x1`, 442 ps) drives d0 into the 16 rows unbuffered. `dl_mf_result_layer` had no flops then, so its paths were timed in `dl_mf`. A wrapper that held the 16 layers had no flops either, and its timing run was stopped after 12 minutes of extracting a model through them, so `dl_mf` instances the layers itself. Most of the wall time of `dl_mf_array` is spent extracting its timing model through the 16 row models. The worst path of `dl_mf_row` runs from its copy of a column operand into a MAC and leaves 1,456.9 ps. A `report_checks` query on the netlist of `dl_mf` gave the paths through the array's inputs and the per-layer results:

| Path in `dl_mf` | Setup slack (ps) |
|---|---|
| column operand register (8.4 fF, the 16 row copies) into `dl_mf_array` | +2,867.8 |
| array pointer through the operand select into `sel_ahead` | +2,258.6 |
| array tag through `dl_mf_result_layer` into `ctx_d_reg` | +716.5 |
| G_T x_T read word through z0 into `u_ctx_z` | +1,365.7 |

The column operands therefore no longer load 16 rows of multipliers from one register. The paths between the ports of `dl_mf` and the other units are timed only in the top run, which has not run on this version.

The result layers were then registered at their edge, so that a layer fits the port budgets as a block of its own (Partition). `make synth-module SYN_MODULE=dl_mf_2b037cf6 SYN_JOBS=2` mapped and timed `dl_mf` and every module below it from scratch in 7 min 50 s and at most 655 MB (`/usr/bin/time -v`), on the shared machine. The two modules that changed give:

| Module | Instances | Cells | Setup WNS (ps) | Hold WNS (ps) | Worst setup path |
|---|---|---|---|---|---|
| `dl_mf_2b037cf6` | 1 | 76,397 | +478.3 | +48.1 | `gd_ctx_reg` into the G d0 operand of `dl_mf_z0`, as before |
| `dl_mf_result_layer_SUM_W48` | 16 | 18,990 | +1,383.6 | +106.6 | the beat sum through the rescale of c into the c register |

The modules below them are unchanged, and their runs gave the figures of the table above to within 14 ps and 0.5% of the cells. In `dl_mf` the array tag now reaches a layer through the select of the c shift with +931.3 ps, and c~ leaves a layer for `ctx_ct_reg` with +1,279.4 ps. The smallest hold slack of `dl_mf`, +48.1 ps, runs from the c register of a layer straight into the write data of the c context RAM. The cell count of the whole unit has not been measured again.

### dl_chan

Before the split described here, `dl_chan_mac`, `dl_chan_aterm` and `dl_chan_ldl` each spent over 55 minutes in ABC without finishing (three Yosys runs in parallel on the shared machine), and `dl_chan_gram` mapped to 104,386 cells. Most of that was copies of one lane flattened into its parent. Every operation that repeats per stream, layer or product is now a module of its own, so the flow maps it once: `dl_chan_cmul` (one complex product with its lane sum, in `dl_chan_mac` and `dl_chan_ldl`), `dl_chan_alane` (one scaled and rounded term of an A entry), `dl_chan_hscale` (one stream of the H scaling), `dl_chan_gentry` (one G entry rounded to the block exponent), `dl_chan_lambda` (one layer's regularizer) and `dl_chan_anorm` (one entry of an A row for dl_mf). `dl_chan` keeps the block level as a running maximum while the Gram diagonals arrive, in place of 16 leading-one detectors and a compare chain. The unit stayed bit-exact with the model and took 416 cycles per 32x16 block back to back, as before.

After the split the module runs of `make synth` mapped every dl_chan module (`dl_chan_ldl` in 39 minutes, to 448,726 cells, the others within a few minutes each). `dl_chan_gram` was negative there at -6,666.7 ps, from `ret_tag_reg` into `peak_reg`, because the beat peak was a serial compare chain over the 32 parts of a beat. `dl_chan_layer` has +344.3 ps and `dl_chan_cmul` had +1,072.6 ps. The per-module reports are in `$(BUILD)/synth/dl_top/timing/`.

The beat peak is now a compare tree, registered after two of its five levels. The peak pass therefore ends one cycle later (743 cycles from start to last coefficient on an idle unit, against 742), and the unit bench still gives a mean of 416 and a maximum of 417 cycles per 32x16 block back to back. With the chain gone, the next path was -611.5 ps from the returning column through the QAM scale lookup into the 16 stream multipliers of `dl_chan_hscale`, whose inputs need 1,861 ps before the clock. The column's scale and shift are therefore looked up one stage earlier in the return pipeline and registered. The complex product of `dl_chan_mac` and `dl_chan_ldl` is now `dl_mf_mac`, the module of the dl_mf array. `dl_chan_mac` and `dl_chan_ldl` instance it directly, and `dl_chan_cmul` is gone. The ldl lane (`dl_mf_mac_6c07d662`) gives the +1,072.6 ps that `dl_chan_cmul` gave before.

These modules were mapped and timed with `make synth-module BUILD=build SYN_JOBS=1 SYN_MEM_KB=5000000` and `SYN_MODULE` set to `dl_chan_gram_03b43014`, `dl_chan_mac_a1b0fdbf` and `dl_chan_cmul_7b62abcd`, each call with everything below the module, one after another on the shared machine. The `dl_chan_gram` call took 2 min 55 s and 416 MB (`/usr/bin/time -v`), the other two 1 min 40 s and 3 min 40 s at about 220 MB.

| Module | Instances | Cells | Setup WNS (ps) | Hold WNS (ps) |
|---|---|---|---|---|
| `dl_chan_gram_03b43014` | 1 | 24,025 | +855.6 | +73.8 |
| `dl_chan_hscale_8d752d72` | 16 | 8,570 | none | none |
| `dl_ram_1r1w_5684a4f2` (column store, 16 x 1,024) | 1 | 3,326 | +2,691.3 | +101.8 |
| `dl_mf_mac_6c07d662` (ldl lane) | 16 | 23,227 | +1,072.6 | +104.3 |
| `dl_sum_tree_a9e21e26` | 1 | 12,396 | +1,706.8 | +112.0 |
| `dl_mf_mac_7921e85f` (Gram lane) | 32 | 7,848 | +1,591.5 | +115.5 |
| `dl_chan_mac_a1b0fdbf` | 1 | 55 | +1,703.5 | +71.5 |
| `dl_chan_tree_f9e236e4` | 1 | 34 | +2,855.4 | +73.8 |
| `dl_chan_cmul_7b62abcd` | 16 | 1 | none | none |

The worst path of `dl_chan_gram` now runs from `ret_scale_reg` into the `dl_chan_hscale` models. `dl_chan_hscale` and `dl_chan_cmul` have no path between their own flops, so theirs are timed in `dl_chan_gram` and `dl_chan_ldl`. `dl_chan` itself, with the raw Gram RAMs described next, has not been timed, because its call maps `dl_chan_ldl` below it (39 minutes).

The raw Gram entries of `dl_chan` (`raw_re_reg` and `raw_im_reg`, 16 x 640 bits each) were read a row or a column at a time without a clock, and passed the memory rule only under a clause for such reads. They now sit in 16 `dl_ram_1r1w` of 16 x 80 bits, one per layer, which hold every entry of the upper triangle twice, so that each row of G reads one word per RAM (*Delos-MIMO microarchitecture*, section Pipeline and rates). The clause is gone from `unit.tcl`. Each RAM is 1,280 bits, below the limit, so the RAM view builds it from flops, and the storage is still 20,480 flops, plus 1,280 for the registered read words. `g_row_reg` and its copy `l_g_reg` (16 x 768 bits each) are read in parallel and stay in flops.

The factor storage of `dl_chan_ldl` was rebuilt after that run. It held U, L, W and A as whole-matrix flop arrays with a prioritized write per entry and 16:1 selects, took G in and gave A out as whole-matrix ports (12,288 and 24,576 bits), and that made most of its 448,726 cells. U and L now sit in one `dl_ram_1r1w` per column and W in one per row, in two sets, A is formed row by row in the result stage and streamed to `dl_chan_post`, and the G rows that were the flop array `g_row_reg` of `dl_chan` sit in one `dl_ram_1r1w` of 32 x 768 bits (*Delos-MIMO microarchitecture*, section Factor storage). No port between dl_chan modules carries a whole matrix. The sum and rounding stage of the dot products moved into `dl_chan_dotsum`. `make synth-module BUILD=build SYN_JOBS=1 SYN_MEM_KB=6000000 SYN_MODULE=dl_chan_ldl_N_LAYERS16` gives:

| Module | Instances | Cells each, own | Setup WNS (ps) | Hold WNS (ps) |
|---|---|---|---|---|
| `dl_chan_ldl_N_LAYERS16` | 1 | 29,009 | +869.2 | +71.5 |
| `dl_chan_dotsum` | 1 | 14,752 | +894.5 | +73.8 |
| `dl_chan_lscale` | 1 | 11,570 | +2,854.3 | +73.8 |
| `dl_chan_cmul` (U and W lanes) | 16 | 23,227 | +1,072.6 | +104.3 |
| `dl_chan_ainv` | 1 | 16,204 | +2,493.6 | +72.6 |
| `dl_chan_alane` (A term lanes, in two `dl_chan_aterm`) | 32 | 33,073 | +1,130.7 | +73.8 |
| `dl_ram_1r1w`, 36 parameter sets | 61 | 154,073 together | +2,683.3 worst | +98.5 worst |

With everything below it the module comes to 1,675,490 cells, of which the A term lanes take 1,058,336 and the U and W lanes 371,632, so its area is now set by its multipliers. The 61 RAMs are all below 4,096 bits (the largest is the U queue, 16 words of 66 bits) and stay as flops in the synthesis view. On the shared machine the first run of the target, on the RTL before `dl_chan_dotsum` was split off, mapped and timed every module below `dl_chan_ldl` from scratch in 16 minutes 45 seconds and gave 42,258 cells of its own at +770.4 ps. The run for the table above remapped only `dl_chan_ldl`, because the netlists below it were reused, and took 33 seconds. The worst path of `dl_chan_ldl` runs from the W set select through the W word half select and the operand masks into the multipliers of a U/W lane. `make synth-module` for `dl_chan_coef_N_LAYERS16` (24,470 cells, +1,476.1 ps), `dl_chan_post_N_LAYERS16` (31,705 cells, +684.5 ps) and `dl_chan_layer_N_LAYERS16` (13,814 cells, +106.2 ps, from `index_reg` through the log2 table of nu into `s1_log_diff_reg`) is positive as well. `SYN_MODULE=dl_chan_3af44c3e` maps `dl_chan` itself to 147,020 cells at +478.4 ps, the worst path running from `final_row_reg` through the rounding of a G row into the write data of the G store, which takes 17 `fakeregfile_32x46` macros. That run also maps `dl_chan_gram`, whose own run is negative here too (-6,961.8 ps, the beat peak chain above), a module outside this change.

## Unit runs

dl_chan later moved every complex product onto one shared array of 32 MACs (*Delos-MIMO microarchitecture*, section Complex MAC array). `make synth-module SYN_JOBS=1 SYN_MEM_KB=6000000 SYN_MODULE=dl_chan_3af44c3e` maps the unit to 2,084,981 cells with everything below it (54 minutes, 0.7 GB). The 32 `dl_chan_cmac` instances take 854,912 cells (26,716 each, +1,064.9 ps from `ii_reg` into `term_re_reg`), the array's own issue stage, operand selects and partial sums 31,042 (+1,182.1 ps), and `dl_chan_ainv` with its store of the upper triangle of A 135,357 (+2,381.7 ps). The unit itself has +529.5 ps of setup slack, from `final_row_reg` into `dl_chan_front`, and the worst path of any module below it is the unchanged `dl_chan_layer` at +106.2 ps. The smallest hold slack is +71.5 ps, in `dl_chan_scaler`. Before the array was shared, the unit mapped to 2,681,618 cells.

The upper triangle of A then moved from flops with a write select per entry and a row select over the whole store into 29 `dl_ram_1r1w` of 96-bit words, one per column and column parity (*Delos-MIMO microarchitecture*, section Factor storage). Each holds at most 8 words and is built from flops here as well. `make synth-module SYN_JOBS=2 SYN_MODULE=dl_chan_ainv_60651da0` maps `dl_chan_ainv` to 105,158 cells with its RAMs (41,229 of its own and 63,929 in the RAMs), against 135,357 before, in 2 min 34 s and 332 MB. Its worst setup path, from `row_ready_index_reg` into `out_data`, has +2,391.9 ps and its worst hold path +75.0 ps. `SYN_MODULE=dl_chan_ldl_60651da0` with everything below it gives +552.7 ps, from the L scaler output into the V write data of `dl_chan_wstore`, and +95.5 ps of hold (6 min 43 s). `SYN_MODULE=dl_chan_front_797eeecf`, with its own copies of the block registers and of the finalization row, gives +479.1 ps from that row counter through the rounding of a G row into the write data of the G store, the path that had +529.5 ps from the counter of `dl_chan`, and +99.3 ps of hold (2 min 16 s, 356 MB). `SYN_MODULE=dl_chan_3af44c3e` then maps the unit to 2,055,395 cells with everything below it, against 2,084,981 before (10 min 54 s with `SYN_JOBS=1`, 355 MB, the modules of `dl_chan_ainv`, `dl_chan_ldl` and `dl_chan_front` already mapped). The unit's own worst path now runs from `l_lambda_reg` into `dl_chan_factor` with +1,227.3 ps, in place of the +529.5 ps into `dl_chan_front`, and its smallest hold slack is +73.7 ps. The worst path below it is still `dl_chan_layer` at +106.2 ps.

`make synth-unit` runs the OpenROAD flow's own synthesis on one module as the top, with its parameters set from `PARAMS`. Each run has its own folder, `$(BUILD)/synth/<run>/`, named after the unit and its parameters (for example `dl_chan_mac-LANES-8`). It holds the flow's `results/`, `logs/` and `reports/` and the timing reports in `sta/` (`summary.txt`, `setup.rpt`, `hold.rpt`, `setup_endpoints.rpt`, `reset.rpt`, as above). Here the module's own ports get the port budgets below, so in2reg and reg2out paths are judged against a neighbour that is assumed, not the real one.

The flow can also be run directly, for example to go on to placement:

```
make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/asap7/config.mk DESIGN_NAME=dl_top_reduced synth
```

`DESIGN_NAME` defaults to `dl_top_reduced`, and `DL_PARAMS` carries parameter overrides.

## Constraints

There is one clock, `clk`, at 3,000 ps (333 MHz). ASAP7 libraries work in picoseconds and femtofarads.

Every port is assumed to connect to logic of the same clock in a neighbouring block, so a path through a port runs through both blocks. Each side gets 30% of the period (900 ps) for its clock-to-output delay, logic and wiring, and the remaining 40% (1,200 ps) is kept for the wire between the blocks and for clock skew. The maximum delay of a port therefore stands for the far side and the wire, 2,100 ps, and leaves the block its own 900 ps. Two neighbours that meet their own budgets then meet the period together. For example, an output taken straight from a flop with 107.6 ps of clock-to-output delay has +792.4 ps of slack.

| Ports | Maximum delay | Minimum delay | Reason for the minimum |
|---|---|---|---|
| Inputs, `rst_n` included | 2,100 ps | 50 ps | the driving block keeps its output stable for 50 ps after the edge |
| Outputs | 2,100 ps | -50 ps | the same promise made to the receiving block: the output must not change sooner than 50 ps after the edge |

Both sides use the same hold figure, so an output that meets its minimum delay meets the assumption of the input that it drives.

The budgets give three rules for the RTL:

- An input that goes into logic is registered first, unless the logic and the flop's setup time fit in 900 ps.
- An output comes from a flop, or from a short path behind one.
- No path runs from an input to an output without a flop, because it would be left 3,000 - 2 x 2,100 = -1,200 ps.

Inputs are driven by `BUFx2_ASAP7_75t_R` and outputs drive 4 fF.

In `make synth` every clock is ideal, so the ports are timed against the edge of `clk` itself. A layout run propagates the clock through the partition's own tree, and a port timed against the ideal edge would then see every flop one insertion delay late: hold at the inputs pessimistic and setup optimistic by the whole insertion, and the outputs the other way round. On the chip the neighbour launches and captures from a tree that the top balances with this one. After CTS, `syn/pnr/port_clock.tcl` therefore times every data port against the partition's own tree (`dl_port_delays` in `constraints.sdc`). Every input delay counts from the clock at the earliest sink of the tree and every output delay from the latest, through `-reference_pin`, so each corner sees its own tree. The earliest sinks of WC and BC are often different flops, each more than the tolerance off the extreme of the other corner (`dl_chan_ldl` had 21.7 ps), so the reference is the sink whose arrival lies nearest the extreme at both corners, found in one scan of the sink arrivals per corner. The sinks are the clock pins of every flop and RAM macro, each at its own arrival, and the flops inside every hardened block. CTS balances a block's clock pin by the clock tree path of the block's timing model (its internal latency), so the pin sees the clock that much early and the block's own flops see it with the parent's. `syn/pnr/clock_insertion.tcl` therefore takes a block's sinks at the arrival at its pin plus that latency, the least of the model for the earliest sink and the most for the latest, and picks the reference pins among the parent's own flops and macros, because a block pin is not where its flops see the clock. For example, a `dl_las_lane` pin that sees the clock at 430 ps at WC with a clock tree path of 110 to 132 ps counts as sinks from 540 to 562 ps. The budgets keep their meaning against the neighbour's sink: hold at an input counts from the earliest tree and hold at an output from the latest, and the maximum delays grow by the partition's skew, the largest spread of its tree within one corner, so that setup at an input counts from the latest sink and setup at an output from the earliest. Neither check is then easier than against a balanced neighbour.

| Ports after CTS | Reference pin | Maximum delay | Minimum delay |
|---|---|---|---|
| Inputs | the sink nearest the earliest at WC and BC | 2,100 ps + skew | 50 ps - margin |
| Outputs | the sink nearest the latest at WC and BC | 2,100 ps + skew | -50 ps - margin |

The skew is the one that CTS measures in the run, widened by 5% and rounded up to 5 ps, because the tree changes slightly once its wires are routed, and `clock_insertion.txt` in the partition's reports keeps it with the tree of each corner. The tolerance (10 ps) covers a reference sink that is not exactly the extreme at one corner. Where a reference lies further off, because the extremes of the two corners are different sinks or because the extreme lies inside a hardened block, the minimum delays of that side give up the measured offset instead, which makes hold at those ports harder by the difference and never easier. For example, the output reference of a parent whose latest sinks are flops inside its blocks, 55 ps after its own latest flop, gets a minimum output delay of -105 ps. `clock_insertion.txt` keeps both margins, and `syn/pnr/signoff.py` fails a routed tree whose skew exceeds the port skew set at CTS or whose reference sinks stray beyond those margins.

A virtual clock with a fixed early and late latency was tried first. The flow reads one SDC for both corners, so one range had to run from the earliest sink at BC to the latest at WC, and the BC tree is about half the WC tree. Hold at the inputs at WC and at the outputs at BC then became pessimistic by about the difference of the two trees: `dl_jobq_cell` needed 5,254 hold buffers at CTS where the ideal edge had needed 3,544, and `dl_las_lane` missed hold at BC by 17.4 ps after routing. The reference pins follow each corner's own tree instead.

## Reading the figures

The netlist is timed before placement, with ideal clocks and no wire load. A path therefore needs clear margin here to survive layout, and the 900 ps that the port budgets leave on each side dominate the input and output groups of a unit run. The reg2reg group is the one that shows the RTL's own logic depth.

`rst_n` is a synchronous reset and reaches every flop through one net that is not buffered until placement. Its slew in the synthesized netlist is meaningless, so `sta.tcl` writes the worst reset path to `reset.rpt` and then sets a false path from `rst_n` for the figures that decide pass or fail. Reset timing is checked after placement.

## RAM mapping

The flow refuses inferred memories above 4,096 bits. The synthesis views of `dl_ram_sp` and `dl_ram_1r1w` keep smaller arrays as flops and tile larger ones onto the platform's fakeram macros. Words are split across as many macros as needed, and the depth is split into banks selected by the upper address bits. Unused bits and words are tied off.

| Wrapper | Depth | Width | Macro (first matching row) |
|---|---|---|---|
| `dl_ram_1r1w` | up to 32 | any | `fakeregfile_32x46` |
| `dl_ram_1r1w` | 33 to 64 | any | `fakeregfile_64x64` |
| `dl_ram_1r1w` | above 64 | any | `fakeregfile_128x64`, in banks of 128 |
| `dl_ram_sp` | up to 64 | any | `fakeram7_64x256` |
| `dl_ram_sp` | above 256 | up to 39 | `fakeram7_2048x39` |
| `dl_ram_sp` | 65 and above | up to 32, 64, 128 | `fakeram7_256x32`, `fakeram_256x64`, `fakeram_256x128` |
| `dl_ram_sp` | 65 and above | above 128 | `fakeram7_256x256` |

The macros have no write mask, which matches the wrappers' whole-word writes. A one-port macro also drives its output on a write, and no macro is guaranteed to hold its output between reads. Both views therefore capture the read word one cycle after the read and hold it in flops, so `rd_data` behaves as in the RTL model. The cost is one register of the word width per mapped RAM.

The platform has no two-port macro deeper than 128 words or wider than 64 bits, so the large two-port stores are built from many small macros. At full size the elaborated design holds 1,045 macros:

| Store | Instances | Depth x width | Macro | Macros | Depth used |
|---|---|---|---|---|---|
| `dl_tile_iq` IQ store, one RAM per slot | 4 | 384 x 512 | `fakeregfile_128x64` | 96 | 100% |
| `dl_tile_iq` H store | 1 | 512 x 512 | `fakeregfile_128x64` | 32 | 100% |
| `dl_tile_turns` LLR staging banks | 8 | 336 x 1,024 | `fakeregfile_128x64` | 384 | 88% |
| `dl_tile_turns` | 1 | 64 x 256 | `fakeregfile_64x64` | 4 | 100% |
| `dl_las_engine` Gram rows | 4 | 128 x 768 | `fakeregfile_128x64` | 48 | 100% |
| `dl_las_engine` state A and B | 8 | 16 x 1,248 | `fakeregfile_32x46` | 224 | 50% |
| `dl_las_engine` side data | 4 | 16 x 587 | `fakeregfile_32x46` | 52 | 50% |
| `dl_las_engine` coefficients | 4 | 8 x 720 | `fakeregfile_32x46` | 64 | 25% |
| `dl_chan_gram` store | 1 | 16 x 1,024 | `fakeregfile_32x46` | 23 | 50% |
| `dl_soft` coefficients | 1 | 8 x 1,110 | `fakeregfile_32x46` | 25 | 25% |
| `dl_mf` context words G_T x_T and z0 | 2 | 8 x 1,088 | `fakeregfile_32x46` | 48 | 25% |
| `dl_mf` context word c | 1 | 8 x 992 | `fakeregfile_32x46` | 22 | 25% |
| `dl_soft_fifo` | 1 | 8 x 1,057 | `fakeregfile_32x46` | 23 | 25% |

Deeper one-port macros would cut the count but not the area. The IQ store would take 12 `fakeram7_256x256` (33,500 um2) in place of 96 `fakeregfile_128x64` (27,000 um2), and the staging banks 64 in place of 384 (179,000 against 108,000 um2). Both need reads and writes of one bank never to meet in a cycle, which the RTL would have to arrange with two halves in turn. With the 2 um placement halo the IQ store comes out at 39,300 against 44,600 um2, so the gain is in macro count and placement effort. The depth-8 stores use a quarter of each `fakeregfile_32x46`. As flops they would take about the same area (0.29 um2 per flop against 0.28 um2 per used bit of a quarter-filled macro), but an array of that size in flops is refused by the memory rule above. The views are therefore left as they are.

The fakeregfile Verilog models in the platform do not have the pins of their LEF and Liberty views. A gate-level simulation of a netlist with these macros needs its own models.

## Layout

`make pnr` lays out each unit on its own at reduced size, with the stock OpenROAD flow on ASAP7. `make pnr UNIT=dl_regs` runs one unit, and `make pnr` alone runs all nine in turn (`dl_regs`, `dl_cmpl`, `dl_soft`, `dl_dma`, `dl_jobq`, `dl_las`, `dl_chan`, `dl_tile`, `dl_mf`) and fails if any of them misses. The runs are not part of CI. `PNR_CORES` (default 4) sets the flow's thread count.

Every run uses `syn/pnr/config.mk`, which includes `syn/asap7/config.mk` and its constraints, so the layout sees the same sources, RAM views, corners and port budgets as `make synth`. The unit's parameters are those that `dl_top_reduced` gives it:

| Unit | Parameters |
|---|---|
| `dl_regs` | `N_STREAMS` 16, `N_LAYERS` 4, `N_ENGINES` 1 |
| `dl_jobq` | `N_STREAMS` 16, `N_LAYERS` 4, `N_ENGINES` 1 (its dl_chan block time, 101 cycles, follows `N_LAYERS` in the RTL) |
| `dl_tile` | `N_LAYERS` 4 |
| `dl_chan` | `N_STREAMS` 16, `N_LAYERS` 4, `CHAN_MACS` 8 |
| `dl_mf` | `N_LAYERS` 4, `MF_ROWS` 4 (a 4 x 16 MAC array) |
| `dl_las` | `N_LAYERS` 4, `N_ENGINES` 1, `N_LANES` 8 |
| `dl_soft` | `N_LAYERS` 4, `N_LANES` 8 |
| `dl_dma`, `dl_cmpl` | none |

The unit is picked by `DL_UNIT` in the environment, which `syn/pnr.mk` sets. It is never passed on the flow's command line, because a command-line variable would also override the block configurations in the flow's sub-makes.

Each unit has its own folder, `$(BUILD)/pnr/<unit>/`, with the flow's `results/`, `logs/` and `reports/`. The flow's targets are files, so a stopped run resumes from the last stage that finished. A changed setting in `config.mk` takes effect only for the stages that run after it, so the stage results from the first affected stage on must be removed by hand.

### Partition

About 30,000 cells route in an hour on this machine, and detailed routing took 3 to 12 GB per partition here (11.8 GB for the 40,480 cells of `dl_soft_coord`). A unit is therefore cut so that no partition holds more than about 60,000 cells after synthesis, and the repeated submodules, with a few large single ones, are hardened first with the flow's `BLOCKS` mechanism. Each block is laid out from `syn/pnr/<block>/config.mk`, which includes the shared configuration with its own `DL_UNIT`, and its LEF and one timing model per corner are placed in the parent as a macro.

| Unit | Blocks (instances) | Cells of each block | Cells of the parent |
|---|---|---|---|
| `dl_regs` | none | | 20,362 |
| `dl_cmpl` | none | | 17,274 |
| `dl_las` | `dl_las_lane` (8), `dl_las_pool` (1) | 6,486, 13,500 | about 38,500 and 28 register files |
| `dl_soft` | `dl_soft_coord` (4) | 36,054 | about 10,500 and 14 register files |
| `dl_mf` | `dl_mf_row` (4) with its `dl_mf_mac` (16 each), `dl_mf_gd_row` (4), `dl_mf_result_layer` (4) | 9,699 and 16 MACs of 10,844, 20,118, 17,953 | about 48,000 and 118 register files |
| `dl_jobq` | `dl_jobq_cell` (8), with its `dl_jobq_admit` | 16,263 | 39,081 |
| `dl_dma` | `dl_dma_rd` (1) | 32,554 | 18,913 |
| `dl_tile` | `dl_tile_iq`, `dl_tile_turns`, `dl_tile_pack` (1 each) | 39,203 and 128 register files, 35,055 and 100 register files, 44,848 | 3,778 |
| `dl_chan` | `dl_chan_front` (1) with its `dl_chan_hscale` (16), `dl_chan_ldl` (1), `dl_chan_result` (1) with its `dl_chan_anorm` (4), `dl_chan_cmac` (8) | 56,124 and 16 of 8,361 and 25 register files, 49,518 and 18 register files, 29,613 and 4 of 13,771, 26,632 | 31,945 |

The cell counts are those of the module netlists that `make netlist-synth` maps for `dl_top_reduced`, summed over the submodules of each partition, without the RAM macros, apart from `dl_chan`, whose partitions were synthesized by the flow itself (below). The flow's own synthesis of a partition differs from them by a few percent. The parents of `dl_las`, `dl_soft` and `dl_mf` are estimates, because the module netlists keep their small RAMs as flops (62,544, 33,269 and 190,044 cells), and the layout maps them to register files (see below). Their RAM wrappers were mapped on their own for the estimate.

`make pnr-synth UNIT=dl_chan` synthesizes every partition of `dl_chan` in the unit's layout folder, inner blocks first, and stops before floorplan. A design without blocks goes through the flow's `synth` target. For a design with blocks the flow would first lay out every block (its `generate_abstract`), so `syn/pnr/synth_partition.sh` runs the flow's two Yosys scripts (`synth_canonicalize.tcl` and `synth.tcl`) itself, with the variables that the flow exports for that design (`make vars`). Each block is read there as the timing model that OpenSTA writes from the block's synthesized netlist (`syn/hier/model.tcl`), at the place of the `<block>_typ.lib` that the layout writes later, and slang takes it as a black box as it does the layout's abstract. The script then times each netlist at WC with `syn/sta.tcl` and `constraints.sdc`, with its blocks as their models.

Every complex product of `dl_chan` is taken on the 8 MACs of its shared array, each one `dl_chan_cmac` with one parameter set, so one block stands for all of them. With only the MACs, `dl_chan_hscale` and `dl_chan_anorm` hardened, the same synthesis left about 152,000 cells in the parent, so the front stage, the factorization with its A rows and the result stage are blocks as well. `dl_chan_front` holds the 16 `dl_chan_hscale` blocks (133,776 cells as flops and multipliers) and `dl_chan_result` the 4 `dl_chan_anorm` blocks (55,084 cells), without which either block would be far above the limit. The parent keeps the MAC array's issue stage and partial sums, `dl_chan_coef`, the reciprocal unit and the block slots. Every module is used with one parameter set, so no block needs a wrapper. The MAC array and its MACs together would make a block of about 230,000 cells, so the MACs are hardened one by one.

| Block | Cells | In to flop (ps) | Flop to out (ps) | In to out (ps) | Flop to flop (ps) | Hold (ps) |
|---|---|---|---|---|---|---|
| `dl_chan_cmac` | 26,632 | +2,079.6 | +1,992.4 | none | +1,028.3 | +35.9 |
| `dl_chan_hscale` | 8,361 | +215.3 | +1,992.4 | none | none | +75.6 |
| `dl_chan_anorm` | 13,771 | +668.2 | +434.9 | none | +1,632.5 | +66.9 |
| `dl_chan_ldl` | 49,518 | +239.2 | +1,265.7 | +1,142.3 | +844.1 | +38.1 |
| `dl_chan_front` | 56,124 | +221.3 | +1,574.3 | none | +563.1 | +45.0 |
| `dl_chan_result` | 29,613 | +1,664.1 | +1,705.2 | none | +745.5 | +46.2 |
| `dl_chan` parent | 31,945 | +221.2 | +1,716.0 | +902.9 | +823.1 | +35.9 |

The slacks are those of the path groups of `syn/sta.tcl` on the netlist of the flow's Yosys step, with maximum port delays of 900 ps, which left each side 2,100 ps, and with ideal clocks and no wires. Every block meets them. `dl_chan_front` missed its input budget by 193.1 ps at first, on the path from the finalization row counter of `dl_chan` through the rounding of a G row into the G store, and by 1.9 ps from the noise word through the regularizer. It now keeps its own copies of those registers (*Delos-MIMO microarchitecture*, section Pipeline and rates). Its worst input path is now the H beat into the `dl_chan_hscale` blocks, and the worst of `dl_chan_ldl` runs from the tags of the array's results into the dot-product rounding. Both blocks therefore set `GPL_TIMING_DRIVEN`, like `dl_chan_hscale`. No path runs through a block without a flop. The hold of `dl_chan_post` on the A requests is applied in the parent to the busy flag of `dl_chan_ldl`. In the parent the paths run between its own flops, its ports and the pins of the block models. Its worst input path is the H beat into `dl_chan_front`, its worst path from port to port the free dl_mf banks into `blk_ready`, as in the unit before, and its worst internal path runs from the partial sums of the MAC array into `dl_chan_ldl`. The whole run took 13 minutes (`PNR_CORES=2`, at most 0.45 GB), of which `dl_chan_front` took about 4.

The layout maps every array of more than 256 bits to register files (`DL_RAM_FLOP_BITS`), where `make synth` keeps arrays of up to 4,096 bits as flops. At reduced size the bank and context RAMs of `dl_mf`, `dl_las` and `dl_soft` hold 512 to 4,096 bits. A context RAM of 512 x 8 bits in `dl_mf` maps to 21,548 cells of flops and read multiplexers, or to 12 register files of 102 um2 with 2,061 cells around them, so the flops would take 161,500 of the 190,044 cells of the `dl_mf` parent. The layout netlists of these units therefore differ from the netlist that the gate-level checks simulate.

`dl_las` hardens its budget pool as well as its lanes. With the lanes alone its parent would keep about 52,000 cells and, with its macros, a larger die than any partition that has routed here. `dl_tile_pack` stays one block at 44,848 cells. `dl_mf` uses its MAC at the module's default widths (A_W 24, B_W 16, SUM_W 48), so the block needs no wrapper of its own. The `dl_chan` MACs use other widths and cannot share the block.

The budget query of `dl_las` used to cross the edge of `dl_las_pool` twice in one cycle. `in_job_reg` of the parent fed `query_job`, the pool looked the job up in its tables and formed the allowance, park and hold (1,134 ps at WC), the parent decided the engine push from them, and the take and park went back into the pool's tables (1,182 ps of setup inside the block). Under the port budgets that left 3.6 ps before any wire, and the path missed by 620 ps after CTS in the parent. The pool now takes the D inputs of `in_job_reg` and `in_cap_reg` as `query_job_next` and `query_cap_next` and answers from registers of its own, worked out a cycle early (*Delos-MIMO microarchitecture*, section Allowances), so the crossing path starts at those registers and the new ports end inside the block. `dv/formal/dl_las_pool_retime` proves that every output of the pool is the same in every cycle as that of the pool before, given its budgets and kills a cycle late and with its decision compared a cycle late, as the edge registers of Port slacks at the current budgets require (`make formal`), and the 61 reduced top-level cases (`dv/tb/run_tests.sh reduced`) and the dl_las unit testbench at both sizes print the same logs as on the RTL before, with every event in the same cycle (`wrerr_pair` stays a known failure). The flow's synthesis of the block at the layout's parameters (`syn/pnr/synth_partition.sh` as `make pnr-synth UNIT=dl_las` calls it, then `report_checks` on its netlist at WC with ideal clocks, with maximum port delays of 900 ps) gives:

| Path | Worst path | Slack (ps) |
|---|---|---|
| new ports into the query registers | `query_job_next` through the job select into `query_allowance` | +1,231.5 |
| any input into the query registers | `budget_job` through the decision pick and the charge into `query_allowance` | +968.2 |
| flop into the query registers | `leave_valid_reg` through the settled decision and the low slack bits into `query_allowance` | +1,533.7 |
| query registers to the outputs | `query_allowance`, 107.6 ps from the clock | +1,992.4 |

The same synthesis of the pool before the change gave 767.2 ps from `query_job` and 737.0 ps from `slack_reg` to `query_allowance`. The block now maps to 23,591 cells (2,800 um2) against 19,440 (2,359 um2) before, most of the difference in the flags kept for each job. Its worst paths are otherwise those of the pool before, from `budget_valid` through the decision into `resolve_allowance` (+204.9 ps against the 1,200 ps of a path from input to output, +210.5 ps before) and into `bound_reg` (+332.9 ps, +400.0 ps before). The block was signed off on the registered query (Layout results).

The cells of `dl_jobq` used to send their requests to the parent straight from their logic. A completion request came from the slot states through the ring order, and for an unread entry through the ring occupancy from `retire_valid`, and the arbiter's acknowledge went back into the same slots. A path therefore left a cell, crossed the arbiter and entered a cell again in one cycle, the read requests did the same with `rq_grant`, and the arbiter's registers took the record and command fields through the cells' logic. In the third attempt of the parent this missed setup by 1,734.3 ps after CTS. Every request of a cell now leaves from a register at its edge (*Delos-MIMO microarchitecture*, section Jobs, tiles and turns). A read request and a completion record sit in a valid register with their fields, which the grant clears, and the cell counts the read or the record as issued when it moves into that register. The register takes the next request in the cycle of the grant, so the grant reaches the cell's flops only through that load. The check, turn and block requests are those of the cycle before, and the kill and ring-error requests were registers already. In the parent the arbiters, the validator, the scheduler and the block order then run from a cell's flop to a parent flop, and each grant from a parent flop, or from a cell's flop through an arbiter, into the cell. `make pnr-synth UNIT=dl_jobq PNR_CORES=2` on the RTL before and after the change gives, at WC with ideal clocks and maximum port delays of 900 ps:

| Path | Before (ps) | After (ps) |
|---|---|---|
| `dl_jobq_cell` input to flop | +1,120.1 | +1,112.6 |
| `dl_jobq_cell` flop to output | +974.6 (`turn_llr_bytes`) | +1,686.0 |
| `dl_jobq_cell` input to output | +214.0 (`dring_base` to `rq_addr`) | +1,158.6 (`cell_index` to `turn_job`, a constant in the parent) |
| parent, a cell's clock to a parent flop | +1,318.8 | +1,703.2 |
| parent, a cell's clock to a cell input | +1,157.0 (`rq_valid` to `rq_grant`) | +1,717.8 (`cmp_req` to `cmp_ack`) |
| parent, a parent flop to a cell input | +1,592.6 | +1,576.4 |
| parent, an input port through a cell to a parent flop or a cell input | +279.2 (`retire_cell` through `rq_valid` to `rq_grant`) | none |
| parent, an input port to a cell input | +279.2 | +1,024.1 (`retire_cell` to `retire_valid`) |
| parent, worst of all groups | +279.2 | +1,023.7 |
| `dl_jobq_cell` cells after synthesis | 15,446 | 16,362 |

The parent rows are the worst paths of the parent's netlist from that run, grouped by the pins of the cell models with `syn/hier/block_paths.tcl`. Every path between a cell's pin and a parent flop or another cell now has at least 900 ps of slack, which leaves room for the parent's 320 ps of skew (`DL_PORT_SKEW_dl_jobq`) and its wires. The cell was signed off again on this RTL, and the parent's fourth attempt missed setup by 141.2 ps after CTS where the third had missed by 1,734.3 ps (attempts table).

A block can hold blocks of its own. `dl_mf_row` holds its 16 MACs, and `syn/pnr.mk` lays out the inner blocks of a block before the block itself, all in the unit's folder. The flow looks for an inner block under the block's nickname (`delos_dl_mf_row_dl_mf_mac`), which is linked to the one layout of the inner block (`delos_dl_mf_mac`). Only two levels are supported.

The power grid has one level per level of blocks:

| Design | Grid | Pins | Routing up to |
|---|---|---|---|
| block without blocks | platform block grid (`BLOCK_grid_strategy.tcl`), M1 and M2 rails, M5 straps and an M4/M5 ring | M5 | M5 |
| block with blocks (`dl_mf_row`) | platform grid for a parent of blocks (`BLOCKS_grid_strategy.tcl`), M6 straps over the inner blocks' M5 | M6 | M6 |
| unit with blocks | `BLOCKS_grid_strategy.tcl` | | M7 |
| unit whose blocks hold blocks (`dl_mf`) | `syn/pnr/pdn_nested.tcl`, the same with M7 straps over the M6 pins of the middle blocks | | M7 |

A parent with blocks keeps a core margin of 3 um for its M5 and M6 rings.

The flow writes the block models as `<block>_WC.lib` and `<block>_BC.lib` when `CORNERS` is set, but its block rules and the synthesis of the parent expect `<block>_typ.lib`. `syn/pnr.mk` therefore copies the WC model there, and the parent's `WC_LIB_FILES` and `BC_LIB_FILES` name the model of their own corner. The synthesis of the parent only needs the pins from that file, because slang treats every cell of `ADDITIONAL_LIBS` as a black box. The block's own source file is left out of the parent's sources. With the source present, slang sets every parameter and localparam of the block on each black-box instance, and the flow's hierarchy check stops on them, because the cell of the timing model has none. Without it, a parameter override on the instance is only a warning, so every block is laid out with the parameters that its instances give it (`DL_PARAMS_<block>`, for example `N_LAYERS 4` for `dl_tile_turns` and `dl_mf_gd_row`).

A block sees the port budgets of `constraints.sdc` on its own ports, so the logic on each side of a path that crosses a block edge must fit in 900 ps, which is tighter than the same path inside one partition, and no path can run from an input of a block to an output without a flop. `dl_mf_result_layer` used to have no flop and no clock port. Its module netlist took 1,561.5 ps from `accumulate` through the beat sum and the shift into `c_re`, where the flat `dl_mf` gave the same path the whole period.

The layer now keeps the beat sum of its layer and registers c, x, d0, G_T x_T and the exponent of c~, and forms c~ from the registered c and exponent, so no path runs from its inputs to its outputs (*Delos-MIMO microarchitecture*, section Pipeline and rates). `dl_mf` takes the words into the contexts one cycle later, while the context state moves on as before, so an RE holds its context for the same 23 cycles at full size and the unit keeps its rate. Every top-level case of both sizes and the short `capacity` and `tp_rate` cases end in the same cycle as on the RTL before the change, with the same verdicts (`wrerr_pair` stays a known failure), in runs of the `top_full` and `top_reduced` entries of `make test` and of those two cases of its `perf_short` entry. `tp_rate` still gives 4.0 cycles per RE, and without the path that hands x from the layers to G_T x_T, `tp_layers` fails. Under the present budgets the layer also registers its inputs and c~, and the A product, G_T x_T and G d0 take the words from the layers until they reach the context (Port slacks at the current budgets, and *Delos-MIMO microarchitecture*, section Pipeline and rates).

The port paths of the three `dl_mf` blocks were measured with the flow's synthesis of each block at the parameters of `config.mk` (`DL_UNIT=<block> make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr/<block>/config.mk synth`, in `$(BUILD)/pnr/dl_mf`), then OpenSTA with `syn/sta.tcl` at WC on `constraints.sdc` as it then stood (maximum port delays of 900 ps), with ideal clocks and before placement:

| Block | Cells | Input to first flop (ps) | Last flop to output (ps) | Input to output |
|---|---|---|---|---|
| `dl_mf_result_layer` | 19,334 | +554.1, `x_shift` through the rescale of x and the slice into `d_re` | +496.2, the registered exponent through the rescale of c~ into `ct_re` | none |
| `dl_mf_gd_row` | 15,100 | +802.9, `in_d` into the grid products (`rr_reg`) | +1,992.4, adder tree into `out_im` | none |
| `dl_mf_row` | 9,655 and 16 MACs | +1,975.9, `in_a` through the operand select into `a_im_reg` | +1,992.4, adder tree into `out_im` | none |

The flow's synthesis of `dl_mf_row` reads the abstract of the laid-out `dl_mf_mac`, which only a layout of the MAC writes, so the row was synthesized with `BLOCKS=` and `SYNTH_BLACKBOXES=dl_mf_mac` and its MACs left as black boxes. OpenROAD and OpenSTA cannot read the parameter overrides of the black-box instances, so the flow's last synthesis step, which writes `1_synth.odb`, stops on them. The overrides were taken out of a copy of the Yosys netlist (`1_2_yosys.v`) for the timing run. No path between the row's ports passes through a MAC, because the row registers the MAC operands and the tree registers the sums. The MAC block itself is signed off on the same budgets (Layout results).

`dl_tile` had the same kind of path in two of its blocks. `dl_tile_turns` looked the offered tile's job up in all eight turns and drove the match, tag and window of the turn it found out of the block without a flop, and its `turn_ready` came from the offered turn's size through a multiply and a compare. In the layout of the block the lookup missed setup by 83.4 ps at WC after global routing (attempts table), and in the parent it continued into `dl_tile_iq` and back out as `tile_ready`, so it added to the paths of the blocks on both sides while their clock trees spread by about 200 ps. `dl_tile_iq` masked its IQ valid with the parent's registered kill, and took the H read address of dl_chan through the entry select straight to its 32 macros, 175.5 ps inside its input budget. Now `dl_tile_turns` keeps the newest turn's admission state in registers and checks the fit of an offered turn in the cycle before it takes it, and `dl_tile_iq` registers the kill and the H read request itself (*Delos-MIMO microarchitecture*, sections Jobs, tiles and turns, and Memory and RAMs). A turn's first tile now enters one cycle later, and nothing else moves. `make pnr-synth UNIT=dl_tile PNR_CORES=2` before and after the change gives, with maximum port delays of 900 ps at WC with ideal clocks (cells without the register files):

| Partition | Cells | In to flop (ps) | Flop to out (ps) | In to out (ps) | Flop to flop (ps) | Hold (ps) |
|---|---|---|---|---|---|---|
| `dl_tile_iq` before | 37,463 | +175.5, `chan_h_entry` into the H store read address | +1,633.7 | +979.8, the kill into `iq_valid` | +2,268.8 | +48.3 |
| `dl_tile_iq` | 37,437 | +865.8, the read data into `iq_wr_data_reg` | +1,637.8, the H store word into `chan_h_data` | none | +2,290.1 | +53.1 |
| `dl_tile_turns` before | 32,708 | +921.9 | +1,174.0 | +399.1, the turn size into `turn_ready`, and +516.9 from `adm_job` into `adm_win_limit` | +1,687.9 | +47.9 |
| `dl_tile_turns` | 31,533 | +1,093.6, the turn size into `head_group_reg` | +1,119.1, the oldest turn's fields into `tail_block0` | none | +1,669.2 | +47.9 |
| `dl_tile_pack` | 50,408 | +1,763.7 | +1,631.1 | none | +2,206.2 | +87.9 |
| `dl_tile` parent before | 3,535 | +342.9, `chan_h_entry` into `dl_tile_iq` | +1,151.4 | +402.4, `turn_ready` | +1,177.5 | +43.9 |
| `dl_tile` parent | 3,654 | +1,042.9, `rdd_dest_index` into `dl_tile_iq` | +1,106.0, `wrc_job` | +1,031.2, `tile_job` into `tile_ready` | +1,240.4, the oldest turn's tiles and symbols into the REs done of the drain | +53.4 |

`dl_tile_pack` did not change and had no path from input to output. In the parent every path between block pins now starts at a flop of one block and ends at a flop of another. The worst of them, from the oldest turn's block count in `dl_tile_turns` through the drain's last-record compare into `req_last` of `dl_tile_pack`, has +1,632.2 ps (`report_checks` from the block clock pins to the block input pins on the parent's netlist with the block models). The oldest turn's fields leave `dl_tile_turns` about 860 ps after the clock, through the select of the tail entry. The one path from port to port that is left is the job compare of an offered tile, from `tile_job` through `tile_ready` (169 ps of logic), which dl_jobq drives from its own flops. Both blocks were laid out again (fifth attempts): `dl_tile_turns` met setup and hold after CTS and then left 843 overflows after global routing, and `dl_tile_iq` met both after CTS, its global routing stopped for memory (attempts table).

The two blocks of `dl_tile` with RAM macros place them in columns with `syn/pnr/macro_columns.tcl`, because the macro placer did not finish on the 228 register files in 40 minutes. `dl_mf_row` places its 16 MACs on an even 4 x 4 grid with `syn/pnr/macro_grid.tcl`, with about 30 um of rows between them and to the core edge, because the macro placer put MACs against the core edge and 92 input buffers in front of the pins beside them could not be placed (DPL-0036). The `dl_las` parent places its lanes, its pool and its 28 register files with `syn/pnr/las_macros.tcl`, because the macro placer left no rows between the register files for the buffers of their clock tree (Clock trees).

`dl_tile_iq` runs `syn/pnr/macro_pins.tcl` before its pins are placed. It leaves out of pin placement each part of the die edge that lies within 10 um of a macro and its halo, where the buffers in front of a pin find no rows, because the hold buffers in front of its inputs beside the RAM columns could not be legalized at CTS (DPL-0036). The script is not used by the other designs yet, because the only other design that ran with it, `dl_tile_turns`, then diverged in global placement (GPL-0305), and the cause is not known. The two blocks of `dl_tile` also put their clock pin at the middle of the bottom edge (`syn/pnr/tile_pins.tcl`, `syn/pnr/clock_pin.tcl`). Placed freely, the clock pin of `dl_tile_turns` sat far from its sinks, and the wire from it took about 320 ps of a clock insertion of 730 to 987 ps. `dl_tile_turns` now places only its clock pin.

### Port slacks at the current budgets

`make pnr-synth UNIT=<unit> BUILD=build/h5 PNR_CORES=2` was run for every unit on the RTL with the unit edges registered, and OpenSTA timed each partition's netlist at WC with ideal clocks and no wires, against the budgets of Constraints. A negative figure is a path that must still be fixed in the RTL. The units `dl_regs`, `dl_jobq` and `dl_cmpl` were measured on their RTL of the same day, which other changes were still touching. The rows of `dl_dma` and `dl_jobq` were measured again after the changes to `dl_dma_wr` and to the reservation of `dl_jobq_cell` in the second table, with `make pnr-synth UNIT=dl_dma` and `UNIT=dl_jobq`. The rows of `dl_las`, `dl_tile` and `dl_dma_rd` were measured again after their thin margins were widened (second table). The same unchanged path can move by about 50 ps between two syntheses, because ABC maps the logic around it differently.

The `dl_chan` rows were measured again once its block edges were registered (below), with `make pnr-synth UNIT=dl_chan PNR_CORES=2` in 23 min 40 s and at most 449 MB beside other runs. Before that, `dl_chan_front` missed by 787.3 ps (the MAC array results into the pair sums of `dl_chan_gram`, and 750.1 ps from `chan_h_data` into the beat peak), `dl_chan_ldl` by 974.1 ps (the MAC array results and `lambda` into `dl_chan_dotsum`, and 692.5 ps from the A results into the lower triangle store), `dl_chan_anorm` by 531.8 ps on its input side (`row_shift` into the rounding) and 765.1 ps on its output side (`peak_bits` from the entry magnitude), and the parent by 745.7 ps (`chan_h_data` into the beat peak of `dl_chan_front`). `a_frac` of `dl_chan_ldl` left with +70.9 ps. In the parent the array's results now reach `dl_chan_front` and `dl_chan_ldl` with at least +1,186.9 ps, and in `dl_chan_result` the row shift runs from the peaks of the `dl_chan_anorm` blocks back into them with +1,657.7 ps (`report_checks` on the partition netlists with the block models).

The `dl_mf` rows were measured again once its block edges were registered, with `make pnr-synth UNIT=dl_mf PNR_CORES=2`.

| Partition | Cells | In to flop (ps) | Flop to out (ps) | In to out (ps) | Flop to flop (ps) | Hold (ps) |
|---|---|---|---|---|---|---|
| `dl_las_lane` | 6,644 | +392.4 | +792.4 | none | +1,543.6 | +35.9 |
| `dl_las_pool` | 23,884 | +256.8, `take_allowance` into the registered answers | +317.5, `early_leave` | none | +1,595.1 | +35.9 |
| `dl_las` parent | 37,147 | +282.7, `lre_ready` into the block slot counts | +209.6, the pool's answer through the input register's advance into `mre_ready` | none | +1,650.5 | +34.3 |
| `dl_soft_coord` | 37,040 | +879.6 | +792.4 | none | +1,334.1 | +35.9 |
| `dl_soft` parent | 10,966 | +581.2 | +242.4 | none | +2,280.6 | +35.9 |
| `dl_tile_iq` | 37,536 | +555.4 | +433.7 | none | +2,277.8 | +46.2 |
| `dl_tile_turns` | 32,695 | +197.9, `sinr_block` through the turn lookup into `sinr_wr_turn_reg` | +356.8 | none | +1,648.3 | +46.2 |
| `dl_tile_pack` | 50,408 | +563.7 | +431.1 | none | +2,206.2 | +87.9 |
| `dl_tile` parent | 3,560 | +207.8, `sinr_block` into `dl_tile_turns` | +354.6 | none | +1,608.8 | +45.6 |
| `dl_dma_rd` | 34,296 | +245.1, `rdc_valid` into the command counts | +410.0 | none | +1,946.6 | +35.9 |
| `dl_dma` parent | 22,333 | +243.7, `m_axi_awready` into `dl_dma_wr` | +331.9, `wrd_ready` | none | +1,778.7 | +35.2 |
| `dl_chan_hscale` | 8,417 | +879.6 | +792.4 | none | +1,025.5 | +35.9 |
| `dl_chan_front` | 59,616 | +264.5, `final_phase` into `sigma2` | +374.3, the column store read into `gram_a_im` | none | +782.4 | +35.1 |
| `dl_chan_ldl` | 50,289 | +297.5, `a_hold` into the W store read | +350.9, `op_req` | none | +864.1 | +35.9 |
| `dl_chan_anorm` | 14,019 | +283.3, `c_exp` into the scaled entry | +792.4 | none | +1,343.5 | +35.9 |
| `dl_chan_result` | 29,408 | +464.1, `a_data` into `dl_chan_anorm` | +533.1, `rcp_req_x` | none | +889.0 | +45.6 |
| `dl_chan_cmac` | 26,632 | +879.6 | +792.4 | none | +1,028.3 | +35.9 |
| `dl_chan` parent | 30,989 | +597.2, `blk_valid` into the slot kill marks | +506.3, `blk_ready` | none | +1,025.7 | +35.6 |
| `dl_mf_mac` | 10,813 | +879.6 | +741.2 | none | +1,381.4 | +35.9 |
| `dl_mf_row` | 8,345 | +779.4 | +792.4 | none | +2,030.4 | +34.3 |
| `dl_mf_gd_row` | 15,031 | +426.4, `in_d` into the picks of the grid products | +792.4 | none | +1,932.6 | +35.9 |
| `dl_mf_result_layer` | 19,890 | +879.6 | +750.0 | none | +1,258.8, `x_shift_reg` through the rescale of x and the slice into d0 | +35.9 |
| `dl_mf` parent | 44,525 | +104.4, `mfg_wr_bank` into the registered row shift write, behind the G RAM write addresses on the same port | +263.9, `iq_ready` | none | +1,597.8, `gd_ptr_reg` through the next pointer into the read enable of the G copy | +35.9 |
| `dl_jobq_cell` | 17,254 | -9.2, `cring_prod` through the reservation into `reserved_count` | +475.5 | none | +1,789.2 | +35.9 |
| `dl_jobq` parent | 47,213 | -4.1, `cell_cring_prod` into the cell's reservation | +98.4, `blk_tp` | none | +1,222.7 | +45.6 |
| `dl_regs` | 23,706 | +132.3 | +222.8 | none | +2,022.3 | +45.6 |
| `dl_cmpl` | 12,390 | +91.0 | +197.6 | none | +2,065.0 | +45.6 |

The inputs of `dl_jobq_cell` that stay short of the budget are the ring indices whose changes the cell must see in the same cycle. DRING_PROD now reaches the fetch test through an equality only, but CRING_PROD and CRING_CONS still go through an 11-bit compare with a registered operand, which the flow maps to a carry chain of 500 to 600 ps, and the fetch decision then reaches the slot start and `reserved_count` in about 250 ps more. The figures move by up to 60 ps between runs on small changes of the RTL (-36.9 to -92.4 ps), and a compare written in the RTL as a tree of less-and-equal pairs was mapped back into a chain (-82.0 ps). A further gain needs the slot start and the reserved count to take the fetch from a flop one cycle later, with the busy flags covering that cycle.

The edges were registered as follows, and the unit testbenches and the top-level cases give the same verdicts as before:

| Unit | Change | Cycles |
|---|---|---|
| `dl_las` | an edge register for the REs from dl_mf ahead of the input register, so the pool is asked from flops | one more cycle through the unit |
| `dl_las_pool` | budgets and kills registered at its edge (dl_las hands over its kill input unregistered, so the pool clears a job in the same cycle as before), the decision registered at its outputs in place of the parent's broadcast register, the late charge taken off the low slack bits, the charge's borrow and an RE's entry kept as debts of the next cycle, and every job's answer registered with the take on it or not and picked by the next job behind the registers | a budget is applied one cycle later |
| `dl_las_lane` | the negation of z completed inside the product | none |
| `dl_soft_coord` | inputs registered | one more cycle, `LATENCY` 9 in `dl_soft` |
| `dl_tile` | `tile_ready` no longer compares the offered job | none |
| `dl_tile_iq` | IQ beats take their data, slot and address on `rdd_valid` alone, the H store write is registered | an H beat is written one cycle later |
| `dl_tile_turns` | the tail pointer copied per group of outputs, the SINR record taken on `sinr_valid`, the offer's staging groups and RE count worked out in the cycle before the take, the fit looked up in a table of every size worked out from flops, and the SINR lookup made against a kept end of the block range, with a tree for the lowest match and the offset worked out after the register | none |
| `dl_dma_rd` | kill registered at its edge, dl_jobq and dl_tile commands loaded on a registered grant, and a free command entry takes the granted side's fields and keeps its error address cleared without waiting for the valid | a command can wait one cycle for the grant |
| `dl_cmpl`, `dl_jobq` | the cell windows copied when a completion, read command or turn is loaded, while the cell is busy and its window locked | none |
| `dl_cmpl` | the completion ring base and size copied when a completion is taken, while the cell is busy and its ring registers locked, because the entry address from the ring ports missed its input budget by 3.2 ps after routing | none |
| `dl_jobq_cell` | the cell index from a register, the ring base, size and mask as registered copies, a turn's REs done registered at the edge, the reservation tested on the size bit of its count | none |
| `dl_jobq_cell` | CRING_PROD and CRING_SIZE copied for the reservation, which subtracts the live CRING_CONS from the count of each case of CRING_PROD (kept, stepped with a retire, cleared), the read request and completion record fields loaded whenever their edge register is free, a free slot's record fields held at their start values, the doorbell record pop tested on the window of DRING_PROD, the validator status compared in the parent (`chk_ok`) | none |
| `dl_jobq_cell` | a descriptor counted as fetchable on an equality of DRING_PROD with the consumer index, and the overrun count tested one cycle late, because an overrunning doorbell halts the cell at the edge where it shows | none |
| `dl_dma_wr` | the write sources loaded on a grant register, the W beats passed through a skid register | a source that starts to wait while the grant sits on the other source loads one cycle later |
| `dl_chan_hscale` | inputs registered | one more cycle from the H beat to the column buffers |
| `dl_chan_gram` | the MAC array results registered on entry and then summed in pairs, the H beat of the peak pass registered on entry | none at the ports, the peak pass ends one cycle later and the Gram pass starts as before |
| `dl_chan_ldl` | the hold of `dl_chan_post` applied outside the block, the MAC array results registered on entry in place of the array's output registers, `lambda` copied at block start, `a_frac` registered | none |
| `dl_chan_anorm` | the row peak registered at its output and the row shift at its input | a row of A reaches the dl_mf bank one cycle later |
| `dl_chan` | the dl_mf bank free flags registered | a freed bank is seen one cycle later |
| `dl_mf_mac`, `dl_mf_row` | the operand registers moved from the row into each MAC | none |
| `dl_mf_gd_row` | the negation of a grid product completed in the entry sum, the G words registered a cycle ahead of d0, d0 picking two multiples of each word that are added in the entry sum | none |
| `dl_mf_result_layer` | inputs registered, c~ registered a cycle after c | none at the dl_mf ports (c, x, d0 and G_T x_T leave the layers two cycles after the array result, c~ three) |
| `dl_mf` | `iq_ready` no longer looks at the beat's job, c~, x and d0 taken from the layers by the A product, G_T x_T and G d0 that start before the words reach the context, the G rows of the next G d0 read a cycle ahead, the H read address from copies of the read bank and beat index, the H writes and the row shift writes registered, the beat's job no longer compared with the kill | none |

### Floorplan and placement

The die is sized from `CORE_UTILIZATION`, 40% by default. A unit with many ports needs a longer edge than its cells give, because the pins sit on the die edge at the M4 and M5 track pitch, about 10 pins per micrometre of perimeter. `dl_regs` (3,692 port bits) and `dl_cmpl` (3,205) therefore use 30% and 35%. The macros keep a 2 um halo (`MACRO_PLACE_HALO`).

Timing repair may add buffers up to half the instance count (`syn/pnr/repair_hold.tcl`, run before CTS and global routing), against the tool's default of 20%. While the ports were timed against the ideal clock edge, every input that reached a flop directly needed hold buffers after CTS, and `dl_dma_rd`, which registers the 512-bit read data at its port, met hold only with 9,550 buffers (13.9% of its area) under the raised cap. Timed against the partition's own tree (see Constraints), `dl_dma_rd` has no hold violation at CTS, and `dl_las_lane` needs 3 buffers. The raised cap is kept for the partitions with RAM macros, where the skew between the macro clock pins and the flops is 200 to 300 ps and `dl_tile_iq` took 7,081 hold buffers at CTS.

Global placement runs without timing drive (`GPL_TIMING_DRIVEN = 0`), because it takes most of the placement time on a shared machine and the small units leave hundreds of picoseconds of setup slack after synthesis. Timing repair after placement, CTS and global routing still runs. A unit with a tight path should be run with `GPL_TIMING_DRIVEN=1` in the environment. The `dl_chan_hscale` block sets it in its own config, because without it global routing ended at -0.06 ps on the path from its input port through a 16 x 17 multiply, round and saturate. `dl_mf_result_layer` sets it too, because its first routed run missed setup at WC by 5.8 ps.

### Sign-off

After `finish`, `syn/pnr/signoff.tcl` loads the final database with its extracted parasitics (`6_final.spef`), times it at both corners with propagated clocks and counts the signal nets with at least two pins that carry no routed wire. `syn/pnr/signoff.py` then reads those figures, the flow's final metrics (`6_report.json`) and the router's violation count (`5_2_route.json`), prints one line per run and writes it to `signoff_<design>.txt` in the unit's folder. It also measures the clock tree of each corner, its skew and how far the reference sinks of the port timing lie from its extremes, and counts the resizer's hold buffers. A run passes when every net is routed, the router leaves no DRC violation, no setup or hold slack is negative at WC or BC, and the routed tree keeps within the partition's skew and within the tolerance of its reference sinks. A report, metric or line that the script cannot find or parse fails the run. Every hardened block is signed off the same way before its parent is laid out.

## Netlist checks

Three targets check the synthesized reduced build at gate level. None of them is part of CI.

| Target | Check | Simulator |
|---|---|---|
| `make netlist-synth` | maps `dl_top_reduced` module by module with the steps of `make synth`, joins the modules into `$(BUILD)/synth/dl_top_reduced/netlist.v` and counts the cells of every unit | Yosys |
| `make netlist-sim` | one top-level case (`NETLIST_CASE`) on that netlist, with the testbench's own checks against the model | Verilator |
| `make netlist-reset` | the netlist, started from X, is held in reset for one cycle. Every valid, ready, last, response and interrupt output must be 0 or 1 at the end of reset and on each of the first 16 cycles after it, and the outputs that the interface specification holds at 0 in reset must be 0 | Icarus |
| `make netlist-reset-units` | the same check on the layout netlist (`6_final.v`) of every unit that `make pnr` finished, with its hardened blocks | Icarus |

`make netlist-synth` uses the files and rules of the full-size flow in its own folder, `$(BUILD)/synth/dl_top_reduced/`, so a rerun after an RTL change maps only the modules whose elaborated text changed. `SYN_JOBS` and `SYN_MEM_KB` work as in `make synth`, and the module timing runs are not part of it.

Neither simulator reads the platform's cell models. `$(BUILD)/netlist/cell_models.v` holds a model of every cell of the RVT libraries that has a Liberty function, with the combinational outputs as continuous assignments and the flops as `always` blocks with non-blocking assignments. Verilator evaluates the platform's flop UDPs without non-blocking semantics, so a value would pass through a chain of flops in one clock edge. Both targets generate the file with `syn/netlist/cell_models.py` from the platform's Liberty files of the worst-case corner, so no PDK data is kept in the repository. The latches, the flop with set and reset, and the clock gate have no model, and the netlist uses none of them. `syn/netlist/inline_cells.py` then writes every cell instance of the netlist as its function, in place, so the simulators see the same wires and registers but no cell instances, which takes a fraction of the memory (see Netlist check results).

For Verilator the functions are continuous assignments. Verilator needs about 5 KB per cell just to parse the netlist, and the first pass of `--hierarchical` reads the whole design before it splits it, so `run_sim.sh` builds each unit below `dl_top_reduced` on its own as a library (`--lib-create`). A unit here is the first module down from the top whose subtree holds at most 300,000 cells in its unique modules. Inside a library, every module that appears more than once in the flattened design is verilated once, as a hierarchical block. The testbench build then reads only the top's own modules and the libraries' wrappers. A library whose source has not changed is kept from the last build. `LIBRARY_JOBS` (default 1) libraries are built at a time, each with `BUILD_JOBS` (default 2) compiler processes.

For Icarus every combinational cell becomes an instance of a UDP of its type, whose rows are the prime implicants of the function and of its inverse. An unknown input therefore gives X only where the output of the cell depends on it, as in the cell itself, which is less pessimistic than a model of gate primitives. The flops of a module are updated in one `always` block per clock, because Icarus merges equal events in time quadratic in their number.

The platform has no usable models of the RAM macros, so `syn/netlist/fakeram_models.v` gives every macro of the RAM views a behavioural model with the pins of its LEF and Liberty views. The models read as X wherever the views leave the result open: the output after a cycle without a read, a read of the word written in the same cycle, and any access with an unknown enable or address (which also spoils the whole array). A netlist that relies on any of these shows it in Icarus. Verilator has no X, so there the same cases read as random values, which the model comparison of `netlist-sim` catches when they matter.

`make netlist-reset-units` is unchanged and takes the platform's cell models, with `empty.v` for the physical cells of the layout netlists.

The default case of `netlist-sim` is `las_budget_reduced`, which `syn/netlist/budget_case.py` writes from the model into `$(BUILD)/netlist/cases/`, because none of the committed reduced cases runs out of its iteration budget. It is a las job of 16 streams and 4 layers (64QAM and 256QAM), 1 PRB of 2 symbols, cap 8, whose budget of 23 iterations runs out at RE 12 of 24. RE 12 gets an allowance of 1, does not converge and is degraded, and the 11 REs after it get none, so the completion reports 23 iterations and 12 degraded REs. Before that, the budget left no longer covers a full cap for the third RE while the first two are searching, so REs wait for the budget pool as well. Any committed case can be run instead, for example `NETLIST_CASE=dv/tests/cases/las_mixed_qm_reduced`.

`netlist-sim` runs `dv/tb/tb_top.sv` from a copy in the build folder. Two lines differ, because `dl_top` is no longer a module of its own in the netlist. The AXI checker is bound to `dl_top_reduced`, and the performance monitors, which probe signals inside the units, are left out. A case passes as in `make test`, when the run ends with its `PASS` line.

The reset check writes its own testbench from the ports of the netlist's top, and stops if the port declarations it reads do not match the module's port list. Every input other than `clk` and `rst_n` is held at 0. The interface specification asks for a reset of at least one cycle, so `rst_n` is low for exactly one rising edge. A run without reset (`--reset-cycles 0`) of the `dl_regs` netlist shows 102 unknown values over the 17 cycles, which confirms that the check sees X.

`NETLIST_TOP` runs the reset check on one module of the netlist and the modules below it (`make netlist-reset NETLIST_TOP=dl_dma`), with the module names of `$(BUILD)/synth/dl_top_reduced/modules.txt`. Its inputs are then held at 0 as well, so an unknown value that another unit would send it is not seen.

## Layout results

### Runs under the present budgets

These runs lay out the RTL of this version under the budgets of Constraints (900 ps a side), each block with the steps that `make pnr UNIT=<unit>` runs for it, from a queue beside simulations on the same 8-core machine with 23 GB and 2 flow threads per run. Every partition that `make pnr-synth` still finds failing (Partition, Port slacks at the current budgets) was left out, because repair after placement cannot recover hundreds of picoseconds.

| Unit or block | Attempt | Cells | Cell area, utilization | WC setup WNS / TNS (ps) | BC hold WNS (ps) | Hold buffers | Clock tree WC, BC (ps) | Routed nets, DRC | Verdict |
|---|---|---|---|---|---|---|---|---|---|
| `dl_las_lane` | 1, on the RTL before its z input was reworked | 7,169 | 903.9 um2, 42.3% | -115.5 / -429.8, from `z` into the magnitude | +11.4 (WC +26.2) | 49 | 112.2 to 131.6, 60.8 to 75.0 | 6,803 of 6,803, 0 | not signed off, setup at WC |
| `dl_las_lane` | 2 | 7,291 | 913.2 um2, 42.2% | +240.7 / 0 | +1.1 (WC +24.1) | 26 | 110.5 to 132.2, 59.4 to 75.3 | 6,923 of 6,923, 0 | signed off |
| `dl_chan_hscale` | 1, on the RTL before its inputs were registered | 11,428 | 1,159.2 um2, 50.1% | -1,014.6 / -31,960.2, from the H inputs into the scaling | +2.3 (WC +69.9) | 0 | 50.0 to 54.6, 27.0 to 29.7 | 11,036 of 11,036, 0 | not signed off, setup at WC |
| `dl_chan_hscale` | 2 | 8,555 | 936.7 um2, 39.9% | +649.1 / 0 | +2.7 (WC +32.5) | 0 | 72.6 to 85.1, 41.4 to 50.2 | 8,157 of 8,157, 0 | signed off, after one run that stopped at CTS on its port skew (14.0 ps against 10, now 15) |
| `dl_mf_gd_row` | 1, on the RTL before its entry sum was reworked | 16,862 | 1,997.9 um2, 43.5% | -438.0 / -59,104.2, from `in_d` into the grid products | +1.6 (WC +69.9) | 5 | 111.1 to 128.9, 61.9 to 73.9 | 16,310 of 16,310, 0 | not signed off, and not laid out again because `make pnr-synth` still gives -385.3 |
| `dl_mf_mac` | 1 | 11,828 | 1,405.5 um2, 58.0% | +597.2 / 0 | +10.3 (WC +23.5) | 343 | 107.7 to 143.3, 60.5 to 87.9 | 11,437 of 11,437, 0 | signed off, after one run that stopped at CTS on its port skew (75.6 ps against 20, now 80, with the operand registers in the block) |
| `dl_las_pool` | 1 | 22,030 | 2,681.6 um2, 39.8% | -20.5 / -94.0 | +4.0 (WC +26.9) | 4 | 165.8 to 193.2, 94.9 to 113.2 | 20,981 of 20,981, 0 | not signed off, setup at WC |
| `dl_las_pool` | 2, with `GPL_TIMING_DRIVEN=1` in the environment | 22,030 | 2,681.6 um2, 39.8% | -20.5 / -94.0 | +4.0 (WC +26.9) | 4 | 165.8 to 193.2, 94.9 to 113.2 | 20,981 of 20,981, 0 | not signed off, setup at WC. Every figure equals the first attempt, so the setting did not change the placement, and the pool keeps only +0.6 ps in `make pnr-synth` |
| `dl_chan_cmac` | 1 | 28,382 | 3,316.8 um2, 41.4% | +613.0 / 0 | +19.3 (WC +20.9) | 240 | 136.2 to 161.4, 80.3 to 100.6 | 27,309 of 27,309, 0 | signed off |
| `dl_regs` | 1, on the RTL before its overrun check was split per cell | 27,579 after global routing | 3,225.8 um2, 35.4% | -1,532.3 / -49,040.9 after global routing, from `rst_n` to `s_axil_wready`, and 442 more endpoints from `cell_dring_cons` at up to -129.8 | met after global routing | 2 | 226.7 to 260.0, 149.1 to 176.6 at CTS | stopped in detailed routing, 10,467 violations after the first pass at 8.8 GB | not signed off. The overrun check was then split per cell (`make pnr-synth` +53.0 to +132.3 ps), but the reset path stays (README, known issues) |


Runs of this version with the port timing that counts a block's sinks at its pin plus its internal latency, the port skew set from the tree that CTS measures and hold repair aiming 10 ps beyond zero (the README gives the figures): `dl_cmpl` signed off as a unit (+30.3 ps setup at WC, +8.1 ps hold at BC, 2,192 hold buffers), `dl_las_pool` signed off on its widened margins (+59.4 ps, no hold buffer) and `dl_soft_coord` again (+605.1 ps). The `dl_las` parent reached global routing with setup -411.1 ps at WC and a tree of 211.7 ps, whose latest sinks are the flops inside its blocks, 82.2 ps after its own latest flop. The `dl_soft` parent stopped at CTS, where its register files see the clock at 674.9 ps and the flops of its blocks at up to 1,135.8 ps, setup was -731.0 ps before hold repair and hold repair reached its cap of 13,421 buffers. In both parents the tree itself, not the way it is measured, is what misses now: CTS balances only the average of the macro tree against the flop tree. `dl_dma_rd` ended global routing at -0.4 ps, and its detailed routing and the `dl_las` parent's were stopped at the end of the runs. Earlier runs of `dl_las` on this version also showed the pool at -20.5 ps before its margins were widened, and `dl_cmpl` at -3.2 ps before its ring copy and then at -0.3 ps hold at BC before the hold margin.

### Runs under the earlier budgets

Each signed-off row below is the `signoff_<design>.txt` line that `syn/pnr/signoff.py` wrote after the steps that `make pnr UNIT=<unit>` runs for that partition (the flow up to `generate_abstract` for a block or `finish` for a unit, then `syn/pnr/signoff.tcl`). The other rows give the last stage that the partition's best attempt reached, from the flow's metrics of that stage and `clock_insertion.txt` (attempts table). Every run in the table times its ports against its own clock tree after CTS, but under the earlier port budgets, which set 900 ps of maximum delay and so left each side 2,100 ps, and on the RTL of its own commit. None of these sign-offs holds for this version, whose runs are in the table of the next section. A parent whose blocks had not finished took each block's abstract from the block's CTS or global routing (`ABSTRACT_SOURCE` of the flow), which has the pins of the final one and timing from estimated wires. The partitions were run from a queue with 2 flow threads each, with one or two detailed routes at a time beside other builds, on an 8-core machine with 23 GB. The cell count includes the hold buffers and taps, the cell area is that of the placed cells and the utilization is of the core. The hold buffers are those that the resizer added at CTS and global routing, and the clock tree gives the earliest and the latest sink at each corner after routing.

| Unit or block | Cells | Cell area, utilization | WC setup WNS / TNS (ps) | BC hold WNS (ps) | Hold buffers | Clock tree WC, BC (ps) | Routed nets, DRC | Detailed routing | Verdict |
|---|---|---|---|---|---|---|---|---|---|
| `dl_cmpl` | 23,653 | 2,889.6 um2, 40.1% | +590.2 / 0 | +30.7 (WC +68.7) | 0 | 157.0 to 190.3, 89.0 to 110.9 | 23,940 of 23,940, 0 | 28 min, 7.1 GB | signed off |
| `dl_las_lane` (block of `dl_las`) | 7,099 | 897.4 um2, 42.0% | +958.5 / 0 | +24.9 (WC +22.6) | 3 | 113.2 to 136.8, 61.0 to 79.0 | 6,737 of 6,737, 0 | 21 min, 2.7 GB | block signed off |
| `dl_mf_mac` (block of `dl_mf_row`) | 11,360 | 1,345.6 um2, 56.7% | +262.1 / 0 | +32.6 (WC +34.0) | 0 | 92.0 to 106.0, 50.4 to 60.9 | 10,981 of 10,981, 0 | 13 min, 3.9 GB | block signed off |
| `dl_mf_gd_row` (block of `dl_mf`) | 16,151 | 1,904.4 um2, 41.4% | +581.6 / 0 | +32.1 (WC +100.6) | 0 | 111.3 to 128.4, 61.9 to 74.1 | 15,594 of 15,594, 0 | 31 min, 5.0 GB | block signed off |
| `dl_las_pool` (block of `dl_las`) | 22,884 | 2,754.4 um2, 39.5% | +34.6 / 0 | +28.2 (WC +20.4) | 0 | 163.6 to 191.5, 92.9 to 110.0 | 21,817 of 21,817, 0 | 33 min, 7.4 GB | block signed off |
| `dl_chan_hscale` (block of `dl_chan_front`) | 8,657 | 929.8 um2, 40.2% | +69.7 / 0 | +32.0 (WC +99.6) | 0 | 50.2 to 55.5, 27.2 to 30.2 | 8,265 of 8,265, 0 | 20 min, 3.5 GB | block signed off |
| `dl_mf_result_layer` (block of `dl_mf`) | 19,336 | 2,073.3 um2, 39.8% | +47.8 / 0 | +23.6 (WC +51.7) | 0 | 118.2 to 147.2, 66.3 to 86.6 | 18,639 of 18,639, 0 | 28 min, 7.8 GB | block signed off |
| `dl_regs` | 26,825 | 3,123.8 um2, 35.1% | +444.9 / 0 | +28.5 (WC +92.8) | 0 | 184.5 to 214.2, 109.0 to 129.0 | 26,855 of 26,855, 0 | 63 min, 10.9 GB | signed off |
| `dl_mf_row` (block of `dl_mf`) | 26,391, and 16 MACs | 43,937.3 um2, 66.6% | +972.0 / 0 | +3.5 (WC -12.2, TNS -25.9) | 5,640 | 288.9 to 516.3, 235.8 to 330.6 | 20,064 of 20,064, 0 | 38 min, 12.3 GB | not signed off after four attempts, hold at WC, and its input reference sink 17.2 ps off the earliest sink at WC |
| `dl_chan_cmac` (block of `dl_chan`) | 28,142 | 3,299.3 um2, 41.2% | +616.8 / 0 | +24.9 (WC +21.0) | 0 | 136.4 to 160.8, 80.4 to 100.2 | 27,069 of 27,069, 0 | 26 min, 8.1 GB | block signed off |
| `dl_jobq_cell` (block of `dl_jobq`) | 19,781 | 2,566.8 um2, 45.1% | +667.2 / 0 | +32.2 (WC +53.1) | 0 | 161.4 to 185.5, 90.5 to 107.9 | 19,603 of 19,603, 0 | 28 min, 6.0 GB | block signed off |
| `dl_chan_anorm` (block of `dl_chan_result`) | 13,753 | 1,506.2 um2, 39.9% | +121.9 / 0 | +30.6 (WC +71.2) | 0 | 117.1 to 137.1, 65.2 to 81.2 | 13,168 of 13,168, 0 | 51 min, 7.8 GB | block signed off |
| `dl_dma_rd` (block of `dl_dma`) | 38,671 after global routing | die at 30% | +361.9 after global routing | +29.0 after global routing | 0 | 270.8 to 311.5, 179.5 to 212.6 at CTS |  | killed for memory after 41 min at 13.5 GB, 13,906 violations after the first pass | not signed off after four attempts |
| `dl_tile_pack` (block of `dl_tile`) | 56,359 after global routing |  | +965.7 after global routing | +45.8 after global routing | 0 | 309.1 to 371.0, 209.0 to 258.9 at CTS |  | killed for memory after 28 min at 12.5 GB, beside a second route | not signed off, first attempt |
| `dl_soft_coord` (block of `dl_soft`) | 39,197 after global routing |  | +224.1 after global routing | +21.7 after global routing | 0 | 267.1 to 329.9, 176.4 to 229.9 at CTS |  | stopped after 14 min to free the machine | not signed off on the block grid (signed off on the flat grid before) |
| `dl_tile_turns` (block of `dl_tile`) | 92,152 after CTS, and 100 register files |  | +174.2 after CTS | met after CTS | 19,173 | 628.5 to 907.4, 415.9 to 638.1 at CTS | 843 overflows after global routing |  | not signed off after five attempts, global routing |
| `dl_tile_iq` (block of `dl_tile`) | 88,227 after CTS, and 128 register files |  | +517.6 after CTS | met after CTS | 3,700 | 527.0 to 699.8, 365.4 to 511.5 at CTS |  |  | not signed off after five attempts, global routing stopped |
| `dl_chan_ldl` (block of `dl_chan`) | 53,354 after CTS, and 18 register files |  | -0.9 after CTS | met after CTS | 2 | 360.9 to 448.1, 259.9 to 318.4 at CTS | 462 overflows after global routing |  | not signed off after two attempts, global routing |
| `dl_chan_front` (block of `dl_chan`) | 88,588 after global routing, and 16 blocks | die at 35% | -424.9 / -157,943 after global routing | +13.7 after global routing | 5,432 | 682.5 to 1,048.7, 489.4 to 768.4 at CTS |  |  | not signed off after two attempts, setup |
| `dl_chan_result` (block of `dl_chan`) | 38,608 after global routing, and 4 blocks |  | +266.8 after global routing | +6.1 after global routing | 3,358 | 410.1 to 573.3, 283.1 to 423.4 at CTS |  | stopped in its first pass at 11.2 GB to keep memory for a CI run | not signed off, first attempt |
| `dl_las` (parent) | 55,169 after global routing, blocks and register files included |  | +0.7 / 0 after global routing | +0.1 after global routing | 798 | 535.7 to 663.2, 358.0 to 469.2 at CTS |  | killed for memory after 12 min at 11.4 GB | not signed off, seventh attempt |
| `dl_jobq` (parent) | 61,301 after placement, and 8 blocks |  | -141.2 / -7,499.7 after CTS | met after CTS | 3,453, 150 of them unplaced | 507.9 to 827.3, 403.4 to 572.8 at CTS |  |  | not signed off, fourth attempt, detailed placement failed (DPL-0036) |
| `dl_dma` (parent) | 38,342 after CTS, and 1 block |  | -251.2 / -315.0 after CTS | -45.3 after CTS | 11,452 | 268.6 to 643.7, 194.7 to 413.1 at CTS |  |  | not signed off after two attempts |
| `dl_soft` (parent) | 38,894 after global routing, 4 blocks and 14 register files |  | +290.2 after global routing | -80.8 (TNS -262.4) after global routing | 13,063 | 689.5 to 1,078.1, 484.5 to 784.0 at CTS |  |  | not signed off after two attempts, hold |
| `dl_mf` (parent) | 166,470 after CTS, blocks and register files included | die at 65% | -1,628.7 / -407,932 after CTS | -652.2 after CTS | 24,761 | 1,404.9 to 2,342.4, 1,023.4 to 1,764.0 at CTS |  |  | not signed off after two attempts |
| `dl_tile` (parent) | 45,540 after placement, and 3 blocks |  |  |  |  | 1,317.2 to 2,582.6, 988.6 to 2,073.2 at CTS |  |  | not signed off, first attempt, stopped after CTS on its skew |
| `dl_chan` (parent) | 85,120 after placement, and 11 blocks |  |  |  |  | 1,559.6 to 3,493.3, 1,201.9 to 2,807.4 at CTS |  |  | not signed off, first attempt, stopped after CTS on its skew |

No unit other than `dl_regs` and `dl_cmpl` has been signed off, because each needs its parent laid out after its blocks. Every parent has now been taken at least through CTS, and each misses on its clock tree: CTS balances a block's clock pin by the block's internal latency, and the port timing counts the early pins as skew and as hold pessimism (Clock trees). The two paths that crossed a block edge twice in one cycle are registered, the budget query of `dl_las` inside the pool and the requests of the `dl_jobq` cells at the cell's edge (Partition), and `dl_jobq` went from -1,734.3 ps to -141.2 ps after CTS. Detailed routing of partitions of 35,000 to 60,000 cells grew past 11 GB here with two threads and was killed for memory whenever a second large job ran beside it.

### Clock trees

With the ports timed against the partition's own tree, the depth of a tree matters only through its skew within a corner and through the paths between its sinks. Most partitions have trees of 3 to 5 buffers and a skew of 17 to 51 ps (`syn/pnr/config.mk`). Partitions whose RAM macros or hardened blocks spread over the die are the exception. CTS builds one tree for the macro clock pins and one for the flops, and its latency balancing compares only the average arrival of the two (in `dl_tile_turns` 559 ps for the macros and 633 ps for the flops at WC, so it added two delay buffers at the macro root). The spread inside the macro tree is what hurts: its H-tree stops splitting once a region holds no more sinks than the fanout limit of its buffers, 15 when the design sets none, so the 52 macro clusters of `dl_tile_turns` got two levels, one buffer drove up to 15 clusters over up to 120 um of wire, and the macro pins saw the clock from 443 to 719 ps. Buffer spacing, cluster size, macro clustering, `-balance_levels` and static layers all left 288 to 540 ps. We set a fanout limit on the design for CTS only (`syn/pnr/clock_fanout.tcl`, `DL_CTS_FANOUT` in the partition's config) and lift it again afterwards, because repair after global routing would buffer every larger data net. OpenSTA cannot remove a fanout limit, so `4_cts.sdc` carries one of 1,000,000. The limit brought `dl_tile_turns` from 305 to 159 ps on its earlier die, `dl_tile_iq` from 235 to 144 ps and `dl_mf_row` from 368 to 269 ps. The RAM macros' Liberty views carry no clock tree latency of their own.

The `dl_las` parent had two more causes. The macro placer had packed its 28 register files into one block 4 um apart, so their 2 um halos left no row between them, and detailed placement moved the leaf buffers that CTS had put inside the block up to 92 um away. With the fanout limit of 4, `report_clock_latency` gave the same tree 148 ps of skew before legalization and 423 ps after it. `syn/pnr/las_macros.tcl` now places the lanes along the bottom and top edges, the pool at the middle of the right edge and the register files in column pairs between them, whose pins face a shared channel with rows in it, as in `macro_columns.tcl`. Every macro keeps 17 um to the core edge. Second, a hardened block carries the latency of its own tree in its timing model (a clock tree path of 113 to 137 ps for a lane and 164 to 192 ps for the pool at WC). CTS reads it and balances the macro tree against the flop tree by the arrival plus that latency, so the clock pins of the lanes and the pool came about 50 ps ahead of the flops. While the port timing counted from the arrival at the clock pins, one buffer in front of the clock pin of each lane and of the pool moved them back among the flops, and with the fanout limit of 4 and macro clusters of at most 10 um across (the default had grouped sinks up to 171 um apart, three lanes and the pool on one leaf buffer), the tree reached its sinks from 535.7 to 663.2 ps at WC and from 358.0 to 469.2 ps at BC. The port timing now takes the lanes' and the pool's sinks at the pin arrival plus their internal latency (Constraints), so that buffer is no longer placed.

The skew that the `dl_las` parent can afford is set by the pool inputs that come straight from its ports. The pool needs its budget inputs (`budget_valid`, `budget_job`) 1,824 ps before its clock pin at WC and holds them 44 ps after it at BC, which left a narrow window beside the input delay of that run (900 ps) plus the skew, and a hold buffer on these paths costs about twice its BC delay at WC. They missed setup after CTS repair by 45.4 ps at a port skew of 190 ps and by 24.6 ps at 160 ps, and met it at 135 ps and at 125 ps. After global routing the tree of these settings is tighter (87.4 ps at WC), but its latest sink, the flop `engine_take_job[0]`, lies 16.1 ps after the output reference at WC and 16.9 ps at BC, where the sign-off allows 10 ps, although at CTS it lay before the reference sink.

The other parents show the same effect of the blocks' internal latency, larger. CTS balances a block's clock pin by the latency from that pin to the block's own flops, which its timing model carries, so the pin sees the clock that much before the parent's flops. The port timing measures the tree at the pins, so it counts the difference as skew: 375.1 ps in the `dl_dma` parent (the pin of `dl_dma_rd` at 268.6 ps against flops up to 643.7 ps at WC), 388.6 ps in `dl_soft`, 366.2 ps in `dl_chan_front` with the tree settings of `dl_las` (521.0 ps without them), 319.4 ps in `dl_jobq`, 937.5 ps in `dl_mf`, whose `dl_mf_row` blocks hold blocks of their own, and 1,265.4 ps in `dl_tile`, whose blocks' internal latencies differ by hundreds of picoseconds. The maximum delays grow by that skew, and the minimum delay of every input counts from the early block pin, so an input that reaches a flop of the parent is treated as arriving a block latency early and needs hold buffers worth it: 11,452 in the `dl_dma` parent, which still missed hold by 45.3 ps and setup by 251.2 ps after CTS, and 24,761 in `dl_mf`. Balancing the block pin as a plain sink (`-no_insertion_delay`) gave `dl_dma` a skew of 118.8 ps, but then the block's own flops capture a block latency late, and hold repair stopped at its cap of 13,472 buffers. Neither end is right for a parent. The tree now stays balanced at the blocks' flops, as CTS builds it, and the port timing takes a block's sinks at the pin arrival plus the block's internal latency, with its reference sinks among the parent's own flops (`syn/pnr/clock_insertion.tcl`, Constraints). The parent figures of the attempts table before this change count the early block pins.

`clock_insertion.tcl` used to find the extremes of a tree with `report_clock_latency`, which picks its earliest and latest sink by the arrival plus a block's internal latency but prints the arrival alone. With blocks among the sinks it reported 103.1 ps for a `dl_las` tree whose clock pins saw the clock from 440.7 to 658.1 ps, and for another a latest sink earlier than the earliest. The extremes are now taken from the arrival at the clock pin of every register and RAM macro and, for a block, the arrival at its pin plus the clock tree paths of its model, the least and the most. On the tree of `dl_las_lane`, which holds no block, both give the same figures.

The first attempt of `dl_mf_row` showed that blocks can hold blocks: the platform's grid for a parent of blocks connected the 16 MAC blocks from M6 (PDN-0110 left 8 VSS vias between M5 and M6 out, all on one row), and the run went on to placement, where the macro placer had put MACs against the core edge (DPL-0036, as above). The macro placer took 15 minutes for the 16 MACs on this loaded machine. The second attempt, with the MACs on a grid, placed, and then missed hold at CTS by 651.2 ps at the operand registers (`a_re_reg`), whose inputs come straight from the ports. Hold repair reached its cap of 13,408 buffers over 1,091 endpoints. The die of `dl_mf_row` is 386 um wide at 40% utilization, because each MAC block is itself laid out at 40%, and its clock tree has 8 buffers from the pin to every flop, so the flops see the clock far later than the 50 ps minimum input delay allows for. This is the same miss as in `dl_tile_turns`. A third attempt should give blocks of blocks a much higher utilization (the MACs are 97% of the cell area), which shrinks the die and the tree, and would shrink the `dl_mf` parent as well.

A change to any source file (`rtl/*.v` or the RAM views in `syn/asap7/`) makes the flow synthesize every partition again, because its synthesis depends on all of them. The new RAM mapping cost `dl_las_lane` and `dl_jobq_cell` their finished global routing in this round.

In the earlier rounds the blocks other than `dl_las_lane` were laid out with the platform's flat power grid and routing up to M7, and the parents of `dl_las` and `dl_jobq` stopped in their power grid on them: first on the core ring, which needs the core margin that the configuration now sets (PDN-0351), then on the blocks (PDN-0233 for the lanes of `dl_las`, which had no shapes the parent's grid reaches, and PDN-0006 for `dl_jobq_cell`, whose M7 wiring blocks the parent's M6 straps). Their figures on the flat grid were `dl_jobq_cell` +48.5 ps setup and +24.3 ps hold (44 min and 6.4 GB of detailed routing), `dl_soft_coord` +415.7 ps and +29.1 ps (2 h 13 min, 11.8 GB), `dl_chan_hscale` +63.3 ps and +51.1 ps (18 min, 3.2 GB), and `dl_mf_mac` +392.5 ps and +28.2 ps (52 min, 4.0 GB).

The attempts, in the order they ran (the third ones under the port timing of this version):

| Partition | Attempt | Outcome | Best figures |
|---|---|---|---|
| `dl_jobq_cell` | 1 | CTS stopped at the hold buffer cap (RSZ-0060) | hold -64.3 ps, with 3,263 buffers. 1,279 endpoints failed at WC, every one from an input port, 768 of them from `rdd_data`, whose bits went to both the descriptor register and a noise word |
| `dl_jobq_cell` | 2 | signed off (table above) after the cell registered its read data, read status and cycle count at its edge | 1,005 failing endpoints before repair, 3,544 hold buffers |
| `dl_jobq` parent | 1, 2 | hierarchy check on the block's parameters, then the power grid | 40,686 cells after synthesis |
| `dl_dma_rd` | 1 | CTS stopped at the default buffer cap (RSZ-0060) | hold -95.3 ps, TNS -24,217 ps, 7,682 buffers |
| `dl_dma_rd` | 2 | hold met at CTS with 9,550 buffers, then detailed routing paused for memory most of the time and stopped | see the table above |
| `dl_soft_coord` | 1, 2, 3 | detailed routing killed for memory at 8.5 and 7.0 GB, then signed off (table above) | |
| `dl_las` parent | 1, 2, 3 | hierarchy check on the lane's parameters, then the core ring (PDN-0351), then the lanes' grid (PDN-0233). With the lane on the block grid the power grid was built and global placement started | 72,682 cells |
| `dl_chan_anorm` | 1, 2 | detailed routing killed for memory after 70 minutes at 7.8 GB, and stopped in its first pass | 6 violations left, WC setup +42.1 ps, hold +22.2 ps after global routing (14,712 cells) |
| `dl_chan_alane` | 1 | global routing only | WC setup +617.2 ps, hold +25.7 ps (36,592 cells) |
| `dl_chan_hscale` | 1 | global routing ended at -0.06 ps setup without timing drive | a second run with timing-driven placement signed off |
| `dl_tile_iq` | 1, 2 | CTS legalization failed (DPL-0036), 39 and then 2,144 cells unplaced, mostly hold buffers at the input pins in front of the macro columns | hold +0.052 ps before legalization, 82,164 cells |
| `dl_tile_turns` | 1, 2 | stopped in CTS, then hold unrepaired (RSZ-0066) | hold -381.9 ps, TNS -177,056 ps over 4,079 endpoints, with 730 to 987 ps of clock insertion at WC, of which the wire from the clock pin takes about 320 ps |
| `dl_tile_turns` | 3 | stopped after CTS: repair left setup -13.7 ps at the output `turn_ready` and hold -91.4 ps at a data input of a SINR RAM macro (RSZ-0066, TNS -13,720 ps), across the 305 ps skew between the macro clock pins and the flops | CTS skew 304.7 ps at WC, 247.9 ps at BC |
| `dl_tile_iq` | 3 | hold met at CTS with 7,081 buffers and legalized, the pins kept off the edges beside its RAMs; global routing was still removing overflow at its 18th of 30 extra iterations when it was stopped to free memory | CTS hold +0.012 ps, skew 234.5 ps |
| `dl_dma_rd` | 3 | no hold violation at CTS (9,550 hold buffers before); detailed routing was killed for memory after 45 minutes at 12.1 GB, with 13,539 violations in its first optimization pass | |
| `dl_las_pool` | 1 | setup +1.48 ps after CTS (the output `resolve_allowance` through the budget query), global routing finished; detailed routing was killed by the kernel for memory after 43 minutes (6.5 GB, with two other routes beside it), with 1,045 violations in its second optimization pass | |
| `dl_las_pool` | 2 | routed with no DRC violation, 0 hold buffers, but setup -7.1 ps (TNS -14.1 ps) at WC after routing | table above |
| `dl_mf_result_layer` | 1 | routed with no DRC violation and no hold buffer, but setup -5.8 ps (TNS -6.5 ps) at WC | |
| `dl_mf_result_layer` | 2 | signed off (table above) with timing-driven global placement | |
| `dl_las_pool` | 3 | signed off on the RTL before its query was registered, with timing-driven global placement and repair aiming 20 ps beyond zero at CTS and global routing | WC setup +46.5 ps, hold +24.7 ps at BC, no hold buffer, 18,815 cells |
| `dl_las` parent | 4 | on the RTL before the pool's query was registered, with the lanes and the pool as blocks (35,342 cells after synthesis, 65 macro clock pins, 56 of them on 28 register files): CTS skew 253.1 ps at WC and 40.4 ps at BC, setup -620.0 ps at `u_pool/take_valid` after CTS and -694.3 ps (TNS -3,395.7 ps) after global routing, hold met after 8,390 buffers; stopped before detailed routing. The path runs from `in_job_reg` through the pool's query (1,134 ps inside the block) and the engine dispatch back into the pool's tables (1,182 ps of setup inside the block), 3.6 ps of slack with ideal wires, and placement added about 1,200 ps of wire and repeaters, so the pool's query was registered (Partition) | setup -694.3 ps after global routing |
| `dl_las_pool` | 4 | signed off (table above) on the registered query | |
| `dl_jobq` parent | 3 | with the eight cells as blocks (43,699 cells after synthesis): CTS skew 303.9 ps at WC and 113.4 ps at BC, then setup -1,734.3 ps at `g_cell[3].u_cell/cmp_ack` and hold -77.4 ps after 2,199 buffers, with more than 400 failing endpoints, mostly the arbiter's registers that take a field of one of the eight cells (`rdc_addr`, `cmp_err_addr`, `cmp_tag`) and the cells' grant and acknowledge inputs. The cells' request outputs and the arbiter's grants cross the block edge both ways in one cycle (from `retire_valid` to `cmp_req` inside a cell, then to `cmp_ack`), so this partition needs the cells' requests registered at their edge; stopped after CTS | setup -1,734.3 ps after CTS |
| `dl_mf_row` | 3 | MACs at 55% and the row at 65%: CTS skew 368.0 ps at WC and 163.3 ps at BC (MAC clock pins at 412 ps, the row's flops up to 780 ps at WC, no delay buffer inserted by the latency balancing), hold repair stopped at its cap with 10,302 buffers and -321.5 ps at the operand registers | hold -321.5 ps at CTS |
| `dl_mf_row` | 4 | the fanout limit of 4 during CTS (Clock trees): skew 269.1 ps at WC and 129.5 ps at BC, hold met at CTS with 5,640 buffers. After detailed routing (37 min, 12.3 GB) no DRC violation and setup +972.0 ps at WC, but hold -12.2 ps (TNS -25.9 ps) at WC, and the earliest sink at WC had moved 17.2 ps from the reference pin of the inputs, beyond the 10 ps tolerance | hold -12.2 ps at WC after routing |
| `dl_chan_hscale`, `dl_chan_cmac`, `dl_chan_anorm` | 1 | on the block grid, skews 5.0, 53.0 and 42.2 ps at CTS; `dl_chan_hscale` signed off (table above) with repair aiming 20 ps beyond zero, after +0.3 ps after global routing without the margin. `dl_chan_cmac` signed off (table above). `dl_chan_anorm` (13,771 cells after synthesis) met setup by only 0.5 ps and hold with no buffer after CTS, and its global routing was stopped at the end of the runs, so it needs the setup margin of `dl_chan_hscale` | `dl_chan_cmac` +616.8 ps |
| `dl_las` parent | 5 | on the registered query: CTS skew 422.7 ps at WC with the fanout limit of 4 (the pool's clock pin latest) and 447.4 ps without it (register files of the engine from 487 to 935 ps). Without the limit, setup after CTS repair was -215.8 ps at `u_pool/budget_valid` (8 endpoints, the path from the unit's input through the budget query, no longer `take_valid`), and hold repair inserted 21,590 buffers, left -106.5 ps and failed detailed placement (DPL-0036) | setup -215.8 ps, hold -106.5 ps at CTS |
| `dl_tile_turns` | 4 | CTS trials on the placement of attempt 3 showed that the latency balancing compares only the average arrival of the macro tree and the flop tree (559 and 633 ps), while the macro tree itself spread from 443 to 719 ps, because its H-tree stopped after two levels at the default fanout limit of 15. Macro clustering, `-balance_levels`, buffer distance, sink clustering and static layers left 288 to 540 ps (one clustering setting crashed OpenROAD). A fanout limit of 4 during CTS (`clock_fanout.tcl`) gave 159.0 ps at WC and, in the flow, setup +18.2 ps and hold +11.7 ps at WC and -0.3 ps at BC after CTS with 2,521 hold buffers, but global routing stalled near 19,500 congested gcells at the pin edges of the RAM columns. Five rows of RAMs at 30% left 3,400 to 6,000 (setup -1.4 ps after CTS), six rows with 15.12 um channels 786 after 25 iterations (setup -80.8 ps), and five rows at 25% with 14 um channels none, with a skew of 205.6 ps, hold met and setup -83.4 ps at WC over 40 endpoints after global routing, from `adm_job` to the output `adm_win_base` without a flop between (timing-driven placement gave -87.4 ps after CTS) | setup -83.4 ps after global routing |
| `dl_tile_iq` | 4 | on the placement of attempt 3 a fanout limit of 8 gave a skew of 144.1 ps, setup +504.1 ps and hold +27.2 ps at WC and 0.0 ps at BC after CTS with 1,176 hold buffers (7,081 before); limits of 3 to 6 gave less skew but put the earliest sink at WC 12 to 14 ps off the earliest at BC, beyond the port tolerance. On six rows of RAMs at 30% with a limit of 6: skew 194.1 ps, setup +383.1 ps and hold -1.3 ps at BC after the last legalization of CTS, 4,181 hold buffers; global routing not run. At 25% with 14 um channels one RAM clock pin saw the clock at 1,028 ps, and that floorplan was not kept | hold -1.3 ps after CTS |
| `dl_las` parent | 6 | CTS trials on the placement of attempt 5 showed that detailed placement moved the leaf buffers of the register files up to 92 um out of their packed block (Clock trees). The register files now sit in column pairs with rows between them (`syn/pnr/las_macros.tcl`), and the tree was measured again from the clock pins (Clock trees, 217.4 ps where `report_clock_latency` had given 103.1 ps). On that placement, at WC: no fanout limit 217.4 ps, a limit of 4 with macro clusters of at most 20 um 180.8 ps, 30 um 181.5 ps and 10 um 148.5 ps, one tree for all sinks (`-no_insertion_delay`) 155.5 ps, smaller flop clusters 204.7 ps, and `-delay_buffer_derate` of 2 and 3 changed nothing. One buffer in front of the macro tree gave 118.0 ps (96.6 ps at BC), two gave 97.7 ps but put the latest sink at BC 23.9 ps off the output reference, and one buffer in front of the clock pin of each lane and of the pool gave 127.5 ps (111.2 ps at BC). CTS in the flow with a port skew of 190, 160 and 125 ps (the last with the buffer in front of the macro tree) left setup -45.4, -24.6 and +4.1 ps at WC at the pool's budget inputs, with hold met after 1,394, 785 and 655 buffers and a legal placement each time (21,590 buffers and DPL-0036 before). Global routing of the last (the flow's `grt` target) left no overflow, setup +2.8 ps at WC, hold 0.0 ps at BC and 316 more hold buffers, but the latest sinks at WC were register file clock pins, 19.5 ps after the output reference (16.9 ps at BC). With the buffers in front of the blocks instead and a port skew of 135 ps, CTS left setup +5.3 ps at WC at `budget_valid`, hold +0.7 ps at WC and 0.0 ps at BC, 770 hold buffers and a legal placement. Global routing left no overflow, 593,879 um of wire, setup +0.7 ps at WC at `budget_valid`, hold +0.1 ps at BC and +24.7 ps at WC with the global routes' parasitics, and 28 more hold buffers. The tree then ran from 467.0 to 554.4 ps at WC (292.7 to 366.8 ps at BC), and its latest sink, the flop `engine_take_job[0]`, lay 16.1 ps after the output reference at WC and 16.9 ps at BC, beyond the 10 ps that sign-off allows. Detailed routing not run | setup +0.7 ps after global routing |
| `dl_chan_anorm` | 3 | on the block grid with timing-driven placement and repair aiming 20 ps beyond zero: signed off (Layout results) | WC setup +121.9 ps, 51 min and 7.8 GB of detailed routing with two threads |
| `dl_tile_pack` | 1 | CTS skew 61.9 ps at WC, setup +978.4 ps and hold +20.2 ps after CTS with no hold buffer, +965.7 ps and +45.8 ps after global routing. Detailed routing was killed by the kernel for memory after 28 minutes at 12.5 GB, with 4,755 violations at 40% of its first pass, beside a second route | setup +965.7 ps after global routing |
| `dl_soft_coord` | 4 | the first run on the block grid: CTS skew 62.8 ps, setup +224.1 ps and hold +21.7 ps at WC after global routing with no hold buffer. Detailed routing was stopped after 14 minutes to give the machine to `dl_dma_rd` | setup +224.1 ps after global routing |
| `dl_dma_rd` | 4 | on a die at 30% for its 1,350 pins: CTS skew 40.7 ps, setup +361.9 ps and hold +29.0 ps after global routing with no hold buffer. Detailed routing ended its first pass with 13,906 violations, as at 40%, and was killed by the kernel for memory at 13.5 GB after 41 minutes, beside a CI run | setup +361.9 ps after global routing |
| `dl_dma` parent | 1, 2 | with the abstract of `dl_dma_rd` from its global routing: CTS skew 375.1 ps at WC from the pin arrivals, because CTS brought the block's clock pin ahead of the flops by the block's internal latency (268.6 ps against up to 643.7 ps), setup -251.2 ps and hold -45.3 ps after 11,452 hold buffers. With the block pin balanced as a plain sink (`-no_insertion_delay`) the skew was 118.8 ps, but hold repair stopped at its cap of 13,472 buffers (RSZ-0060), because the block's internal flops then capture late | setup -251.2 ps after CTS |
| `dl_chan_ldl` | 1, 2 | CTS first stopped on the port reference: the latest sink at WC lay 21.7 ps before the latest at BC and the other way round 10.1 ps, so the reference sinks are now searched among all sinks (Constraints). With that, global routing ended with 496 overflows (M2 298, M3 129) after 30 extra iterations at 30% average use. With placement density 0.45 and a fanout limit of 8 during CTS (skew 87.2 ps, setup -0.9 ps and 2 hold buffers after CTS) it ended with 462 | global routing overflow, 462 |
| `dl_chan_front` | 1, 2 | the macro placer left gaps of 4.4 um between hscale blocks, and the buffers put there could not be placed (DPL-0036). Halos of 10 um left the macro placer no tiling (MPL-0003). Halos of 6 um on a die at 35% with the pins off the edges beside macros placed, with a CTS skew of 521.0 ps at WC, and 366.2 ps with the tree settings of the `dl_las` parent ; with a port skew of 385 ps, repair left setup -402.4 ps after CTS with 5,432 hold buffers, and -424.9 ps (TNS -157,943 ps) with hold +13.7 ps after global routing, over 622 endpoints, the worst at the H inputs (`in_re`) of the hscale blocks, whose clock pins see the clock early | setup -424.9 ps after global routing |
| `dl_chan_result` | 1 | with the signed-off `dl_chan_anorm`: CTS skew 163.2 ps at WC, setup +342.5 ps and hold met with 3,358 buffers after CTS, setup +266.8 ps and hold +6.1 ps after global routing with no more buffers. Detailed routing reached 11.2 GB within 2 minutes of its first pass and was stopped to keep the memory for a CI run | setup +266.8 ps after global routing |
| `dl_soft` parent | 1, 2 | the macro placer found no balanced partition of the four `dl_soft_coord` blocks and 14 register files (MPL-0045), so they are placed in bands (`syn/pnr/macro_bands.tcl`). With the abstract of `dl_soft_coord` from its global routing: CTS skew 386.6 ps at WC, 388.6 ps with the tree settings of the `dl_las` parent, the block clock pins earliest (689.5 ps) and flops latest (1,078.1 ps). Setup +304.8 ps and hold met with 12,668 buffers after CTS, and setup +290.2 ps and hold -80.8 ps (TNS -262.4 ps) after global routing | hold -80.8 ps after global routing |
| `dl_mf` parent | 1, 2 | the first run of the grid for blocks of blocks (`syn/pnr/pdn_nested.tcl`), which was built with 63 warnings that it left vias between M2 and M5 out (PDN-0195), not examined further. At 40% the die was 924 um wide for 49,000 cells and 330,645 um2 of blocks and register files, so it is packed at 65% (726 um). The macro placer left gaps in which 13 cells could not be placed (DPL-0036), so the macros keep 6 um halos and the pins stay off the edges beside them. CTS then gave a skew of 937.5 ps at WC (1,404.9 to 2,342.4 ps, the block clock pins earliest), and its repair left setup -1,628.7 ps (TNS -407,932 ps) and hold -652.2 ps after 24,761 hold buffers | setup -1,628.7 ps after CTS |
| `dl_tile_turns` | 5 | on the RTL with the registered admission: CTS skew 278.9 ps at WC, setup +174.2 ps and hold met after CTS with 19,173 hold buffers. Global routing ended with 843 overflows after 30 extra iterations on the die and RAM columns of attempt 4 | global routing overflow, 843 |
| `dl_tile_iq` | 5 | on the RTL with the registered kill and H read: CTS skew 172.8 ps at WC, setup +517.6 ps and hold met after CTS with 3,700 hold buffers (7,081 and 4,181 before). Global routing was stopped twice near its 11th of 30 extra iterations to free memory for detailed routes and a CI run | hold met after CTS |
| `dl_jobq_cell` | 3 | on the RTL that registers every request at the cell's edge: signed off (Layout results), with setup +667.2 ps at WC where the cell had +30.3 ps before | WC setup +667.2 ps, 28 min and 6.0 GB of detailed routing |
| `dl_jobq` parent | 4 | on the cells that register every request at their edge, with the abstract of `dl_jobq_cell` from its global routing: CTS skew 319.4 ps at WC (the cells' clock pins earliest at 507.9 ps, the parent's flops up to 827.3 ps). Repair left setup -141.2 ps (TNS -7,499.7 ps) at cell inputs such as `retire_valid`, against -1,734.3 ps and more than 400 endpoints in attempt 3, and met hold with 3,453 buffers, of which 150 could not be placed (DPL-0036) | setup -141.2 ps after CTS |
| `dl_las` parent | 7 | the settings of attempt 6 with the reference sinks searched among all sinks: CTS and global routing as in attempt 6 (setup +0.7 ps at WC, hold +0.1 ps at BC after global routing, 798 hold buffers), and the output reference now 1.2 ps from the latest sink at WC after CTS. Detailed routing was killed by the kernel for memory after 12 minutes at 11.4 GB in its first pass, beside a CI run and other layout runs | setup +0.7 ps after global routing |
| `dl_tile` parent | 1 | with the abstracts of `dl_tile_turns` and `dl_tile_iq` from their CTS and of `dl_tile_pack` from its global routing: CTS gave a skew of 1,265.4 ps at WC, from the clock pin of `dl_tile_pack` at 1,317.2 ps to that of `dl_tile_iq` at 2,582.6 ps, the blocks' internal latencies balanced by CTS (Clock trees), and the run stopped at the skew check | skew 1,265.4 ps at CTS |
| `dl_chan` parent | 1 | with the abstracts of `dl_chan_front` and `dl_chan_ldl` from their CTS, of `dl_chan_result` from its global routing and the signed-off `dl_chan_cmac`, on a die of 858 um at 40%: CTS gave a skew of 1,933.7 ps at WC, the clock pins of the eight MAC blocks from 1,559.6 to 3,493.3 ps, and the run stopped at the skew check | skew 1,933.7 ps at CTS |

Pin access is the largest single cost of the small units, and it grows with the port count. Every pin of the 3,692 ports of `dl_regs` and every cell pin is analysed twice, once before global routing and once before detailed routing.

## Netlist check results

The last rebuild is of the RTL before this version, which registered the unit edges for the corrected port budgets and mended faults in `dl_regs`, `dl_jobq`, `dl_cmpl`, `dl_tile` and `dl_dma`. The netlist checks were not run again on this version. That rebuild followed the requests that `dl_jobq_cell` registers at its edge and the registered admission of `dl_tile`. `make netlist-synth SYN_JOBS=2` then mapped the changed modules again, and the netlist holds 2,421,694 cells once flattened (619,813 in `dl_chan`, 190,175 in `dl_jobq`, 1,078,694 in `dl_mf`, 138,557 in `dl_las`, 126,273 in `dl_tile`). On it `make netlist-reset` passes (14 outputs over 17 cycles, none unknown), and `make netlist-sim` passes `las_budget_reduced` in 1,679 cycles, as the RTL does (`dv/tb/run_tests.sh reduced` on the same case folder), with the libraries of the two changed units built again (`dl_jobq` in 80 s and 0.47 GB at most, `dl_tile` in 92 s and 0.78 GB, the testbench in 29 s) and the others kept. These runs shared the machine with several layout runs and one detailed route.

The other figures below were measured on the netlist of commit 548eaa8, on the machine shared with several layout runs (up to three detailed routes of 4 to 7 GB each, load average 7 to 21 on 8 cores). Every run was at nice 5.

### Synthesis

`make netlist-synth SYN_JOBS=2 SYN_MEM_KB=5000000` built the netlist in 38 minutes. It holds 88 unique modules with 744,391 cells between them, and 2,534,244 cells once flattened, the RAM macros included:

| Unit | Module | Cells |
|---|---|---|
| `dl_mf` | `dl_mf_5c7591bf` | 1,074,482 |
| `dl_chan` | `dl_chan_7d9e4358` | 791,135 |
| `dl_soft` | `dl_soft_8b670856` | 177,485 |
| `dl_jobq` | `dl_jobq_e7660375` | 151,076 |
| `dl_las` | `dl_las_7fd7ea20` | 127,932 |
| `dl_tile` | `dl_tile_N_LAYERS4` | 122,884 |
| `dl_dma` | `dl_dma` | 51,467 |
| `dl_regs` | `dl_regs_16b6f8b6` | 20,362 |
| `dl_cmpl` | `dl_cmpl` | 17,413 |
| RAM macros | | 224 `fakeregfile_128x64`, 19 `fakeregfile_32x46`, 4 `fakeregfile_64x64` |

### Simulation

Both targets run on the whole netlist:

| Command | Result | Wall time | Peak memory |
|---|---|---|---|
| `make netlist-sim` | `PASS netlist/las_budget_reduced` in 1,758 cycles | 36 min with every library built, and 6 s for the run | 4.0 GB summed over the processes of the `dl_chan` library build |
| `make netlist-sim NETLIST_CASE=dv/tests/cases/las_mixed_qm_reduced` | `PASS netlist/las_mixed_qm_reduced` in 1,422 cycles | 37 s for the testbench build, the libraries kept | 0.45 GB |
| `make netlist-reset` | `PASS dl_top_reduced`, 14 outputs checked over 17 cycles, none unknown | 3 min 44 s | 5.2 GB (the Icarus compiler) |

The RTL (`dv/tb/run_tests.sh reduced` with the two case folders) passes both cases in the same 1,758 and 1,422 cycles. To see that `netlist-sim` finds a fault in the netlist, a copy of it with the D input of bit 0 of the 16 `job_iters_reg` flops of `dl_cmpl` tied to 0 was run through `run_sim.sh`. The case fails on the completion record, with `expected 17 seen 0e` at address 0x0080000410.

The libraries of `netlist-sim`, built one at a time with `BUILD_JOBS=2`:

| Library | Cells in its unique modules | Build | Peak of one process |
|---|---|---|---|
| `dl_chan_7d9e4358` | 221,372 | 826 s | 1.6 GB |
| `dl_mf_5c7591bf` | 137,458 | 402 s | 1.2 GB |
| `dl_tile_N_LAYERS4` | 100,102 | 176 s | 0.76 GB |
| `dl_soft_8b670856` | 69,323 | 172 s | 0.49 GB |
| `dl_las_7fd7ea20` | 76,837 | 121 s | 0.54 GB |
| `dl_jobq_e7660375` | 53,398 | 73 s | 0.40 GB |
| `dl_dma` | 47,828 | 62 s | 0.35 GB |
| `dl_regs_16b6f8b6` | 20,362 | 54 s | 0.34 GB |
| `dl_cmpl` | 17,413 | 38 s | 0.35 GB |
| testbench with `top.v` and the wrappers | | 33 s | 0.45 GB |

The hierarchical blocks of a library are verilated by processes of their own while the library's top pass waits, and each of them parses the library's whole source. A second build of the `dl_chan` library alone, with the resident memory of all its processes summed every 2 seconds, took 571 s and peaked at 4.0 GB. It is the largest library, and the others were not sampled. Two libraries at a time could put `dl_chan` and `dl_mf` together, which is why `LIBRARY_JOBS` is 1 by default.

The form of the cells decides the memory. On the `dl_dma` module netlists of an earlier build (47,098 cells in its unique modules):

| Form of the cells | Icarus compiler | Verilator build |
|---|---|---|
| platform models | 506 MB | |
| generated models as modules | 514 MB | 817 MB |
| functions in place, continuous assignments | 278 MB | 423 MB |
| functions in place, UDP instances | 169 MB | |

`verilator --lint-only --stats` on the continuous assignments of `dl_dma` holds 225 MB right after parsing, about 4.8 KB per cell. With the whole netlist of that build in one `--hierarchical` run (855,239 cells in its unique modules), the first pass was killed by the kernel at 5.9 GB after 114 s, which is why the units are built apart. A first whole-netlist `netlist-reset` with one `always` block per flop was stopped after 17 minutes at 3.7 GB, still in the compiler pass that merges equal events, and the same run with one block per clock and module finished in under 4 minutes.

Each unit was also checked on its own with `make netlist-reset NETLIST_TOP=<module>`, with its inputs held at 0:

| Module | Control outputs | Unknown after reset | Result | Time, memory |
|---|---|---|---|---|
| `dl_regs_16b6f8b6` | 8 | none | pass | 7 s, 79 MB |
| `dl_dma` | 13 | none | pass | 13 s, 164 MB |
| `dl_cmpl` | 6 | none | pass | 6 s, 67 MB |
| `dl_jobq_e7660375` | 9 | none | pass | 17 s, 394 MB |
| `dl_soft_8b670856` | 4 | none | pass | 15 s, 383 MB |
| `dl_las_7fd7ea20` | 4 | none | pass | 13 s, 335 MB |
| `dl_tile_N_LAYERS4` | 11 | none | pass | 30 s, 403 MB |
| `dl_chan_7d9e4358` | 10 | none | pass | 36 s, 1.5 GB |
| `dl_mf_5c7591bf` | 4 | `mre_last_of_block`, `mre_last_of_tile`, on each of the 17 cycles, and none once they were reset | fail, then pass | 67 s, 2.0 GB |

The two `dl_mf` outputs were `out_last_block_reg` and `out_last_tile_reg` of `rtl/dl_mf.v`, loaded only when an RE retired, in a block without reset. `dl_las` samples them only with `mre_valid`, and they do not reach a port of `dl_top_reduced`, so the top-level check passed with them as well. They are now reset, like the `dl_las` and `dl_tile_iq` last flags.

A run without reset (`--reset-cycles 0`) of the `dl_regs` netlist in the UDP form shows 102 unknown values over the 17 cycles, as it did with the platform's models.
