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

Registers and interrupt
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason and status
   * - ``irq`` rises one cycle later after a completion write than the interrupt timing of the Interface
       specification gives.
     - With ``CPL`` enabled, ``irq`` is first high three clock edges after the handshake of the completion write's
       OKAY response, where the specification gives two. The AXI manager registers every write response before the
       job engine sees it, so ``IRQ_STATUS.CPL`` is set one cycle after the handshake. ``IRQ_STATUS`` writes and
       ``IRQ_ENABLE`` writes change ``irq`` at the specified distance. Removing the response register would move every
       response-driven step of the job engine by one cycle, and it was not done for this release. ``top_irq_mask``
       fails on both builds and is listed in ``dv/tests/known_failures.list``.

   * - Some statements of the Interface specification have no check in any test.
     - A trace of the specification against the tests found no check that a ring size change moves no index, that
       reserved descriptor fields are ignored, of the largest ``K`` at rates 2/3, 3/4 and 4/5 in the legal block sizes
       table, or of ring setup refused while ``STATUS.BUSY`` is set with ``ENABLE`` at 0 at the top level (the register file
       testbench checks it). ``STAT_OVERFLOWS`` and ``STAT_DESKEWS`` are checked only in the receive path and
       register file testbenches.

   * - ``top_table_commit_decode`` does not always tell which table its queued job should use.
     - The test reads ``TABLE_STATUS`` every third cycle. When the pending bits clear within the two cycles around the
       queued job's descriptor request (seen on the large build with seed 2), the job is checked only for its status
       and sync fields, and the extrinsic monitor checks its halves against the model run on the tables the job
       received. Its completion and data are then not compared with the model's result for either code.

Testbench strength
------------------

A set of faults was planted by hand, one at a time, in copies of the RAM wrapper, the SISO engine, the receive path and
the decode datapath, and run against each unit's test list. Of 29 faults, 17 were caught by the tests as they were, 9
are caught after the testbenches were extended, and the three below survive.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason and status
   * - A fault that loads the RAM wrapper's row select on every request, writes included (``rsc_ram_macro``),
       survives ``ram_wrapper``.
     - The row select can change at the earliest at the edge that ends the read data cycle. Read data is defined only
       while ``rvalid`` is high, and every user takes it only with its own read flag, so the fault is judged
       equivalent. This is argued, not proved.
   * - A fault that leaves stale upper bits in a bank's last partial decision word (``rsc_out_gearbox``) survives the
       datapath tests.
     - The output packer masks those bits out of the output and the CRC. In the stability compare the stale bits repeat
       the same iteration's preceding full word, so any difference is already flagged there, and a bank with no full
       word starts from zero. Argued equivalent, not proved.
   * - A fault that removes the two-value slack of the outer gearbox FIFO (``rsc_outer_gearbox``) survives the
       datapath tests.
     - The FIFO's count already includes the reads in flight, and while it holds values the gearbox pops at least one
       each clock, because every step keeps a bit and the engine takes a step every clock. A read issued at a full
       count lands after two pops, so the slack is never used. Argued, not proved.
   * - Two ``flip_bit`` calls into one SRAM macro model in the same time step flip only the second bit.
     - The model passes every flip through one event and one set of variables. A test that flips two bits of one
       macro lets one time step pass between the calls.

