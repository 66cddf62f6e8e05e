Design review
=============

The architecture was reviewed before design by reviewers who had no part in it and who
read only the requirements and the plan. They worked concrete cases through it and reported
only faults they could show. A second review of the plan, by reading only, added six cases.
A third review read the revised reference mapping and area sections against the figures of
the first build, a fourth read the third-round sections on the II 32 mapping and on area,
and a fifth read the changes made for the release. A sixth read the plan's section on the
hitless reload through a shadow bank. The last table holds the faults in the
timing between the layout units, found by the first unit layouts and by the port-to-port
check, with the registers that fix them.
Every finding below is folded into the design or the specification. The last column names
the test or run that covers it, or says plainly that nothing covers it yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - The tiles start about five cycles after the first strobe, so words 0 to 2 of the
       first frame after a start are overwritten in the edge registers before any tile
       routes them, and the frame is accepted unflagged. Every relock repeats it.
     - high
     - Starts and stops only at a period boundary. The start sync launches the two-cycle
       read-ahead, the front-end pipeline to the edge is exactly ``START_LAT`` deep, and the
       input words occupy steps 0 to 3.
     - ``top_dense_random`` (first frame after ``CONFIG``), ``top_offphase_relock`` (first
       frame after a relock), both with ``LOCKSTEP_ERRORS`` still 0 at the end, ``fe_seq``
   * - DR2
     - After ``DRAIN`` the tiles still count the old period, so the new start reloads them
       (16 false lockstep errors) and stale read-ahead words run as steps 0 and 1. Stopped
       tiles can lose the read of step 0 to the free-running maintenance slot.
     - high
     - Tiles stop on a stop sync at a period boundary. The execution read of step 0 takes
       the SRAM port ahead of any maintenance operation due in the same cycle.
     - ``tile_mem`` (start while a maintenance operation is due), ``maint`` (a start in the
       cycle of a stopped slot and one cycle after it), ``top_offphase_relock`` (no lockstep
       error after the relock); a relock with a correction pending at the strobe is not
       tested at the top level
   * - DR3
     - At II 32 the next frame's first dense MAC clears bank B before a partner two hops
       away has delivered its partial, so one latent is wrong in every frame.
     - high
     - Group accumulation sums each lane group straight into its capture register, so the
       dense layer needs no second bank, and partial sends read only the captures through the
       output buffer. The mapper's checker books every accumulator, capture and buffer
       lifetime modulo II.
     - ``mapper`` (the checker refuses a capture cleared before its read),
       ``top_dense_random``, ``top_refnet_ii64`` and ``top_refnet_ii48`` (two frames in
       flight), ``mapper_refnet_ii32`` (the II 32 image on the array simulator),
       ``top_refnet_ii32`` (the same image at the top level, every frame bit-exact)
   * - DR4
     - At II 16 with the largest egress offset and the readout stalled, a 24-slot raw store
       has no slot for the next frame and drops or overwrites one silently.
     - high
     - 32 slots, and a frame that finds no slot or a full derandomizer is flagged and
       counted.
     - ``raw_pipe`` (derandomizer full at II 16 with the readout held off, frames left
       without a slot), ``trig_derand_full`` and ``trig_ii16_derand_full`` (II 16 at the top
       level, every overflow flag predicted exactly by the model), and
       ``trig_ii16_late_derand_full`` at ``EGRESS_PERIODS`` 6 and ``EGRESS_STEP`` 13 on a held
       case of eight activations per frame, because no full network is mapped at that offset
   * - DR5
     - A scrub read of word X finds a single error, a configuration write to X follows, and
       the pending write-back later restores the old word over the new one.
     - high
     - A write command cancels a pending correction for that word and any read of it in
       the SRAM or decode stage. A correction rewrites only the corrected bit through the
       bit mask.
     - ``tile_mem`` (write while a scrub read of a planted error is in flight), ``maint`` (a
       write that takes the slot of an armed rewrite while the other tiles scrub)
   * - DR6
     - A double error in the word of the last egress hop is decoded one cycle before the
       hop, and the alarm reaches the tokens after the back end has read them.
     - high
     - The alarm reaches the tokens ``ALARM_LAT`` cycles after the step executes, and the
       flags are read ``ALARM_LAT`` cycles after the second egress capture.
     - ``top_ecc_double`` (a double error in the schedule word of the last egress hop, and
       one in the weight word of the first MAC step rather than the last dense step),
       ``fe_seq`` (alarm at the read boundary)
   * - DR7
     - An upset in the address of a pending write-back writes a valid codeword into
       another word, which stays wrong and is never seen by scrub.
     - high
     - The pending record and the address and enable of the memory write path are
       triplicated.
     - ``top_upset_campaign`` (random single-copy upsets of the pending, watch and check
       records among the other triplicated registers, every frame bit-exact),
       ``top_upset_pending`` (an upset of one copy of the pending address at the moment of
       its rewrite), ``tile_mem`` (a command copy with a wrong address is outvoted on the
       write path)
   * - DR8
     - At full frame rate the golden frame either replaces an accepted frame or waits
       forever for an empty slot.
     - high
     - Self-test only in ``RUN``. The golden frame takes the next slot and that slot's
       strobe is counted as displaced.
     - ``selftest`` (accepted in ``RUN`` only, displaced count, refused while busy),
       ``top_selftest`` (every accepted frame has one output at full rate, refused command in
       ``CONFIG``)
   * - DR9
     - A soft reset during a readout cuts a packet, and the receiver cannot find the start
       of the next one.
     - medium
     - Readout words carry first-word and last-word markers, and a cut packet is not
       resumed.
     - ``raw_pipe`` (soft resets in mid-packet, each followed by a whole packet),
       ``trig_soft_reset``
   * - DR10
     - The golden frame is read only on self-test, so single upsets pile up into an
       uncorrectable word.
     - medium
     - The configuration tables are scrubbed in the background and corrected words are
       written back.
     - ``fe_seq`` (gain table correction, write-back and background scrub), ``selftest``
       (golden table single and double errors, scrub write-back),
       ``top_selftest_golden_ecc`` and ``trig_selftest_golden_ecc`` (single errors in golden
       and gain words at a golden slot, and a golden error after the read that the next scrub
       corrects at its due cycle), ``top_selftest_golden_double`` and
       ``trig_selftest_golden_double`` (a double golden error fails the self-test, is counted
       by every read and scrub until the host writes the word again), ``top_upset_full``
       (single upsets of the table words among the configuration flops)
   * - DR11
     - A count from IHP cell areas gives 2.6 mm2 for the encoder against 2.0 mm2.
     - high
     - Clock-gated lane accumulators, link registers and output buffer, group sums on the
       lane adders, a 12-bit requant multiplier, bit-mask corrections, triplication only where
       control is used.
     - ``make synth`` and ``make synth-tile`` (see RV1); the target is missed and listed
       in the known issues
   * - DR12
     - The start-matching delay, the alarm latency and shared requant slots add about 10
       cycles to the first latency table.
     - medium
     - Revised budget of about 75 cycles against 80 for the encoder and 81 against 96 for
       the trigger.
     - ``top_dense_random`` measures 34 cycles on every frame of the one-layer network,
       ``top_refnet_ii48`` 61 and ``top_refnet_ii64`` 60 cycles on the reference network,
       and ``trig_refnet_ii48`` a trigger latency of 78 cycles; ``top_refnet_ii32``
       measures 56 cycles on the II 32 image

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - At II 16 with an egress offset of 7 and the second capture at step 14, the flags of
       frame p are read at step 0 of period p+8, after the token of frame p+8 has taken the
       same entry. Frame p leaves with the wrong tag or not at all.
     - high
     - ``EGRESS_PERIODS`` is limited to 6 and a larger value is refused. The sequencer
       asserts that every token is read before its entry is rewritten.
     - ``cfg`` (value 7 refused), ``fe_seq`` (II 16 at the largest offset and step, token
       assertion)
   * - R2
     - With a prescale of 2, one datapath upset that drops one frame below the threshold
       shifts the prescale phase and changes every later trigger decision.
     - high
     - The prescale counter advances on every accepted frame, whatever its score, and a
       passing frame is kept when the counter is at zero.
     - ``scorer`` (prescale sequence with a failing frame in the middle), ``trig_prescale``
   * - R3
     - A self-test frame gets a trigger decision but no raw-store entry, so a raw pipe that
       matches decisions to stored frames in order is off by one from then on.
     - high
     - A self-test decision has trigger bit 0 and touches neither the prescale nor the raw
       store. The raw pipe keeps the slot and a stored bit of every accepted front-end frame in
       arrival order, and each front-end decision takes the oldest record, so a frame that was
       not stored still consumes its own record.
     - ``raw_pipe`` and ``scorer`` (self-test and invalid frames among front-end frames),
       ``trig_selftest`` (a self-test slot at full rate)
   * - R4
     - A bit of the I2C staging registers flips during a slow load, the encoder computes
       correct check bits for the wrong data, and the wrong weight is never flagged.
     - high
     - The I2C receive register and the staging registers are triplicated up to the
       encoder.
     - ``i2c`` (an upset of a staging copy and of the receive shift register during a load
       leaves the written codeword correct)
   * - R5
     - With ReLU off the result format is undefined, so a result of -5 can be read as 0,
       251 or -5 by the requantizer, scorer and model.
     - medium
     - ReLU on saturates to 0..255. ReLU off saturates to -128..127 as a two's complement
       byte, and ``CTRL.LATENT_SIGNED`` tells software and the scorer that latents are
       signed.
     - ``tile_compute`` (signed saturation at both ends)
   * - R6
     - A stuck bit is found and rewritten every period, the single pending record stays
       taken, and the scrub pointer never moves again, so errors elsewhere pile up.
     - high
     - The slot after a correction write is always a scrub read in every tile. A bit whose
       rewrite did not hold is not recorded again until a full scrub pass has ended, and is
       reported.
     - ``tile_mem`` (a stuck bit does not stop scrub), ``maint`` (pass bound with a stuck
       bit), ``i2c`` (``STATUS`` bit 6)

