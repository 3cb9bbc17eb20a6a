Decoding algorithm
==================

The code, the encoder and the decoder of roller-sccc are defined here to the bit. The reference model and the RTL are
both written from this definition, and a test compares them value by value, so every rounding, saturation and tie is
given. Names in ``monospace`` are register fields or signals of the Interface specification.

Conventions
-----------

An LLR is a two's complement integer. A positive value favours bit 0, a negative value favours bit 1, and zero carries no
information (an erasure). The hard decision of an LLR ``L`` is 1 when ``L < 0`` and 0 otherwise. Modulation maps bit 0 to
+1 and bit 1 to -1.

The widths and ranges of the decoder's quantities are given in the table below. Channel LLRs and extrinsic values are
clipped to their range, so -32 never appears inside the decoder. Reliabilities saturate, and path metrics are unsigned.
In the formulas, ``clip(x, a, b)`` limits ``x`` to ``[a, b]``, ``>>>`` is an arithmetic (flooring) right shift, and
``sat63(x)`` is ``min(x, 63)``.

===================  ======  =======================================================
Quantity             Width   Range
===================  ======  =======================================================
channel LLR, prior   6       -31 to +31
extrinsic            6       -31 to +31
reliability R        6       0 to 63
path metric (B)      8       0 to 255
branch cost          6       0 to 62
exchange depth T     --      32 steps
===================  ======  =======================================================

Trellis definition
------------------

You load each code as an edge table with ``2M`` rows, where ``M = 2^nu`` is the number of states and ``nu`` is 1
to 4. Row ``e`` holds the start state ``qS``, the end state ``qE``, the input bit ``m`` and the code bits ``c``. For the
outer code ``c[1]`` is the first code bit ``y0`` and ``c[0]`` the second code bit ``y1``. The inner code has one output
bit, held in ``c[0]``, and ``c[1]`` must be 0. State 0 is the start state of both codes.

Renumbering
~~~~~~~~~~~

The decoder is wired for the shift-register numbering, in which an edge from ``p`` into ``q`` always satisfies
``q = ((p << 1) | s) mod M`` and ``s = q & 1`` is the shifted-in bit. The table commit converts any table whose state graph
has this shape into that numbering, so you can load tables exported with the newest bit at the MSB, and transposed
realisations. The commit takes these steps.

1. The table is valid only if every state index is below ``M``, every state has exactly two outgoing and two incoming
   edges, the two edges leaving a state carry different ``m``, and an edge leads from state 0 to state 0.
2. ``dist(q)`` is the length of the shortest path from ``q`` to state 0. A state that cannot reach state 0 in ``nu``
   steps makes the table invalid. The class of a state is ``cls(q) = 1`` when ``dist(q) = nu`` and 0 otherwise.
3. New numbers are assigned from state 0 outwards. State 0 gets ``new(0) = 0``, and for an edge ``a -> b`` whose start
   already has a number, ``new(b) = ((new(a) << 1) | cls(b)) mod M``.
4. The table is valid only if every state received a number, the numbers are a permutation of ``0 .. M-1``, and every edge
   satisfies ``new(qE) = ((new(qS) << 1) | cls(qE)) mod M``.

In the new numbering, state ``q`` has the two predecessors ``p_j = (q >> 1) | (j << (nu - 1))`` for ``j = 0, 1``. The
commit stores, for each ``q`` and ``j``, the input bit ``lab_m[q][j]`` and code bits ``lab_c[q][j]`` of the edge
``p_j -> q``, and ``tie_pred1[q]``, which is 1 when the edge from ``p_1`` has the lower row index in the original table.
A code with fewer states than the other code of the same job keeps its own ``nu`` and is not padded.

The graph of every binary convolutional code in minimal form, feedforward or recursive, has this shape, so every code of
the family is accepted. A table that fails a check is marked invalid, and a job that needs it completes with DESC_ERR.

Inner table classes
~~~~~~~~~~~~~~~~~~~

A rate-1 inner code maps input sequences one to one onto output sequences from every start state, so the channel alone
says nothing about the state at the start of a segment. A feedback code ``1/g(D)`` is the exception, because its
output is the bit shifted into the register and the last ``nu`` outputs give the state. Any other numerator needs the
schedule of section First inner half of a general code, which relies on the code being linear. The commit of an inner
table therefore puts the renumbered table in one of three classes.

For an edge ``p -> q`` with input ``m`` and output ``c = lab_c[q][j][0]``, write ``s = q & 1`` for the bit it shifts
into the register, and write ``par(x)`` for the exclusive or of the bits of ``x``. The classes are decided in this order:

1. Not recursive. When ``s = m`` on every edge the table is invalid. This covers every feedforward rate-1 table in
   minimal form.
2. Feedback. When ``c = s`` on every edge the table is a feedback code. A feedback table is not checked for linearity.
3. General. When there are ``nu``-bit masks ``a`` and ``b`` such that every edge satisfies ``s = par(a & p) ^ m`` and
   ``c = par(b & p) ^ m``, and the impulse response never ends, the table is a general code. The masks are those of
   the edges with input 0 leaving the states ``2^k``, and the commit checks all ``2M`` edges against them.
4. Anything else is invalid. This covers a feedforward code written with feedback, such as ``(1 + D)/(1 + D)`` with
   ``nu = 1`` or ``(1 + D^2)/(1 + D)`` with ``nu = 2``, a table that is not linear over GF(2) in the state bits and the
   input, one whose edge ``0 -> 0`` carries ``m = 1`` or ``c = 1``, and one whose two edges leaving a state carry the
   same output bit.