Implementation and sign-off
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason and status
   * - Timing with wires is known only unit by unit.
     - ``make synth`` buffers the netlist without placement and times it at the slow corner without wire delay. The
       large build meets 64 MHz there with 6.487 ns of setup slack and the small build with 5.136 ns. Wire delay, the
       reset net and hold at both corners are checked only by ``make pnr``, one unit at a time against the port
       budgets of ``syn/rsc.sdc``, and the paths between units are not timed with their wires.
   * - ``make synth`` and ``make gate`` were not repeated on this tree.
     - Their figures are from earlier trees. Since then the register file passes the ``CTRL`` receive enable straight
       to the receive path, in place of a registered copy one cycle later, the encoder starts its outer code a clock
       after the job from a registered start and CRC length and gives its inner code registered permutation fields,
       and the other RTL changes are comments and changes proven equivalent with eqy.
   * - SRAM macro read data arrives 7 to 9 ns after the clock at the slow corner.
     - Every unit that owns a macro registers the read data, and any parity result or select on it, before it leaves
       the unit. The closest macro read path of the large build is the LLR store read into its own read register,
       with 6.487 ns of slack, and the decision memory read has 7.996 ns (``make synth BUILD=large``). The margin left
       for wires is checked only after placement. The routed LLR store of this tree has 2.017 ns of setup slack at
       the slow corner (``make pnr DESIGN=rsc_llr_store_pnr``), where its layout before the read data was registered
       had 0.112 ns from a macro to an output port.
   * - The encoder's layout meets hold at the fast corner by 0.010 ns.
     - ``make pnr DESIGN=rsc_encoder_pnr`` repairs hold to a 0.3 ns margin, and the routed wires take 0.29 ns of it at
       a data pin (``A_DIN[8]``) of an interleaver macro. With a 0.1 ns margin an earlier run missed hold by 0.086 ns
       at an address pin of the same RAM. The margin also puts hold delay cells on the CRC column sum, which the
       ``job_crc_cols`` ports feed directly, and these cells lengthen the encoder's own register paths through the sum
       (3.9 ns on the worst one after clock tree synthesis). The run still meets setup at the slow corner with
       1.291 ns. A change of wiring or placement can take the hold slack below zero.
   * - The small build's decision memory banks use two 256x48 macros each.
     - One 256x64 macro and a column of 129 parity flops would take about 0.04 mm^2 less per bank (0.15 mm^2 for the
       four banks). ``rsc_ram`` keeps padded macro columns for arrays mapped by size, because the floorplan of the
       iteration controller places each of its macros by instance name.
   * - CI's time on a 2-core machine is estimated, not measured, and is past the half hour.
     - ``bash .ci/run`` of this tree took 27 min 51 s on 8 cores with 167 minutes of CPU time, while unit layouts ran
       beside it, so it is estimated at about 84 minutes on 2 cores (Implementation, section CI time). The C++ builds
       of the testbenches take about half of the test step's CPU time, the simulations a fifth and the reference
       model's vector generation a sixth.
   * - The main initial block of the top-level testbench compiles to one C++ file of 40 MB (53 MB with coverage),
       because Verilator inlines every task into its caller.
     - It is the longest single compile of CI (two to seven minutes at ``-O0`` on a loaded 8-core machine) and it
       stays at ``-O0``, because GCC at ``-O1`` was stopped after half an hour on it. Two runs of ``bash .ci/run`` that
       shared the machine with two unit layouts reached the runner's former 30-minute compile limit on the coverage
       build of the top-level testbench, one of them after 17 minutes in Verilator, so every top-level test of that
       build failed. An earlier passing run compiled it in 1,491 s (large build) and 1,446 s (small build). The limit
       is now one hour (``scripts/run_tests.py``). The register file testbench has
       three such files of up to 6.9 MB. Marking the larger tasks ``/*verilator no_inline_task*/`` was tried. It took
       the largest file to about 1 MB, every file to ``-O1`` and the top-level compile to about half its time, and 27
       compared tests gave the same logs. It was not adopted, because Verilator then stops on ``IMPURE`` for every
       task that uses a testbench variable, and its manual warns that a simulation with that warning waived may
       differ from other simulators.
   * - The reliability update passes only with its third run's settings.
     - Its first two runs of ``make pnr DESIGN=rsc_rtu_pnr``, at 35 % utilization and a placement density of 0.6, did
       not finish detailed routing (7,215 violations after the second pass of the better one). Each bit of
       ``xchg_delta`` and ``xchg_win`` drives every stage of its state, which crowds the routing around those nets. The
       third run, at 25 % utilization, a density of 0.4 and more of Metal2 and Metal3 held back in global routing,
       passes (Implementation, section Layout).
   * - The metric manager's layout figures do not come from a plain ``make pnr DESIGN=rsc_metric_manager`` of this
       tree.
     - Its floorplan had the core 17.5 um inside the die, where ``syn/config.mk`` now gives 20 um, and its detailed
       routing was run again from its global route with the flow's ``do-5_2_route`` and ``do-finish`` steps.
   * - The output packer passes only with its third run's settings.
     - Its first two runs, at a placement density of 0.6, did not finish detailed routing. The third, at 0.4 and with
       more of Metal2 and Metal3 left free in global routing, passes (Implementation, section Layout).
   * - The mutant table holds 17 faults in control logic and 13 in other logic.
     - Rows m016 and m030 were in other logic and left the table when their lines were gone. A draw of a single row
       takes it from control logic, so their replacements m031 and m032 put control logic two faults above half.
       Rows leave the table only when they do not build or their line is gone.
   * - The commands for the curves of the general inner code (Implementation, section Reference model curves) do not
       give the worker count of their runs.
     - ``curves.py`` stops a point at the end of a batch of frames on every worker, so the frame count of a point
       (576 and 672 in those runs) depends on ``--workers``, which the commands leave at the machine's core count.
   * - The gate-level testbench of ``make gate-sim`` has no bound checkers and no extrinsic monitor, and only
       ``top_desc_err`` and ``top_decode_single`` are run on the netlist.
     - Both bind into the RTL hierarchy, which the netlist does not have. The tests check their completions, error
       log, counters, decoded data and encoded frames as in RTL simulation, but no assertion watches the units. The
       other top-level tests have not been run at gate level. The parity tests,
       ``top_abort_iters``, ``top_cover_abort_outer`` and ``top_cover_i2o_parity`` read the RTL hierarchy and fail when
       you run them at gate level, and a model case run there has no extrinsic trace check.
