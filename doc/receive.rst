Receive path
============

The receive path takes soft symbols from two demodulators, aligns and combines them, finds the frame marker and stores
each frame in one of two frame buffers for the decoder. It consists of three units. ``rsc_ingress`` handles the two
AXI4-Stream inputs and replaces erased symbols by zero. ``rsc_frame_sync`` correlates each channel on its own, corrects
its polarity and delay, combines the channels with their weights and finds the frame timing in the combined stream.
``rsc_llr_store`` holds the two frame buffers and the queue of frame records that the job engine and the decoder read.

Every stage from the ingress buffer to the frame writer advances by exactly one position per accepted symbol pair. A
stall of either stream, back-pressure from the store or a disabled receive path therefore freezes the whole path without
changing any decision, and a marker that is interrupted by a stall is found as if it had arrived without one.

Data flow
---------

A symbol pair goes through the following stages:

1. ``rsc_ingress`` takes the pair when every enabled channel presents a symbol and holds it in a two-entry buffer.
2. Each channel enters its own deskew line (``rsc_sync_deskew``) and its own correlator (``rsc_sync_corr``), which sees
   the channel's raw symbols.
3. The symbol leaves the deskew line at the channel's current delay, negated if the channel's polarity is corrected.
   ``rsc_sync_align`` sets both from the channel correlators.
4. The two aligned symbols are weighted and combined into one LLR.
5. The combined LLR enters a delay line of 96 symbols. The combined correlator reads its first 64 entries, and
   ``rsc_sync_fsm`` decides on each marker from it.
6. ``rsc_sync_writer`` takes the LLR at the end of the delay line. By then the decision about every marker ahead of it
   has been made, so it knows where each frame starts and ends. It writes the frame, negated if the frame's marker was
   inverted, and queues the frame record.
7. ``rsc_llr_store`` writes the symbol to the open frame buffer (section LLR store).

Ingress
-------

The two inputs share one ready condition. Both ``s_a_tready`` and ``s_b_tready`` are high only when every enabled channel
has ``tvalid`` high, so a pair is always taken together. A disabled channel's ready follows and its data is ignored.

The ready signals are low in any of these cases:

* ``rst_n`` is low.
* ``rx_enable`` or ``rx_slot_valid`` is low, or neither channel is enabled.
* The ingress buffer holds two pairs because the synchronizer has stopped.

The synchronizer stops while the store has no free buffer and no frame open, while the writer pads a short frame, and
for one clock while it queues a loss record. In the first cycle after reset the ready signals depend only on these
conditions, so a symbol presented in that cycle is taken when the receive path is enabled.

An erased symbol (``tuser`` set) or a symbol of a disabled channel enters the path as 0. A symbol value of -32 is kept
as it is, because the weights rule is defined on the demodulator value.

Channel alignment
-----------------

The two demodulators deliver the same symbols, but either can slip (drop or repeat symbols) or lock to the inverted
phase without the other. Each channel is therefore correlated against the marker on its own before the channels are
combined, so a slip or an inversion on one channel damages only the frame in which it happens.

Each channel has a deskew line of 103 symbols. Its output tap sits at a delay between 86 and 102 symbols (94 after reset),
so each channel can be moved 8 symbols either way and the two channels can be aligned across a skew of up to 16 symbols.

The channel correlators are used only while the synchronizer is in lock or flywheel, when the position of the next marker
is known. For each channel, the strongest correlation magnitude at or above ``thresh_channel`` within 8 symbols of the
expected marker end is taken, with its offset and sign. When both channels are enabled and both have found the marker,
the aligner acts once per frame after the later of the two windows:

* If the two offsets differ, each channel's delay is changed by its own offset, so both are aligned to the expected
  timing. When that leaves the range of a channel, both delays are moved by the same amount to bring them back into it.
  The combined stream then slips by that amount, and the synchronizer realigns to it at this marker.
* If the two offsets are equal, nothing changes. The slip is common to both channels and the synchronizer realigns to it.
* If the two channels disagree on polarity, the channel whose polarity differs from that of the current frame is
  corrected. When both are inverted the channels are left alone, and the combined stream is inverted instead.

The new delay takes effect before the first symbol of the marker leaves the deskew line, so the marker and the frame
behind it are combined from aligned channels. Which symbols of the frame before that marker use the new delay is free.
A polarity correction takes effect exactly at the first symbol of the marker, so the end of the previous frame keeps
the polarity it was sent with. The frame in which a channel slipped is combined from misaligned symbols after the slip
point and is normally lost to the decoder.

After reset both channels start at the same delay with no correction, so the demodulators must deliver aligned symbols
until the synchronizer locks.