The impulse response is the sequence of outputs of the walk that leaves state 0 on the edge with input 1 (step 0) and
then follows the edges with input 0 for steps 1 to ``2M - 1``. It never ends if and only if an output of steps ``M`` to
``2M - 1`` is 1. By step ``M`` the walk has entered the cycle that it then repeats, and the cycle is at most ``M`` steps
long, so these steps hold a whole period of the outputs that follow. A non-minimal form of a feedback code, such as
``(1 + D)/(1 + D^2)``, which is ``1/(1 + D)`` written with ``nu = 2``, therefore passes rule 3 and is decoded as a
general code.

An invalid class clears ``valid`` like any other failed check. The class is a function of ``lab_m`` and ``lab_c``, so
the packed ``rsc_pkg::trellis_t`` has no field for it. The outer table is not classified.

In a general code exactly one of the two edges leaving a state ``y`` has output 0. It is the zero-output edge of
``y``, with input ``zin(y) = par(b & y)`` and end state ``zstep(y) = ((y << 1) | par((a ^ b) & y)) mod M``. From a
state ``x``, the zero-output walk takes the zero-output edge at every step. Its input sequence ``z_x(0), z_x(1), ..``
drives the encoder with an all-zero output. Both maps are linear in ``y``. ``Phi_W(x)`` is the state that the walk
reaches after ``W`` steps, and ``Phi_W(x ^ y) = Phi_W(x) ^ Phi_W(y)``, so ``Phi_W`` is fixed by its values at the
``nu`` states ``2^k``. A linear feedback code has ``a = b``, and its walk reaches state 0 within ``nu`` steps.

Encoder
-------

Information block
~~~~~~~~~~~~~~~~~

A block holds ``K`` information bits ``u[0] .. u[K-1]``. The first ``K - L`` are data bits read from memory (bit ``i`` is
bit ``i mod 64`` of 64-bit word ``i div 64``). The last ``L`` are the CRC. ``L`` is 16, 24 or 32, or 0 for a slot
without CRC.

CRC
~~~

The CRC register ``r`` has ``L`` bits and starts at all ones. The polynomial ``g`` is given without its ``x^L`` term. For
each data bit ``b``, in order from ``u[0]``::

    fb = b ^ r[L-1]
    r  = ((r << 1) & (2^L - 1)) ^ (fb ? g : 0)

There is no final inversion. The CRC bits follow the data most significant bit first: ``u[K-L+i] = r[L-1-i]``. A block
passes the check when running the same register over all ``K`` bits, CRC included, ends at zero. The non-zero start value
makes a block of all-zero decisions fail, so a frame of erasures can never pass.

Outer code and tail
~~~~~~~~~~~~~~~~~~~

The outer encoder starts in state 0 and takes ``K + 4`` steps. For step ``s < K`` it follows the edge leaving the current
state whose input bit equals ``u[s]`` and emits that edge's ``y0 = c[1]`` and ``y1 = c[0]``. The last four steps are the
tail. In the shift-register numbering every tail step takes the edge with ``s = 0`` (end state ``(q << 1) mod M``), so a
code with ``nu`` memory cells is in state 0 after ``nu`` tail steps and stays there. The tail is four steps for every
``nu``.

Puncturing
~~~~~~~~~~

The slot's puncture pattern has period ``P`` (1 to 8 steps) and a keep mask of ``2P`` bits. Step ``s`` keeps ``y0`` when
mask bit ``2 (s mod P)`` is set and keeps ``y1`` when mask bit ``2 (s mod P) + 1`` is set. Every step keeps at least one
bit. The kept bits of all ``K + 4`` steps, in step order and ``y0`` before ``y1``, form the punctured sequence
``v[0] .. v[N-1]``. The mask position of a kept bit is called its phase, ``2 (s mod P) + b`` for bit ``yb`` of step ``s``.

For a step ``s`` the first and last kept indices are written ``f(s)`` and ``l(s)``. They are equal when the step keeps one
bit.

Interleaver and inner code
~~~~~~~~~~~~~~~~~~~~~~~~~~

The interleaver is ``pi(i) = (f1 i + f2 i^2) mod N``. The inner encoder starts in state 0 and takes ``N`` steps. Its input
at step ``i`` is ``x[i] = v[pi(i)]``, and it emits the output bit ``z[i] = c[0]`` of the edge it follows. The inner code is
left open at the end.

The inner table must be of the feedback or the general class (section Inner table classes). The class selects the
schedule of the first inner half (section Decode schedule).

Frame
~~~~~

A transmitted frame is the 64-bit marker, bit 63 first, followed by ``z[0] .. z[N-1]``. The encoder streams one bit per
beat and marks ``z[N-1]`` with ``tlast``.

SISO engine
-----------

An engine processes one trellis step per clock for either code. Its inputs per step are two LLRs, ``a`` and ``b``:

=====  ==============================  ==============================
Code   ``a``                           ``b``
=====  ==============================  ==============================
inner  prior of the input bit ``m``    channel LLR of the output ``c[0]``
outer  prior of ``y0`` (``c[1]``)      prior of ``y1`` (``c[0]``)
=====  ==============================  ==============================

Branch cost
~~~~~~~~~~~

The cost of a label bit ``x`` against an LLR ``L`` is ``|L|`` when the bit disagrees with the sign of ``L`` and 0
otherwise::

    cost(x, L) = (x == 0) ? max(-L, 0) : max(L, 0)

