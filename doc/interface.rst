Interface specification
=======================

roller-sccc is one synchronous block with a single clock (``clk``, 64 MHz) and a single synchronous active-low reset
(``rst_n``). Two AXI4-Stream inputs carry soft symbols from the demodulators, one AXI4-Stream output carries code bits
to the modulator, a 64-bit AXI4 manager reads descriptors and data and writes decoded data and completions, and a 32-bit
APB4 subordinate holds the registers. Firmware loads the trellises and code configuration slots through APB, posts jobs
as descriptors in a submission ring in memory and reaps one completion per job from a completion ring. The block is built
with ``S = 8`` engines taking two trellis steps a clock (large build) or ``S = 2`` engines taking one (small build).
Every value below that depends on the build is given for both.

The bit-exact behaviour of the code, the encoder and the decoder is defined in the Decoding algorithm document. This
document defines what you see at the ports and registers.

Ports
-----

All ports are synchronous to the rising edge of ``clk``. An output takes its reset value at the first rising edge with
``rst_n`` low and keeps it until the first cycle after reset has ended. ``apb_pready``, ``irq`` and both stream ready
signals are low in every cycle in which ``rst_n`` is low.

======================  =====  =====  ===========  ============================================================
Port                    Dir    Width  Reset value  Description
======================  =====  =====  ===========  ============================================================
``clk``                 in     1      none         clock
``rst_n``               in     1      none         synchronous reset, active low
``s_a_tvalid``          in     1      none         channel A symbol valid
``s_a_tready``          out    1      0            channel A ready
``s_a_tdata``           in     6      none         channel A soft symbol, two's complement, positive favours bit 0
``s_a_tuser``           in     1      none         channel A symbol erased
``s_b_tvalid``          in     1      none         channel B symbol valid
``s_b_tready``          out    1      0            channel B ready
``s_b_tdata``           in     6      none         channel B soft symbol
``s_b_tuser``           in     1      none         channel B symbol erased
``m_mod_tvalid``        out    1      0            code bit valid
``m_mod_tready``        in     1      none         modulator ready
``m_mod_tdata``         out    1      0            code bit
``m_mod_tlast``         out    1      0            last code bit of a frame
``m_mod_tuser``         out    1      0            frame ended by an error
``m_axi_awid``          out    4      0            write address ID
``m_axi_awaddr``        out    64     0            write address
``m_axi_awlen``         out    8      0            burst length minus one
``m_axi_awsize``        out    3      0            beat size (always 3, eight bytes)
``m_axi_awburst``       out    2      0            burst type (always INCR)
``m_axi_awcache``       out    4      0            cache attributes
``m_axi_awprot``        out    3      0            protection attributes
``m_axi_awvalid``       out    1      0            write address valid
``m_axi_awready``       in     1      none         write address ready
``m_axi_wdata``         out    64     0            write data
``m_axi_wstrb``         out    8      0            write strobes
``m_axi_wlast``         out    1      0            last beat of a burst
``m_axi_wvalid``        out    1      0            write data valid
``m_axi_wready``        in     1      none         write data ready
``m_axi_bid``           in     4      none         write response ID
``m_axi_bresp``         in     2      none         write response
``m_axi_bvalid``        in     1      none         write response valid
``m_axi_bready``        out    1      0            write response ready
``m_axi_arid``          out    4      0            read address ID
``m_axi_araddr``        out    64     0            read address
``m_axi_arlen``         out    8      0            burst length minus one
``m_axi_arsize``        out    3      0            beat size (always 3, eight bytes)
``m_axi_arburst``       out    2      0            burst type (always INCR)
``m_axi_arcache``       out    4      0            cache attributes
``m_axi_arprot``        out    3      0            protection attributes
``m_axi_arvalid``       out    1      0            read address valid
``m_axi_arready``       in     1      none         read address ready
``m_axi_rid``           in     4      none         read data ID
``m_axi_rdata``         in     64     none         read data
``m_axi_rresp``         in     2      none         read response
``m_axi_rlast``         in     1      none         last beat of a burst
``m_axi_rvalid``        in     1      none         read data valid
``m_axi_rready``        out    1      0            read data ready
``apb_psel``            in     1      none         APB select
``apb_penable``         in     1      none         APB enable
``apb_pwrite``          in     1      none         APB write
``apb_paddr``           in     12     none         APB byte address
``apb_pwdata``          in     32     none         APB write data
``apb_pstrb``           in     4      none         APB write strobes
``apb_pprot``           in     3      none         APB protection (ignored)
``apb_prdata``          out    32     0            APB read data
``apb_pready``          out    1      0            APB ready, equal to ``rst_n``
``apb_pslverr``         out    1      0            APB error
``irq``                 out    1      0            interrupt, level, active high
======================  =====  =====  ===========  ============================================================

Both stream inputs share one ready condition. A symbol pair is taken in a cycle where every enabled channel presents a
symbol. The ready of a disabled channel follows that of the enabled one, and its data is ignored. While ``CTRL.RX_ENABLE``
is 0, or while the receive slot is not usable (its ``COMMITTED``, ``VALID`` and ``S_DIVIDES_N`` are not all set), both
ready signals are low.

Operation
---------

A typical bring-up looks like this:

1. Write the outer and inner edge tables and ``TABLE_CFG``, then write ``TABLE_COMMIT`` and wait until
   ``TABLE_STATUS`` shows both tables valid and nothing pending.
2. Write the fields of a configuration slot, write its ``COMMIT`` register and wait until its ``SLOT_STATUS.BUSY``
   clears. Check ``VALID`` and ``S_DIVIDES_N``.
3. Program the ring bases and sizes, and set ``CTRL.ENABLE``.
4. For decoding, program the receive path (channels, weights, marker, thresholds, receive slot) and set
   ``CTRL.RX_ENABLE``.
5. Write descriptors into the submission ring and advance ``SQ_TAIL``. Read completions from the completion ring and
   advance ``CQ_HEAD``.

Jobs run one at a time, in submission order, and every job produces exactly one completion, with the single exception
described under Errors. Frame capture is not a job and runs whenever the receive path is enabled. Each DECODE job takes
the oldest captured frame.

Register access
---------------

The register port is an APB4 subordinate with zero wait states. ``apb_pready`` is high in every cycle after reset, so an
access takes exactly one setup and one access cycle. The block samples the address, decides the response and captures
the read data in the setup cycle, and applies a write at the end of the access cycle.

The following accesses complete with ``apb_pslverr`` high and have no effect (a read of this kind returns 0):

* any access whose address is not listed in the register map, or whose address bits [1:0] are not zero
* a write to a read-only register
* a write whose ``apb_pstrb`` is not ``4'b1111`` (partial writes are rejected, not merged)
* a write to a slot's shadow fields or its ``COMMIT`` register while that slot's commit is busy
* a write to a row of an edge table, or to ``TABLE_CFG``, while a commit of that table is pending (``TABLE_CFG`` is
  refused while either commit is pending)
