# roller-sccc

roller-sccc is a serially concatenated convolutional code subsystem for aeronautical telemetry receivers. It combines two streams of 6-bit soft symbols, finds the frame marker, stores each frame and decodes it with S soft-output Viterbi engines that alternate between the inner and the outer code. An encoder on the same descriptor rings produces frames for the modulator. Firmware drives the block through APB4 registers and descriptor rings in memory reached over a 64-bit AXI4 manager. Everything runs on one 64 MHz clock with one synchronous reset, in IHP SG13G2 with its SRAM macros.

```
 demod A --+                                                      +--- APB4 --- rsc_regfile --- irq
 demod B --+- rsc_ingress - rsc_frame_sync - rsc_llr_store --+    |               | slots, trellis tables
                                        (ping-pong, S banks) |    |               |
                              rsc_qpp_gen -- rsc_iter_ctrl --+-- S x rsc_siso_engine
                                             |  extrinsic and decision memories
                                             +-- rsc_out_packer (CRC, DMA) --+
 modulator <-- rsc_encoder --------------------------------------------------+
                                                      rsc_job_engine - rsc_axi_mgr --- AXI4 (64-bit)
```

## Features

- Outer code of rate 1/2 and inner recursive code of rate 1, each with up to 16 states, loaded at run time as edge tables.
- Code blocks of up to 8,192 information bits, rates from 1/2 to 4/5 by puncturing, and a quadratic permutation polynomial interleaver.
- Two-channel diversity combining with run-time weights and erasures.
- Frame synchronizer for a programmable 64-bit marker and its inverse, with slip realignment, flywheel and loss reporting.
- Up to 16 iterations, stopped early on a CRC pass (16, 24 or 32-bit programmable polynomial) or stable hard decisions.
- Descriptor and completion rings with abort, bus error and parity error handling, statistics and an error log.
- Two builds: large with S = 8 engines and small with S = 2.

This tree is not yet release 1.0. Its `VERSION` field of the `ID` register already reads 0x10, the value of release 1.0 (major number 1 in bits [15:12], minor number 0 in bits [11:8]), but these release checks are not met: `make pnr` has no passing run for the encoder and the reliability update, and the output packer has not been laid out since its read data was registered (see the known issues).

## Running

You need GNU make, gcc and g++, Verilator 5.052 with `verilator_coverage`, slang, Yosys with the slang frontend, SymbiYosys with the ABC `pdr` engine (`make formal`), eqy with Bitwuzla (`make mutants`), Python 3 with NumPy, `shuf` from coreutils (`dv/mutants/draw_mutants.py`) and git. ccache is used when it is installed. The physical targets also need OpenROAD, the OpenROAD flow (`FLOW_HOME`), the IHP SG13G2 PDK (`PDK_ROOT`) and GNU time (`/usr/bin/time`), and `make gate-reset` needs Icarus Verilog. `bash .ci/run` installs make, gcc, g++, ccache, coreutils and git from Debian packages and NumPy with pip when they are missing, and it stops when Verilator, slang, Yosys or Python 3 is not on the path.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, and `sw/rsc_regs.h` compiled with gcc and g++ against values from `doc/interface.rst` (`dv/sw/rsc_regs_check.c`) |
| `make test BUILD=large` | every test of the large build (`BUILD=small` for the small one) |
| `make test BUILD=small TEST=sync_slip SEED=11` | one test with one seed |
| `make test BUILD=large COVERAGE=1` | the same tests compiled with line and cover-point coverage, each leaving `coverage.dat` in its output folder |
| `make coverage` | line, branch and cover-point figures of both builds from that data, with the exclusions of `dv/coverage/exclusions.tsv` |
| `make elab` | Yosys reads the whole design and fails on any latch, combinational loop, undriven or multiply driven net |
| `make model` | floating-point and fixed-point curves of the reference model |
| `make synth BUILD=large` | synthesis to IHP SG13G2 cells, area by unit and timing at the slow corner |
| `make pnr DESIGN=rsc_frame_sync_pnr` | place and route of one unit with the OpenROAD flow |
| `python3 scripts/pnr_table.py --out build` | the results table of every unit laid out under `build/pnr` |
| `make gate` | `make gate-sim` and `make gate-reset` on the netlist of `make synth BUILD=small` |
| `make formal` | SymbiYosys proofs |
| `make mutants` | every enabled mutant against its test |
| `bash .ci/run` | what CI runs: `make ci`, which runs lint, test on both builds with coverage, elab, formal and mutants side by side, then coverage |

