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
   * - A polarity correction of one channel reaches the last 19 symbols of the frame ahead of the inverted marker.
       ``top_sync_invert`` fails and is a listed known failure.
     - The Receive path document says an inversion damages only the frame in which it happens. The extrinsic monitor
       sees job frame 0 of the case combined as ``a - b`` over its last 19 positions, so every later extrinsic of that
       job differs from the model, although the job still completes OK.

Implementation and sign-off
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason and status
   * - Timing of the full design is not known.
     - ``make synth`` ran once on the small build before buffering was added to the script (387,000 cells,
       5.46 mm^2) and its timing report was meaningless. It has not been repeated with buffering. Only the SISO engine
       was timed on its own (ACS loop 8.2 ns at the slow corner, engine run outside ``make``). The CRC path of the
       output packer has no timing figure yet.
   * - SRAM macro read data arrives 7 to 9 ns after the clock at the slow corner.
     - Every user of ``rsc_ram`` must register the read data before further logic. This was not checked unit by unit
       and needs the timing run above.
   * - ``make pnr`` has run only on a RAM block.
     - The design is about 134,000 cells per SISO engine and must be laid out unit by unit. No unit layout has run.
   * - CI takes about 25 minutes on an 8-core machine (``bash .ci/run``), against an aim of ten.
     - The two builds' tests already run side by side and compile unoptimised. Most of the time goes to compiling the
       large build's testbenches and to the mutants, each of which compiles a copy of the design.
   * - ``make coverage`` does not exist yet.
     - Every unit now runs at the top level, so line, branch and cover-point coverage of 90 % is due in CI. The
       target, its exclusions and the test plan's cover points have not been written.
   * - Mutant m014 (``rsc_out_gearbox``, reset value of ``done``) survives. It is listed in
       ``dv/mutants/known_survivors.tsv`` and does not fail ``make mutants``.
     - The extra pulse in the first clock after reset is cleared by the controller before any outer half reads it,
       so no test can observe it. The argument has not been proved with eqy, and the two waivers are taken by m013 and
       m015.
   * - ``top_decode_gen``, ``top_loopback_gen``, ``top_throughput_large_gen`` and ``top_throughput_small_gen`` fail.
       They are listed known failures.
     - General inner codes are not yet in the RTL. The tests run the 4-state code (1 + D^2)/(1 + D + D^2) of the
       reference model and pass once the decoder follows the Decoding algorithm, section First inner half of a general
       code.
   * - ``top_table_commit`` fails and is a listed known failure.
     - The test commits the accumulator with its output inverted as the inner table and decodes with it. That table
       is neither a feedback nor a general code (Decoding algorithm, section Inner table classes), so the commit must
       mark it invalid. The RTL does not classify inner tables yet, and the extrinsic monitor fails the job because the
       model refuses the table. The test must also commit a valid table once the commit classifies them.
