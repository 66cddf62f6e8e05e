Rockpool-AE microarchitecture
=============================

The block is a Raw-style static network of 4x4 tiles. Every tile runs its own schedule from
its own memory, one step per cycle, in lockstep with the others, and every link is
registered at its destination tile. Nothing stalls, so every latency below is a constant.
The design follows the static network of the Raw processor ("The Raw Microprocessor: A
Computational Fabric for Software Circuits and General Purpose Programs", section 5.2), less
its flow control and dynamic networks.

Cycle numbers are relative to the cycle in which a strobe is at the pins (cycle 0), as in
the interface specification.

Hierarchy
---------

.. code-block:: text

   rp_encoder_top / rp_trigger_top
     rp_rst_sync         (reset, three chains)
     rp_core
       rp_i2c_target
       rp_regfile
       rp_fe_port        (rp_cfg_table: gain table)
       rp_edge_reg x2    (E and S links at the array corners)
       rp_selftest       (rp_cfg_table: golden table, signature)
       rp_seq_swap
         rp_sequencer
         rp_swap_ctrl    (active bank, swap, clean states)
       rp_cfg_store      (rp_tmr_reg per register, two copies of the banked ones)
       rp_upset_mon
       rp_array          (read-back register, rp_secded_dec x2)
         rp_tile x16
           rp_tile_ctrl
           rp_tile_mem    (rp_ram_sp x2, rp_secded_dec x2, rp_tile_maint)
           rp_tile_switch
           rp_tile_compute
       rp_egress
     rp_uplink_fmt       (encoder)
     rp_scorer           (trigger)
     rp_raw_pipe         (trigger: rp_raw_store, rp_raw_queue x2, rp_raw_readout)

Frame pipeline
--------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Front end
     - Sequencer and tiles
   * - 0
     - strobe, tag and word 0 at the pins
     -
   * - 1
     - input register; strobe classified (accept, missing, off-phase, in-frame) into the
       event register
     - phase 0 of the period; start or drain decided from the sampled strobe
   * - 2
     - event register out; word stage and raw tap; gain word decoded (SECDED); pairs of the
       period's bank into the pair register
     - token written (phase 1); start and period sync copies leave the sequencer; SRAM read
       of step 0
   * - 3
     - gain multiply, round, saturate; pair selects of links 8 to 15 drive the corner
       registers
     - sync copies in the tile input registers (issue cycle of step 0); SRAM data out into
       the codeword register
   * - 4
     - pair selects of links 0 to 7 from the link register, and the corner registers of
       links 8 to 15, drive the tile inputs
     - SECDED decode into the decode register
   * - 5
     - word 0 in the edge input registers
     - step 0 executes (``START_LAT`` = 5)

Step ``s`` executes at phase ``s + 4`` of the sequencer (modulo II, in the next sequencer
period once ``s + 4`` reaches II).

At the other end, ``C`` is the cycle of the second egress capture, the execution cycle of
step ``EGRESS_STEP+1`` of the egress period:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Sequencer
     - Egress and back end
   * - ``C - 1``, ``C``
     - ``o_eg_cap[0]``, ``o_eg_cap[1]``
     - capture registers load the E outputs of column 3
   * - ``C + ALARM_LAT``
     - token from the read register (``o_tok_rd``, ``o_token``)
     - frame register loads the tag and flags, captures cleared for an invalid frame
   * - ``C + ALARM_LAT + 1``
     -
     - frame leaves the core (``o_frame_valid``) into the uplink formatter, the scorer and the
       self-test check register
   * - ``C + ALARM_LAT + 2``
     -
     - uplink header at the pins
   * - ``C + ALARM_LAT + 23``
     -
     - trigger output at the pins

Tile pipeline
-------------

A step's read is issued two cycles before it executes, and its SRAM access is made one
cycle earlier still. The macro's clock-to-output is about half the period at the slow
corner, so the read data goes straight into a codeword register (``code_r``, both memories)
with no logic in between. The SRAM data is out in the issue cycle and ``code_r`` takes it at
the end of that cycle. The codeword is decoded in the next cycle, at the end of which the
corrected word is registered (decode stage). In the
execution cycle ``E`` the registered control fields drive the crossbar and the lanes. The
control fields of the decode register and the uncorrectable-error flag are triplicated, and
the weights and requant coefficients are single. The codeword register is single too,
because a flip in it is a single error that the decoder corrects. The multiply stage
registers the products at the end of ``E``, the accumulate stage updates the lane
accumulators or the captures at the end of ``E+1``, and the requantizer registers its
product at the end of ``E`` and writes its result into the output buffer at the end of
``E+1``. The control that travels with the accumulate and requant stages is triplicated.

The step rules of ``rp_tile_ctrl`` are written once, as a function of the run bit, the step,
the voted syncs and II. Applied to the counter state, they give the next counter state and the
lockstep error. To read one cycle ahead, they are applied again to the next state of the
counter and to the sync copies at the tile input, which the copy registers take at the end of
the cycle (``o_rd_en``, ``o_rd_addr``). The read of the first application is the step issued
in the cycle, and the assertions check that it equals the read-ahead of the cycle before.

The read address is the bank base plus the step. The base arrives in three copies beside the
syncs and is held in copy registers and voted like them. The sequencer moves it one cycle
ahead of the period sync, so in the sync's arrival cycle, when the read of step 0 leaves, the
copy registers already hold the new base. The read-ahead therefore adds the voted base of the
copy registers to the next counter state, which does not depend on the sync inputs, and the
sync at the input only selects between that sum and the base alone for step 0. No adder sits
behind the broadcast inputs. The
counter, the run bit and every output seen outside the tile keep the timing of the copy
registers. The read address of step ``s`` wraps at II by compare. In the SRAM cycle of step
II-1 the port is free for maintenance and the decode register loads an idle word.

The maintenance logic does not act on the decoder outputs directly. A check stage registers,
one cycle after the decode, the location of a single error, its correct value and whether the
word was read at all. The pending correction, rewrite watch and stuck-bit block are updated
from it. A read therefore passes the SRAM access, the codeword register (decode) and the
check stage, and a tag in ``rp_tmr_reg`` travels with it to each (``u_stage``, ``u_word``).

The codeword register is needed for timing. A layout of the tile without it (``make
pnr-unit``) missed setup by 0.21 ns at the slow corner after global route, on the path from
the weight SRAM through the decoder into the check stage, with paths into the decode register
near -0.24 ns during repair. ``make synth-tile`` gave these slow-corner figures before
placement, on the revision that introduced the register:

.. list-table::
   :header-rows: 1

   * - Path
     - Without the register
     - With the register
   * - worst path from the SRAM data pins
     - 3.89 ns of logic to the check stage, slack 1.08 ns
     - 0.29 ns of read-back gating to ``o_mem_code``, slack 4.73 ns
   * - worst path into the decode register
     - from the SRAM, slack 1.61 ns
     - from ``code_r``, slack 6.49 ns
   * - worst path into the check stage
     - from the SRAM, slack 1.08 ns
     - from ``i_ii`` through the read-ahead, slack 3.29 ns
   * - worst register-to-register path of the tile
     - into the check stage, slack 1.08 ns
     - into a capture register, slack 3.42 ns

The row into the check stage includes paths that start at a tile input, and the constraints
of that revision took 30 % of the period from every input as input delay. The path from
``i_ii`` is one of these. In the design as it stands the II register of ``rp_tile_ctrl`` cuts
it, and the table was not measured again. The last row is the worst slack of the synthesis
report, which covers only paths that start at a flop or at a macro clock pin, so it can be
larger than the figure into the check stage.

A host command read uses the same port. The raw codeword of the read memory is gated onto
the read-back output and registered in the tile in the cycle after the access, and
``rp_array`` ORs the tiles into its read-back register and corrects the word behind it. We
register the codeword in the tile because a layout of the tile (``make pnr-unit``) with the
gating feeding the array register directly missed setup by 0.48 ns on that path after global
route. A command read therefore reaches the register file four cycles after
the command is at the array input.

Maintenance
^^^^^^^^^^^

The sequencer owns the maintenance timing, the scrub pointer and the zeroing walk, each in an
``rp_tmr_reg``. For every slot it sends a maintenance sync (``maint_t``) in three copies. The
copies pass through the sequencer's output register and one copy register in every tile,
the same depth as the period syncs, and ``rp_tile_ctrl`` votes them.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``slot``
     - the tile memory port is given to maintenance in the cycle the sync reaches the tile
       input, one cycle before the tile's copy register holds it
   * - ``zero``
     - the slot writes the zero codeword into both memories (``INIT`` only)
   * - ``arm``
     - a correction pending in the tile is armed for the next slot
   * - ``addr``
     - scrub word and memory, memory in the LSB

A tile keeps only its pending-correction record, its stuck-bit record and the check stage.
The pending record carries an armed flag, and the three copies of that flag leave the tile
at once. ``rp_array`` ORs each copy over the tiles into its own register, and the sequencer
votes them. The cycles below count from the cycle ``X`` in which the sequencer forms a slot.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Sequencer
     - Tile
   * - ``X``
     - slot formed: every ``INIT`` cycle, phase II-1 of a running period, or count 31 of the
       stopped counter except in a start cycle; ``arm`` is set when no tile reports an armed
       correction
     -
   * - ``X+1``
     - copies leave; the pointer moves on unless a tile reports an armed correction or a
       memory command is at the array input
     - SRAM access of the slot: rewrite if armed, else scrub read
   * - ``X+2``
     -
     - slot in the copy register: a pending correction is armed if ``arm``
   * - ``X+4``
     - armed report in the sequencer
     - check stage of the scrub read

A running slot is formed at phase II-1, so it reaches the tile input at phase 0 of the next
period, which is the SRAM cycle of step II-1, and the copy register at phase 1, the issue
cycle of step II-1. The armed report is back four cycles after the slot is formed, well
before the next slot, because the address travels with the slot and not with the period
sync, which leaves before the reserved step it follows. A correction recorded after a slot
waits for the next slot to be armed, and a slot that forms while a tile is armed arms
nothing, so every rewrite slot is followed by a slot in which every tile scrubs.

Commands keep the timing of the tile's command copy register, so a command at the tile input
in ``X+1`` takes the port in ``X+2``. The tile then gives up the slot's access in ``X+1``,
and the sequencer, which sees the command at the array input in that cycle, repeats the
slot. A command already on the port in ``X+1`` defers the slot's access to ``X+2``. Its
check stage is then one cycle later than usual, and the slot is not repeated.

A rewrite is followed by two cycles in which no correction is recorded, because a read issued
just before it can still reach the check stage. The rewrite watch is armed in the second of
them. A command write cancels a read of the same word in any of the three stages: in the
SRAM stage through the ``written`` flags of the word tag, in the decode stage and in the check
stage by comparing the command with the stage's address.

The stopped counter is cleared while the tiles run and during zeroing, so the first stopped
slot comes 32 cycles after the stop. A slot due in a start cycle is dropped, so no
maintenance access follows the start sync into the tiles, and a scrub read issued in the
cycle before step 0 is read is finished by the pipeline like any other read.

Flops that a single upset could turn into a lost or false alarm or answer are triplicated:
the uncorrectable-error flag of the decode register (``u_exec_ue``), the array alarm register
(``u_alarm``), the rewrite value, which travels in the check stage, the done and refused
flags of a memory command in the tile and in the array (``u_resp``), and the scrub and
stuck-bit event flags of the tile (``u_maint.u_event``).

Compute block
^^^^^^^^^^^^^

``rp_tile_compute`` works on the step in execution with two registered stages behind the
decode register. In ``E`` the lanes pick their operands and multiply, the requantizer picks its
source, multiplies it by ``rq_mult`` and takes the first two shift steps, and the partner and
capture-send operations act. In ``E+1`` the products are accumulated and the requant value
finishes its shift and is rounded and saturated.
A capture send lands in the output buffer at the end of ``E`` and a requant byte at the end of
``E+1``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Logic
     - Written at the end of the stage
   * - ``E``
     - operand select and eight 9x6 multiplies, requant source select (8 lanes, 2 captures),
       a 24x13 multiply and the shift steps by 16 and 8, partner load or partner add, capture
       send
     - lane products (14 bits each), requant window (17 bits) with its sign, overflow, guard
       and sticky flags, ``rq_shift[2:0]`` and ``rq_relu``, partner register, capture on a
       partner add, buffer word on a send
   * - ``E+1``
     - lane accumulate, or the group sums on the lane adders added into the captures, shift
       steps by 4, 2 and 1, clamp, round half to even, ReLU or signed saturation
     - lane accumulators or captures, one output buffer byte

The control that acts after ``E`` travels in two ``rp_tmr_reg`` instances: ``u_acc_ctrl``
holds the accumulate enable, group and clear, and ``u_rq_ctrl`` holds the requant valid bit and
``rq_dst``. These are the only fields used in ``E+1``, and none is used later, so the block
holds 7 control bits in 21 flops. Their mismatch flags are OR-ed into ``o_tmr_mismatch``.
Fields that act in ``E`` are used straight from the decode register of the tile memory, which
is triplicated already. The datapath is single: products, lane accumulators, captures,
partner, requant window and coefficients, and the output buffer.

Both stage registers load from the step in ``E`` and never from the step after it. The step
after step II-2 is the reserved step, whose idle word would otherwise cancel the accumulate or
the buffer write of a MAC or requant placed in the last usable step.

We made these choices for area:

* One bank of eight 24-bit lane accumulators behind one clock gate, with no second bank and
  no serial reducer.
* The group sums borrow the lane adders. A step is either a lane step or a group step, so in
  a group step the four lane adders of a group form a chain, each adding its product to the
  sum of the lanes below it, and the lane accumulators do not load. Only the low 16 bits of
  the chain are used, which is exact for four 14-bit products. Against a separate tree of
  three adders per group this saves 0.009 mm2 (``make synth-tile``).
* The group sum is sign-extended into the 24-bit capture adder, which the partner add shares
  through a mux. The group accumulate has priority, so a partner add in the same cycle is
  lost.
* The two largest shift steps run in ``E`` behind the requant multiplier. The stage register
  then holds the 17 bits that the last three steps can still bring into the clamp, with the
  sign and the overflow, guard and sticky flags, in place of the 37-bit product. This saves
  18 flops. The requant path of ``E`` is 6.8 ns at the slow corner before placement
  (``make synth-tile``).
* There is no requant result register. The saturated byte goes straight into the buffer byte
  named by ``rq_dst``.
* The eight lane multipliers are written as radix-4 Booth (three partial products each), and
  the synthesis script maps the requant multiplier as Booth too.
* The requant shifter takes its largest step first and keeps only the bits that can still
  reach the 10-bit clamp. The dropped bits are compared with the sign into an overflow flag,
  so guard, sticky and rounding are unchanged.
* The output buffer is eight byte registers, each behind a clock gate. A byte is written when a
  send names its word or a requant names the byte, and the requant byte wins when both arrive in
  one cycle.

``o_cout`` is a 4:1 mux of the buffer words on ``ob_sel`` and feeds crossbar source 5
directly, so a word read in ``E`` crosses the mux, the crossbar and the link within the cycle.
The path ends at a link output of the tile, so the tile layout (``make pnr-unit UNIT=rp_tile``)
times it against the neighbour output limit.

Lockstep
^^^^^^^^

The sequencer sends three copies each of the start, stop and period syncs. Every tile
registers the copies once (equal depth for all tiles) and votes them. A period sync marks
the cycle in which the tile must issue the read of step 0. A running tile whose counter
would issue another step reloads to 0 and reports a lockstep error; a counter that wraps
without a sync is reported too. A start sync sets the tile running and issues the read of
step 0; a stop sync clears it at the same boundary, so the last period completes.

Hitless reload
--------------

The swap is held in ``rp_swap_ctrl``, which sits with the sequencer in ``rp_seq_swap``. Its
state is triplicated in ``rp_tmr_reg`` instances: the active bank (``u_bank``), the swap
(``u_swap``: pending, in progress, the period of the swap counted from the boundary as 1, and
the cancelled and taken bits), the base of the current period (``u_base``), the refusal
reasons (``u_refused``), ``SWAP_COUNT`` (``u_count``), the clean state of each bank
(``u_clean``: scrub advances since the last host write, saturating at 512, and no double
error since) and the fault record (``u_fault``). The checks that read settings are formed for
each bank and registered in ``u_checks``: the fit of the bank, its fit and egress step as a
shadow bank, and, with that bank active, the source ID, the prologue length and the egress
spacing of the other. The bank select comes after the register, so a check read after a
``BANK`` write or a swap describes the new pair of banks, and the products ``PROLOGUE * II``
and ``II * EGRESS_PERIODS`` stay off the request path. Both products are shift-and-add of
three bits.

The sequencer registers its own start checks (the ``II`` range and the egress periods and
step of each bank) in ``u_start_checks``, in the same cycle and from the same settings as
``u_checks``. The move from ``CONFIG`` to ``ARMED`` therefore reads every check of one set
of settings, a cycle after them. Because the settings change in the cycle after a register
write, the move also waits for a cycle with no register write (``i_reg_wr``) in it or in the
cycle before, so the settings it checked are the ones the block keeps in ``ARMED``. The swap
checks have no such guard. They rely on two register writes never landing in consecutive
cycles, which I2C cannot do, and ``rp_seq_swap`` asserts this.

The boundary is the first running period start in ``RUN`` from the cycle after the
request. ``rp_swap_ctrl`` forms the base of the starting period in that same cycle: the
kernel base of the active bank at a start, word 0 of the new bank at the boundary, and ``II``
more at every period start until the kernel base. The sequencer registers it into its three
sync copies, so the base reaches the tiles together with the period sync. A tile reads step
0 in the cycle its sync arrives, so ``rp_tile_ctrl`` takes the base of that read from a vote
of its input copies, and the base of every later step from its copy registers. The earlier
scheme, with the base a cycle ahead of the sync, cannot hold a swap, because a swap is taken
only when the state and the soft reset of the sync cycle allow it.

Every token holds the bank of its period. The sequencer keeps one set of capture and read
phases per bank. For bank ``b`` the frame in question is the one ``EGRESS_PERIODS`` of that
bank (one more for a wrapped capture) periods back, and bank ``b``'s phase applies only when
that token's bank is ``b``, so no search of the table is needed. The egress takes the frame's
bank from its token into its frame register, and ``rp_uplink_fmt`` puts it in header bit 4.
The self-test registers the bank with the latents (``check_bank_r``) and compares with the
signature of that bank. The front end loads the ``LINK_CFG`` pairs of ``i_bank`` into its
pair register (``u_link_cfg``) in every cycle and selects the link pairs from that register.
Counted from the strobe at the pins, ``i_bank`` changes in cycle 2 of a period and the
register in cycle 3, and both then hold until the same cycle of the next period. The E and S
selects act in cycles 3 to 6 and the W and N selects in cycles 4 to 7, so a frame whose
period takes the swap sends all four words with the new bank's pairs, and the frame before it
with the old bank's.

A host command to the shadow bank in ``RUN`` waits in the command copy registers of the
addressed tile (``rp_tile_mem``), which rewrite all three copies with the voted command in
every cycle. It takes the port in the access cycle of the next maintenance slot, in which no
execution read is made. The sequencer must hold the scrub pointer over that slot, and it
learns of the command from ``o_mem_req`` of ``rp_array``. The flag that a tile holds a waiting
command (``o_mem_wait``) leaves a register of the tile, because the command and sync inputs
that form it arrive in the broadcast class, too late to cross the array in the same cycle.
``rp_array`` ORs the tiles' flags into a register of its own, so the sequencer sees a wait from
the command's second cycle in the tile on. The first cycle is covered by the command request
at the array input of the cycle before, registered in ``rp_array`` and taken only while the
tiles run, because a command that reaches a stopped tile in a slot's cycle defers that slot
instead of taking it. From
``MEM_CMD`` to done takes at most ``II + 6`` cycles. Each tile reports the word and memory of a
scrub double error from its check register, and ``rp_array`` registers the lowest tile that
reports in the cycle.

In the trigger variant ``rp_scorer`` keeps both copies of its 35 setting bytes in
``g_bank[b]``. The frame's bank travels with the triplicated control state through the
difference, sum and decision stages, and selects the mean, weight, sign mode, shift,
threshold and prescale of that bank. One prescale count serves both banks. The raw pipe
stores the bank in the derandomizer's header entry beside the tag.

Reference-network scheduler
---------------------------

The reference network is mapped in two ways. At II 48 and 64 an exact modulo scheduler
written with CP-SAT (``dv/mapper/rp_sched.py``) decides the timing and every routing choice
that a fixed spatial shape leaves open. At II 32 that model does not finish, and a ring
template (``dv/mapper/rp_template.py``, see `Ring template at II 32`_) fixes the rings and
the partner exchange by construction, leaving CP-SAT only the input words.

Shape
^^^^^

* Convolution pixel (oy, ox) is computed in tile (oy, ox). The eight filters sit on the
  eight lanes, every non-padding tap is one broadcast MAC with lane accumulation, and eight
  requants write the tile's eight conv outputs into its four output buffer words (word q
  holds filters 2q and 2q+1). Padding taps are not executed.