Review of the revision after the first build
--------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - At II 32 a frame needs 4 input steps, 9 taps, about 5 hand-over cycles and 16 to 18
       dense steps, more than the 31 usable steps. In the first tile the next frame's input
       parks in the W and N registers that the dense rings hold, and both phases need the
       lanes, so frames cannot overlap and the last latent leaves near 85 cycles.
     - high
     - An output buffer and group accumulation in the tile, so convolution results wait as
       bytes while the accumulators take the next frame and the dense layer needs no second
       bank, and an exact modulo scheduler (CP-SAT) over the tile resources with the latency
       bound as a constraint.
     - ``mapper_refnet_ii32`` checks the II 32 image of the ring template (56 cycles,
       78.1%), which needs the S input links and the pair setting of the N links, and
       ``top_refnet_ii32`` measures the same 56 cycles at the top level. II 48 maps at
       61 cycles (``top_refnet_ii48``) and II 64 at 60 (``top_refnet_ii64``)
   * - RV1
     - The listed area cuts stop near 0.145 mm2 per tile and 2.5 mm2 for the encoder, and
       16 tiles of 0.110 mm2 with a 0.240 mm2 periphery is exactly 2.00 mm2, not under.
     - high
     - Budget of 0.105 mm2 per tile and 0.30 mm2 for the periphery. The per-tile command
       registers and bank B are removed, the memory controller trimmed, multipliers mapped as
       radix-4 Booth and the requant shifter narrowed, measured after each cut.
     - ``make synth`` and ``make synth-tile`` print the per-unit table. The cuts of this
       review were measured in two rounds and those of T2 in a third, and the target is
       missed and listed in the known issues
   * - RV2
     - In a disjoint-traffic shape, pair-mode output k is lanes 2k and 2k+1, which group
       accumulation would merge, and one bank is cleared by the accumulate at step 20 before
       the requantizer has drained it.
     - high
     - The shape is dropped and the mapping keeps two blocks of counter-rotating rings with
       partner pairs. The scheduler's model is the built datapath and the array simulator
       checks every image.
     - ``mapper`` (committed images on the simulator), ``mapper_sched``
   * - RV3
     - Control bits that overflow into the weight word escape the uncorrectable-error rule:
       at a step without a MAC, a double error in the weight word lets a bad byte select
       write into another buffer word, and no frame is flagged.
     - high
     - An uncorrectable error in either word read for execution makes the whole step idle
       and raises the alarm, whatever the step does.
     - ``tile_mem`` (double errors in the weight word of MAC, route-only and send-only
       steps), ``top_refnet_ecc_nomac``
   * - RV4
     - A free injection pattern (any cell on any link in any cycle) needs about 8,000 mux
       bits, a 1,350-bit table in SECDED flops and 512 flops for the frame, about 0.2 mm2.
     - medium
     - A word delay per edge link on the fixed word order was planned. It was modelled in
       the mapper and not built, because the II 32 mapping needs none and it would add about
       0.13 mm2. Each link carries a configured pair of the word instead (T1).
     - ``make synth`` (front end in the per-unit table), ``mapper``
       (``checker_refuses_link_delay`` and ``simulator_refuses_link_delay``)
   * - RV5
     - With the scrub pointer in the sequencer, a tile's rewrite report for period P arrives
       after the sync for P+1 has left with the next address, so one tile skips an address
       and the others read one twice.
     - medium
     - The scrub address travels with the maintenance slot instead of the period sync. A tile
       arms a pending correction in one slot, rewrites it in the next and reports the armed
       flag at once; the sequencer repeats the address of a slot in which a tile rewrote, and
       no correction is armed in that slot.
     - ``maint`` (rewrites of four tiles found in one period fall in the same reserved step
       and repeat that address once; every tile scrubs all 128 words within 256 periods with
       rewrites in several tiles and a stuck bit), ``tile_mem``

