Known issues
============

This is the one list of what the block does not yet do, what fails, and what was not run. Each entry gives its reason.
Tests named here stay in the suite. A test listed as a known failure in ``dv/tests/known_failures.list`` runs in every
``make test`` and is reported as XFAIL without failing the run.

Restrictions of the code family
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason and status
   * - A general inner code reaches BER 1e-4 late. With (1 + D^2)/(1 + D + D^2) at K = 2,048 and rate 1/2 the large
       build's schedule needs 14.17 dB in fixed point, 0.57 dB more than the whole-frame decode, and the fixed-point
       loss is 0.53 dB against the specification's 0.1 dB (README, section Results).
     - The inverse of such a code has infinite length, so the first inner half carries little information and the
       decode has no waterfall even on one engine. On the segment schedule a channel error before a segment boundary
       makes the chained boundary state wrong, and the corrected extrinsics of every later segment are then wrong on
       about half of their bits at full reliability. The fixed-point decode loses frames that the floating-point
       decode recovers (one of 672 at 14.0 dB). Each figure rests on 0 to 4 frame errors per point near 1e-4. These
       points stop at the bit limit of their runs (``--max-bits`` of 1.1 and 1.2 million, 576 to 672 frames), short
       of the reference check's 100 errors per point. One change of the schedule was tried in the model only:
       capping the corrected extrinsics of each segment at the path-metric margin of the boundary states before it
       halved the fixed-point bit errors at 12.5 dB on 144 frames and changed little at 13.0 dB. It is not specified
       or built.
   * - At K = 8,192 and rate 1/2, N = 16,392 = 2^3 x 3 x 683 admits only ``f2`` of 4,098, 8,196 or 12,294, so the
       quadratic permutation is nearly linear.
     - The interleaver is weak at this size and costs coding gain. The reference model left 54 bit errors in one
       frame at 2.5 dB after 8 iterations. The block decodes it correctly, and the choice of K and rate is
       firmware's.
   * - Some puncture masks are catastrophic for some outer codes (the rate 3/4 mask 0x17 with the (7,5) code cannot
       be decoded even without noise).
     - The commit checks the rate and that every step keeps a bit, not the distance of the punctured code. Firmware
       must choose a mask that suits its code. The tests at rate 3/4 use the systematic (1, 5/7) code.

Receive path
------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason and status
   * - A frame is queued only when the next marker position has passed the writer, about 200 symbols after the
       frame's last symbol.
     - The synchronizer decides on a slip at the next marker before it closes the frame. The last frame of a
       transmission waits until about 200 more symbols arrive.
   * - A weight change applies to symbol pairs that were accepted about 95 pairs before the write.
     - The weights are applied where the symbols leave the per-channel deskew lines, to avoid about 1,000 flops of
       weighted delay.