`make gate-sim` compiles the netlist of `make synth BUILD=small` once in Verilator and runs on it each top-level test named in `GATE_TESTS`, by default `top_desc_err` and `top_decode_single`, with that test's plusargs from `dv/tests/top.list` and the seed of `SEED`. `syn/gate.tcl` replaces every standard cell by its function from the Liberty view and keeps the units as modules. Verilator cannot read the sequential UDPs of the IHP cell models, and an earlier `make gate-sim` that kept a module per cell was still in Verilator's module inlining step after 39 minutes on the netlist's 258,824 cell instances (the SISO engine's counted once). Only cells without a load are removed, which are the inverted flop states (IQN) of the Liberty view. The SRAM macros use the simulation models of RTL simulation in `dv/models/`. The testbench is the one of `make test`, built with `RSC_GATE_LEVEL` from `dv/gate/rsc_gate_tb.f` and with the same X handling (every register and memory starts from a random value). It leaves out the bound checkers of `dv/chk.f` and the extrinsic monitor, because they bind into the RTL hierarchy. The tests still check their completions, error log and counters against the expected values and each encoded frame against the testbench's reference encoder. `top_decode_single` checks the status, iteration count, corrected bit count and data of its decode against the reference model, whose vectors the testbench writes into the test's folder under `build/gate/sim/`. A test that reads the RTL hierarchy, such as the parity tests, fails at gate level. Every test is run and reported, and the target fails when any of them fails. A test is stopped after `GATE_TEST_SECONDS` (3600 s unless you set it). The compile is held to 8 GB of virtual memory per process (`GATE_SIM_MEMORY_KB`) and three compiler jobs (`GATE_SIM_JOBS`). On a loaded 8-core machine `syn/gate.tcl` took 2 min 49 s and 2.3 GB, the Verilator compile 29 min 11 s and 4.8 GB (about 23 minutes of it in Verilator itself and 6 minutes for the C++ at -O0), `top_desc_err` 22 s for its 4,518 cycles and `top_decode_single` 87 s for its 18,065 cycles, the same counts as in RTL simulation.

`make gate-reset` starts the same netlist from X in Icarus with the IHP cell and SRAM models and fails when any output port of `rsc_top` is X or Z in the 32 clocks after reset. Both take the netlist from `GATE_NETLIST`, by default `$(OUT)/synth/small/rsc_top.v`, and `make gate` runs both.

Outputs go to `build/` unless you set `OUT`. A test leaves its compile and run logs in `build/<BUILD>/<test>/`.

## Synthesis and timing

`make synth` keeps the hierarchy, so that each unit gets its own figure and the large build fits in memory. The slang frontend gives every instance its own module, and `syn/merge_modules.py` merges the modules whose bodies are the same, so the eight SISO engines of the large build are mapped once. ABC maps each module with the flow's speed script up to its mapping step. The script's own buffering and sizing are left out, because they work from a wire-load guess and cannot see a net that crosses a module boundary. OpenROAD then buffers the high-fanout nets of the netlist without placement (`repair_design -pre_placement`), which changes no logic, and times it at the slow corner (1.08 V, 125 C) against `syn/rsc.sdc` with its 0.25 ns uncertainty. The reset is false-pathed until placement, where the flow buffers it. Wire delay is not counted, so the slack is an upper bound for the layout. The buffering adds buffers that the cell counts below leave out. `make synth` runs `make synth-netlist` (Yosys) and then `make synth-timing` (OpenROAD and the summary), which you can repeat on its own on the same netlist. The timing step runs under an address-space limit of `STA_MEMORY_GB` (12 GB unless you set it), so that on a shared machine it fails rather than pushing other runs out of memory. The large build is timed flat, in one OpenROAD run.

`scripts/synth_report.py` writes the summary to `build/synth/<BUILD>/summary.rpt` and fails the target on a missing, cut or unreadable report. It lists the cells and area of each unit, the macros, the worst setup slack of each path group, the ten worst paths and the worst setup slack into each unit. The worst path into each unit is in `unit_paths.rpt` next to it.