Combining
---------

The aligned channel symbols ``a`` and ``b`` are combined into

``clip((w_A * a + w_B * b + 4) >>> 3, -31, +31)``

where ``w_A`` and ``w_B`` are the 4-bit weights in eighths (8 is 1.0) and a zero symbol from an erasure or a disabled
channel contributes 0. Polarity correction is applied to the channel symbol before weighting, at 7 bits, so -32 becomes
+32. The weights are applied as the symbols leave the deskew line. A weight change therefore reaches symbols taken about
95 pairs before it.

Frame synchronizer
------------------

Correlation
~~~~~~~~~~~

The correlation at a position is the sum of the 64 most recent values, each negated where its marker bit is 1. Marker
bit 63 is sent first and bit 0 last, and a marker bit of 0 is sent as a positive symbol. A marker at a position gives a
large positive correlation and an inverted marker a large negative one. A position is a hit when the magnitude of the
correlation reaches the threshold of the current state. The adder tree is pipelined over 3 stages.

For 163 symbol pairs after reset the correlators are not yet filled with received data, and no hit is taken.

States
~~~~~~

=============  ==================  ==============================================================================
State          Threshold           Behaviour
=============  ==================  ==============================================================================
search         ``thresh_acquire``  The first hit opens a window over it and the next 8 positions.
verify         ``thresh_acquire``  One frame has been captured from the search hit. The next marker is checked.
lock           ``thresh_track``    Every expected marker is checked in a window of 8 positions either side.
flywheel       ``thresh_track``    As lock, after one or more consecutive misses.
=============  ==================  ==============================================================================

Within a window the strongest hit is taken, and the earliest one on equal magnitudes. At the end of the window the
synchronizer decides as follows:

=======================  ==================================================================================
Outcome                  Action
=======================  ==================================================================================
search, hit              Capture the frame behind the strongest hit and go to verify.
verify to flywheel, hit  Close the current frame at the marker found, capture the frame behind it, go to lock.
verify, no hit           Close the current frame, capture nothing and go back to search.
lock, no hit             Close the current frame and, unless that miss reaches ``flywheel_max``, capture the
                         next one at the expected position with the flywheel flag set and go to flywheel.
flywheel, no hit         As lock, until the number of consecutive misses, the miss in lock included,
                         reaches ``flywheel_max``. That miss closes the current frame, queues a loss
                         record and returns to search.
=======================  ==================================================================================

``flywheel_max`` of 0 acts as 1. Search restarts immediately after a loss, so the first good marker after it is acquired
and the frame behind it is captured. A loss record reaches the decoder after the frame that precedes it. A search window
that ends before the writer has reached the loss queues its capture behind the loss, so the loss record is always
written.

Realignment
~~~~~~~~~~~

A hit at an offset ``d`` other than 0 from the expected position means that the stream slipped inside the current frame.
The current frame is closed at the marker found. If the marker came early (``d`` negative), only ``N + d`` symbols of
the frame have arrived, and the writer fills the remaining ``-d`` positions with erasures (LLR 0). If it came late, the
frame holds its first ``N`` symbols and the ``d`` symbols before the marker are dropped. The frame behind the marker is
captured from the marker's true position, so it is never lost. The closed frame carries ``d`` in its record. It is
padded to its own ``N`` and keeps its own record fields, whatever the frame behind the marker uses.

Because the decision is made 8 positions after the expected marker end and the writer runs 96 positions behind the
correlator, the decision is always known before the writer reaches the marker. The writer pads with the input stopped,
which takes ``1 - d`` clocks.

Polarity
~~~~~~~~

A frame whose marker hit is negative is captured with every LLR negated and the ``inverted`` flag set in its record. A
frame captured by the flywheel keeps the polarity of the last hit.

Frame records
~~~~~~~~~~~~~

The writer queues one record per captured frame when the frame is complete, and one per declared loss. The slot index,
its generation and ``N`` are latched when the marker that starts the frame is decided. A commit that changes ``K``,
``PERIOD`` or ``MASK`` of the slot gives it a new generation, so a DECODE job that latches the new copy completes
DESC_ERR on every frame captured before the commit. A commit of decode fields alone (``ALGORITHM``, ``SCALE``, the CRC
or the interleaver coefficients) keeps the generation, and those frames decode with the new fields.

============  =====  ===========================================================================================
Field         Bits   Meaning
============  =====  ===========================================================================================
loss          1      loss record, with no frame buffer attached
slot          2      receive slot of the frame
generation    8      commit generation of that slot
inverted      1      the frame's LLRs were negated
slip          16     signed offset of the marker that closed the frame, 0 when it was found where expected
flywheel      1      the frame was captured at the expected position without a marker
============  =====  ===========================================================================================