* The dense layer runs in two blocks of eight tiles (columns 0-1 and columns 2-3). Each
  block turns a ring (the perimeter of its 2 x 4 tiles) in four rounds. At the start of
  round q every tile sends its buffer word q both ways round the ring and into its own
  compute input register. The long stream goes four hops and the short one three, so every
  tile sees the seven other words of the round and its own, and does four quad-mode group
  MACs per round, 16 in all, for two partial latents over the block's 64 inputs.
* A round that meets the reserved step pauses over it. Every tile idles in that step and
  the registers hold, so the ring needs no other change.
* Tile (r, 0) sends its two partials to tile (r, 3), and tile (r, 1) to tile (r, 2), as
  four words each (capture send, low 16 bits then the sign-extended top byte). The
  receiver loads the partner register and adds into its captures, requantizes both
  latents into one buffer word, and column 3 drives the egress, with the word of column
  2 passing through the W register of column 3.

Variables
^^^^^^^^^

* Every input word, and every partial word, is a time-expanded flow: a boolean per
  register and step that holds the word, and a boolean per crossbar output and step that
  drives it. The region of a word is the bounding box of its source and its consumers.
* Each conv tap, conv requant, partner operation, latent requant, capture send, buffer
  departure, ring round start and the egress time is a one-hot choice over a window.
* Buffer words for partials and latents are chosen by one-hot booleans.

Constraints
^^^^^^^^^^^

* A register holds a word at step t only if it held it at t - 1 or was written at t - 1.
  A route needs the word in one of the tile's N, E, S or W registers, or, at the origin,
  in the selected buffer word at its departure step. A tap, a partner operation or a
  route reads a register that holds the word at that step.
* Every resource is booked modulo II with at most one user per step: MAC slot,
  requantizer, capture send, partner operation, each of the five crossbar outputs, each
  input register and the compute input register (from the step a write is visible to the
  last read), each buffer word (same rule, visibility 2 after a requant and 1 after a
  send), ``ob_sel``, and step II - 1 takes no operation of any kind.
* Latencies: taps before the requants (MAC 2), requants two steps before the round that
  sends the word, partner adds after the last accumulate is visible, latent requants one
  step after the add, the buffer word leaves two steps after its requant.
* Lifetimes of the lane accumulators and captures are at most II, counted from the first
  visible write to the last read.