Cells are standard cells after mapping and before buffering, counted once per instance with everything below it. Both columns are from the RTL of this tree (`make synth BUILD=large` and `make synth BUILD=small`), and neither build has a failing path. The large build has 6.487 ns of worst setup slack and the small build 5.136 ns. In both the closest paths run from the LLR store macros into the store's read registers, and the large build's decision memory read has 7.996 ns. Units whose RTL did not change have differed by up to 1.6 % between runs on different trees, and the cause was not looked into. `make synth-netlist` (Yosys) needs about 1.2 GB for either build and took 43 minutes for the large build and 33 minutes for the small one. `make synth-timing` peaked at 6.1 GB and took 78 minutes for the large build, and 2.0 GB and 30 minutes for the small one, all on a loaded 8-core machine.

Two changes of this tree show in the table. The slots of the register file no longer hold CRC column matrices, which the job engine now derives for each job, so the register file went from 56,759 cells (1.29 mm^2) to 31,521 (0.63 mm^2) in the large build and from 50,351 (1.22 mm^2) to 29,413 (0.53 mm^2) in the small one. The job engine went from 17,966 cells (0.37 mm^2) to 14,589 (0.27 mm^2) in the large build and from 17,928 (0.37 mm^2) to 14,421 (0.27 mm^2) in the small one. The large build's decision memory moved from flops to 16 SRAM macros, which took the decoder from 1,210,263 cells (17.65 mm^2) and 32 macros to 1,092,056 cells (14.81 mm^2) and 32 more macros, and the whole large build from 19.96 mm^2 of cells and 3.02 mm^2 of macros to 16.35 mm^2 and 3.82 mm^2.

| unit | small build cells | small build area (mm^2) | large build cells | large build area (mm^2) |
|---|---|---|---|---|
| SISO engine, one of S | 129,842 | 1.74 | 129,824 | 1.74 |
| metric manager | 7,202 | 0.09 | 7,363 | 0.09 |
| hard decision traceback | 9,222 | 0.16 | 9,222 | 0.16 |
| reliability update | 109,017 | 1.38 | 108,838 | 1.38 |
| output calculation | 1,723 | 0.02 | 1,723 | 0.02 |
| decoder, all engines | 284,900 | 3.87 | 1,092,056 | 14.81 |
| receive path | 24,579 | 0.39 | 25,612 | 0.41 |
| job engine | 14,421 | 0.27 | 14,589 | 0.27 |
| AXI manager | 1,999 | 0.04 | 1,999 | 0.04 |
| register file | 29,413 | 0.53 | 31,521 | 0.63 |
| encoder | 12,564 | 0.20 | 12,465 | 0.20 |
| whole design | 367,876 | 5.30 | 1,178,242 | 16.35 |
| SRAM macros | 22 | 2.93 | 66 | 3.82 |

`rsc_ram` maps an array of more than 4,096 stored bits (data and parity) to SRAM macros and a smaller one to flops, unless its instance sets `MAPPING` to `"macro"`, which asks for macros at any size. `rsc_ram_macro` then picks the macro type and arrangement of least area from its table of macro areas. Words past the last full row of macros can go to flops, and in an array mapped on request so can the bits past the last full column of macros. The large build's decision memory is mapped on request, so each of its 16 banks of 33 words is one 64x64 macro with the data bits and a column of 33 parity flops. Its 16 macros take 0.81 mm^2, where the flops of the earlier tree took 140,963 cells (3.13 mm^2).

## Layout

`make pnr DESIGN=<unit>_pnr` lays out one unit of the large build with the OpenROAD flow at 64 MHz. It is timed at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners against `syn/rsc.sdc`, which gives every port a maximum delay of 4.0 ns and a minimum delay of 0.5 ns. A setting that differs between units is given in `syn/config.mk` by a variable named after the layout top, such as `DIE_SIDE_rsc_encoder_pnr`, and `PNR_STEP=place` stops the run after placement.

The full design is far past 40,000 cells (about 130,000 cells per SISO engine and 1.32 million for the large build, see Synthesis and timing), so `make pnr` lays it out one unit at a time from the one config in `syn/config.mk` and the one SDC in `syn/rsc.sdc`. `DESIGN` names the unit's layout top in `syn/units/`, such as `rsc_frame_sync_pnr`. Each layout top has flat ports, because the flow's frontend refuses interface ports at the top, and it sets the large build's parameters (S = 8) unless this section says otherwise. `DESIGN_PARAMS` overrides them, and a unit with flat ports of its own (such as `rsc_ram`) can be named directly. The SISO engine is laid out by its sub-units (`rsc_output_calc`, `rsc_metric_manager`, `rsc_htu` and `rsc_rtu_pnr`). At the end of each run `syn/final_checks.tcl` writes the worst setup and hold slack of each corner and the routed net count to `reports/.../6_final_checks.rpt`, which `scripts/pnr_table.py` reads with the flow's own reports.

