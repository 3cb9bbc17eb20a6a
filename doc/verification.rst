Verification
============

Every test checks the block against one transaction-level reference model, written in Python and NumPy from the Decoding
algorithm and the Interface specification without reference to the RTL. The model encodes, adds seeded noise, quantises
both channels and decodes on the same segment schedule as the hardware. Its vector writer produces the inputs and the
expected outputs of every testbench, so no expected value is taken from the design.

The model decodes with the engine that the slot's ``ALGORITHM`` field selects. For max-log-MAP it runs its own
max-log-MAP SISO on the windows of the decode schedule, with the acquisitions, end rules and unreachable-state flags
of the Decoding algorithm document. Its self-checks (``python3 -m rsc_model.selftest`` in ``model``) compare that
engine with a scalar version on streams of every length from 1 to 130 and every start and end rule, and the full
decode with a scalar schedule. A vector case asks for max-log-MAP with ``--algorithm map``, and the case files carry
the algorithm in their ``rule`` keys, which the testbench writes to ``SLOT_OPTIONS`` bits [9:8].

Testbenches
-----------

Every testbench is module-based SystemVerilog with tasks and bus-functional models, runs in Verilator with assertions
on, and has a cycle watchdog that fails the test. Bound checker modules carry the handshake, FIFO and invariant
assertions and are compiled into every test. Pieces that several unit testbenches share are in ``dv/common``: a clock
with a watchdog, the AXI manager with its memory model, and the helpers that run a vector script and report the cases.

======================  ==============================================================================================
Testbench               What it covers
======================  ==============================================================================================
``rsc_siso_tb``         one SISO engine against the model's engine: every code size, both numberings, both modes, both
                        reliability rules, ties, erasures, maximum magnitudes, windows with and without an end, idle
                        clocks, reset in mid-window, and a new trellis size before every long window
``rsc_map_tb``          one max-log-MAP engine against the model's max-log-MAP SISO: every code size in both modes,
                        gearbox bubbles at every rate, every last-window length, kills, resets and new streams during
                        the drain (section Max-log-MAP engine testbench)
``rsc_metric_tb``       one metric manager against a one-step reference written in the testbench: random windows of
                        every size and mode with random LLR profiles, back to back or ended with a flush, and two
                        cases where a clipped candidate meets a large survivor, with the known start at every offset
``rsc_dp_tb``           the decode datapath with its real engines: every extrinsic of every half, every decision, the
                        iteration count, ``corrected_bits``, the status, the address of a parity or bus error and
                        the output words, for every rate, both builds and both inner-code classes, with parity, bus
                        error and abort cases, including an abort and a parity error in the correction pass of a
                        general code
``rsc_qpp_tb``          the QPP generator against ``dv/dp/unit_vectors.py``: the bank and offset of every lane and step
``rsc_inner_sched_tb``  the inner half schedule with an engine stand-in: every lane's step stream against the positions
                        of the Decoding algorithm, every owned ``E_i2o`` entry written once with its own result, the
                        flush, ``corrected_bits`` and a parity fault on one read of a half
``rsc_inner_pass_tb``   the boundary chain and correction pass of a general code: decisions in step order with random
                        gaps and pairings, every ``E_i2o`` value against the walk from each lane's boundary state, and
                        a parity fault on one read of the pass
``rsc_outer_tb``        the outer reader and gearboxes with a delay in place of the engine: every lane's steps and
                        priors against the puncture pattern, the step counts, the flush, the ``E_o2i`` and decision
                        writes
``rsc_rx_tb``           ingress, synchronizer and LLR store: acquisition, inversion, stalls, slips on one or both
                        channels, loss, back-pressure, the buffer swap, receive slot changes mid-frame and the slip
                        recovery trials
``rsc_sync_fsm_tb``     the synchronizer state machine on driven correlation: the boundary events of marker decisions
                        around a change of ``N`` and of slips
``rsc_ram_tb``          the RAM wrapper on every macro mapping: masked writes, reads, parity errors from flipped bits
                        and reset, and at two steps a clock the dual-port mappings with traffic on both ports
``rsc_ctrl_tb``         job engine and AXI manager with stub units: rings, descriptor checks, aborts, AXI errors on
                        every transfer kind, the completion-write exception and the recovery bound. In
                        ``ctrl_crc_derive`` the CRC matrix at every start pulse is compared with the testbench's own
                        long division, for back-to-back jobs alternating CRC-16, CRC-32, CRC-24 and none, a job after a
                        DESC_ERR job and after an abort in every clock of the derivation, at memory latencies 0, 1 and
                        40. Every test checks that no start pulse comes earlier than 10 clocks after the last descriptor
                        beat, and exactly then for an ENCODE job
``rsc_enc_tb``          the encoder against the model's frames, with abort, read error and parity cases
``tb_regfile``          APB access, slot and table commits against the model, interrupts, statistics and reset
``rsc_tb_top``          ``rsc_top`` through its ports only: APB master, AXI4 memory with latency, back-pressure and error
                        responses, two soft-symbol sources and a modulator sink, with a scoreboard on every completion
                        and every decoded word. Every test checks that the first data read of an ENCODE job comes 13
                        clocks after the last beat of its descriptor
======================  ==============================================================================================

