# Synthesis and timing on ASAP7

The design is synthesized with the stock OpenROAD flow scripts in `$FLOW_HOME` on the ASAP7 platform, from one configuration (`syn/asap7/config.mk`) and one set of constraints (`syn/asap7/constraints.sdc`). The unit runs read the RTL through Yosys's slang front end and the full-size run through its Verilog front end, because that one derives one module per parameter set where slang gives every instance a module of its own. Both replace the RAM wrappers by the macro-mapped views in `syn/asap7/`. OpenSTA then times the netlist at the slow corner (WC) with `syn/sta.tcl`.

## Targets

| Target | Design | Typical run time |
|---|---|---|
| `make synth` | full-size `dl_top`, one Yosys run per unique module, one OpenSTA run per module, then the top with its units as timing models | over 2.5 hours, no run has finished yet |
| `make synth-module SYN_MODULE=dl_soft_coord` | one module of the full-size build and everything below it, mapped and timed as in `make synth` | minutes to hours |
| `make synth-unit UNIT=dl_las_engine PARAMS="N_LAYERS 4 N_LANES 8"` | one module through the OpenROAD flow, with top-level parameter overrides | 1 minute to over an hour |

`make synth` is not part of CI. `SYN_JOBS` (default 4) sets how many Yosys or OpenSTA runs go in parallel, and `SYN_TOP` picks another top for a quick trial of the same flow (for example `SYN_TOP=dl_dma`, about 4 minutes). `SYN_MEM_KB` caps the virtual memory of each Yosys run, and `SYN_SKIP` holds name patterns of modules that are not to be mapped (`SYN_SKIP=dl_chan_coef%`). `PARAMS` of `synth-unit` takes name and value pairs, and `SYN_CORES` (default 3) sets the flow's core count.

`make synth` fails when a module is skipped or cannot be mapped, when any timing run cannot write its report, and when the slack of any run is negative. The reports of everything that could be timed are still written, and `make -k synth` goes on past a failed module to time the rest.

## Full-size build

A flat run of `dl_top` would map over three million cells in one ABC call, most of them copies: 4 engines of 32 search lanes, 16 soft-bit units and 256 complex MACs in `dl_mf_array`. The whole netlist does not fit OpenSTA on a shared machine either, because timing `dl_mf_array` alone (2.8 million cells) grew past 5.8 GB. We therefore map every module once per parameter set, time it once on its own netlist, and hand its parent an extracted timing model in its place.

1. `syn/hier/elab.tcl` elaborates `dl_top` with the Yosys Verilog frontend, which derives one module per unique parameter set. Each derived module is renamed to its base name plus the parameter values (`dl_jobq_cell_CELL3`) or the first eight digits of the frontend's parameter hash (`dl_las_lane_6fa9e51b`). `modules.txt` lists the modules with the largest first, counting a multiplier as 100 cells, and `hierarchy.txt` gives the modules that each one instances.
2. `syn/hier/unit.tcl` maps each module with the modules below it as black boxes, with the same steps and ABC script as the OpenROAD flow's synthesis (`-noabc` coarse synthesis, Kogge-Stone adders, `dfflibmap`, `abc_speed` at 3,000 ps). Two steps are added. A few rounds of `opt -full`, `wreduce` and `peepopt` run first, because a part-select at a computed index (`gmat[(row*N+k)*2*GZ_W+:GZ_W]` in `dl_chan_coef`) otherwise reaches techmap as a shifter over the whole vector with a 32-bit shift. A memory above 4,096 bits outside the RAM wrappers stops the run, as it does in the OpenROAD flow, unless it can only be built from flops. That is the case for an array with at least one read port per word, which is read in parallel, and for an array with a read port that has no clock, because every macro registers its read (the context accumulators `ctx_acc_re_reg` and `ctx_acc_im_reg` of `dl_mf`, 8 x 768 bits each).
3. `syn/hier/model.tcl` times every module below the top on its own netlist, with its submodules replaced by their models, and writes the module's own model (OpenSTA `write_timing_model`).
4. `syn/hier/sta.tcl` times `dl_top` with its units as models under `constraints.sdc`, and gathers the figures of each unit.
5. The module netlists are joined into `netlist.v`, and `syn/hier/stat.tcl` counts the cells of every unit including its submodules and the RAM macros by shape.