* a write to ``TABLE_COMMIT`` that names a table whose commit is already pending
* a write to ``SQ_BASE_LO``, ``SQ_BASE_HI``, ``SQ_SIZE``, ``CQ_BASE_LO``, ``CQ_BASE_HI`` or ``CQ_SIZE`` while
  ``CTRL.ENABLE`` is 1 or a job is in flight (``STATUS.BUSY``)
* a write to ``SQ_TAIL`` or ``CQ_HEAD`` of a value not below the ring size
* a write to ``RX_SLOT``, ``MARKER_LO``, ``MARKER_HI``, ``SYNC_THRESH``, ``FLYWHEEL`` or ``CHAN_THRESH`` while
  ``CTRL.RX_ENABLE`` is 1.

Write-only registers read as 0 without an error. Reserved bits read as 0 and ignore writes. ``apb_pprot`` is ignored.

Each refusal above is decided on the state of the setup cycle. A write whose setup cycle is the last cycle with
``BUSY``, a pending table commit or ``STATUS.BUSY`` set is refused, and one whose setup cycle is the first cycle after
it is accepted. A read returns the state of its setup cycle, so a change that the block makes at the end of that cycle
shows in the next read.

Register map
------------

The access types are RO (read-only), RW (read and write), WO (write-only, reads 0), W1C (write 1 to clear) and WC (any
write clears). Every register is 32 bits wide.

===============  ==================  ======  =====================================================
Address          Register            Access  Purpose
===============  ==================  ======  =====================================================
0x000            ``ID``              RO      identification and build
0x004            ``CTRL``            RW      job engine and receive path enables
0x008            ``STATUS``          RO      engine, commit and synchronizer state
0x00C            ``IRQ_STATUS``      W1C     interrupt sources
0x010            ``IRQ_ENABLE``      RW      interrupt enables
0x014            ``ABORT``           WO      abort the job in flight
0x018            ``HALT_CLEAR``      WO      release the halted rings
0x020 - 0x030    submission ring     none    ``SQ_BASE_LO``, ``SQ_BASE_HI``, ``SQ_SIZE``, ``SQ_TAIL``, ``SQ_HEAD``
0x040 - 0x050    completion ring     none    ``CQ_BASE_LO``, ``CQ_BASE_HI``, ``CQ_SIZE``, ``CQ_HEAD``, ``CQ_TAIL``
0x080 - 0x098    receive path        none    channels, receive slot, marker, thresholds, flywheel
0x100 + 0x40 n   slot ``n``          none    configuration slot ``n``, ``n`` = 0 to 3
0x200 + 4 e      ``TRELLIS_OUTER``   RW      outer edge table row ``e``, ``e`` = 0 to 31
0x280 + 4 e      ``TRELLIS_INNER``   RW      inner edge table row ``e``, ``e`` = 0 to 31
0x300 - 0x308    table control       none    ``TABLE_CFG``, ``TABLE_COMMIT``, ``TABLE_STATUS``
0x400 - 0x43C    statistics          WC      event counters
0x480 - 0x494    error log           none    oldest error entry, level, drop count
===============  ==================  ======  =====================================================

Control and status
~~~~~~~~~~~~~~~~~~

=======  ==============  ======  ======  =======  =================  ==========================================
Address  Register        Access  Reset   Bits     Field              Description
=======  ==============  ======  ======  =======  =================  ==========================================
0x000    ``ID``          RO      ``S``   [3:0]    ``ENGINES``        ``S``, 8 or 2
0x000    ``ID``          RO      build   [7:4]    ``STEPS``          trellis steps per engine and clock
0x000    ``ID``          RO      0x2     [11:8]   ``MINOR``          minor release number, 2 for release 1.2
0x000    ``ID``          RO      0x1     [15:12]  ``MAJOR``          major release number, 1 for release 1.2
0x000    ``ID``          RO      0x5CCC  [31:16]  ``IDENT``          0x5CCC
0x004    ``CTRL``        RW      0       [0]      ``ENABLE``         fetch and run jobs
0x004    ``CTRL``        RW      0       [1]      ``RX_ENABLE``      accept soft symbols
0x008    ``STATUS``      RO      0       [0]      ``BUSY``           a job is in flight
0x008    ``STATUS``      RO      0       [1]      ``HALTED``         rings halted by a completion write error
0x008    ``STATUS``      RO      0       [5:2]    ``SLOT_BUSY``      bit ``2 + n`` set while slot ``n`` commits
0x008    ``STATUS``      RO      0       [6]      ``OUTER_PENDING``  outer table commit pending
0x008    ``STATUS``      RO      0       [7]      ``INNER_PENDING``  inner table commit pending
0x008    ``STATUS``      RO      0       [10:8]   ``SYNC_STATE``     0 search, 1 verify, 2 lock, 3 flywheel
0x00C    ``IRQ_STATUS``  W1C     0       [4:0]    sources            see the interrupt table
0x010    ``IRQ_ENABLE``  RW      0       [4:0]    enables            one per source
0x014    ``ABORT``       WO      none    [15:0]   ``SQ_INDEX``       submission index of the job to abort
0x014    ``ABORT``       WO      none    [31]     ``VALID``          1 requests an abort
0x018    ``HALT_CLEAR``  WO      none    [0]      ``CLEAR``          1 releases the halt
=======  ==============  ======  ======  =======  =================  ==========================================

Bits [15:8] together form the ``VERSION`` field, which reads 0x12 for release 1.2. ``ENGINES`` and ``STEPS`` tell
firmware which build it drives. The register header gives their positions as ``RSC_ID_ENGINES_SHIFT`` and
``RSC_ID_STEPS_SHIFT`` with the masks beside them.

=====  ===========  =========  ==============
Build  ``ENGINES``  ``STEPS``  ``ID``
=====  ===========  =========  ==============
large  8            2          0x5CCC1228
small  2            1          0x5CCC1212
=====  ===========  =========  ==============

Clearing ``CTRL.ENABLE`` stops further descriptor fetches. A job already in flight runs to its completion. Clearing
``CTRL.RX_ENABLE`` drops the stream ready signals at the next cycle. The synchronizer keeps its state and its captured
frames.

A source sets its status bit at the end of the cycle of its event, whatever the enable, so you can poll disabled sources.
``irq`` is the registered OR of ``IRQ_STATUS & IRQ_ENABLE``. It is high from the second cycle after the event, the cycle
after the first one in which a read shows the bit, and it follows an ``IRQ_ENABLE`` or ``IRQ_STATUS`` write at the same
distance from the write's access cycle.