The branch cost of the edge ``p_j -> q`` is::

    inner:  g_j(q) = cost(lab_m[q][j], a) + cost(lab_c[q][j][0], b)
    outer:  g_j(q) = cost(lab_c[q][j][1], a) + cost(lab_c[q][j][0], b)

A branch cost is at most 62.

Add, compare, select
~~~~~~~~~~~~~~~~~~~~

Let ``pm[q]`` be the stored metrics before the step and ``mu = min over q < M of pm[q]``. States at and above ``M``
take no part in any step. For every state ``q``::

    cand_j = min(pm[p_j] + g_j(q), 255)              for j = 0, 1
    win    = (cand_1 < cand_0) ? 1 : (cand_0 < cand_1) ? 0 : tie_pred1[q]
    delta  = |cand_0 - cand_1|
    pm'[q] = cand_win - mu

On equal candidates the edge with the lower row index in the firmware's table wins. Because ``mu`` is the minimum of the
metrics the step reads, it is computed beside the add and compare. After the first ``max(nu, 2)`` steps every stored
metric lies in ``[0, 62 max(nu, 2)]``, which is at most 248. From then on the saturation at 255 never acts on a
surviving candidate, and the subtraction never changes a difference between two metrics. A losing candidate can still
saturate, and ``delta`` is then taken from the saturated value.

At the first step of a window the metrics are initialised before the step is applied. A window with a known start state
uses ``pm[0] = 0`` and ``pm[q] = 255`` for every other state. A window with an unknown start uses ``pm[q] = 0`` for all
states.

Register exchange
~~~~~~~~~~~~~~~~~

Every state ``q`` keeps ``T = 32`` stages of hard decisions for the input bit and both code bits (``hm``, ``hc1``,
``hc0``) and ``T`` stages of reliabilities for up to two bits (``R1``, ``R0``). Stage 0 is the newest. For the inner code
the reliability bit is the input bit ``m``, held in ``R0`` with ``R1`` unused. For the outer code the reliability bits
are ``y0`` in ``R1`` and ``y1`` in ``R0``. The contents of the exchange at the first step of a window are left
undefined, because a stage that holds a step from before the window is never delivered and never feeds a stage that is.

The hard-decision bit that goes with a reliability bit is ``hm`` for the inner ``R0``, ``hc1`` for the outer ``R1`` and
``hc0`` for the outer ``R0``.

With ``sp = p_win`` the survivor predecessor and ``cp = p_(1-win)`` the competitor predecessor, a step updates every
state at once from the contents before the step. For each hard-decision bit ``h``::

    h'[q][0] = label bit of the edge p_win -> q
    h'[q][k] = h[sp][k-1]                                   for k = 1 .. T-1

For each reliability bit, with ``us`` and ``uc`` its survivor and competitor decisions and ``Rs`` and ``Rc`` their
reliabilities::

    stage 0:       us = label bit of edge p_win -> q,   uc = label bit of edge p_(1-win) -> q,   Rs = Rc = 63
    stage k >= 1:  us = h[sp][k-1],  uc = h[cp][k-1],  Rs = R[sp][k-1],  Rc = R[cp][k-1]

    d = sat63(delta)
    us != uc :  R'[q][k] = min(Rs, d)                              both rules
    us == uc :  R'[q][k] = Rs                                      Hagenauer
                R'[q][k] = min(Rs, sat63(d + Rc))                  Battail

Output calculator
~~~~~~~~~~~~~~~~~

After each step the engine reads stage ``T - 1`` of one state, which holds the decision for the step ``T - 1`` steps
earlier. The state read is ``b``, the state with the smallest metric after the step. Among equal metrics the lowest index
wins. For each reliability bit, with ``u`` its hard decision, ``R`` its reliability and ``A`` the prior that the step
had on that bit (``a`` or ``b`` above)::

    soft = (u == 0) ? R : -R
    ext  = clip(((soft - A) * scale + 8) >>> 4, -31, 31)

``scale`` is the slot's scale in sixteenths, 0 to 16. The hard decisions delivered with a step are ``hm``, ``hc1`` and
``hc0`` of the same stage. The inner code has one reliability bit, so its second extrinsic output ``ext_b`` is always 0.

End of a trellis
~~~~~~~~~~~~~~~~

The last step of the trellis (the last outer step ``K + 3``, or the last inner position ``N - 1``) is flagged. At that
step ``b`` is state 0 for the terminated outer code and the state with the smallest metric for the open inner code (the
lowest index on a tie). The engine then delivers the remaining stages ``T - 2`` down to 0 of that same state, one per
clock, over ``T - 1`` flush steps, so every step of the window is delivered. Stages that hold no step of the window (a
window shorter than ``T``) are not delivered.

A step that arrives before the flush is complete ends it. The decode schedule never does this.

A window that ends before the trellis end is not flushed. Its last ``T - 1`` steps are never delivered, and the schedule
below places them outside the engine's own positions.

Max-log-MAP engine
------------------

Every lane also holds a max-log-MAP engine. The slot's ``ALGORITHM`` field selects the engine of a job (Interface
specification, section Configuration slots), and the job latches it with the rest of its slot. The max-log-MAP engine
takes the same step inputs ``a`` and ``b`` as the SOVA engine, works in the same cost domain and delivers the same
outputs (``hm``, ``hc1``, ``hc0``, ``ext_a``, ``ext_b`` and the tag) in step order. The decode schedule, the windows of
every half and the first inner half of a general code are the same for both engines. The linearity that the first inner
half of a general code relies on holds for max-log-MAP as for SOVA, so that half keeps its decode from state 0, its
boundary chain and its correction pass.

