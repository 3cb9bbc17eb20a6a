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
       build's schedule needs 14.17 dB in fixed point on commit ab57aae, 0.57 dB more than the whole-frame decode, and the fixed-point
       loss is 0.53 dB against the specification's 0.1 dB (README, section Results).
     - The inverse of such a code has infinite length, so the first inner half carries little information and the
       decode has no waterfall even on one engine. On the segment schedule a channel error before a segment boundary
       makes the chained boundary state wrong, and the corrected extrinsics of every later segment are then wrong on
       about half of their bits at full reliability. The fixed-point decode loses frames that the floating-point
       decode recovers (one of 672 at 14.0 dB on commit ab57aae). Each figure rests on 0 to 4 frame errors per point near 1e-4. These
       points stop at the bit limit of their runs (``--max-bits`` of 1.1 and 1.2 million, 576 to 672 frames), short
       of the reference check's 100 errors per point. One change of the schedule was tried in the model only:
       capping the corrected extrinsics of each segment at the path-metric margin of the boundary states before it
       halved the fixed-point bit errors at 12.5 dB on 144 frames and changed little at 13.0 dB (commit ace77a7). It is not specified
       or built.
   * - Max-log-MAP with the general inner code (1 + D^2)/(1 + D + D^2) misses the throughput target on the small
       build.
     - At K = 8,192, rate 1/2, exactly 8 iterations and memory latency 40, a job takes 109,903 cycles on the small
       build, which gives 4.77 Mbit/s against 4.8 Mbit/s (``make test BUILD=small TEST=top_throughput_small_map_gen``,
       listed in ``dv/tests/known_failures.list``). The SOVA engines take 108,191 cycles for the same jobs, so
       max-log-MAP costs about 100 cycles more per half, in line with its drain of 137 clocks after a stream's last
       step (Decoding algorithm, section Max-log-MAP engine). With the accumulator, max-log-MAP reaches 5.15 Mbit/s.
       The large build at two steps a clock takes one job per frame time (16,456 cycles, 31.86 Mbit/s) in all four
       large throughput tests, ``top_throughput_large_map_gen`` included.
   * - At K = 8,192 and rate 1/2, N = 16,392 = 2^3 x 3 x 683 admits only ``f2`` of 4,098, 8,196 or 12,294, so the
       quadratic permutation is nearly linear.
     - The interleaver is weak at this size and costs coding gain. The reference model left 54 bit errors in one
       frame at 2.5 dB after 8 iterations on commit 5c11199. The block decodes it correctly, and the choice of K and rate is
       firmware's.
   * - The largest K of the legal block sizes table at rate 3/4 (N = 10,928 = 2^4 x 683) and, on the small build,
       at rate 4/5 (N = 10,244 = 2^2 x 13 x 197) also leave a nearly linear permutation.
     - ``f2`` must be a multiple of 1,366 or of 5,122. On commit 8204a5a, at seeds 1 and 2, the model's decodes after 6 iterations kept
       17 to 42 bit errors per frame in ``top_largest_k_3_4`` at 3.5 dB and 10 to 83 in ``top_largest_k_4_5`` on the
       small build at 4.5 dB, so those jobs end with CRC_FAIL. The block gives the model's results value by value.
       These tests therefore check the decoder at the largest K, but not that such a frame can be decoded.
   * - Some puncture masks are catastrophic for some outer codes (the rate 3/4 mask 0x17 with the (7,5) code cannot
       be decoded even without noise).
     - The commit checks the rate and that every step keeps a bit, not the distance of the punctured code. Firmware
       must choose a mask that suits its code. The tests at rate 3/4 use the systematic (1, 5/7) code.