Implementation and sign-off
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason and status
   * - Timing after routing is known only for the units that ``make pnr`` has finished.
     - ``make synth`` buffers the netlist without placement and times it at the slow corner without wire delay. The
       small build meets 64 MHz with 4.075 ns of setup slack and the large build with 5.219 ns, so no path was fixed
       in the RTL. Wire delay, the reset net and hold at both corners are checked only by ``make pnr``, and only for
       the units whose layout has finished (README, section Layout).
   * - SRAM macro read data arrives 7 to 9 ns after the clock at the slow corner.
     - Every macro read path of both builds meets timing before placement. The closest is the LLR store read into the
       inner scheduler, with 4.075 ns of slack in the small build and 5.219 ns in the large one (``make synth``). The
       margin left for wires is checked only after placement. In the routed LLR store the path from a macro to an
       output port has 0.112 ns of setup slack at the slow corner against the 4.0 ns output delay of the layout top
       (``make pnr DESIGN=rsc_llr_store_pnr``).
   * - The decision memory read of the large build has not been timed since the memory moved to SRAM macros.
     - Each of its 16 banks holds 33 words of 65 bits, under the 4,096-bit threshold of ``rsc_ram``, so the bank asks
       for the macro mapping. A bank is one 64x64 macro with the 64 data bits and a column of 33 flops with the
       parity bits, 16 macros (0.81 mm^2) and 528 flops in all, against 140,963 cells (3.13 mm^2) of flops before.
       The read latency is one clock, as before. The 64x64 macro delivers its data about 5.2 ns after the clock, and
       the read into the output packer, which has 7.394 ns of slack from the 256x48 macros of the small build
       (``make synth BUILD=small``), gains two levels of bank select. The next ``make synth BUILD=large`` checks it.
   * - The small build's decision memory banks use two 256x48 macros each.
     - One 256x64 macro and a column of 129 parity flops would take about 0.04 mm^2 less per bank (0.15 mm^2 for the
       four banks). ``rsc_ram`` keeps padded macro columns for arrays mapped by size, because the floorplan of the
       iteration controller places each of its macros by instance name.
   * - The register file and job engine figures of ``make synth`` predate the CRC matrix derived per job.
     - The slots now keep only the CRC length and polynomial, and the job engine derives each job's matrix (Decoding
       algorithm, section Job derivations). That removed the 10,240 flops of matrices from the register file and the
       latched copy from the job engine, and the configuration port now carries one selected slot. The README's
       synthesis table (50,351 cells for the register file and 17,928 for the job engine in the small build) has not
       been measured again. The synthesis step of ``make pnr DESIGN=rsc_regfile_pnr`` gives 32,906 cells with one slot
       and 44,955 with four, and the job engine's layout top has 5,575 port bits instead of 17,394.
   * - The CI time on a 2-core machine is estimated, not measured.
     - ``bash .ci/run`` took 19 min 35 s on 8 cores with 136 minutes of CPU time, so it is estimated at about 70
       minutes on 2 cores (README, section Results). The C++ builds of the testbenches take about half of the test
       step's CPU time, the simulations a fifth and the reference model's vector generation a sixth.
   * - The main initial block of the top-level testbench compiles to one C++ function of 410,000 lines (29.6 MB),
       because Verilator inlines every task into its caller.
     - It is the longest single compile of CI (two to three minutes at ``-O0``) and it stays at ``-O0``, because GCC
       at ``-O1`` was stopped after half an hour on it. The register file testbench has three such files of
       4.8 to 9.5 MB. Marking the testbench's larger tasks ``/*verilator no_inline_task*/`` would keep them as
       functions of their own and has not been tried.
   * - The encoder, the reliability update, the job engine and the register file have no finished layout, so the
       release check of ``make pnr`` is not met for them.
     - The layouts ran four to six at a time on a shared 8-core machine, where detailed routing alone took one to three
       hours for a unit of 10,000 to 30,000 cells. The encoder (``make pnr DESIGN=rsc_encoder_pnr``, 940 um die)
       started detailed routing with 19,399 violations and had not finished when the results were recorded, nor had
       the reliability update at 4 stages per row (``make pnr DESIGN=rsc_rtu_pnr``), which had reached detailed
       routing. The job engine (``make pnr DESIGN=rsc_job_engine_pnr``) stopped in clock tree synthesis when hold repair
       reached the buffer limit (RSZ-0060) after 8,464 buffers with 0.145 ns still missing, because each of its 17,394
       input bits feeds a flop. A second run with the 0.1 ns margin and 100 % buffer limit of the other units with
       many input flops had not finished. The register file's layout top keeps one of the four slots and still has
       49,003 cells after the flow's synthesis, past 40,000 (36,532 with the mapping of ``make synth``, which adds no
       buffers), because the commit engine, the edge tables and the statistics do not scale with the slots (README,
       section Layout), so it was not run. Laying out ``rsc_slot_commit`` on its own, or deriving the CRC matrix at
       job start (see the register file entry above), would bring it under the limit.
   * - The iteration controller's layout fails, after two attempts, in global routing and in setup timing at its
       ports.
     - ``make pnr DESIGN=rsc_iter_ctrl_pnr`` lays it out at S = 2 with 12 macros on a 1,620 um die (README, section
       Layout). The first run stopped in clock tree synthesis when hold repair reached the buffer limit (RSZ-0060),
       with 898 macro inputs fed from input ports missing hold by up to 1.672 ns. The second run, with a 0.1 ns margin
       and a 100 % buffer limit, met hold with 1,851 buffers but ended global routing with 8,225 overflows
       (GRT-0116), in the channels between the macro columns and along the bottom edge where the pins of the band of
       cells leave the core. After clock tree synthesis its worst setup slack was -0.51 ns, from an extrinsic array
       macro through the parity tree to the output ``o2i_parity_err`` (9.0 ns from the macro clock to its data,
       1.23 ns of clock latency, and the 4.0 ns output delay of the layout top). In the design that output stays
       inside the decoder, whose macro read paths have at least 4.075 ns of slack in ``make synth BUILD=small``. A
       wider middle band and channels, and a layout top whose port delays follow the clock latency, are the next
       steps.
   * - The metric manager's layout figures do not come from a plain ``make pnr DESIGN=rsc_metric_manager`` of this
       tree.
     - Its floorplan had the core 17.5 um inside the die, where ``syn/config.mk`` now gives 20 um, and its detailed
       routing was run again from its global route with the flow's ``do-5_2_route`` and ``do-finish`` steps.
   * - The output packer passes only with its third run's settings.
     - Its first two runs, at a placement density of 0.6, did not finish detailed routing. The third, at 0.4 and with
       more of Metal2 and Metal3 left free in global routing, passes (README, section Layout).
   * - The mutant table holds 16 faults in control logic and 14 in other logic.
     - The row that replaced m016, whose line was gone, was drawn from control logic, so control logic has one fault
       more than half. Rows leave the table only when they do not build or their line is gone.
   * - The README's commands for the curves of the general inner code do not give the worker count of their runs.
     - ``curves.py`` stops a point at the end of a batch of frames on every worker, so the frame count of a point
       (576 and 672 in those rows) depends on ``--workers``, which the commands leave at the machine's core count.
   * - The gate-level testbench of ``make gate-sim`` has no bound checkers and no extrinsic monitor, and only
       ``top_desc_err`` has been run on the netlist.
     - Both bind into the RTL hierarchy, which the netlist does not have. The test checks its completions, error log,
       counters and encoded frames as in RTL simulation, but no assertion watches the units. The parity tests,
       ``top_abort_iters``, ``top_cover_abort_outer`` and ``top_cover_i2o_parity`` read the RTL hierarchy and fail when
       you run them at gate level, and a model case run there has no extrinsic trace check.