Streams and windows
~~~~~~~~~~~~~~~~~~~

A stream is the sequence of steps that the schedule gives one engine in one half, from the step marked ``first`` to the
step marked ``end``, ``n`` steps in all, numbered ``s = 0 .. n - 1``. The first step can carry a known start state (state
0). The last step can be the last step of the trellis, flagged ``last``. A stream is terminated when its last step is the
last step of the outer trellis, and open otherwise (the inner trellis, or a stream that ends before the trellis end).

The stream is cut into windows of ``L = 32`` steps counted from step 0. Window ``w`` holds steps ``wL`` to
``min(wL + L, n) - 1``, and there are ``Z = ceil(n / L)`` windows, the last of ``r = n - (Z - 1) L`` steps (1 to 32).

Branch cost
~~~~~~~~~~~

The edges are those of the SOVA engine, the edge ``(q, j)`` leading from ``p_j(q) = (q >> 1) | (j << (nu - 1))`` into
``q``, and the branch cost ``g_s(q, j)`` of step ``s`` is the cost of section Branch cost. The successors of a state
``p`` are ``q_i = ((p << 1) | i) mod M`` for ``i = 0, 1``, and the edge ``p -> q_i`` is the edge ``(q_i, p >> (nu - 1))``.

Recursions
~~~~~~~~~~

The forward metrics ``alpha_s[q]`` hold the metric of each state before step ``s``. At the start of the stream
``alpha_0[0] = 0`` and ``alpha_0[q] = 255`` for ``q > 0`` when the start state is known, and ``alpha_0[q] = 0`` for every
``q`` otherwise. Each step applies the add, compare and select of section Add, compare, select without its decisions::

    mu            = min over q < M of alpha_s[q]
    cand_j        = min(alpha_s[p_j(q)] + g_s(q, j), 255)          for j = 0, 1
    alpha_s+1[q]  = min(cand_0, cand_1) - mu

The forward recursion runs across the whole stream and does not restart at a window boundary.

The backward metrics ``beta_s[p]`` hold the metric of each state after step ``s - 1``, that is before step ``s`` seen
from the end. A backward step from ``beta_s+1`` to ``beta_s`` is::

    mu'        = min over q < M of beta_s+1[q]
    cand_i     = min(beta_s+1[q_i] + g_s(q_i, p >> (nu - 1)), 255)  for i = 0, 1
    beta_s[p]  = min(cand_0, cand_1) - mu'

The backward recursion of a window starts at the window's end, ``e = min(wL + L, n)``, from these metrics:

* The last window (``w = Z - 1``) starts from the end rule at ``e = n``.
* Every other window starts from the metrics of an acquisition. The acquisition starts at the end of window ``w + 1``
  and runs backward steps over window ``w + 1`` down to step ``(w + 1) L``. It starts from the end rule when window
  ``w + 1`` is the last window, so where at most ``L`` steps follow a window the acquisition starts at the stream's end.
  It starts from equal metrics (every ``beta`` 0) otherwise.

The end rule gives ``beta_n[0] = 0`` and ``beta_n[q] = 255`` for ``q > 0`` for a terminated stream, and
``beta_n[q] = 0`` for every ``q`` for an open stream. The acquisition's metrics are discarded after it has delivered the
start of window ``w``, and its steps produce no output.

Normalization follows the proof of section Add, compare, select for both directions: after ``max(nu, 2)`` steps from a
start every stored metric lies in ``[0, 248]``, the saturation at 255 never acts on a surviving candidate and the
subtraction never changes a difference between two metrics.

Unreachable states
~~~~~~~~~~~~~~~~~~

A state that no path reaches from a known start, or from which no path reaches the terminated end, keeps a saturated
metric of about 255, which is no infinity in a sum of three terms. Such states are flagged and their edges take no part
in the minima below. With a known start state, ``alpha_s[q]`` is flagged when ``s < nu`` and ``q >= 2^s``. In a
terminated stream, ``beta_s[p]`` is flagged when ``m = n - s < nu`` and ``p mod 2^(nu - m)`` is not 0. Nothing is
flagged in a stream without a known start or a terminated end. The flags depend on the position in the stream only,
because the shift-register numbering fixes the state graph.

A-posteriori LLRs
~~~~~~~~~~~~~~~~~

For step ``s`` every edge ``e = (q, j)`` with ``p = p_j(q)`` has the sum::

    sum(e) = alpha_s[p] + g_s(q, j) + beta_s+1[q]              (10 bits, at most 572)

An edge is counted when neither ``alpha_s[p]`` nor ``beta_s+1[q]`` is flagged. For each of the three label bits ``x`` of
the edge (``m = lab_m[q][j]``, ``c1 = lab_c[q][j][1]`` and ``c0 = lab_c[q][j][0]``)::

    min0(x) = min of sum(e) over every counted edge whose bit x is 0, or 1023 if there is none
    min1(x) = min of sum(e) over every counted edge whose bit x is 1, or 1023 if there is none
    llr(x)  = min1(x) - min0(x)                                (11 bits, signed)

All ``2M`` edges take part in each minimum, with a mask per bit value from the committed table, because an output bit
that depends only on the state splits the edges by state pairs and not one edge per state. The hard decision of bit
``x`` is 1 when ``llr(x) < 0`` and 0 otherwise, so a zero difference decides 0. The hard decisions delivered with a step
are those of ``m``, ``c1`` and ``c0`` (``hm``, ``hc1``, ``hc0``).