Optimization stops at module boundaries, so constant or unused ports of a repeated module are not trimmed per instance.

Every step is a file target, so a run that was stopped resumes with what is missing. Elaboration runs again after any RTL change, but each module netlist depends only on `rtlil/<module>.il`, the module's elaborated text, which is rewritten only when that text changes. The text is written with private names numbered per module and without source attributes, because the frontend's name counter runs over the whole design and the attributes carry line numbers. For example, after a change to one expression of `dl_dma_cut.v` and a blank line added to `dl_regs.v`, only `dl_dma_cut_TAG_W4` and `dl_dma_cut_TAG_W5` had new text. A module's timing run and every run above it then follow from the changed netlist. A change to `unit.tcl` takes effect once the netlists in `modules/` are removed.

### What each run covers

| Run | Paths timed | Constraints |
|---|---|---|
| Module run, `timing/<module>/` | from the flops, RAM macros and submodule model outputs of the module to its flops, RAM macros and submodule model inputs | `clk` only, ports left free |
| Top run, `sta/` | every path of the top netlist, between top-level ports, the top's own flops and the pins of the unit models | `constraints.sdc` |

Each register-to-register or macro path is therefore timed once, in the run of the lowest module that holds both of its ends. A path from an input port of a module into its logic is timed in the parent's run, through the setup and hold margins of the module's model.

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

The full-size build has not finished. It ran with `SYN_JOBS=3` and `SYN_MEM_KB=4000000` on a shared machine, starting over from the elaboration after each RTL change, and later as single-unit goals of `syn/hier/modules.mk` (goals that `make synth` reaches on its way). Three Yosys runs in parallel peaked at 8.5 GB together. The largest modules take 30 to over 60 minutes each to map. Six units are timed through the module runs of their subtrees, while the top run, the paths between units and the cell count of the whole design are still missing.

The figures below were measured before the last changes to `dl_tile` (the input-slot queue and the drain by symbols), `dl_jobq` (H and noise reads ahead), `dl_dma_rd` (the killed-job marks) and `dl_chan_layer` (the row peak one stage later). Those modules have not been timed in their current form.

| Unit | Worst setup inside (ps) | Where | Worst hold inside (ps) |
|---|---|---|---|
| `dl_tile` | -4,233.7 | `dl_tile_turns`, staging write address | +47.9 |
| `dl_las` | +99.9 | `dl_las_engine`, into `ctx_converged_reg` | +47.9 |
| `dl_soft` | +1,040.0 | `dl_soft`, into a `dl_soft_coord` model input | +47.3 |
| `dl_dma` | +1,754.3 | `dl_dma_wr` | +99.4 |
| `dl_cmpl` | +2,044.9 | `dl_cmpl` | +101.5 |
| `dl_regs` | +2,051.5 | `dl_regs` | +95.1 |

The three negative paths of `dl_tile` each end on one unbuffered net that reaches the address pins of 96 or 384 RAM macros (240 fF per staging bank), and their logic fits the period. Buffering at placement or a registered address copy per bank will decide them. The worst positive path of `dl_las_engine` also carries two such nets (659 ps clock to output and 958 ps on one buffer).

Every module run that finished:

| Module | Instances | Cells | Setup WNS (ps) | Hold WNS (ps) |
|---|---|---|---|---|
| `dl_tile_pack_N_LAYERS16` | 1 | 58,102 | +2,203.7 | +97.0 |
| `dl_las_engine_450486fd` | 4 | 53,553 | +99.9 | +47.9 |
| `dl_soft_coord` | 16 | 36,318 | +1,199.1 | +73.8 |
| `dl_las_e3fb1084` | 1 | 33,485 | +1,021.8 | +67.2 |
| `dl_dma_rd` | 1 | 26,103 | +1,973.8 | +101.4 |
| `dl_tile_turns_N_LAYERS16` | 1 | 24,640 | -4,233.7 | +47.9 |
| `dl_regs_e3db6885` | 1 | 20,345 | +2,051.5 | +95.1 |
| `dl_cmpl` | 1 | 17,389 | +2,044.9 | +101.5 |
| `dl_dma_wr` | 1 | 16,235 | +1,754.3 | +100.8 |
| `dl_soft_31d5cc7b` | 1 | 16,151 | +1,040.0 | +47.3 |
| `dl_las_queue_4908a7b1` | 5 | 16,126 | +2,519.4 | +104.0 |
| `dl_tile_iq` | 1 | 12,748 | -641.8 | +101.4 |
| `dl_las_tree_72650faf` | 4 | 11,333 | +2,353.5 | +101.5 |
| `dl_mf_mac_46e644d9` | 256 | 10,844 | +1,456.3 | +115.4 |
| `dl_soft_fifo_58374225` | 1 | 9,825 | +2,133.0 | +104.0 |
| `dl_jobq_cell_CELL2` | 1 | 9,742 | +1,872.3 | +95.6 |
| `dl_jobq_cell_CELL1` | 1 | 9,671 | +1,916.9 | +95.6 |
| `dl_jobq_cell_CELL5` | 1 | 9,607 | +1,931.3 | +102.4 |
| `dl_jobq_cell_CELL0` | 1 | 9,521 | +1,901.8 | +95.6 |
| `dl_jobq_cell_CELL3` | 1 | 9,378 | +1,888.3 | +95.6 |
| `dl_jobq_check_858bdba1` | 1 | 9,325 | +1,217.1 | +103.9 |
| `dl_jobq_cell_CELL4` | 1 | 9,319 | +1,891.9 | +95.6 |
| `dl_ram_1r1w_35777d1c` | 1 | 8,608 | +2,560.6 | +103.4 |
| `dl_las_pool_N_ENGINES4` | 1 | 8,187 | +2,045.2 | +119.2 |
| `dl_ram_1r1w_088c145f` | 8 | 7,010 | +2,634.5 | +107.7 |
| `dl_las_lane_6fa9e51b` | 128 | 6,486 | +1,676.5 | +73.8 |
| `dl_jobq_sched_b6521219` | 1 | 5,852 | +1,366.4 | +99.5 |
| `dl_jobq_admit_CELL4` | 1 | 4,405 | +2,070.2 | +117.5 |
| `dl_jobq_admit_CELL1` | 1 | 4,387 | +2,073.5 | +113.5 |
| `dl_jobq_admit_CELL2` | 1 | 4,387 | +2,073.5 | +113.5 |
| `dl_jobq_admit_CELL3` | 1 | 4,263 | +1,962.2 | +113.5 |
| `dl_jobq_admit_CELL5` | 1 | 4,263 | +1,962.2 | +113.5 |
| `dl_jobq_admit_CELL0` | 1 | 4,239 | +2,028.1 | +113.5 |
| `dl_ram_1r1w_b303eeaf` | 8 | 4,052 | +2,710.0 | +101.8 |
| `dl_ram_1r1w_d2c18005` | 1 | 3,605 | +2,713.8 | +101.8 |
| `dl_ram_1r1w_189569ee` | 1 | 3,524 | +2,639.8 | +105.4 |
| `dl_ram_1r1w_33220925` | 1 | 3,432 | +2,713.9 | +101.8 |
| `dl_tile_drain` | 1 | 3,164 | +2,110.9 | +97.5 |
| `dl_ram_1r1w_6ff831aa` | 4 | 2,489 | +2,710.0 | +101.8 |
| `dl_ram_1r1w_8f8bde27` | 4 | 2,339 | +2,710.0 | +101.8 |
| `dl_ram_1r1w_4d803456` | 4 | 1,924 | +2,710.0 | +101.8 |
| `dl_dma_cut_TAG_W4` | 1 | 1,794 | +2,297.7 | +99.4 |
| `dl_dma_cut_TAG_W5` | 3 | 1,723 | +2,241.1 | +103.2 |
| `dl_ram_1r1w_581a0d3f` | 1 | 831 | +2,710.0 | +101.8 |
| `dl_dma_pick_750c469a` | 1 | 78 | none | none |
| `dl_dma` | 1 | 52 | +2,148.7 | +211.8 |
| `dl_dma_pick_e1a65020` | 2 | 35 | none | none |
| `dl_dma_pick_0d85ebcb` | 1 | 17 | none | none |
| `dl_tile_N_LAYERS16` | 1 | 17 | -3,703.8 | +113.6 |