===  =================  ==============================================================================
Bit  Source             Set when
===  =================  ==============================================================================
0    ``CPL``            a completion write has received its OKAY response
1    ``ERR``            the job engine reports an error log entry (also when the entry is dropped)
2    ``HALT``           the rings halt after an error response to a completion write
3    ``SYNC_LOSS``      the synchronizer declares loss of lock
4    ``PARITY``         the job engine reports a parity error
===  =================  ==============================================================================

Rings
~~~~~

=======  ==============  ======  =====  ======  =========  ==============================================
Address  Register        Access  Reset  Bits    Field      Description
=======  ==============  ======  =====  ======  =========  ==============================================
0x020    ``SQ_BASE_LO``  RW      0      [31:5]  ``ADDR``   submission ring base bits [31:5], [4:0] read 0
0x024    ``SQ_BASE_HI``  RW      0      [31:0]  ``ADDR``   submission ring base bits [63:32]
0x028    ``SQ_SIZE``     RW      0      [3:0]   ``LOG2``   ring of ``2^LOG2`` entries of 32 bytes
0x02C    ``SQ_TAIL``     RW      0      [15:0]  ``INDEX``  next entry firmware will fill
0x030    ``SQ_HEAD``     RO      0      [15:0]  ``INDEX``  next entry the block will fetch
0x040    ``CQ_BASE_LO``  RW      0      [31:4]  ``ADDR``   completion ring base bits [31:4], [3:0] read 0
0x044    ``CQ_BASE_HI``  RW      0      [31:0]  ``ADDR``   completion ring base bits [63:32]
0x048    ``CQ_SIZE``     RW      0      [3:0]   ``LOG2``   ring of ``2^LOG2`` entries of 16 bytes
0x04C    ``CQ_HEAD``     RW      0      [15:0]  ``INDEX``  next entry firmware will read
0x050    ``CQ_TAIL``     RO      0      [15:0]  ``INDEX``  next entry the block will write
=======  ==============  ======  =====  ======  =========  ==============================================

Ring indices run from 0 to ``2^LOG2 - 1`` and wrap to 0. Entry ``i`` of a ring is at ``base + i * 32`` (submission) or
``base + i * 16`` (completion). A ring is empty when head equals tail and full when advancing its tail would make it
equal to its head, so a ring holds at most ``2^LOG2 - 1`` entries. The block fetches the descriptor at ``SQ_HEAD`` when
``SQ_HEAD`` differs from ``SQ_TAIL``, ``CTRL.ENABLE`` is 1, the rings are not halted, no job is in flight and the
completion ring is not full. ``SQ_HEAD`` advances once the descriptor has been read, and ``CQ_TAIL`` advances when a
completion write receives its OKAY response.

Set the bases and sizes once, while ``CTRL.ENABLE`` is 0. Changing a size moves no index, so empty both rings first and
leave every index below the new size.

Receive path
~~~~~~~~~~~~

=======  ===============  ======  =====  =======  ============  =========================================
Address  Register         Access  Reset  Bits     Field         Description
=======  ===============  ======  =====  =======  ============  =========================================
0x080    ``RX_CHAN``      RW      1      [0]      ``EN_A``      channel A enabled
0x080    ``RX_CHAN``      RW      0      [1]      ``EN_B``      channel B enabled
0x080    ``RX_CHAN``      RW      8      [11:8]   ``WEIGHT_A``  channel A weight in eighths
0x080    ``RX_CHAN``      RW      8      [15:12]  ``WEIGHT_B``  channel B weight in eighths
0x084    ``RX_SLOT``      RW      0      [1:0]    ``SLOT``      slot that sets ``N`` of captured frames
0x088    ``MARKER_LO``    RW      0      [31:0]   ``MARKER``    marker bits [31:0]
0x08C    ``MARKER_HI``    RW      0      [31:0]   ``MARKER``    marker bits [63:32], bit 63 is sent first
0x090    ``SYNC_THRESH``  RW      320    [11:0]   ``ACQUIRE``   threshold in search and verify
0x090    ``SYNC_THRESH``  RW      192    [27:16]  ``TRACK``     threshold in lock and flywheel
0x094    ``FLYWHEEL``     RW      3      [3:0]    ``MISSES``    consecutive misses that declare loss
0x098    ``CHAN_THRESH``  RW      256    [11:0]   ``CHANNEL``   threshold of each channel's own correlator
=======  ===============  ======  =====  =======  ============  =========================================

The correlation at a position is the sum of the last 64 values, each negated where its marker bit is 1. A position
holds a marker when the correlation reaches the threshold, and an inverted marker when its negation does. Each enabled
channel has its own correlator with the ``CHANNEL`` threshold, which corrects that channel's polarity and moves that
channel by up to 8 symbols either way (a deskew), so up to 16 symbols of skew between the channels are aligned. The aligned channels are combined into
``clip((WEIGHT_A * a + WEIGHT_B * b + 4) >>> 3, -31, +31)``, where an erased symbol or a disabled channel contributes 0.
Frame timing follows the correlation of the combined stream, against ``ACQUIRE`` in search and verify and against
``TRACK`` in lock and flywheel. The weights are applied where the symbols leave the deskew lines, so a weight change
applies to pairs accepted about 95 pairs earlier. ``MISSES`` of 0 acts as 1.

A frame is queued, and a DECODE job can start on it, only when the next marker position has passed the synchronizer,
about 200 symbols after the frame's last symbol, because a slip found at that marker may still shorten or lengthen the
frame. After acquisition the frame behind the first marker found in search is captured, and it is queued when the verify
step reaches the next marker.

Configuration slots
~~~~~~~~~~~~~~~~~~~

Slot ``n`` starts at ``0x100 + 0x40 * n``. Its fields are shadow registers. Writing them changes nothing that a job uses
until you write ``COMMIT``, which copies the shadow into the active copy and derives every value of the Decoding
algorithm document, section Slot derivations. The CRC column matrix is not derived by a commit. Every job derives its own
from the ``LEN`` and ``POLY`` it latched, in its job start (see Job start). Reading a field returns the shadow.