| variable | default | use |
|---|---|---|
| `DIE_SIDE_<unit>` | none, the die follows from the utilization | fixed square die, for a core under 100 um, a unit with many port bits or a unit with macros |
| `CORE_UTILIZATION_<unit>` | 35 % | cell area over core area |
| `PLACE_DENSITY_<unit>` | 0.6 | target density of global placement |
| `GRT_LAYER_ADJUSTMENT_<unit>` | `Metal2-Metal5 0.05` | share of each routing layer that global routing leaves free |
| `HOLD_SLACK_MARGIN_<unit>` | 0.2 ns | margin of hold repair |
| `REPAIR_BUFFER_PERCENT_<unit>` | 20 % of the instances | buffer limit of timing repair |
| `MACRO_PLACE_HALO_<unit>` | 40 um | keep-out around each SRAM macro placed by the macro placer |

The flow places the pins two tracks apart, on Metal2 along the top and bottom edges and on Metal3 along the left and right, which gives about 4.4 pins per micron of die side. A unit with many port bits therefore gets a die sized by its pins. The output packer's 2,673 port bits would fit a 600 um die, but its die is 800 um, to keep its 14,638 cells near 35 % utilization. At 77 % in a 200 um die the QPP generator's detailed routing stalled, so its die is 280 um. The core is 20 um inside the die, because the power ring ends 16.5 um outside the core and its Metal3 vias must stay clear of the edge pins.

Detailed routing starts from many Metal2 shorts where cells are packed, while Metal4 and Metal5 carry less than a tenth of the wire. The output packer's first detailed routing pass ended with 22,882 violations at a placement density of 0.6. At 0.4, and with 30 % of Metal2 and 20 % of Metal3 left free in global routing, the same pass ended with 14,159.

After clock tree synthesis a flop or macro input that takes its data straight from an input port misses hold, because the clock latency and the 0.25 ns uncertainty exceed the 0.5 ns minimum input delay. It misses by up to 0.06 ns in the AXI manager, 0.24 ns in the output packer and 1.67 ns at the SRAM macro inputs of the iteration controller, and each such input needs one or more delay buffers. At a 0.2 ns margin and the default buffer limit, hold repair stopped with RSZ-0060 in the AXI manager, the hard decision traceback and the iteration controller, so such units are repaired to a 0.1 ns margin, and most of them get a buffer limit of 100 %, which `syn/repair_limits.tcl` passes to the resizer. The encoder is repaired to 0.3 ns, because in its first finished run the routed wires took more than a 0.1 ns margin at an SRAM macro address pin. The table below checks the hold slack of the routed layout at both corners.

The units with SRAM macros have their macros fixed by `syn/units/<unit>_macros.tcl`, which the flow sources before its macro placer. Every macro faces a channel of standard cells with its pins, and no macro sits within 17 um of the core edge, so the port pins are routed past them. The LLR store's 32 macros stand in four rows of eight, one column per bank, and the two rows of each buffer face each other across a 47 um channel. The encoder's two macros sit side by side in the middle of its die. The iteration controller's extrinsic array macros stand in two rows on the left of its core, with their pins toward a 359 um band of cells between the rows. Its decision memory macros fill a column on the right, where the two buffers of each bank and column face each other across a 146 um band, and a 117 um spine of cells separates the two blocks. Every band runs out to a core edge, and `syn/units/rsc_iter_ctrl_pnr_pins.tcl` places the port pins only where an edge meets a band or the spine, so that no port wire has to pass a macro on its way to the cells. The macro placer (`rtl_macro_placer`) needed a 1,700 um die for the LLR store, spread each bank over the die and turned some macro pins toward the core edge. A macro edge is kept clear of the TopMetal1 straps, because a strap within the halo of the macro power grid loses its vias to the Metal1 rails (PDN-0110). The dies of the LLR store and the iteration controller are set by their macros, so their cells fill only a small part of the core between them. At 800 um the encoder's cells filled 57 % of the core left by its macros after global placement, so its die is 940 um. The floorplans below are from runs stopped after placement, apart from the iteration controller's, which is read from the placement of its full run. Cells are counted after synthesis, and the cell area after global placement includes the tie cells and buffers that the flow adds.

