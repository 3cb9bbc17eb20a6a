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
   * - The largest K of the legal block sizes table at rate 3/4 (N = 10,928 = 2^4 x 683) and, on the small build,
       at rate 4/5 (N = 10,244 = 2^2 x 13 x 197) also leave a nearly linear permutation.
     - ``f2`` must be a multiple of 1,366 or of 5,122. At seeds 1 and 2 the model's decodes after 6 iterations kept
       17 to 42 bit errors per frame in ``top_largest_k_3_4`` at 3.5 dB and 10 to 83 in ``top_largest_k_4_5`` on the
       small build at 4.5 dB, so those jobs end with CRC_FAIL. The block gives the model's results value by value.
       These tests therefore check the decoder at the largest K, but not that such a frame can be decoded.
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

Errors and recovery
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason and status
   * - ``top_parity`` fails on the large build with seed 2 (``make test BUILD=large TEST=top_parity SEED=2``).
     - In its ``E_o2i`` case the completion is written 329 cycles and the next descriptor fetched 333 cycles after the
       flip, where the recovery bound of the Interface specification is 256 cycles. The flip comes at the start of an
       inner half and the flipped word is first read about 51 steps later, so the completion follows the failing read
       by roughly 270 cycles. This is an estimate from the log, and the read was not traced. The test fails the same
       way on the tree before the interrupt timing change, and it passes with seed 1, the seed of ``make test``, so it
       is not listed in ``dv/tests/known_failures.list``. The cause, a late recovery of the decoder or a test that
       counts from too early, was not found.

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
   * - The max-log-MAP unit tests show the unreachable-state flags deciding an output only in outer streams, at
       scales of 1 to 4 sixteenths (``map_corner``).
     - A flag changes an output only where it empties one of the minima, and at larger scales the extrinsic of that
       LLR is clipped with or without the flag. No inner stream was found in which a flag changes an output, because
       the two edges that leave any state differ in both bits that an inner table can vary, so no minimum is empty. A
       fault of the flags in inner mode is therefore not caught by the unit tests.
   * - Two ``flip_bit`` calls into one SRAM macro model in the same time step flip only the second bit.
     - The model passes every flip through one event and one set of variables. A test that flips two bits of one
       macro lets one time step pass between the calls.
   * - The unreachable-state flags of the max-log-MAP engine never change a hard decision in fixed point, so a test
       sees a missing flag only in an LLR or an extrinsic.
     - With a flagged start state, an edge's sum is at least 255 plus the backward metric of its end state, and a
       path from a reachable state that merges with that state's best continuation sums to at most 62 nu <= 248 plus
       the same metric (the same holds for the terminated end), so the smallest sum of a step is never a flagged one. In the short streams of ``test_map`` (model self-checks) removing the flags
       changes LLRs where a bit value has no counted edge, for example the tail input or a code bit that depends only
       on the state next to a known start, and there the empty value 1023 becomes a few hundred. At scale 2 that
       changes many extrinsics. At scales of 12 and above the extrinsic mostly clips to 31 either way, so a top-level
       case at the default scale is a weak check of the flags.
   * - The random top-level tests never draw an outer code with a code bit that depends only on the state.
     - ``dv/tb/rsc_tb_random.py`` draws feedforward generators with a constant term, and the named code ``ff_7_6``
       (1 + D + D^2, D + D^2) is kept out of its draw so that existing seeds keep their draws. Such codes are covered
       by the model tests and must be covered by directed cases.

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
       budgets of ``syn/rsc.sdc``, and the paths between units are not timed with their wires. The encoder's layout
       misses its budget (below).
   * - ``make synth`` and ``make gate`` were not repeated on this tree.
     - Their figures are from earlier trees. Since then the register file passes the ``CTRL`` receive enable straight
       to the receive path, in place of a registered copy one cycle later, and ``IRQ_STATUS.CPL`` is set from the
       handshake of the completion write's response. That adds a path from the ``m_axi_b*`` input ports through the
       AXI manager and the job engine into the interrupt status register, which is not timed, and the layouts of those
       three units are from before it. The other RTL changes are comments and changes proven equivalent with eqy.
   * - SRAM macro read data arrives 7 to 9 ns after the clock at the slow corner.
     - Every unit that owns a macro registers the read data, and any parity result or select on it, before it leaves
       the unit. The closest macro read path of the large build is the LLR store read into its own read register,
       with 6.487 ns of slack, and the decision memory read has 7.996 ns (``make synth BUILD=large``). The margin left
       for wires is checked only after placement. The routed LLR store of this tree has 2.017 ns of setup slack at
       the slow corner (``make pnr DESIGN=rsc_llr_store_pnr``), where its layout before the read data was registered
       had 0.112 ns from a macro to an output port.
   * - The large build's decision memory has no finished layout.
     - Each of its 16 banks holds 33 words of 65 bits, under the 4,096-bit threshold of ``rsc_ram``, so the bank asks
       for the macro mapping. A bank is one 64x64 macro with the 64 data bits and a column of 33 flops with the parity
       bits, 16 macros (0.81 mm^2) and 528 flops in all, against 140,963 cells (3.13 mm^2) of flops before. The read
       meets timing before placement with 7.996 ns of slack (``make synth BUILD=large``). The iteration controller's
       layout top sets S = 2, where each bank is two 256x48 macros, so the memory is laid out on its own with
       ``make pnr DESIGN=rsc_dec_mem DESIGN_PARAMS="S 8 DEPTH 33"`` (5,968 cells after synthesis, 1,800 um die, the
       macros in two columns of four facing pairs). Its first run stopped in hold repair at the buffer limit, and the
       second, repaired to 0.1 ns, ended global routing with two Metal3 overflows at macro pin rows and went on to
       detailed routing, whose first pass ended with 5,433 violations. That run had not finished when this tree was
       released.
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
   * - The encoder's layout misses timing: by 0.219 ns of setup at the slow corner with a 0.3 ns hold margin, and by
       0.086 ns of hold at the fast corner with a 0.1 ns margin.
     - Both runs of ``make pnr DESIGN=rsc_encoder_pnr`` (940 um die, placement density 0.4, more of Metal2 and Metal3
       left free in global routing) route every net with no router DRC violation. The run on this tree repairs hold to
       0.3 ns (``syn/config.mk``) and meets hold at both corners (0.863 ns slow, 0.223 ns fast), but six paths miss
       setup at the slow corner, the worst by 0.219 ns, from the ``job_start`` port to the CRC register of the outer
       code. That path takes the port's 4.0 ns input budget, about 11 ns of start and load logic and the CRC column
       sum, and a 0.62 ns hold delay cell that the repair put at the register's input. The earlier run, on the tree
       before the configuration path carried one slot, repaired hold to 0.1 ns, met setup with 0.086 ns and missed
       hold by 0.086 ns at the fast corner at the address pin ``A_ADDR[0]`` of an interleaver macro. These are the two
       attempts of the release, and its best worst slack is -0.086 ns. The path was not traced further in the RTL. A fix there
       would shorten it, for example by registering the job start inside the encoder, which moves the ENCODE start by
       one cycle and the specified start timing with it. It was not made.
   * - The max-log-MAP engine's LLR stage, alpha buffer and window bank have no finished layout, and its forward
       recursion and output buffer are not laid out on their own.
     - The engine is laid out by its sub-units (Implementation, section Max-log-MAP engine), and only
       ``make pnr DESIGN=rsc_map_recursion_pnr`` has finished, which passes. The first run of
       ``make pnr DESIGN=rsc_map_llr_pnr``, at the default density of 0.6, ended its first detailed routing pass with
       21,883 violations and was stopped. Its second run, at a density of 0.4 with more of Metal2 and Metal3 left free
       in global routing (``syn/config.mk``), ended that pass with 15,631, and the first run of
       ``make pnr DESIGN=rsc_map_buffer_pnr`` with 10,401. Both were still in detailed routing when this tree was
       committed. ``make pnr DESIGN=rsc_map_window_bank_pnr`` was not started, because at
       most two layouts share the machine. The forward recursion and the 39-bit output buffer share their module with
       a laid-out or queued top, and the engine's control, its bank read select and the wires between its sub-units are
       timed only before placement (``make synth``).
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
   * - The mutant table holds 20 faults in control logic and 15 in other logic.
     - Rows m016 and m030 were in other logic and left the table when their lines were gone. A draw of a single row
       takes it from control logic, so their replacements m031 and m032 put control logic two faults above half. The
       six rows of the max-log-MAP engine (m033 to m038) are half in control logic. Row m021, in other logic, left
       the table when the lane's flush select that it changed moved into the feed of the two engines. Rows leave the
       table only when they do not build or their line is gone.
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