Review of the third round
-------------------------

One reviewer read the requirements and the whole plan with its third-round sections on the
II 32 mapping and on area.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Repeating the near input links on the far edges gives the E input of tile (0,3)
       columns 0 and 1 of the even image rows and the W input of tile (3,0) columns 6 and 7.
       Neither tile's window uses them, so both still need taps through ring registers, and
       tile (3,3) still needs column 5 through one.
     - high
     - Each of the 16 input links carries a configured activation pair of the word (8:1),
       with the first build's order as the reset value of links 0 to 7. The scheduler
       models the real link contents.
     - the scheduler run recorded in the microarchitecture note, which ``make schedules``
       repeats (the II 32 template is infeasible with every link at its reset pair and maps
       with the pairs of links 4 to 7 changed), ``fe_seq`` (every pair on every link), ``top_refnet_ii32`` and the
       ``top_refnet32_*`` corner cases on the II 32 image
   * - T2
     - On the plan's own figures a tile after the cuts is about 0.151 mm2, so 16 tiles alone
       are 2.42 mm2, and a lean tile of 0.12 mm2 with the 0.26 mm2 control periphery is
       2.18 mm2 before the front end and self-test.
     - high
     - Further cuts in compute and the control periphery, and the enabler cost counted. The
       larger options (a shared requantizer, a codeword register in place of the decode
       register, fewer TMR fields) break a requirement or save too little, so the target
       stays and the miss is listed.
     - ``make synth`` per-unit table after each cut; the target is missed and listed in the
       known issues with the best figure
   * - T3
     - In each cycle of a golden slot, a golden word and a gain word are both read and both
       must be corrected. One shared corrector can decode only one of them, so one table
       would be used uncorrected or the frame path would stall.
     - medium
     - One SECDED table module, instantiated once per table, each instance with its own
       read corrector.
     - ``selftest`` (a golden slot with a single error planted in every golden word and every
       gain word it reads, bit-exact, both correctors writing back, the two corrections of
       one cycle counted once), ``top_selftest_golden_ecc`` and ``trig_selftest_golden_ecc``
       (single errors in golden word k and gain word k, which are read in different cycles,
       so the count of two corrections in one cycle is tested at unit level only)
   * - T4
     - A field taken from the next step's word is lost at the reserved step: a dense MAC at
       step 30 of II 32 would take its accumulate control from word 31, so its product is
       never accumulated and nothing is flagged.
     - medium
     - Every field of a step comes from that step's own words and is carried in TMR to its
       last stage, then dropped.
     - ``tile_compute`` (MACs and requants in the last usable steps at II 16 and II 32, with
       the reserved step after them), ``top_refnet_ii32`` (every tile runs MACs at steps 28
       to 30 of each period)