| unit | die (um) | macros | macro area (mm^2) | cells after synthesis | cell area after global placement (um^2) | utilization of the core left by the macros | measured by |
|---|---:|---|---:|---:|---:|---:|---|
| rsc_llr_store_pnr | 1,560 | 32 of 1024x8 | 1.581 | 2,220 | 60,483 | 8.4 % | `make pnr DESIGN=rsc_llr_store_pnr PNR_STEP=place` |
| rsc_encoder_pnr | 940 | 2 of 1024x16 | 0.159 | 14,137 | 236,166 | 36.5 % | `make pnr DESIGN=rsc_encoder_pnr PNR_STEP=place` |
| rsc_iter_ctrl_pnr | 1,700 | 4 of 4096x16, 8 of 256x48 | 1.597 | 3,554 | 86,692 | 7.5 % | `make pnr DESIGN=rsc_iter_ctrl_pnr` |

Three units have a layout top of reduced size:

- The reliability update is 106,943 cells in the large build, so `rsc_rtu_pnr` keeps 4 of the 32 stages of each reliability row (the unit's `DEPTH` parameter, which the engine leaves at the traceback depth `TB_DEPTH`), about an eighth of its cells. Each of the 2 x 16 rows is a chain of identical stages. A stage adds the exchange delta to the previous stage of the survivor and competitor rows, compares, keeps the smaller value in a 6-bit register and feeds only the next stage, so the reduced layout holds the same register-to-register path. What does not scale down is the fan-out of `xchg_delta` and `xchg_win`, each bit of which drives every stage of its state (8 here against 64 in the engine).
- The iteration controller was 249,357 cells at S = 8 when the large build's decision memory was flops, so its layout top sets the small build's S = 2. There each decision memory bank holds 129 words in two 256x48 macros and each extrinsic array bank is one 4096x16 macro. The controller logic is the same apart from its lane flags. The large build's decision memory of 16 macros and its read mux over 16 banks are not laid out.
- The register file's `SLOTS` parameter, `NUM_SLOTS` (4) unless set, sizes its slot registers, and `rsc_regfile_pnr` keeps one slot. The slots are identical copies that take the shared write data and the one commit engine's result and feed the same read-out, commit, receive and job engine selections, so one slot holds their register-to-register paths. The full unit adds two levels of 2-to-1 selection on those outputs and four loads on each write data and commit result bit. In the reduced unit the registers of slots 1 to 3 read 0 and end with PSLVERR, an `RX_SLOT` write that names one of them is refused with PSLVERR, and the job engine's selection reports them as not committed. The slots hold the CRC length and polynomial but no CRC matrix, which the job engine derives for each job, so the configuration port carries one slot and the layout top has 1,378 port bits. The synthesis step of `make pnr DESIGN=rsc_regfile_pnr` gives 32,906 cells (8,704 of them buffers from the flow's ABC script) with one slot, under the 40,000-cell limit, and 44,955 (12,418 buffers) with all four (`DESIGN_PARAMS="SLOTS 4"`), above it, because each slot adds about 4,000 cells of registers, selection and buffers.

The job engine's layout top has 5,575 port bits: the selected slot's configuration, the two job ports and one port for the CRC column matrix that the decoder and the encoder share. Two tracks apart they would need a 1,270 um die, so they are placed one track apart on Metal2 and Metal3, which needs about 640 um. The die is a 900 um square, set by the cells, which fill about 36 % of its core after synthesis. At a placement density of 0.6 its first detailed routing pass ended with 39,242 violations, most of them Metal2 shorts and spacing, and that run was stopped in its second pass. With the output packer's density of 0.4 and layer settings the first pass ended with 15,390 and the run passes.

`python3 scripts/pnr_table.py --out <OUT>` reads each unit's reports under `<OUT>/pnr` and prints this table, and `--out` can be repeated for runs made in several folders. Cells are counted after synthesis, the cell area and utilization after routing, with the buffers that the flow adds and, for a unit with macros, the macros. The slack is the worst of each corner after routing, with parasitics extracted from the routed wires. A unit whose reports are incomplete, or whose layout has a negative slack, an unrouted net or a router DRC violation, still gets a row, with FAIL and the reason in its result column, and the script then exits with an error.