* The egress time is at most 69 and its step at most II - 3. The latency from the last input
  word to the last uplink word is the egress time plus 11, and its limit is 80 cycles.

Objective
^^^^^^^^^

The egress time is minimised under a deterministic time limit and a fixed seed. A run with
several workers still does not repeat bit for bit, so the committed images record the worker
count and ``make schedules`` compares the egress time and the simulated latents of a fresh
solve, not the file.

Ring template at II 32
^^^^^^^^^^^^^^^^^^^^^^

The template keeps the shape above (pixel (oy, ox) in tile (oy, ox), two blocks of columns,
counter-rotating rings) and fixes every step that repeats:

* Both rings start round 0 at step 15 and run their rounds back to back (15, 19, 23, 27),
  so the 16 dense MACs of every tile fall on steps 16 to 30 and 32. Round 3 pauses over the
  reserved step.
* Receivers sit in both blocks. Tile (r, 0) sends its four partial words east through the W
  registers of (r, 1) and (r, 2) into the compute input register of (r, 3), and tile (r, 2)
  sends its four west into the compute input register of (r, 1). The sends start two steps
  after the last ring MAC (34 to 37), and each hop takes the next step, so the two streams
  never share a register.
* Partner low and add follow each word as it lands (39 to 42 in (r, 3), 37 to 40 in (r, 1)),
  each add is requantized in the next step, and both latents go into output buffer word 3.
  Tile (r, 1) moves its latent word east at 43 and 44 into the W register of (r, 3), which
  drives it at the second capture. The egress is at time 45 (period 1, step 13).
* Partial words leave through output buffer word 3 of the sender, one step after each send.

Everything the template books is a constant in the CP-SAT model. The solver then places the
input words of the next frame around it: a time-expanded route for each link word (as in
`Variables`_), the tile and step of every tap and the step of every conv requant. Each tap
may read any link that carries its pair and reaches the tile. The links and their pairs are part of the template:

.. list-table::
   :header-rows: 1

   * - Links
     - Pair
     - Use
   * - 0 to 3 (W of column 0)
     - reset (0 to 3)
     - not read
   * - 4 to 7 (N of row 0)
     - 0 to 3, the even image row of column pair ``c``
     - changed from the reset pairs 4 to 7
   * - 8 to 11 (E of column 3)
     - reset (0 to 3)
     - not read
   * - 12 to 15 (S of row 3)
     - reset (4 to 7), the odd image row of column pair ``c``
     - read

Word ``k`` of an S link needs ``3 - k`` hops up to its tile row, so every row of tiles has
its own odd row in the same step, and the word of the row above passes one step earlier.
The row 0 egress edge is not used. The committed image therefore needs the S input links
and the pair select of links 4 to 7. It never reads the W registers of column 0 or the E
registers of column 3 (``mapper_sched`` checks this), and these registers have no other
writer, so the image holds whether or not the E links are built.

The taps of a tile must fall between the previous frame's last ring MAC and five steps
before round 0 (steps 1 to 10), so nine taps have ten slots. The solve uses one worker and a
deterministic work limit, so it repeats exactly and ``mapper_sched`` compares a fresh solve
with the committed image.

The pair setting is needed. With every link at its reset pair the model is INFEASIBLE
within 13 s, even with word delays of 0 to 15 allowed. Other settings map as well, for
example links 0 to 3 on pair 4 or links 8 to 11 on pair 6 in addition to the N links, with
or without word delays. With both of those and word delays of 0 to 15 it mapped at every ring
start we tried from 15 to 30 (15, 16, 18, 20, 24, 26, 28 and 30). Rings at step 14 would put
the egress at 43, and that model is INFEASIBLE within 16 s with those pairs and within 7 s
with the N links alone changed and all links read. With fixed pairs the model has about
30,000 variables at step 15. With the pairs left free (each link choosing among the four
pairs its row or column reads) it had 63,000 to 117,000 variables and stopped UNKNOWN after
90 to 150 s for rings at steps 26 to 32.

``mapper_sched`` keeps the reset-pair case at II 32 with the template's own link choice.
No N link then carries pairs 0 to 3, so the template finds no input for the even rows and
refuses the model before the solve.

Results
^^^^^^^

.. list-table::
   :header-rows: 1

   * - II
     - Method
     - Egress time
     - Latency
     - Utilization (network MACs)
     - Solve
   * - 64
     - scheduler
     - 49
     - 60 cycles
     - 39.1%
     - optimal for the model, about 420 s with 3 workers
   * - 48
     - scheduler
     - 50
     - 61 cycles
     - 52.1%
     - optimal for the model, 264 s with 3 workers
   * - 32
     - ring template
     - 45
     - 56 cycles
     - 78.1%
     - model built in 1.7 s, CP-SAT OPTIMAL (feasible) in 3.3 s with 1 worker

The II 32 figures come from ``make test`` (``mapper_refnet_ii32`` for the egress, latency and
utilization on the committed image, ``mapper_sched`` for the solve times). The latency counts
from the last input word to the last uplink word, which is the egress time plus 11.

The template exists because the full model does not finish at II 32. Every full solve
stopped with status UNKNOWN after 600 to 1,200 s, with best bounds of 49 to 68 against an
egress bound of 70. Relaxations showed the binding resources. The ring holds the vertical
registers of every tile of a block for 16 steps, and with input links on the W and N edges
only, the next frame's words can reach the corner tiles (0,3), (3,0) and (3,3) only through
those registers.

Area
----

``make synth`` gives 3.64 mm2 of standard cells for the encoder (typical library areas),
with the 32 SRAM macros (1.62 mm2) reported apart. The target is 2.0 mm2, and it is missed.
The table is the unit breakdown of the same run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - mm2 each
     - mm2 total
     - Flops
   * - tile compute
     - 16
     - 0.0928
     - 1.485
     - 7,648
   * - tile memory
     - 16
     - 0.0737
     - 1.179
     - 10,496
   * - tile switch
     - 16
     - 0.0099
     - 0.158
     - 1,280
   * - tile control
     - 16
     - 0.0086
     - 0.138
     - 1,296
   * - front end
     - 1
     - 0.2511
     - 0.251
     - 1,605
   * - corner link registers
     - 2
     - 0.0034
     - 0.007
     - 136
   * - self-test
     - 1
     - 0.1362
     - 0.136
     - 1,398
   * - register file and I2C
     - 2
     -
     - 0.095
     - 956
   * - upset monitor
     - 1
     - 0.0558
     - 0.056
     - 589
   * - sequencer
     - 1
     - 0.0514
     - 0.051
     - 507
   * - egress and uplink
     - 2
     -
     - 0.029
     - 318
   * - configuration store
     - 1
     - 0.0234
     - 0.023
     - 256
   * - other logic
     -
     -
     - 0.031
     - 114

Each of the choices below was measured with ``make synth`` or ``make synth-tile`` against
the design without it:

* Compute: the four lane adders of a group are chained to form the group sum in place of a
  separate adder tree, and the two largest requant shift steps run in the multiply stage, so
  the stage register holds a 17-bit window. Compute is 0.093 mm2 per tile with both and
  0.103 mm2 without. The stage control registers hold only the fields that act in their
  stage, and every operand pair and requant source is used by a committed mapping, so none
  is left out.
* Tables: the gain and golden tables are latches behind one SECDED table module per table.
  The front end is 0.216 mm2 with them against 0.223 mm2 with flops, and the self-test 0.119
  against 0.125 mm2.
* Maintenance: the scrub pointer, slot timing and zeroing walk are kept once, in the
  sequencer. Tile memory is 0.058 mm2 against 0.062 mm2 with them in every tile, but the
  maintenance syncs add 0.003 mm2 to tile control, and the encoder measured 3.29 mm2 against
  3.28 mm2, so this choice saves no area.
* Input links: a word delay on each of the 16 links would cost 0.13 mm2 more than planned,
  because every link would need a 32:1 select of 16 bits. The II 32 mapping uses no delay,
  so only the pair select is built, and the front end measured 0.243 mm2 with 16 links
  against 0.216 mm2 with eight.

A floor from the library's cells shows why the target is out of reach. A flop is 49 um2, a
two-input XOR 14.5 um2 and a NAND2 7.3 um2, so a full adder is about 50 um2. The compute
function alone (eight 8x6 multipliers with their product registers, eight 24-bit
accumulators, the group sums and captures, a 24x13 requantizer with its stages, the operand
selects and the output buffer) is about 0.08 mm2, and with the memory controller's two SECDED
decoders, its triplicated decode register and its records (about 0.04 mm2) a lean tile is
near 0.12 mm2. Sixteen such tiles and the control periphery of about 0.26 mm2 come to
2.18 mm2 before the front end and the self-test. The larger options (a requantizer shared
between tiles, a codeword register in place of the decode register, fewer triplicated
fields) each break a requirement or save too little, so the miss is listed in the README.

Layout
------

We lay out both variants unit by unit, because the encoder is too large for one flow run.
``make pnr`` runs the OpenROAD flow on every unit from one config (``syn/orfs/unit.mk``, with
the module given as ``UNIT``) and one SDC (``syn/orfs/unit.sdc``), two cores a unit and as
many units at a time as the machine has pairs of cores, the largest first. ``syn/pnr_report.py`` then prints a row per unit (routed area, slack at
both corners, DRC count, unrouted nets) and the port-to-port paths of every unit. The glue in
``rp_array``, ``rp_core`` and the tops is not laid out, and ``make synth`` times it at full
size.