Cells are those of the module itself, without its submodules. A module without flops (`dl_dma_pick`) has no path of its own and reports none. The rest is held up as follows:

| Module | Reason |
|---|---|
| `dl_mf` | `ctx_z_reg` (8 x 1,088 bits, one clocked read and one write) is a memory above 4,096 bits outside the RAM wrappers |
| `dl_mf_gd` | its Yosys run passed the 4 GB cap in techmap, and needs a run with a larger cap and fewer parallel runs |
| `dl_mf_result` | its mapping ran for over 45 minutes and had not finished |
| `dl_chan` and its submodules | measured one module at a time after the split into lane modules, see below |
| `dl_jobq` | its cells and admission units were still being mapped and timed |
| `dl_mf_array` | not reached, while its MAC (`dl_mf_mac`, 256 instances) is timed |

### dl_chan

Before the split described here, `dl_chan_mac`, `dl_chan_aterm` and `dl_chan_ldl` each spent over 55 minutes in ABC without finishing (three Yosys runs in parallel on the shared machine), and `dl_chan_gram` mapped to 104,386 cells. Most of that was copies of one lane flattened into its parent. Every operation that repeats per stream, layer or product is now a module of its own, so the flow maps it once: `dl_chan_cmul` (one complex product with its lane sum, in `dl_chan_mac` and `dl_chan_ldl`), `dl_chan_alane` (one scaled and rounded term of an A entry), `dl_chan_hscale` (one stream of the H scaling), `dl_chan_gentry` (one G entry rounded to the block exponent), `dl_chan_lambda` (one layer's regularizer), `dl_chan_wsel` (one row of W for the A terms) and `dl_chan_anorm` (one entry of an A row for dl_mf). `dl_chan_ldl` writes its 256 entries from one-hot row and column decodes with one shared negation of each A term, where it had a comparator pair and a negator per entry, and `dl_chan` keeps the block level as a running maximum while the Gram diagonals arrive, in place of 16 leading-one detectors and a compare chain. The unit stays bit-exact with the model and takes 416 cycles per 32x16 block back to back, as before.

No dl_chan module has a figure after the split yet. The runs use `make synth-module BUILD=<dir> SYN_MODULE=<module> SYN_JOBS=1 SYN_MEM_KB=5000000`, one module after another on the shared machine (load average about 30 on 8 cores), and stood as follows:

| Module | Status |
|---|---|
| `dl_chan_ldl_N_LAYERS16` | elaboration and coarse synthesis took 14 minutes, and ABC had then run for over 44 minutes at about 30% of one core without finishing |
| `dl_chan_ainv`, `dl_chan_aterm`, `dl_chan_alane`, `dl_chan_wsel`, `dl_chan_lscale`, `dl_chan_cmul`, `dl_chan_tree` | queued behind `dl_chan_ldl` as its submodules, not mapped |
| `dl_chan_mac`, `dl_chan_gram`, `dl_chan_hscale`, `dl_chan_post`, `dl_chan_layer`, `dl_chan_anorm`, `dl_chan_coef`, `dl_recip`, `dl_chan`, `dl_chan_gentry`, `dl_chan_lambda` | queued, not mapped |

`dl_chan_layer` is therefore not re-timed, and whether `make synth` completes within three hours on this machine is not known. The next run should map the lane modules first, because each is small and its figure stands for all its instances.

## Unit runs

`make synth-unit` runs the OpenROAD flow's own synthesis on one module as the top, with its parameters set from `PARAMS`. Each run has its own folder, `$(BUILD)/synth/<run>/`, named after the unit and its parameters (for example `dl_chan_mac-LANES-8`). It holds the flow's `results/`, `logs/` and `reports/` and the timing reports in `sta/` (`summary.txt`, `setup.rpt`, `hold.rpt`, `setup_endpoints.rpt`, `reset.rpt`, as above). Here the module's own ports get the port budgets below, so in2reg and reg2out paths are judged against a neighbour that is assumed, not the real one.

The flow can also be run directly, for example to go on to placement:

```
make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/asap7/config.mk DESIGN_NAME=dl_top_reduced synth
```

`DESIGN_NAME` defaults to `dl_top_reduced`, and `DL_PARAMS` carries parameter overrides.

## Constraints

There is one clock, `clk`, at 3,000 ps (333 MHz). ASAP7 libraries work in picoseconds and femtofarads.

Every port is assumed to connect to logic of the same clock in a neighbouring block. Each side of the interface gets 30% of the period, which leaves the rest for the wire between blocks and for clock skew. The minimum delays keep hold honest at the ports.

| Ports | Maximum delay | Minimum delay | Reason for the minimum |
|---|---|---|---|
| Inputs, `rst_n` included | 900 ps | 50 ps | fastest clock-to-output of the driving flop |
| Outputs | 900 ps | -20 ps | hold time of the receiving flop |

Inputs are driven by `BUFx2_ASAP7_75t_R` and outputs drive 4 fF.

## Reading the figures

The netlist is timed before placement, with ideal clocks and no wire load. A path therefore needs clear margin here to survive layout, and the 900 ps port budgets dominate the input and output groups of a unit run. The reg2reg group is the one that shows the RTL's own logic depth.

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

The platform has no two-port macro deeper than 128 words or wider than 64 bits, so the large two-port stores are built from many small macros. At full size the elaborated design holds 975 macros:

| Store | Instances | Depth x width | Macro | Macros | Depth used |
|---|---|---|---|---|---|
| `dl_tile_iq` IQ store | 1 | 1,536 x 512 | `fakeregfile_128x64` | 96 | 100% |
| `dl_tile_iq` H store | 1 | 512 x 512 | `fakeregfile_128x64` | 32 | 100% |
| `dl_tile_turns` LLR staging banks | 8 | 336 x 1,024 | `fakeregfile_128x64` | 384 | 88% |
| `dl_tile_turns` | 1 | 64 x 256 | `fakeregfile_64x64` | 4 | 100% |
| `dl_las_engine` Gram rows | 4 | 128 x 768 | `fakeregfile_128x64` | 48 | 100% |
| `dl_las_engine` state A and B | 8 | 16 x 1,248 | `fakeregfile_32x46` | 224 | 50% |
| `dl_las_engine` side data | 4 | 16 x 592 | `fakeregfile_32x46` | 52 | 50% |
| `dl_las_engine` coefficients | 4 | 8 x 720 | `fakeregfile_32x46` | 64 | 25% |
| `dl_chan_gram` store | 1 | 16 x 1,024 | `fakeregfile_32x46` | 23 | 50% |
| `dl_soft` coefficients | 1 | 8 x 1,110 | `fakeregfile_32x46` | 25 | 25% |
| `dl_soft_fifo` | 1 | 8 x 1,057 | `fakeregfile_32x46` | 23 | 25% |

Deeper one-port macros would cut the count but not the area. The IQ store would take 12 `fakeram7_256x256` (33,500 um2) in place of 96 `fakeregfile_128x64` (27,000 um2), and the staging banks 64 in place of 384 (179,000 against 108,000 um2). Both need reads and writes of one bank never to meet in a cycle, which the RTL would have to arrange with two halves in turn. With the 2 um placement halo the IQ store comes out at 39,300 against 44,600 um2, so the gain is in macro count and placement effort. The depth-8 stores use a quarter of each `fakeregfile_32x46`. As flops they would take about the same area (0.29 um2 per flop against 0.28 um2 per used bit of a quarter-filled macro), but an array of that size in flops is refused by the memory rule above. The views are therefore left as they are.

The fakeregfile Verilog models in the platform do not have the pins of their LEF and Liberty views. A gate-level simulation of a netlist with these macros needs its own models.