======  ================  ======  =====  =======  ===============  ===================================================
Offset  Register          Access  Reset  Bits     Field            Description
======  ================  ======  =====  =======  ===============  ===================================================
0x00    ``SLOT_K``        RW      0      [13:0]   ``K``            information bits, CRC included
0x04    ``SLOT_PUNCT``    RW      0      [3:0]    ``PERIOD``       puncture period ``P``
0x04    ``SLOT_PUNCT``    RW      0      [31:16]  ``MASK``         keep mask, bit ``2p`` is ``y0`` of step ``p``
0x08    ``SLOT_QPP_F1``   RW      0      [14:0]   ``F1``           interleaver coefficient ``f1``
0x0C    ``SLOT_QPP_F2``   RW      0      [14:0]   ``F2``           interleaver coefficient ``f2``
0x10    ``SLOT_CRC``      RW      0      [1:0]    ``LEN``          0 none, 1 CRC-16, 2 CRC-24, 3 CRC-32
0x14    ``SLOT_POLY``     RW      0      [31:0]   ``POLY``         polynomial without the ``x^L`` term
0x18    ``SLOT_OPTIONS``  RW      0      [4:0]    ``SCALE``        extrinsic scale in sixteenths
0x18    ``SLOT_OPTIONS``  RW      0      [9:8]    ``ALGORITHM``    0 SOVA Hagenauer, 1 SOVA Battail, 2 max-log-MAP
0x1C    ``SLOT_COMMIT``   WO      none   [0]      ``GO``           1 starts the commit
0x20    ``SLOT_STATUS``   RO      0      [0]      ``COMMITTED``    the slot has been committed since reset
0x20    ``SLOT_STATUS``   RO      0      [1]      ``VALID``        the active copy is legal
0x20    ``SLOT_STATUS``   RO      0      [2]      ``S_DIVIDES_N``  ``N`` is a multiple of ``S``, 0 while ``N`` reads 0
0x20    ``SLOT_STATUS``   RO      0      [3]      ``BUSY``         a commit is waiting or running
0x20    ``SLOT_STATUS``   RO      0      [15:8]   ``GENERATION``   frame generation, modulo 256
0x20    ``SLOT_STATUS``   RO      0      [30:16]  ``N``            kept bits over ``K + 4`` steps
======  ================  ======  =====  =======  ===============  ===================================================

One commit engine serves the four slots. A commit takes at most 1,500 cycles, and commits waiting at the same time run
lowest slot first. ``BUSY`` is set from the ``COMMIT`` write until that slot's commit ends. A commit ends on a clock
edge. In the first cycle after that edge the active copy and the derived values are the new ones, ``BUSY`` is clear,
``COMMITTED`` is set, ``GENERATION`` has its new value and ``VALID``, ``S_DIVIDES_N`` and ``N`` describe the new copy. In
the cycle before the edge all of them still show the old state. An APB read whose setup cycle is the first cycle of the
new state returns it, and a job whose check cycle is the first cycle of the new state latches the new copy. ``N`` reads 0
when ``K`` is above 8192 or ``PERIOD`` is outside 1 to 8.

``VALID`` is set when every rule below holds. With ``P`` the period, ``kappa`` the number of set mask bits and ``L`` the
CRC length (0, 16, 24 or 32):

* ``64 <= K <= 8192`` and ``K > L``
* ``1 <= P <= 8``, mask bits at and above ``2P`` are 0, and every step keeps at least one bit
* ``5P <= 4 kappa`` (rate at most 4/5)
* ``f1 < N`` and ``f2 < N``
* ``SCALE <= 16``
* ``ALGORITHM <= 2``.

``ALGORITHM`` selects the engine of every job that latches the copy. Values 0 and 1 decode with the SOVA engines and
the Hagenauer or Battail rule, and value 2 with the max-log-MAP engines (Decoding algorithm, section Max-log-MAP engine).
ENCODE jobs ignore it.

``GENERATION`` increments by one, modulo 256, on a commit whose new copy differs from the active copy in ``K``,
``PERIOD`` or ``MASK``, the fields that shape a captured frame. A commit that changes only decode fields (``F1``,
``F2``, ``LEN``, ``POLY``, ``SCALE`` or ``ALGORITHM``) leaves ``GENERATION`` as it is, so frames already captured on the
slot stay valid and decode with the new fields, which apply from the next job's check. The comparison takes the
register values, mask bits at and above ``2P`` included. The active copy is all zero after reset, so the first commit of
a legal copy always increments ``GENERATION``.

That ``pi`` is a permutation of ``0 .. N-1`` is your responsibility. Bits of ``POLY`` at and above ``L`` are ignored.
A job on a slot that is not committed, not valid or whose ``S_DIVIDES_N`` is 0 completes with DESC_ERR.

Edge tables
~~~~~~~~~~~

The outer and inner trellises are loaded as edge tables of up to 32 rows. Like slots, the tables have shadow and active
copies. The rows and ``TABLE_CFG`` are the shadow, and ``TABLE_COMMIT`` starts the conversion of a shadow table into the
active trellis.

===========  =================  ======  =====  ======  =================  =======================================
Address      Register           Access  Reset  Bits    Field              Description
===========  =================  ======  =====  ======  =================  =======================================
0x200 + 4 e  ``TRELLIS_OUTER``  RW      0      [1:0]   ``C``              code bits, [1] is ``y0``, [0] is ``y1``
0x200 + 4 e  ``TRELLIS_OUTER``  RW      0      [2]     ``M``              input bit
0x200 + 4 e  ``TRELLIS_OUTER``  RW      0      [6:3]   ``QE``             end state
0x200 + 4 e  ``TRELLIS_OUTER``  RW      0      [10:7]  ``QS``             start state
0x280 + 4 e  ``TRELLIS_INNER``  RW      0      [10:0]  as outer           ``C[1]`` must be 0
0x300        ``TABLE_CFG``      RW      0      [2:0]   ``NU_OUTER``       outer memory ``nu``, 1 to 4
0x300        ``TABLE_CFG``      RW      0      [6:4]   ``NU_INNER``       inner memory ``nu``, 1 to 4
0x304        ``TABLE_COMMIT``   WO      none   [0]     ``OUTER``          1 commits the outer table
0x304        ``TABLE_COMMIT``   WO      none   [1]     ``INNER``          1 commits the inner table
0x308        ``TABLE_STATUS``   RO      0      [0]     ``OUTER_VALID``    active outer trellis is valid
0x308        ``TABLE_STATUS``   RO      0      [1]     ``INNER_VALID``    active inner trellis is valid
0x308        ``TABLE_STATUS``   RO      0      [4]     ``OUTER_PENDING``  outer commit pending
0x308        ``TABLE_STATUS``   RO      0      [5]     ``INNER_PENDING``  inner commit pending
===========  =================  ======  =====  ======  =================  =======================================

A table with ``nu`` memory cells has ``M = 2^nu`` states and uses rows 0 to ``2M - 1``. Higher rows are ignored. The
row index is the edge index of the tie rule. A table is valid when it passes the renumbering of the Decoding algorithm
document, section Renumbering, when ``nu`` is 1 to 4 and, for the inner table, when ``C[1]`` is 0 in every row used
and the table is a feedback or a general code (same document, section Inner table classes).
A table written in either state convention, or in a transposed form, gives the same active trellis.

The conversion takes at most 400 cycles. A table commit then stays pending while a job is in flight. The active table
changes in a cycle with no job in flight, and the pending and valid bits change in that same cycle. A job fetched while
a commit is pending runs on the old table.

