Palmira-FEC interface specification
===================================

Palmira-FEC frames a 200G client stream into staircase blocks, encodes them
with one of two shortened BCH codes and sends them on a 512-bit line word at
450 MHz. The receiver finds the frame, decodes a six-block window and hands
the payload back to the client. Every number that verification needs is given
here once. The constants named here carry the same values in
``rtl/pkg/plm_pkg.sv`` and, for the decode loop, in
``rtl/rx/plm_rx_decode_pkg.sv``.

Ports
-----

Everything runs on one clock. All ports are sampled on its rising edge, and
this document counts time in rising edges. A transfer or event "at edge n" is
one that the block samples or registers at edge n. The reset of a direction
ends at edge ``e``, the first edge at which it is inactive. For ``rst_ni`` that
is the first edge at which the pin is high, and for a soft reset it is the edge
after the one that completes the ``CTRL`` write clearing the bit.

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Core clock, 450 MHz, the line word rate.
   * - ``rst_ni``
     - in
     - 1
     - Hardware reset, active low. It may be asserted asynchronously, but it must be released synchronously to ``clk_i`` (by the integrator's reset synchronizer), because the block has none. Clears the whole block.
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - APB4 control.
   * - ``apb_paddr_i``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``apb_pwdata_i``
     - in
     - 32
     - Write data.
   * - ``apb_pstrb_i``
     - in
     - 4
     - Write strobes. A write with any strobe low gets ``PSLVERR`` and changes nothing.
   * - ``apb_pprot_i``
     - in
     - 3
     - Ignored.
   * - ``apb_pready_o``
     - out
     - 1
     - High in every cycle outside hardware reset, so every access has zero wait states.
   * - ``apb_prdata_o``
     - out
     - 32
     - Read data, valid in the access phase of a read.
   * - ``apb_pslverr_o``
     - out
     - 1
     - Error response, see `Registers`_.
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, the OR of the enabled status bits. Driven from a register.
   * - ``tx_client_tvalid_i``, ``tx_client_tdata_i``
     - in
     - 1, 512
     - Transmit client stream. Bit 0 of a word is sent first.
   * - ``tx_client_tready_o``
     - out
     - 1
     - High when the intake FIFO is not full. A word is accepted in a cycle in which ``tvalid`` and ``tready`` are both high.
   * - ``tx_line_valid_o``, ``tx_line_data_o``
     - out
     - 1, 512
     - Transmit line word. Bit 0 is sent first.
   * - ``rx_line_valid_i``, ``rx_line_data_i``
     - in
     - 1, 512
     - Receive line word. Bit 0 was received first. Words with ``valid`` low are ignored.
   * - ``rx_client_tvalid_o``, ``rx_client_tdata_o``
     - out
     - 1, 512
     - Receive client stream, valid only. There is no ready.
   * - ``rx_client_tuser_o``
     - out
     - 1
     - Bad-block flag, the same on every word of a block.
   * - ``rx_client_tlast_o``
     - out
     - 1
     - High on the last word delivered for a block.

Line format
-----------

Bit order and blocks
~~~~~~~~~~~~~~~~~~~~

A line frame is one staircase block of 480 rows by 480 columns. The block is
sent row by row, and within a row column 0 first. Bit ``c`` of row ``r`` is
bit ``480*r + c`` of the frame's bit stream. The stream is cut into 450 line
words of 512 bits, and bit ``i`` of word ``w`` is stream bit ``512*w + i``.
Frames follow each other without a gap, so on the transmit side word 0 of
every frame starts at bit 0 of a line word. Up to two rows complete in one
word, and 16 rows fill every 15 words.

Field and codes
~~~~~~~~~~~~~~~

The field is GF(2^10) with the primitive polynomial x^10 + x^3 + 1, and
alpha is the class of x. A field element is a 10-bit vector whose bit ``k``
is the coefficient of alpha^k.

Both codes are binary BCH codes of length 1023 shortened to 960. Their
generators, with bit ``k`` the coefficient of x^k, are:

.. list-table::
   :header-rows: 1

   * - Code
     - Corrects
     - Generator
     - Degree
     - Information bits a row
   * - T3 (``0``)
     - 3 errors
     - ``0x50A91113`` = m1 m3 m5
     - 30
     - 450
   * - T4 (``1``)
     - 4 errors
     - ``0x182EBE91E9B`` = m1 m3 m5 m7
     - 40
     - 440

Here m1, m3, m5 and m7 are the minimal polynomials of alpha, alpha^3,
alpha^5 and alpha^7 (``0x409``, ``0x40F``, ``0x50D``, ``0x7F9``).

Codewords
~~~~~~~~~

Codeword ``r`` of pair ``i`` is column ``r`` of block B(i-1) followed by row
``r`` of B(i). Position ``p`` of the codeword is B(i-1)[p][r] for ``p < 480``
and B(i)[r][p-480] otherwise, and it is the coefficient of x^(959-p). A
codeword uses the code of B(i), the block that carries its parity, so the pair
that straddles a switch mixes the two codes. Row ``r`` of B(i) holds the
information bits in columns 0 to 449 (T3) or 0 to 439 (T4) and the parity in
the remaining columns. The parity is the remainder of the information part,
column part included, divided by the generator, with the coefficient of x^k in
column 479 - k. Before the first transmitted block, B(-1) is taken as all
zero.

The syndromes of a codeword are S_j = sum of alpha^(j*(959-p)) over the
positions ``p`` that hold a one, for j = 1, 3, 5 and 7. A T3 codeword has
S1 = S3 = S5 = 0, and a T4 codeword also has S7 = 0.

Frame overhead
~~~~~~~~~~~~~~

The first 256 information bits of row 0 are the overhead field:

.. list-table::
   :header-rows: 1

   * - Row 0 columns
     - Content
   * - 0 to 63
     - Alignment word ``0x00004283E19A7FFF``, bit ``k`` of the value in column ``k``
   * - 64 to 127
     - Frame-field copy 1
   * - 128 to 191
     - Frame-field copy 2
   * - 192 to 255
     - Frame-field copy 3

The alignment word differs from every shift of itself by 1 to 51 bits in at
least 13 of the overlapping places. A receiver that accepts up to 6 mismatches
therefore sees two hits at least 52 bits apart, and at most ten in one line
word.

The three copies are identical on transmit. Bit ``k`` of a copy is sent
``k``-th:

.. list-table::
   :header-rows: 1

   * - Copy bits
     - Field
     - Meaning
   * - 15:0
     - ``frame_count``
     - Frame count, rising by one each frame and wrapping at 2^16
   * - 16
     - ``code``
     - The frame's own code, 0 for T3 and 1 for T4
   * - 17
     - ``next_code``
     - The code of the frame at the end of the countdown, or ``code`` when no switch is announced
   * - 27:18
     - ``countdown``
     - Frames until the switch frame, 1 to 1023, or 0 when none is announced
   * - 36:28
     - ``prev_words``
     - Client words carried by the previous frame, 0 to 421
   * - 47:37
     - ``reserved``
     - Zero
   * - 63:48
     - ``crc``
     - CRC-16 of bits 47:0

The CRC uses the generator 0x3D65 (x^16 + x^13 + x^12 + x^11 + x^10 + x^8 +
x^6 + x^5 + x^2 + 1), which has a minimum distance of 6 over the 64-bit copy.
The register starts at 0xFFFF. Bits 0 to 47 are shifted in, bit 0 first, and
each step takes ``feedback = crc[15] ^ bit`` and then
``crc = (crc << 1) ^ (feedback ? 0x3D65 : 0)``. There is no reflection and no
final inversion. Bit ``i`` of the final register goes to copy bit ``48 + i``.

Payload and fill
~~~~~~~~~~~~~~~~

The information bits of a frame, row by row and column by column, carry the
overhead field first and then the payload: 215,744 bits in T3 and 210,944 bits
in T4. The payload is cut into slots of 512 bits, 421 in T3 and 412 in T4.
Slot bit ``i`` carries bit ``i`` of a client word. The last 192 payload bits of
a T3 frame follow the last slot and are always zero.

A slot carries either the next client word or fill, which is all zero. Client
words fill the slots of a frame in order, and a frame's data ends at the first
slot for which the intake FIFO is empty. Every later slot of that frame is
fill, even if client words arrive meanwhile, and those words wait in the FIFO
for the next frame. The number of data slots of a frame is sent in
``prev_words`` of the next frame. Frame 0 after a reset sends 0.

Transmit
--------

Timing
~~~~~~

Each frame has a commit edge. At it the frame count steps to the frame's
number and the code schedule and the injection request are committed, so a
read after it shows the new frame. Word 0 of the frame is sampled on
``tx_line`` exactly 16 edges (``PLM_TX_COMMIT_LEAD``) after the commit edge,
and the next commit edge is 450 edges later. A register write "in a commit
cycle" below is one whose access phase completes at the commit edge.

Frame 0 commits at edge ``e``, when the transmit reset ends, so its word 0 is
sampled at edge ``e + 16``. ``tx_line_valid_o`` is high at every edge from then
on and low before it.

The slot whose first bit is carried by line word ``w`` is decided at the edge
12 edges (``PLM_TX_SLOT_LEAD``) before the edge at which ``w`` is sampled. At
most one slot starts in a line word. The slot carries data if a client word
accepted at an earlier edge than the decision edge is still waiting in the
FIFO. The
FIFO holds 512 words (``PLM_TX_FIFO_DEPTH``), and ``tready`` is low exactly
when it holds 512. The depth covers a whole frame of fill at the full client
rate (390.6 words a frame), so a client that pauses only for ``tready`` but
otherwise streams at 200 Gb/s is never held off.

Code switching
~~~~~~~~~~~~~~

The transmitter keeps a current code, a staged code in ``TX_CODE_NEXT`` and at
most one pending switch. A switch takes two writes: ``TX_CODE_NEXT`` stages
the new code, and ``TX_SWITCH_AT`` names the frame count ``T`` of the first
frame in that code.

* ``TX_CODE_NEXT`` can be rewritten freely while no switch is pending.
* An accepted ``TX_SWITCH_AT`` write copies the staged code, raises
  ``pending`` at once and is committed at the next commit cycle. The frame
  that commits there is the committing frame ``F``.
* The write is accepted when ``(T - F) mod 2^16`` is 16 to 1023.
* Every frame from ``F`` to ``T - 1`` carries ``next_code`` = the new code and
  ``countdown`` = ``T`` minus its frame count. Frame ``T`` is the first frame
  in the new code, carries ``countdown`` = 0, and ``pending`` clears in its
  commit cycle. ``IRQ_STATUS.TX_SWITCHED`` is set in that cycle.
* A write to ``TX_CODE_NEXT`` or ``TX_SWITCH_AT`` while a switch is pending, or
  a ``TX_SWITCH_AT`` target out of range, is refused. It changes nothing and
  sets the sticky ``TX_STATUS.refused`` bit (``IRQ_STATUS.TX_REFUSED``). The
  flag is visible to the next read of ``TX_STATUS``.
* A ``TX_SWITCH_AT`` write while the transmitter is held in soft reset is
  refused. A ``TX_CODE_NEXT`` write then is accepted, and frame 0 after the
  reset ends uses the staged code.

Injection
~~~~~~~~~

A write to ``TX_INJECT`` with ``arm`` set requests one inverted line bit, at
row ``row`` and column ``col`` of the next frame to commit. It is applied after
encoding, so the frame leaves with exactly one bit in error. A second write
before the commit replaces the first, and a write with ``arm`` clear cancels an
armed request. A row or column above 479, or any ``TX_INJECT`` write while the
transmitter is held in soft reset, is refused like a switch write and changes
nothing. ``row`` and ``col`` read back the last accepted write.

Receive
-------

Acquisition and lock
~~~~~~~~~~~~~~~~~~~~

The receiver works on the bit stream of the valid line words, in arrival
order. Word ``w`` of that stream is the ``w``-th valid line word, and an
offset of a frame is its bit position in the stream. An alignment hit is an
offset at which at most 6 of the 64 bits differ from the alignment word. The
frame at a hit is good when at least one of its three copies passes its CRC.

While the receiver hunts, every hit of every word is checked. Lock is declared
on the third of three good frames at offsets ``o``, ``o + 230400`` and
``o + 460800`` whose voted copies carry frame counts rising by one, when that
third frame is agreed (see below). When two such runs complete in one line
word, the one at the lower offset wins. The third frame is the lock block. The
first two frames are neither delivered nor used for the code schedule.

A run whose third frame is good but not agreed does not lock and goes on. Its
second and third frames then count as the first two of the next run, so the
next good frame at ``o + 691200`` with the next count locks when it is agreed.
This keeps a lone copy that passes its CRC by accident from loading the code
schedule at lock.

The voted copy of a frame is the first copy of the lowest pair of CRC-valid
copies that are identical in bits 47:0 (copy 1 if it agrees with copy 2 or
copy 3, otherwise copy 2 if copies 2 and 3 agree). Without such a pair it is
the first copy that passes its CRC. A frame whose voted copy comes from an
agreeing pair is *agreed*.

While locked, the receiver looks only at the expected offset ``e``, which is
230400 bits after the start of the previous block, and decides every frame in
this order:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Frame at the expected offset
     - Result
   * - Hit at ``e`` and good
     - Good frame. The block starts at ``e``. Its frame count is the voted
       copy's ``frame_count`` when the frame is agreed, otherwise the expected
       count. The next expected count is the frame count plus one.
   * - No hit at ``e``, and a hit at ``e + s`` with ``s`` in -8 to -1 or 1 to
       8 at which some CRC-valid copy carries the expected frame count
     - Slip, see `Slips`_. The block starts at ``e + s`` with the expected
       frame count.
   * - Anything else, while fewer than three bad frames precede it
     - Bad frame. The block starts at ``e`` with the expected frame count and
       the scheduled code.
   * - Anything else, after three bad frames in a row
     - Loss of lock, see `Loss of lock`_. No block starts.

A hit at ``e`` without a CRC-valid copy is a bad frame even when a slip target
exists nearby. A good frame or a slip ends a run of bad frames. A frame that is
good but not agreed keeps the expected count, because its one CRC-valid copy
can carry any count when it passed its CRC by accident. A count that really
jumps on the line (after a transmit soft reset) is taken at the first agreed
frame.

The lock rules are sized against accidental matches. A client payload that
carries a complete frame header at the same place in every frame (an alignment
word and CRC-valid copies whose counts rise by one) is not supported, because
the receiver may lock on it and then hold the lock.

Slips
~~~~~

A slip is a bit dropped or inserted on the line, which moves every later frame
by up to 8 bits. The receiver moves to the new offset at once, so it stays
locked. The block at the new offset (the slip block) is marked, and the window
is flushed: every block that has started and whose delivery has not started is
marked too. When the slip is declared at the start of block B(k+1), that is
B(k-6) to B(k). B(k-7) is then being delivered and keeps its flag. The slip
sets ``IRQ_STATUS.RX_SLIP`` and counts in ``RX_CNT_SLIPS``.

A slip at a word boundary makes the period of B(k) one valid word shorter or
longer than 450. The marked slip block absorbs the difference, so every
unmarked block before and after the slip keeps its latency (see `Delivery`_).
The first good frame after the slip starts at most 4 block periods (1,800
valid line words) after the valid line word that carried the first moved bit.
A later slip can still flush the block of that frame.

Loss of lock
~~~~~~~~~~~~

Loss of lock is declared at the expected offset of the fourth bad frame in a
row. The three bad frames before it were taken as blocks. At the loss every
block that has started and whose delivery has not started is marked, the
receive schedule drops its announced switch, and ``locked`` falls. A block
whose delivery has started is delivered in full, with its flag and at its
latency, although no block arrives after it.

The receiver then hunts again, counting only frames that start in a later line
word than the one holding the expected offset of the fourth bad frame. The
blocks marked at the loss stay in the window until relock and are delivered,
one a period, once blocks arrive again. Block numbers B(m) count the blocks the
receiver takes since its reset, so the lock block after a relock follows the
last block before the loss, and the rule that B(m-7) is delivered in period
``m`` holds across the gap.

Code schedule
~~~~~~~~~~~~~

The receiver keeps a schedule of the current code, the next code, a flag for
an announced switch and the frame count ``S`` of the switch frame. At lock it is
loaded from the voted copy of the lock block: current code ``code``, next code
``next_code``, announced when ``countdown`` is not zero, and
``S = frame_count + countdown``. The lock block takes the copy's code.

Every later block, with frame count ``f``, is judged against the schedule as
it stood before the block:

* Its scheduled code is the next code when a switch is announced and ``f``
  equals ``S``, otherwise the current code.
* Its expected fields are ``code`` = the scheduled code, and, when a switch is
  announced and ``f`` is not ``S``, ``next_code`` = the next code and
  ``countdown = (S - f) mod 2^16``. Otherwise they are ``next_code`` = the
  scheduled code and ``countdown`` = 0.
* When the frame is good or a slip, agreed, and its voted copy differs from
  the expected fields in ``code``, ``next_code`` or ``countdown``:

  * if no switch is announced, the copy's ``code`` equals the scheduled code
    and its ``countdown`` is not zero, the schedule takes the announcement
    (next code ``next_code``, ``S = f + countdown``) and the block takes the
    scheduled code. ``switch_seen`` rises and ``IRQ_STATUS.RX_SWITCH_SEEN`` is
    set.
  * otherwise the copy overrides the schedule, which is loaded from it as at
    lock. The block takes the copy's code, and ``code_disagree`` is set.

* In every other case the block takes the scheduled code, the current code
  becomes the scheduled code, and a switch announced for ``f`` = ``S`` is done.

A single CRC-valid copy that disagrees with the schedule is ignored, because a
copy with six bit errors can pass the CRC by accident. ``switch_seen`` is high
while a switch is announced.

The schedule follows every switch as long as no frame carries more than one
CRC-valid copy with wrong fields and at least one of the frames from ``F`` to
``T - 1`` of the switch is agreed. When no frame of a countdown is agreed, frame
``T`` and the unagreed frames after it are decoded with the old code until the
first agreed frame overrides the schedule. Those blocks are flagged by the
own-code check, which reads the decoded copies. A T3 block decoded as T4 keeps
nonzero syndromes, and a T4 block decoded as T3 decodes to its sent copies,
which name T4, so a block decoded with the wrong code is flagged whatever
happened to its header on the line (``model/README.rst``, code switch model).

Decoding
~~~~~~~~

The window holds six blocks, B(m-6) to B(m-1), while B(m) arrives in block
period ``m``. Its five pairs are (B(m-6), B(m-5)), the oldest, to
(B(m-2), B(m-1)), the newest. In every period the receiver runs one pass over
the newest ``RX_PASSES`` pairs, from the oldest of them to the newest. A pair
of a marked block is skipped.

The component decoder is a bounded-distance decoder. For a T4 codeword it
finds the error pattern of weight at most 4 whose S1, S3, S5 and S7 equal the
codeword's syndromes. For a T3 codeword it finds the pattern of weight at
most 3 with equal S1, S3 and S5. S7 is ignored in T3, also when a codeword is
tested for zero. If the pattern exists and all its positions lie in 0 to 959,
the bits are inverted. Otherwise the codeword is left as it is and tried again
in the next pass.

Two codewords of one pair share no bit, so decoding all codewords of a pair
gives the same result in any order. An inverted bit also lies in one codeword
of the neighbouring pair, whose syndromes change with it. Codeword ``r`` of
pair ``j+1`` is decoded only after every inversion made in pair ``j`` of the
same pass is reflected in its syndromes. Decoding with these rules is a
function of the received blocks and ``RX_PASSES`` alone, and the model in
``dv/model`` computes it. The RTL output must equal the model's bit for bit
while no group is skipped (``RX_CNT_SKIPPED`` stays zero). A pass that skips
groups applies the first groups of its pairs in issue order, as many as its
unmarked pairs hold less those counted as skipped, and from then on the RTL
output must equal the model run over exactly those groups.

Pass timing
~~~~~~~~~~~

A pass issues eight consecutive codewords of one pair a cycle, 60 cycles a
pair. The store read and the decoders never wait. Each decoded group enters the
input FIFO of the correction router, and a group is issued only while the
router FIFO has an entry reserved for it. The router then hands the group's
crossing updates to the store banks and its flips to the window memory banks,
and holds only itself while a bank FIFO is near full. The first codeword of
pair ``j+1`` is read only after every group of pair ``j`` has left the router.
Crossing updates that still wait in a store bank are taken into the read of the
codeword they belong to, so they never delay the next pair.

The pass of period ``m`` starts at the receive block boundary, which is one
cycle after the deframer has read the count of B(m-7) at aligned word 1 of
B(m), so no flip of that pass can change the count before it is read. Its first
read waits until every group of the previous pass has left the router and the
departing and draining pairs have been summarized (see `Delivery`_). The
summaries are taken once no group in flight belongs to the draining pair, the
departing pair or the pair after them, and the slot counts of every store bank
show no update, write-back or arrival of either summarized pair queued or in a
bank pipeline. Only those three pairs change the two summarized pairs, so
groups of a late pass that decode newer pairs do not delay the summaries. A
pass whose first read waits for groups of the previous pass is a late pass and
is counted in ``RX_CNT_LATE_PASSES``.

Every pass ends before the next boundary, which you can take to come no
earlier than 449 cycles after the last one (one early, as after a slip). Cycles
are counted from the boundary as cycle 0. The scheduler stops issue when the
cycle plus the groups waiting in the router exceeds 425. The router then
admits each group, at its first scatter step, only if a bound says that the
group finishes scattering by cycle 447, so that it retires before a boundary at
cycle 449. A group of the three oldest pairs of the pass must also have its
crossing updates applied in the store by cycle 447, because those pairs change
the two pairs summarized at the boundary. A group of the departing pair or of the
pair after it must have its flips applied in the window memory by then as well,
because the deframer reads their blocks from the boundary on (the older block
of the departing pair for delivery, and its newer block for the count). Crossing updates of newer
pairs may still wait in a store bank at the boundary, because they are taken
into the reads of the next pass.

The bound rests on two service intervals. A store bank applies one queued
update every 2 cycles, and a window bank one queued flip every 3 cycles. A
single store update can wait longer, behind issue reads of its macro,
write-backs and arrivals, but over every stretch in which its FIFO head waits a
store bank stays within 3 cycles of its interval, and the bound adds these 3
cycles once to the hold and once to the settle time. The router holds only
while some bank FIFO is above its room mark (7 entries in a store bank, 16 in a
window bank). Entries reach a bank in order, so only those beyond the mark can
keep it above the mark, each for one service interval. Every bank reports for
each of six marks whether its fill is at or below it (store 0, 2, 4, 7, 10 and
13 entries, window 0, 3, 8, 16, 22 and 27 entries), and the router takes as the
fill of the fullest bank of each kind the lowest mark that every bank is at or
below, or the FIFO depth when there is none. This is an upper bound of the
fill. It adds the entries of the two emits made since those levels were sampled
and those of the group's own steps, and allows the resulting hold time. The
simulation assertions ``StoreServiceLag`` (every store bank against its
interval and lag), ``ScatterBeforeBoundary`` (every admitted group against
cycle 447) and ``SummarizedSettledAtBoundary`` catch a service interval that
does not hold in the RTL.

A group is judged in every cycle in which it could take its first step. While
the router holds, a group is dropped only from cycle 447 on, because the levels
taken during a hold still count the fill that the hold is draining, and the
group is judged again when the hold ends. The first group that fails the bound
is dropped together with every later group of the pass. The router empties its
input FIFO and its stages in one cycle, refuses the groups of the pass still
coming from the decoders, returns their credits at once, and issue stops. The
groups not issued and the groups dropped are skipped and counted in
``RX_CNT_SKIPPED``, so the applied groups are always a prefix of the issue
order.

The issue, pair interlock and capture rules were checked in a reduced model
(``make model``) before the RTL was written. That model leaves out the issue
deadline, the router's admission bound and ``RX_PASSES``, and
``model/README.rst`` lists what else it leaves out.

The bank FIFOs and the router's write ports were sized by simulation at the
target rates (T3 at 2.0e-3 and T4 at 3.0e-3, five passes) so that extra router
cycles add at most 8 cycles to a pass. The figures below are the deepest
entries and the extra cycles reached over 420 blocks of each code in
``make test-long``, and for the router FIFO in ``rx_decode_t3`` and
``rx_decode_t4``.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Basis
   * - ``PLM_ROUTER_FIFO_DEPTH``
     - 24 groups
     - A credit comes back 15 cycles after its issue when the router keeps up,
       so 24 credits keep issue at one group a cycle through 9 cycles of
       router holds or extra cycles. At most 2 (T3) and 3 (T4) entries were in
       use
   * - ``PLM_STORE_K``
     - 3 writes a store bank a cycle
     - Extra router cycles a pass at most 2 (T3) and 4 (T4)
   * - ``PLM_ROUTE_K``
     - 4 writes a window bank a cycle
     - Same runs as above
   * - ``PLM_UPD_FIFO_DEPTH``, ``PLM_STORE_ROOM_MARK``
     - 16 entries, room while at least 9 are free
     - The mark covers 3 cycles of 3 writes after the room flag was sampled.
       At most 7 (T3) and 10 (T4) entries were in use
   * - ``PLM_FLIP_FIFO_DEPTH``, ``PLM_ROOM_MARK``
     - 32 entries, room while at least 16 are free
     - The mark covers 4 cycles of 4 writes. At most 10 (T3) and 18 (T4)
       entries were in use

Dense corrections far above the target rates exceed these sizes. A group
whose eight codewords each correct t bits that all cross into one store bank
sends 15 updates to that bank (30 when half of the bits lie in the column
part), which takes 5 (10) router cycles at 3 writes a cycle, and the bank
applies at most one update a cycle. Several such groups in one pass hold the
router until the admission bound drops the rest of the pass, and the dropped
groups are counted in ``RX_CNT_SKIPPED``.

Store and window memory banks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The syndrome store keeps the 480 codewords of each pair slot in 32 banks of 15
rows. Codeword ``c = 32 q + l`` (``l`` below 32, ``q`` below 15) is held in row
``q`` of bank ``l XOR q``. The functions ``plm_store_bank``, ``plm_store_row``
and ``plm_store_codeword`` of ``plm_rx_decode_pkg`` define this layout, and the
router, the store and the testbenches use them.

A line word of 512 bits and a row of 480 bits are both multiples of 32, so line
bit ``k`` always falls in a column ``c`` with ``c mod 32 = k mod 32``. The
row-part crossing updates of one line lane therefore go to the 15 codewords of
one residue mod 32. The XOR with the row places these in 15 different banks,
and every bank holds exactly one codeword of 15 different residues. Where the
bank was the low five bits of the codeword alone, a noisy line lane sent all of
its row-part updates to one bank.

The eight codewords of issue group ``g`` share row ``q = g / 4``, so the group
reads the aligned block of banks starting at ``8 ((g mod 4) XOR (q / 8))``,
lane ``i`` from bank ``8 ((g mod 4) XOR (q / 8)) + (i XOR (q mod 8))``. Two
groups issued one or two apart, also across the end of a pair, read different
banks, so a bank is read at most once in three consecutive issue cycles. The
write-back and arrival service bounds of the bank assertions rest on this. The
two rows that the syndrome engine delivers in one cycle are consecutive
codewords and always lie in different banks. The store checks these rules over
all 480 codewords at the start of every simulation.

A store bank applies one crossing update a cycle and a pass issues one group a
cycle, so a bank keeps up with a sustained load of one update a group. A noisy
line lane with at most one correction a codeword sends at most one update a
group to any bank. Only error patterns aimed at the codewords of one bank, such
as several codewords of a group that correct bits in the columns or rows of
that bank's 15 codewords, load a bank above one update a group. Several such
groups in a pass hold the router until groups are skipped, as described above.

The window memory keeps half-row ``w = 2 r + h`` of block slot ``s`` (``h`` set
for columns 240 to 479) in bank ``(w + 16 (s mod 2)) mod 32``. The table gives
the most entries that one group sends to one bank under regular error
patterns, with each codeword correcting at most t of the pattern's bits, over
every line lane, column, row and a 512-bit burst at every 241st bit position
(``rx_decode_bank_patterns`` in the ``rx_decode`` list).

.. list-table::
   :header-rows: 1

   * - Pattern
     - Store, low five bits (t = 1 / 4)
     - Store, interleaved (t = 1 / 4)
     - Window memory (t = 1 / 4)
   * - One line lane
     - 8 / 15
     - 1 / 4
     - 1 / 4
   * - One column
     - 1 / 4
     - 1 / 4
     - 1 / 4
   * - One row
     - 1 / 4
     - 1 / 4
     - 1 / 4
   * - 512-bit burst
     - 2 / 8
     - 3 / 8
     - 1 / 4

No pattern loads a window memory bank beyond the t flips of a single codeword.
A row's row-part flips come from its own codeword alone, and the column-part
flips of one group in one half-row share a byte entry, because the eight
codewords of a group are eight consecutive columns. The window memory layout is
therefore unchanged. A burst touches up to three rows, so one group can send
up to one update a row to one store bank under either store layout.

Delivery
~~~~~~~~

Block B(m-7) is delivered during period ``m``, as it stands after the pass of
period ``m - 1``, which is the last pass of both its pairs. Fill is never
delivered. The number of words delivered for a block comes from
``prev_words`` in the decoded overhead of the next block, also as it stands
after the pass of period ``m - 1``. Of its copies, those with a valid CRC are
used when they are identical. A count above the slot count of the block's code
is not trustworthy.

``tuser`` is set on every word of a block that:

* is marked: it is the lock block, a slip block, or it was flushed by a slip or
  a loss of lock (see `Slips`_ and `Loss of lock`_);
* has no trustworthy count, because no decoded copy of the next block passes
  its CRC or two that pass disagree;
* has a nonzero syndrome in either of its two pairs when its delivery starts;
* has a decoded copy of its own that passes its CRC and names a code other
  than the one it was decoded with.

A block without a trustworthy count is delivered with all its slots (421 in
T3, 412 in T4). A marked block is delivered with all the slots of its code as
zero words, without reading the window memory. A block's flag is fixed before
its first word leaves and never changes. ``tlast`` is set on the last word of
every block.

Latency and line gaps
~~~~~~~~~~~~~~~~~~~~~

``rx_line_valid_i`` may be low in any cycle and for any number of cycles. The
receive path advances on valid line words, and gaps change only when client
words leave, never which words leave, their flags or their order.

A client word of an unmarked block leaves exactly ``C`` cycles after the valid
line word that arrives ``N`` valid words after the line word carrying its last
payload bit. ``N`` and ``C`` are constants of the design, the same for both
codes, every bit offset, every ``RX_PASSES`` value, and across switches, slips
and relocks. On a continuous line the latency is ``N + C`` cycles, constant to
the cycle, and at most 3,375 cycles (7.5 block periods). The words of a marked
block leave in order between the blocks before and after it, at no fixed
latency. No word of B(j) leaves before B(j+7) starts to arrive, because its
flag is fixed when its delivery starts and a slip at B(j+7) can still mark it.

The marking of a slip or a loss of lock takes effect before the pair that
departs at the same block boundary is counted, so that pair is not counted in
``RX_CNT_FAILED_CW``.

Registers
---------

The registers are 32 bits wide at the byte addresses below. Reserved bits
read as zero and ignore writes. An access to an address not in the table, a
write to a read-only register, or a write with a value that a field does not
allow gets ``PSLVERR`` and changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x504C4D46
     - Block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0x0
     - [0] ``tx_reset``, [1] ``rx_reset``: 1 holds that direction in reset
   * - 0x008
     - ``IRQ_STATUS``
     - W1C
     - 0x0
     - Sticky interrupt sources, see `Interrupts`_
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0x0
     - One enable per source
   * - 0x010
     - ``TX_CODE_NEXT``
     - RW
     - 0x0
     - [0] staged code
   * - 0x014
     - ``TX_SWITCH_AT``
     - RW
     - 0x0
     - [15:0] target frame count. A write arms a switch. Reads give the last accepted target
   * - 0x018
     - ``TX_STATUS``
     - RO
     - 0x0
     - [0] ``pending``, [1] ``refused``, [2] current code, [3] next code,
       [14:4] ``frames_to_go``, [31:16] frame count
   * - 0x01C
     - ``TX_INJECT``
     - RW
     - 0x0
     - [8:0] ``row``, [17:9] ``col``, [31] ``arm``. ``arm`` reads 1 until the request is committed
   * - 0x020
     - ``RX_PASSES``
     - RW
     - 0x5
     - [2:0] pairs decoded per period, 0 to 5. Values 6 and 7 get ``PSLVERR``
   * - 0x024
     - ``RX_STATUS``
     - RO
     - 0x0
     - [0] ``locked``, [1] code, [2] ``switch_seen``, [3] ``code_disagree``,
       [6:4] passes in effect (0 until the first receive block boundary after a
       reset), [31:16] frame count
   * - 0x028
     - ``CNT_CTRL``
     - WO
     - 0x0
     - [0] ``snapshot``, [1] ``clear``. Reads return 0
   * - 0x030
     - ``RX_CNT_CORR_ONES``
     - RO
     - 0x0
     - Snapshot of corrected bits that were one before the flip
   * - 0x034
     - ``RX_CNT_CORR_ZEROS``
     - RO
     - 0x0
     - Snapshot of corrected bits that were zero before the flip
   * - 0x038
     - ``RX_CNT_FAILED_CW``
     - RO
     - 0x0
     - Snapshot of codewords with a nonzero syndrome when their pair departed, counted only for pairs without a marked block
   * - 0x03C
     - ``RX_CNT_BAD_BLOCKS``
     - RO
     - 0x0
     - Snapshot of flagged blocks delivered, also those whose trusted count of 0 delivers no word
   * - 0x040
     - ``RX_CNT_SLIPS``
     - RO
     - 0x0
     - Snapshot of slips
   * - 0x044
     - ``RX_CNT_SKIPPED``
     - RO
     - 0x0
     - Snapshot of decoder groups skipped, not issued before the pass deadline
       or dropped by the router
   * - 0x048
     - ``RX_CNT_LATE_PASSES``
     - RO
     - 0x0
     - Snapshot of passes whose first read waited for groups of the previous pass

``TX_STATUS.frames_to_go`` is ``(T - frame count) mod 2^16`` while a switch is
pending and 0 otherwise, so it can read 1024 between an accepted write and its
commit. ``TX_STATUS`` next code is the armed code while a switch is pending and
the current code otherwise. ``TX_STATUS.refused`` is the same sticky bit as
``IRQ_STATUS.TX_REFUSED``. ``RX_STATUS`` code and frame count both take the
values of a block at the second edge after the one that samples valid line word
``w + 10``, where valid line word ``w`` carries the block's first bit.
``locked`` rises at that edge for the lock block and falls at a loss of lock,
and ``IRQ_STATUS.RX_LOCK_CHANGE`` is set at the edge after each change of
``locked``.
``RX_STATUS.switch_seen`` is high while the receive schedule holds an announced
switch, and ``code_disagree`` mirrors ``IRQ_STATUS.RX_CODE_DISAGREE``.

A write to ``RX_PASSES`` is stored at once, read back at once, and takes effect
at the next receive block boundary. ``RX_STATUS`` shows the value in effect.
Changing it never changes latency.

Counters
~~~~~~~~

The live counters are 32 bits and saturate at 0xFFFFFFFF. A write of
``snapshot`` copies all seven into the readable registers in one cycle, so one
read sequence is consistent. A write of ``clear`` sets all live counters to
zero. Writing both takes the snapshot first. A counter that saturates sets
``IRQ_STATUS.CNT_SATURATED``.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
     - Set when
   * - 0
     - ``TX_REFUSED``
     - A transmit register write is refused
   * - 1
     - ``TX_SWITCHED``
     - A transmit switch frame commits
   * - 2
     - ``RX_LOCK_CHANGE``
     - The receiver gains lock or declares loss of lock. A receive soft reset does not set it
   * - 3
     - ``RX_SLIP``
     - A slip is declared
   * - 4
     - ``RX_SWITCH_SEEN``
     - ``RX_STATUS.switch_seen`` rises (at an announcement, or at a lock or an override that loads an announced switch)
   * - 5
     - ``RX_CODE_DISAGREE``
     - Copies override the receive schedule
   * - 6
     - ``RX_BAD_BLOCK``
     - A flagged block is delivered, also one whose trusted count of 0 delivers no word
   * - 7
     - ``CNT_SATURATED``
     - A live counter reaches its maximum

Each status bit is sticky and is cleared by writing one to it. ``irq_o`` is
the OR of the status bits whose enable is set, taken from a register, so it
follows a status or enable change by one edge.

Resets
------

``rst_ni`` clears every register and all state. While it is low,
``apb_pready_o``, ``tx_client_tready_o``, ``tx_line_valid_o``,
``rx_client_tvalid_o`` and ``irq_o`` are low.

``CTRL.tx_reset`` holds the transmit direction alone in reset. In reset the
intake FIFO is emptied, the frame count returns to 0, a pending switch and an
armed injection are dropped, and ``TX_STATUS`` reads as its reset value apart
from ``refused``. The register file and the receive direction are not
affected, and ``TX_CODE_NEXT`` keeps its value. When the bit is cleared, frame
0 commits at the next edge.

``CTRL.rx_reset`` holds the receive direction alone in reset: the receiver
drops lock, the window and all blocks in it are discarded without being
delivered and ``rx_line_valid_i`` is ignored. ``RX_STATUS`` reads as its
reset value. ``RX_PASSES`` and the counters keep their values.

A soft reset takes effect at the edge ``c`` that completes the ``CTRL`` write
setting it. A transfer at ``c`` is the last of the old traffic (a client word
accepted there is dropped), and from ``c + 1`` the ready and valid outputs of
that direction (``tx_client_tready_o`` and ``tx_line_valid_o``, or
``rx_client_tvalid_o``) are low.

Neither soft reset affects the APB port. After ``rst_ni`` ends at edge ``e``,
``apb_pready_o`` is high from edge ``e + 1``, so the first access can complete
there. After either reset ends at edge ``e``, the client ports and the transmit
line port of that direction can take a transfer from edge ``e + 1``. The
receive line port samples from edge ``e``, so a valid word at ``e`` is taken.

Requests that meet
------------------

A register write takes effect at the end of its access cycle. A read whose
access phase completes at edge ``n`` returns the state left by edge ``n - 1``,
so a read at a commit edge still shows the old frame. A write answered with
``PSLVERR`` changes nothing. A refused transmit write is answered without
``PSLVERR``. Where a write meets a hardware event in the same cycle, the
outcome is fixed as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - ``TX_SWITCH_AT`` write in a commit cycle
     - Ordered after the commit. The committing frame is the one after the
       frame that commits in that cycle.
   * - ``TX_CODE_NEXT`` or ``TX_SWITCH_AT`` write in the commit cycle of the switch frame
     - Ordered after the commit, so ``pending`` is already clear and the write is
       judged like any other.
   * - ``TX_CODE_NEXT`` write in the commit cycle that takes an armed switch
     - Refused, because ``pending`` is set.
   * - ``TX_INJECT`` write in a commit cycle
     - Applies to the frame after the one that commits in that cycle.
   * - W1C write to a status bit in the cycle the source sets it
     - The set wins and the bit stays 1.
   * - ``snapshot`` in a cycle in which a counter increments
     - The snapshot holds the value before the increment. The live counter keeps it.
   * - ``clear`` in a cycle in which a counter increments
     - The counter holds the increment of that cycle.
   * - ``RX_PASSES`` write in a receive block-boundary cycle
     - Takes effect at the following boundary.
   * - ``CTRL`` write that ends a soft reset at access edge ``c``
     - The reset ends at edge ``c + 1``, frame 0 of the transmitter commits
       there, and the ports of that direction take transfers from ``c + 2``
       (the receive line port from ``c + 1``).

Constants for verification
--------------------------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
   * - ``PLM_TX_COMMIT_LEAD``
     - 16 cycles from a commit cycle to word 0 of that frame on ``tx_line``
   * - ``PLM_TX_SLOT_LEAD``
     - 12 cycles from a slot decision to the line word holding the slot's first bit
   * - ``PLM_TX_FIFO_DEPTH``
     - 512 client words
   * - ``PLM_ALIGN_WORD``
     - 0x00004283E19A7FFF
   * - ``PLM_CRC_POLY``, ``PLM_CRC_INIT``
     - 0x3D65, 0xFFFF