The extrinsic outputs follow the output calculator, with the LLR in place of the signed reliability and without a
clip of the LLR. With ``A`` the prior that the step had on the bit::

    ext = clip(((llr - A) * scale + 8) >>> 4, -31, 31)

For the inner code ``ext_a`` is the extrinsic of ``m`` against ``a`` and ``ext_b`` is 0. For the outer code ``ext_a`` is
the extrinsic of ``c1`` (``y0``) against ``a`` and ``ext_b`` that of ``c0`` (``y1``) against ``b``.

Timing
~~~~~~

The engine advances on steps and on drain clocks. A clock without a step before the stream's end (a bubble of the outer
half) stops every recursion, so bubbles never break a window. After the step marked ``end`` the engine counts its own
drain clocks, one per clock, and ignores the schedule's ``flush`` clocks, which only the SOVA engine takes.

Counting advances from the first step of the stream as ``c = 0, 1, ..``, window ``w`` is written to one of four window
banks in advances ``wL`` to ``wL + L - 1``, and in the period of advances ``PL`` to ``PL + L - 1`` the engine
writes window ``P``, runs the acquisition over window ``P - 1``, the forward recursion over window ``P - 2`` and the
backward recursion over window ``P - 3``, and delivers window ``P - 4`` in step order. Two recursions take turns with
the acquisition and the backward recursion. The one that acquires window ``P - 1`` in period ``P`` runs the backward
recursion over window ``P - 2`` in period ``P + 1`` and starts it from its own metrics, while the other one acquires
window ``P``. Backward passes over the short last window wait out the empty part of their period first. The result of
step ``s`` therefore leaves ``4L`` advances after the step, plus the engine's fixed pipeline, so the engine runs
``4L = 128`` drain clocks plus its pipeline after the stream's last step. It reports itself busy until it has
delivered step ``n - 1``. The fixed pipeline of
``rsc_map_engine`` is 9 clocks, so a step's result leaves ``4L`` advances plus 9 clocks after the step, and step
``n - 1`` leaves 137 clocks after the step marked ``end`` (128 drain clocks and the pipeline), with ``busy`` high from
the clock after the first step to the clock of that last result.

A step marked ``first`` starts a new stream and drops any result of an earlier stream that was not yet delivered, and a
kill from the decoder drops them at once. Either way nothing of the earlier stream leaves the engine afterwards.

At two steps a clock the engine advances once per group of two consecutive steps of the stream and, after the step
marked ``end``, once per clock. A group advances with its second step, or with its only step when that is the end step
and the clock's second slot is free, otherwise in the next clock. A window is then 16 advances, so the result of a
group leaves ``4L / 2 = 64`` advances after the group's own advance plus the same 9 clocks. Every result leaves in the
slot of its step. A group of a stream that began on the second step of a clock spans two clocks, so its first result
leaves at once and its second one clock later. In every other stream each result waits one clock. In a stream without
bubbles each result therefore leaves 74 clocks after its step, and the last result leaves 73 to 75 clocks after the
step marked ``end``, depending on the slot of that step and on where its group ends.

Floating-point mode
~~~~~~~~~~~~~~~~~~~

In the model's floating-point mode the recursions, sums and LLRs are real numbers without saturation, the start and end
metrics of a known state are 0 and ``10^5``, the minimum over an empty set is ``10^6``, and the extrinsic is
``(llr - A) * scale / 16`` without rounding or clipping. Flags, windows and acquisitions are those of the fixed-point
engine.

Two steps a clock
-----------------

The engines of a build with ``STEPS`` = 2 (field ``ID.STEPS``) take up to two trellis steps per clock. Their results are
those of the one-step definition above, value for value. Every metric, decision, difference, reliability, LLR and
extrinsic equals what two one-step steps give, so the model has no two-step mode and its vectors serve both builds.

Steps of a clock
~~~~~~~~~~~~~~~~

A clock carries a first step, a second step or both, each with its own valid. Two steps of one clock are consecutive
steps of one stream, and the first precedes the second. A clock with a single step applies the one-step definition to
it. Single steps come where a lane's stream starts or ends on the second step of the clock grid that all lanes share
(at K = 64 on the large build W = 17, so lane 0 starts at ``j = 0`` and lane 1 at ``j = -17``), in a stream of odd
length, at a bank crossing of the outer reader and at a bubble of an outer gearbox. A flush clock of the SOVA engine
delivers up to two of the ``T - 1`` flush steps of section End of a trellis.

