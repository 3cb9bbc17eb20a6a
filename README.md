# roller-sccc

roller-sccc is a serially concatenated convolutional code subsystem for aeronautical telemetry receivers, in IHP SG13G2 with its SRAM macros at 64 MHz. It combines two streams of 6-bit soft symbols, finds the frame marker and decodes each frame with S soft-output Viterbi engines, and an encoder produces frames for the modulator. Firmware drives it through APB4 registers and descriptor rings that it reads and writes over a 64-bit AXI4 manager.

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
- A max-log-MAP engine beside the SOVA engine in every lane, chosen per configuration slot, with sliding windows of 32 steps.
- Descriptor and completion rings with abort, bus error and parity error handling, statistics and an error log.
- Two builds: large with S = 8 engines and small with S = 2.
- Every engine and every unit between the memories and the engines built for one or two trellis steps a clock (`STEPS`), with a valid per step and dual-port banks at two steps.

## Builds

| build | engines S | steps per clock STEPS | `ID` |
|---|---|---|---|
| large | 8 | 2 | 0x5CCC1228 |
| small | 2 | 1 | 0x5CCC1212 |

This tree is release 1.2. Both builds have the SOVA and max-log-MAP engines, and the large build takes two trellis steps a clock (radix-4 add-compare-select in both engines and dual-port frame and extrinsic banks) where the small build takes one. The `VERSION` field of the `ID` register reads 0x12 (major number 1 in bits [15:12], minor number 2 in bits [11:8]), and the `STEPS` field in bits [7:4] gives the trellis steps that every engine takes per clock. Every unit between the memories and the engines is written once for both values of `STEPS`. The release checks that this tree does not meet are in the known issues.

## Running

You need GNU make, gcc, Verilator 5.052, slang, Yosys with the slang frontend, SymbiYosys, eqy and Python 3 with NumPy. The physical targets also need OpenROAD, its flow and the IHP SG13G2 PDK (Implementation, section Tools).

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds and on the large build at `STEPS` = 2, a compile check of `sw/rsc_regs.h` and a test of the layout scripts |
| `make test BUILD=large` | every test of the large build (or `BUILD=small`) |
| `make test BUILD=small TEST=sync_slip SEED=11` | one test with one seed |
| `make test BUILD=large COVERAGE=1` | the same tests with line and cover-point coverage |
| `make coverage` | coverage figures of both builds from that data |
| `make elab` | Yosys elaboration, failing on latches, loops and bad drivers |
| `make model` | floating-point and fixed-point curves of the reference model |
| `make synth BUILD=large` | synthesis to IHP SG13G2 cells, area by unit and timing at the slow corner, the large build in split runs |
| `make pnr` | place and route of the large build unit by unit with the OpenROAD flow, every layout of `syn/pnr_large.list`, then the results table, failing when a layout misses |
| `make pnr BUILD=small PNR_JOBS=2` | the same for the small build from `syn/pnr_small.list`, two layouts at a time |
| `make pnr DESIGN=rsc_htu DESIGN_PARAMS="STEPS 2"` | one layout, in its work folder `build/pnr/rsc_htu-STEPS2` |
| `python3 scripts/pnr_table.py --list syn/pnr_large.list` | the results table of the layouts of a list, or without `--list` of every work folder under `build/pnr` |
| `make gate` | simulation and reset check of the small build's netlist |
| `make formal` | SymbiYosys proofs |
| `make mutants` | every enabled mutant against its test |
| `bash .ci/run` | what CI runs: `make ci`, which runs lint, test on both builds with coverage, elab, formal and mutants side by side, then coverage |

The whole design is far past 40,000 cells, so `make pnr` lays out each build unit by unit, with the one config `syn/config.mk` and the one SDC `syn/rsc.sdc`. The SOVA and max-log-MAP engines are laid out by their sub-units and the large build's decision memory on its own. The inner schedule, correction pass, outer reader and lane gearboxes of the decoder are laid out from their own modules, and the own logic of the decoder and of each engine is in no layout. The reliability update, the iteration controller and the register file have layout tops of reduced size (Implementation, sections Layout and Layout tops of reduced size). A top with a `STEPS` parameter must get `STEPS` in `DESIGN_PARAMS`, because the value picks its settings. Before the flow starts, `make pnr` writes a stamp of the layout's inputs (the flow settings for its top and the hash of every file it depends on) into its work folder, and it starts a layout over when the folder holds one of other inputs, because the flow does not redo its steps when `syn/config.mk` changes. The results table fails a layout whose stamp is missing or differs from the tree, so a layout of an earlier tree never passes.