Statistics
~~~~~~~~~~

Every counter is 32 bits wide, resets to 0, saturates at 0xFFFFFFFF and is cleared by any write.

=======  ======================  ==============================================================
Address  Register                Counts
=======  ======================  ==============================================================
0x400    ``STAT_OK``             completions with status OK
0x404    ``STAT_CRC_FAIL``       completions with status CRC_FAIL
0x408    ``STAT_SYNC_LOST``      completions with status SYNC_LOST
0x40C    ``STAT_PARITY``         completions with status PARITY
0x410    ``STAT_BUS_ERR``        completions with status BUS_ERR
0x414    ``STAT_ABORTED``        completions with status ABORTED
0x418    ``STAT_DESC_ERR``       completions with status DESC_ERR
0x420    ``STAT_FRAMES``         frames, each counted when its record is queued
0x424    ``STAT_FLYWHEEL``       frames captured in flywheel, counted at the marker decision
                                 that captures them
0x428    ``STAT_SLIPS``          realignments to a marker at a non-zero offset
0x42C    ``STAT_LOSSES``         losses of lock
0x430    ``STAT_INVERSIONS``     frames captured with inverted polarity, counted at the marker
                                 decision that captures them
0x434    ``STAT_OVERFLOWS``      starts of a stop of the receive path while ``CTRL.RX_ENABLE``
                                 is 1 (both frame buffers taken with no frame open, the padding
                                 of a short frame, a loss record), whether or not a symbol waits
0x438    ``STAT_ITERATIONS``     sum of ``iters_used`` over all completions
0x43C    ``STAT_DESKEWS``        aligner actions that changed a channel's delay or polarity, one
                                 per action
=======  ======================  ==============================================================

The completion counters and ``STAT_ITERATIONS`` count completions whose write received OKAY. Each of them includes a
completion in a read whose setup cycle is the third cycle after its write response handshake, or later. Address 0x41C
is not a register, and an access to it completes with ``apb_pslverr`` high.

Error log
~~~~~~~~~

The error log is a FIFO of four entries. The read registers show the oldest entry, and read as 0 while the log is
empty. An entry that arrives while the log is full is dropped and counted in ``DROPPED``.

=======  ===============  ======  =====  =======  =================  =================================
Address  Register         Access  Reset  Bits     Field              Description
=======  ===============  ======  =====  =======  =================  =================================
0x480    ``ERR_INFO``     RO      0      [3:0]    ``SOURCE``         source of the entry, 0 when empty
0x480    ``ERR_INFO``     RO      0      [15:8]   ``CODE``           code of the entry
0x480    ``ERR_INFO``     RO      0      [31:16]  ``SQ_INDEX``       submission index of the job
0x484    ``ERR_TAG``      RO      0      [31:0]   ``TAG``            descriptor tag, 0 if not read
0x488    ``ERR_ADDR_LO``  RO      0      [31:0]   ``ADDR``           address bits [31:0]
0x48C    ``ERR_ADDR_HI``  RO      0      [31:0]   ``ADDR``           address bits [63:32]
0x490    ``ERR_COUNT``    RO      0      [2:0]    ``LEVEL``          entries held, 0 to 4
0x490    ``ERR_COUNT``    RO      0      [31:16]  ``DROPPED``        entries dropped, saturating
0x494    ``ERR_POP``      WO      none   [0]      ``POP``            1 removes the oldest entry
0x494    ``ERR_POP``      WO      none   [1]      ``CLEAR_DROPPED``  1 clears ``DROPPED``
=======  ===============  ======  =====  =======  =================  =================================

======  =============  ============================================================  ==============================
Source  Name           ``CODE``                                                      ``ADDR``
======  =============  ============================================================  ==============================
1       ``CPL_WRITE``  status of the job whose completion write failed               completion entry address
2       ``BUS``        [1:0] AXI response, [5:4] transfer (0 descriptor fetch,       start address of the burst
                       1 data read, 2 data write)
3       ``PARITY``     memory (0 frame buffer, 1 ``E_o2i``, 2 ``E_i2o``,             [15:0] word, [19:16] bank,
                       3 decisions, 4 encoder interleaver)                           [20] buffer
4       ``DESC``       check that failed (1 opcode, 2 slot, 3 ``S`` does not         descriptor address
                       divide ``N``, 4 ``max_iter``, 5 outer trellis, 6 inner
                       trellis, 7 alignment, 8 frame slot or generation)
======  =============  ============================================================  ==============================

When several descriptor checks fail, the entry names the lowest code. Code 8 is checked last, when the frame record of a
DECODE job that passed checks 1 to 7 arrives, so a job that fails one of checks 1 to 7 leaves the frame or loss record
for the next DECODE job. A DECODE job that names a slot other than ``RX_SLOT`` either fails one of checks 1 to 7 or
completes with code 8 and releases the frame. A job that completes with DESC_ERR reports ``iters_used``,
``corrected_bits`` and every sync field as 0, whichever check failed.

A ``PARITY`` entry names word ``a`` of bank ``b`` in buffer ``x`` of the memory in ``CODE``. ``W`` is ``N / S``, and
``v`` and ``f(s)`` are the punctured sequence and the first kept index of step ``s`` (Decoding algorithm document,
section Puncturing).

====================  ===================================================  =============================================
Memory                Word ``a`` of bank ``b``                             Buffer ``x``
====================  ===================================================  =============================================
frame buffer          the LLR of frame symbol ``bW + a``                   the buffer that holds the job's frame. Frames
                                                                           take the two buffers in turn in capture
                                                                           order, the first after reset buffer 0
``E_o2i``             entry ``bW + 2a`` in bits [5:0] (lane 0) and entry   0
                      ``bW + 2a + 1`` in bits [11:6] (lane 1), each lane
                      with its own parity bit
``E_i2o``             as ``E_o2i``                                         0
decisions             decisions ``64a`` to ``64a + 63``, bit 0 first, of   ``i mod 2`` for the decisions of iteration
                      the steps ``s < K`` whose ``f(s)`` lies in segment   ``i``
                      ``b``, counted in step order
encoder interleaver   kept bits ``v[8a]`` to ``v[8a + 7]``, bit ``j``      0, and ``b`` is 0
                      holding ``v[8a + j]``
====================  ===================================================  =============================================

In a build with ``ID.STEPS`` = 2 each frame buffer word of the array holds two symbols, each with its own parity bit.
``a`` still counts symbols, so a frame buffer entry names the failing symbol ``bW + a`` and not the array word that
holds it. The words of the other memories are those of the table in both builds.

The address does not say which lane of an ``E_o2i`` or ``E_i2o`` word failed. The decision pass of iteration ``i``
reads buffer ``i mod 2``, and it also reads and checks the other buffer only when it compares the decisions with
those of the previous iteration (``stop`` has the stability bit and ``i`` is 2 or more).