The sequencer and the swap control are laid out together as one unit, ``rp_seq_swap``. The
swap control's base answers the sequencer's period start in the same cycle, and the sequencer
registers that base into its sync copies, so the sync and the base form one path from the
sequencer's state through the swap control and back. As two units that path would cross a
unit boundary twice in one cycle, which no pair of budgets holds, and
``make ports-unit UNIT=rp_sequencer`` lists seven paths from ``i_strobe``, ``i_soft_reset``,
``i_mem_req`` and ``i_maint_armed`` to the sequencer's outputs towards the swap control, up to
1.711 ns of cells. Inside ``rp_seq_swap`` these are register-to-register paths, and the unit
has no port-to-port path (``make ports-unit UNIT=rp_seq_swap``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Floorplan
     - Macros
   * - ``rp_tile``
     - die 900 x 770 um, pins on the left and right edges only
     - two 256x64 SRAMs, the schedule RAM at the bottom and the weight RAM at the top
   * - ``rp_raw_pipe``
     - die 1480 x 640 um, pins on the left and right edges only
     - banks 0 and 2 (256x64 and 256x48) at the bottom, bank 1 (256x64) at the top
   * - ``rp_edge_reg``, ``rp_rst_sync``
     - die 160 x 160 um, because 45 % would give a core narrower than the power ring needs
     - none
   * - every other unit
     - square core for 45 % utilization, 20 um margin
     - none

Timing
^^^^^^

Every unit is timed at 10.4 ns with propagated clocks at the slow (1.08 V, 125 C) and the
fast (1.32 V, -40 C) corner. The port budgets of two connected units add up to the period,
so a path from a register in one unit to a register in the next fits in one cycle when the
wire between them is within the length bound of its class.

Port delays are given relative to the clock at a reference register of each unit, because
the top-level tree balances the registers of all units, not their clock pins. The budgets
assume that the registers of any two units see the edge within 0.1 ns of each other (the skew
bound). Before CTS every register sees the ideal edge, and the first register clock pin by
name serves as the reference. After CTS the reference is the register with the median
insertion delay, so a deep tree inside a unit (the tile's, built around its SRAM clock pins)
is neither charged to its outputs nor credited to its inputs.

A connection fits the period when the output arrival of the launching unit, the wire and the
skew bound add up to no more than the input arrival that the receiving unit assumes, all at
the slow corner. The wire allowances are for repeated wires at the flow's average signal RC,
0.39 ns/mm, counted from the input of the first repeater to the receiving pin. Each output
limit in the SDC is derived from the input arrival, the wire allowance and the skew bound.
The array is 3,600 x 3,080 um, four tiles of 900 x 770 um on a side, and half its perimeter
is 6.68 mm.

.. list-table::
   :header-rows: 1

   * - Class
     - Connections
     - Wire length bound
     - Wire allowance
     - Output arrival limit
     - Input arrival
   * - neighbour
     - adjacent units, tile to tile, column 3 to the egress, and every port not named below
     - 2.5 mm
     - 1.0 ns
     - 4.1 ns
     - 5.2 ns
   * - array
     - every tile to the array's registers (``o_mem_*``, ``o_exec_*``, ``o_scrub_*``,
       ``o_stuck``, ``o_maint_armed``, ``o_lockstep_err``, ``o_tmr_mismatch``,
       ``o_running`` and ``o_step`` of the tile), configuration to every tile (``o_cfg*``
       of the configuration store)
     - 6.68 mm, half the array's perimeter
     - 2.62 ns
     - 2.48 ns
     - 5.2 ns
   * - broadcast
     - syncs and memory commands to every tile (``o_sync_*`` of ``rp_seq_swap``, ``o_mem_cmd``
       of the register file, ``i_sync_*`` and ``i_mem_cmd`` of the tile), soft reset to every
       unit (``o_soft_reset`` of the register file, ``i_soft_reset`` of every other unit)
     - 6.68 mm
     - 2.62 ns
     - 1.68 ns
     - 4.4 ns
   * - reset
     - reset release from the synchronizer's vote to every unit (``o_rst_n`` of
       ``rp_rst_sync``, ``i_rst_n`` of every other unit)
     - 6.68 mm
     - 2.62 ns
     - 2.48 ns
     - 5.2 ns
   * - far leg
     - front end to the corner register of links 8 to 15 (``o_far_*`` of ``rp_fe_port``,
       ``i_link_*`` of ``rp_edge_reg``)
     - 4.6 mm
     - 1.8 ns
     - 7.3 ns
     - 9.2 ns
   * - corner leg
     - corner register to the tiles of column 3 or row 3 (the outputs of ``rp_edge_reg``)
     - 3.3 mm
     - 1.3 ns
     - 3.8 ns
     - 5.2 ns

The tile uses the syncs and memory commands in the cycle they arrive, so its inputs assume
an early arrival, and the sequencer and the register file must drive them straight from a
register. In the first layout under these classes the tile's paths from the broadcast inputs
kept 1.45 ns at an arrival of 3.9 ns (``make pnr-unit UNIT=rp_tile``), so the class arrives
at 4.4 ns and leaves its drivers 1.68 ns. The soft reset travels as far, to the corner
registers and every other unit, and takes the same class. The far legs carry links 8 to 15 from the front end to ``rp_edge_reg``, which
registers them at the corner of the array. The corner register has nothing but an input
buffer, its hold delay, the valid gate and its setup time behind its link inputs, about 1 ns
at the slow corner, so they may arrive as late as 9.2 ns, and the front end may launch the
far legs late. Its reset arrives as at any other unit.

Every output drives 0.034 pF, the input of a first repeater (``sg13g2_buf_16``, 16 fF) behind
at most 0.1 mm of wire (17 fF at 0.173 fF/um). The delay of the output driver into that
repeater is therefore part of the output arrival and not of the wire. Every input sees a
transition of 0.35 ns at most, the slew at the end of one 0.84 mm segment of a repeated
wire (6.68 mm with seven repeaters). We estimated that slew by hand from the segment's Elmore
delay at the slow corner, and no make target measures it. For hold, every input takes a fast
edge of 0.05 ns.

One connection has two cycles for setup, and it is the only multicycle path of the SDC.
The memory write data runs from ``o_mem_wdata`` of the register file to ``i_mem_wdata`` of
the tile. The register file loads the data when it sends the command to the tiles and holds
it until the tile has answered. A tile registers the command on arrival and writes the SRAM
no earlier than the cycle after, at once in CONFIG and in the reserved step's slot in RUN.
``LINK_CFG`` needs no exception, because the front end loads the pairs of the active bank
into its pair register in one cycle from ``i_link_cfg`` and ``i_bank``.

The limit of ``o_mem_wdata``, a neighbour-class output, is therefore a cycle later, at
14.5 ns.

The reset release leaves the vote of ``rp_rst_sync``, which is laid out as a unit of its own
so that its output is timed in the reset class. The reset input of every other unit arrives at
5.2 ns like any other input, and each unit times the release from that pin to its flops. The
synchronizer's own ``i_rst_n`` is the block's reset pin, asynchronous to the clock, and is a
false path, because its chains resolve the release in their first flop. ``make synth`` leaves
out the paths from the synchronizer flops, because before placement the reset net is one
unbuffered net to every flop. The release is timed by the layout units, and the tree between
them is a requirement on the top level.

``make pnr`` reports every unit from its routed database with the extracted parasitics
(``syn/orfs/unit_report.tcl``). ``syn/pnr_report.py`` prints one row per unit with the routed
area and utilization, the worst setup and hold slack at each corner, the DRC count, the
unrouted nets and the output bus with the least margin at the slow corner, with its arrival
and its limit after the edge at the reference register. The limit is read from the required
time of the timed path, so it is the one the SDC set. A unit fails on any of the following:

* negative setup or hold slack at either corner, a DRC violation or an unrouted net
* an output bus that arrives at the slow corner later than its limit
* a port-to-port path that the SDC times in one cycle
* a missing report or section, or a line that the script cannot parse
* a result laid out from other sources than the tree that runs the report

``make pnr-unit`` records, beside each unit's run, the commit and a SHA-256 hash of what the
run was built from (``syn/unit_sources.py``). The hash covers the unit's RTL files, which slang
finds by elaborating the unit from the file lists, and every file of the flow config in
``syn/orfs`` that a unit run reads. ``syn/pnr_report.py`` recomputes the hash from its own tree,
so a unit must be laid out again after any change to its sources or to the shared config, and a
result of an unchanged unit can be kept from an earlier commit.

``make ports`` checks the port-to-port paths before layout, in minutes per unit. It takes
every unit of ``PNR_UNITS`` through the flow's synthesis step alone, lists each path from an
input bus to an output bus with its cell delay at the slow corner
(``syn/orfs/unit_ports.tcl``), and fails on a path in one cycle.

Hold
^^^^

An output may change 0.1 ns before its reference register sees the edge. The reference
register of the receiving unit can see the edge up to 0.1 ns later than that of the
launching unit, so an input may change 0.2 ns before the edge at its own reference. These
are the minimum output and input delays of the SDC.

Outputs need no delay cells. The smallest flop has a clock-to-output time of 0.106 ns at
the fast corner (``sg13g2_dfrbpq_1``, with the sharpest clock slew and no load), so an
output changes late enough unless its register sees the edge more than 0.2 ns before the
reference. Hold repair checks the outputs and would pad such a case.

The delay that hold needs therefore sits on the receiving side. Hold repair pads every input
that reaches a register by the part of the unit's own tree beyond the reference, the 0.2 ns
and the register's hold time, where the input budget has room for it. Endpoints are repaired
to a margin of 0.4 ns (``HOLD_SLACK_MARGIN``), because the extracted routes lost up to 0.3 ns
of the global-route estimate (the tile's sync inputs to its SRAM address pins ended at
-0.088 ns after repair to 0.2 ns). The tile lost more than 0.4 ns on the same pins (the
maintenance sync to the weight SRAM address ended at -0.022 ns after repair to 0.4 ns), so
the tile is repaired to 0.6 ns. ``syn/orfs/unit_hold.tcl`` moves the port delays to the
median register before each repair. The egress and the configuration store have more inputs
than a fifth of their instances, where the resizer stops by default, so repair may insert as
many buffers as the unit has instances.

The far legs are the one connection whose wire counts for hold. Behind a link input that
arrives at 9.2 ns the corner register has room for one delay cell, about 0.58 ns at the slow
corner and 0.25 ns at the fast one, which leaves little hold margin for an input that may
change 0.2 ns before the edge. A far leg runs from the front end, off the north-west corner of
the array, to the north-east or the south-west corner, so it is at least the array's height of
3.08 mm. On Metal5 alone, the layer of least RC in the platform data, with a
``sg13g2_buf_16`` driver and no repeater, a wire of 2.64 mm took 0.164 ns at the fast corner
from the driver's output to the receiving pin. We timed it with OpenSTA on 20 RC segments, a
hand estimate and not a make target. The same wire at 3.08 mm or more takes longer, so the
link inputs of ``rp_edge_reg`` take a minimum input delay of -0.05 ns, with 0.15 ns for the
wire. Its reset and soft reset keep the 0.2 ns of every other input and arrive early enough
to take the delay cells they need. In ``make pnr-unit UNIT=rp_edge_reg``
the unit met setup by 0.031 ns at the slow corner and hold by 0.124 ns at the fast corner,
so repair stopped short of its 0.4 ns target behind one delay cell per input.

In a layout of the register file under the former budgets (``make pnr-unit UNIT=rp_regfile``
on c5a23e4) none of its 457 output bits was driven by a delay cell, and its 1,107 delay cells
sat on the input side. It measured 113,839 um2, and 115,746 um2 under the present budgets. An
earlier revision of its RTL, without the registered request and strobes and under earlier
budgets, measured 118,900 um2 with the hold delay cells at its outputs and 83,100 um2 without
them.

Port-to-port paths
^^^^^^^^^^^^^^^^^^

A path from an input straight to an output would have to share one period with the output
budget of the unit in front and the input budget of the unit behind, and the budgets above
leave nothing for it. We therefore cut every such path with a register. The two-cycle
memory write data has no port-to-port path either, because it leaves a register of the
register file and enters the SRAM of the tile. The table lists every path from an input to an output that a unit would have
without the register that cuts it.

.. list-table::
   :header-rows: 1

   * - Unit
     - From
     - To
     - Cut by
   * - ``rp_regfile``
     - ``i_bus_wr``, ``i_bus_rd``, ``i_bus_addr``, ``i_bus_wdata``, ``i_init_done``, ``i_state``
     - ``o_reg_wr``, ``o_reg_rd``, ``o_reg_addr``, ``o_reg_wdata``, ``o_ready`` and the four status clears
     - request register of the register file (register bus)
   * - ``rp_cfg_store``, ``rp_upset_mon``, ``rp_selftest``, ``rp_seq_swap``
     - ``i_addr``
     - ``o_rdata``, ``o_rhit``
     - read register of the owner (register bus)
   * - ``rp_seq_swap``
     - ``i_wr``, ``i_addr``, ``i_wdata``
     - ``o_bank_refused``
     - refusal register of the swap control (register bus)
   * - ``rp_scorer``, ``rp_raw_pipe``
     - ``i_reg_addr``
     - ``o_reg_rdata``, ``o_reg_rhit``
     - read register of the owner (register bus)
   * - ``rp_egress``
     - ``i_token``, ``i_tok_rd``, ``i_soft_reset``
     - ``o_frame``, ``o_frame_valid``
     - frame register of the egress (egress frame)
   * - ``rp_seq_swap``
     - ``i_soft_reset``
     - ``o_expect``
     - expected-frame register of the sequencer (expected frame)
   * - ``rp_fe_port``
     - ``i_expect``, ``i_golden_take``, ``i_soft_reset``, ``i_state``
     - ``o_accept``, ``o_tag``, ``o_tag_gap``, ``o_inframe``, ``o_dropped``, ``o_missing``,
       ``o_golden_slot``, ``o_displaced``, ``o_raw_valid``
     - event register of the front end (expected frame), and the word stage for the raw tap
   * - ``rp_selftest``
     - ``i_start``, ``i_state``, ``i_soft_reset``, ``i_signature``
     - ``o_refused``, ``o_pass``, ``o_fail``
     - refusal and result registers of the self-test
   * - ``rp_fe_port``
     - ``i_soft_reset``
     - ``o_far_valid``
     - valid register of the corner registers, which take the soft reset themselves
       (`Edge links across the array`_)
   * - ``rp_fe_port``
     - ``i_bank``, ``i_link_cfg``
     - ``o_edge_data``, ``o_far_data``
     - pair register of the front end (`Edge links across the array`_)