## Results

Each figure names the command that measured it, and a figure measured on other RTL names its commit. A figure without a commit is of this tree's RTL: the test, throughput, coverage, formal, mutant and CI figures come from the run of `bash .ci/run` on commit be87125, after which only documents and the flow settings changed. The large build's synthesis figures come from `make synth` on commit dbde799, whose RTL is this tree's. The small build's synthesis and the gate-level figures come from runs of commit 063b8f6, and `make synth BUILD=small` and `make gate` were not run again after the metric manager and the max-log-MAP recursion took registers at their own boundaries, the max-log-MAP engine's backward recursions began to swap roles and the max-log-MAP buffer took banks. A target is the requirement's figure. The Implementation guide explains the runs.

| figure | target | result | measured by |
|---|---|---|---|
| Throughput, large build, K = 8,192, rate 1/2, exactly 8 iterations, memory latency 40, back-to-back jobs | 18 Mbit/s | 31.86 Mbit/s (16,456 cycles per job, one job per frame time, two steps a clock) | `make test BUILD=large TEST=top_throughput_large` |
| Throughput, small build, same jobs | 4.8 Mbit/s | 5.24 Mbit/s (100,023 cycles per job) | `make test BUILD=small TEST=top_throughput_small` |
| Throughput with the 4-state general inner code (1 + D^2)/(1 + D + D^2), same jobs | 18 Mbit/s large, 4.8 Mbit/s small | 31.86 Mbit/s large (16,456 cycles per job), 4.85 Mbit/s small (108,191 cycles per job) | `make test BUILD=large TEST=top_throughput_large_gen`, `make test BUILD=small TEST=top_throughput_small_gen` |
| Throughput in max-log-MAP mode, same jobs as the two rows above | 18 Mbit/s large, 4.8 Mbit/s small | 31.86 Mbit/s large (16,456 cycles per job), 5.15 Mbit/s small (101,743 cycles per job) | `make test BUILD=large TEST=top_throughput_large_map`, `make test BUILD=small TEST=top_throughput_small_map` |
| Throughput in max-log-MAP mode with the general inner code, same jobs | 18 Mbit/s large, 4.8 Mbit/s small | 31.86 Mbit/s large (16,456 cycles per job), 4.77 Mbit/s small (109,903 cycles per job), small missed, see known issues | `make test BUILD=large TEST=top_throughput_large_map_gen`, `make test BUILD=small TEST=top_throughput_small_map_gen` |
| Decode cycles at two steps a clock, decode datapath of the large build at `STEPS` = 2, rate 1/2, exactly 8 iterations, job start to done | under 16,456, the clocks of one frame | 13,362 SOVA and 14,319 max-log-MAP at K = 8,188, 14,341 max-log-MAP at K = 8,192 (budgets with the job overhead 13,960 and 14,730) | `make test BUILD=large TEST=dp_k8188_r12_steps2,dp_k8188_r12_map_steps2,dp_k8192_r12_map_steps2` |
| Decode cycles of the large build, K = 8,192, rate 1/2, memory latency 40, descriptor fetch to completion write, 8 iterations | under 16,456, the clocks of one frame | 13,482 SOVA and 14,442 max-log-MAP, 14,495 and 15,447 with the general inner code (budgets 13,960 and 14,730) | `make test BUILD=large TEST=top_steps_throughput,top_steps_throughput_map,top_steps_throughput_gen,top_steps_throughput_map_gen` |
| Latency of the small build, descriptor fetch to completion write response, K = 8,192, rate 1/2, exactly 8 iterations, memory latency 40, frame already captured | none set | 100,019 cycles SOVA and 101,739 max-log-MAP, 108,187 and 109,899 with the general inner code | `make test BUILD=small TEST=top_throughput_small,top_throughput_small_map,top_throughput_small_gen,top_throughput_small_map_gen` |
| Decode cycles of the same jobs at 16 iterations | under the budgets 27,320 SOVA and 28,860 max-log-MAP | 26,554 SOVA and 28,482 max-log-MAP, 27,567 and 29,487 with the general inner code, both missed, see known issues | `make test BUILD=large TEST=top_steps_throughput_16,top_steps_throughput_16_map,top_steps_throughput_16_gen,top_steps_throughput_16_map_gen` |
| Fixed-point loss at a BER of 1e-4, K = 2,048, rate 1/2 | 0.1 dB | -0.020 dB, the fixed point ahead (fixed point 2.002 dB, floating point 2.022 dB), measured on commit 048d8aa | `make model MODEL_ARGS="--points 1.95,2.00,2.05 --max-bits 1e7 --workers 3"` |
| Reference check, information bits and errors per point | at least 1,000,000 bits and 100 errors | 1,179,648 bits with 726 fixed-point and 553 floating-point errors at 1.95 dB, 2,064,384 bits with 210 and 236 at 2.00 dB, 1,474,560 bits with 102 and 125 at 2.05 dB, measured on commit 048d8aa | the same run |
| Fixed-point loss at a BER of 1e-4, K = 2,048, rate 1/2, max-log-MAP | 0.1 dB | 0.019 dB (fixed point 1.981 dB, floating point 1.962 dB), measured on commit 048d8aa | `make model MODEL_ARGS="--algorithm map --points 1.90,1.95,2.00 --max-bits 1e7 --workers 3"` |
| Reference check of the max-log-MAP run | at least 1,000,000 bits and 100 errors | 1,179,648 bits with 518 fixed-point and 338 floating-point errors at 1.90 dB, 1,179,648 bits with 190 and 140 at 1.95 dB, 5,013,504 bits with 372 and 288 at 2.00 dB, measured on commit 048d8aa | the same run |
| Gain of max-log-MAP over SOVA with the Hagenauer rule at a BER of 1e-4, same code | none set | 0.021 dB in fixed point (1.981 against 2.002 dB), 0.060 dB in floating point (1.962 against 2.022 dB), both measured on commit 048d8aa | the two runs above |
| BER 1e-4 reached, K = 2,048, rate 1/2, inner code (1 + D^2)/(1 + D + D^2), large build, fixed point | none set | at 14.17 dB, measured on commit ab57aae | `make model` with `--inner rec_4_n`, see Implementation, section Reference model curves |
| Fixed-point loss at a BER of 1e-4, same code | 0.1 dB | 0.53 dB (fixed point 14.17 dB, floating point 13.63 dB), missed, measured on commit ab57aae | same runs |
| Distance of the segment schedule from the whole-frame decode (S = 1) at a BER of 1e-4, same code | none set | 0.57 dB (whole frame 13.60 dB), measured on commit ab57aae | same runs |
| Sync recovery after a slip of 1 to 7 symbols, K = 64, rate 1/2 | at most the damaged frame lost and relock at the next marker in 99 % of trials, at the Eb/N0 of the model's BER of 1e-4 | 1,000 of 1,000 trials (100.00 %) at Eb/N0 = 2.02 dB, measured on commit b5b3444 | `make test BUILD=small TEST=sync_slip SEED=11` |
| Bounded recovery, cycles from an abort, AXI error response or parity error to the completion write and the next descriptor fetch | completion written and ready again within 256 cycles | at most 176 cycles in the control-path error tests, 51 to 195 cycles in the top-level error and parity tests on commit c2fa031, which counted parity cases from the flip, at most 77 cycles (large build) and 85 cycles (small build) from the failing read in `top_parity` with seeds 1 to 10, measured on commit 20fbf91 | `make test BUILD=large TEST=ctrl_errors`, `make test BUILD=small TEST=top_abort,top_bus_err_desc,top_bus_err_data,top_bus_err_cpl,top_parity`, `make test BUILD=large TEST=top_parity SEED=n` and `BUILD=small`, n = 1 to 10 |
| Formal properties (interleaver banks and ports, one and two steps a clock, normalization, metric manager against single steps, completion progress) | all proved | 671 of 671 proved, unbounded (interleaver 67, metric manager 186, max-log-MAP recursion 405, job engine 13), 36 tasks in 3,531 s with 4 at a time at a lower priority beside the rest of CI; the two-step metric manager tasks hold under three lemmas that no task proves (Known issues) | `make formal` (run by `bash .ci/run`) |
| Mutants | 30 one-line RTL faults, half in control logic, each killed or proved equivalent by eqy or mcy, at most two waived with a reason | 41 faults, 24 drawn in control logic and 17 in other logic: 38 killed, 1 proved equivalent with eqy and 2 waived with a reason, so none survives. The rows whose lines moved into `rsc_acs` or changed with the `STEPS` parameter follow their new text | `make mutants` (run by `bash .ci/run`) |
| Worst setup slack at the slow corner, 64 MHz, buffered netlist before placement | 0 ns or more | small build 5.100 ns, no failing path, max-log-MAP recursions 7.729 ns; large build at two steps a clock 2.526 ns, no failing path, on the max-log-MAP forward recursion, with the SOVA metric manager at 5.361 ns, the register exchange at 7.114 ns (reliability update) and 8.663 ns (hard decisions) and the rest of the build at 6.236 ns, timed in split runs on commit dbde799 (Implementation, section Synthesis and timing) | `make synth BUILD=small`, `make synth BUILD=large` |
| Area, standard cells before buffering and SRAM macros | none set | small build 509,859 cells (8.06 mm^2) and 22 macros (2.93 mm^2), one max-log-MAP engine 71,190 cells (1.37 mm^2) beside one SOVA engine of 129,052 cells (1.74 mm^2); large build 4,285,935 cells (56.14 mm^2) and 50 macros (5.93 mm^2), one max-log-MAP engine 186,222 cells (2.80 mm^2) beside one SOVA engine of 325,854 cells (3.83 mm^2), the engines from commit aeba0d2 | same runs |
| Line and branch coverage of `rtl/`, each build, over every test | 90 % of lines and of branches, every cover point of the test plan hit | large build 99.1 % of lines (4,226 of 4,266) and 98.3 % of branches (2,335 of 2,375) over its 301 tests that ran to the end, small build 98.8 % (4,018 of 4,065) and 97.6 % (2,170 of 2,224) over 188, every cover point hit (141 on the large build, 104 on the small). The three listed known failures leave no coverage data | `bash .ci/run`, which runs `make test BUILD=large COVERAGE=1`, `BUILD=small` and `make coverage` |
| CI run, lint, tests of both builds with coverage, elab, formal and mutants | half an hour | 59 min 26 s on 8 cores, passed, with a layout beside it for its first 16 minutes, so missed (Known issues). The run of commit e107d4e with no other build on the machine took 69 min 51 s and 486 min of user and 21 min of system CPU time. Large build 301 passed and 2 known failures, small build 188 passed and 1 known failure | `bash .ci/run`, which runs `make ci` |
| Routed units, every net routed, no router DRC violation, setup and hold slack at the slow and fast corners | 0 ns or more, no DRC violation, every net routed | `make pnr` fails on this tree, because its table fails every layout that was not run on this tree's inputs, see known issues. On inputs that give this tree's stamps the metric manager at `STEPS` = 2 (0.765 ns setup slow, 0.160 ns hold fast, 43,356 nets routed), the register file at `STEPS` = 2 (2.844, 0.091), the reliability update at `STEPS` = 2 (0.266, 0.157), the iteration controller at `STEPS` = 2 (0.642, 0.034), the frame synchronizer (3.686, 0.095), the ingress (6.408, 0.206) and the AXI manager (5.829, 0.097) pass. At `STEPS` = 2 on commit 928ee7d, whose RTL of these units is the same, the hard decision traceback (0.670, 0.074), the output calculation (4.028, 0.163), the LLR store with its 16 dual-port macros (1.950, 0.048) and the QPP generator (2.700, 0.084) pass. The max-log-MAP recursion at `STEPS` = 2 met setup with 0.50 ns after global routing and its detailed routing was stopped. The decision memory, encoder, LLR stage, output packer and job engine passed on the earlier commits given in Implementation, section Layout results, and were not laid out again after their RTL changed. The alpha buffer's 16-entry form and the units of the decoder halves were not laid out | `make pnr` (every line of `syn/pnr_large.list`), or `make pnr DESIGN=<top> DESIGN_PARAMS="..."` for one line, then `python3 scripts/pnr_table.py --list syn/pnr_large.list` |
| Gate-level netlist of the small build, a descriptor test and a model-checked decode | both pass | `top_desc_err` (4,518 cycles) and `top_decode_single` (18,065 cycles) pass, without bound checkers or extrinsic monitor, see known issues | `make synth BUILD=small`, then `make gate-sim` |
| Gate-level netlist of the small build from X, output ports known after reset | every port | every port of `rsc_top` known | `make synth BUILD=small`, then `make gate-reset` |

## Documents

- [Interface specification](doc/interface.rst) gives the ports, registers, descriptors, completions and errors.
- [Decoding algorithm](doc/algorithm.rst) defines the code, the encoder and the decoder to the bit.
- [Receive path](doc/receive.rst) describes the ingress, the frame synchronizer and the LLR store.
- [Verification](doc/verification.rst) describes the reference model, the testbenches, fault injection and coverage.
- [Design review](doc/design_review.rst) lists the cases worked through the microarchitecture and the test that covers each.
- [Implementation](doc/implementation.rst) covers synthesis, layout, gate-level simulation, CI time and adding files and tests.
- [Known issues](doc/known_issues.rst) lists the open failures, missed targets and features not yet built.

## Known issues

Open failures, missed targets and features not yet built are listed in `doc/known_issues.rst`.
