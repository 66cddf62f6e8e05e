Rockpool-AE interface specification
===================================

Rockpool-AE takes one 64-cell detector frame every II cycles, runs a network held in the
tile memories of a 4x4 array of MAC tiles, and delivers 16 latent bytes per frame at a
latency that is a constant of the loaded schedule. This note specifies what is seen at the
ports and in the configuration state, to the level needed to verify the block without its
RTL. All figures are in cycles of the single clock (96 MHz).

We number cycles relative to the cycle in which the front end asserts a frame strobe at the
pins (cycle 0).

Ports of ``rp_encoder_top``
---------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock, 96 MHz.
   * - ``i_rst_n``
     - in
     - 1
     - Reset, active low, synchronized inside the block (see `Reset`_).
   * - ``i_fe_cells``
     - in
     - 160
     - Sixteen 10-bit cells of one input word. Cell ``j`` of the word is bits
       ``[10j+9:10j]``.
   * - ``i_fe_strobe``
     - in
     - 1
     - Frame strobe. High in cycle 0 of a frame, with word 0 on ``i_fe_cells``. Words 1 to
       3 follow in cycles 1 to 3.
   * - ``i_fe_tag``
     - in
     - 8
     - Frame tag, valid in cycle 0.
   * - ``o_up_data``
     - out
     - 32
     - Uplink word.
   * - ``o_up_valid``
     - out
     - 1
     - Uplink word valid. No backpressure.
   * - ``o_up_first``
     - out
     - 1
     - High with the header word of a frame.
   * - ``i_scl``
     - in
     - 1
     - I2C clock from the bus.
   * - ``i_sda``
     - in
     - 1
     - I2C data from the bus.
   * - ``o_sda_oe``
     - out
     - 1
     - I2C data pull-down enable (open drain). Low while in reset.
   * - ``i_i2c_addr``
     - in
     - 3
     - Low bits of the 7-bit I2C target address ``{4'b1010, i_i2c_addr}``. Static.
   * - ``o_alarm``
     - out
     - 1
     - Sticky alarm, set by an uncorrectable memory error read for execution or by a
       lockstep error, cleared by reset or through ``STATUS_CLR``.

The front end has no backpressure and the uplink none either. Every input is sampled on the
rising clock edge and every output comes from a register.

Frame input
-----------

A frame is four consecutive input words. Cell ``j`` of word ``k`` is cell ``16k+j`` of the
frame. The tag is taken with word 0.

Each cell becomes an 8-bit activation through its own gain and mask:

* a masked cell gives 0;
* otherwise ``a = min(255, (cell * gain + 128) >> 8)``, with an 8-bit unsigned gain
  (``gain = 64`` divides by four, the natural scaling of a 10-bit cell to 8 bits).

The rounding of the gain stage is half up. The gain and mask table is held as four
SECDED-protected words of 16 entries (see `Configuration tables`_).

Frame alignment
^^^^^^^^^^^^^^^

The sequencer keeps a phase counter that wraps at II. In ``RUN`` a strobe is expected
exactly II cycles after the previous expected one.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Strobe in ``ARMED``
     - Accepted. It starts the array; this frame is period 0 and sets the phase.
   * - Strobe in the expected cycle in ``RUN``
     - Accepted. If its tag is not the tag of the previously accepted frame plus one
       (modulo 256), the frame carries the tag-gap flag and ``TAG_ERRORS`` counts; it is
       still accepted. The first frame after ``ARMED`` is never flagged.
   * - No strobe in the expected cycle in ``RUN``
     - Missing frame. ``MISSING`` counts, the slot is empty and produces no output, the
       phase is kept.
   * - Strobe one to three cycles after an accepted strobe
     - In-frame strobe. Dropped and counted in ``DROPPED``. The frame it cuts into is
       still processed but carries the invalid flag, because the front end has restarted
       its words. Alignment then proceeds as for an off-phase strobe.
   * - Strobe in any other cycle in ``RUN``
     - Off-phase strobe. Dropped and counted in ``DROPPED``. Acceptance stops and the
       sequencer enters ``DRAIN``: frames already accepted still leave at their due cycle,
       then the array stops and the sequencer returns to ``ARMED``, where the next strobe
       relocks.
   * - Strobe in ``INIT``, ``CONFIG``, ``DRAIN`` or ``STOPPING``
     - Dropped and counted in ``DROPPED``.

A strobe one cycle early is an off-phase strobe. The expected cycle that the golden frame
takes is checked as above but the strobe in it is displaced, not accepted (see
`Self-test`_). A strobe classified in the cycle of a soft reset is neither accepted nor
counted (see `Soft reset`_).

Latent uplink
-------------

Every accepted frame gives exactly one uplink packet of five words on consecutive cycles,
with ``o_up_first`` high on the header. An empty slot gives nothing.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Contents
   * - header
     - ``[31:24]``
     - ``8'hA5``
   * -
     - ``[23:16]``
     - frame tag
   * -
     - ``[15:5]``
     - zero
   * -
     - ``[4]``
     - bank of the frame (see `Hitless reload`_)
   * -
     - ``[3:0]``
     - flags: bit 0 invalid, bit 1 ECC alarm, bit 2 tag gap, bit 3 self-test
   * - latent ``n`` (``n`` = 0 to 3)
     - ``[8m+7:8m]``
     - latent ``4n+m``, ``m`` = 0 to 3

The latents of a frame with the invalid flag are sent as zero. Latents are bytes. With
``CTRL.LATENT_SIGNED`` of the frame's bank clear they are unsigned; with it set, the network is expected to
end in a layer without ReLU and the bytes are two's complement (see `Step semantics`_).

The header leaves a fixed number of cycles after the frame's strobe, set by the loaded
schedule. With ``egress_time = II * EGRESS_PERIODS + EGRESS_STEP`` of the frame's bank, it leaves in cycle
``START_LAT + egress_time + 1 + ALARM_LAT + 2``, with ``START_LAT = 5`` and
``ALARM_LAT = 2``. The flags are read ``ALARM_LAT`` cycles after the second egress capture
(see `Flags`_), the frame leaves the core from a register in the next cycle, and the header
follows one cycle later. The last latent word leaves four cycles after the header. The
latency quoted in results is counted from the last input word (cycle 3) to the last latent
word, which makes it ``egress_time + 11`` cycles.

Flags
^^^^^

* invalid: the frame was in flight when a configure request stopped the array, or an
  in-frame strobe cut into its input words;
* ECC alarm: an uncorrectable error was read for execution anywhere in the array
  (schedule or weight word of any step) while the frame was in flight. An error in any step
  up to and including the frame's last egress step always sets it, and an error in a later
  step never does;
* tag gap: see `Frame alignment`_;
* self-test: the slot carried the golden frame (see `Self-test`_).

A frame is in flight from the cycle its strobe is accepted to the cycle before its flags
are read. The flags are read ``ALARM_LAT`` cycles after its second egress capture, from a
register loaded in that last cycle in flight. An alarm is applied to every frame in flight,
so a double error can flag several frames; it never leaves one unflagged. The golden frame
is in flight from the cycle of its slot and is flagged like any other frame.

Array timing
------------

Step ``s`` of the schedule of period ``p`` executes in cycle
``T + p * II + START_LAT + s``, where ``T`` is cycle 0 of the frame accepted in
``ARMED``. Step II-1 is reserved in every tile and always executes as idle, whatever its
memory word holds.

Input links. The front end drives 16 input links into the edge tiles:

.. list-table::
   :header-rows: 1

   * - Links
     - Drive
   * - 0 to 3
     - W input of the tile in row ``r`` = link, column 0
   * - 4 to 7
     - N input of the tile in row 0, column ``c`` = link - 4
   * - 8 to 11
     - E input of the tile in row ``r`` = link - 8, column 3
   * - 12 to 15
     - S input of the tile in row 3, column ``c`` = link - 12

Each link selects one activation pair ``q`` (0 to 7) in its ``LINK_CFG`` register of the
frame's bank (see `Registers`_). Link ``l`` carries activations ``2q`` (low byte) and ``2q+1`` (high byte) of
every input word of a frame. Every link presents the same word in the same step: word ``k``
of the frame of period ``p`` is present in the link's input register during the execution
of step ``k`` of period ``p``. The register loads in the cycle before that step and then
holds until the link loads it again. The reset setting of link ``l`` is pair ``l mod 8``,
so links 0 to 7 carry activation ``j`` on link ``j/2``.

The four words occupy steps 0 to 3, well clear of the reserved step at any legal ``II``.
The links are driven only for the words of accepted frames and of the golden frame.

Egress: the E outputs of the four tiles of column 3 are captured at steps ``EGRESS_STEP``
and ``EGRESS_STEP+1`` of period ``p + EGRESS_PERIODS`` for the frame of period ``p``, with
the settings of the frame's bank. At
the first capture link ``r`` carries latents ``4r`` (low byte) and ``4r+1``; at the second,
latents ``4r+2`` and ``4r+3``.

Tile schedule
-------------

Each tile holds two memories of 256 words: the schedule memory and the weight memory. They
are split into two banks of 128 words, bank 0 at words 0 to 127 and bank 1 at words 128 to
255, and each bank holds a network program with its own settings (see `Hitless reload`_).
The array runs the program of the active bank (``BANK`` bit 0). Step ``s`` reads word
``base + s`` of both memories. The base is 128 times the active bank plus
``PROLOGUE * II`` of that bank, the start of its kernel, except in the prologue periods after
a swap. The sequencer sends the base to the tiles with every period sync, in three copies,
and the tiles vote it. The bank is chosen in ``CONFIG`` or changed by a swap in ``RUN``.

A memory word is a 64-bit codeword: data in the low bits, then the check bits, then zeros.

.. list-table::
   :header-rows: 1

   * - Memory
     - Data
     - Check
     - Codeword layout
   * - schedule
     - 57
     - 7
     - ``{check[6:0], data[56:0]}``
   * - weight
     - 53
     - 7
     - ``{4'b0, check[6:0], data[52:0]}``

Check bits
^^^^^^^^^^

All protected words use one extended Hamming code. Data bit ``i`` sits at position
``P(i)``, the ``i``-th member (from 0) of 3, 5, 6, 7, 9, 10, ... (the positive integers
that are not powers of two). For ``r`` Hamming bits, check bit ``j < r`` is the XOR of
every data bit whose ``P(i)`` has bit ``j`` set. Check bit ``r`` is the XOR of all data bits
and check bits ``0`` to ``r-1``. ``r`` is the smallest number with
``2^r >= data width + r + 1``: 6 for the tile words, 8 for the 144-bit table words. The all-zero
word is a codeword.

On read, a single wrong bit anywhere in the codeword is corrected and counted in
``ECC_CORRECTED``. A syndrome that names no bit of the code, or a non-zero syndrome with
even overall parity, is uncorrectable and counted in ``ECC_UNCORRECTED``.

Schedule word
^^^^^^^^^^^^^

An all-zero schedule word is an idle step. Field positions are bits of the 57-bit data.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``route_n``, ``route_e``, ``route_s``, ``route_w``, ``route_c``
     - ``[56:54]``, ``[53:51]``, ``[50:48]``, ``[47:45]``, ``[44:42]``
     - Source of each crossbar output: 0 none, 1 N input register, 2 E, 3 S, 4 W, 5
       output buffer word ``ob_sel``, 6 and 7 none.
   * - ``ob_sel``
     - ``[41:40]``
     - Output buffer word presented as crossbar source 5 in this step.
   * - ``mac_en``
     - ``[39]``
     - The eight lanes multiply in this step.
   * - ``mac_group``
     - ``[38]``
     - 0: each lane accumulates into its own lane accumulator. 1: each group of four lanes
       accumulates the sum of its four products into its capture register.
   * - ``mac_clear``
     - ``[37]``
     - The product (or group sum) replaces the accumulator instead of adding to it.
   * - ``mac_mode``
     - ``[36:35]``
     - 0 broadcast, 1 quad, 2 octet, 3 zero operands.
   * - ``mac_sel``
     - ``[34:31]``
     - Broadcast: operand byte. Quad: register pair.
   * - ``partner_op``
     - ``[30:29]``
     - 0 none, 1 partner low, 2 partner add to capture 0, 3 partner add to capture 1.
   * - ``rq_en``
     - ``[28]``
     - Requantize one channel in this step.
   * - ``rq_src``
     - ``[27:24]``
     - 0 to 7 lane accumulator, 8 capture 0, 9 capture 1, others read 0.
   * - ``rq_dst``
     - ``[23:21]``
     - Output buffer byte that takes the result: word ``rq_dst[2:1]``, high byte when
       ``rq_dst[0]`` is set.
   * - ``rq_mult``
     - ``[20:9]``
     - Unsigned multiplier.
   * - ``rq_shift``
     - ``[8:4]``
     - Right shift, 0 to 31.
   * - ``rq_relu``
     - ``[3]``
     - 1: unsigned result with ReLU. 0: signed result.
   * - spare
     - ``[2:0]``
     - Written 0, ignored.

Weight word
^^^^^^^^^^^

The weight word has 53 data bits. Lane ``i`` (0 to 7) uses the 6-bit two's complement
weight in bits ``[6i+5:6i]``. The upper five bits control the capture send, because the
schedule word has no room for them.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``cap_send``
     - ``[48]``
     - Copy a capture register into an output buffer word in this step.
   * - ``cap_group``
     - ``[49]``
     - Capture register sent.
   * - ``cap_high``
     - ``[50]``
     - 0: bits ``[15:0]``. 1: bits ``[23:16]`` sign-extended to 16 bits.
   * - ``cap_dst``
     - ``[52:51]``
     - Output buffer word written.

Both words of a step are control. An uncorrectable error in either word read for
execution makes the whole step idle (no route, MAC, partner, requant or send, weights 0) and
raises the array ECC alarm, whatever the step would have done.

Step semantics
^^^^^^^^^^^^^^

All fields of a step act in its execution cycle ``E``.

Links and crossbar. Each tile has four 16-bit input registers (N, E, S, W), a compute
input register and an output buffer of four 16-bit words. A crossbar output with a source
drives the neighbouring tile's input register on that side (N output to the S input of the
tile above, E to the W input of the tile to the right, and so on), or, for ``route_c``, the
tile's own compute input register. Source 5 is output buffer word ``ob_sel`` as held during
``E``; every output that selects source 5 in a step sees the same word. A driven register
loads at the end of ``E``; an undriven one holds. One source may drive several outputs. A
word therefore moves one hop per step.

Operands. The ten operand bytes are ``V[2k]`` = low byte and ``V[2k+1]`` = high byte of
register ``k``, with ``k`` = 0 N, 1 E, 2 S, 3 W, 4 compute input, as held during ``E``.

* broadcast: every lane takes ``V[mac_sel]`` (0 for ``mac_sel`` above 9);
* quad: ``mac_sel`` picks registers ``(A, B)`` from the list (N,E), (N,S), (N,W), (N,C),
  (E,S), (E,W), (E,C), (S,W), (S,C), (W,C), indexed from 0 (0 operands above 9). Lanes 0 to 3
  take A low, A high, B low, B high, and lanes 4 to 7 take the same four bytes;
* octet: lane ``i`` takes ``V[i]``;
* zero: every lane takes 0.

All ten quad pairs and all ten requantizer sources (lane accumulators 0 to 7, captures 0 and
1) are built, because the mapper can emit each of them. The dense 64 -> 16 ring uses (E,W),
and the reference network schedules use the other nine pairs and every source.

MAC. Each lane multiplies its unsigned operand by its signed weight in ``E``, giving a
14-bit product. In ``E+1`` the products are accumulated:

* ``mac_group`` 0: lane ``i`` adds its product to lane accumulator ``i``, or loads it there
  when ``mac_clear`` is set;
* ``mac_group`` 1: capture register ``g`` adds the sum of the products of lanes ``4g`` to
  ``4g+3``, or loads that sum when ``mac_clear`` is set. Both groups act.

Accumulators and capture registers are 24-bit two's complement and wrap on overflow. A value
written by the accumulate of a step executed in ``E`` is visible to reads from ``E+2`` on.

Every field of a step comes from that step's own schedule and weight words. A MAC or requant
in step II-2 therefore completes in the reserved step that follows it, and its result is
visible from step 0 of the next period.

Partner. ``partner_op`` 1 loads the 16-bit partner register from the compute input register
in ``E``. ``partner_op`` 2 or 3 adds the sign-extended 24-bit value
``{compute input[7:0], partner register}`` to capture 0 or 1 in ``E``. A partner write is
visible from ``E+1``. A schedule must not put a partner add to capture ``g`` in the cycle in
which a group accumulate writes capture ``g`` (``E+1`` of a ``mac_group`` step). If it does,
the capture takes the group accumulate and the partner add is lost.

Requantization. The source value ``x`` (24-bit signed, read in ``E``) is multiplied by
``rq_mult`` and divided by ``2^rq_shift`` with rounding half to even:
``y = round_half_even(x * rq_mult / 2^rq_shift)``. With ``rq_relu`` set the result is
``min(255, max(0, y))``; otherwise it is ``min(127, max(-128, y))`` as a two's complement
byte. The result is written into output buffer byte ``rq_dst`` at the end of ``E+1`` and is
visible from ``E+2`` (``RQ_LAT = 2``). The other byte of that word holds.

Capture send. With ``cap_send`` set, output buffer word ``cap_dst`` takes capture
``cap_group`` (bits ``[15:0]``, or bits ``[23:16]`` sign-extended when ``cap_high`` is set)
as held during ``E``, at the end of ``E``, visible from ``E+1``. When a requant result and a
capture send write the same output buffer word at the end of one cycle, the requant byte is
written and the other byte takes the capture send.

After reset the lane accumulators, capture registers, partner register and output buffer
hold unknown values. Every schedule clears an accumulator before it reads it.

Reserved step and maintenance
-----------------------------

Step II-1 executes as idle in every tile. Its memory read slot is used for maintenance, and
the contents of word II-1 are never executed. While the array is stopped, maintenance uses
one slot every 32 cycles instead. No such slot is given once a start is pending, and memory
commands take the port ahead of it. In ``RUN`` a memory command to the shadow bank takes the
reserved step's slot (see `Shadow bank`_): the slot then neither scrubs nor rewrites, a
rewrite armed for it stays armed for the next slot, and the scrub pointer holds. The sequencer times every slot and keeps one scrub
pointer for the whole array, so every tile scrubs the same word in the same slot.

* A single error found by an execution read or by scrub becomes the tile's pending
  correction when none is pending. A correction that is pending when a maintenance slot
  begins is armed in that slot and rewritten in the next one, so a correction recorded
  before the reserved step of period P is rewritten in the reserved step of period P+1. A
  correction recorded later waits one more period. Only the corrected bit is written,
  through the SRAM bit mask.
* In every other slot the tile scrub-reads the word named by the pointer. The pointer walks
  all 256 words of both memories, both banks included, whatever II is and whichever bank is
  active. It moves on after a slot only when every
  tile has read that word, and otherwise the next slot carries the same word again. A slot
  is repeated when a tile rewrites in it or when a memory command takes a tile's port in it.
* No correction is armed in a slot in which a tile rewrites, so without memory commands the
  pointer moves on at least every second slot. A full pass over the 512 words then takes at
  most 1,024 maintenance slots, which is 1,024 periods while running. Every memory command
  taken during the pass adds at most two slots.
* A bit found wrong again on the first read after its rewrite is a stuck bit. It is not
  recorded again until the scrub pass in progress has ended, and it sets ``STATUS`` bit 6.
* A memory write command to a word cancels the pending correction of that word and any read
  of it still in flight (in the SRAM, the codeword register or the check stage), so a
  correction never writes over new contents.
* The write wins against the slots around it. A pending correction of the word is cancelled
  whether it is armed or not, also when the slot that arms it falls in the cycle of the
  cancel, and no rewrite of the word follows the write, also when a command has moved the
  slot's access one cycle later. After the write the word reads back exactly as written, no
  correction of it is counted and no stuck bit is reported.
* The raw codeword of an execution or scrub read is held in a register between the SRAM and
  the decoder. An upset of that register acts as a single error of the word read. It is
  corrected and counted like one, and it can become the pending correction, whose rewrite
  then writes the value the SRAM already holds.
* An uncorrectable error found by scrub is counted and flags no frame.

Configuration state
-------------------

The sequencer states are:

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - ``INIT``
     - 0
     - After reset. Every tile memory word is written with the zero codeword (256 cycles).
       No register access completes before it ends.
   * - ``CONFIG``
     - 1
     - Array stopped. Datapath configuration and memories can be written.
   * - ``ARMED``
     - 2
     - Waiting for the first strobe.
   * - ``RUN``
     - 3
     - Frames accepted every II cycles.
   * - ``DRAIN``
     - 4
     - After an off-phase strobe: no acceptance until the frames in flight have left.
   * - ``STOPPING``
     - 5
     - After a configure request: frames in flight leave with the invalid flag.

``INIT`` goes to ``CONFIG`` when the memories are zeroed. ``CONFIG`` goes to ``ARMED`` when
``CTRL.RUN`` is set, the active bank's ``EGRESS_STEP`` is at most II-3 and the active bank
fits (``(PROLOGUE + 1) * II <= 128``); otherwise the block stays in ``CONFIG``. Clearing ``CTRL.RUN`` in ``ARMED`` returns to ``CONFIG`` at once; in ``RUN`` or
``DRAIN`` it enters ``STOPPING``, which marks every token in flight invalid, stops the
tiles at the next period boundary, keeps counting until the last token in flight has been
read, and then enters ``CONFIG``. ``DRAIN`` stops the tiles at the first period boundary at
which no accepted frame is in flight, and enters ``ARMED``. A soft reset moves ``ARMED``,
``RUN`` and ``DRAIN`` to ``ARMED`` and ``STOPPING`` to ``CONFIG`` in one cycle (see
`Soft reset`_).

A strobe at the pins in cycle ``c`` is classified in cycle ``c+1`` with the state of that
cycle, and a state change that it causes holds from ``c+2``. A command acting in ``S``
therefore sees ``DRAIN`` when the off-phase strobe was at the pins in ``S-2`` or earlier. A
``CTRL`` write acts in its cycle ``S`` (see `Soft reset`_), and the state it causes holds
from ``S+1``, so a strobe at the pins in ``S`` meets the new state. A configure request
marks invalid every frame whose flags are read in ``S+1`` or later. ``DRAIN`` ends with the
first expected slot ``P`` at the pins that comes no earlier than the cycle that classified
the off-phase strobe and the flag read of the last frame in flight. A strobe in ``P`` is
dropped, and ``ARMED`` takes one from ``P+1``.

Registers
^^^^^^^^^

Registers are eight bits wide at 16-bit addresses. Configuration registers are held in
triplicated flops with refreshing voters. An address that is not listed here, in
`Memory access`_ or in `Trigger variant`_ reads 0 and ignores writes. In the encoder variant
every address from ``0x0100`` to ``0x01FF`` reads 0.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x52``
     - Block identifier.
   * - ``0x0001``
     - ``VARIANT``
     - RO
     - 0
     - 0 encoder, 1 trigger.
   * - ``0x0002``
     - ``CTRL``
     - RW
     - 0
     - Bit 0 ``RUN``, bit 1 ``LATENT_SIGNED`` (banked).
   * - ``0x0003``
     - ``STATUS``
     - RO
     - 0
     - Bits 2:0 state code, bit 3 memories initialised, bit 4 alarm, bit 5 write refused,
       bit 6 stuck memory bit, bit 7 self-test command refused.
   * - ``0x0004``
     - ``STATUS_CLR``
     - WO
     -
     - Writing 1 to bit 4, 5, 6 or 7 clears that sticky bit of ``STATUS``. Reads 0.
   * - ``0x0005``
     - ``CMD``
     - WO
     -
     - Writing 1 to bit 0 gives a soft reset, writing 1 to bit 1 starts a self-test. Both
       bits clear themselves and read 0.
   * - ``0x0006``
     - ``HOST_BANK``
     - RW
     - 0
     - Bit 0 the bank whose copy the banked registers read and write (see
       `Banked settings`_). Writable in every state. Bits 7:1 read 0.
   * - ``0x0008``
     - ``II``
     - RW
     - 32
     - Frame period, ``II_MIN`` (16) to 64.
   * - ``0x0009``
     - ``EGRESS_PERIODS``
     - RW
     - 0
     - Periods from a frame's step 0 to its egress, 0 to 6. Banked.
   * - ``0x000A``
     - ``EGRESS_STEP``
     - RW
     - 0
     - Step of the first egress capture, 0 to II-3. Banked.
   * - ``0x000B``
     - ``BANK``
     - RW
     - 0
     - Bit 0 the active bank. Written in ``CONFIG`` only, like ``II``, and changed by a
       swap in ``RUN``.
   * - ``0x000C``, ``0x000D``
     - ``SIGNATURE``
     - RW
     - 0
     - Expected latent signature of the golden frame, low byte first. Banked.
   * - ``0x000E``
     - ``SELFTEST_STATUS``
     - RO
     - 0
     - Bit 0 busy, bit 1 done, bit 2 pass, bit 3 fail.
   * - ``0x0010`` to ``0x001F``
     - counters
     - RO
     - 0
     - Eight 16-bit saturating counters, low byte first: ``MISSING``, ``DROPPED``,
       ``TAG_ERRORS``, ``LOCKSTEP_ERRORS``, ``CONTROL_UPSETS``, ``CONFIG_UPSETS``,
       ``ECC_CORRECTED``, ``ECC_UNCORRECTED``.
   * - ``0x0024``, ``0x0025``
     - ``SIGNATURE_SEEN``
     - RO
     - 0
     - Signature computed by the last completed self-test, low byte first.
   * - ``0x0026``
     - ``PROLOGUE``
     - RW
     - 0
     - Periods of the bank's prologue, 0 to 7. Banked.
   * - ``0x0027``
     - ``KERNEL_ID``
     - RW
     - 0
     - ID of the bank's kernel. Banked.
   * - ``0x0028``
     - ``SOURCE_ID``
     - RW
     - 0
     - ID of the kernel from which the bank's prologue was built. Banked.
   * - ``0x0050`` to ``0x0055``
     - counters
     - RO
     - 0
     - Three 16-bit saturating counters, low byte first: ``SELFTEST_PASS``,
       ``SELFTEST_FAIL``, ``DISPLACED``.
   * - ``0x0060`` to ``0x006F``
     - ``LINK_CFG``
     - RW
     - link ``l``: ``{5'd0, 3'(l mod 8)}``
     - One register per input link ``l`` = address - ``0x0060``. Bits 2:0 pair, bits 7:3
       read 0 (see `Array timing`_). Banked.

``II`` and ``BANK`` are datapath configuration. A write to them outside ``CONFIG``, or with a
value outside its range, is refused: the register keeps its value and ``STATUS`` bit 5 is
set. A write to a read-only or unlisted address is ignored and does not set ``STATUS``
bit 5. The banked registers follow the rules of `Banked settings`_, with the same range
checks. The range of ``BANK`` is 0 to 1, that of ``PROLOGUE`` and ``LINK_CFG`` 0 to 7, and
that of ``HOST_BANK`` 0 to 1, so a write with any higher bit set is refused. ``KERNEL_ID``
and ``SOURCE_ID`` take every value. ``EGRESS_PERIODS`` stops at 6 because the
token of a frame must be read before the frame eight periods later reuses its entry in the
token table, and the flags are read ``ALARM_LAT`` cycles after the second capture, which
can fall into the next period.

Counters count events of the frame path (``MISSING``, ``DROPPED``, ``TAG_ERRORS``,
``SELFTEST_PASS``, ``SELFTEST_FAIL``, ``DISPLACED``) and of the protection
(``LOCKSTEP_ERRORS``: a tile step counter that disagreed with the period sync and was
reloaded; ``CONTROL_UPSETS`` and ``CONFIG_UPSETS``: cycles in which the copies of a
triplicated register disagreed; ``ECC_CORRECTED`` and ``ECC_UNCORRECTED``: memory and table
reads, the golden frame table included). When two events of one counter meet in a cycle, the
counter counts one. A soft reset clears the frame-path counters only. ``MISSING``,
``DROPPED``, ``TAG_ERRORS`` and ``DISPLACED`` count the strobe, or the empty expected cycle,
at the pins in cycle 0 at the end of cycle 2, one cycle after it is classified.

We read a 16-bit counter atomically through a snapshot of its high byte:

* a read of the low byte of any counter in this table stores the high byte of the same
  count, together with the counter it belongs to;
* a read of a high byte returns the stored byte when the last low-byte read was of the same
  counter, and the live high byte otherwise;
* reset and soft reset clear the snapshot, so a high-byte read then returns the live byte.

Reading the low byte and then the high byte, in one transfer or in two, therefore returns
one value, provided no low byte of another counter is read in between. Note that a read
transfer also reads the byte after its last one (see `I2C access`_), so a transfer that ends
on a high byte takes a snapshot of the next counter.

Memory access
^^^^^^^^^^^^^

The tile memories, the gain table and the golden frame table are written and read through a
staging buffer of 20 bytes. The host selects a memory and a word, loads the staging bytes,
and writes a command. The staging bytes, the target, the word address and ``MEM_STATUS`` are
held in triplicated flops, and the block computes the check bits itself, so the host writes
data only.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - ``0x0020``
     - ``MEM_TARGET``
     - RW
     - 0
     - Bits 3:0 tile (row * 4 + column), bits 5:4 memory: 0 schedule, 1 weight, 2 gain
       table, 3 golden frame table. Bits 7:6 are ignored and read 0.
   * - ``0x0021``
     - ``MEM_ADDR``
     - RW
     - 0
     - Bits 7:0 word address of a tile memory, bit 7 being the bank. The gain and golden
       frame tables use 0 to 3.
   * - ``0x0022``
     - ``MEM_CMD``
     - WO
     -
     - Writing 1 to bit 0 writes the staging data to the selected word. Writing 1 to bit 1
       reads the selected word into the staging bytes. Reads 0.
   * - ``0x0023``
     - ``MEM_STATUS``
     - RO
     - 0
     - Bit 0 busy, bit 1 done, bit 2 refused, bit 3 corrected error, bit 4 uncorrectable
       error. Bits 1 to 4 are cleared by the next write to ``MEM_CMD``.
   * - ``0x0030`` to ``0x0043``
     - ``MEM_DATA``
     - RW
     - 0
     - Staging bytes. Byte ``k`` holds data bits ``[8k+7:8k]``.

The data widths are:

.. list-table::
   :header-rows: 1

   * - Memory
     - Data bits
   * - schedule
     - 57
   * - weight
     - 53
   * - gain table
     - 144
   * - golden frame table
     - 160

A write takes the data bits from the low end of the staging bytes and ignores the staging
bits above the data width. A read loads the corrected data into the staging bytes,
zero-extended to all 20 bytes, and reports a corrected or uncorrectable error in
``MEM_STATUS``. A table word read with a single error is also written back corrected. The
tile bits 3:0 of ``MEM_TARGET`` are ignored for the two tables.

The staging bytes change only when the host writes them and when a read command completes
(done in ``MEM_STATUS``, with or without an error). A write command, a refused command and a
command that times out leave all 20 bytes as they were, while the command is busy and after
it. The host can therefore read back the bytes it loaded after a write, and write one loaded
word to several words by changing ``MEM_TARGET`` or ``MEM_ADDR`` and writing ``MEM_CMD``
again.

A command is refused, and ``MEM_STATUS`` shows refused and not done, when:

* the state is neither ``CONFIG`` nor ``RUN``;
* in ``RUN``, it addresses the gain or golden frame table or the active bank of a tile
  memory, or a swap is pending or in progress (see `Shadow bank`_);
* a command is still busy;
* both command bits or neither are set;
* it addresses a gain or golden frame word above 3;
* the tile does not answer within 127 cycles.

In ``CONFIG`` a tile command completes within a few cycles, a table write in the cycle of the
command and a table read within four cycles. In ``RUN`` a tile command waits for the
reserved step and completes within ``II + 12`` cycles. All of them are far below one I2C byte
time, so the host can read ``MEM_STATUS`` directly after ``MEM_CMD``. A refused command does not set ``STATUS`` bit
5, which reports refused register writes only. A soft reset does not touch a command in
progress.

I2C access
^^^^^^^^^^

The block is an I2C target at the 7-bit address ``{4'b1010, i_i2c_addr}`` in standard and fast
mode. A write transfer carries the register address, high byte first, and then data bytes.
A read transfer returns bytes from the current register address. The address steps by one
after every data byte in both directions, so a read of a register is normally a write of the
two address bytes, a repeated START and a read. The target acknowledges its own address
only after ``INIT`` has ended, and never stretches the clock.

SCL and SDA each pass a two-flop synchronizer and a filter that takes a new level only after
six equal samples in a row. A pulse that five or fewer rising clock edges sample is
therefore lost. At 96 MHz this covers every pulse of up to 50 ns, the spike suppression
(``tSP``) of fast mode.

The target changes ``o_sda_oe`` only in an SCL low phase, 30 cycles after the edge that
samples SCL low. Counting that edge as edge 0, it drives an acknowledge or a data bit at edge
30, and it releases SDA after either at edge 30 of the next low phase. SCL fell less than one
clock period before edge 0, so SDA is held for 312.5 to 323 ns after the fall, and for at
least 302 ns when an upset of the filter takes SCL low one edge early. This meets the hold of
at least 300 ns that the I2C-bus specification asks a device to provide internally (its note
on ``tHD;DAT``), well inside the data valid times ``tVD;DAT`` and ``tVD;ACK`` (0.9 us in fast
mode, 3.45 us in standard mode). A START or a STOP releases SDA at once. The target sees its
own change through the same filter, so SDA must change on the pin before SCL rises. The SCL
low phase must therefore last at least 32 clock cycles (333 ns) and the high phase at least
nine, far below the 1.3 us and 0.6 us of fast mode. The host's data setup time ``tSU;DAT``
comes out of the rest of the low phase.

The target fetches the next byte of a read transfer as soon as the previous byte has been
shifted out, before the host acknowledges it. A read transfer therefore also reads the
register after its last byte, which matters only for the counter snapshot. After a read
transfer the register address is that of the last byte sent plus one, because the byte
fetched ahead is not sent.

The bus state machine with the filtered SCL and SDA levels, the receive and transmit shift
registers and the register address are held in triplicated flops, so one upset copy does not
disturb a transfer.

Counting from the first clock edge that samples ``i_scl`` low at the end of the eighth bit of
a data byte as edge 0, the register takes the written value at edge 10. The two synchronizer
flops, the six-sample filter and the request register of the register file make up this
delay. ``CMD``, ``STATUS_CLR`` and ``SWAP`` act one cycle later (see `Soft reset`_): ``S`` is
the cycle between edges 10 and 11, and a sticky bit that ``STATUS_CLR`` clears is clear from
edge 11.

A byte of a read transfer is read with the same timing, counting from the end of the eighth
bit of the device address or of the byte before it: its register is sampled at edge 10, as a
register written then would still show its old value, and the counter snapshot of a low-byte
read is taken at that edge. The byte reaches the target's transmit register at edge 12, long
before the SCL low phase in which its first bit is driven, so the target needs no clock
stretching for it.

Configuration tables
^^^^^^^^^^^^^^^^^^^^

The gain and mask table is four 144-bit words, one per input word. Entry ``j`` of word
``k`` (cell ``16k+j``) is bits ``[9j+8:9j]``: the gain in bits ``[9j+7:9j]`` and the mask
in bit ``9j+8``. Each word is stored with 9 check bits (``r`` = 8) as a 153-bit codeword
``{check, data}`` and is corrected when it is read for a frame. After reset every word is
zero, so every cell has gain 0 and gives activation 0 until the table is written.

The golden frame table is four 160-bit words, word ``k`` being input word ``k`` of the golden
frame in the layout of ``i_fe_cells`` (raw cell values, before gain and mask). Each word is
stored with 9 check bits as a 169-bit codeword and is corrected when it is read for the
golden frame or by the host. After reset every word is zero.

Both tables are scrubbed in the background. Every 256 cycles the next word (0, 1, 2, 3, 0,
...) is read when the table is not read for a frame or by the host in that cycle, otherwise
in the first cycle that is free. Counting the first edge at which the block runs (see
`Reset`_) as edge 1, scrub ``n`` is due in the cycle after edge ``256(n+1)``, word 0 first,
and a delayed scrub does not move the later ones. A single error found by any read is written back corrected in
the same cycle, unless a host write to the table takes that cycle. A table has one write
port, so the host write wins. When it is to another word, the error stays until the next
read or scrub of that word corrects it, and it is counted again then. An uncorrectable word
keeps its contents. Every read with an error counts in ``ECC_CORRECTED`` or
``ECC_UNCORRECTED``.

Reset
-----

The block has one clock and one reset, so a reset always covers the whole block. The reset
input drives three two-flop synchronizer chains, and the block is reset by the majority of
the three chain outputs. Counting rising clock edges:

* the first edge that samples ``i_rst_n`` low clears every chain, and the next edge resets
  every register of the block, so ``o_up_valid`` is low from that edge on and a packet in
  progress is cut without any further word;
* the first edge that samples ``i_rst_n`` high starts the release, and the block runs from
  the second edge after it. The input registers of the front end first capture the pins at
  that second edge.

An upset in one flop of one chain is outvoted. It neither resets a running block nor moves
the release edge, and the chain refills from its input within two cycles. A chain that
disagrees with the other two is not counted in ``CONTROL_UPSETS``, because a chain that
resolves the released input one edge later than the others would be counted after every
reset.

The block is then in ``INIT`` for 256 cycles while all 256 words of the tile memories are
zeroed. Every
strobe in ``INIT``, including one captured at the first running edge, is dropped and
counted in ``DROPPED``. Frames in flight when reset is asserted are lost and give no uplink
word. Counters, tokens, the state, every configuration register and both tables take their
reset values, and the I2C target acknowledges nothing until ``INIT`` has ended.

Soft reset
----------

A soft reset clears the frame path and keeps the configuration. The host gives it by writing
1 to ``CMD`` bit 0. It acts in one cycle, called ``S`` here. Counting from the first clock
edge that samples ``i_scl`` low at the end of the eighth bit of the data byte as edge 0,
``S`` is the cycle between edges 10 and 11 (see `I2C access`_). Every register it clears
takes its reset value at the end of ``S``.

.. list-table::
   :header-rows: 1

   * - Cleared
     - Kept
   * - Sequencer phase and period, every token, so every frame in flight
     - ``CTRL``, ``II``, ``HOST_BANK``, both copies of every banked setting, the active bank,
       the clean states, ``SWAP_COUNT``, ``SWAP_REFUSED`` and the fault record
   * - Front-end alignment (in-frame window, previous tag), the gain stage and the input
       links, so no word of a frame accepted before ``S`` is presented after ``S``
     - Tile memories, gain table, golden frame table, their scrub and pending corrections
   * - Egress captures, the egress frame register and the uplink serializer
     - Memory access registers and a memory command in progress
   * - ``MISSING``, ``DROPPED``, ``TAG_ERRORS``, ``SELFTEST_PASS``, ``SELFTEST_FAIL``,
       ``DISPLACED`` and the counter snapshot
     - The other counters, the ``STATUS`` sticky bits and ``SIGNATURE_SEEN``
   * - ``SELFTEST_STATUS``, with a self-test in progress
     - The I2C target and the register file
   * - A pending swap, which is cancelled, and a swap in progress, which ends
     - 
   * - Derandomizer and readout of the trigger variant
     - The raw-frame store contents of the trigger variant

The state after the soft reset is:

.. list-table::
   :header-rows: 1

   * - State in ``S``
     - State after ``S``
   * - ``CONFIG``
     - ``CONFIG``
   * - ``ARMED``, ``RUN``, ``DRAIN``
     - ``ARMED``
   * - ``STOPPING``
     - ``CONFIG``

``INIT`` cannot meet a soft reset, because no register write completes in it. In ``RUN``,
``DRAIN`` and ``STOPPING`` the sequencer sends the stop to the tiles in ``S``, wherever they
are in the period.
This stop is not a lockstep error. A lockstep error that the tiles report in the third cycle
after ``S`` is not counted, because the tiles report the mid-period stop in that cycle.

At the ports:

* every frame whose strobe was accepted before ``S`` is lost. No packet of it leaves, and a
  packet in progress is cut: ``o_up_valid`` is low from the cycle after ``S`` until the next
  packet, which is whole;
* this includes a frame whose flags are read in ``S-1``, ``S`` or ``S+1``. A frame read in
  ``S-1`` leaves the core in ``S`` and is dropped there, and a frame read in ``S`` does not
  leave. The flag read and the egress captures of ``S+1`` are formed from the state after
  the soft reset, in which no frame is in flight, so nothing is read or captured in ``S+1``;
* the event of a strobe or of an empty expected cycle at the pins in cycle ``S-2`` is
  classified in ``S-1`` and reaches its counter in ``S``, where the soft reset clears it with
  the counter;
* a strobe at the pins in cycle ``S-1`` is classified in ``S``, and is neither accepted nor
  counted. An expected cycle at the pins in ``S-1`` without a strobe is not counted as
  missing either;
* a strobe at the pins in cycle ``S`` or later meets the state after the soft reset. In
  ``ARMED`` the strobe at the pins in cycle ``S`` is accepted, starts the array and is
  period 0. The first frame after a soft reset never carries the tag-gap flag;
* the register file is not reset, so a register access in any cycle around ``S`` is served.

Self-test
---------

The self-test sends a golden frame, held on chip, through the gain stage, the array and the
egress, and compares a CRC of its latents with the expected signature in ``SIGNATURE`` of
the golden frame's bank. It
runs while the block runs and takes one frame slot.

The host starts it by writing 1 to ``CMD`` bit 1. The command acts in the same cycle as a
soft reset would (``S`` in `Soft reset`_). It is accepted when the state is ``RUN`` and no
self-test is busy. Otherwise it is refused: ``STATUS`` bit 7 is set and ``SELFTEST_STATUS``
keeps its value. A write with both ``CMD`` bits set gives a soft reset only, and the
self-test command is neither accepted nor refused. Once accepted, ``SELFTEST_STATUS`` reads
busy, and done, pass and fail are cleared.

The golden frame takes the first expected strobe of ``RUN`` at the pins in cycle ``S`` or
later, which we call the golden slot:

* a strobe in the golden slot is checked as an expected strobe, so a tag gap counts in
  ``TAG_ERRORS``, but it is displaced, not accepted. ``DISPLACED`` counts and ``DROPPED``
  does not. Its tag becomes the previous tag, so the next front-end frame is compared with
  the displaced strobe's tag plus one;
* with no strobe in the golden slot, ``MISSING`` counts and the previous tag is kept, as for
  any missing frame;
* the golden frame is accepted in the slot. Its tag is the displaced strobe's tag, or the
  previous tag plus one when the strobe is missing. It carries the self-test flag, and the
  tag-gap flag when the displaced strobe had a tag gap;
* the four golden words replace the input words of the slot. They are corrected on the way
  and go through the gain and mask stage and the edge links like front-end words, with the
  edge timing of `Array timing`_;
* a strobe one to three cycles after the golden slot is an in-frame strobe, and the golden
  frame then carries the invalid flag.

The golden frame leaves the uplink as an ordinary packet with header flag bit 3 set, at the
latency of any frame. In the trigger variant it leaves the core in the same cycle and is
neither stored nor read out.

The signature is the CRC-16 with polynomial ``0x1021`` and initial value ``0xFFFF``, without
final XOR or reflection (known as CRC-16/CCITT-FALSE, which gives ``0x29B1`` for the ASCII
string ``123456789``). It is taken over latent bytes 0 to 15 of the frame as it leaves the
core, in that order and MSB first, so an invalid golden frame is checked with zero latents.
The result is:

* pass when the signature equals ``SIGNATURE`` and no golden word read for the frame had an
  uncorrectable error, otherwise fail;
* in ``SELFTEST_STATUS`` and ``SIGNATURE_SEEN`` from the cycle after the golden frame's
  uplink header, with busy clear and done set, and counted in ``SELFTEST_PASS`` or
  ``SELFTEST_FAIL`` one cycle later.

Golden word 0 is read from the golden frame table in the cycle after the command is
accepted and is held until the golden slot. With the golden slot in cycle ``G`` at the pins,
word ``k`` of 1 to 3 is read in cycle ``G+k+1``. All four are frame reads, which a due scrub
waits for (see `Configuration tables`_).
An error in word 0 is corrected, written back and counted in ``ECC_CORRECTED`` or
``ECC_UNCORRECTED`` at that early read, even for a self-test that is dropped later. An
uncorrectable word 0 makes the self-test fail when its result comes. The state stays ``RUN``
until the slot, and table commands are refused outside ``CONFIG``, so the table cannot be
written under the held word.

Only one self-test is in flight. A command while one is busy is refused. When the sequencer
leaves ``RUN`` before the golden slot, the self-test is dropped: busy clears, done stays
clear and neither ``SELFTEST_PASS`` nor ``SELFTEST_FAIL`` counts. A soft reset clears
``SELFTEST_STATUS`` and drops a golden frame in flight with the other frames.

Hitless reload
--------------

A new network can be loaded while the array keeps running the old one. The host writes the
new program and settings into the bank that is not active (the shadow bank) and then
requests a swap. The swap takes effect at a period boundary: every frame before it is
computed, timed and scored entirely by the old bank, and every frame from it on by the new
bank, each at the fixed latency of its own bank. No frame is dropped, marked invalid or
reordered by the swap.

Banked settings
^^^^^^^^^^^^^^^

Each bank holds one network. Its settings have one copy per bank, each held in triplicated
flops like any configuration register:

.. list-table::
   :header-rows: 1

   * - Setting
     - Address
   * - ``CTRL`` bit 1 (``LATENT_SIGNED``)
     - ``0x0002``
   * - ``EGRESS_PERIODS``, ``EGRESS_STEP``
     - ``0x0009``, ``0x000A``
   * - ``SIGNATURE``
     - ``0x000C``, ``0x000D``
   * - ``PROLOGUE``, ``KERNEL_ID``, ``SOURCE_ID``
     - ``0x0026`` to ``0x0028``
   * - ``LINK_CFG``
     - ``0x0060`` to ``0x006F``
   * - ``SCORE_MEAN``, ``SCORE_WEIGHT``, ``SCORE_SHIFT``, ``THRESHOLD``, ``PRESCALE``
       (trigger variant)
     - ``0x0100`` to ``0x0122``

Every setting that the mapper writes for a network is in this list, together with the
schedule and weight words of the bank. ``II``, the gain and mask table, the golden frame
table and the control registers have one copy, because II is the frame rate of the detector
and the gains are its calibration. A read or write of a banked address reaches the copy of
the bank in ``HOST_BANK``. Reset sets both copies to the reset value of the register.

The write rules of a copy depend on whether its bank is active:

.. list-table::
   :header-rows: 1

   * - Copy
     - ``CONFIG``
     - Other states
   * - active bank
     - written
     - ``EGRESS_PERIODS``, ``EGRESS_STEP``, ``PROLOGUE``, ``KERNEL_ID``, ``SOURCE_ID`` and
       ``LINK_CFG`` are refused. ``CTRL`` bit 1, ``SIGNATURE`` and the scorer registers are
       written, as in a block without banks.
   * - shadow bank
     - written
     - written, except while a swap is pending or in progress, when every write is refused

A refused write keeps the register's value and sets ``STATUS`` bit 5. A write to ``CTRL``
always writes bit 0 (``RUN``). When its bit 1 is refused, bit 1 keeps its value, and
``STATUS`` bit 5 is set only if the written bit differs from it. The range checks of
`Registers`_ apply to every copy.

A bank program occupies words 0 to 127 (bank 0) or 128 to 255 (bank 1) of every schedule and
weight memory. It is a prologue of ``PROLOGUE`` periods, words ``0`` to
``PROLOGUE * II - 1`` of the bank, followed by the kernel of one period at words
``PROLOGUE * II`` to ``PROLOGUE * II + II - 1``. A bank fits when
``(PROLOGUE + 1) * II <= 128``. ``KERNEL_ID`` names the kernel of the bank, and
``SOURCE_ID`` the kernel from which its prologue was built. Both are written by the host from
the mapper's output, and the block only compares them.

Swap
^^^^

The host requests a swap by writing 1 to ``SWAP`` bit 0. The request acts in cycle ``S``
(see `Soft reset`_). It is refused when any of the conditions below holds in ``S``. A
refused request changes nothing but ``SWAP_REFUSED``, which then holds every reason that
applied, each as its own bit. A request that is taken clears ``SWAP_REFUSED``.

.. list-table::
   :header-rows: 1

   * - ``SWAP_REFUSED`` bit
     - Condition
   * - 0
     - The state is not ``RUN``.
   * - 1
     - A swap is pending or in progress, or a memory command is busy. A command taken in
       ``RUN`` could otherwise land after the boundary, in the bank that has become active.
   * - 2
     - The shadow bank's ``SOURCE_ID`` differs from the active bank's ``KERNEL_ID``.
   * - 3
     - The shadow bank's ``PROLOGUE`` is less than the active bank's ``EGRESS_PERIODS``, so
       frames of the old bank would outlive the prologue.
   * - 4
     - The shadow bank does not fit (``(PROLOGUE + 1) * II > 128``), or its
       ``EGRESS_STEP`` is above II-3.
   * - 5
     - With ``egress_time = II * EGRESS_PERIODS + EGRESS_STEP`` of each bank, the shadow
       bank's egress time is more than II-16 cycles earlier than the active bank's. Two
       frames would then reach the egress less than 16 cycles apart, or out of order.
   * - 6
     - The shadow bank is not clean (see `Shadow bank`_).

A request that is taken makes the swap pending from ``S+1``. The swap is taken by the first
period whose frame slot at the pins (the expected strobe of ``RUN``) falls in cycle ``S`` or
later. We call that period the boundary. From the boundary on:

* the shadow bank becomes the active bank, ``BANK`` reads its number, and ``SWAP_COUNT``
  counts one;
* the frame of the boundary period, and of every later period, is a frame of the new bank.
  Its input words go to the edge links with the ``LINK_CFG`` of the new bank, and its token
  records the bank;
* in period ``k`` of the prologue, with the boundary as period 1, step ``s`` of every tile
  executes word ``(k - 1) * II + s`` of the new bank. From period ``PROLOGUE + 1`` on, the
  tiles execute the kernel, word ``PROLOGUE * II + s``. With ``PROLOGUE`` 0 the kernel runs
  from the boundary;
* every frame is captured, flagged and sent with the ``EGRESS_PERIODS`` and
  ``EGRESS_STEP`` of its own bank, so its packet leaves at the latency of its bank given in
  `Latent uplink`_. Frames of the two banks leave in frame order;
* the uplink header, the readout header and the scorer take the bank of the frame, not the
  active bank at the time they are formed (see `Back end by bank`_).

The mapper writes prologue period ``k`` with the old kernel's operations of stage ``k`` and
later and the new kernel's operations of the stages before ``k``. A prologue is valid only
after the kernel whose ID is its ``SOURCE_ID``, and only if it lasts at least as many
periods as that kernel's frames stay in flight, which refusal bits 2 and 3 enforce.

The swap is in progress from the boundary for ``PROLOGUE + 2`` periods. The last two
periods cover the back end of the last old frame, which may still read the old bank's
settings. A stop of the tiles (a configure request, an off-phase strobe whose drain ends, or
a soft reset) ends the prologue and the swap in progress. The new bank stays active, and the
next start from ``ARMED`` runs its kernel from period 0, as every start does.

A pending swap whose boundary does not come in ``RUN`` is cancelled: in the first cycle in
which the state is not ``RUN`` (after a configure request, an off-phase strobe or a soft
reset), or when a double error is found in the shadow bank while the swap is pending.
Nothing changes, and ``SWAP_STATUS`` bit 4 reports it. A double error found in the boundary
cycle itself does not stop the swap, and it makes the new active bank not clean.

The largest active ``EGRESS_PERIODS`` from which a swap can be taken follows from refusal
bits 3 and 4, because the shadow's ``PROLOGUE`` must be at least that value and its bank
must still fit:

.. list-table::
   :header-rows: 1

   * - II
     - Largest active ``EGRESS_PERIODS``
   * - 16 to 18
     - 6
   * - 19 to 21
     - 5
   * - 22 to 25
     - 4
   * - 26 to 32
     - 3
   * - 33 to 42
     - 2
   * - 43 to 64
     - 1

In ``CONFIG`` the host selects the active bank directly by writing ``BANK``, with no prologue
and no check. II does not change in a swap.

Requests that meet a swap
^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Request
     - Swap pending
     - Swap in progress
   * - Configure request (``CTRL.RUN`` cleared)
     - cancelled
     - the prologue runs on in ``STOPPING`` until the tiles stop, and every frame in flight
       leaves invalid as usual
   * - Soft reset
     - cancelled
     - ended in ``S`` with the tiles
   * - Off-phase strobe
     - cancelled
     - the prologue runs on in ``DRAIN`` until the tiles stop, and the frames in flight leave
       valid
   * - Self-test command
     - independent. A golden frame in the boundary period or later belongs to the new bank
       and is compared with its ``SIGNATURE``
     - independent, as for a pending swap
   * - Host write to a shadow setting or memory word
     - refused
     - refused
   * - Second ``SWAP`` request
     - refused (bit 1)
     - refused (bit 1)
   * - ECC alarm
     - flags every frame in flight, as usual
     - flags every frame in flight, of both banks

Shadow bank
^^^^^^^^^^^

A bank is clean once the scrub pointer has moved on 512 times, a full pass over every word of
both memories, since the last host write to that bank, with no double error found in it
since that write. Each bank has its own clean state. A host write to a bank is a memory
write command to one of its words that the register file sends to the tiles, or a write to
one of its banked settings that is taken, ``CTRL`` counting only when bit 1 changes. Writes in
``CONFIG`` count. Both banks are clean when ``INIT`` ends, because zeroing writes every word.
A double error found by scrub in a bank, active or not, makes that bank not clean. The clean
state is control and is held in triplicated flops.

The first double error found by scrub in the shadow bank is recorded: ``FAULT_ADDR`` holds the
word address (bit 7 being the bank) and ``FAULT_WHERE`` the lowest-numbered tile that found it
and the memory. ``SWAP_STATUS`` bit 6 says a record is held, and later findings are not
recorded until ``SWAP`` bit 1 clears it. The finding is also counted in ``ECC_UNCORRECTED``
like any scrub finding, and it flags no frame. After the host rewrites the word, the bank is
clean again one full pass later, when no double error is found.

In ``RUN`` the host reaches the shadow bank's memories with the memory commands of
`Memory access`_, with ``MEM_ADDR`` bit 7 naming the shadow bank. A command waits for the
reserved step of the next period and takes that step's maintenance slot. The slot's scrub read
or rewrite then moves to the next slot, and the scrub pointer holds (see
`Reserved step and maintenance`_). A command completes within ``II + 12`` cycles of
``MEM_CMD``. A command to the active bank, or to the gain or golden frame table, is refused
outside ``CONFIG``, and so is every command while a swap is pending or in progress. A
command that is waiting when the tiles stop (a stop sync or a soft reset) completes once the
tiles have stopped.

Back end by bank
^^^^^^^^^^^^^^^^

Bit 4 of the uplink header and bit 5 of the readout header give the frame's bank. The scorer
scores each frame with the ``LATENT_SIGNED``, means, weights, shift and threshold of the
frame's bank, and applies the ``PRESCALE`` of that bank. The prescale count is one count
across a swap, so the first passing frame of the new bank continues the count of the old
one. The self-test compares the golden frame's signature with the ``SIGNATURE`` of the golden
frame's bank.

Swap registers
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - ``0x0044``
     - ``SWAP``
     - WO
     -
     - Writing 1 to bit 0 requests a swap. Writing 1 to bit 1 clears the fault record. Both
       act in ``S``, the clear first, and a clear meeting a new finding in one cycle leaves
       the finding recorded. Bits read 0.
   * - ``0x0045``
     - ``SWAP_STATUS``
     - RO
     - 0
     - Bit 0 pending, bit 1 in progress, bit 2 active bank, bit 3 shadow bank clean, bit 4
       the last taken request was cancelled, bit 5 the last taken request reached its
       boundary, bit 6 fault recorded. Bits 4 and 5 are cleared by the next request that is
       taken.
   * - ``0x0046``
     - ``SWAP_REFUSED``
     - RO
     - 0
     - Reasons of the last refused request (see `Swap`_), cleared by a request that is
       taken.
   * - ``0x0047``
     - ``SWAP_COUNT``
     - RO
     - 0
     - Swaps taken, modulo 256.
   * - ``0x0048``
     - ``FAULT_ADDR``
     - RO
     - 0
     - Word address of the recorded double error, bit 7 the bank.
   * - ``0x0049``
     - ``FAULT_WHERE``
     - RO
     - 0
     - Bits 3:0 tile, bit 4 memory (0 schedule, 1 weight).

A soft reset cancels a pending swap and ends one in progress. It keeps the active bank, the
clean states, ``SWAP_COUNT``, ``SWAP_REFUSED`` and the fault record.

Trigger variant
---------------

``rp_trigger_top`` is the shared core with a scorer and a raw-frame pipeline in place of the
latent uplink. Every latent frame that leaves the core, self-test frames included, gets one
trigger output at a fixed latency. The raw cell values of every accepted front-end frame are
kept in a SECDED-protected store of 32 slots until the decision of that frame is known, and
frames with trigger bit 1 are read out as packets on a 16-bit valid/ready port. The variant
has the parameters, inputs, reset synchronizer and I2C pins of ``rp_encoder_top``, and the
``VARIANT`` register reads 1.

Ports of ``rp_trigger_top``
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The ports below replace ``o_up_data``, ``o_up_valid`` and ``o_up_first``. Every output comes
from a register.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_trig_valid``
     - out
     - 1
     - High for one cycle per latent frame leaving the core, at the latency given in
       `Trigger timing`_.
   * - ``o_trig_bit``
     - out
     - 1
     - Trigger decision.
   * - ``o_trig_tag``
     - out
     - 8
     - Frame tag.
   * - ``o_trig_score``
     - out
     - 8
     - Score of the frame.
   * - ``o_trig_flags``
     - out
     - 5
     - Bit 0 invalid, bit 1 ECC alarm, bit 2 tag gap, bit 3 self-test (as in `Flags`_), bit 4
       overflow.
   * - ``o_ro_data``
     - out
     - 16
     - Readout word.
   * - ``o_ro_valid``
     - out
     - 1
     - Readout word valid.
   * - ``i_ro_ready``
     - in
     - 1
     - The consumer takes the word. A word is transferred in a cycle with ``o_ro_valid`` and
       ``i_ro_ready`` both high.
   * - ``o_ro_first``
     - out
     - 1
     - High with the header word of a packet.
   * - ``o_ro_last``
     - out
     - 1
     - High with the trailer word of a packet.

Score and decision
^^^^^^^^^^^^^^^^^^

The score of a frame is computed from its 16 latents ``z_i``, the means ``m_i``
(``SCORE_MEAN``) and the weights ``w_i`` (``SCORE_WEIGHT``, unsigned):

* ``sum = w_0 * (z_0 - m_0)^2 + ... + w_15 * (z_15 - m_15)^2``, exact (it fits 28 bits);
* ``score = min(255, sum >> SCORE_SHIFT)``, where the shift truncates.

With ``CTRL.LATENT_SIGNED`` set, latents and means are two's complement bytes, otherwise they
are unsigned. The setting is taken when the frame leaves the core. A frame passes when
``score > THRESHOLD``.

The prescale counter is 0 after reset and after a soft reset. It advances on the decision of
every front-end frame, whatever its score and flags, and returns to 0 when the advanced value
reaches ``PRESCALE``, so ``PRESCALE`` 0 and 1 both keep it at 0. Self-test frames do not
advance it. A value of ``PRESCALE`` below the counter takes effect at the next advance, which
returns the counter to 0.

.. list-table::
   :header-rows: 1

   * - Frame
     - Trigger bit
     - Prescale
   * - Front-end frame, not invalid
     - 1 when it passes and the counter was 0 for this frame
     - advances
   * - Front-end frame with the invalid flag
     - 0
     - advances
   * - Self-test frame
     - 0
     - holds

The score is computed and shown for every frame. A frame with the ECC-alarm flag keeps its
computed decision and carries the flag.

Trigger timing
^^^^^^^^^^^^^^

The trigger output of a frame is high 22 cycles after the cycle in which the frame leaves the
core, which is one cycle before the encoder would send its uplink header. Counted from cycle 0
of the frame at the pins, the trigger output is in cycle
``START_LAT + egress_time + 1 + ALARM_LAT + 1 + 22``, that is ``egress_time + 31``, with
``egress_time`` as in `Latent uplink`_. The latency from the last input word (cycle 3) to the
decision is ``egress_time + 28`` cycles, so a schedule with ``egress_time`` up to 68 keeps it
within 96 cycles.

The scorer works through the latents one per cycle and takes a new frame every 16 cycles. The
core leaves at most one frame per period and II is at least 16, so frames never come closer.

Raw-frame store
^^^^^^^^^^^^^^^

The raw cell values of a front-end frame (the pin values, before gain and mask) are written
into the store as they arrive, one 160-bit input word per row with 9 check bits, four rows per
slot. Cell ``j`` of the 640-bit raw frame is bits ``[10j+9:10j]``. Self-test frames are not
stored.

Word ``k`` of a frame reaches the pipeline in cycle ``2+k`` of the frame and is written into
the store, with its check bits, in cycle ``3+k``. Word 0 takes the
lowest free slot, and words 1 to 3 are written into the slot of the word 0 before them. A raw
word with no word 0 since the last word 3 is not written. A slot is taken from the cycle after
its word 0 arrives. It is free again from the cycle of the frame's trigger output when the
decision does not queue the frame, and otherwise from the cycle in which the trailer of its
packet is first presented, so a word 0 in that cycle can take it. A frame whose word 0
arrives when all 32 slots are taken is not stored.

In arrival order, the pipeline records for every front-end frame the slot and whether the
frame was stored. Each decision of a front-end frame takes the oldest record, so a decision
always acts on its own frame, including a frame that was not stored.

.. list-table::
   :header-rows: 1

   * - Case at the decision
     - Action
     - Overflow flag
   * - Self-test frame
     - none
     - 0
   * - Frame not stored
     - none
     - 1
   * - Stored, trigger bit 0
     - slot freed
     - 0
   * - Stored, trigger bit 1, derandomizer not full
     - slot queued in the derandomizer
     - 0
   * - Stored, trigger bit 1, derandomizer full
     - slot freed
     - 1

The trigger bit is not changed by an overflow. The derandomizer holds 16 frames, not counting
the packet being read out. A frame counts in it from the cycle of its trigger output to the
cycle before its header is first presented, and a decision finds it full when 16 frames count
in it in the cycle before that decision's trigger output.

Readout
^^^^^^^

Each queued frame is read out, in queue order, as a packet of 42 words.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Contents
   * - header (``o_ro_first``)
     - ``[15:8]``
     - frame tag
   * -
     - ``[7:6]``
     - zero
   * -
     - ``[5]``
     - bank of the frame
   * -
     - ``[4:0]``
     - flags of the frame's trigger output
   * - raw word ``n`` (``n`` = 0 to 39)
     - ``[15:0]``
     - bits ``[16n+15:16n]`` of the raw frame
   * - trailer (``o_ro_last``)
     - ``[15:2]``
     - zero
   * -
     - ``[1]``
     - an uncorrectable error was found while the frame was read from the store
   * -
     - ``[0]``
     - a single error was found and corrected

The flags of a queued frame can only have bits 1 and 2 set, because a queued frame is a valid
front-end frame that was stored and queued. The header bits wait in the derandomizer with
their own check bits, and an error there is reported in the trailer like a store error.

The port follows the usual valid/ready rules:

* a presented word is held, with ``o_ro_first`` and ``o_ro_last``, until it is taken;
* the next word of a packet is presented in the cycle after the previous one is taken, so a
  packet has no gaps;
* the header of a frame that reaches an idle readout is presented 3 to 7 cycles after the
  frame's trigger output, and the readout is never idle while a frame whose trigger output was
  8 or more cycles earlier waits in the derandomizer.

Store reads take the port only in cycles without a raw-frame write, and each row is read while
the row before it is sent, so the readout never waits for the store. A read is issued only once
the row read before it has been taken for sending. The consumer sets the
rate. Readout backpressure only fills the derandomizer, and nothing in the frame path waits for
it.

Reset, soft reset and configuration
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A hard reset clears the scorer, the records, the slots, the derandomizer, the readout, the
counters and the configuration registers. The store contents are not cleared, and no slot is
read before it has been written again.

A soft reset (``CMD`` bit 0) clears the records, the derandomizer, the readout and the
prescale counter, and frees every slot. The variant's configuration registers and counters
keep their values. In the cycle in which the soft reset acts on the core:

* no raw word is written and no decision takes effect;
* every trigger output due after that cycle is lost, along with the frames in flight in the
  core;
* a readout word presented in that cycle can still be taken, ``o_ro_valid`` is low from the
  next cycle on, and a packet it cuts is not resumed. The next packet starts with its header.

Clearing ``CTRL.RUN`` does not touch the store. Frames still in flight leave with the invalid
flag and trigger bit 0, and frames already queued are read out through ``CONFIG``.

Trigger registers
^^^^^^^^^^^^^^^^^

The variant registers are configuration held in triplicated flops, except ``RAW_STATUS`` and
the counters. Every configuration register resets to 0 and is banked: a read or write reaches
the copy of ``HOST_BANK`` under the rules of `Banked settings`_, so the active copy can be
written in any state. A write to the active copy takes effect for the latents scored after
it, so a frame being scored during a write can mix old and new values. Each frame is scored
with the copy of its own bank.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - ``0x0100`` to ``0x010F``
     - ``SCORE_MEAN``
     - RW
     - 0
     - Mean ``m_i`` of latent ``i`` at ``0x0100 + i``.
   * - ``0x0110`` to ``0x011F``
     - ``SCORE_WEIGHT``
     - RW
     - 0
     - Weight ``w_i`` of latent ``i`` at ``0x0110 + i``, unsigned.
   * - ``0x0120``
     - ``SCORE_SHIFT``
     - RW
     - 0
     - Bits 4:0 right shift of the sum. Bits 7:5 read 0. A write takes bits 4:0 and is not
       refused for bits 7:5.
   * - ``0x0121``
     - ``THRESHOLD``
     - RW
     - 0
     - A frame passes when its score is above this value.
   * - ``0x0122``
     - ``PRESCALE``
     - RW
     - 0
     - Prescale ``N``. 0 and 1 keep every passing frame.
   * - ``0x0123``
     - ``RAW_STATUS``
     - RO
     - 0
     - Bits 4:0 derandomizer occupancy (0 to 16), bit 5 a packet is in progress (from its
       header being presented until its trailer is taken).
   * - ``0x0130``
     - ``CNT_TRIGGERS``
     - RO
     - 0
     - Trigger outputs with trigger bit 1, overflow or not.
   * - ``0x0132``
     - ``CNT_PASSED``
     - RO
     - 0
     - Front-end frames with a score above ``THRESHOLD``, invalid frames included.
   * - ``0x0134``
     - ``CNT_OVERFLOW``
     - RO
     - 0
     - Trigger outputs with the overflow flag.
   * - ``0x0136``
     - ``CNT_RAW_CORRECTED``
     - RO
     - 0
     - Packets whose trailer has bit 0 set.
   * - ``0x0138``
     - ``CNT_RAW_UNCORRECTED``
     - RO
     - 0
     - Packets whose trailer has bit 1 set.

The counters are 16 bits wide, low byte first, and saturate. A read of a counter's low byte
keeps a copy of its high byte, and a later read of the high byte returns that copy, so the two
bytes of one value are read together. Each counter keeps its own copy, taken at the last read
of its low byte. Reset clears the copies to 0, and a soft reset keeps them. A packet cut by a
soft reset is not counted. Other addresses from ``0x0100`` to ``0x01FF`` read 0.

Testbench shortcuts
-------------------

Most top-level tests load configuration registers into all three copies of their
triplicated flops and load memories as whole codewords, to keep simulation short. One
top-level test (``top_i2c_config``) writes registers, the gain table, the golden frame and
one tile's memories over I2C and reads them back. The tests of requests that meet a swap
give the soft reset and the self-test command by setting one bit of the register file's
command strobe register in all three copies at a falling clock edge, so the command acts in
that cycle as it would in ``S`` of a ``CMD`` write.