| unit | cells | macros | cell area (um^2) | die (mm^2) | utilization | setup slow (ns) | hold slow (ns) | setup fast (ns) | hold fast (ns) | routed nets | router DRC | result | measured by |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|---|
| rsc_ingress_pnr | 111 | 0 | 3,721 | 0.040 | 15 % | 6.408 | 0.326 | 6.989 | 0.206 | 239 of 239 | 0 | pass | `make pnr DESIGN=rsc_ingress_pnr` |
| rsc_frame_sync_pnr | 28,169 | 0 | 443,307 | 1.386 | 34 % | 4.027 | 0.656 | 7.201 | 0.116 | 29,532 of 29,532 | 0 | pass | `make pnr DESIGN=rsc_frame_sync_pnr` |
| rsc_llr_store_pnr | 2,391 | 32 | 1,663,050 | 2.434 | 72 % | 2.017 | 0.746 | 8.472 | 0.132 | 5,716 of 5,716 | 0 | pass | `make pnr DESIGN=rsc_llr_store_pnr` |
| rsc_qpp_gen_pnr | 1,582 | 0 | 21,796 | 0.078 | 39 % | 5.503 | 0.114 | 9.040 | 0.083 | 1,955 of 1,955 | 0 | pass | `make pnr DESIGN=rsc_qpp_gen_pnr` |
| rsc_iter_ctrl_pnr | 3,554 | 12 | 1,726,170 | 2.890 | 63 % | 3.981 | 0.387 | 8.607 | 0.083 | 9,800 of 9,800 | 0 | pass | `make pnr DESIGN=rsc_iter_ctrl_pnr` |
| rsc_metric_manager | 7,601 | 0 | 98,174 | 0.306 | 37 % | 1.450 | 0.379 | 6.072 | 0.131 | 7,995 of 7,995 | 0 | pass | `make pnr DESIGN=rsc_metric_manager` |
| rsc_htu | 12,544 | 0 | 236,520 | 0.589 | 45 % | 2.781 | 0.361 | 5.569 | 0.053 | 16,368 of 16,368 | 0 | pass | `make pnr DESIGN=rsc_htu` |
| rsc_output_calc | 1,935 | 0 | 29,985 | 0.058 | 76 % | 6.213 | 0.392 | 9.378 | 0.173 | 2,672 of 2,672 | 0 | pass | `make pnr DESIGN=rsc_output_calc` |
| rsc_out_packer_pnr | 14,638 | 0 | 242,928 | 0.640 | 42 % | 0.599 | 0.354 | 4.719 | 0.043 | 21,480 of 21,480 | 0 | pass | `make pnr DESIGN=rsc_out_packer_pnr` |
| rsc_encoder_pnr | 14,139 | 2 | 444,237 | 0.884 | 55 % | 0.086 | 0.169 | 6.518 | -0.086 | 23,249 of 23,249 | 0 | FAIL: negative hold slack at the fast corner | `make pnr DESIGN=rsc_encoder_pnr` |
| rsc_job_engine_pnr | 16,719 | 0 | 469,396 | 0.810 | 64 % | 3.778 | 0.413 | 5.933 | 0.077 | 32,526 of 32,526 | 0 | pass | `make pnr DESIGN=rsc_job_engine_pnr` |
| rsc_regfile_pnr | 32,906 | 0 | 636,352 | 1.586 | 43 % | 3.429 | 0.605 | 6.567 | 0.107 | 40,373 of 40,373 | 0 | pass | `make pnr DESIGN=rsc_regfile_pnr` |
| rsc_axi_mgr_pnr | 2,366 | 0 | 60,742 | 0.152 | 50 % | 6.714 | 0.170 | 7.113 | 0.087 | 4,662 of 4,662 | 0 | pass | `make pnr DESIGN=rsc_axi_mgr_pnr` |

The table is from `python3 scripts/pnr_table.py` on the finished runs. The metric manager's detailed routing was stopped once during its antenna repair and then run again from its global route with the flow's `do-5_2_route` and `do-finish` steps, and its floorplan has the core 17.5 um inside the die rather than 20 um. The iteration controller passes with the floorplan described above, after two runs on a 1,620 um die in three macro columns had failed in hold repair and in global routing. The output packer was laid out on an earlier tree. Since then it registers its decision words and their parity and compare one clock after the memory read, and it has not been laid out again. The LLR store, which now registers its read data and parity result in the same way, was laid out again on this tree, and its worst setup slack went from 0.112 ns to 2.017 ns. The encoder was laid out on the tree before the configuration path carried one slot, which moved its CRC matrix input to a port of its own and changed none of its logic. Every net is routed with no DRC violation and setup is met at both corners, but hold misses by 0.086 ns at the fast corner at an address pin of an interleaver macro (see the known issues). The register file passes with one of its four slots, after a hold repair that added 6,632 buffers at a 0.2 ns margin. The reliability update has no finished layout (see the known issues).