Add, compare, select over two steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let ``pm`` be the metrics before the pair and ``mu`` their minimum. The state ``q`` after the pair has the two middle
states ``r_i = p_i(q)``, and each middle state has the predecessors ``p_j(r_i)``. With ``g`` the first step's branch
costs and ``g'`` the second step's, the four candidates of ``q`` are::

    c(i, j)  = min(pm[p_j(r_i)] + g_j(r_i), 255)                 first-step candidate of r_i
    x(i, j)  = min(c(i, j) - mu + g'_i(q), 255)                 two-step candidate of q

The clip at 255 and the subtraction of ``mu`` are monotone, so the smallest ``x(i, j)`` over ``j`` is the one-step
candidate ``cand_i`` of ``q`` at the second step, and the metric, decision and difference of ``q`` follow from
``cand_0`` and ``cand_1`` as in section Add, compare, select. The first step's minimum ``mu`` is subtracted before the
second step's clip, as the one-step definition does. A common offset is not enough: from a known start with ``nu`` =
4, a best path of 10 after the first step and 20 after the second, a survivor of 196 against a clipped 255 gives a
difference of 59 (reliability 59) when nothing is subtracted, but 79 (reliability 63) in the one-step base. The second
step's minimum ``mu'`` is the minimum of the metrics after the first step::

    mu' = min over p < M of min(pm[p] + h(p), 255) - mu

where ``h(p)`` is the smaller cost of the two edges that leave ``p``, so it is found from the metrics before the pair,
beside the compare. The stored metric of ``q`` is ``cand_win - mu'``.

The decision of ``q`` at the second step is taken between ``cand_0`` and ``cand_1`` with ``tie_pred1[q]``, and the
decision of each middle state at the first step is taken between its own ``c(i, 0)`` and ``c(i, 1)`` with its own
``tie_pred1``. This is the tie order of two one-step compares: the lower edge index of the second step wins, then
that of the first. A middle state's decision is not taken from the four candidates of ``q``, because two of them can
both clip to 255 where its one-step candidates differ.

The register exchange and the output calculator need the first step's results for every state: its decisions,
differences and the smallest-metric state after it (lowest index on a tie). They are computed beside the two-step
compare from the same metrics. The exchange applies the first step's update and then the second step's, each with
the slot's rule, and the output of the first step is read from the exchange as it stands after the first update, at
the first step's smallest-metric state.

Max-log-MAP recursions over two steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each recursion of the max-log-MAP engine applies the same two-step compare without decisions, forward over ``alpha``
and backward over ``beta``. The LLR stage needs the metrics at the step between the two of a pair (``alpha`` after the
first step, ``beta`` before the second), which are formed by one one-step recursion step from the stored metrics.
Windows keep ``L = 32`` steps counted from the stream's first step, so a clock's pair can straddle a window boundary
and each step is placed by its own index within the window. The flags of section Unreachable states depend on the
position of each step in the stream, as at one step a clock.

Decode schedule
---------------

One iteration is an inner half followed by an outer half. Both halves use all ``S`` engines, and engine ``t`` owns
segment ``t`` of length ``W = N / S``. A job whose ``N`` is not a multiple of ``S`` is refused. Two extrinsic arrays keep
the halves apart. The inner half reads ``E_o2i`` and writes ``E_i2o``, and the outer half does the reverse. Both are
indexed by the punctured index ``n`` of ``v[n]``, which is offset ``n mod W`` of bank ``n div W``. In the first inner
half of a job every prior is 0.

Every inner half of a feedback code, and every inner half after the first of a general code, follows section Inner
half. The first inner half of a general code follows section First inner half of a general code instead.

Inner half
~~~~~~~~~~

Engine ``t`` owns positions ``tW .. tW + W - 1`` and runs the window of positions::

    first = max(tW - 32, 0)
    last  = min(tW + W + 31, N - 1)

The window has a known start state when ``first = 0`` and is flushed with the best end state when ``last = N - 1``. At
position ``i`` the engine takes ``a = E_o2i[pi(i)]`` and ``b`` the stored channel LLR of symbol ``i``. For every owned
position it writes ``E_i2o[pi(i)]`` with the extrinsic of the input bit, and it reports the hard decision of the output
bit for the corrected-bits count.

First inner half of a general code
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With every prior 0 the window of a general code cannot tell its start state, but the code is linear. The paths from a
state ``x`` are the paths from state 0 with the input bit of step ``k`` inverted where ``z_x(k) = 1``, and they carry
the same output bits. A window decoded from state 0 therefore has the metrics and reliabilities of a window decoded
from its true start state ``x``, the same output decisions, and input decisions and extrinsics of the opposite sign
wherever ``z_x(k) = 1``. The half decodes every segment from state 0, finds the true boundary states afterwards and
corrects the signs in a pass over the segment.

1. Engine ``t`` runs the window of positions ``tW .. last`` with ``last = min(tW + W + 31, N - 1)`` and a known start
   state 0, for every ``t``. There is no warm-up, and every lane starts at local offset 0 when the half starts. The
   window is flushed with the best end state when ``last = N - 1``, as in section Inner half. Every prior is 0, and
   ``b`` is the stored channel LLR of symbol ``i``.
2. For every owned position ``i = tW + j`` the engine writes the extrinsic of the input bit to ``E_o2i[i]`` (bank ``t``,
   offset ``j``) and not to ``E_i2o``. ``E_o2i`` is free in this half because its priors are forced to 0, and the outer
   half of the iteration writes every entry again.
3. Every lane runs the encoder from state 0 over the hard input decisions ``hm`` of its own positions ``tW`` to
   ``tW + W - 1`` in order, taking at each position the edge that leaves the current state with the decided input.
   ``e_t`` is the state it ends in. The decisions are those of the window, before any correction.
4. After the last owned position of every lane is delivered, the boundary states follow from the chain ``x_0 = 0``
   and ``x_t = e_(t-1) ^ Phi_W(x_(t-1))`` for ``t = 1 .. S - 1``, where ``^`` is the exclusive or of the state numbers.
   ``e_(S-1)`` is not used. The decoder computes ``Phi_W`` during the half from the job's own inner trellis and
   ``W`` (for example by walking the ``nu`` states ``2^k`` along zero-output edges for ``W`` steps), so a table or
   slot commit before the job can never leave a stale map.
5. The correction pass runs the lanes in lockstep over ``j = 0 .. W - 1``. Lane ``t`` walks from ``x_t`` along
   zero-output edges, reads ``E_o2i[tW + j]``, negates it when ``z_(x_t)(j) = 1`` and writes the result to
   ``E_i2o[pi(tW + j)]``, through the same interleaver generator and crossbar as the inner half. Extrinsics lie in
   -31 to +31, so the negation never overflows. Lane 0 copies, because ``x_0 = 0``.

The half ends when the pass has written every entry of ``E_i2o``, and the outer half follows as usual. The output
decisions need no correction, so ``corrected_bits`` counts the output decisions of the windows as in every half.

The correction gives exactly the result of a decode from the true start state only when the decode meets no tie,
because the tie rule and the choice of the best state depend on state numbers. The output calculator rounds ``+8``
before its flooring shift, which is not symmetric about zero, so at a scale other than 16 a negated extrinsic can also
differ by one from the value a decode from ``x_t`` would give. The defined result is the negation above in every case.

An abort or a parity error during the pass stops the job as in any half. A parity error on an ``E_o2i`` read of the
pass completes with PARITY, and the error log entry names ``E_o2i`` with the word and bank read. Every value that the
pass reads was written earlier in the same half, because every owned position writes its own entry. The CRC and
stability stops are checked after the outer half, as in every iteration.

The pass reads and writes one value per lane per clock through an interleaver generator of its own. The generator is
loaded with the slot's start values, for the positions ``tW - 32``, when the half starts. It steps once in each of the
next 32 clocks and then holds ``pi(tW)`` and ``delta(tW)`` until the pass. Counting the clock after the last owned write
of the window phase as clock 0, the whole chain is formed in clock 0, the pass reads ``E_o2i`` in clocks 1 to ``W`` and
writes ``E_i2o`` three clocks after each read, and the half ends in clock ``W + 4``, which is clock 8,200 on the small
build at K = 8,192 and rate 1/2. The specification's throughput targets must still absorb these clocks. Feedback codes
have no pass and no chain.

With two steps a clock the pass reads ``E_o2i`` at local offsets ``2c`` and ``2c + 1`` in clock ``1 + c``, the first
on port A and the second on port B, and each lane's walk takes both steps in that clock. The reads then take the
clocks 1 to ``ceil(W / 2)``, the last of them with one read when ``W`` is odd. Each write still follows its read by
three clocks, and the half ends in clock ``ceil(W / 2) + 4``, which is clock 1,029 on the large build at K = 8,192 and
rate 1/2. The pass's interleaver generator gives two positions per lane and clock, so it reaches ``pi(tW)`` 16 clocks
after its load.

The outer half cannot start before the last write of the pass. The pass writes ``E_i2o`` in interleaved order and the
outer reader takes every bank in offset order, so any offset can be the last one written. The pass cannot run faster
either, because each of its clocks writes through every port of every ``E_i2o`` bank. A general code therefore costs
``ceil(W / STEPS) + 4`` clocks once a job, in the first iteration, whatever the iteration count.

From iteration 2 on, the inner half of a general code follows section Inner half. Every window after the first starts
32 steps early from equal metrics, and the priors from the outer half break the tie between start states.

The alternative would start every segment from the boundary state decided in the previous inner half, without warm-up.
The table compares the two on the same 288 frames and noise per point, at K = 2,048 and rate 1/2 with the (7,5) outer
code and the inner code (1 + D^2)/(1 + D + D^2) on the large build's schedule. It gives the bit errors in fixed and
floating point, and those of the fixed-point whole-frame decode (S = 1) of the same frames. You reproduce the warm-up
column with
``make model MODEL_ARGS="--inner rec_4_n --whole-frame --points 12.5,13,13.25,13.5 --max-bits 5.8e5 --workers 2"``
and the boundary-state column with the same arguments, ``--later boundary`` in place of ``--whole-frame``. Each round
of a point decodes 48 frames per worker, so ``--workers`` sets where a point stops.

========  ======================  ======================  ===========
Eb/N0     warm-up                 boundary state          whole frame
========  ======================  ======================  ===========
12.5 dB   24,374 and 17,007       24,501 and 17,649       1,662
13.0 dB   4,204 and 2,165         4,241 and 2,161         1,006
13.25 dB  7,541 and 2,192         7,763 and 2,507         890
13.5 dB   675 and 0               616 and 0               0
========  ======================  ======================  ===========

Neither is closer to the whole-frame decode, whose fixed-point error counts are 4 to 15 times lower (none at
13.5 dB). The fixed-point errors of each point lie in 1 to 17 frames. The warm-up is used because it needs no state
from the previous half.

A rate-1 code whose numerator is not 1 has an inverse of infinite length. With every prior 0, an input bit after the
first channel error depends on an unbounded number of channel bits, so the first inner half carries little
information even when one engine decodes the whole frame. With the (7,5) outer code the decode therefore has no
waterfall and reaches BER 1e-4 only where a frame holds few channel errors (README, section Results). The segment
schedule loses more than a feedback code does. A channel error before a segment boundary makes the chained boundary
state wrong with high probability, and the corrected extrinsics of every later segment then carry the reliability of
a decode from a known state with the wrong sign on about half of their bits.

Outer half
~~~~~~~~~~

Engine ``t`` owns the punctured indices ``tW .. tW + W - 1``. Its window is the range of steps whose kept bits all lie in
``[tW - 64, tW + W + 63]``, cut to the trellis::

    s_first(t) = the first step s with f(s) >= tW - 64
    s_last(t)  = the last step s with l(s) <= tW + W + 63

The window has a known start state when ``s_first(t) = 0`` and is flushed to state 0 when ``s_last(t) = K + 3``. At
step ``s`` the engine takes ``a = E_i2o[n]`` when ``y0`` is kept with index ``n``, and 0 when ``y0`` is punctured, and
takes ``b`` in the same way for ``y1``. For every kept bit whose index it owns, it writes ``E_o2i[n]`` with that bit's
extrinsic. A step whose two kept bits lie in two segments is run by both engines, and each writes only its own bit.
Nothing is written for a punctured bit.

The information bit of step ``s < K`` belongs to the engine that owns ``f(s)``, which delivers its hard decision ``hm``.
The decisions of the four tail steps are dropped.

Stopping
~~~~~~~~

After every outer half the ``K`` decisions of the iteration are complete. They are checked in this order:

1. CRC. When the job's stop mask has CRC, the slot has a CRC and the decisions pass it, the job stops.
2. Stability. When the mask has STABLE and this is iteration 2 or later and the decisions equal those of the previous
   iteration bit for bit, the job stops. Iteration 1 always counts as changed.
3. Limit. When the iteration is ``max_iter``, the job stops.

An inner half that has started when the job stops is discarded. ``iters_used`` is the number of the last outer half. The
status is CRC_FAIL when the slot has a CRC and the final decisions fail it, and OK otherwise. The data bits of the final
decisions are written to memory.

``corrected_bits`` counts the positions ``i`` of the last completed inner half whose hard output decision differs from the
hard decision of the stored channel LLR of symbol ``i``.

A read that fails its parity check stops the job with PARITY (Interface specification, section Errors), and its value
never reaches an engine. From the first clock in which that value could be presented, the running half presents no step
to any engine, and the correction pass writes no lane of that read. The kill that follows drops the stream of every
engine.

Slot derivations
----------------

The commit of a slot derives the values below once, and jobs on the slot use them without deriving them again. The
CRC column matrix is the exception (see Job derivations).

========================  ====================================================================================
Value                     Definition
========================  ====================================================================================
``n``                     number of kept bits over ``K + 4`` steps
``w``                     ``N / S`` (a shift, ``S`` is a power of two)
``s_divides_n``           ``N mod S = 0``, and 0 while ``N`` reads 0
``valid``                 every legality rule of the Interface specification holds, apart from ``s_divides_n``
``generation``            increments by one, modulo 256, on a commit that changes ``K``, the period or the mask
``enc_delta0``            ``(f1 + f2) mod N``, the first difference of ``pi`` at 0
``enc_dd``                ``2 f2 mod N``, the constant second difference
``qpp_*_pi``              ``pi(p_t)`` for ``p_t = (tW - 32) mod N``, as bank ``pi div W`` per lane and offset
                          ``pi mod W`` (common to all lanes)
``qpp_*_delta``           ``(f1 + f2 (2 p_t + 1)) mod N`` as bank per lane and common offset
``qpp_*_dd``              ``2 f2 mod N`` as bank and offset
``rd_step[t]``            the step containing kept bit ``max(tW - 64, 0)``
``rd_phase[t]``           the phase of that kept bit
``own_step[t]``           the first step ``s`` with ``f(s) >= tW``
========================  ====================================================================================

The offsets of ``pi(tW + j)`` are equal for every lane because ``pi(tW + j)`` and ``pi(j)`` differ by a multiple of ``W``.
The generator steps ``pi(p + 1) = pi(p) + delta(p)`` and ``delta(p + 1) = delta(p) + dd`` modulo ``N``, and in bank and
offset form a sum is an offset addition with one compare against ``W`` whose carry goes into the bank, the bank wrapping
modulo ``S``.

Job derivations
---------------

The job engine derives the CRC column matrix of every job that passes its descriptor checks, from the CRC length ``L``
and the polynomial ``g`` that the job latched with its slot. ``g`` is masked to its low ``L`` bits, and the matrix is

* ``crc_cols[63] = g``
* ``crc_cols[k-1] = xtime(crc_cols[k])`` for ``k = 63 .. 1``

with ``xtime(r) = ((r << 1) & (2^L - 1)) ^ (r[L-1] ? g : 0)``. The mask is applied in every step, so every column is 0
at and above bit ``L``, and a slot without a CRC (``L = 0``) gives a matrix of zeros. Eight columns are derived per clock,
from column 63 down, in the eight clocks after the job's check cycle (Interface specification, section Job start).

The CRC of a 64-bit word ``d`` (bit 0 first) from register ``r`` is the exclusive or of ``crc_cols[k]`` over every ``k``
with ``d'[k] = 1``, where ``d'[k] = d[k] ^ r[L-1-k]`` for ``k < L`` and ``d'[k] = d[k]`` otherwise. This equals 64 steps
of the register of section CRC. A shorter last word, of ``b`` bits, advances the register by ``b`` steps, not by 64 steps
over a word padded with zeros.

Floating-point mode
-------------------

The reference model also runs in floating point for the loss figure. It keeps the schedule, the windows, the tie rule
and the exchange rules above, and changes only the arithmetic. Channel values are the received samples scaled by the
same quantiser gain but neither rounded nor clipped. Metrics, reliabilities, soft outputs and extrinsics are real
numbers without saturation, rounding or clipping, and the scale is applied as a real factor. The value 10^5 stands for
the "infinite" start metric of a known start state and for the initial reliability.