Register bus
   Without registers, a register read would run in one cycle from the address register of
   the I2C target through the register file (``o_reg_addr``), the decoder and read
   multiplexer of the unit that owns the register, and back into the read register of the
   register file. At the slow corner the layouts gave 4.34 ns to the I2C target's pin,
   1.63 ns through the register file, 3.90 ns through the upset monitor and 1.80 ns to the
   read register, 11.7 ns before any wire between the units. Register writes and the status
   clears take the same route into the register file. A register at both ends of the owner
   cuts it. The register file registers the request of the I2C target and its own
   ``o_ready`` before it decodes or passes them on (``u_req``, ``u_req_data``), and drives
   ``o_reg_wr``, ``o_reg_rd``, ``o_reg_addr`` and ``o_reg_wdata`` from these registers. The
   strobes it decodes from them (status clears, command pulses, the read of the owners'
   answers) and the table strobes are registered again (``u_strobe``, ``u_ctl``). Every owner
   registers ``o_rdata`` and ``o_rhit`` in the cycle after ``o_reg_rd`` (``rp_cfg_store``,
   ``rp_upset_mon``, ``rp_selftest``, ``rp_swap_ctrl``, ``rp_scorer``, ``rp_raw_pipe``), and
   the register file answers for its own registers through a read register of the same timing.
   In the cycle after that it takes the byte of the owner that hit into ``rdata_r``. A read
   answers ``BUS_RD_LAT`` = 3 cycles after ``o_bus_rd`` of the I2C target, which the target
   absorbs in the SCL phase before the byte's first bit. The variant's strobes (``o_var_wr``,
   ``o_var_rd``) are a decode of the registered address in ``rp_core``, an 8-bit compare and
   an AND. The self-test registers its refusal and result pulses as well, so no input reaches
   them through logic.

Egress frame
   The egress registers ``o_frame_valid`` and ``o_frame``. Without that register, the
   sequencer's read register, the egress mask and the register of the uplink formatter or the
   scorer would form one cycle. At the slow corner the layouts gave 4.67 ns to the
   sequencer's ``o_token`` pin, 3.47 ns from ``i_token`` to ``o_frame`` in the egress and
   2.47 ns from ``i_frame`` to the register of the uplink formatter, 10.6 ns before the two
   wires. The register costs one cycle of latency, which leaves 56 cycles for the reference
   network at II 32 against the limit of 80 (``top_refnet_ii32``) and 73 cycles to the
   trigger decision against 96 (``trig_refnet_ii32``).

Expected frame
   Without registers, the state of the sequencer would reach its own token table through the
   front end's classification in one cycle, and ``o_expect`` alone, gated by the soft reset,
   arrived 6.67 ns after the edge at the slow corner. We cut the loop at both ends:

   * the sequencer loads ``o_expect`` a cycle ahead, from the next state and phase, into the
     triplicated register ``u_expect``. It is not gated by the soft reset, so the front end
     gates its missing event with ``i_soft_reset`` itself, as it does the strobe;
   * the front end registers its classification in the triplicated event register
     ``u_event`` and presents it in cycle 2, so the tag of the frame is read from the
     previous-tag register;
   * the sequencer takes the sampled strobe (``o_strobe``, the voted input register) and
     decides the start in ``ARMED`` and the drain in ``RUN`` itself, in cycle 1. In ``RUN``
     the front end's off-phase and in-frame strobes are exactly the strobes outside phase 0,
     because the in-frame window never reaches phase 0, so both units agree;
   * the token of a period is written at phase 1 from the registered classification, and
     the alarm of phase 0 is carried into it by ``u_alarm``. An in-frame strobe marks the
     token at phase 4 at the latest, and the earliest read is at phase 7, so every token,
     tag and flag is the same as with a write at phase 0.

   A register on the sequencer's inputs alone would leave the front end's outputs
   combinational from ``i_expect``, so the register sits at the front end's outputs. The
   start and the drain cannot take a cycle more, because the start sync sets the tile timing
   (``START_LAT``) and a drain must stop the tiles at the boundary that follows an early
   strobe, hence the sampled strobe. The raw tap leaves the word stage, in cycle ``2+k`` for
   word ``k``, and the self-test finds the golden slot itself from ``o_expect``, the state
   and its own take flag, so neither waits for the classification of its own cycle. The
   counters count every frame-path event at the end of cycle 2, one cycle after it is
   classified, as the interface specification states.

Edge links across the array
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The W and N links (0 to 7) run from the front end's link register ``edge_act_r`` to the W
inputs of column 0 and the N inputs of row 0. The E and S links (8 to 15) reach the far edges
of the array, so each group passes a register where its route turns onto that edge. Links 8 to
11 are registered in ``u_edge_east`` at the north-east corner and links 12 to 15 in
``u_edge_south`` at the south-west corner (both ``rp_edge_reg``, placed by the top-level
floorplan). The front end drives these eight links one cycle earlier, from the activation word
``act`` of the gain stage through the same pair multiplexers, on ``o_far_valid`` and
``o_far_data``. Every word therefore reaches its tile's ``in_r`` at the end of cycle ``4+k`` as
before, and no schedule changes.

The valid bits of the corner registers are reset and their data is not, as in the front end's
link register. The front end drives the far valid straight from ``gain_valid_r``, and each
corner register gates it with the soft reset as the front end gates the input of
``edge_valid_r``. Every tile input therefore sees the same valid sequence after a reset or a
soft reset as it did with the link register alone, and ``rp_core`` asserts that all sixteen
link valids agree in every cycle. The front end used to apply the gate itself, which left a
path from ``i_soft_reset`` to ``o_far_valid`` (0.47 ns in ``make ports``). The soft reset
reaches the corners from the register file in the broadcast class.

The front end is 771 um square at 45 % utilization, off the north-west corner of the array.
Every leg to a tile ends at the middle of the tile's edge. A leg from the front end is the
Manhattan distance from the north-west corner of the array plus one side of the front end,
as in the estimate below, and a leg from a corner register starts at its corner of the
array. The delays are the lengths at 0.39 ns/mm, the flow's average signal RC at the slow
corner. These are hand estimates from the floorplan, not a make target.

A connection fits when the launching unit's output arrival, the wire and the skew bound of
0.1 ns add up to no more than the input arrival of the receiving unit. The budgets are those of
the unit constraints (``syn/orfs/unit.sdc``, port budgets):

.. list-table::
   :header-rows: 1

   * - Budget
     - Output by
     - Wire allowance
     - Input arrival
   * - neighbour
     - 4.1 ns
     - 1.0 ns (2.5 mm)
     - 5.2 ns
   * - array
     - 2.48 ns
     - 2.62 ns (6.68 mm)
     - 5.2 ns
   * - far leg
     - 7.3 ns
     - 1.8 ns (4.6 mm)
     - 9.2 ns at the corner register
   * - corner leg
     - 3.8 ns
     - 1.3 ns (3.3 mm)
     - 5.2 ns

.. list-table::
   :header-rows: 1

   * - Leg
     - Length
     - Delay
     - Budget
     - Worst sum
   * - W links, front end to rows 0, 1, 2 and 3
     - 1.16, 1.93, 2.70 and 3.47 mm
     - 0.45, 0.75, 1.05 and 1.35 ns
     - array
     - 3.93 ns of 5.2 ns
   * - N links, front end to columns 0, 1, 2 and 3
     - 1.22, 2.12, 3.02 and 3.92 mm
     - 0.48, 0.83, 1.18 and 1.53 ns
     - array
     - 4.11 ns of 5.2 ns
   * - E links, front end to the north-east corner register
     - 4.37 mm
     - 1.70 ns
     - far leg
     - 9.10 ns of 9.2 ns
   * - E links, north-east corner to rows 0, 1, 2 and 3 of column 3
     - 0.39, 1.16, 1.93 and 2.70 mm
     - 0.15, 0.45, 0.75 and 1.05 ns
     - corner leg
     - 4.95 ns of 5.2 ns
   * - S links, front end to the south-west corner register
     - 3.85 mm
     - 1.50 ns
     - far leg
     - 8.90 ns of 9.2 ns
   * - S links, south-west corner to columns 0, 1, 2 and 3 of row 3
     - 0.45, 1.35, 2.25 and 3.15 mm
     - 0.18, 0.53, 0.88 and 1.23 ns
     - corner leg
     - 5.13 ns of 5.2 ns