When several reads of a job fail, the entry names the first failing read. Every memory reports a read's parity after
the same delay, so failing reads issued in the same clock are reported together. The entry then names the first of
the frame buffer, ``E_o2i`` read by an inner half, ``E_i2o``, ``E_o2i`` read by the correction pass of a general code
and the decision memory, the lowest failing bank of that memory, and buffer ``i mod 2`` for a decision read that fails
in both buffers.

Descriptors and completions
---------------------------

A descriptor is 32 bytes, four little-endian 64-bit words. Reserved fields must be written as 0 and are ignored.

======  =======  ==============  ==================================================================================
Word    Bits     Field           Description
======  =======  ==============  ==================================================================================
0       [7:0]    ``opcode``      0x01 DECODE, 0x02 ENCODE, any other value gives DESC_ERR
0       [9:8]    ``slot``        configuration slot
0       [20:16]  ``max_iter``    iteration limit, 1 to 16, else DESC_ERR
0       [25:24]  ``stop``        bit 0 stop on CRC pass, bit 1 stop on stable decisions
0       [63:32]  ``tag``         echoed in the completion
1       [63:0]   ``out_addr``    DECODE: destination of the decoded data
2       [63:0]   ``in_addr``     ENCODE: source of the data
3       [63:0]   reserved
======  =======  ==============  ==================================================================================

Both addresses must be multiples of 8, else the job completes with DESC_ERR. Information bit ``i`` is bit ``i mod 64``
of 64-bit word ``i div 64``. A DECODE job writes the ``K - L`` data bits, without the CRC, as ``ceil((K - L) / 64)``
words with the unused high bits of the last word 0. The words are written after every iteration, each pass over the
decisions overwriting the last, so the buffer holds the final decisions only once the completion has been written.
Beats of a job's data writes that are sent after the job stops (ABORTED, PARITY or BUS_ERR) carry write strobes of 0,
and after such a completion the buffer's contents are free. An ENCODE job reads the same layout from ``in_addr``,
ignores the unused high bits of the last word, appends the CRC and streams the frame to the modulator (``max_iter`` and
``stop`` are not checked for ENCODE).

A completion is 16 bytes, two little-endian 64-bit words.

======  =======  ==================  ==============================================================================
Word    Bits     Field               Description
======  =======  ==================  ==============================================================================
0       [31:0]   ``tag``             descriptor tag, 0 when the descriptor could not be read
0       [39:32]  ``status``          see below
0       [44:40]  ``iters_used``      iterations run, 0 when nothing was decoded (see below for a job that stops early)
0       [63:48]  ``sq_index``        submission ring index of the job
1       [31:0]   ``corrected_bits``  channel symbols whose decoded code bit differs from the stored LLR sign
1       [47:32]  ``sync_offset``     signed slip offset of the frame, in symbols
1       [48]     ``sync_valid``      the job used a captured frame
1       [49]     ``inverted``        the frame was received inverted
1       [50]     ``flywheel``        the frame was captured in flywheel
======  =======  ==================  ==============================================================================

Fields that do not apply to a job (the sync fields of an ENCODE job, for example) are 0.

=====  ===============  ==========================================================================================
Code   Status           Produced when
=====  ===============  ==========================================================================================
0      ``OK``           a DECODE job finished and either the slot has no CRC or the final decisions pass it,
                        or an ENCODE job finished
1      ``CRC_FAIL``     a DECODE job finished, the slot has a CRC and the final decisions fail it, whatever the
                        stop mask
2      ``SYNC_LOST``    the next frame record of a DECODE job is a loss record. Nothing is decoded and the record
                        is consumed
3      ``PARITY``       a read of a memory used by the job found a parity error
4      ``BUS_ERR``      a transfer of the job, or the fetch of its descriptor, received a response other than OKAY
5      ``ABORTED``      an ``ABORT`` write named the job's submission index before its completion write started
6      ``DESC_ERR``     the opcode is unknown, the slot is not committed or not valid, ``S`` does not divide
                        ``N``, ``max_iter`` is outside 1 to 16, the outer or inner trellis is not valid, an
                        address is not a multiple of 8, or the frame of a DECODE job was captured with another
                        slot or generation than the job latched. An error log entry names the check
=====  ===============  ==========================================================================================

When several apply, the first of DESC_ERR, SYNC_LOST, BUS_ERR, PARITY and ABORTED wins. The descriptor checks run before
any data moves. A DECODE job that fails with DESC_ERR on a frame mismatch releases that frame.

A DECODE job that completes with ABORTED, PARITY or BUS_ERR stops early. Its ``iters_used`` is the number of
iterations whose outer half had completed when the abort took effect or the first error was found, whichever came
first. The decision pass
after outer half ``i`` checks the decisions and writes them to ``out_addr``, and it can overlap the inner half of
iteration ``i + 1``.

==============  ==================================================================================================
``iters_used``  Cause of the stop
==============  ==================================================================================================
``i - 1``       an abort, or a parity error on a read, in the inner or the outer half of iteration ``i`` (0 in the
                inner half of iteration 1)
``i``           an abort, a parity error on a decision read or an error response to a data write, in the decision
                pass after outer half ``i``
==============  ==================================================================================================

A DECODE job that completes with ABORTED keeps or releases its frame depending on whether it was dispatched (see Job
start) when the abort took effect:

* Before dispatch the frame or loss record, queued or still to come, is left for the next DECODE job. ``iters_used``,
  ``sync_valid``, ``sync_offset``, ``inverted`` and ``flywheel`` are 0.
* After dispatch the decoder stops and the frame is released. ``sync_valid`` is 1 and ``sync_offset``, ``inverted`` and
  ``flywheel`` describe the frame, and ``iters_used`` follows the rule above.

A DECODE job that completes with PARITY, or with BUS_ERR on a data transfer, was dispatched, so it releases its frame as
an aborted job does after dispatch, with the same sync fields. A job whose descriptor fetch receives an error response
takes no frame. The ``corrected_bits`` of a job that stops early count the last completed inner half, as for any DECODE
job (Decoding algorithm document, section Stopping), and are 0 when no inner half completed.

Job start
~~~~~~~~~

A descriptor is checked in its check cycle, the second cycle after the handshake of its last read beat (``m_axi_rlast``)
on the AXI port. No transfer of the job is outstanding in that cycle. In the check cycle the job latches the active copy
of its slot and its derived values, so a commit that ends later does not affect it.