Tests are listed per unit in ``dv/tests/*.list``, and you run them with
``make test BUILD=large|small [TEST=name] [SEED=n]``.

Random initial state
--------------------

Every test is compiled with ``--x-assign unique --x-initial unique`` and run with ``+verilator+rand+reset+2`` and
``+verilator+seed+`` set to ``SEED``, so every register, memory word and X assignment starts from a value drawn from the
run's seed. A different ``SEED`` gives a different initial state as well as different stimulus. A check that samples the
first clock edge must not expect a reset value there, because nothing has been reset before that edge.

The coverage build can draw different stimulus from the same ``SEED`` than the plain build. At seed 1 the DECODE job of
``top_table_commit`` read the plain build's channel LLRs shifted by seven positions
(``make test BUILD=large TEST=top_table_commit SEED=1``, with and without ``COVERAGE=1``). Reproduce a failure seen only
with ``COVERAGE=1`` on the coverage build, or look for it with other seeds on the plain one.

Max-log-MAP engine testbench
----------------------------

``rsc_map_tb`` drives one ``rsc_map_engine`` through the SISO step interface. At its start it runs
``dv/map/map_vectors.py`` for the suite that ``+suite=`` names, with the build and ``SEED``. The script draws the
streams, takes every expected result from the model's ``run_stream`` and also decodes every stream with
``dv/map/map_reference.py``, a second implementation written from the Decoding algorithm, section Max-log-MAP engine.
It fails when the two differ in any value, so a fault of the model shows as a failed vector generation and not as a
design failure.

Each case of a suite sets the mode, the table and the scale while the engine is idle and then plays a list of steps,
idle clocks, flush clocks, kills, resets and drains. Every step carries a random 24-bit tag, idle clocks carry random
inputs, and ``+idle=`` adds random idle clocks between the steps of a stream. The testbench checks the following at
every clock edge:

* every result matches the next one that the model gives for the stream (tag, ``hm``, ``hc1``, ``hc0``, ``ext_a`` and
  ``ext_b``), in step order
* the result of step ``s`` leaves 9 clocks after the stream's advance ``s + 128``, where the advances are the steps and
  every clock after the step marked ``end``, so the last result comes 137 clocks after that step
* ``busy`` is high from the clock after the first step until the last result and low in the clock after it, and it
  falls within 4 clocks of a kill or a reset
* no result arrives after a kill, a reset or the first step of a later stream, and no result is missing at a drain.

A step marked ``first`` or a kill drops the results still owed by the stream before it, so a test counts the results
it dropped and checks those that came earlier.

The engine's two recursions of the backward form swap roles every window period. ``rsc_map_engine_chk`` asserts that
in every period the recursion in the backward role takes exactly the steps of the backward pass and the other one
those of the acquisition (``a_pair_role``), and that a backward pass starts from the acquired metrics only in the
recursion whose last step was that of the acquisition at the first step of the next window (``a_acquired_start``).
On copies of the engine, ``map_codes`` at ``SEED=1`` on the small build fails ``a_pair_role`` when the role select
starts from the other parity and ``a_acquired_start`` when every backward pass starts one group late.

===============  ===========================================================================================
Test             Stimulus
===============  ===========================================================================================
``map_codes``    every named outer and inner code, the outer codes (1 + D + D^2, D + D^2) and
                 (D + D^2, 1 + D + D^2), and two random tables of each size (``nu`` 1 to 4) per mode with the
                 states renumbered and the rows shuffled, each with four streams of 40 to 259 steps (noisy
                 codewords and random inputs, known and unknown start, terminated and open end)
``map_bubbles``  outer streams of 60 to 299 steps with the idle clocks of the outer gearbox at rates 1/2, 2/3,
                 3/4 and 4/5 (one before every step that keeps both bits), on seven codes of every size, with
                 random bubbles added on four of them
``map_lengths``  outer streams of every length from 1 to 160 steps, each with a terminated and with an open
                 end, so every last-window length from 1 to 32 and every stream shorter than four windows, known
                 and unknown start alternating. Streams of 2 to 5 whole windows where the acquisition that
                 starts at the terminated end decides an output, found by a search, and inner streams whose
                 last step is flagged but whose end stays open
``map_long``     per rate, an outer stream of 3,000 to 4,299 steps with the gearbox idle clocks of the rate and
                 an inner stream of 6,000 to 8,299 steps, as long as the small build's windows at K = 8,192
``map_corner``   inputs of -1, 0 and +1 (zero LLRs) on every size in both modes, streams of erasures and two
                 erased windows inside a stream, maximum-magnitude inputs that drive a stored metric to at
                 least 240, outer streams where the unreachable-state flags at a known start, at a terminated
                 end or at both decide an output, found by a search, and outer codes with a code bit that
                 depends on the state only
``map_kill``     kills in mid-stream, during the drain and while idle, a new first step during the drain at
                 any depth of it and in mid-stream without an end, and flush clocks during the drain
``map_reset``    a reset in mid-stream and during the drain, each followed by a stream that must decode
``map_steps``    at two steps a clock only: one single step at every offset of a window in either slot, clocks
                 that carry only their second step, and every last-window length
``map_windows``  stream lengths 1 to 9 and within two steps of every window boundary up to 161 steps, as
                 inner, open outer and terminated outer streams, each with four placements of single steps
                 (all paired, a start on the second slot, the steps on both sides of every boundary alone,
                 random single steps) and with idle clocks at the window boundaries of outer streams.
                 Terminated streams of 2 to 5 whole windows where the acquisition from the end decides an
                 output, found by a search. Chains of two to five streams without an idle clock between them.
                 A kill or a new first step after every step of the first four windows of a stream, and in
                 every clock from 0 to 139 clocks after an end step, each followed by a stream that must decode
===============  ===========================================================================================

Every test up to ``map_reset`` runs on both builds, and the build and ``SEED`` seed the draw. The engine takes only
``STEPS`` from the build, so the two builds give two draws of the same suite. Every run starts from the random initial
state of section Random initial state and resets the engine once before its first stream.

Each of these suites also runs at ``STEPS`` = 2 on the large build as ``map_<suite>_steps2``, and ``map_steps`` runs
only there. The testbench then packs the steps of a stream into clocks of two and makes 30 % of them single steps in
either slot (``+single=`` sets the share, ``map_steps`` places its own). A result leaves 64 ticks plus 9 clocks after
the tick of its group of two steps, one clock later unless it is the first result of a group in a stream that began on
a second step, and always in the slot of its step. In a stream without gaps every result therefore leaves 74 clocks
after its step. The log gives the range of clocks from the step marked ``end`` to the last result.

``map_windows`` places its own single steps and idle clocks (``+single=0 +idle=0``), so that a kill or a new stream
falls exactly where the suite puts it. It runs at one step a clock on the small build and as ``map_windows_steps2``
on the large build only. Five faulty expectations were each checked to fail both runs at ``SEED=1``: the acquisition
started from equal metrics where exactly 32 steps follow a window, where fewer follow, or in both cases, no
acquisition before every odd window, and an acquisition one step short before every odd window.

The vector script refuses a suite that misses its purpose: a ties case without a zero LLR, a maximum-magnitude group
whose stored metrics stay below 240, or a search that finds no stream where the flags or the acquisition's end rule
decide an output. Three faulty expectations were each checked to fail against the engine at ``SEED=1`` on the small
build: the flags left out (``map_corner``), the hard decision 1 on a zero LLR (``map_codes``, ``map_lengths`` and
``map_corner``), and the acquisition started from equal metrics when exactly 32 steps follow a window (``map_lengths``).
Four faults placed in a wrapper around a copy of the engine fail as well, at ``SEED=1`` on the small build: a kill that
never reaches the engine (``map_kill``), ``busy`` held one clock longer, ``busy`` dropped in the clock of each result,
and every output delayed by one clock (``map_reset``). The flags decide an output mostly where they empty one of the
minima, and only at a scale of a few sixteenths does the extrinsic of that LLR stay below the clip, so those cases run
at scales 1 to 4. No inner stream was found in which the flags change an output (Known issues, section Testbench
strength).

Extrinsic monitor
-----------------

In ``rsc_tb_top`` a monitor (``dv/tb/rsc_tb_ext_mon.sv``) is bound into ``rsc_decoder`` and follows every DECODE job
from its job port. It keeps a shadow of every ``E_i2o`` and ``E_o2i`` write and every decision word, saves them at the
end of each half, and records the channel LLRs as the decoder reads them. When the job completes it compares every
extrinsic of every half of every iteration, every decision, ``iters_used``, ``corrected_bits`` and the status with the
reference model. At two steps a clock the monitor takes the writes and LLR reads of both steps of a clock, the first
step first, so a lane that both steps write in one clock holds the second step's value, as in the merged write of the
array. A mismatch prints a FAIL line with the job, the half, the lane, the position, the expected and the
seen value, so every top-level test that decodes checks the engines value by value.

The expected trace comes from one of two places. A model case registers, for each job frame it checks, the trace that
``dv/tb/rsc_tb_vectors.py`` writes beside the vectors, and the monitor then also compares the LLRs read with the
model's channel values. For any other decode job (generated frames, throughput runs, preamble frames) the monitor
writes the job's latched slot, both trellises and the LLRs read to ``monitor/job<n>`` in the test's folder and runs
``dv/tb/rsc_tb_trace.py``, which decodes them with the model. These jobs check the decoder but not the receive path,
which has its own tests. A job that ends with ABORTED, PARITY or BUS_ERR is compared up to its last completed outer
half, and DESC_ERR and SYNC_LOST jobs start no decode.

Checks in every run
-------------------

Three checks are made in every test whose testbench contains the unit concerned, whatever else the test does.

=======================================  ======================================================================================
Check                                    How it is made
=======================================  ======================================================================================
Every hard decision, extrinsic,          The extrinsic monitor compares every DECODE job of ``rsc_tb_top`` with the model.
iteration count and status match the     ``rsc_dp_tb`` compares every extrinsic of every half, every decision, ``iters_used``,
model                                    ``corrected_bits``, the status and the output words, and ``rsc_siso_tb`` and
                                         ``rsc_map_tb`` compare every engine output with the model's engines
Every posted job gets exactly one        The monitors of ``rsc_tb_top`` fail a descriptor fetched out of ring order or before
completion, in order                     the previous completion write has its OKAY response, a completion written to any entry
                                         but the next or over an entry not yet reaped, and a completion whose ``sq_index`` is
                                         not that of the next job. At the end of every test the jobs posted, the completions
                                         written and the completions reaped must be equal. ``rsc_ctrl_tb`` matches every
                                         completion with the job it expects in order, and ``rsc_job_engine_chk`` asserts that
                                         fetches never lead completions by more than one
Normalization never changes a metric     ``a_difference_kept`` and ``a_no_borrow`` in ``rsc_metric_manager_chk``, which is bound
difference                               to every metric manager of the SISO, datapath and top-level testbenches, and in
                                         ``rsc_map_recursion_fchk``, which is bound to every max-log-MAP recursion
=======================================  ======================================================================================

Corner cases
------------

Each corner case of the test plan is checked by the tests below, and every decode among them is compared value by
value with the model.

=======================================  ======================================================================================
Corner case                              Tests
=======================================  ======================================================================================
zero-difference ties                     ``siso_corner`` (inputs of -1, 0 and +1 on every code size, so that most compares
                                         are ties, each engine output against the model's engine), ``map_corner`` (the
                                         same inputs into the max-log-MAP engine, where thousands of LLRs are 0)
a segment made entirely of erasures      ``dp_erased_segment_large`` and ``dp_erased_segment_small`` (the channel values of
                                         exactly one segment set to 0), ``top_erasure_frame`` and ``dp_crc_fail`` (a whole
                                         frame of erasures, which must fail its CRC), ``map_corner`` (max-log-MAP
                                         streams of erasures only, and two windows of erasures inside a stream)
a marker straddling the ping-pong swap   ``rx_swap`` (a late consumer, and the test fails unless a marker waited inside the
                                         store for a free buffer)
an abort during the final completion     ``top_abort_late`` (aborts of the completing job and of the next one, written as the
write                                    completion write starts, change neither), ``top_abort_cpl_edge`` (aborts swept across
                                         the start of the completion write), ``ctrl_errors`` (late abort)
a parity error mid-iteration             ``dp_parity_o2i``, ``dp_parity_dec``, ``top_parity``, ``top_parity_memories``
tail bits in the last segment's warm-up  ``dp_tail_warm_up`` (``f1`` and ``f2`` chosen so that an inner position of the last
                                         segment's warm-up reads an outer tail bit on both builds), ``top_cover_warm_up``
=======================================  ======================================================================================

The decoder's cover point for the last case reads ``f1`` and ``f2`` from the slot. ``rsc_dp_tb`` leaves them unset,
because the datapath uses only the derived start values, so only ``top_cover_warm_up`` hits the point.

Closure tests
-------------

==============================  =========================================================================================
Test                            What it checks
==============================  =========================================================================================
``top_loopback_<rate>``         An ENCODE job's modulator frame, checked against the testbench's encoder and the model's,
                                is sent four times through the model's channel, with seeded noise on both inputs. Channel B
                                repeats three symbols in the second copy, after lock, and is realigned at the next marker.
                                A DECODE job on the third copy completes with status OK, bit-exact with the model's decode
                                of the same symbols. One test per rate (1/2, 2/3, 3/4, 4/5)
``top_axi_outstanding``         Read data and write responses are held for 250 cycles. An ENCODE job and a decode of a
                                K = 4096 model frame must reach two read and two write bursts outstanding and never three,
                                cover their buffers in address order on every pass, match the model, and write no completion
                                while a data write response is due
``top_abort_iters``             Aborts in the inner half of iteration 1, the outer half of iteration 1, the inner half of
                                iteration 3 and the outer half of iteration 4, each checking ``iters_used`` as the
                                Interface specification defines it for an aborted job
``top_decode_gen``              Two model frames with noise, coded with the 4-state general inner code
                                (1 + D^2)/(1 + D + D^2), decoded and compared value by value
``top_loopback_gen``            The rate 1/2 loopback with the same inner code, at 10 dB per channel, where the model
                                decodes it
``top_throughput_*_gen``        The throughput runs (K = 8,192, rate 1/2, exactly 8 iterations, memory latency 40,
                                back-to-back jobs) with the same inner code, against 18 Mbit/s (large build) and 4.8 Mbit/s
                                (small build)
``top_random_<a..c>``           ``dv/tb/rsc_tb_random.py`` draws one or two configurations from ``SEED`` plus the test's
                                ``+seed_offset=``, with a reset between them, and prints them in the log. Each has its own
                                outer and inner code (named or random, either class of inner code, states relabelled and
                                rows reordered), one to four slots (K from 64 to 8,192, any legal puncture pattern, every
                                CRC length, scale and reliability rule), ring sizes, channel enables and weights, input
                                gaps, erasures, a slip or inversion of one channel, and two to six DECODE and ENCODE jobs
                                in groups with gaps, each decode with its own ``max_iter``, stop mask and Eb/N0. Every
                                completion, decoded word, extrinsic and modulator frame is compared with the model. The
                                same ``SEED`` and test replay a draw
``top_random_err``              ``dv/tb/rsc_tb_random_err.py`` draws configurations as above, with one to three slots
                                and the rest left uncommitted, not valid or with ``S`` not dividing ``N``, and three to
                                eight jobs. Each job may get an abort at a drawn delay after its fetch or while it is
                                queued, an ``ABORT`` write that must have no effect, an error response to its descriptor
                                read, a data read, a data write in a drawn pass or its completion write, or one to three
                                fields that the descriptor checks refuse, the log naming the lowest check. A DECODE job
                                can name a spare slot or another committed slot than the receive slot, and on the latter
                                it must complete with check 8 and release its frame. Each group of jobs gets its own
                                memory latency and ready and valid rates, and slots other than the receive slot are
                                committed again with the same fields while jobs run, which must keep their generation.
                                Where an abort lands within a few cycles of a boundary
                                that the testbench cannot place more exactly, either outcome is accepted and the log says
                                which happened. Each DECODE job is compared with the model's decode of the frame it took,
                                which an abort before dispatch leaves to the next one. A DECODE job that stops early on
                                an abort or a data write error must report the ``corrected_bits`` of the model's inner
                                half ``iters_used`` or ``iters_used + 1`` (0 before the first), because the testbench
                                cannot tell which of the two had completed. The error log, the interrupts, the counters,
                                the halt and its release, the modulator frames and the recovery bound are checked
``top_slot_crc_alternate``      Four slots with the same ``N`` at rates 1/2, 2/3, 3/4 and 4/5, with CRC-16, CRC-24, CRC-32
                                and none, each with its own scale and rule, and ``POLY`` bits set above ``L``. Sixteen
                                DECODE and ENCODE jobs are posted at once so that consecutive jobs never share a CRC
                                length. Each DECODE frame is sent under its own receive slot, which the testbench changes
                                with the stream stopped between two marker decisions. Every completion, decoded word and
                                modulator frame is compared with the model
``top_commit_during_derive``    Commits timed to end from 0 to 30 cycles after the descriptor fetch (memory latency
                                12), one sweep for another slot and one for the job's own slot. ENCODE jobs must
                                equal the testbench encoder's frame under the old or the new copy (CRC-16 or CRC-32), the
                                change from new to old must happen once, and the ENCODE after each commit must use the new
                                copy. The two copies of the receive slot differ in ``K`` and rate at the same ``N``, so
                                every commit starts a new frame generation. DECODE trials around the same lead must either
                                decode the frame with the old copy or complete DESC_ERR, the frame behind must complete
                                DESC_ERR and the next frame must decode with the new copy
``top_crc_none_stop``           A slot without CRC: DECODE jobs with stop on CRC run to ``max_iter``, and ENCODE jobs
                                append no CRC, between ENCODE jobs of a CRC-32 slot
``top_k64_crc_stop_large``      K = 64 with CRC-16 and CRC-32 on the large build: clean frames stop on the CRC after
                                iteration 1, back to back with jobs of other CRC lengths
``top_abort_during_start``      DECODE and ENCODE jobs aborted 1 to 46 cycles after their descriptor fetch (memory latency
                                8) complete ABORTED within the recovery bound, with ``iters_used`` 0. When the decoder has
                                not started within 3 cycles of the abort, the frame goes to the next DECODE, which must
                                match the model's decode of it. Otherwise the next DECODE may take that frame or the one
                                after, and the log says which. An aborted stream frame ends with ``tuser``, and the next
                                ENCODE matches the testbench encoder
``top_rx_disable_hold``         ``CTRL.RX_ENABLE`` is cleared halfway through the second frame. No symbol is taken from
                                the cycle after the access cycle on, the synchronizer stays in lock, the first frame
                                decodes while the path is disabled and the job on the second frame waits for it. After
                                the path is enabled again every frame decodes with offset 0 and no loss, slip or flywheel
                                is counted
``top_rx_slot_unusable``        With ``CTRL.RX_ENABLE`` set, the receive slot is left uncommitted, then committed not
                                valid, then with ``S`` not dividing ``N``. Both ready signals stay low and nothing is
                                captured. Once the slot is committed valid, frames are captured and DECODE jobs on it
                                complete
``top_irq_mask``                ``irq`` is low one edge and high two edges after the completion response of a job whose
                                source is enabled, and never before it, while a disabled ``ERR`` stays set in
                                ``IRQ_STATUS``. W1C writes and ``IRQ_ENABLE`` writes change ``irq`` at the same distance
                                from their access cycle
``top_sync_flywheel``           One missing marker is bridged by the flywheel, then three in a row declare loss. The
                                completions carry the ``flywheel`` flag of each frame, the loss record completes
                                SYNC_LOST after the frame before it, and ``STAT_FLYWHEEL``, ``STAT_LOSSES`` and the
                                ``SYNC_LOSS`` interrupt follow the misses
``top_early_flywheel``          After two frames a marker is missing, and the marker that closes the flywheel frame comes
                                five symbols early (K = 128, channel A alone at magnitude 12, ``ACQUIRE`` 400, ``TRACK``
                                250, ``MISSES`` 3). That frame must complete with offset -5 and the ``flywheel`` flag,
                                and decode as the model decodes its symbols with the last five erased. The vectors come
                                from ``dv/tb/rsc_tb_sync_vectors.py``, which refuses a draw in which a window that must
                                miss, or a search span, reaches its threshold. Every completion's sync fields and status
                                and the statistics counters are checked
``top_early_invert``            A frame five symbols short is closed by an inverted marker, and the stream stays inverted
                                from that marker on. The short frame must complete with ``inverted`` 0 and offset -5, the
                                frames behind the marker with ``inverted`` 1, and the monitor checks that each frame's
                                LLRs were stored with its own polarity
``top_slot_change_long``,       Slot 0 (K = 288, N = 584) is the receive slot in lock. Halfway through a frame
``top_slot_change_short``       ``CTRL.RX_ENABLE`` is cleared, ``RX_SLOT`` is set to slot 1 (K = 300, N = 608, or K =
                                276, N = 560, fewer symbols than the frame already holds) and the path is enabled again,
                                and the frame ends three symbols short. The frame must decode on slot 0 with offset -3,
                                as the model decodes it with its last three symbols erased, and the frame behind the
                                marker must be captured on slot 1 and decode there, with no DESC_ERR and no error log
                                entry
``top_late_loss``               With ``MISSES`` 1, the marker after a frame in lock comes 9, 12, 16, 20 and 21 zero
                                symbols late, one trial each with a reset between them, so the window misses it and
                                search takes it. The completions must be that frame, SYNC_LOST and the frame behind the
                                late marker, and ``STAT_LOSSES``, ``STAT_SYNC_LOST`` and ``IRQ_STATUS.SYNC_LOSS`` must
                                show one loss
``top_slip_loss``               With ``MISSES`` 3, the stream gains 9, 12, 16, 20 or 21 symbols inside a frame, so every
                                later marker is late. The completions must be that frame, two frames captured in
                                flywheel with the flag set, SYNC_LOST at the third miss and the frames behind the marker
                                that search takes, with ``STAT_FLYWHEEL`` 2 and ``STAT_LOSSES`` 1
``top_status_priority``         An abort during the descriptor read of a descriptor that fails its checks gives DESC_ERR
                                (the same abort of a good descriptor gives ABORTED), and an abort written after the error
                                response to an ENCODE data read or a DECODE data write gives BUS_ERR
``top_table_commit_decode``     A DECODE job of a code A frame (the 4-state outer code and the accumulator) is in its
                                third iteration when code B (an 8-state outer code and 1/(1 + D + D^2)) is written and
                                committed. ``TABLE_STATUS`` is then read every third cycle until both pending bits clear.
                                The pending and valid bits must stay set while the job is in flight, and each pending bit
                                must clear between two reads that enclose a cycle with no job in flight. The job must match
                                the model's decode with code A. A second code A frame is queued while the commit is
                                pending, with the memory's read latency raised to 200 cycles. Because the active tables
                                cannot change while a job is in flight, the first ``TABLE_STATUS`` read that starts after
                                the job's descriptor request and ends before the last beat of its descriptor gives the
                                code of the job. It must match the model's decode with code A if both bits read set, or
                                with code B if both read clear, and the log says which. A code B frame is then decoded
                                with code B. Code A is committed again with no job in flight and ``SQ_TAIL`` is written
                                right after, with the same read latency, so that the next descriptor is requested while
                                the commit is pending. That job must decode its code B frame with code B, and the job
                                after it a code A frame with code A. Every result is the model's, on every seed, and the
                                vector script fails when the two codes decode a frame alike
==============================  =========================================================================================

The throughput runs (``top_throughput_<build>`` and its ``_gen``, ``_map`` and ``_map_gen`` variants) also print a
latency line for every job whose frame was captured before the job ahead of it completed, with the cycles from its
descriptor fetch to the response of its completion write. On the small build every job after the first is timed. On
the large build no job is, because each job waits for its frame (Interface specification, section Throughput and
latency).

Interface statements
--------------------

The tests below check statements of the Interface specification at the ports that no other top-level test reaches.
They are in ``dv/tb/rsc_tb_iface_tests.svh``, and the model cases among them in ``dv/tb/rsc_tb_vectors.py``.

==========================  ===========================================================================================
Test                        What it checks
==========================  ===========================================================================================
``top_largest_k_<rate>``    A model case at the largest ``K`` of the legal block sizes table for the build, at rate
                            2/3, 3/4 or 4/5 (8,188, 8,192 and 8,188 on the large build, 8,192, 8,192 and 8,191 on the
                            small one), two job frames compared value by value as in ``top_rate_<rate>``. Rate 3/4
                            uses the systematic (1, 5/7) outer code
``top_desc_reserved``       The ``desc_reserved`` model case and two ENCODE jobs with every reserved descriptor bit
                            (word 0 bits [15:10], [23:21] and [31:26], and word 3) set in alternate descriptors and
                            random in the others. Every completion, decoded word and extrinsic must equal the model's,
                            and every modulator frame the testbench encoder's
``top_ring_resize``         Both rings are resized twice while empty, with ``CTRL.ENABLE`` at 0: the submission
                            ring from 16 to 4 and then 32 entries, the completion ring from 4 to 8 and then 4. The four
                            indices read the same before and after each change. ENCODE jobs then continue at the entry
                            the indices name and wrap at the new size, each frame checked against the testbench
                            encoder, and a DECODE job runs on the last sizes
``top_ring_setup_busy``     Writes to the six ring base and size registers are refused (PSLVERR, value kept) while
                            ``CTRL.ENABLE`` is 1 with no job, while a DECODE job waits for its frame with ``ENABLE`` at
                            1 and at 0, and again after ``ENABLE`` is set once more. Once that job has completed with
                            ``ENABLE`` at 0 and ``STATUS.BUSY`` has cleared, every write is accepted
``top_stat_counters``       Six frames and a seventh are sent with no job posted. The input must stop inside the third
                            frame, and after each DECODE job frees a buffer it must stop once more, until the last
                            frame has its buffer. ``STAT_OVERFLOWS`` must count each stop as it happens and equal the
                            starts of a hold-back seen at the stream ports. Nine more frames follow with channel B
                            slipped by three symbols, channel B inverted and channel A slipped by two symbols, each
                            in its own frame, and ``STAT_DESKEWS`` must read 3, with no slip, inversion or loss
                            counted and every frame decoded with offset 0
==========================  ===========================================================================================

Max-log-MAP tests
-----------------

The tests below decode on slots whose ``ALGORITHM`` is 2 and run on both builds unless the table says otherwise. The
vectors come from the model's max-log-MAP SISO, and the extrinsic monitor compares every extrinsic and decision of
every half with the model's. A row given ``+algorithm=map`` in ``dv/tests/top.list`` runs the body of a SOVA test with
every slot of ``make_slot`` and every vector script set to max-log-MAP. Such a test fails when any decode job latched
another algorithm or none ran, and with ``+stop_in_half`` also when no job was stopped inside a max-log-MAP half (the
monitor saw the half start and the job end before the half completed). The bodies of ``top_map_alg_switch`` and these
checks are in ``dv/tb/rsc_tb_map_tests.svh``.

====================================  ================================================================================
Test                                  What it checks
====================================  ================================================================================
``top_map_rate_<rate>``               Two model frames with noise at rate 1/2, 2/3, 3/4 (with the systematic outer
                                      code (1, 5/7)) and 4/5, stop on CRC
``top_map_stop_crc``,                 CRC-24 frames at 2.0 dB with ``max_iter`` 12 and stop on CRC or on stable
``top_map_stop_stable``               decisions. The iteration count, status and ``corrected_bits`` of each job are
                                      the model's
``top_map_iter_limit``                No stop condition, ``max_iter`` 5 at 1.5 dB
``top_map_k64``                       K = 64 with CRC-16 and both stop conditions
``top_map_k8192``,                    K = 8,192 and K = 8,188 at rate 1/2 with CRC-32. At K = 8,188 on the large build
``top_map_k8188``                     the outer stream of engine 7 is 33 full windows, so exactly 32 steps follow
                                      window 31
``top_map_general``                   The general inner code (1 + D^2)/(1 + D + D^2) at 10 dB, whose first inner half
                                      runs from state 0 with the boundary chain and the correction pass
``top_map_state_output``              The outer code (1 + D + D^2, D + D^2), whose second code bit depends only on the
                                      state
``top_map_low_scale``                 The same outer code at ``SCALE`` 2, with no stop condition, so that the extrinsics
                                      stay below their clip and show the LLRs that the unreachable-state flags change
``top_map_window_short``              Three frames at rate 1/2 over exactly 4 iterations, K = 123 on the small build
                                      and K = 248 on the large build, where every inner and outer stream ends one step
                                      before a window boundary of the engine
``top_map_window_over``               The same at rate 2/3 with K = 168 (small build) and K = 172 (large build), where
                                      every inner stream ends one step after a window boundary and the outer streams
                                      end at one (an open stream of 128 or 64 steps) and one step after one (a
                                      terminated stream of 129 or 65 steps)
``top_map_loopback``                  The rate 1/2 loopback of ``top_loopback_1_2`` in max-log-MAP mode
``top_map_mixed``                     Four slots with the same ``N`` at rates 1/2 to 4/5 with SOVA Hagenauer,
                                      max-log-MAP, SOVA Battail and max-log-MAP. Thirteen DECODE and ENCODE jobs are
                                      posted at once, so that consecutive decodes change engine, and every result is
                                      the model's
``top_map_alg_switch``                Frames wait in the store while slot 0 is committed to another ``ALGORITHM``
                                      before each of six jobs, and ``GENERATION`` must not change. Each job must latch
                                      the committed algorithm and match the model's decode with it. Eight trials then
                                      commit the other algorithm so that the job's check cycle falls 2 cycles before
                                      to 2 cycles after the first cycle of the new copy, found from ``SLOT_STATUS``
                                      reads at every setup phase. A job whose check cycle is that first cycle or later
                                      must decode with the new algorithm, an earlier one with the old (Interface
                                      specification, sections Configuration slots and Job start). A commit of a new
                                      ``K`` then advances ``GENERATION``, and both waiting frames complete DESC_ERR
                                      with check 8
``top_map_abort``,                    The bodies of ``top_abort``, ``top_bus_err_data`` and ``top_parity`` in
``top_map_bus_err``,                  max-log-MAP mode, each stopping a decode inside a max-log-MAP half, completing
``top_map_parity``                    with its status and fetching the next descriptor within the 256-cycle recovery
                                      bound
``top_map_abort_iters``               The aborts of ``top_abort_iters`` (both halves of iteration 1, the inner half of
                                      iteration 3 and the outer half of iteration 4) in max-log-MAP mode, each with the
                                      ``iters_used`` of the Interface specification
``top_throughput_<build>_map``        The throughput runs of ``top_throughput_large`` and ``top_throughput_small`` in
                                      max-log-MAP mode, against 18 Mbit/s (large build) and 4.8 Mbit/s (small build)
``top_throughput_<build>_map_gen``    The same runs with the general inner code
====================================  ================================================================================

Two steps a clock
-----------------

Every unit between the memories and the engines has a build parameter ``STEPS``, the trellis steps that each engine
takes per clock, and is written for ``STEPS`` = 1 and 2. The large build elaborates ``STEPS`` = 2 and the small build
``STEPS`` = 1 (``BUILD_STEPS`` in ``scripts/run_tests.py``), so ``make test BUILD=large`` runs every test of
``rsc_tb_top``, and every unit test without a setting of its own, at two steps a clock.

The tests below also set ``STEPS`` = 2 in their registry line with ``-GSTEPS=2``. The runner takes every field that
begins with ``-G`` as a compile parameter of that test and passes it to Verilator after the build's own ``-GSTEPS``, so
the test's value wins. Such a test is compiled apart from the other tests of its testbench. Every two-step test is
registered for the large build only, and its name ends in ``_steps2``, or in ``_dual`` for the RAM and receive tests.
``map_steps`` is the one exception. The expected values are the model's one-step results, because the two-step
engines must match them value for value.

==============================  ======================================================================================
Test                            What it checks
==============================  ======================================================================================
``siso_<suite>_steps2``         ``siso_smoke``, ``siso_codes``, ``siso_corner`` and ``siso_size_change`` with two steps
                                a clock, every output against the model's engine
``siso_latency_steps2``,        with ``+latency``, every result 22 clocks after its step and in its step's slot, for
``siso_corner_latency_steps2``  every phase of a stream's start and end and spaced single steps in mid-stream
``metric_random``,              the metric manager against the testbench's one-step reference, with 400 random windows
``metric_random_steps2``        and the two clipped-candidate cases at every offset. The first runs at one step a clock
                                on both builds, the second packs the steps into clocks of one or two at random places
``map_<suite>_steps2``,         the suites of section Max-log-MAP engine testbench with the steps packed two to a
``map_steps``                   clock, and the single steps of ``map_steps``
``ram_dual``                    the dual-port 1024x16 mapping and macro model with traffic on both ports, the
                                extrinsic array's merge of two writes to one word, and parity errors on both ports
``rx_store_dual``,              ``rx_clean``, ``rx_parity`` and ``rx_backpressure`` with two symbols per frame buffer
``rx_parity_dual``,             word. Every frame is read through both ports, in clocks with both ports in either
``rx_backpressure_dual``        order, with one port alone and idle, and ``rx_parity_dual`` flips the parity bit of one
                                symbol in two words
``qpp_gen_steps2``              24 cases of the QPP generator with two positions per lane and clock
``inner_sched``,                the inner half schedule at one and at two steps a clock: permutation polynomials with
``inner_sched_steps2``          odd and even W and W below the warm-up, each lane's stream, the pair words written from
                                both ports, and a parity fault on one read
``inner_pass``,                 the boundary chain and correction pass at one and at two steps a clock, with the
``inner_pass_steps2``           decisions in random gaps and pairings, and a parity fault on one read
``outer_<case>``,               the outer reader and both gearboxes at K = 12, 64, 68, 92, 8,188 and 8,192 and rates
``outer_<case>_steps2``         1/2, 2/3 and 4/5, four kept bits per lane and clock at ``STEPS`` = 2
``dp_<case>_steps2``            the datapath cases of the same name at two steps a clock, both algorithms: K = 64, 68,
                                92, 1,020, 8,188 and 8,192 at every rate, the general inner codes, stop on stable
                                decisions, an abort, and parity errors in ``E_i2o`` (one of them in a word that only
                                port B reads) and in lane 1 of ``E_o2i``
``dp_merged_steps2``,           ``E_i2o`` writes of the two steps of a clock to one word of every bank, which the
``dp_merged_gen_map_steps2``    array merges. The count of such pairs in every completed inner half must equal the
                                count found from the interleaver (see below), and the merge cover point of
                                ``rsc_ext_mem_cov`` on ``E_i2o`` must hold in some clock
==============================  ======================================================================================

In an inner half at two steps a clock every lane writes ``E_i2o[pi(tW + j)]`` on port A and ``E_i2o[pi(tW + j + 1)]``
on port B in one clock, for every even local offset ``j``. The offset ``pi(tW + j) mod W`` is the same for every lane,
and the lanes of a step write every bank once, so the two writes of a clock meet in one word of every bank exactly
when ``pi(j) mod W`` and ``pi(j + 1) mod W`` are ``2u`` and ``2u + 1`` in either order. The correction pass of a general
code pairs its writes in the same way. Whether this happens depends on ``f1`` and ``f2``. With the interleavers that
the model draws for ``SEED`` = 1 it never happens in the other datapath tests, and at K = 8,192 and rate 1/2 (W = 2,049,
where ``f2`` is a multiple of 4,098) it happens only when ``f1 mod W`` is 1 or 2,048. With ``f1`` = 795 and
``f2`` = 1,678 at K = 1,020 the pairs ``j`` = 58, 122, 186 and 250 meet, which gives 32 merged writes in every inner
half of ``dp_merged_steps2`` and ``dp_merged_gen_map_steps2`` (``+merged_per_half=32``). With coverage
(``make test BUILD=large TEST=dp_merged_steps2 COVERAGE=1``) the cover points ``c_merged_write`` and
``c_merged_both_lanes`` of ``rsc_ext_mem_cov`` are hit 12 times, the 4 clocks of each of its 3 inner halves.

``dp_abort`` aborts once each lane has taken about half of the steps it owns in the outer half of iteration 3, that is
``(K + 4) / (2 S STEPS)`` clocks after that half starts, and expects ABORTED with ``iters_used`` 2. With
``+pass_clocks`` (``dp_general_first_iteration``) the testbench times the boundary chain and the correction pass
against the clocks of the Decoding algorithm, section First inner half of a general code, at either ``STEPS``: every
lane writes its ``W`` values in ``ceil(W / STEPS)`` clocks, a clock with fewer steps than ``STEPS`` only as the last one,
the first write in clock ``S + 4`` and the half's end in clock ``S + ceil(W / STEPS) + 4``.

The datapath cases with an odd ``W`` (``dp_k64_r12_steps2``, ``dp_gen4_k64_r12_steps2`` and ``dp_k8192_r12_steps2``)
lost ``E_i2o`` writes while a lane whose stream started or ended on a single step delivered its results a clock apart
from the other lanes. They are the tests of the engines' fixed result latency at two steps a clock (Implementation,
section Units at two steps a clock).

The top-level tests in ``dv/tb/rsc_tb_steps_tests.svh`` and the model cases that they name are written for the large
build, which takes two steps a clock.

================================  ====================================================================================
Test                              What it checks
================================  ====================================================================================
``top_steps_k<K>``,               model cases at rate 1/2 for every K from 64 to 120 in steps of 8, where W = N / 8 is
``top_steps_k<K>_map``            odd and below 32, so a lane starts or ends on either step of a clock, in SOVA and
                                  max-log-MAP, with ``top_steps_k64_battail`` for the Battail rule
``top_steps_k65_2_3``,            the same at rates 2/3, 3/4 (systematic (1, 5/7) outer code) and 4/5, each with a
``top_steps_k74_3_4``,            ``_map`` variant
``top_steps_k66_4_5``
``top_steps_k72_gen``,            K = 72 with the general inner code (1 + D^2)/(1 + D + D^2), so the correction pass
``top_steps_k72_gen_map``         runs over an odd W
``top_steps_rate_<rate>``,        K of about 1,900 at every rate, four exact iterations without a stop, each with an
``top_steps_rate_<rate>_map``     odd W
``top_steps_strong_k64``,         strong symbols over exact iterations, so that metrics and differences reach their
``top_steps_strong_k1000``        clip, in SOVA, max-log-MAP and (K = 64) Battail
``top_largest_k_1_2``,            K = 8,192 at rate 1/2 with CRC-32, and in max-log-MAP the largest K of every rate
``top_map_largest_k_<rate>``
``top_steps_recovery``,           aborts in both halves, a bus error in the decision pass and parity errors in the
``top_steps_recovery_map``        frame buffer, ``E_o2i`` and ``E_i2o``, each inside a half and within the recovery
                                  bound, followed by a clean decode, and the ``STAT_PARITY``, ``STAT_BUS_ERR`` and
                                  ``STAT_ABORTED`` counts. The frame-buffer symbol and the ``E_o2i`` value are read
                                  first by the second step of a clock, and the test fails unless that read comes
                                  through port B
``top_steps_throughput``,         decode cycles of K = 8,192 jobs at rate 1/2 and memory latency 40, SOVA and
``top_steps_throughput_map``,     max-log-MAP, accumulator and general inner code. Two jobs of 8 iterations must each
``top_steps_throughput_gen``,     take fewer than the 16,456 clocks of a frame
``top_steps_throughput_map_gen``
``top_steps_throughput_16``       the same jobs at 16 iterations, one job each, which must take fewer cycles than the
and its ``_map``, ``_gen`` and    budget of 27,320 (SOVA) or 28,860 (max-log-MAP)
``_map_gen`` variants
================================  ====================================================================================

Each of these tests prints its decode cycles beside the budget of its algorithm (13,960 and 14,730 cycles at 8
iterations). The two general-code tests of 16 iterations miss their budget and are listed in
``dv/tests/known_failures.list`` (see Known issues).

Checks at two steps a clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bound checkers listed in ``dv/chk.f`` are compiled into every testbench and take ``STEPS`` from the unit they are
bound to. Those that need a second port or a second step elaborate only at ``STEPS`` = 2, so they run in the tests of
the large build and in the unit tests registered with ``-GSTEPS=2``. The table gives the properties that check each
rule of the memories and engines at two steps a clock.

==============================  ======================================================================================
Rule                            Properties
==============================  ======================================================================================
At most one access per port of  ``rsc_decoder_chk``: ``a_o2i_one_access`` and ``a_i2o_one_access`` allow one user per
every bank per clock            bank and port of ``E_o2i`` and ``E_i2o``, and ``a_dec_one_access`` keeps a decision
                                read off a bank that is written. ``rsc_llr_store_chk``: ``a_never_shared`` keeps the
                                frame write (port A of one bank) and the reads (one port each) in different buffers.
                                ``rsc_qpp_gen_chk`` (``a_banks_distinct``) and ``rsc_inner_pass_chk``
                                (``a_pass_one_write_per_bank``) give every lane of a step its own bank. A RAM port
                                carries one request a clock by construction, and ``rsc_ext_mem`` moves a merged pair
                                onto port A alone
Never two writes to one word    ``rsc_ram_chk`` on every dual-port ``rsc_ram``: the two ports never both write one
from both ports                 word, and never read and write one word, in a clock. ``rsc_ext_mem_chk``:
                                ``a_merged_lanes_apart`` asserts that the two writes of a merged pair have disjoint
                                lane masks, so the merge loses no value. ``rsc_decoder_chk``: ``a_outer_words_differ``
Normalization keeps every       ``rsc_metric_radix4_chk``, bound to every metric manager: ``a_minimum_kept``,
metric difference in the        ``a_loop_difference``, ``a_stored_difference``, ``a_first_difference``,
radix-4 loops                   ``a_path_borrow`` and ``a_path_difference``. ``rsc_metric_manager_chk``:
                                ``a_difference_kept`` and ``a_no_borrow``. ``rsc_map_recursion_fchk``, bound to every
                                max-log-MAP recursion: ``a_difference_kept`` and ``a_no_borrow`` per step, and
                                ``a_single_steps``, which compares each clock with its steps taken one at a time
Results in step order           ``rsc_siso_chk``: ``a_result_order`` per slot against a queue of the expected results,
                                and at ``STEPS`` = 2 the timing check of every result. ``rsc_map_engine_chk``:
                                ``a_result_order`` and ``a_result_timing``. ``rsc_out_gearbox_chk``:
                                ``a_value_order`` (every owned extrinsic lands at its place in step order),
                                ``a_word_order`` (words in order, port A first) and ``a_decision_order`` (every
                                info-bit decision at its bit of its word)
Two steps give the results of   ``rsc_metric_steps_fchk``, bound to every metric manager, against its own reference of
single steps                    single steps: ``a_win_equal``, ``a_delta_equal``, ``a_best_equal``, ``a_metric_equal``
                                and ``a_steps_taken``, the loop invariants ``a_loop_above`` and ``a_loop_minimum``,
                                and the lemmas of the two-step proof, among them ``a_lemma_compare`` and
                                ``a_lemma_minimum``, which no formal task proves (Formal verification guide, section
                                Single steps of the metric manager)
No step taken on a clock whose  ``rsc_siso_chk``: ``a_step_taken``, the exchange steps per slot equal the valids
step valid is low               three clocks before. ``rsc_metric_radix4_chk``: ``a_hold_without_step`` (the stored
                                metrics hold on a clock without a valid step) and ``a_pair_with_both_valid`` (the loop
                                takes two steps only when both steps are valid and the second starts no window).
                                ``rsc_map_engine_chk``: ``a_take_valid``, ``a_stream_length`` and
                                ``a_recursion_on_advance``. ``rsc_map_recursion_fchk``: ``a_single_steps``
==============================  ======================================================================================

A checker that reads one result a clock at ``STEPS`` = 1 checks each slot at ``STEPS`` = 2 in slot order, the lower
slot first. ``rsc_siso_chk`` also checks at ``STEPS`` = 2 that every result leaves 22 clocks after its step in its
step's slot where the results before it leave room. ``rsc_map_engine_chk`` checks the flags of each backward step by
its place in its group. ``rsc_qpp_gen_fchk`` (``a_offsets_apart``) asserts that the two steps of a clock never share
an offset.

The cover points ``c_i2o_merged_write`` and ``c_ord_merged_write`` of ``rsc_decoder_chk`` count the merged writes of
``E_i2o`` in an inner half and of the inner-order ``E_o2i`` writes of a general code. They sit in a checker and not
under ``dv/cover``, so ``make coverage`` does not count them. It counts the merge through ``rsc_ext_mem_cov``
instead, for both arrays together.

Each property added for two steps a clock was seen to fail on a copy of the design with one planted fault, with
``make test BUILD=large SEED=1`` and the test below. The copies are kept outside the repository.

=======================================================  ========================  ============================
Fault in the copy                                        Test                      Property that failed
=======================================================  ========================  ============================
``rsc_inner_sched``: the second step of an inner-order   ``dp_gen4_k64_r12``       ``a_merged_lanes_apart``
``E_o2i`` write writes both lanes
``rsc_metric_manager``: a clock with one valid step      ``siso_smoke``            ``a_pair_with_both_valid``
takes two steps in the loop
``rsc_metric_manager``: the loop registers load on       ``metric_random``         ``a_hold_without_step``
every clock
``rsc_siso_engine``: the tags of the two result slots    ``siso_smoke``            ``a_result_order``
swapped
``rsc_siso_engine``: no result delivered                 ``siso_smoke``            ``a_order_room``
``rsc_out_gearbox``: the values of a clock packed in     ``outer_k64_r12``         ``a_value_order``
reverse slot order
``rsc_out_gearbox``: the words of the two ports swapped  ``outer_k64_r12``         ``a_word_order`` and
                                                                                   ``a_value_order``
``rsc_out_gearbox``: the decisions of a clock in         ``outer_k64_r12``         ``a_decision_order``
reverse slot order
``rsc_ram_cell``: ``B_CLK`` of the dual-port macro tied  ``ram_dual``              read data of port B
low
``rsc_metric_manager``: the first step's minimum         ``metric_random_steps2``  ``a_lemma_middle``
subtracted one too small in the loop
=======================================================  ========================  ============================

The copy of the last row was compiled by hand with the testbench's file lists at ``STEPS`` = 2 and run with the
plusargs of ``metric_random_steps2`` at seed 1. ``a_lemma_middle`` of ``rsc_metric_steps_fchk`` stopped it at the
first clock of two steps that it checked.

The simulation model of the dual-port 1024x16 macro takes port A on ``A_CLK`` and port B on ``B_CLK``, and every
instance drives both from ``clk``. A write pair to one word in the same time step corrupts the word, and a read of a
word that the other port writes returns its old contents inverted, so a missed conflict shows as wrong data as well as
a failed ``rsc_ram_chk`` assertion.

Fault injection
---------------

Every array sits behind ``rsc_ram``, whose simulation model has a task ``flip_bit(address, position)`` that inverts one
stored bit. Data bits come first, followed by one parity bit per lane. The task exists only in simulation and is called
by hierarchical reference. It is never a port or a register of the product.

=====================  ===================================================================  ==========================
Memory                 Instance under ``rsc_top``                                           Word
=====================  ===================================================================  ==========================
frame buffers          ``u_llr_store.g_buf[x].g_bank[t].u_ram``                             one 6-bit LLR, two at
                                                                                            ``STEPS`` = 2
``E_o2i``              ``u_decoder.u_e_o2i.g_bank[t].u_ram``                                two LLRs, offsets 2w and
                                                                                            2w + 1, one parity bit each
``E_i2o``              ``u_decoder.u_e_i2o.g_bank[t].u_ram``                                as ``E_o2i``
decisions              ``u_decoder.u_dec_mem.g_buffer[x].g_bank[t].u_ram``                  64 decisions, iteration i
                                                                                            uses buffer i mod 2
encoder interleaver    ``u_encoder.u_ilv_ram``                                              8 kept bits
=====================  ===================================================================  ==========================

A flipped bit in a word that the job later reads makes the job complete with PARITY, and in ``E_o2i`` and ``E_i2o`` the
bit must lie in a value that the read uses. The error log names the memory and gives the buffer in address bit 20, the
bank in bits 19 to 16 and the word in bits 15 to 0.

A flipped sign bit turns a stored 0 into -32, which the SISO checker's ``a_llr_range`` rejects at every SOVA engine
input, so such a case also checks that a failing read never reaches an engine (see Known issues for what this leaves
unchecked).

In ``rsc_tb_top`` every path into these instances is in one generate block of ``dv/tb/rsc_tb_tests.svh``, which
applies a list of flips in one cycle. A test times a flip from the half boundaries that the extrinsic monitor sees, or
from the code bits of an ENCODE job, so that the word has been written by the job and has not yet been read.

The recovery bound counts from the parity error, which is the read that finds the flipped bit, not the flip. The same
generate block watches the ports of every flipped word, port A and, at two steps a clock, port B of the frame buffers,
``E_o2i`` and ``E_i2o``, and notes the first read after the flip and the ports that made it. The test fails when it sees
none. A test names a frame-buffer symbol by its offset, as the error log does, and the block flips the bit in lane
``a mod 2`` of word ``a / 2`` at two steps a clock. A frame-buffer read counts only when the store selects the flipped
lane for that port. That read is the failing one only if it uses the flipped value, so in ``E_o2i`` each test flips a
bit of the lane that the half reads first and never a word whose other lane is read earlier. Every parity case checks the
completion and the next descriptor fetch against 256 cycles from that read.

============================  ===========================================================================================
Test                          What it checks
============================  ===========================================================================================
``top_parity``                an ``E_o2i`` data bit flipped late in iteration 2 of a model case, in the lane of its
                              word that the inner half reads first, then frame-buffer data bits flipped before two
                              jobs, each followed by a decode, with the recovery bound on every case
``top_parity_memories``       a data bit and the parity bit of each memory: the frame buffer in iterations 1 and 2,
                              ``E_o2i`` in iterations 2 and 3, ``E_i2o`` in iterations 1 and 2, both decision buffers
                              (iterations 1 to 3) and the encoder interleaver. Each job must complete once with
                              PARITY, ``iters_used`` equal to the outer halves completed before the failing read, one
                              error log entry with the memory, buffer, bank and word, ``STAT_PARITY`` and the
                              interrupts, the completion and the next fetch within 256 cycles of the failing read,
                              and a clean job after it that completes OK with the model's output words. An ENCODE
                              frame must end with ``tuser`` after no more code bits than precede the failing read
``top_parity_first_address``  two words of one memory flipped before the half that reads them, where the word read first
                              does not have the lower address wherever the read order allows it. The frame buffer reads
                              every bank at one offset and reports the lowest failing bank, the inner half reads
                              ``E_o2i`` in interleaved position order, the outer half reads ``E_i2o`` from each lane's
                              warm-up on, the output packer reads the decision banks in step order and the encoder
                              reads its interleaver in inner step order. The recovery bound is checked as above
============================  ===========================================================================================

Coverage
--------

``make test COVERAGE=1`` compiles every testbench with Verilator's line coverage (``--coverage-line``) and with the
cover points (``--coverage-user``). Verilator places a counter on every block and on every arm of an ``if``, ``case``
or ``?:``, and each test writes its counters to ``coverage.dat`` in its output folder. The counters slow the simulation
down, so coverage is off unless ``COVERAGE=1`` is given, and then the runner allows every test three times its
registered time limit.

``make coverage`` merges the data of every test registered for a build with ``verilator_coverage`` and reports two
figures per build for the files under ``rtl/``. The line figure is the share of source lines whose counters were hit.
The branch figure is the share of counters (blocks and arms) that were hit. A counter counts as hit when any testbench
or parameter set hit it. The target is 90 % for each. ``make coverage`` also lists the hit count of every cover point.
It fails when a registered test left no data (a listed known failure is left out with a note), when a figure of a build
is below 90 %, when an exclusion no longer matches its source line, and when a cover point is unhit or not listed. The
merged data, an lcov file and the annotated sources are placed in ``coverage/<build>/`` under ``OUT`` (``build/`` by
default).

Toggle coverage is not collected. Testbenches, checkers and cover modules are not counted.

Exclusions are listed in ``dv/coverage/exclusions.tsv``, one line range per row with the text that its first line must
still contain and the reason. Only code that never runs in the product is excluded: functions that are evaluated during
elaboration, simulation-only fault-injection hooks and the RAM wrapper's bound checker, which sits under ``rtl/``.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are ``cover property`` statements in bound modules under ``dv/cover/``, one file per
unit, and ``dv/coverage/cover_points.tsv`` lists each one with what it shows.

======================================  ==========================================================================
Cover module                            Points
======================================  ==========================================================================
``rsc_job_engine_cov``                  every completion status, both rings wrapping, the completion ring full
                                        with a descriptor waiting, an abort during a descriptor fetch, while the job
                                        waits for a frame and during the completion write, an abort and a frame
                                        record arriving during the CRC derivation, and a check right after a job
                                        that ended during its own derivation
``rsc_iter_ctrl_cov``                   every stop cause (CRC, stable decisions, iteration limit, stop request,
                                        parity, bus error), an abort in an inner half, an outer half and a packer pass
``rsc_decoder_cov``                     every rate, every CRC length, a parity error in every decoder memory, an outer
                                        tail bit read at an inner position of the last segment's warm-up, a decode
                                        job with the other algorithm than the one before, both ways
``rsc_encoder_cov``                     a parity error in the encoder interleaver memory
``rsc_axi_mgr_cov``                     two read and two write bursts outstanding, an AXI error on a descriptor read,
                                        an encoder data read, a decoder data write and a completion write
``rsc_sync_fsm_cov``                    every state transition, reacquisition after a loss, the flywheel, slip, loss
                                        and inversion events, a slip of 1 to 7 symbols either way
``rsc_sync_writer_cov``                 two boundary events queued, a loss reached with a capture behind it, an event
                                        decided in the step that reaches the queued one, a frame closed early and
                                        followed by a captured frame, also of a longer and of a shorter ``N``
``rsc_llr_store_cov``                   a marker held while the store waits for a free buffer (the ping-pong swap)
``rsc_inner_sched_cov``                 a segment whose owned channel values are all erasures, and at two steps a
                                        clock a lane's known start and its stream end on either step and a lane's
                                        stream of odd length
``rsc_outer_reader_cov``                at two steps a clock, a read cut short at a bank crossing
``rsc_outer_gearbox_cov``               at two steps a clock, a first step left alone in mid-stream by a bubble,
                                        the stream end on either step, a stream of odd length and a known start
``rsc_ext_mem_cov``                     at two steps a clock, two writes of the two steps to one word merged into
                                        one port A write, and such a write with both lane masks
``rsc_metric_manager_cov``              a zero-difference tie after the first step of a window, and at two steps a
                                        clock a tie at the first and at the second step of a pair in each half
``rsc_siso_engine_cov``                 both reliability rules, ``nu`` from 1 to 4 for the inner and the outer code,
                                        and at two steps a clock first-only and full clocks in both halves and
                                        second-only clocks in the inner half
``rsc_map_engine_cov``                  a last window of 1, of 2 to 31 and of 32 steps, a bubble in mid-period
                                        while only the acquisition, the acquisition and the forward recursion, or
                                        all three recursions run, the backward recursion starting from the
                                        terminated end (state 0) and from the open end (equal metrics), an
                                        acquisition starting from the stream's end and from equal metrics, a kill
                                        and a new first step while the engine drains a stream, and at two steps a
                                        clock first-only and full clocks in both halves, second-only clocks in the
                                        inner half, at a known start, in mid-stream and at the end, a pair
                                        straddling a window boundary in each half, a stream ending on the first
                                        step of a pair and a zero-difference LLR at the first and at the second
                                        step of a pair in each half
``rsc_map_llr_cov``                     a zero-difference LLR
======================================  ==========================================================================

The max-log-MAP points are hit by the tests of ``rsc_map_tb``. The decoder's two algorithm switch points are left to
``top_map_alg_switch``, which commits the slot's algorithm back and forth between decode jobs.

The points of two steps a clock sit in ``g_steps`` blocks that only ``STEPS`` = 2 elaborates, so
``dv/coverage/cover_points.tsv`` names the large build for them. The outer gearbox emits the second step of a clock
only behind the first, so a single step of the outer half is always a first step and neither engine has a
second-only point for that half. The outer half's known start is the first step of its stream and has a point on the
first step of a clock only. The max-log-MAP recursions take no decision on a tie, because both candidates give
the same metric, so the tie points of that engine are placed on the LLR of each step of a pair.

The tests in ``dv/tb/rsc_tb_cover_tests.svh`` exist for points that the other tests leave unhit on one build or both.
Expected values come from the model and from the Interface specification.

==========================  ===================================================================================
Test                        What it does
==========================  ===================================================================================
``top_cover_abort``         aborts a decode during its descriptor fetch, while it waits for a frame and while the
                            packer writes its data, each completing with ABORTED
``top_cover_abort_outer``   aborts a decode in the outer half of its second iteration
``top_cover_rings``         wraps both rings of four entries with nine jobs
``top_cover_warm_up``       decodes a model case whose permutation, drawn by ``dv/tb/rsc_tb_cover_vectors.py``,
                            reads an outer tail bit in the last segment's warm-up
``top_cover_i2o_parity``    flips a bit in every ``E_i2o`` word during iteration 2 and expects PARITY with an error
                            log entry for ``E_i2o``
``top_cover_verify_fail``   sends a marker with no marker after it, then good frames, and waits for lock without
                            a loss
``top_cover_sync_lost``     stops the markers for longer than the flywheel and decodes until a job completes with
                            SYNC_LOST
==========================  ===================================================================================

Formal proofs
-------------

``make formal`` proves the properties below with SymbiYosys at small sizes, and the Formal verification guide gives
their harnesses, sizes, tasks and limits. Each property is also written as concurrent SVA in a checker that
``dv/chk.f`` binds into every simulation of its unit. The target runs ``FORMAL_PARALLEL`` tasks at a time (4 unless
set) and prints every property's verdict with ``unbounded`` or its depth. At two steps a clock the QPP proofs show
that each port of a bank has at most one access a clock and that the two steps never address one value, and the
metric manager proofs show that no subtraction of a minimum borrows, so normalization keeps every metric difference.

==============================  ======================  ========================================  ======================
Property                        Unit                    Sizes                                     Engine and bound
==============================  ======================  ========================================  ======================
bank conflict-freedom           ``rsc_qpp_gen``         S of 2, 4 and 8, N from 16 to 56, one     ``abc pdr``, unbounded
                                                        and two steps a clock, odd W at two
                                                        steps
normalization safety            ``rsc_metric_manager``  B = 8, trellises of 2 and 4 states, one   ``abc pdr``, unbounded
                                                        step a clock
results of single steps         ``rsc_metric_manager``  B = 8, trellises of 2 and 4 states, one   k-induction at depth
                                                        step a clock                              4, unbounded
results of single steps         ``rsc_metric_manager``  B = 8, 2 or 4 states per task, two steps  k-induction at depth 3
                                                        a clock, under two unproved lemmas        and 4, unbounded
normalization and single steps  ``rsc_map_recursion``   B = 8, trellises of 2 and 4 states, four  ``abc pdr``, unbounded
                                                        start rules, one step a clock
completion progress and order   ``rsc_job_engine``      rings of 2 and 4 entries, memory          ``abc pdr``, unbounded
                                                        answering within 2 cycles
==============================  ======================  ========================================  ======================

The two-step metric manager proof is split into tasks that prove lemmas of one clock and invariants of the registers
(Formal verification guide, section Single steps of the metric manager). Its lemmas ``lemma_compare`` (the radix-4
compare equals two one-step compares) and ``lemma_minimum`` (the minimum kept for the next clock) are assumed and not
proved, because no run of them finished, so they rest on simulation (Known issues). The max-log-MAP proof runs at one
step a clock, and the two-step form of its single-step check runs only in simulation.

``make formal`` proves 590 properties in its 36 default tasks without a depth bound: 67 in ``qpp``, 186 in ``metric``,
324 in ``map`` and 13 in ``job``. On commit 2fa3c0e, whose ``map`` harness still bound the checker to a second
recursion and proved 405 properties, ``make -f dv/formal/formal.mk formal FORMAL_PARALLEL=2`` ran them in 518 seconds
on a shared 8-core machine. The four ``map`` tasks of this tree ran in 374 seconds, two at a time, and the longest of
them was ``backward_acquired`` at 318 seconds. With 4 tasks at a time the target has been timed only beside the rest
of CI (README, section Results).

Mutants
-------

``dv/mutants/mutants.tsv`` holds 41 one-line RTL faults drawn by ``dv/mutants/draw_mutants.py`` across the units,
each with its old text, its new text and the test that must catch it. The faults are deliberate test bugs.
``make mutants`` applies each row to a copy of the RTL and runs that test, and the RTL holds no switch for any of
them. It runs a mutant on the small build where the test is registered for it, runs half as many mutants at a time
as the machine has cores, and stops a mutant after an hour, its testbench compile included. A mutant is killed only
by a check of the test or by its cycle watchdog, and a mutant stopped by the time limit fails the target. A survivor must be proved equivalent
with eqy (``dv/mutants/equivalent.tsv`` names the proof) or be one of at most two waived with a reason in
``dv/mutants/waivers.tsv``. Until then it is listed with its reason in ``dv/mutants/known_survivors.tsv`` and in Known
issues. The README's Results table gives the latest run.

A row leaves the table only when it does not build or its line is gone. ``dv/mutants/removed.tsv`` keeps the id and
the reason of every row that left, and the draw numbers new rows past those ids too. A row does not build when every
tool that reads its copy without suppressing errors stops on it. Note that the testbench compile runs Verilator with
``-Wno-fatal``, which turns an elaboration ``$error`` into a warning, so a fault that trips such a check still compiles
there while ``make lint``, synthesis and eqy stop on it.

The draw takes half of its rows from control logic, and ``--files`` keeps it to the RTL files whose names match one
of its comma-separated patterns. It never takes a line of a generate ``if`` or an ``initial`` block that holds nothing
but ``$error``, ``$fatal``, ``$warning`` or ``$info``. Such a block builds no hardware, so a fault in its condition
either changes nothing or stops every tool but the testbench compile, and the row could never build. The rule came
after the draw of m044, the only row of the table on such a line.

Rows m033 to m038 were drawn with ``--count 6 --files 'rsc_map_*.sv'`` across the max-log-MAP engine, three
in control logic, and each runs the test that ``dv/mutants/unit_tests.tsv`` names for its unit. All six were run with
``python3 dv/mutants/run_mutants.py --ids m033,m034,m035,m036,m037,m038`` on the small build and killed:

====  =====================  ============================================  ==============  ==========================
Row   Unit                   Fault                                         Test            Killed by
====  =====================  ============================================  ==============  ==========================
m033  ``rsc_map_recursion``  metrics stored in the clocks without a step   ``map_codes``   ``a_reach_count``
m034  ``rsc_map_engine``     delivery validity taken at the mirrored step  ``map_kill``    ``a_result_timing``
m035  ``rsc_map_engine``     acquisition step in the clock after a drop    ``map_kill``    ``a_recursion_on_advance``
m036  ``rsc_map_recursion``  wrong source states below 16 states           ``map_codes``   ``a_difference_kept``
m037  ``rsc_map_llr``        last LLR minimum cut off                      ``map_corner``  ``a_flagged_edge_loses``
m038  ``rsc_map_engine``     stream length taken in clocks without a step  ``map_kill``    ``a_result_timing``
====  =====================  ============================================  ==============  ==========================

m035 first survived ``map_kill``, because the extra acquisition step only disturbs metrics that the next acquisition
starts afresh before any backward pass starts from them. It is killed by ``a_recursion_on_advance`` in ``rsc_map_engine_chk``, added for it, which asserts the
Decoding algorithm's rule that a recursion steps only when the engine advances and never after a drop.

Since the two backward recursions swap roles, the rows of the max-log-MAP engine and recursion (m033 to m036, m038 and
m043) were run again with ``--parallel 2`` and all six were killed. ``a_single_steps`` now starts from the start set
of the pass and no longer from the recursion's selected metrics, so it kills m033 and m036 first, and
``a_reach_count`` kills m043. No row of the table lies on a line that the swap changed.

Rows m039 to m044 were drawn across the RTL that took the ``STEPS`` or ``PORTS`` parameter for two steps a clock,
three in control logic::

   python3 dv/mutants/draw_mutants.py --count 6 --files rsc_acs.sv,rsc_acs_radix4.sv,rsc_metric_manager.sv,\
   rsc_htu.sv,rsc_rtu.sv,rsc_output_calc.sv,rsc_siso_engine.sv,rsc_siso_if.sv,rsc_map_engine.sv,rsc_map_buffer.sv,\
   rsc_map_recursion.sv,rsc_map_llr.sv,rsc_ram.sv,rsc_ram_cell.sv,rsc_ram_macro.sv,rsc_ram_flops.sv,rsc_ext_mem.sv,\
   rsc_llr_store.sv,rsc_llr_rd_if.sv,rsc_qpp_gen.sv,rsc_inner_sched.sv,rsc_inner_pass.sv,rsc_outer_reader.sv,\
   rsc_outer_gearbox.sv,rsc_out_gearbox.sv,rsc_decoder.sv

The draw leaves out the two interface files by its rule. The fault of m043 acts only at two steps a clock, because at
one step the first step of every stream ticks, so its row names ``map_kill_steps2`` on the large build in place of
the unit's ``map_kill``. With that fault ``map_kill`` passes on the small build. The other rows name the test of their
unit, which the runner takes on the small build. The line of m040 lies in the metric manager's one-step branch, which
only the small build uses. The six rows were committed before any of them was run, and then run with
``python3 dv/mutants/run_mutants.py --ids m039,m040,m041,m042,m043,m044 --parallel 3``:

====  ======================  =============================================  =====================  ==============================
Row   Unit                    Fault                                          Test                   Outcome
====  ======================  =============================================  =====================  ==============================
m039  ``rsc_inner_pass``      correction pass writes no ``E_i2o`` word       ``dp_gen4_k1024_r12``  killed by
                                                                                                    ``a_pass_every_lane_written``
m040  ``rsc_metric_manager``  start metric of the highest state cut off      ``siso_corner``        killed, 136 results differ
                                                                                                    from the model
m041  ``rsc_inner_pass``      state shifted by two on an input edge          ``dp_gen4_k1024_r12``  killed, lane end state differs
                                                                                                    from the model
m042  ``rsc_out_gearbox``     outer results never taken                      ``dp_k64_r12``         killed by the cycle watchdog
m043  ``rsc_map_engine``      tick count kept when a stream starts with one  ``map_kill_steps2``    killed by ``a_result_timing``
                              step
m044  ``rsc_ram_cell``        size check refuses the 1024-word single-port   ``ram_wrapper``        does not build, left the table
                              macros
====  ======================  =============================================  =====================  ==============================

The line of m044 is part of the condition of the elaboration ``$error`` in ``rsc_ram_cell``, in a block that holds
nothing else. The testbench compile turned the ``$error`` into a warning and ``ram_wrapper`` passed. On a copy with
the fault, ``make lint-small`` and ``make lint-large`` stop on it (Verilator ``USERERROR``), and so do ``slang`` and
the ``read_slang`` step that synthesis and eqy use, so the row does not build and left the table.

Row m045 replaces m044. It was drawn with the command above and ``--count 1`` in place of ``--count 6``, as the
replacements m031 and m032 were drawn with ``--count 1``, and a draw of one row takes it from control logic. The row
was committed before it was run:

====  ===============  ====================================================  ==============  ========================
Row   Unit             Fault                                                 Test            Outcome
====  ===============  ====================================================  ==============  ========================
m045  ``rsc_decoder``  error address of a bus error taken from the parity    ``dp_bus_err``  killed, bus error address
                       record, and the other way round                                       0x100000 in place of
                                                                                             0xfc0
====  ===============  ====================================================  ==============  ========================

The row first named ``dp_k64_r12``, the test of its unit, and survived it with
``python3 dv/mutants/run_mutants.py --ids m045 --parallel 4``, because that test ends no job in an error and no
error address is defined for a clean completion. ``rsc_dp_tb`` then gained a check of the address and response of a
bus error against the burst that it answered with SLVERR, which no datapath test made before, and the row names
``dp_bus_err``. The same command then killed it, with a testbench compile of 226 s at a load average of about 35.
Without the fault, ``dp_bus_err`` passes with the check on both builds (``make test BUILD=large TEST=dp_bus_err`` and
``BUILD=small``), as do ``dp_k64_r12`` and ``dp_parity_dec`` on the small build.

Rows m039, m041 and m042 also act at two steps a clock. Run in the mutated copies on the large build, m039 and m041
fail ``inner_pass_steps2`` (``a_pass_every_lane_written``, and ``E_i2o`` values that differ from the testbench's own
pass), and m042 fails ``dp_k68_r12_even`` by its cycle watchdog. A run of all 41 rows of the table before m044 left
it, with ``python3 dv/mutants/run_mutants.py --parallel 3``, took about 45 minutes at a load average of about 40, with
testbench compiles of at most 413 s, and passed with 37 killed, 1 proved equivalent, 2 waived and m044 listed as
known. With m045 killed, the 41 rows of the table are 38 killed, m011 proved equivalent and the two waived rows. The
whole table was not run again after the bus error check, which can only fail a test that expects a bus error, and
no other row names such a test.

Concurrent requests
-------------------

The Interface specification gives the outcome wherever two requests can meet on one register or resource, mostly in
its sections Register access and Concurrent requests. The table below lists each meeting with the section that gives
its outcome and the tests that check it. ``regfile_concurrent`` drives the register file's inputs at a chosen edge,
finds the edge at which each event shows by reads at successive setup cycles, and then applies a write one edge before,
at and after it. The top-level tests time each access from a reference run and judge every trial by the edges seen at
the ports, so a trial that misses its edge is still judged correctly and the sweep fails only when it never reaches a
boundary.

==============================================  ========================  ==================================================
Meeting                                         Specified in              Tests
==============================================  ========================  ==================================================
read of a register as the block changes it      Register access           ``regfile_concurrent``
write refused by a state that ends              Register access           ``regfile_concurrent``, ``regfile_slot``,
                                                                          ``regfile_trellis``, ``top_table_commit``
counter read or write as it increments          Concurrent requests       ``regfile_stats``, ``regfile_concurrent``
``IRQ_STATUS`` write as a source fires          Concurrent requests       ``regfile_irq``, ``regfile_concurrent``
``ERR_POP`` as an entry arrives                 Concurrent requests       ``regfile_stats``, ``regfile_concurrent``
``CLEAR_DROPPED`` as an entry drops             Concurrent requests       ``regfile_concurrent``
``HALT_CLEAR`` as the rings halt                Concurrent requests       ``regfile_concurrent``
``HALT_CLEAR`` while not halted                 Concurrent requests       ``regfile_access``, ``top_reg_reset``
``COMMIT`` writes to two slots                  Configuration slots       ``regfile_slot``
slot commit as a job latches or uses its slot   Configuration slots,      ``top_commit_during_derive``, ``ctrl_jobs``,
                                                Job start                 ``top_map_alg_switch``
slot commit after capture, before the check     Concurrent requests       ``top_desc_err_gen``, ``ctrl_jobs``,
                                                                          ``regfile_slot``, ``top_map_alg_switch``
commit of the receive slot mid-frame            Concurrent requests       ``top_rx_slot_commit``, ``rx_fsm_commit``
``RX_SLOT`` changed mid-frame                   Concurrent requests       ``top_slot_crc_alternate``,
                                                                          ``top_slot_change_long``,
                                                                          ``top_slot_change_short``,
                                                                          ``rx_slot_change_long``,
                                                                          ``rx_slot_change_short``
receive settings written while receiving        Register access           ``regfile_access``, ``top_reg_reset``
``TABLE_COMMIT`` while a job runs               Edge tables               ``regfile_trellis``, ``top_table_commit``,
                                                                          ``top_table_commit_decode``
``ABORT`` around the completion write           Errors, Concurrent        ``top_abort_cpl_edge``, ``top_abort_late``,
                                                requests                  ``ctrl_errors``
``ABORT`` before or after a job's dispatch      Job start, Concurrent     ``top_abort_during_start``, ``top_cover_abort``,
                                                requests                  ``ctrl_crc_derive``
``ABORT`` as its descriptor read starts         Errors, Concurrent        ``top_random_err``
                                                requests
two ``ABORT`` writes for one job                Concurrent requests       ``top_abort_twice``
``ABORT`` of a job not yet fetched              Concurrent requests       ``top_abort``, ``top_abort_twice``
``ABORT`` with no job in flight                 Concurrent requests       ``top_reg_reset``, ``ctrl_errors``
``ABORT`` during a fetch that fails its checks  Descriptors and           ``ctrl_errors``, ``top_status_priority``
                                                completions
``SQ_TAIL`` write during a descriptor fetch     Concurrent requests       ``top_sq_tail_fetch``
``CTRL.ENABLE`` cleared at a fetch              Concurrent requests       ``top_enable_fetch``
completion ring full                            Rings                     ``top_cq_full``, ``ctrl_jobs``
parity errors on reads in one clock             Error log                 ``top_parity_first_address``
marker written during an ENCODE job             Errors                    ``top_encode_marker_write``
reset during traffic                            Reset                     ``top_reset_mid``, ``ctrl_reset``, ``rx_reset``,
                                                                          ``enc_reset``, ``regfile_reset``
access or symbol just after reset               Reset                     ``top_reset_first_cycle``, ``regfile_reset``
APB access in progress when reset starts        Reset                     none, the bus must be reset with the block
unmapped address, reserved bits, partial write  Register access           ``regfile_access``, ``top_reg_reset``
==============================================  ========================  ==================================================
