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
     - A segment window starts in an unknown state. With a numerator other than 1, several start states stay equally
       likely for the whole window, and the reference model cannot decode such a code on the segment schedule even
       without noise. The Decoding algorithm states the rule. The table commit does not check it.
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
   * - Timing of the full design is not known.
     - ``make synth`` ran once on the small build before buffering was added to the script (387,000 cells,
       5.46 mm^2) and its timing report was meaningless. It has not been repeated with buffering. Only the SISO engine
       was timed on its own (ACS loop 8.2 ns at the slow corner, engine run outside ``make``). The CRC path of the
       output packer has no timing figure yet.
   * - SRAM macro read data arrives 7 to 9 ns after the clock at the slow corner.
     - Every user of ``rsc_ram`` must register the read data before further logic. This was not checked unit by unit
       and needs the timing run above.
   * - No unit layout has finished ``make pnr``. Every unit of the large build has a layout top in ``syn/units/``.
     - The frame synchronizer (``rsc_frame_sync_pnr``, 23,295 cells after synthesis) was started first on a shared
       machine and was still in detailed routing. The ingress, AXI manager, encoder, output packer, job engine,
       register file and LLR store have not been run. The SISO engine with its sub-units, the QPP generator and the
       iteration controller with its memories are laid out after their RTL changes for area and for the inner-code
       schedule land.
   * - The job engine and the register file have 17,394 and 11,149 port bits at their layout tops.
     - Both carry the slot configuration of all four slots (about 2,500 bits of derived values each). With the flow's
       default pin spacing of two tracks on one layer per edge, the job engine needs a die side of about 3.9 mm and
       the register file about 2.5 mm, so their die must be set by the pin count rather than by the cell area.
   * - The modulator stream's ``m_mod_tdata``, ``m_mod_tlast`` and ``m_mod_tuser`` are X after reset in the
       gate-level netlist (``make gate-reset``). Every other output port of ``rsc_top`` is known.
     - They are driven straight from the head entry of the output FIFO of ``rsc_enc_inner``, whose storage has no
       reset. ``m_mod_tvalid`` is low, so a sink that follows the AXI4-Stream rules ignores them, but the requirement
       asks for every control output known. The reset check ran on a small-build netlist synthesized with
       hierarchy.
   * - ``make gate-sim`` has not been run to the end.
     - Flattening the small build's netlist (about 380,000 cells) with the cell functions of the Liberty view wrote
       460 MB of Verilog, and Verilator was not started on it.
   * - CI takes about 25 minutes on an 8-core machine (``bash .ci/run``), against an aim of ten.
     - The two builds' tests already run side by side and compile unoptimised. Most of the time goes to compiling the
       large build's testbenches and to the mutants, each of which compiles a copy of the design.
   * - ``make coverage`` does not exist yet.
     - Every unit now runs at the top level, so line, branch and cover-point coverage of 90 % is due in CI. The
       target, its exclusions and the test plan's cover points have not been written.
   * - The AXI manager never had more than one read and one write burst outstanding in the top-level tests.
     - The memory model answers in order and the units issue at most one burst at a time in the cases run. The
       two-burst limit is checked by assertion only.
   * - A job aborted during a decode reports ``iters_used`` of 0.
     - The Interface specification does not define ``iters_used`` for an aborted job, and no test checks it.