A frame is closed only when the marker behind it reaches the writer. The stream must therefore carry about 200 further
symbols after the start of the next marker before the last frame of a transmission is queued.

LLR store
---------

The store has two frame buffers of ``S`` banks each, behind the ``rsc_ram`` wrapper. Symbol ``i`` of a frame goes to bank
``i div W`` at symbol offset ``i mod W``, which the store counts without a divide. With one step a clock (``STEPS`` = 1)
each bank holds ``N_MAX / S`` words (8,196 on the small build) of one 6-bit LLR with its parity bit. With two steps a
clock (``STEPS`` = 2) each word holds the symbols at offsets ``2w`` and ``2w + 1`` with a parity bit each, so a bank of
the large build is 1,025 words of 14 bits in one dual-port macro and a row of flops. The synchronizer writes one symbol
per clock through port A with a lane mask, and the decoder reads through both ports.

Buffers are used in turn. One is written while the head frame's buffer is read, and no buffer is ever written and read in
the same clock. Every one of the ``N`` symbols of a frame is written before the frame is queued, including the padding of
a short frame, so a read of a frame never returns a symbol that this frame did not write.

The record queue holds up to 4 records in arrival order. A frame record owns its buffer until it is popped. A loss record
owns no buffer. When both buffers hold frames that have not been popped, no new frame can start and the input stops.

Decoder port
~~~~~~~~~~~~

The job engine and the decoder see the store through ``rsc_llr_rd_if``. The read signals come once per port, port A
(index 0) for the first step of a clock and port B (index 1) for the second.

=================  =========  =============  ===================================================================
Signal             Direction  Width          Meaning
=================  =========  =============  ===================================================================
``rec_valid``      out        1              a record is at the head of the queue
``rec``            out        29             head record (``frame_rec_t``)
``rec_pop``        in         1              one-clock pulse that drops the head record and releases its buffer
``rd_en``          in         STEPS          read the head frame at the port's ``rd_offset`` in all ``S`` banks
``rd_offset``      in         15 x STEPS     symbol offset of each port, below ``W`` of the frame
``rd_valid``       out        STEPS          read data valid, two clocks after ``rd_en`` of the same port
``rd_llr``         out        6 x S x STEPS  LLR of bank ``t`` at the port's offset, frame symbol ``t * W + offset``
``rd_parity_err``  out        STEPS          a bank returned a parity error with this port's read
``rd_err_bank``    out        3 x STEPS      lowest bank with a parity error on the port
=================  =========  =============  ===================================================================

You may read only while ``rec_valid`` is high and the head record is a frame record, and only offsets below the frame's
``W``. Reads may be issued in any order, one per port and clock, and both ports may read the same word. A parity error
is reported only for the symbol that a port read.

Configuration and events
------------------------

The register file drives ``rsc_rx_cfg_if``. Its fields are:

==================  =====  =======================================================================================
Field               Width  Use
==================  =====  =======================================================================================
``rx_enable``       1      take symbols
``ch_enable``       2      channel enables, bit 0 is channel A
``ch_weight``       2 x 4  channel weights in eighths
``rx_slot``         2      receive slot
``rx_generation``   8      commit generation of the receive slot
``rx_slot_valid``   1      the receive slot is committed and usable, symbols are taken only while it is set
``rx_n``            15     frame length ``N`` of the receive slot
``rx_w``            15     bank length ``W = N / S``
``marker``          64     frame marker, bit 63 sent first
``thresh_acquire``  12     combined threshold in search and verify
``thresh_track``    12     combined threshold in lock and flywheel
``thresh_channel``  12     threshold of each channel correlator
``flywheel_max``    4      consecutive misses that declare loss
==================  =====  =======================================================================================

The receive path reports its state and one-clock event pulses back through the same interface:

=================  =================================================================================
Output             Meaning
=================  =================================================================================
``sync_state``     0 search, 1 verify, 2 lock, 3 flywheel
``ev_frame``       a frame record was queued
``ev_flywheel``    a frame was captured without its marker
``ev_slip``        the synchronizer realigned to a marker at a non-zero offset
``ev_loss``        loss was declared
``ev_inverted``    a frame was captured inverted
``ev_deskew``      an aligner action changed a channel's delay or polarity
``ev_overflow``    a stop of the receive path started while ``rx_enable`` is 1 (both frame buffers taken
                   with no frame open, the padding of a short frame, a loss record), whether or not a
                   symbol waits
=================  =================================================================================

Limits
------

The channel windows for the next marker open about 100 positions before it, after the previous marker has been decided.
This needs ``N`` of at least 66, which every legal slot meets.