Two steps a clock
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason and status
   * - With the general inner code (1 + D^2)/(1 + D + D^2) a job of 16 iterations misses its cycle budget.
     - At K = 8,192, rate 1/2, exactly 16 iterations and memory latency 40 the large build takes 27,567 cycles in SOVA
       against 27,320 (``make test BUILD=large TEST=top_steps_throughput_16_gen``) and 29,487 cycles in max-log-MAP
       against 28,860 (``TEST=top_steps_throughput_16_map_gen``). Both tests are listed in
       ``dv/tests/known_failures.list``. With the accumulator the same jobs take 26,554 and 28,482 cycles. The
       difference is the correction pass of the first inner half, which costs ``ceil(W / 2) + 4`` = 1,029 clocks once
       a job, so a job of 8 iterations pays the same (Decoding algorithm, section First inner half of a general code).
       The pass writes every ``E_i2o`` entry through both ports of its bank in every clock, and its writes land in
       interleaved order, so neither a faster pass nor an outer half that starts before the last write fits the
       extrinsic arrays as they are. The budgets need about 250 (SOVA) and 630 (max-log-MAP) fewer clocks. At 8
       iterations a job takes 14,495 (SOVA) and 15,447 (max-log-MAP) cycles, above the budgets of 13,960 and 14,730
       but below the 16,456 clocks of a frame that ``top_steps_throughput_gen`` and ``top_steps_throughput_map_gen``
       assert.
   * - Three lemmas of the two-step metric manager proof are not proved in full: ``lemma_compare`` (the radix-4
       compare gives the results of two one-step compares), ``lemma_minimum`` (the minimum kept beside the loop is the
       smallest survivor) and, with four states, ``lemma_mu`` (the minimum subtracted after a clock is that of single
       steps).
     - The tasks of ``make formal`` at two steps a clock take them as assumptions, so their verdicts hold only where the
       lemmas do (Formal verification guide, section Single steps of the metric manager). On commit 2fa3c0e the task ``radix4``, the
       compare alone with free inputs, had no verdict after 6 minutes with ``abc pdr``, and after 2 and 1.5 minutes
       with ``smtbmc`` on yices and bitwuzla. The bounded tasks ``steps2_nu1_minimum`` and ``steps2_nu2_minimum``
       (depth 6, yices) were still at clock 3 after 3 minutes, and ``abc pdr`` on the first of them had no verdict
       after 9 minutes. ``steps2_nu2_mu`` was stopped after 10 minutes of induction, while ``steps2_nu1_mu`` proves
       the lemma with two states in 14 seconds. These tasks stay in ``metric.sby`` outside its defaults. The lemmas
       run as ``a_lemma_compare``, ``a_lemma_minimum`` and ``a_lemma_mu`` of ``rsc_metric_steps_fchk`` in every
       simulation at two steps a clock, and passed ``metric_random_steps2`` and ``siso_corner_steps2``
       (``make test BUILD=large SEED=1``).
   * - The two-step metric manager proofs fix the trellis size per task, with ``nu`` of 1 and 2.
     - A change of table size between windows is proved at one step a clock (task ``steps1``) and left to simulation
       at two. Trellises of 8 and 16 states rest on simulation at both step counts.
   * - The max-log-MAP recursion proof runs at one step a clock.
     - A proof of the recursion with the radix-4 compare, and a bounded run of depth 6, had not finished after 5 to 10
       minutes on commit c074434 and were stopped. Normalization and single steps of the two-step
       recursion rest on the recursion's checker in simulation.
   * - The run time of ``make formal`` with ``FORMAL_PARALLEL`` = 4 on a machine of its own is not known.
     - It has been timed only beside the rest of CI (README, section Results), and with ``FORMAL_PARALLEL=2`` only on
       commit 2fa3c0e (Verification, section Formal proofs), both times on a machine shared with other builds.
   * - A max-log-MAP result of a step that came alone in the middle of a stream leaves in the slot counted from the
       stream's first step, not in the slot of its step.
     - Only the outer half has such single steps (gearbox bubbles), and ``rsc_out_gearbox`` packs results in step
       order whatever their slot. Keeping the slot would need an output queue of up to 64 results per lane.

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
   * - A value that reaches an engine after a failing read is detected only when it is -32 at an engine input.
     - The ``a_llr_range`` assertions of the SISO and max-log-MAP checkers are the only checks of the values an engine
       takes (``top_parity`` and ``top_map_parity`` run the parity cases with both engines). Any other flipped data bit
       gives a legal LLR, and a job that ends with PARITY is compared with the model only up to its last completed
       outer half.
   * - The parity tests take the first read of a flipped word at its RAM port as the failing read.
     - A read of ``E_o2i`` or ``E_i2o`` checks only the lanes it uses, and the port does not show the lane. The
       ``E_o2i`` targets are chosen so that the flipped lane is read first, and the ``E_i2o`` targets are not. When
       another lane of the word is read first, the bound counts from that earlier read, which is stricter than the
       Interface specification and never looser.

Testbench strength
------------------