The W links to rows 2 and 3, the N links to columns 2 and 3, the north-east corner's link to
row 3 and the south-west corner's link to column 3 are longer than the neighbour allowance.
With the neighbour budget they would sum to 5.25, 5.55, 5.38, 5.73, 5.25 and 5.43 ns. The unit
constraints give the array budget to ``o_edge_valid`` and ``o_edge_data`` of the front end,
under which the W and N links fit with 1.09 ns or more to spare, and the corner-leg budget to
the outputs of ``rp_edge_reg``, under which the corner links fit with 0.07 ns or more to
spare (the south-west corner's link to column 3). Each of these ports is driven
by a register, through a pair multiplexer at most. In ``make pnr-unit`` the front end's
``o_edge_data`` arrives at 1.996 ns against 2.48 ns and the corner register's outputs at
1.146 ns against 3.8 ns.

The pair multiplexers of all sixteen links take their selects from the front end's pair
register ``u_link_cfg``, a triplicated 48-bit register that loads the pairs of the active
bank in every cycle (`Hitless reload`_). A register of the bank alone would leave the bank's
fanout to all 48 select bits between the register and ``o_edge_data``. Timed on the netlist
of ``make ports-unit UNIT=rp_fe_port`` before placement, with no wires and by a script
outside the make targets, ``o_edge_data`` arrived at 2.974 ns with a register of the bank and
at 1.828 ns with the pair register, against 2.48 ns.

The E leg to the north-east corner is 1.705 ns at three decimals, 0.095 ns inside the far-leg
allowance. That leaves little margin for an estimate of this precision, so the corner register
is placed at the corner itself (`Top-level requirements`_). The S leg fits with 0.30 ns to
spare.

The far outputs of the front end are launched from the gain stage's registers through the
multiplier, rounding, saturation and the pair multiplexer. Mapped by hand with Yosys and ABC on
the slow library and timed with OpenSTA before placement (ideal clock, no wires, not a make
target), they arrive at 6.99 ns, 0.31 ns inside their budget. The near outputs arrive at
0.91 ns on the same run. In ``make pnr-unit UNIT=rp_fe_port`` the far outputs arrive at
6.516 ns against 7.3 ns.

The 0.39 ns/mm comes from a buffered wire of 6.68 mm, half the array's perimeter, which we
timed with OpenSTA at the slow corner. The wire was split into RC segments, and driven by a
chain of ``sg13g2_buf_16`` repeaters from a 0.2 ns input slew. The delay runs from the driver
input to the last receiving pin. These runs are hand estimates and not a make target.

.. list-table::
   :header-rows: 1

   * - RC
     - Repeaters
     - Delay of 6.68 mm
   * - platform layer data (Metal5 east-west, 0.684 ohm/um and 0.086 fF/um; Metal4
       north-south, 0.631 ohm/um and 0.166 fF/um)
     - driver and 2
     - 1.18 ns
   * - average signal RC (2.07 ohm/um, 0.173 fF/um)
     - driver and 7
     - 2.62 ns

The average signal RC is the flow's figure for a route spread over every layer, and we use it
as a bound for every leg above. On Metal4 and Metal5 alone the legs would take about half as
long.

Top-level requirements
^^^^^^^^^^^^^^^^^^^^^^

The top level is not laid out, and no make target checks it. The unit budgets hold on the
chip only if its layout meets the following:

.. list-table::
   :header-rows: 1

   * - Requirement
     - Reason
   * - every connection within the wire length bound of its class
     - wire allowances (`Timing`_)
   * - the clock tree brings the edge to the registers of any two units within 0.1 ns
     - skew bound of every budget (`Timing`_, `Hold`_)
   * - no far leg faster than 0.15 ns at the fast corner
     - hold of the corner register's link inputs (`Hold`_)
   * - the first repeater within 0.1 mm of every unit output
     - output load of 0.034 pF (`Timing`_)
   * - every unit input with a slew of at most 0.35 ns at the slow corner
     - input transition (`Timing`_)
   * - the reset tree from the synchronizer's vote to the reset input of every unit within
       2.62 ns at the slow corner, a buffered tree whose every leg is at most 6.68 mm of
       repeated wire
     - reset class (`Timing`_)
   * - both corner registers at their corners
     - 0.095 ns left on the E far leg and 0.07 ns on the south-west corner's link to column 3
       (`Edge links across the array`_)

Unit ports
----------

All modules take ``i_clk`` and ``i_rst_n`` (synchronous, active low). Types come from
``rp_pkg`` and ``rp_sched_pkg``. "Voted" means the output of a majority voter of a
triplicated register.

``rp_tile_switch``
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_route_n``, ``i_route_e``, ``i_route_s``, ``i_route_w``, ``i_route_c``
     - in
     - ``logic [2:0]``
     - voted route selects of the step in execution (0 when idle)
   * - ``i_link_valid``
     - in
     - ``logic [3:0]``
     - link arriving at the N, E, S, W input (index ``DIR_*``) is driven
   * - ``i_link_data``
     - in
     - ``link_t [3:0]``
     - data of the arriving links
   * - ``i_cout``
     - in
     - ``link_t``
     - output buffer word ``ob_sel`` (crossbar source 5)
   * - ``o_in``
     - out
     - ``link_t [3:0]``
     - N, E, S, W input registers
   * - ``o_cin``
     - out
     - ``link_t``
     - compute input register
   * - ``o_link_valid``, ``o_link_data``
     - out
     - ``logic [3:0]``, ``link_t [3:0]``
     - crossbar outputs toward the N, E, S, W neighbours (combinational)

``rp_tile_compute``
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_ctrl``
     - in
     - ``sched_ctrl_t``
     - voted control fields of the step in execution (all zero when idle)
   * - ``i_coef``
     - in
     - ``rq_coef_t``
     - requant coefficients of the step in execution
   * - ``i_wgt``
     - in
     - ``wgt_word_t``
     - weights of the step in execution
   * - ``i_in``, ``i_cin``
     - in
     - ``link_t [3:0]``, ``link_t``
     - input registers and compute input register from the switch
   * - ``o_cout``
     - out
     - ``link_t``
     - output buffer word ``ob_sel`` (crossbar source 5, combinational)
   * - ``o_tmr_mismatch``
     - out
     - ``logic``
     - a triplicated pipeline register disagreed

``rp_tile_ctrl``
^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_sync_start``, ``i_sync_stop``, ``i_sync_period``
     - in
     - ``tmr_bit_t``
     - three copies of each sync, as they leave the array distribution
   * - ``i_sync_maint``
     - in
     - ``maint_t [2:0]``
     - three copies of the maintenance sync
   * - ``i_ii``
     - in
     - ``ii_t``
     - voted II
   * - ``i_sync_base``
     - in
     - ``mem_addr_t [2:0]``
     - three copies of the bank base, from the cycle before the period sync
   * - ``o_rd_en``, ``o_rd_addr``
     - out
     - ``logic``, ``mem_addr_t``
     - SRAM read of an execution step in this cycle and its word, base plus step (never
       step II-1), one cycle before the step's issue cycle
   * - ``o_maint``
     - out
     - ``maint_t``
     - voted maintenance sync of the copy register (the arm, and the refusal of a command
       during zeroing)
   * - ``o_maint_next``
     - out
     - ``maint_t``
     - voted maintenance sync at the tile input (the slot's SRAM access and the zeroing
       writes)
   * - ``o_running``
     - out
     - ``logic``
     - the tile runs or a start is pending; memory commands are refused
   * - ``o_running_next``
     - out
     - ``logic``
     - ``o_running`` of the next cycle
   * - ``o_step``
     - out
     - ``step_t``
     - voted step counter, for the lockstep assertion
   * - ``o_lockstep_err``, ``o_tmr_mismatch``
     - out
     - ``logic``
     - event pulses

``rp_tile_mem``
^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_rd_en``, ``i_rd_addr``, ``i_maint``, ``i_maint_next``, ``i_running``,
       ``i_running_next``
     - in
     -
     - from ``rp_tile_ctrl``
   * - ``i_mem_cmd``
     - in
     - ``mem_cmd_t [2:0]``
     - three copies of the memory command, registered once in the tile and voted
   * - ``i_mem_wdata``
     - in
     - ``logic [63:0]``
     - codeword to write, a broadcast bus held from the command until the tile answers (a
       two-cycle path in the constraints, because the tile writes the SRAM no earlier than the
       cycle after the command)
   * - ``o_ctrl``, ``o_coef``, ``o_wgt``
     - out
     - ``sched_ctrl_t``, ``rq_coef_t``, ``wgt_word_t``
     - decode register, valid in the execution cycle; zero for an idle step
   * - ``o_exec_ue``, ``o_exec_ce``
     - out
     - ``logic``
     - in the execution cycle: uncorrectable error in either word (the step is idle) or
       corrected error on this step's words
   * - ``o_mem_done``, ``o_mem_refused``, ``o_mem_code``, ``o_mem_wgt``
     - out
     -
     - registered response to a command addressed to this tile, three cycles after the
       command is at the tile input, with done and refused in ``u_resp``; ``o_mem_code`` is
       the raw codeword of a command read in
       its one response cycle and zero otherwise, so ``rp_array`` can OR the tiles onto one
       register and correct it there
   * - ``o_maint_armed``
     - out
     - ``tmr_bit_t``
     - the three copies of the armed flag of the pending correction
   * - ``o_mem_wait``
     - out
     - ``tmr_bit_t``
     - registered, one per copy: the copy register holds a command for this tile while the
       tile runs
   * - ``o_scrub_ce``, ``o_scrub_ue``, ``o_stuck``, ``o_tmr_mismatch``
     - out
     - ``logic``
     - event pulses

The memory controller measures 0.0744 mm2 and 656 flops in ``make synth-tile`` against a
target of 0.035 mm2, and the maintenance sync copies take 0.0026 mm2 of ``rp_tile_ctrl``.
Without the codeword register, what the controller must hold already exceeds the target at
0.0586 mm2:

.. list-table::
   :header-rows: 1

   * - Part
     - mm2
     - Flops
   * - two SECDED decoders
     - 0.0139
     - 0
   * - decode register, control in ``rp_tmr_reg``
     - 0.0098
     - 123
   * - decode register, weights and requant coefficients, command copies
     - 0.0052
     - 106
   * - pending record, stuck-bit record and check stage, each in ``rp_tmr_reg``
     - 0.0109
     - 141
   * - SRAM stage tag and uncorrectable flag, in ``rp_tmr_reg``
     - 0.0034
     - 42
   * - port selection, read-back gating, record logic and voters
     - 0.0154
     - 3

The codeword register (128 flops), its tag in ``rp_tmr_reg`` and the triplicated response
and event flags add 0.0141 mm2 and 174 flops to the 0.0603 mm2 and 482 flops of the
controller without them, and the read-ahead makes ``rp_tile_ctrl`` 0.0070 mm2 against
0.0058 mm2 (both ``make synth-tile``).

``rp_array``
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_edge_valid``, ``i_edge_data``
     - in
     - ``[2*(ROWS+COLS)-1:0]``
     - input links: W inputs of column 0 (index = row), N inputs of row 0, E inputs of the
       last column, S inputs of the last row
   * - ``o_egress_valid``, ``o_egress_data``
     - out
     - ``[ROWS-1:0]``
     - E outputs of the last column (combinational from those tiles)
   * - ``i_sync_start``, ``i_sync_stop``, ``i_sync_period``
     - in
     - ``tmr_bit_t``
     - from the sequencer
   * - ``i_sync_maint``
     - in
     - ``maint_t [2:0]``
     - from the sequencer
   * - ``i_ii``
     - in
     - ``ii_t``
     - voted II
   * - ``i_mem_cmd``, ``i_mem_wdata``
     - in
     -
     - memory command broadcast
   * - ``o_mem_done``, ``o_mem_refused``, ``o_mem_rdata``, ``o_mem_ce``, ``o_mem_ue``
     - out
     -
     - registered OR of the tile responses, four cycles after the command is at the array
       input, with done and refused in ``u_resp``; ``o_mem_rdata`` and the error flags are
       decoded after the register
   * - ``o_alarm``
     - out
     - ``logic``
     - registered OR of ``o_exec_ue`` (triplicated): high in ``E+1`` for a step executed in
       ``E``
   * - ``o_exec_ce``, ``o_scrub_ce``, ``o_scrub_ue``, ``o_stuck``, ``o_lockstep_err``,
       ``o_tmr_mismatch``
     - out
     - ``logic``
     - registered OR of the tile events
   * - ``o_maint_armed``
     - out
     - ``tmr_bit_t``
     - each copy of the tiles' armed flags, ORed over the tiles and registered
   * - ``o_running``
     - out
     - ``logic``
     - any tile runs

Tile ``(r, c)`` is ``g_row[r].g_col[c].u_tile``; its memories are ``u_mem.u_sched_ram`` and
``u_mem.u_wgt_ram``.

``rp_fe_port``
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_fe_cells``, ``i_fe_strobe``, ``i_fe_tag``
     - in
     -
     - pins
   * - ``i_soft_reset``
     - in
     - ``logic``
     - soft reset from the register file
   * - ``i_state``
     - in
     - ``seq_state_e``
     - voted sequencer state
   * - ``i_expect``
     - in
     - ``logic``
     - cycle 1 of an expected frame in ``RUN`` (phase 0), not gated by the soft reset
   * - ``o_strobe``
     - out
     - ``logic``
     - cycle 1: the voted strobe input register, not gated by the soft reset
   * - ``o_accept``, ``o_tag``, ``o_tag_gap``
     - out
     -
     - cycle 2: the strobe classified in cycle 1 was accepted (``ARMED``, or expected in
       ``RUN``), from the event register ``u_event``; ``o_tag`` from the previous-tag register
   * - ``o_missing``, ``o_inframe``, ``o_dropped``, ``o_golden_slot``, ``o_displaced``
     - out
     - ``logic``
     - cycle 2 events from ``u_event``; ``o_inframe`` and an off-phase strobe also raise
       ``o_dropped``, and nothing classified in a soft-reset cycle raises any of them
   * - ``i_golden_take``
     - in
     - ``logic``
     - a self-test is pending, so the next expected frame of ``RUN`` is the golden slot
   * - ``i_golden_word``
     - in
     - ``logic [159:0]``
     - corrected golden word ``k`` from the self-test in cycle ``2+k``, taken in place of the
       input word at the gain stage
   * - ``i_link_cfg``
     - in
     - ``link_cfg_t [1:0][15:0]``
     - voted pair of every input link, one copy per bank
   * - ``i_bank``
     - in
     - ``logic``
     - active bank from ``rp_swap_ctrl``, changed in cycle 2 of a period; the pairs of that
       bank are loaded into the pair register ``u_link_cfg`` in every cycle
   * - ``o_edge_valid``, ``o_edge_data``
     - out
     - ``logic [7:0]``, ``link_t [7:0]``
     - links 0 to 7 (W and N) to the tiles, word ``k`` on every link in cycle ``4+k``
   * - ``o_far_valid``, ``o_far_data``
     - out
     - ``logic [7:0]``, ``link_t [7:0]``
     - links 8 to 15 (E and S) to the corner registers, word ``k`` in cycle ``3+k``; the
       valid is ``gain_valid_r`` and is not gated by the soft reset
   * - ``o_raw_valid``, ``o_raw_word``, ``o_raw_idx``
     - out
     -
     - word stage of accepted front-end frames, word ``k`` in cycle ``2+k``
   * - ``i_gain_we``, ``i_gain_rd``, ``i_gain_idx``, ``i_gain_wdata``
     - in
     -
     - host write (encoded inside) or read of one 144-bit table word
   * - ``o_gain_rdone``, ``o_gain_rdata``
     - out
     - ``logic``, ``logic [143:0]``
     - the word of a host read, two cycles after ``i_gain_rd``
   * - ``o_gain_ce``, ``o_gain_ue``, ``o_tmr_mismatch``
     - out
     - ``logic``
     - event pulses

The gain table is an ``rp_cfg_table`` instance, ``u_gain_table``, read for a frame by the
word stage (``word_valid_r``, ``word_idx_r``) and by the host on ``i_gain_rd``. The corrected
word is registered in ``gain_word_r``, which also returns a host read two cycles after
``i_gain_rd``.

The self-test finds the golden slot from the same registered state, ``o_expect`` and take
flag that the front end classifies with, and drives ``o_word`` from the word register
``word_r``. Straight from the golden table's read multiplexer and corrector, the word reached
``o_word`` about 5.8 ns after the edge at the slow corner in the unit layout, against the
4.1 ns that the front end's input budget leaves. The reads (``word_rd_r``, ``word_idx_r``)
are therefore made a cycle ahead of the gain stage:

* The first cycle of ``test.pending``, the cycle after the command, reads word 0 into
  ``word_r``, which holds it until the slot.
* The front end classifies the strobe of the golden slot in cycle 1, counting the slot at
  the pins as cycle 0. That cycle sets the read of word 1 for cycle 2, and words 2 and 3
  follow (``word_next``), so ``word_r`` presents corrected golden word ``k`` in cycle ``2+k``.
* A command accepted in cycle 0 reads word 0 in cycle 1, which is still in time.

The front end puts the word in place of the input word at the gain stage (``word_golden_r``
selects ``i_golden_word`` into ``gain_cells_r``), so a golden frame has the timing of a
front-end frame. Golden words 1 to 3 are read together with gain words 0 to 2, so each table
keeps its own corrector. The table is read four times per golden frame, and only these frame
reads load ``word_r``, never a scrub or a host read.

Word 0 cannot be read in the cycle before the slot, because the slot is known only in its
own cycle from ``o_expect``. An earlier slot would have to come from the sequencer and change
the front end, and a read request from the front end's classification would put a path from
``i_expect`` into the self-test. The held word cannot go stale, because the self-test is
pending only in ``RUN`` and the host's memory commands are refused outside ``CONFIG``. A scrub of word 0
in the hold only corrects the stored copy.

The early read counts its single or double error in the table's events at once, as any read.
Its uncorrectable flag goes into ``test.golden_ue`` in the first cycle of pending, after the
accept has cleared the test state, and stays there until the result. A new accept or a soft
reset clears it, so nothing of a dropped self-test reaches the next one. ``word_r`` is a
datapath register of the golden frame and is not triplicated. An upset in it while word 0 is
held changes the golden frame and fails the self-test, and outside a self-test the front end
does not take it.

``rp_edge_reg``
^^^^^^^^^^^^^^^

One register stage for a group of input links at an array corner. ``rp_core`` holds two,
``u_edge_east`` for links 8 to 11 and ``u_edge_south`` for links 12 to 15.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``LINKS``
     - parameter
     - ``int``
     - links in the group (``ROWS`` for E, ``COLS`` for S)
   * - ``i_soft_reset``
     - in
     - ``logic``
     - soft reset pulse of the register file, clears the valid that is loaded with it
   * - ``i_link_valid``, ``i_link_data``
     - in
     - ``logic [LINKS-1:0]``, ``link_t [LINKS-1:0]``
     - from ``o_far_valid`` and ``o_far_data`` of the front end, word ``k`` in cycle ``3+k``
   * - ``o_link_valid``, ``o_link_data``
     - out
     - ``logic [LINKS-1:0]``, ``link_t [LINKS-1:0]``
     - straight from ``valid_r`` and ``data_r`` to the tile inputs, word ``k`` in cycle
       ``4+k``

``valid_r`` is reset and loads ``i_link_valid`` gated by ``i_soft_reset``, as the front end
loads ``edge_valid_r``. ``data_r`` loads in every cycle and is not reset, as ``edge_act_r``,
because the tile's ``in_r`` takes it only with valid.

``rp_cfg_table``
^^^^^^^^^^^^^^^^

One table module serves the gain table (``DATA_W`` 144) and the golden frame table
(``DATA_W`` 160), each with four words. Each instance has its own corrector, because a
golden slot reads golden word ``k+1`` and gain word ``k`` in the same cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_frame_rd``, ``i_frame_idx``
     - in
     - frame read, first in the read arbitration
   * - ``i_host_rd``, ``i_host_we``, ``i_host_idx``, ``i_host_wdata``
     - in
     - host read and write of one data word (check bits are computed inside)
   * - ``o_host_rvalid``
     - out
     - ``o_data`` holds the word of a host read, one cycle after ``i_host_rd``
   * - ``o_data``
     - out
     - corrected data of the read in the same cycle
   * - ``o_frame_ue``
     - out
     - the frame read found an uncorrectable word
   * - ``o_ce``, ``o_ue``
     - out
     - event pulses, one cycle after the read

The host read request and index are registered in the table module before the read
(``host_rd_r``, ``host_idx_r``). They come from the register file in another layout unit,
and the port delay in front of the read, the decoder and the write-back enable made this the
longest path of the front end. A frame read needs no such register, because its request
comes from the front end's own word stage.

The scrub takes the corrector when neither the frame nor the host reads. Every read writes
its codeword back through the single write port, which a host write takes first. The word is
corrected when it had a single error and unchanged otherwise (the fix mask is zero), so the
write enable and the clock gate of the word do not wait for the syndrome. With the enable
taken from the syndrome, the path from the read select through the corrector to the clock
gate missed setup after global route in the front end.

The words are stored in ``rp_latch_ram``, a latch array behind a wrapper like the SRAM
model. A write in cycle ``t`` is captured in the write register ``wdata_r`` at edge ``t+1``,
and the clock gate of the addressed word opens its latches during the high phase of cycle
``t+1``. The latches close at the falling edge, half a cycle before ``wdata_r`` can change,
which gives the hold margin, and a read in cycle ``t+1`` already sees the new word, as with
a flop. Reset opens every gate while ``wdata_r`` is cleared, so every word is zero after
reset. The latch cell is ``rp_latch``, the only source of latches that ``make elab``
accepts. Its simulation model takes the word at the falling edge of the gate, where the
latch closes, because a transparent model would let the new word reach the write enable
before the write register samples it. Every flop sees the same values with either model.
The storage is ``u_ram.g_word[k].u_word.word_r``.

The gained words of a frame, front-end or golden, are written into the link register
``edge_act_r`` at the end of cycle ``3+k``, and ``edge_valid_r`` follows the gain stage. Every
link presents the same word in the same cycle, so the register is shared and each of links 0
to 7 has only a static 8-to-1 pair multiplexer of 16 bits between it and the tile input
registers. Links 8 to 15 take their pair multiplexers from ``act`` instead, and the corner
registers take the word at the end of the same cycle ``3+k``
(see `Edge links across the array`_). No link has a position counter. A soft reset clears the valid bits of the word and
gain stages, and the corner registers gate the far valid with it like the input of
``edge_valid_r``, so nothing of the frame is presented after the soft-reset cycle.

We modelled a per-link word delay (0 to 15) in the mapper and did not build it, because the
II 32 mapping uses none. With the delay, the frame buffer and a 16-bit 32-to-1 word select
on every link take ``rp_fe_port`` from 0.173 to 0.315 mm2. Synthesized alone with Yosys
and ABC on the typical library, the block with the shared link register is 0.182 mm2, against
0.303 mm2 for the delay version with the latch gain table. The checker and the array
simulator refuse a ``link`` line with a nonzero delay.

``rp_seq_swap``
^^^^^^^^^^^^^^^

``rp_seq_swap`` holds ``rp_sequencer`` (``u_sequencer``) and ``rp_swap_ctrl``
(``u_swap_ctrl``) and no logic of its own. Its ports are those of the two modules less the
ones between them, which are the sequencer's ``i_bank``, ``i_base``, ``i_bank_fits``,
``o_period_start``, ``o_start``, ``o_tiles_stop`` and ``o_scrub_advance`` and the swap
control's ports that match them. Both modules take ``i_soft_reset``, ``i_cfg`` and
``i_bank_cfg`` from the same ports. Every other port keeps its name. The table gives the
outputs that are renamed or that also feed the other module.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Module port
   * - ``o_state``
     - out
     - ``o_state`` of the sequencer, also ``i_state`` of the swap control
   * - ``o_bank``
     - out
     - ``o_bank`` of the swap control, also ``i_bank`` of the sequencer
   * - ``o_swap_busy``
     - out
     - ``o_busy`` of the swap control
   * - ``o_bank_refused``
     - out
     - ``o_refused`` of the swap control
   * - ``o_seq_tmr_mismatch``, ``o_swap_tmr_mismatch``
     - out
     - ``o_tmr_mismatch`` of the sequencer and of the swap control

``rp_sequencer``
^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_soft_reset``
     - in
     - ``logic``
     - soft reset from the register file
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - voted ``II`` and ``CTRL.RUN``
   * - ``i_bank_cfg``
     - in
     - ``bank_cfg_t [1:0]``
     - voted settings of both banks, for the start check and the egress timing of each bank
   * - ``i_bank``, ``i_base``, ``i_bank_fits``
     - in
     - ``logic``, ``mem_addr_t``, ``logic``
     - from ``rp_swap_ctrl``: the active bank, written into every token at phase 1, the base
       of a period that starts in this cycle, and the registered fit of the active bank for
       the start check
   * - ``i_strobe``
     - in
     - ``logic``
     - sampled strobe of the front end, cycle 1; starts the array in ``ARMED`` and drains it
       when seen in ``RUN`` outside phase 0
   * - ``i_accept``, ``i_tag``, ``i_tag_gap``, ``i_selftest``, ``i_inframe``
     - in
     -
     - from the front end's event register, cycle 2: the token written at phase 1, and an
       in-frame strobe that marks the token of its period invalid
   * - ``i_alarm``
     - in
     - ``logic``
     - array alarm; sets the ECC flag of every valid token at the end of the cycle
   * - ``i_mem_req``
     - in
     - ``tmr_bit_t``
     - from ``rp_array``: a memory command takes the slot that is in the sync output
       register, so the scrub pointer holds
   * - ``i_maint_armed``
     - in
     - ``tmr_bit_t``
     - armed report of the array
   * - ``o_state``
     - out
     - ``seq_state_e``
     - voted state
   * - ``o_expect``
     - out
     - ``logic``
     - phase 0 in ``RUN``, from the voted register ``u_expect``
   * - ``o_sync_start``, ``o_sync_stop``, ``o_sync_period``
     - out
     - ``tmr_bit_t``
     - registered copies, high in cycle 2 of the period
   * - ``o_sync_maint``
     - out
     - ``maint_t [2:0]``
     - registered copies of the maintenance sync; ``INIT`` ends with the last zeroing slot
   * - ``o_sync_base``
     - out
     - ``mem_addr_t [2:0]``
     - registered copies of ``i_base``, loaded every cycle, kept processes like the sync
       copies. They change only with a period sync
   * - ``o_period_start``, ``o_start``, ``o_tiles_stop``, ``o_scrub_advance``
     - out
     - ``logic``
     - to ``rp_swap_ctrl``: a running period sync is formed in this cycle, it is a start from
       ``ARMED``, a stop sync is formed, the scrub pointer moves on
   * - ``o_eg_cap``
     - out
     - ``logic [1:0]``
     - execution cycle of egress step ``EGRESS_STEP`` (bit 0) and ``EGRESS_STEP+1``
       (bit 1) of the bank of the frame captured
   * - ``o_tok_rd``, ``o_token``
     - out
     - ``logic``, ``token_t``
     - ``ALARM_LAT`` cycles after ``o_eg_cap[1]``: the token of the frame just captured,
       read and freed; from the voted read register ``u_read``
   * - ``o_mem_allow``
     - out
     - ``logic``
     - state is ``CONFIG``
   * - ``o_tmr_mismatch``
     - out
     - ``logic``
     - event pulse

The read register ``u_read`` (the read flag, the token index and the token) and the capture
register ``u_eg_cap`` are both triplicated in ``rp_tmr_reg``. They are loaded one cycle
ahead from the next state, phase, run flags, period and token table, so no input port
reaches ``o_token``, ``o_tok_rd`` or ``o_eg_cap`` through logic. A combinational read from
``i_cfg`` missed setup by 0.01 ns and hold by 0.30 ns in a layout of the sequencer
(``make pnr-unit UNIT=rp_sequencer``), hence the registers. Loading them a cycle ahead has
three consequences:

* an alarm in the read cycle does not reach the token, so the last alarm that flags a
  frame is the one caused by its last egress step;
* ``o_tok_rd`` and ``o_eg_cap`` are not gated in a soft-reset cycle. The egress does not load
  a read of that cycle into its frame register and clears its captures, so nothing reaches
  the uplink. In the cycle after the soft reset both are low, because the registers load the
  state after it, with a cleared token table and phase;
* like the alarm, a stop reaches the token only up to the cycle before the read. When
  ``CTRL.RUN`` is seen low in the cycle before the read, the next state is ``STOPPING`` and
  the token leaves invalid. When it is first seen low in the read cycle, the token has
  already been loaded and leaves without the flag.

Apart from the outputs to ``rp_swap_ctrl``, no input port reaches an output port through logic.
``o_expect`` leaves ``u_expect``, which is loaded a cycle ahead from the next state and phase,
and ``o_state`` and ``o_mem_allow`` are the voted state and a compare of it. The front end
presents its classification a cycle after the strobe is classified, so the token of a period is
written at phase 1 (``token_write``), and ``u_alarm`` carries an alarm of phase 0 into it. The
start and the drain are taken from ``i_strobe`` in the classification cycle, so the tiles keep
their timing. The layout notes give the reasons (expected frame).

The sync and maintenance copies (``g_sync[k]``) are each written by a kept process of their
own. Written from one process, Yosys merged the three copies of each bit into one flop, so
one upset would have reached all three copies in the tiles.

``rp_swap_ctrl``
^^^^^^^^^^^^^^^^

``rp_swap_ctrl`` takes the voted ``i_cfg`` and ``i_bank_cfg``, the state, the sequencer's
``i_period_start``, ``i_start``, ``i_tiles_stop`` and ``i_scrub_advance``, the array's scrub
double error with its word, memory and tile (``i_scrub_ue*``), the register request bus
(``i_wr``, ``i_addr``, ``i_wdata``) for ``BANK``, the register file's strobes ``i_swap_req`` and
``i_fault_clr`` in ``S``, and ``i_bank_wr``, the OR of the bank write pulses of the store, the
register file and the scorer. It gives the active bank ``o_bank``, the base ``o_base`` of a
period starting in the cycle, ``o_bank_fits``, ``o_busy`` (pending or in progress) for the
write and command refusals, ``o_refused`` for a refused ``BANK`` write, a read port answering
one cycle after ``i_addr`` like the store, and ``o_tmr_mismatch``.

``rp_egress``
^^^^^^^^^^^^^^

Registers the four egress links on ``o_eg_cap[0]`` and ``o_eg_cap[1]`` and, one cycle after
``o_tok_rd`` with a valid token, presents one ``latent_frame_t`` for one cycle. Every output
comes from a register, and no input reaches an output through logic.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_soft_reset``
     - in
     - ``logic``
     - clears the captures, and a read in the same cycle does not leave
   * - ``i_egress_valid``, ``i_egress_data``
     - in
     - ``logic [3:0]``, ``link_t [3:0]``
     - E outputs of column 3, an undriven link captured as zero
   * - ``i_eg_cap``
     - in
     - ``logic [1:0]``
     - first and second capture, from the sequencer
   * - ``i_tok_rd``, ``i_token``
     - in
     - ``logic``, ``token_t``
     - token read, from the sequencer's read register
   * - ``o_frame_valid``
     - out
     - ``logic``
     - high for one cycle, the cycle after a read of a valid token without a soft reset;
       voted from ``u_valid`` (``rp_tmr_reg``)
   * - ``o_frame``
     - out
     - ``latent_frame_t``
     - tag and flags from ``tag_r`` and ``flags_r``, loaded on every read, and the latents
       from the capture registers
   * - ``o_tmr_mismatch``
     - out
     - ``logic``
     - copies of ``u_valid`` differ

The capture registers double as the latents of the frame register. They hold in the cycle
after a read, because the sequencer never captures there, and a read of a token with the
invalid flag clears them, so the latents of an invalid frame are zero. This saves 128 flops
over a separate latent register. The tag and flags are datapath and single, like the header
register of the uplink formatter.

``rp_uplink_fmt``
^^^^^^^^^^^^^^^^^

Takes ``latent_frame_t`` and sends the header in the next cycle and the four latent words
in the four cycles after it. The word count and the valid and first bits are one
``rp_tmr_reg`` (``u_ctl``), and its mismatch reaches ``rp_upset_mon`` through the variant
mismatch input of ``rp_core``, which the encoder build does not use otherwise.

``rp_i2c_target`` and ``rp_regfile``
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The I2C target turns transfers into byte requests on the host bus, and the register file
serves them on the register bus towards the owners of the registers. Every output of both
comes from a register, and no input reaches an output through logic.

The bus state machine decides each change of SDA in the cycle in which the filtered SCL
falls, and the drive on the pin (``sda_out`` in the control state) takes it only
when a hold counter loaded with 22 at that fall runs out, at edge 30. A START or STOP clears
both at once. A filtered SCL rise before the count ends drops the pending change, so SDA
never moves in a high phase, and a bus whose low phase is shorter than the interface
specification allows then sees a wrong bit instead of a false START or STOP. The counter and
the drive are part of the triplicated control state.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``o_bus_wr``, ``o_bus_rd``, ``o_bus_addr``, ``o_bus_wdata``
     - target out
     - one-cycle request from the target's triplicated control state and pointer
   * - ``i_bus_rdata``
     - target in
     - the byte of a read, ``BUS_RD_LAT`` (3, ``rp_reg_pkg``) cycles after ``o_bus_rd``;
       the target loads it from a delay line of ``o_bus_rd`` in its control state
   * - ``i_ready``, ``o_ready``
     - target in, register file out
     - access allowed (after ``INIT``), registered in the register file
   * - ``o_reg_wr``, ``o_reg_rd``, ``o_reg_addr``, ``o_reg_wdata``
     - register file out
     - the request, one cycle after the target's strobe, from the triplicated request
       registers; address and data hold until the next request
   * - ``i_cfg_rdata``, ``i_cfg_rhit`` and the monitor, self-test and variant pairs
     - register file in
     - the owners' answers, registered by each owner in the cycle after ``o_reg_rd``
   * - ``o_alarm_clr``, ``o_refused_clr``, ``o_stuck_clr``, ``o_selftest_refused_clr``,
       ``o_soft_reset``, ``o_selftest_cmd``
     - register file out
     - one-cycle strobes, one cycle after ``o_reg_wr``, from a triplicated register
   * - ``o_mem_cmd``, ``o_gain_we``, ``o_gain_rd``, ``o_golden_we``, ``o_golden_rd``
     - register file out
     - memory commands and table strobes, one cycle after the ``MEM_CMD`` write on the
       register bus, from triplicated registers

The register file's own registers (``ID``, ``VARIANT``, ``STATUS``, ``MEM_TARGET``,
``MEM_ADDR``, ``MEM_STATUS`` and the staging bytes) are selected into ``own_rdata_r`` in the
cycle of ``o_reg_rd``, as the owners select theirs, so every register answers with one
latency. The read registers of the owners and of the register file are single flops loaded
from the address every cycle (the register file's on a read), because an upset there changes
one answer at most.

``rp_cfg_store`` and ``rp_upset_mon``
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``rp_cfg_store`` holds the settings of one copy (``CTRL.RUN`` in ``u_run``, ``II`` in ``u_ii``
and ``HOST_BANK`` in ``u_host_bank``) and, in ``g_bank[b]`` for each bank, ``u_latent_signed``,
``u_egress_periods``, ``u_egress_step``, ``u_prologue``, ``u_kernel_id``, ``u_source_id``,
``u_signature`` and ``u_link_cfg`` (one 48-bit register, link ``l`` in bits ``3l+2:3l``), every
one an ``rp_tmr_reg`` with refresh. Its byte write port (``i_wr``, ``i_addr``, ``i_wdata``,
``i_state``, ``i_active_bank``, ``i_swap_busy``) applies the write rules of the banked
settings and the range checks and reports a refusal on ``o_refused``. A taken write into
copy ``b`` pulses ``o_bank_wr[b]`` one cycle later, from the triplicated ``u_bank_wr``, for the
clean states of ``rp_swap_ctrl``. The read port (``i_addr``, and ``o_rdata`` and ``o_rhit``
registered one cycle later) reads the copy of ``HOST_BANK``. The outputs are the voted
``o_cfg``, ``o_bank_cfg``, ``o_link_cfg`` and ``o_signature`` of both banks, and
``o_tmr_mismatch``.

``rp_upset_mon`` keeps the eleven 16-bit saturating counters of the core's register map
(the eight at ``0x0010`` and the three at ``0x0050``) in triplicated registers, from event
pulses, and the four sticky bits of ``STATUS``. Its read port answers one
cycle after ``i_rd`` and ``i_addr``, and the high-byte snapshot of a low-byte read is taken
at the edge that registers the low byte.

``rp_rst_sync``
^^^^^^^^^^^^^^^

Both tops reset the core and the variant units from ``rp_rst_sync`` (``u_rst_sync``). It
holds three two-flop chains (``g_chain[k].meta_r`` and ``g_chain[k].sync_r``), each in its own
kept process, and ``o_rst_n`` is the majority of the three ``sync_r`` flops. Every chain is
cleared at a clock edge that samples ``i_rst_n`` low (a synchronous clear, like every other
register) and loads a constant 1 once it is released, so a chain hit by
an upset is back in step two cycles later without a refresh from the vote. The vote is
combinational, which keeps the edges of the Reset section of the interface specification.

With a single synchronizer, an upset of its second flop would reset the whole block in
traffic, so frames in flight would be lost and every configuration register would take its
reset value. With the vote, one upset chain changes nothing at the output. The chains report
no mismatch, because a chain that resolves the released input one edge after the others would
count an upset after every reset.
