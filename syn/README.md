# Synthesis and timing on ASAP7

The design is synthesized with the stock OpenROAD flow scripts in `$FLOW_HOME` on the ASAP7 platform, from one configuration (`syn/asap7/config.mk`) and one set of constraints (`syn/asap7/constraints.sdc`). The unit runs read the RTL through Yosys's slang front end and the full-size run through its Verilog front end, because that one derives one module per parameter set where slang gives every instance a module of its own. Both replace the RAM wrappers by the macro-mapped views in `syn/asap7/`. OpenSTA then times the netlist at the slow corner (WC) with `syn/sta.tcl`.

## Targets

| Target | Design | Typical run time |
|---|---|---|
| `make synth` | full-size `dl_top`, one Yosys run per unique module, then OpenSTA on the whole netlist | not known, no run has finished yet |
| `make synth-unit UNIT=dl_las_engine PARAMS="N_LAYERS 4 N_LANES 8"` | one module through the OpenROAD flow, with top-level parameter overrides | 1 minute to over an hour |

`make synth` is not part of CI. Its steps are file targets, so a run that was stopped resumes with the modules still missing. A change to the RTL starts over from the elaboration, while a change to `unit.tcl` needs `make clean` or removing `$(BUILD)/synth/dl_top`. `SYN_JOBS` (default 4) sets how many Yosys runs go in parallel, and `SYN_TOP` picks another top for a quick trial of the same flow (for example `SYN_TOP=dl_dma`). `PARAMS` of `synth-unit` takes name and value pairs, and `SYN_CORES` (default 3) sets the flow's core count. Both targets fail when the timing report cannot be produced or shows negative setup or hold slack.

## Full-size build

A flat run of `dl_top` would map over three million cells in one ABC call, most of them copies: 4 engines of 32 search lanes, 16 soft-bit units and 256 complex MACs in `dl_mf_array`. We therefore map every module once per parameter set and let the netlist keep the hierarchy.

1. `syn/hier/elab.tcl` elaborates `dl_top` with the Yosys Verilog frontend, which derives one module per unique parameter set. Each derived module is renamed to its base name plus the parameter values (`dl_jobq_cell_CELL3`) or the first eight digits of the frontend's parameter hash (`dl_las_lane_6fa9e51b`). The list in `modules.txt` puts the largest modules first, counting a multiplier as 100 cells.
2. `syn/hier/modules.mk` runs `syn/hier/unit.tcl` for every module, `SYN_JOBS` at a time. Each run maps one module with the modules below it as black boxes, with the same steps and ABC script as the OpenROAD flow's synthesis (`-noabc` coarse synthesis, Kogge-Stone adders, `dfflibmap`, `abc_speed` at 3,000 ps). Two steps are added. A few rounds of `opt -full`, `wreduce` and `peepopt` run first, because a part-select at a computed index (`gmat[(row*N+k)*2*GZ_W+:GZ_W]` in `dl_chan_coef`) otherwise reaches techmap as a shifter over the whole vector with a 32-bit shift. In a trial of similar rounds on `dl_chan_coef`, 17 of its 100 such shifters remained, with a 15- or 16-bit shift. That is still too many, and its synthesis run grew past 7.8 GB in techmap and was stopped by the kernel. `dl_chan_layer` indexes a 24,576-bit vector in the same way. A memory above 4,096 bits outside the RAM wrappers stops the run, as it does in the OpenROAD flow.
3. The module netlists are joined into `netlist.v`, `syn/hier/stat.tcl` counts the cells of every unit including its submodules, and `syn/hier/sta.tcl` times the whole hierarchical netlist in OpenSTA at WC.

Optimization stops at module boundaries, so constant or unused ports of a repeated module are not trimmed per instance. Results go to `$(BUILD)/synth/dl_top/`:

| File | Contents |
|---|---|
| `modules/<module>.v`, `.log`, `.stat` | netlist, Yosys log and cell statistics of each module |
| `cells.txt` | cells of the top and of each unit including submodules, RAM macros by shape |
| `sta/summary.txt` | setup WNS and TNS, hold WNS, worst endpoint of each unit, worst path into each unit |
| `sta/setup.rpt`, `hold.rpt`, `setup_endpoints.rpt` | worst paths of the whole design and its 50 worst endpoints |
| `sta/units.rpt`, `between_units.rpt` | the path behind each unit figure and each path into a unit |
| `sta/reset.rpt` | worst path from `rst_n` |

`make synth-module-sta SYN_MODULE=<module>` times one module of `modules.txt` and everything below it, from whatever module netlists exist, with the module's own ports under the port budgets below. Its reports go to `sta-<module>/` next to `sta/`. This is how a unit is timed before every module of the design has been mapped. `SYN_MODELS` names modules to be replaced by extracted timing models (`syn/hier/model.tcl`, OpenSTA `write_timing_model` with only the clock set). A model keeps each input's setup and hold to the clock and each output's delay, so paths across the module's ports are still timed, while the paths inside it are timed once in its own run. For example, `dl_mf_array` is timed with `SYN_MODELS=dl_mf_mac_46e644d9`.

The whole netlist may be too large for OpenSTA on a shared machine. Timing `dl_mf_array` alone (2.8 million cells, 256 `dl_mf_mac` instances) grew past 5.8 GB before its first report and was stopped by the kernel, and the full design is about three times larger. The way out is to time each module once and give its parent an extracted timing model in its place. `synth-module-sta` can do this for chosen modules (below), while `make synth` does not use models yet.

The timing of `make synth` covers every register-to-register, macro and port path of the full netlist, within and between units, with the top-level ports constrained as below. A unit's figure is its worst setup slack at the flops and macro inputs inside it. The worst path into a unit is the worst path through any of its input pins, whether it starts in another unit, in the top or at a top-level port.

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

The platform has no two-port macro deeper than 128 words or wider than 64 bits. The large two-port stores are therefore built from many small macros. At full size the design uses 544 `fakeregfile_128x64`, 411 `fakeregfile_32x46` and 4 `fakeregfile_64x64`, of which the IQ store (1,536 x 512 bits) takes 96 and each of the eight LLR staging banks (384 x 1,024 bits) takes 48. The shallow but wide stores of the search engines, such as the 16 x 1,248 state RAMs, use half the depth of each `fakeregfile_32x46`.

The fakeregfile Verilog models in the platform do not have the pins of their LEF and Liberty views. A gate-level simulation of a netlist with these macros needs its own models.
