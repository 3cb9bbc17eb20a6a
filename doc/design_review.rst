Design review
=============

The microarchitecture was reviewed before any RTL was written, by reviewers who had no part in it and worked concrete
cases through it: operations that meet on the same state, full queues, errors and resets in mid-operation, and the cycle
and timing budgets. That review found cases 1 to 10. Cases 11 to 18 were found after that review and are listed the same
way. Cases 16 to 18 concern the schedule for general inner codes, whose class and renumbering rules, boundary chain,
correction pass and clock counts are given in the Decoding algorithm specification, sections Inner table classes and
First inner half of a general code. Cases 19 to 21 were found in the review of the change that selects one slot on
the configuration path and derives the CRC matrix per job. Cases 22 to 25 were found in the review of the max-log-MAP
engine and its selection per slot (Decoding algorithm specification, section Max-log-MAP engine). Cases 26 to 29 were found in the
review of two trellis steps a clock in the large build (Decoding algorithm specification, section Two steps a clock).
Every case below failed on the plan as it then stood, and the fix is now part of the design. The last column names the test or run that covers the case.

The reviewers also checked these points and found them sound: the metric bound (stored metrics at most 248, candidates
at most 310 in a 9-bit add), the common interleaver offset of the S lanes, including offsets outside the segment and
K = 64 on the large build, the two extrinsic arrays at the hand-over between halves, the 72-symbol synchronizer delay for
slips of 8 symbols, the cycle budgets, and the ACS, exchange, interleaver and crossbar paths against the 15.6 ns clock.