Every job that passes the descriptor checks then derives its CRC column matrix (Decoding algorithm document, section Job
derivations) from the ``LEN`` and ``POLY`` it latched, in the eight cycles after the check cycle, whatever its opcode
and CRC length. A job is dispatched to the decoder or the encoder only when its matrix is complete, which is nine cycles
after the check cycle at the earliest. An ENCODE job that is not aborted is dispatched then, so its first data read
(``m_axi_arvalid``) is issued exactly 13 cycles after the ``m_axi_rlast`` handshake of its descriptor. A DECODE job
that is not aborted is dispatched nine cycles after the check cycle or in the cycle after its frame record is first
queued, whichever is later. A record queued by the check cycle therefore gives nine cycles. A job that fails a
descriptor check derives no matrix.

A job that ends before it is dispatched (ABORTED, SYNC_LOST, or DESC_ERR on a frame mismatch) writes its completion
without waiting for its matrix, which is abandoned.

Errors
------

===============================  ================================================================================
Event                            Outcome
===============================  ================================================================================
``ABORT`` write                  the job in flight stops and completes with ABORTED when ``VALID`` is 1,
                                 ``SQ_INDEX`` equals its submission index and its completion write has not
                                 started. Otherwise the write has no effect. A job is in flight from its
                                 descriptor read request until its completion write receives its response.
                                 Close to the start of the descriptor read and of the completion write the
                                 order is free (see Concurrent requests)
AXI error on a job transfer      the job stops and completes with BUS_ERR, and an error log entry is made.
                                 Outstanding transfers are drained, never abandoned
AXI error on a descriptor fetch  the job completes with BUS_ERR and tag 0
parity error                     the job stops and completes with PARITY, and an error log entry gives the memory
                                 and address
sync loss                        the next DECODE job completes with SYNC_LOST without decoding
AXI error on a completion write  no completion is recorded. The job and its status go to the error log,
                                 ``IRQ_STATUS.HALT`` is set and the rings halt (``STATUS.HALTED``). After you
                                 write ``HALT_CLEAR`` the same completion entry is written again before any other
                                 descriptor is fetched
===============================  ================================================================================

A read of ``E_o2i`` or ``E_i2o`` checks only the parity bits of the lanes whose values it uses (see Error log for the
lanes of a word), so at an odd ``W`` lane 1 of the last word of a bank, which no job writes, is never checked.

The next descriptor is fetched only after the previous completion write has received its OKAY response. After an abort,
an AXI error response or a parity error the completion is written, and the block is ready for the next descriptor,
within 256 cycles, provided memory answers within 40 cycles and the modulator accepts.

An abort or a parity error during an ENCODE job ends a stream frame that has started with an end beat, which has
``m_mod_tlast`` and ``m_mod_tuser`` set and ``m_mod_tdata`` 0 and carries no code bit. An abort takes effect on the
stream at the end of the second cycle after its access cycle, so a beat presented in that cycle or earlier is completed
first. If the error comes before the first beat, no beat is sent. The encoder reads all of its data before the first
beat, so a bus error never ends a frame that has started. When the abort takes effect once the frame's last beat has
been presented, the frame ends with that beat as usual, without an end beat and with ``m_mod_tuser`` 0, and the job
still completes with ABORTED. The encoder sends the receive path's marker (``MARKER_LO`` and ``MARKER_HI``), latched at
the start of the job.

Legal block sizes
-----------------

A job needs ``S`` to divide ``N``, the number of kept bits over ``K + 4`` steps. The table gives the largest legal ``K``
for one simple mask per rate. Any other ``K`` must be checked against the rule (``N`` is reported in ``SLOT_STATUS``).

======  ======  ========  ===============================  ===============================
Rate    ``P``   Mask      Largest ``K``, ``S = 8``         Largest ``K``, ``S = 2``
======  ======  ========  ===============================  ===============================
1/2     1       0x03      8192 (``N`` = 16392)             8192 (``N`` = 16392)
2/3     2       0x07      8188 (``N`` = 12288)             8192 (``N`` = 12294)
3/4     3       0x17      8192 (``N`` = 10928)             8192 (``N`` = 10928)
4/5     4       0x57      8188 (``N`` = 10240)             8191 (``N`` = 10244)
======  ======  ========  ===============================  ===============================

At rate 1/2 ``N = 2(K + 4)``, so every ``K`` that is a multiple of 4 is legal on the large build and every ``K`` is
legal on the small build.

Throughput and latency
----------------------

The figures below were measured on DECODE jobs at K = 8,192 and rate 1/2 with CRC-24, the (7,5) outer code, exactly 8
iterations (``max_iter`` 8 and no stop condition), memory that answers reads and writes 40 cycles after the request,
and frames that arrive in 16,456 clocks each (16,392 symbols and the marker). Throughput counts the ``K`` bits of a
job at 64 MHz over the cycles between the completion writes of back-to-back jobs. The large build decodes a job in
fewer clocks than its frame takes to arrive, so its jobs complete at the frame rate whatever the code. The accumulator
is the inner code 1/(1 + D), and the general code is (1 + D^2)/(1 + D + D^2). SOVA uses the Hagenauer rule.

=====  ===========  ===========  ==============  ============  ==========  ===============================================
Build  Algorithm    Inner code   Cycles per job  Throughput    Target      Measured by
=====  ===========  ===========  ==============  ============  ==========  ===============================================
large  SOVA         accumulator  16,456          31.86 Mbit/s  18 Mbit/s   ``make test BUILD=large TEST=top_throughput_large``
large  max-log-MAP  accumulator  16,456          31.86 Mbit/s  18 Mbit/s   ``make test BUILD=large TEST=top_throughput_large_map``
large  SOVA         general      16,456          31.86 Mbit/s  18 Mbit/s   ``make test BUILD=large TEST=top_throughput_large_gen``
large  max-log-MAP  general      16,456          31.86 Mbit/s  18 Mbit/s   ``make test BUILD=large TEST=top_throughput_large_map_gen``
small  SOVA         accumulator  100,023         5.24 Mbit/s   4.8 Mbit/s  ``make test BUILD=small TEST=top_throughput_small``
small  max-log-MAP  accumulator  101,743         5.15 Mbit/s   4.8 Mbit/s  ``make test BUILD=small TEST=top_throughput_small_map``
small  SOVA         general      108,191         4.85 Mbit/s   4.8 Mbit/s  ``make test BUILD=small TEST=top_throughput_small_gen``
small  max-log-MAP  general      109,903         4.77 Mbit/s   4.8 Mbit/s  ``make test BUILD=small TEST=top_throughput_small_map_gen``
=====  ===========  ===========  ==============  ============  ==========  ===============================================

The last row misses its target (Known issues, section Restrictions of the code family).

Latency is counted from the handshake of the descriptor read request (``m_axi_arvalid`` and ``m_axi_arready``) to
the handshake of the completion write response (``m_axi_bvalid`` and ``m_axi_bready``), for a job whose frame is
captured before its descriptor is fetched. On the large build each job is posted once its frame has been captured.
On the small build the figure is that of the second and third jobs of the throughput runs, whose frames were captured
before the job ahead of them completed.