## Adding files and tests

Every RTL file is listed in `rtl/rsc_large.f` and `rtl/rsc_small.f`, the package and interfaces first and every module after the modules it instantiates. Bound checker modules (`*_chk.sv`) are listed in `dv/chk.f` instead. `make lint` fails when a file under `rtl/` is missing from these lists.

A test is registered with one line in `dv/tests/<unit>.list`:

```
<test_name> <tb_top> <tb_filelist> <builds> <max_seconds> <gen_cmd> [plusargs...]
```

The runner compiles `rtl/rsc_<build>.f`, the SRAM models, the checkers and the testbench list with `-GS=8` or `-GS=2` and `--x-assign unique --x-initial unique`, then runs the binary with `+seed=`, `+out=`, `+verilator+rand+reset+2` and `+verilator+seed+` set from `SEED`, so every test starts from a random initial state. The generated C++ is built at `-O1`, except a file over 3 MB (the main coroutines of the top-level and register file testbenches, which hold every inlined task), which stays at `-O0`. The runner starts the compiles first, the top-level testbench's leading, and then the tests with the longest time limits, and it reuses unchanged objects through ccache when it is installed. A test passes only when it exits with 0, prints a line starting with `PASS`, and prints no line containing `FAIL`, `%Error` or `%Fatal`. A test named in `dv/tests/known_failures.list` is reported as XFAIL or XPASS and does not fail the run.

Mutants are one-line faults kept in `dv/mutants/mutants.tsv`. `dv/mutants/draw_mutants.py` adds rows to the table (`--dry-run` shows them first), and each row is run against the test that `dv/mutants/unit_tests.tsv` names for its unit. A row is enabled once that test passes. A mutant is killed only by a check of its test or by the testbench's cycle watchdog. A build error, a time-out, a crash or a testbench that cannot open or make its vectors is reported as an error and fails `make mutants`.

## Results

Figures with the command that measured each. A row measured on an earlier tree says so. A target is the requirement's figure.