Review of the release changes
-----------------------------

One reviewer read the requirements and the changed sections of the specification and the
microarchitecture note: the tile's codeword register with its earlier reads and slots, the
triplicated reset synchronizer, and the sequencer's registered token read and captures with
the triplicated response flops. Each case below was then checked against the RTL. Where
the RTL already did the right thing, the fix is the sentence now in the specification and
a directed test.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A soft reset in the cycle before a frame's read cycle. If the token read register
       loads from the token table before the reset clears it, the frame leaves with zero
       latents and no invalid flag, although the frame is lost.
     - medium
     - The read and capture registers load the state after the soft reset (the RTL already
       did). The Soft reset section says so.
     - ``fe_seq`` (soft reset one cycle before a read cycle: the frames after it are not
       read)
   * - C2
     - If the egress capture register were single, one upset in the capture cycle would
       reload two latents from a later step, unflagged.
     - medium
     - It is an ``rp_tmr_reg`` (``u_eg_cap``), like ``u_read``, and the specification says
       so.
     - full campaigns (control class), ``make formal`` (``seq``, TMR voting)
   * - C3
     - The text said a stop in the read cycle still marks the token invalid, which the
       register timing cannot do. Two checkers would differ on that frame.
     - medium
     - A stop seen in the cycle before the read marks the token invalid and one in the read
       cycle does not, as for the alarm.
     - ``fe_seq``, ``top_drain_stop``
   * - C4
     - A configuration write to a word with an armed correction reaches the tile in the
       cycle of that word's slot, and the deferred rewrite writes the old bit into the new
       word. With the arm and the cancel in one cycle, the order was not given.
     - medium
     - A command at the tile input gives the slot up, the rewrite decision is taken from the
       pending record in the cycle of the access, and a cancel wins over an arm. The
       specification states the rule.
     - ``tile_mem`` (write at the input one cycle before, in and after the slot cycle, armed
       and unarmed, and behind a deferred access)
   * - C5
     - The codeword register is a single copy ahead of the decoders. An upset there is
       counted as a corrected error, can arm a rewrite, can declare a stuck bit on the first
       read after a rewrite, and with a latent single error in the same word makes the step
       uncorrectable.
     - medium
     - The specification states that an upset of the codeword register acts as a single
       memory error. The cases are listed in the README's known issues.
     - full campaigns (datapath class); no directed test
   * - C6
     - The read-ahead and the early slots act on the sync copies and commands in the cycle
       they reach the tile, after crossing the array, where they used to enter registers.
     - medium
     - The syncs and memory commands leave their units straight from a register and take the
       broadcast budget (4.4 ns at the tile pins, after a 2.62 ns wire across the array), so
       the tile layout times these paths inside the tile against it. The voted II is
       registered in the tile as it arrives (X6).
     - ``make pnr-unit UNIT=rp_tile``
   * - C7
     - The area table predated the codeword register.
     - medium
     - The table is regenerated from ``make synth``.
     - ``make synth``
   * - C8
     - The flags that cancel a read held in the codeword register cannot be set from the
       register file, which keeps commands at least six cycles apart.
     - low
     - Kept for a command pair two cycles apart, which only the unit testbench drives.
     - ``tile_mem`` (deferred scrub read followed by a write)