Verification
------------

The testbench in ``dv/rx`` drives both channels from streams made by ``dv/rx/gen_frames.py``. The script builds frames
of a marker and random code bits, maps them to BPSK, adds noise and quantises with the reference model's channel
functions, then applies the case's erasures, gaps, stalls, slips, inversions and missing markers. It computes the
expected record sequence and the LLR contents of every frame from the rules of this document, independently of the RTL.
A consumer model reads every frame through the decoder port and compares it with the expected contents. The bound
checkers ``rsc_ingress_chk``, ``rsc_frame_sync_chk`` and ``rsc_llr_store_chk`` check the stream rules, the pair
buffer, the event queue and record queue limits, frame lengths, deskew limits and buffer ownership in every test.
``rsc_frame_sync_chk`` also keeps its own queue of the synchronizer's decisions. The writer must hold every decided event
until it reaches that event's marker, and every record must arrive in decision order with the flags, slot, generation
and ``N`` of the decision that started its frame.

All cases use ``K = 64`` at rate 1/2 (``N = 136``), except ``rx_clean`` with ``K = 512`` (``N = 1,032``) and the two
slot change cases, whose slots have ``K`` of 288, 300 and 276 (``N`` of 584, 608 and 560).

========================  ====================================================================================
Test                      Case
========================  ====================================================================================
``rx_clean``              clean acquisition and lock, 2 % erasures
``rx_weights``            weights 13 and 6, saturating symbols, 5 % erasures
``rx_single``             channel B disabled, its source idle at random and sending garbage
``rx_inverted``           both channels inverted from the start
``rx_stall``              random gaps on each channel, long stalls (two inside markers), receive path and slot
                          disabled for 40 clocks four times
``rx_slip_both``          slips of -3, +5, -7 and +1 symbols on both channels
``rx_slip_one``           slips of -4, +6, +2, -7 and -8 symbols on one channel at a time
``rx_invert_one``         channel B inverted in the middle of a frame
``rx_loss``               one missing marker bridged by the flywheel, then three missing markers, loss and
                          reacquisition
``rx_backpressure``       slow consumer, the store holds the input back
``rx_swap``               consumer timing that leaves markers waiting for a free buffer
``rx_reset``              reset in mid-stream, with a symbol taken in the first cycle after reset
``rx_early_flywheel``     flywheel frames after one and two misses closed by early markers (-5, -8, -1)
``rx_early_invert``       short frames (-5, -3, -6, -2) closed by a marker of the other polarity, one of them
                          a flywheel frame
``rx_slot_change_long``   receive slot changed mid-frame to a slot of longer ``N`` (584 to 608), that frame 3
                          symbols short
``rx_slot_change_short``  as ``rx_slot_change_long``, to a slot of shorter ``N`` (584 to 560)
``rx_late_loss``          ``flywheel_max`` 1, markers late by 9, 12, 16, 20 and 21 symbols, each giving loss
                          and reacquisition at the late marker
``rx_slip_loss``          ``flywheel_max`` 3, slips of 9, 12, 16, 20 and 21 symbols either way, each giving
                          two flywheel frames, loss and reacquisition
``rx_fsm_commit``         the state machine alone on driven correlation, ``N`` changed from three steps before
                          to three after a marker decision, with and without gaps, and slips of -3 and +5
``sync_slip``             1,000 trials of a slip of 1 to 7 symbols inside a frame, on both channels or on one
========================  ====================================================================================

A ``sync_slip`` trial passes when the frames before and after the damaged one are both received intact, the latter
without the flywheel flag, and no loss is declared. The test fails below 99 %. Every trial runs at rate 1/2 with 6-bit
symbols (``q_scale`` 8) at an Eb/N0 of 2.02 dB, the point at which the fixed-point model's BER is 1e-4 (``make model``).
The value is set by ``SLIP_EBN0_DB`` in ``dv/rx/gen_frames.py``, and no make variable changes it.

Each row of the results table is a run of ``make test`` with the build and seeds given (``BUILD=small SEED=2`` and so
on). The recovery row adds ``TEST=sync_slip``.

=======================================  ============================  ===========================
Run                                      Seeds                         Result
=======================================  ============================  ===========================
all tests, small and large build         1                             pass
all tests except ``sync_slip``, small    2 to 7                        pass
all tests except ``sync_slip``, large    2 and 3                       pass
``sync_slip``, small                     1 to 4 and 11                 1,000 of 1,000 (100.00 %)
=======================================  ============================  ===========================

You run the recovery measurement with ``make test BUILD=small TEST=sync_slip SEED=11``. It takes a few minutes, most
of it compiling.