A set of faults was planted by hand, one at a time, in copies of the RAM wrapper, the SISO engine, the receive path and
the decode datapath, and run against each unit's test list on commit b6d146f. Of 29 faults, 26 are caught. The other three
survive and are the first three entries below.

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
       case at the default scale is a weak check of the flags. ``top_map_low_scale`` decodes with the state-only code
       bit at scale 2, but whether its frames reach an LLR that a missing flag changes was not measured.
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
     - ``make synth`` buffers the netlist without placement and times it at the slow corner without wire delay. On
       commit dbde799 the large build meets 64 MHz there with 2.526 ns of setup slack, and the small build met it with
       5.100 ns on commit 063b8f6. Wire delay, the reset net and hold at both corners are checked only by
       ``make pnr``, one unit at a time against the port budgets of ``syn/rsc.sdc``, and the paths between units are
       not timed with their wires. The large build's worst path runs through 73 levels of logic in the forward
       recursion of the max-log-MAP engine, which leaves the least margin for wires.
   * - SRAM macro read data arrives 7 to 9 ns after the clock at the slow corner.
     - Every unit that owns a macro registers the read data, and any parity result or select on it, before it leaves
       the unit. The closest macro read path of the large build is the LLR store read into its own read register,
       with 6.236 ns of slack, and the decision memory read has 7.996 ns (``make synth BUILD=large``). The margin left
       for wires is checked only after placement. The routed LLR store has 2.017 ns of setup slack at
       the slow corner on commit 46c3e46 (``make pnr DESIGN=rsc_llr_store_pnr``).
   * - The encoder's layout meets hold at the fast corner by 0.010 ns.
     - ``make pnr DESIGN=rsc_encoder_pnr`` on commit f426f43 repairs hold to a 0.3 ns margin, and the routed wires take 0.29 ns of it at
       a data pin (``A_DIN[8]``) of an interleaver macro. With a 0.1 ns margin a run on commit df8ddae missed hold by 0.086 ns
       at an address pin of the same RAM. The margin also puts hold delay cells on the CRC column sum, which the
       ``job_crc_cols`` ports feed directly, and these cells lengthen the encoder's own register paths through the sum
       (3.9 ns on the worst one after clock tree synthesis). The run still meets setup at the slow corner with
       1.291 ns. A change of wiring or placement can take the hold slack below zero.
   * - The small build's decision memory banks use two 256x48 macros each.
     - One 256x64 macro and a column of 129 parity flops would take about 0.04 mm^2 less per bank (0.15 mm^2 for the
       four banks). ``rsc_ram`` keeps padded macro columns for arrays mapped by size, because the floorplan of the
       iteration controller places each of its macros by instance name.
   * - CI misses its half hour.
     - ``bash .ci/run`` on commit be87125 took 59 min 26 s on 8 cores, with a layout beside it for its first 16
       minutes, and passed. On commit e107d4e it took 69 min 51 s with no other build on the machine, and passed.
       It used 486 minutes of user and 21 minutes of system CPU time, so the cores were busy for nearly the whole run,
       and only less work, not another order of the steps, would shorten it. The large build's top-level tests take
       16,150 s of its 20,016 s of test time, and the coverage compile of its top-level testbench takes 1,638 s, of
       which Verilator takes 707 s on one core. On 2 cores the run is estimated at about four hours from its CPU time,
       and this was not measured. A testbench compile, a formal task or a mutant stops after an hour, so a more
       heavily loaded machine can fail CI by time alone. In that run, at the lower priority, the datapath testbench
       compile of mutant ``m005`` took 1,967 s and the formal task ``map/backward_handover`` 1,942 s (that task is ``map/backward_acquired`` on this tree).
   * - The max-log-MAP suites run twice on the large build.
     - ``map_codes_steps2`` to ``map_reset_steps2`` of ``dv/tests/map.list`` give ``-GSTEPS=2``, which
       ``scripts/run_tests.py`` drops on the large build because the build already sets it, so each runs the same
       binary with the same plusargs and seed as ``map_codes`` to ``map_reset`` there. The lines were left in, and
       other lists were not checked for the same kind of duplicate.
   * - The large build is synthesized and timed in three runs, not as one netlist.
     - The one-step large build of 1.7 million cells took 6.1 GB in OpenROAD on commit df8ddae, so its four million cells at two steps
       are estimated at about 15 GB, more than a shared machine leaves free. ``make synth BUILD=large`` therefore maps
       and times each engine once and the rest of the build with timing models of the engines (Implementation,
       section Synthesis and timing). Every path is timed, those across an engine's ports
       through its model. The buffering inside an engine does not see the load of the units around it, and the model
       is of the slow corner alone, so the figures of the boundary paths are those of the model.
   * - ``make pnr BUILD=small`` has not been run, and the units whose RTL took the ``STEPS`` parameter have no layout
       of their current RTL at ``STEPS`` = 1.
     - The metric manager, the reliability update, the output calculator, the QPP generator and the max-log-MAP
       recursion differ in logic from their last passing layouts even at one step a clock (for example the output
       calculator's held results). Those layouts are from before the parameter, and Implementation, section Layout
       results, gives the commit of each. ``make synth BUILD=small`` on commit 063b8f6 times these units before
       placement with 5.100 ns of worst slack.
   * - ``make synth BUILD=small`` and ``make gate`` were not run on this tree.
     - Their figures are from commit 063b8f6. Since then the metric manager and the max-log-MAP recursion register
       their configuration at their own boundaries, the max-log-MAP engine's two backward recursions swap roles every
       window period, and ``rsc_map_buffer`` splits an array over 4,096 bits into two banks (the small build's alpha
       buffer). ``make lint``, ``make elab`` and the tests of ``bash .ci/run`` pass on this tree, and plain
       ``make synth`` (the large build) passes on commit dbde799, but the small build's synthesis and its gate-level
       checks were not measured again.
   * - ``make pnr`` fails on this tree, because several of its layouts were not run on this tree's inputs.
     - Plain ``make pnr`` lays out every line of ``syn/pnr_large.list``, and its results table fails a layout whose
       input stamp differs from the tree. These passed on inputs that give the same stamp as this tree's
       (Implementation, section Layout results): the metric manager and the register file at ``STEPS`` = 2 on commit
       4550e98, and the reliability update and the iteration controller at ``STEPS`` = 2, the frame synchronizer, the
       ingress and the AXI manager on that commit or before it. They were started before ``make pnr`` wrote stamps,
       and of their work folders only those of the metric manager and the register file were kept, with a stamp
       written afterwards by ``scripts/pnr_stamp.py show`` from the checkout of commit 4550e98 that they read. A plain
       ``make pnr`` of a clean checkout lays all of them out again. The hard decision traceback, output calculation, LLR store and QPP generator at ``STEPS`` = 2
       passed on commit 928ee7d, whose RTL of those units is the same apart from the ID register's version constant
       in the package. These were not run again after their RTL changed: the decision memory and the encoder
       (commit f426f43, before the dual-port form of ``rsc_ram``), the LLR stage and the job engine (commit c074434),
       the output packer (commit 0bbcac5) and the alpha buffer in its 16-entry form. A Yosys comparison of the
       synthesized logic of those commits with this tree's, with registers matched by name and the macros left out,
       found the decision memory, LLR stage, output packer and job engine equal and the encoder equal apart from one
       unused port bit. It is not a layout, and eqy was not run. The inner schedule, correction pass, outer reader
       and lane gearboxes have lines in both lists and have not been laid out. ``make pnr BUILD=small`` was not run.
   * - Part of the decoder's logic is in no layout.
     - The own logic of ``rsc_decoder`` and of each SISO and max-log-MAP engine is in no layout (Implementation,
       section Decoder halves, gives its cells). Of the decoder's units, the inner schedule with its prior
       crossbars, the correction pass, the outer reader and the lane gearboxes have layout lines but no run. The
       iteration controller is laid out at S = 2 only, and the max-log-MAP recursion only in its backward form. That
       logic is timed only by ``make synth`` before placement.
   * - The max-log-MAP recursion at ``STEPS`` = 2 has no finished layout of this tree.
     - The recursion has no metric input ports, because the engine's two backward recursions swap roles every window
       period and a backward pass starts from the recursion's own acquired metrics, so the paths from the former
       ``handover_metric`` ports into the ``metric`` register and to the ``read_metric`` ports are gone. On this tree
       ``make pnr DESIGN=rsc_map_recursion_pnr DESIGN_PARAMS="STEPS 2"`` (34,986 cells, repair to 1 ns of setup slack)
       met setup at the slow corner with 0.50 ns after global routing, on a path between two bits of the ``metric``
       register. Its detailed routing had 341 violations left in its third iteration when it was stopped to leave
       the machine to the CI run, so it has no routed figures and no hold figures at the fast corner.
   * - The register file testbench draws other random configurations in its coverage build than without coverage,
       for the same seed.
     - ``regfile_slot`` at ``SEED=1`` on the small build makes 9,457 checks with coverage and 9,029 without, on
       commits 032494a and 95e65cd alike. The configurations agree up to the first CRC
       polynomial drawn with ``$urandom``, which Verilator evaluates twice for a field that spans two words of the
       slot record. The cause of the difference between the builds was not traced. Either build is repeatable, so
       a failure is reproduced with the build and seed that showed it.
   * - ``make gate-sim`` builds the netlist model at ``-O0`` and does not check the size of its generated C++.
     - The 8 MB check and the ``-O1`` build are in ``scripts/run_tests.py``, which ``make gate-sim`` does not use. In
       the ``make gate-sim`` run of this tree the largest generated file was 1.9 MB, so the netlist would pass the
       check, but the target does not apply it.
   * - The reliability update routes only with a sparse floorplan.
     - Each bit of ``xchg_delta`` and ``xchg_win`` drives every stage of its state, which crowds the routing around
       those nets. At the default utilization and placement density the detailed routing of
       ``make pnr DESIGN=rsc_rtu_pnr`` did not finish on commit df8ddae. The unit passes at 25 % utilization, a
       density of 0.4 and more of Metal2 and Metal3 held back in global routing, and at ``STEPS`` = 2 at 20 %
       utilization with padding beside each cell in placement (Implementation, section Two steps a clock).
   * - The metric manager's layout at ``STEPS`` = 1 does not come from a plain ``make pnr`` of its tree.
     - Its floorplan had the core 17.5 um inside the die, where ``syn/config.mk`` gives 20 um, and its detailed
       routing was run again from its global route with the flow's ``do-5_2_route`` and ``do-finish`` steps. Its
       layout at ``STEPS`` = 2 is a plain run.
   * - The output packer routes only with a sparse placement.
     - At a placement density of 0.6 its detailed routing did not finish. It passes at 0.4 with more of Metal2 and
       Metal3 left free in global routing (Implementation, section Layout).
   * - The mutant table holds 24 faults drawn in control logic and 17 in other logic, not half of each.
     - A row leaves the table only when it does not build or its line is gone (``dv/mutants/removed.tsv``). The four
       rows that left (m016, m021, m030 and m044) were in other logic, and the replacements m031, m032 and m045 are
       draws of a single row, which takes it from control logic. The counts are those of each row's draw. By the
       draw's rule on their current text, the lines of m009 and m011 are other logic, because they are in ``rsc_acs``
       and their names have no ``next_``, so by that text the table holds 22 and 19.
   * - A test of an RTL configuration that an elaboration check refuses compiles with only a warning and can pass.
     - ``scripts/run_tests.py`` runs Verilator with ``-Wno-fatal``, which turns an elaboration ``$error`` into a
       ``USERERROR`` warning in the compile log. ``make lint``, synthesis and eqy stop on it. For example, a fault
       that makes the size check of ``rsc_ram_cell`` refuse the macros of both builds (mutant m044) passes
       ``ram_wrapper``. The draw of mutants takes no line of an elaboration check (Verification, section Mutants).
   * - The commands for the curves of the general inner code (Implementation, section Reference model curves) do not
       give the worker count of their runs.
     - ``curves.py`` stops a point at the end of a batch of frames on every worker, so the frame count of a point
       (576 and 672 in those runs, on commit ab57aae) depends on ``--workers``, which the commands leave at the machine's core count.
   * - The netlist of the large build is not simulated at gate level.
     - ``make gate-sim`` and ``make gate-reset`` run on the small build's netlist. The large build's synthesis leaves
       three netlists, the rest of the build and one for each engine, and both engine netlists hold their own
       ``rsc_acs``, ``rsc_acs_radix4`` and ``rsc_min_tree``, so they must be renamed before the three can be read
       together. Joined, they would hold 465,578 standard cell instances with each module counted once (the engine
       netlists from commit aeba0d2), 1.8 times the 254,929 of the small build. The compile of the large netlist is
       therefore expected to need about 1.8 times the small build's peak memory (Implementation, section Gate level),
       more than the 8 GB limit of ``GATE_SIM_MEMORY_KB``. This is an estimate from the counts, not a run.
   * - The gate-level testbench of ``make gate-sim`` has no bound checkers and no extrinsic monitor, and only
       ``top_desc_err`` and ``top_decode_single`` are run on the netlist.
     - Both bind into the RTL hierarchy, which the netlist does not have. The tests check their completions, error
       log, counters, decoded data and encoded frames as in RTL simulation, but no assertion watches the units. The
       other top-level tests have not been run at gate level. The parity tests,
       ``top_abort_iters``, ``top_cover_abort_outer`` and ``top_cover_i2o_parity`` read the RTL hierarchy and fail when
       you run them at gate level, and a model case run there has no extrinsic trace check.