Review of the hitless reload
----------------------------

One reviewer read the requirements and the whole plan with its section on the hitless reload
through a shadow bank, and worked cases where the swap meets the rest of the block: host
commands in the reserved step, the base add, the scrub bound, the spacing of frames at the
back end, the token depth, drain, configure, soft reset and self-test during a swap.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Network A runs in bank 0 with no prologue and B is swapped in from bank 1 with an
       A-to-B prologue. A swap back to bank 0 without rewriting it passes every check, the
       base jumps to A's kernel, and the B frame still in flight gets A's stage-1 operations
       on B's registers. Its latents are wrong and its flags clean. A prologue built from
       another kernel, or one period too short, does the same.
     - high
     - Each bank carries ``KERNEL_ID`` and ``SOURCE_ID``, written from the mapper's output
       and protected like every banked setting. A swap is refused unless the shadow's
       ``SOURCE_ID`` equals the active ``KERNEL_ID`` and its ``PROLOGUE`` is at least the
       active ``EGRESS_PERIODS`` (``SWAP_REFUSED`` bits 2 and 3).
     - ``top_swap_refnet`` (a rollback without a new prologue refused with bits 2 and 3, then the
       rollback with its prologue bit-exact), ``top_swap_refused`` (a wrong ``SOURCE_ID`` and a
       ``PROLOGUE`` one period short, each refused with no frame changed), ``swap``
   * - H2
     - A setting the mapper writes per network but held once (a link pair select, the egress
       timing, the latent sign mode) serves both banks across the swap, so every frame of one
       bank is computed or scored with the other network's setting, with no flag.
     - high
     - Every setting the mapper writes for a network is banked, the sign mode included, and
       the specification's list is checked against the mapper's output.
     - ``banked_list`` (the specification's list against the mapper's bank image),
       ``top_swap_signed`` (two networks that differ in link pairs, egress time and sign
       mode, bit-exact across the swap)
   * - H3
     - A shadow word takes two upsets between scrub visits, or scrub has already found a
       double error there, which flags no frame. After the swap the bad step runs idle every
       period and the alarm flags every frame of the new network until the host reloads.
     - high
     - A swap is refused (``SWAP_REFUSED`` bit 6) until 512 scrub advances, a full pass, have
       covered the bank since the last host write to it or its settings with no double error
       found in it. The first double error in the shadow bank is recorded with its tile,
       memory and word.
     - ``top_swap_refused`` (a request right after a host write refused until the pass
       ends, then taken), ``top_swap_fault`` (a planted double error refused and recorded,
       taken after the rewrite and a pass), ``swap``
   * - H4
     - At II 16 the active network's egress is at period offset 5. Its frames need five
       prologue periods, which fit the bank, but a two-bit ``PROLOGUE`` cannot hold 5.
     - medium
     - ``PROLOGUE`` is 0 to 7, limited only by ``(PROLOGUE + 1) * II <= 128``, and the
       specification gives per II the largest active ``EGRESS_PERIODS`` that can be swapped.
     - ``top_swap_held_ii16`` (a swap at II 16 from an active ``EGRESS_PERIODS`` of 6 with a
       prologue of 6 periods, bit-exact)