=====  ===========  ===========  =======  ===========  ===================================================
Build  Algorithm    Inner code   Cycles   At 64 MHz    Measured by
=====  ===========  ===========  =======  ===========  ===================================================
large  SOVA         accumulator  13,482   210.7 us     ``make test BUILD=large TEST=top_steps_throughput``
large  max-log-MAP  accumulator  14,442   225.7 us     ``make test BUILD=large TEST=top_steps_throughput_map``
large  SOVA         general      14,495   226.5 us     ``make test BUILD=large TEST=top_steps_throughput_gen``
large  max-log-MAP  general      15,447   241.4 us     ``make test BUILD=large TEST=top_steps_throughput_map_gen``
small  SOVA         accumulator  100,019  1,562.8 us   ``make test BUILD=small TEST=top_throughput_small``
small  max-log-MAP  accumulator  101,739  1,589.7 us   ``make test BUILD=small TEST=top_throughput_small_map``
small  SOVA         general      108,187  1,690.4 us   ``make test BUILD=small TEST=top_throughput_small_gen``
small  max-log-MAP  general      109,899  1,717.2 us   ``make test BUILD=small TEST=top_throughput_small_map_gen``
=====  ===========  ===========  =======  ===========  ===================================================

Concurrent requests
-------------------

Where two requests meet on one register or resource, the outcome is the one below. A write meets an event in its
access cycle, at whose end it is applied, and a read returns the state of its setup cycle (see Register access).

=======================================  ======================================================================
Case                                     Outcome
=======================================  ======================================================================
APB write to a slot while it commits     PSLVERR and no effect. Other slots and registers accept writes as
                                         usual
write as a commit or a job ends          decided on the setup cycle, as described under Register access
``COMMIT`` writes to two slots           both commits run, the lower slot first
``ABORT`` before the completion write    the job stops and completes with ABORTED when the access cycle comes
                                         more than four cycles before the first cycle of ``m_axi_awvalid`` for
                                         the job's completion entry
``ABORT`` as its completion starts       the order is free when the access cycle is one of the four cycles
                                         before that first cycle. The job writes one completion, and its
                                         status shows whether the abort took effect
``ABORT`` during the completion write    no effect. The job completes with the status it already had
two ``ABORT`` writes for one job         the first stops the job and the second has no effect. One completion,
                                         with ABORTED, is written
``ABORT`` as its descriptor read starts  the order is free when the access cycle is one of the four cycles
                                         before the first cycle of ``m_axi_arvalid`` for the job's descriptor.
                                         An abort in a later cycle stops the job
``ABORT`` of a job not yet fetched       no effect. An abort is not remembered, so that job runs when fetched
``ABORT`` with no job in flight          no effect
``TABLE_COMMIT`` while a job runs        the commit stays pending until no job is in flight. A job fetched
                                         meanwhile runs on the old table
slot commit after capture, before check  with a new ``K``, ``PERIOD`` or ``MASK`` the job completes with DESC_ERR
                                         and releases the frame, and the next frame is captured and decoded with
                                         the new copy. A commit of decode fields only drops no frame, and the
                                         job decodes its frame with the new fields
commit of the receive slot mid-frame     the frame keeps the ``N`` and generation of the copy that was active
                                         when its starting marker was decided. A DECODE job that latched the
                                         new copy completes with DESC_ERR on it
``RX_SLOT`` changed mid-frame            the frame in capture keeps its slot, and the frame whose starting
                                         marker is decided next uses the new one. ``RX_SLOT`` can only be
                                         written while ``CTRL.RX_ENABLE`` is 0
slot commit while a job on it runs       the job keeps the copy it latched
commit of a job's slot in its job start  the job keeps the copy latched in its check cycle. Its CRC matrix comes
                                         from the latched ``LEN`` and ``POLY``, so a commit that ends after the
                                         check cycle changes neither the matrix nor the job
``ABORT`` before a DECODE dispatch       ABORTED with ``iters_used`` and every sync field 0. The frame or loss
                                         record is left for the next DECODE job
``ABORT`` after a DECODE dispatch        the decoder stops, the job completes ABORTED and the frame is
                                         released. The sync fields describe that frame
completion ring full                     no descriptor is fetched until ``CQ_HEAD`` moves
``SQ_TAIL`` write during a fetch         the fetch in flight is unaffected. The new tail is used for the next
                                         fetch decision
``CTRL.ENABLE`` cleared at a fetch       a descriptor read whose ``m_axi_arvalid`` rises in one of the two
                                         cycles after the access cycle can still be issued, and its job runs.
                                         No fetch starts later
``HALT_CLEAR`` while not halted          no effect
``HALT_CLEAR`` as the rings halt         the halt begins at the end of the cycle after the handshake of the
                                         failing write response. The write releases a halt that is in place in
                                         its access cycle. A halt that begins at the end of the access cycle
                                         stays until the next ``HALT_CLEAR``
counter read as it increments            the read returns the value before the increment, and the next read
                                         includes it
counter write as it increments           the counter is cleared and the event is counted. ``STAT_ITERATIONS``
                                         then holds the ``iters_used`` of that completion
``IRQ_STATUS`` write as a source fires   the bit stays set
``ERR_POP`` as a new entry arrives       both take effect. A full log pops first, so the new entry is kept
``CLEAR_DROPPED`` as an entry drops      ``DROPPED`` is cleared and the dropped entry is counted, so it reads 1
parity errors on reads in one clock      one entry, which names the read given by the order in section Error log
=======================================  ======================================================================

Reset
-----

Reset is synchronous, and no port accepts a transfer while ``rst_n`` is low. ``s_a_tready``, ``s_b_tready``,
``apb_pready`` and ``irq`` are low in every cycle in which ``rst_n`` is low, and ``m_mod_tvalid``, ``m_axi_arvalid``,
``m_axi_awvalid`` and ``m_axi_wvalid`` are low from the first rising edge with ``rst_n`` low. Reset returns every
register to its reset value, sets every ring index to 0, empties the error log, puts the synchronizer in search, frees
both frame buffers, drops any captured frame and abandons any job and any commit in progress. Slots and tables return to
not committed and not valid.

In the first cycle after ``rst_n`` rises every port behaves as when idle. An APB access whose setup cycle is that first
cycle completes normally, with no wait state, and reads reset values. A stream symbol in that cycle is not taken, because
``CTRL.RX_ENABLE`` is 0 after reset.

Reset does not wait for AXI transfers in progress. You must reset the memory side of the bus with the block. Likewise
an APB access in progress when ``rst_n`` falls is lost, so the APB master must be reset with the block or hold
``apb_psel`` low until reset has ended.