| figure | target | result | measured by |
|---|---|---|---|
| Throughput, large build, K = 8,192, rate 1/2, exactly 8 iterations, memory latency 40, back-to-back jobs | 18 Mbit/s | 19.95 Mbit/s (26,278 cycles per job) | `make test BUILD=large TEST=top_throughput_large` |
| Throughput, small build, same jobs | 4.8 Mbit/s | 5.24 Mbit/s (100,023 cycles per job) | `make test BUILD=small TEST=top_throughput_small` |
| Throughput with the 4-state general inner code (1 + D^2)/(1 + D + D^2), same jobs | 18 Mbit/s large, 4.8 Mbit/s small | 18.50 Mbit/s large (28,339 cycles per job), 4.84 Mbit/s small (108,225 cycles per job) | `make test BUILD=large TEST=top_throughput_large_gen`, `make test BUILD=small TEST=top_throughput_small_gen` |
| Fixed-point loss at a BER of 1e-4, K = 2,048, rate 1/2 | 0.1 dB | 0.001 dB (fixed point 2.024 dB, floating point 2.023 dB, from points at 2.00 and 2.05 dB with 7 to 16 frame errors each) | `make model MODEL_ARGS="--workers 2"` |
| Reference check, information bits and errors per point | at least 1,000,000 bits and 100 errors | 2,162,688 bits with 320 fixed-point and 263 floating-point errors at 2.00 dB, 1,572,864 bits with 102 and 125 errors at 2.05 dB (the two points of the 1e-4 crossing) | `make model MODEL_ARGS="--workers 2"` |
| BER 1e-4 reached, K = 2,048, rate 1/2, inner code (1 + D^2)/(1 + D + D^2), large build, fixed point | none set | at 14.17 dB (points near 1e-4 hold 0 to 4 frame errors in 576 to 672 frames), on an earlier tree with the same decoder model | `make model MODEL_ARGS="--inner rec_4_n --whole-frame --points 12.5,13,13.25,13.5,14 --max-bits 1.2e6"`, then `--points 14.5 --max-bits 1.1e6 --include` with the first run's `curves.txt` |
| Fixed-point loss at a BER of 1e-4, same code | 0.1 dB | 0.53 dB (fixed point 14.17 dB, floating point 13.63 dB), missed, on the same earlier tree | same runs |
| Distance of the segment schedule from the whole-frame decode (S = 1) at a BER of 1e-4, same code | none set | 0.57 dB (whole frame 13.60 dB), on the same earlier tree | same runs |
| Sync recovery after a slip of 1 to 7 symbols, K = 64, rate 1/2 | the synchronizer loses at most the damaged frame and relocks at the next marker in 99% of trials, measured at the signal-to-noise ratio where the model's BER is 1e-4 | 1,000 of 1,000 trials (100.00 %) at Eb/N0 = 2.02 dB, the fixed-point model's 1e-4 point above | `make test BUILD=small TEST=sync_slip SEED=11` |
| Bounded recovery, cycles from an abort, an AXI error response or a parity error to the completion write and the next descriptor fetch | a completion is written and the subsystem is ready again within 256 cycles | at most 163 cycles in the control-path error tests, 51 to 195 cycles in the top-level error and parity tests | `make test BUILD=large TEST=ctrl_errors`, `make test BUILD=small TEST=top_abort,top_bus_err_desc,top_bus_err_data,top_bus_err_cpl,top_parity` |
| Formal properties (interleaver banks, normalization, completion progress) | all proved | 99 of 99 proved, unbounded | `make formal` |
| Mutants | 30 one-line RTL faults, half in control logic, each killed or proved equivalent by eqy or mcy, at most two waived with a reason | 30 faults in `dv/mutants/mutants.tsv`, 17 in control logic and 13 in other logic by the rule of `dv/mutants/draw_mutants.py`. 27 killed, 1 proved equivalent with eqy, 2 waived with a reason | `make mutants` |
| Worst setup slack at the slow corner, 64 MHz, buffered netlist before placement | 0 ns or more | large build 6.487 ns, small build 5.136 ns, no failing path in either | `make synth BUILD=large`, `make synth BUILD=small` |
| Area, standard cells before buffering and SRAM macros | none set | large build 1,178,242 cells (16.35 mm^2) and 66 macros (3.82 mm^2); small build 367,876 cells (5.30 mm^2) and 22 macros (2.93 mm^2) | `make synth BUILD=large`, `make synth BUILD=small` |
| Line and branch coverage of `rtl/`, each build, over every test | 90 % of lines and of branches, every cover point of the test plan hit | large 98.9 % of lines (3,335 of 3,371), 98.2 % of branches (1,821 of 1,854); small 99.0 % of lines (3,338 of 3,371), 98.2 % of branches (1,821 of 1,854); 83 of the 83 listed cover points hit on each build | `make test BUILD=large COVERAGE=1`, `make test BUILD=small COVERAGE=1`, `make coverage` |
| CI run, lint, test on both builds with coverage, coverage, elab, formal and mutants | half an hour | 33 min 35 s on 8 cores, with 152 minutes of user and 12 minutes of system CPU time, while unit layouts ran beside it for its first 27 minutes. Its two top-level testbench compiles took 1,491 s and 1,446 s. On 2 cores it is estimated at about 82 minutes from that CPU time, and was not measured. See known issues | `bash .ci/run`, which runs `make ci` |
| Routed units, every net routed, no router DRC violation, setup and hold slack at the slow and fast corners | 0 ns or more, no DRC violation, every net routed | twelve units pass: ingress, frame synchronizer, LLR store, QPP generator, iteration controller, metric manager, hard decision traceback, output calculation, output packer, AXI manager, job engine and register file (one of its four slots), worst setup slack 0.599 ns (output packer, slow corner) and worst hold slack 0.043 ns (output packer, fast corner). The output packer was laid out before its read data was registered. The encoder's finished run misses hold by 0.086 ns at the fast corner and its second run was stopped in detailed routing, and the reliability update has no finished layout, see known issues | `make pnr DESIGN=<unit>` for each unit in the table of the section Layout, then `python3 scripts/pnr_table.py` |
| Gate-level netlist of the small build, a descriptor test and a model-checked decode | both pass | `top_desc_err` (4,518 cycles) and `top_decode_single` (18,065 cycles, checked against the reference model) pass in Verilator, each in its RTL cycle count, without bound checkers, extrinsic monitor or extrinsic trace check (see known issues) | `make synth BUILD=small`, then `make gate-sim` |
| Gate-level netlist of the small build from X, output ports known after reset | every port | every port of `rsc_top` known | `make synth BUILD=small`, then `make gate-reset` |

## Known issues

Open failures, missed targets and features not yet built are listed in `doc/known_issues.rst`.