The review of two steps a clock also found these points sound: each step's S frame reads, S prior reads and S extrinsic
writes fall in S different banks, and the two steps' common offsets always differ, so two writes to one pair word are
the only conflict between the ports. It also checked the outer reader at two words per lane and clock, the output
gearbox at four extrinsics per clock, the two-step interleaver recurrence, the two-step tie order, two-step candidates
within the 9-bit add (at most 372), the stop check inside the next inner half, the recovery paths and the cycle
budgets.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 34 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With a tail of ``nu`` steps, S must divide N = 2(K + nu). At K = 8,192 and rate 1/2 that held on the large build
       only for a 16-state outer code, and K = 6,144 at rate 2/3 failed for every code.
     - high
     - The tail is always 4 steps, so N = 2(K + 4) and K = 8,192 at rate 1/2 is legal on both builds with any outer
       code. S dividing N stays a descriptor check (DESC_ERR), and the Interface specification lists the legal sizes.
     - ``dp_k8192_r12`` (4-state outer code, both builds), ``ctrl_jobs`` and ``top_desc_err`` (S not dividing N, with
       no data read or write)
   * - 2
     - A descriptor was checked at fetch and its slot latched at dispatch, with the frame captured earlier still. A slot
       commit in between let a job decode with another N, or one that S no longer divides.
     - high
     - The check and the slot latch happen in the same clock. Frame records carry the slot and its commit generation,
       and a DECODE whose slot or generation differs from its frame's completes DESC_ERR and releases the frame.
     - ``top_desc_err_gen``, ``ctrl_jobs`` (slot latch)
   * - 3
     - Edge tables had no active copy. Rewriting the inner table during a job mixed old and new labels, and an encode
       completed OK with a corrupt frame.
     - high
     - Edge tables have shadow and active copies. A table commit takes effect only when no job is in flight.
     - ``top_table_commit`` (ENCODE jobs before and after an inner table commit, an outer commit pending until a
       DECODE job ends), ``top_table_commit_decode`` (another code committed during a decode and just before a
       descriptor fetch, each job keeping the old code, and decodes after the commits against the model),
       ``regfile_trellis`` (active copies unchanged while a job is in flight)
   * - 4
     - With jobs overlapping and completions in order, a failing job behind a long one waited thousands of cycles for its
       completion, past the 256-cycle bound.
     - high
     - Jobs run one at a time and the end-of-job pass runs at 64 bits per clock. The budget carries about 300 clocks a
       job and still meets the throughput targets.
     - ``ctrl_errors`` (bound measured for every stop cause), ``top_abort``, ``top_bus_err_desc``,
       ``top_bus_err_data``, ``top_bus_err_cpl``, ``top_parity``, ``dp_abort_inner``, ``top_throughput_large``,
       ``top_throughput_small``
   * - 5
     - A full completion ring had no head register, so completions could overwrite unreaped entries, and an error
       response to a completion write halted the rings without bound and without an entry.
     - medium
     - CQ_HEAD register, and no fetch without a free entry. An error response to a completion write is the one case
       without a completion: the job goes to the error log, the interrupt is raised and the rings halt until firmware
       clears the halt, after which the same entry is written again before any later one.
     - ``top_cq_full``, ``ctrl_jobs`` (CQ full), ``top_bus_err_cpl``, ``ctrl_errors`` (completion write)
   * - 6
     - The stability check of iteration 1 compared against a decision buffer the job never wrote. Power-up contents
       failed parity, or two identical frames in a row stopped after one iteration.
     - high
     - Iteration 1 counts as changed and the compare starts at iteration 2. No SRAM word is read before the current job
       or frame wrote it.
     - ``top_first_job_stable``, ``dp_stop_stable``, the written-before-read assertions on the decoder memories and
       the LLR store
   * - 7
     - Decision words shared by two engines at segment edges were written by two masked writes, each with its own parity
       bit, so the stored parity was wrong on almost every job.
     - high
     - Every engine writes whole words into its own decision bank from word 0, and the output packer realigns the
       segments.
     - ``dp_k8192_r12``, ``dp_k64_r12`` (parity checked), ``dp_parity_dec``, the one-writer assertion on the decision
       memory and the RAM wrapper's assertion that no write splits a parity lane
   * - 8
     - A table exported with the newest bit at the MSB failed the convention check, so every job on it completed
       DESC_ERR.
     - medium
     - The table commit renumbers any valid state graph into shift-register order (see case 15).
     - ``regfile_trellis``, ``siso_codes`` (both numberings)
   * - 9
     - With odd W the outer reader's bit pairs span two words, and at a bank crossing two lanes read one single-port bank
       in the same clock.
     - low
     - Banks are addressed by word, and the reader takes a one-clock bubble at each bank crossing.
     - ``dp_k8192_r12`` on the large build (W = 2,049) and ``dp_k68_r12_even`` (W = 18), which compare every
       extrinsic with the model and run the one-access-per-bank assertions. The reader sends one word address to
       all banks, so a value pair read across a bank crossing would show as a wrong extrinsic.
   * - 10
     - A programmable CRC unrolled bit by bit over 64 bits is about 160 FO4 deep, past the 15.6 ns clock.
     - medium
     - The CRC runs 64 bits per clock from a column matrix that the job engine derives for every job, eight columns per
       clock, from the CRC length and polynomial the job latched.
     - ``crc64`` (all three lengths against the model), ``ctrl_crc_derive`` (every length against an independent
       derivation), ``make synth`` on both builds (no failing path)
   * - 11
     - A slip or inversion on one demodulator alone made the ingress pair misaligned or cancelling symbols for good, and
       the synchronizer, seeing only the sum, could not repair it.
     - high
     - Each channel is correlated against the marker and its inverse on its own, polarity-corrected and deskewed before
       the two are combined.
     - ``rx_slip_one``, ``rx_invert_one``, ``top_sync_slip``, ``top_sync_invert``
   * - 12
     - With a CRC starting at zero, a frame of erasures decoded to all-zero decisions, passed the CRC and completed OK.
     - high
     - The CRC register starts at all ones in the encoder, the output packer and the model, so an all-zero block fails.
     - ``top_erasure_frame``, ``dp_crc_fail``
   * - 13
     - The abort register named no job. An abort meant for a job whose completion write had just started hit the next
       job instead and discarded its frame.
     - high
     - An abort write carries the submission index and is ignored unless it names the job in flight before its
       completion write starts.
     - ``top_abort_late``, ``ctrl_errors`` (late abort)
   * - 14
     - The next job was fetched once a completion write was issued. With slow write responses, a later completion
       could land before an earlier one that then failed and had to be rewritten.
     - high
     - The next descriptor is fetched only after the previous completion write has its OKAY response.
     - ``ctrl_errors`` (slow completion response), ``top_bus_err_cpl``
   * - 15
     - Valid tables for permitted codes, such as the transposed 1/(1 + D + D^2) inner code, fit neither state convention
       and were refused.
     - medium
     - The table commit renumbers any de Bruijn state graph with state 0 on its self-loop into shift-register order,
       keeping the original edge indices for the tie rule.
     - ``regfile_trellis``, ``siso_codes`` (transposed inner code)
   * - 16
     - The ``nu`` = 1 inner table of (1 + D)/(1 + D), whose output is its input, and 1 + D written as
       (1 + D^2)/(1 + D) with ``nu`` = 2 passed the linearity rule and were accepted as general codes, although the
       rule for tables without feedback was said to refuse every feedforward code.
     - low
     - The commit refuses a general table unless its response to a single 1 from state 0 has an output 1 in steps M
       to 2M - 1, which takes 2M clocks. A non-minimal form of a feedback code, such as (1 + D)/(1 + D^2), stays a
       general code.
     - ``regfile_trellis_classes``
   * - 17
     - The correction pass needs pi(tW) and delta(tW) for its first write, but the slot holds the interleaver
       generator start at tW - 32 and the specification named no start, so the pass cost W or W + 32 clocks
       depending on the reading.
     - low
     - The pass has its own generator, which steps through the 32 positions before tW when the half starts and holds
       until the pass. The Decoding algorithm specification gives the clocks of the chain, of every pass read and
       write, and of the end of the half.
     - ``dp_general_first_iteration``
   * - 18
     - At W = 2,049 the pass reads word 1,024 of each ``E_o2i`` bank, whose second value (offset 2,049) no job
       writes, while the specification said that every word the pass reads was written in the same half.
     - low
     - A read of ``E_o2i`` or ``E_i2o`` checks only the parity bits of the values it uses, and the sentence says
       value.
     - ``dp_parity_e_o2i_pass``
   * - 19
     - A done flag left from an earlier job released a dispatch. Cleared only when a derivation started, the flag still
       held the previous job's value in the clock after the check, so an ENCODE job on CRC-32 after a DECODE job on
       CRC-16 started with columns 39 to 0 of the old matrix and streamed a frame with a wrong CRC that completed OK.
       A DESC_ERR job, which derives nothing, or an abort early in a derivation followed by a memory that answers in
       one clock led to the same stale flag.
     - high
     - The check clock clears the flag, with priority over a set by a derivation still running, and restarts the
       derivation. A job is dispatched only once its own derivation has run its eight clocks, and a bound assertion and
       a formal property check that every start pulse follows the complete derivation of its own job.
     - ``ctrl_crc_derive`` (alternating lengths, a job after a DESC_ERR job and after an abort in every clock of the
       derivation, memory latency 0, 1 and 40), ``make formal`` (``start_after_derivation``,
       ``done_cleared_at_check``), ``top_slot_crc_alternate``, ``top_k64_crc_stop_large``
   * - 20
     - The eight clocks of the derivation moved an abort written a few clocks after the check from after dispatch to
       before it, and the specification did not say whether an aborted DECODE job consumes its frame, so the next
       DECODE job's frame and both completions' sync fields could not be predicted.
     - medium
     - A DECODE job aborted before dispatch leaves its frame for the next DECODE job and reports zero sync fields. One
       aborted after dispatch releases its frame and reports the frame's sync fields. The Interface specification
       states both, and the dispatch latency at the ports.
     - ``ctrl_crc_derive`` (the next DECODE job decodes the kept frame), ``ctrl_errors`` (aborts after dispatch),
       ``top_abort_during_start``
   * - 21
     - The documents contradicted the change. Slot derivations said the decoder never derives values per job, the
       Interface specification said a commit derives every value the decoder needs, case 10 named matrices derived at
       slot commit, and Known issues still described the slot matrices of the register file.
     - low
     - The Decoding algorithm specification has a Job derivations section with the mask applied in every step, and
       the Interface specification gives the job start, the commit edge and the concurrent requests of a job start.
       Case 10 and Known issues are updated.
     - document check, ``ctrl_crc_derive`` (length none gives a zero matrix), ``top_commit_during_derive``,
       ``top_crc_none_stop``
   * - 22
     - A slot commit that changed only the algorithm advanced the frame generation. The frames already captured on the
       slot completed DESC_ERR, so every switch between SOVA and max-log-MAP lost one or two frames.
     - high
     - The generation advances only on a commit that changes ``K``, the period or the mask. The algorithm, scale, CRC
       length and polynomial and the interleaver coefficients apply from the next job's check and drop no captured
       frame. The Interface specification says so, and the tests that relied on a commit to retire frames now commit
       a new ``K``.
     - ``top_map_alg_switch`` (frames captured on one slot and the algorithm committed back and forth between jobs,
       every job decoded against the model, a change of ``K`` still giving DESC_ERR), ``regfile_slot`` (each field
       class alone), ``top_desc_err_gen``, ``top_rx_slot_commit``
   * - 23
     - An output bit that depends only on the state, as in the outer code (1 + D + D^2, D + D^2), splits the edges by
       state pairs. A minimum fed one edge per state gave that bit a wrong LLR.
     - high
     - Each bit value takes a masked minimum over all 2M edges, with the masks taken from the committed table.
     - ``map_corner`` (both codes whose output bit depends only on the state), ``top_map_state_output`` (max-log-MAP
       decodes of that code against the model)
   * - 24
     - The saturated metric 255 of a state that is unreachable after a known start, or that cannot reach the
       terminated end, is no infinity in a three-term sum of up to 572. Where a bit value has no edge from a
       reachable state (a code bit that depends only on the state, next to a known start, or the input bit of a tail
       step), the minimum of that value took an impossible edge and gave a wrong LLR and extrinsic. The decision
       flip first reported at step 0 cannot occur, because states ``p`` and ``p + M/2`` have the same successors, so
       the best sum of a step is never a flagged one.
     - low
     - Such states carry a flag in the first and last ``nu`` steps of a stream, and their edges take no part in the
       minima.
     - ``map_corner`` (streams at scales of 1 to 4 sixteenths where the flags decide an extrinsic, at a known start and
       at the terminated end) and the bound assertion of the engine's checker that no flagged edge wins a minimum
   * - 25
     - The acquisition started at the stream's end only when fewer than L steps followed a window. With exactly L
       steps after it, the acquisition started from equal metrics and ignored the terminated end (K = 8,188, rate 1/2,
       large build, engine 7, whose outer stream of 1,056 steps ends in a whole window).
     - medium
     - Where at most L steps follow a window, the acquisition starts at the stream's end with the end rule.
     - ``map_lengths`` (streams of every length residue modulo 32 with a terminated end, and streams with exactly 32
       steps after a window),
       ``top_map_k8188``
   * - 26
     - K = 64 on the large build gives N = 136 and W = 17. Lane 0's first step is at ``j = 0`` and lane 1's at
       ``j = -17``, so on any grid of step pairs one lane's known start is the second step of a clock. With one valid
       per clock that lane took a step at position -1, a state other than 0 became reachable, and its results differed
       from the one-step definition. Every K with an odd W below 32 does the same.
     - medium
     - Each step of a clock has its own valid, and every engine takes a first-only, a second-only or a full clock
       anywhere in a stream. Memory accesses stay on one grid of step pairs, the first step on port A and the second
       on port B.
     - ``top_steps_k64`` to ``top_steps_k120`` and their ``_map`` forms (every K with an odd W below 32 at rate 1/2,
       both algorithms), ``top_steps_k65_2_3``, ``top_steps_k74_3_4``, ``top_steps_k66_4_5``,
       ``siso_corner_steps2`` and ``map_steps`` (second-only clocks at a known start, mid-stream and at the end)
   * - 27
     - From a known start with ``nu`` = 4, a best path of 10 after the first step and 20 after the second, a survivor
       of 196 against a clipped 255 gives a difference of 79 (reliability 63) in the one-step base at step 4, but 59 if
       a two-step clock subtracts only the minimum before the pair. A clip makes the offset between the bases differ
       from state to state, so reliabilities and extrinsics differed from the model.
     - medium
     - The two-step compare forms its candidates and differences in the one-step base. The first step's minimum is
       subtracted before the second step's clip, and both minima are found beside the loop (Decoding algorithm,
       section Two steps a clock).
     - ``metric_random_steps2`` (this case at both positions of a clock, and steady-state losers clipped at 255 against
       a survivor above 192, against a one-step reference written in the testbench), ``top_steps_strong_k64`` and
       ``top_steps_strong_k1000`` with their ``_map`` and Battail forms
   * - 28
     - At K = 8,192 and rate 1/2 the outer stream of lane 2 on the large build begins with a single step (step 2,017,
       because bit 4,034 is the second lane of word 992), so every window boundary of that stream falls inside a
       clock and a window bank of 16 step pairs overflows. The odd lanes meet the same case at the end crossing.
     - medium
     - Windows are counted in steps from the stream's first step, and the window banks and buffers are addressed by
       step within the window with a write enable per step.
     - ``map_steps`` (single steps at every offset within a window and terminated streams of every length residue
       modulo 32), the ``map_*_steps2`` suites, ``top_map_largest_k_1_2`` (max-log-MAP decode at K = 8,192, rate 1/2)
   * - 29
     - A frame bank of the large build is 2,049 words of 7 bits, and the deepest dual-port macro has 1,024 words, so
       each bank needed two 1024x16 or four 512x8 dual-port macros and a flop row.
     - low
     - The frame buffers store two symbols per word like the extrinsic arrays, so a bank of the large build is 1,025
       words of 14 bits in one 1024x16 dual-port macro and a flop row.
     - ``ram_dual`` (dual-port banks with their flop rows, masked writes on both ports and merged same-word writes),
       ``rx_store_dual``, ``rx_parity_dual``