Timing between the layout units
-------------------------------

The units are laid out one by one against port budgets, and the first layouts showed that
the budgets did not add up on the chip. These cases were worked from the unit layouts and
from ``make ports``, which lists every path from an input port to an output port of a
layout unit.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - Every output had to hold for 1.04 ns after the edge while a unit's own tree is about
       0.25 ns deep at the fast corner, so hold repair put two to four delay cells on most
       register outputs. They then arrived 4 to 4.7 ns after the edge, past the 3.12 ns that
       the neighbour's input budget assumed.
     - high
     - Port delays are relative to a reference register of the unit, the top-level tree
       balances the registers of all units within 0.1 ns, and inputs carry the hold margin.
       Every connection class adds output arrival, wire and skew up to the receiving input
       arrival, and the layout report fails on a late output.
     - ``make pnr`` (output arrival against its limit in ``syn/pnr_report.py``)
   * - X2
     - A register read ran from the I2C target through the register file and the owner's
       decoder back into the register file in one cycle, about 11.7 ns at the slow corner.
     - high
     - The register file registers the request and its ready, every owner registers its
       read data and hit, and the I2C target takes the byte ``BUS_RD_LAT`` = 3 cycles after
       the read.
     - ``i2c``, ``cfg``, ``selftest``, ``scorer``, ``raw_pipe``, ``top_i2c_config`` and the
       register tests of both variants; ``make ports``
   * - X3
     - The token read, the egress mask and the uplink or scorer register made one cycle of
       about 10.6 ns.
     - high
     - The egress registers the frame, at one more cycle of latency (56 cycles for the
       reference network at II 32, 73 to the trigger decision).
     - ``uplink``, ``top_refnet_ii32``, ``trig_refnet_ii32``; ``make formal`` (seq)
   * - X4
     - The sequencer's ``o_expect`` passed through the front end's classification and back
       into the token table in one cycle, and ``i_soft_reset`` reached ``o_expect``.
     - high
     - The sequencer loads ``o_expect`` a cycle ahead into a triplicated register, the front
       end registers its classification and gates the missing event with the soft reset,
       and the token is written at phase 1.
     - ``fe_seq``, ``top_soft_reset_slot``; ``make formal`` (seq)
   * - X5
     - Links 8 to 15 crossed the array from the front end with no register, up to 6.7 mm,
       about 2.6 ns on the average wire RC, with nothing left for skew.
     - high
     - Corner registers (``rp_edge_reg``) at the north-east and south-west corners, and the
       front end launches these links a cycle earlier from its gain stage. Schedules are
       unchanged.
     - ``fe_seq``, ``top_refnet_ii32``, ``top_refnet_ii48``, ``top_refnet_ii64``,
       ``trig_ii16_derand_full``; the leg table in the layout notes
   * - X6
     - In the tile layout the voted II ran from the tile's input through the step rules to
       the SRAM data and address pins (-0.90 ns at the slow corner), and the OR of every
       mismatch flag left the tile unregistered (-0.77 ns).
     - high
     - The tile registers the II in three copies as it arrives and registers its mismatch
       event before it leaves. The II changes only while the array is stopped.
     - ``make pnr-unit UNIT=rp_tile``, ``array`` (mismatch timing), ``tile_mem``
   * - X7
     - ``rp_tile_ctrl`` wrote its step rules twice, once on the current state for the
       assertions and once on the next state for the read-ahead, so a fix to one could miss
       the other.
     - low
     - One function applied to both, with assertions that tie the read-ahead to the issued
       step and the counter. The rewrite is proved equivalent to the laid-out tile.
     - ``scripts/unit_eqy.sh``, ``tile_mem``, ``make formal``
   * - X8
     - ``make ports`` found further port-to-port paths in the front end (``i_golden_take``,
       ``i_soft_reset`` and ``i_state`` to the accept, tag and golden outputs) and in the
       self-test (``i_start``, ``i_state``, ``i_soft_reset`` and ``i_signature`` to the
       refusal and result pulses).
     - high
     - The front end's event register takes the whole classification, the raw tap leaves the
       word stage, and the self-test finds its golden slot itself and registers its pulses.
       The soft-reset gate of the front end's far valid (``i_soft_reset`` to
       ``o_far_valid``, added with X5) moved into the corner registers, which take the soft
       reset themselves.
     - ``make ports``, ``fe_seq``, ``selftest``, ``top_selftest``, ``top_soft_reset``,
       ``top_soft_reset_slot``
   * - X9
     - Hold repaired to 0.2 ns on the global-route estimate ended at -0.088 ns on the
       extracted tile (sync input to the SRAM address).
     - medium
     - Hold is repaired to 0.4 ns in every unit.
     - ``make pnr-unit UNIT=rp_tile``
   * - X10
     - ``rp_edge_reg`` missed hold by 0.044 ns at the fast corner on ``i_rst_n``, which the
       corner class (every input) let arrive as late as 9.2 ns, so no delay cell fitted. The
       link inputs kept 0.053 ns of setup behind their delay cells.
     - medium
     - The corner class takes the link inputs only, so the reset arrives as at any unit and
       the soft reset in the broadcast class. The far leg's least wire delay, 0.15 ns at the
       fast corner, enters the minimum input delay of the link inputs.
     - ``make pnr-unit UNIT=rp_edge_reg``
   * - X11
     - The golden word leaves ``rp_selftest`` through the golden table's read multiplexer and
       its SECDED corrector with no register, and reaches ``o_word`` about 5.8 ns after the
       edge at the slow corner, against the 4.1 ns that the front end's input budget leaves.
       Repair after CTS stays near -1.6 ns.
     - high
     - ``o_word`` leaves a register. Words 1 to 3 are read a cycle ahead from the slot on, and
       word 0, which cannot be read before a slot that is known only in its own cycle, is read
       in the cycle after the command and held until the slot. The front end and the
       sequencer are unchanged, so the frame path keeps its timing.
     - ``make pnr-unit UNIT=rp_selftest``, ``make ports-unit UNIT=rp_selftest``, ``selftest``,
       ``top_selftest``, ``trig_selftest``, ``top_selftest_golden_ecc`` and
       ``trig_selftest_golden_ecc`` (an error planted in golden word 0 three cycles after the
       command is not seen by that golden frame, and one in a later word is)
   * - X12
     - The I2C inputs passed spikes that fast mode must suppress. A 4-cycle (41.7 ns) pulse on
       SCL before the first address bit of a fast-mode write made the target miss its own
       address, and 3- and 4-cycle pulses elsewhere lost acknowledges, made false START or
       STOP conditions or had the target drive SDA in a master's bit. The three-sample filter
       passes every pulse that three edges see.
     - high
     - A six-sample filter on both lines, so any pulse seen by five edges or fewer (every
       pulse of up to 50 ns at 96 MHz) is lost. A register takes a written value, and is
       sampled for a read, three cycles later.
     - ``i2c`` (glitch cases on SCL and SDA in every phase of a byte)
   * - X13
     - The unit constraints were weaker than the claim that the port budgets add up. The wire
       classes were those of the old 900 x 660 um tile (6.2 mm for the array and broadcast
       classes against the 6.68 mm half perimeter of the current array), which made the
       broadcast outputs of the sequencer and the register file and the outputs of the
       configuration store late. Outputs were timed into no load, inputs had ideal
       transitions, the reset release was timed nowhere across the array, and the shadow
       bank had made the reasons of both exceptions untrue.
     - high
     - Wire classes of the current tile, an output load and an input slew, a reset class with
       the synchronizer laid out as a unit, and current reasons for both exceptions.
     - ``make pnr`` (``syn/pnr_report.py``, every unit against its limits)
   * - X14
     - The I2C target changed SDA in the cycle in which its filtered SCL fell, 83 to 94 ns
       after SCL fell on the pin, against the 300 ns hold that the I2C-bus specification asks
       a device to provide internally. On a slow SCL edge the host can still see SCL high when
       the target pulls SDA for an acknowledge or lets it go, which is a START or STOP.
     - high
     - Every change of SDA waits in a triplicated hold counter until edge 30 after the edge
       that samples SCL low (312.5 to 323 ns after the fall). The SCL low phase must be at
       least 32 cycles, so the benches run the bus with 32-cycle low phases.
     - ``i2c`` (every change of ``o_sda_oe`` in fast-mode and standard-mode transfers timed
       against the hold and the data valid time, SCL falling anywhere in the clock period)
   * - X15
     - The tile formed its command wait flag (``o_mem_wait``) through logic from its command
       and sync inputs, which arrive in the broadcast class, so the flag left the tile at
       4.5 ns against the 2.48 ns of the array class, a port-to-port path in one cycle.
     - high
     - The tile registers the flag and the array registers it again. The array's registered
       command request of the cycle before, taken only while the tiles run, covers the
       command's first cycle in the tile, so the sequencer holds the scrub pointer in the same
       slots as before.
     - ``make pnr-unit UNIT=rp_tile``, ``tile_mem``, ``array``, ``top_mem_slot_phase``,
       ``top_mem_slot_phase_ii16``
   * - X16
     - The front end selected its link pairs with ``i_bank`` in the cycle of each word, so the
       bank reached ``o_edge_data`` and ``o_far_data`` in the same cycle (slack -4.8 ns).
     - high
     - A triplicated pair register loads the pairs of the active bank in every cycle. The bank
       changes in cycle 2 of a period and the first far word leaves in cycle 3, so every word of
       a frame still takes the pairs of its own bank. ``LINK_CFG`` then needs no two-cycle
       exception.
     - ``make pnr-unit UNIT=rp_fe_port``, ``fe_port``, ``top_swap_signed``, ``top_swap_refnet``
   * - X17
     - The sequencer's period start went to the swap control, and the base came back into the
       sequencer's sync register in the same cycle, a round trip between two layout units that
       no budget holds. The swap control was not laid out at all. Laid out together, the
       egress sums from the settings inputs to the token read register then missed by 0.021 ns.
     - high
     - Both modules are laid out as one unit (``rp_seq_swap``). The capture and read phases of
       both banks leave a triplicated register, because the settings they come from change
       only in ``CONFIG`` or in the shadow bank before a clean pass.
     - ``make pnr-unit UNIT=rp_seq_swap``, ``make formal``, ``fe_seq``, ``swap``, the swap tests
   * - X18
     - The raw word reached the SRAM data pins of the raw-frame store through the encoder in its
       arrival cycle, with hold delay in front of it, and missed setup by 0.110 ns.
     - medium
     - The word is encoded on arrival and written in the next cycle from registers, with its
       row and enable in a triplicated register. A store read waits until the held row has been
       taken, so no input of the pipe reaches a macro pin.
     - ``make pnr-unit UNIT=rp_raw_pipe``, ``raw_pipe``, the trigger tests
