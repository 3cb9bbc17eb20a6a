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
   * - The inner code must be a feedback-only code ``1/g(D)``. The requirement allows any rate-1 recursive code.
     - The Decoding algorithm document and the reference model define the schedule of a general inner code (section
       First inner half of a general code), and the model decodes such codes without noise on both schedules. The
       RTL does not implement that schedule or the inner table classes yet.
   * - A general inner code reaches BER 1e-4 late. With (1 + D^2)/(1 + D + D^2) at K = 2,048 and rate 1/2 the large
       build's schedule needs 14.17 dB in fixed point, 0.57 dB more than the whole-frame decode, and the fixed-point
       loss is 0.53 dB against the specification's 0.1 dB (README, results).
     - The inverse of such a code has infinite length, so the first inner half carries little information and the
       decode has no waterfall even on one engine. On the segment schedule a channel error before a segment boundary
       makes the chained boundary state wrong, and the corrected extrinsics of every later segment are then wrong on
       about half of their bits at full reliability. The fixed-point decode loses frames that the floating-point
       decode recovers (one of 672 at 14.0 dB). Each figure rests on 0 to 4 frame errors per point near 1e-4.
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
   * - Timing is known only before placement.
     - ``make synth`` buffers the netlist without placement and times it at the slow corner without wire delay. The
       small build meets 64 MHz with 4.075 ns of setup slack, so no path was fixed in the RTL. Wire delay, the reset
       net and hold are checked only by ``make pnr``, which has not run on these units.
   * - The large build has no timing figure.
     - Its synthesis completes (``make synth BUILD=large``), but OpenROAD was stopped by the machine running out of
       memory at 6.5 GB while it buffered the flat 1.65 million-cell netlist. The SISO engine is the same module in
       both builds and meets timing in the small one. The parts that grow with S (the prior crossbar, the decision
       memory read mux and the LLR store banks) have been timed only at S = 2. The large build must be timed unit by
       unit or on a machine with more free memory.
   * - SRAM macro read data arrives 7 to 9 ns after the clock at the slow corner.
     - Every macro read path of the small build meets timing before placement. The closest is the LLR store read
       into the inner scheduler, with 4.075 ns of slack (``make synth BUILD=small``). The margin left for wires is
       checked only after placement.
   * - ``make pnr`` has run only on a RAM block.
     - ``make synth BUILD=large`` counts 168,268 cells per SISO engine and 1,648,494 in all, so the design must be
       laid out unit by unit. No unit layout has run.
   * - The decision memory of the large build is built from flops (141,619 cells, 3.13 mm^2).
     - Each of its 16 banks holds 33 words of 65 bits, under the 4,096-bit macro threshold of ``rsc_ram``. Two
       64x64 macros per bank would take about half the area. The small build already uses macros.
   * - The register file takes 61,359 cells (1.37 mm^2), most of them flops.
     - Each of the four slots keeps its derived values, 2,048 of which are the CRC column matrix. The job engine
       latches one more copy for the running job.
   * - CI with coverage has not been timed as a whole. Without coverage it took about 25 minutes on an 8-core
       machine (``bash .ci/run``), against an aim of half an hour.
     - The test step with coverage (``make test BUILD=small|large PARALLEL=2 COVERAGE=1``) was run in parts on a
       shared 8-core machine that other jobs kept at a load of about 20. It took about 42 minutes for the small build
       and 48 minutes for the large build, with about 36 and 48 minutes of CPU time. From that CPU time the test step
       of both builds is estimated at about 45 minutes on an unshared 2-core machine, before lint, coverage, elab,
       formal and mutants. The counters add 6 % (``sync_slip``) to 55 % (``dp_k8192_r12``) to the simulation CPU
       time on the small build, so coverage is collected only with ``COVERAGE=1``, which CI gives. The suite is not
       run twice.
