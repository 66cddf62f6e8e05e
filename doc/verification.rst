Verification plan
=================

Rockpool-AE is verified against one transaction-level reference model, written from the
interface specification. The C model in ``dv/model`` computes, per frame tag, the
activations, every layer and the latents of a network description, and never reads
schedules. The schedules come from the mapper in ``dv/mapper``, which also carries a
cycle-level simulator of the array written from the same specification. A mapping is only
committed when its booking check passes and the simulator reproduces the network's integer
evaluation on overlapping frames.

Ahead of the hitless reload in RTL, the model already holds a network and scorer settings per
bank and gives every frame the bank of a swap at a given frame, and the mapper builds the
prologue of a network change with its bank image. The model's known-answer self-check, which
the trigger bench runs at the start of every test, covers the banks with two small networks
and swaps at three frames. The swap itself, the banked settings and the shadow-bank host
access are not built, so no top-level test uses these parts yet.

Tests
-----

Every test is self-checking, runs on fixed seeds with assertions on, and is listed in
``dv/tests/tests.list``. ``make test`` runs them all and prints ``N passed, N failed``.

.. list-table::
   :header-rows: 1

   * - Test
     - Scope
     - What it shows
   * - ``secded``
     - SECDED cells, data widths 57, 53, 48, 144, 160
     - every single-bit error corrected and named, every double-bit error detected,
       encoder equal to an encoder written from the check-bit rule
   * - ``tmr``
     - ``rp_tmr_reg``, ``rp_rst_sync``
     - any single-copy upset is voted out and repaired the next cycle; an upset of any one
       flop of the reset synchronizer, in reset, in either cycle of the release or while
       running, neither changes the reset output nor moves the release edge, and two low
       chains reset the block
   * - ``tile_switch``
     - crossbar
     - every source to every output, multicast, hold, compute input register
   * - ``tile_compute``
     - lanes, accumulators, captures and partner, requantizer, output buffer
     - every operand mode, lane and group accumulation with clear-on-first, partner adds and
       the partner and group-accumulate collision, requant from every source with rounding
       ties, every shift, and saturation both ways with and without ReLU, buffer byte and
       word writes and their collision, a read of one buffer word while another is written,
       reset, single-copy upsets of the pipeline control; against an independent model
   * - ``tile_compute_fourstate``
     - ``rp_tile_compute`` in Icarus, four-state
     - every ``mac_mode`` with every ``mac_sel`` code, each lane and both halves of both
       captures read out, then random legal steps; no x or z on an output after reset;
       against a model of its own
   * - ``tile_mem``
     - tile control and memory controller
     - zeroing of all 256 words, read-ahead timing, wrap at II 16, 32, 64, reserved step,
       correction on read, an uncorrectable error in either word idles the whole step (MAC,
       route-only and send-only steps), lockstep reload, write-back one slot after arming,
       scrub bound, stuck bit, a write to a word whose rewrite is armed, a write to a word
       with a pending correction at the tile input one cycle before, in and after the slot's
       access cycle, armed and not, and after a slot access deferred by a command, a start
       while a scrub read is in flight; the testbench gives the maintenance syncs in place
       of the sequencer
   * - ``array``
     - 4x4 array
     - one hop per step, lane and group accumulation through the output buffer, egress
       timing, lockstep assertion, memory commands refused while running, alarm latency, a
       read-back sweep of every tile and both memories with clean, single-error and
       double-error words
   * - ``tile_mem``, ``array``
     - program banks
     - Both banks hold their own program. In ``array`` the two programs place the same steps
       with their own weights and requantization, and the same frames run first at base 0
       and then at base 128. Each run is bit-exact against its own bank, and the bench checks
       that the two banks give different egress words. In ``tile_mem`` every read is checked
       at the base plus the step, step 0 at the base itself, with the base moved to the
       other bank in the cycle before a period sync and back again
   * - ``tile_mem``, ``array``
     - base copy upsets
     - one copy of the base wrong on the wires across a period sync and one copy register of
       a tile flipped while running. The voted base is used, so execution is unchanged, and
       the mismatch flag is raised for each upset cycle and no other
   * - ``fe_seq``
     - sequencer base copies
     - all three copies of the base equal 128 times the bank of the cycle before, from reset
       on, with one run in bank 1
   * - ``cfg``, ``i2c``
     - ``BANK`` register
     - written in ``CONFIG`` and refused in every other state and for the values 2, 3,
       0x81 and 255, with the refusal pulse and the old value kept, read back through the
       registered read port and over I2C, an upset of each copy voted out, repaired by the
       next read edge and counted in ``CONFIG_UPSETS``, and reset to 0. Tile memory words at
       both ends of both banks are written and read over I2C
   * - ``maint``
     - sequencer and 4x4 array
     - zeroing, rewrites in four tiles found in one period fall in the reserved step of the
       next period and repeat that slot's address once, every tile scrubs all 512 words
       within 1,024 periods while errors keep arriving in several tiles and one tile has a
       stuck bit, a configuration write that takes the slot of an armed rewrite while the
       other tiles scrub, a start one cycle after a stopped slot and one in the cycle of a
       slot
   * - ``fe_seq``
     - front-end port and sequencer
     - strobe classification (presented in cycle 2 from the event register), tokens,
       drain and relock, stopping, alarm at the read boundary, gain arithmetic, gain table
       correction and write-back, soft reset alone, in
       mid-traffic, in ``DRAIN`` and ``STOPPING``, and a strobe in its first cycle, every
       pair on every input link at II 16 and 64 (links 8 to 15 behind a corner register, as
       at the tile inputs), a soft reset with half of a frame on the links, golden frames on
       the links, reset in mid-frame, timing and
       addresses of the maintenance syncs, an alarm in the cycle before a read (flags the
       frame) and in the read cycle (does not), the registered read and captures in a
       soft-reset cycle, a soft reset in the cycle before a read cycle (the frame is lost),
       a soft reset two cycles after, one cycle after, in the cycle of and one cycle before
       an expected strobe at the pins, with the strobe there and missing
   * - ``cfg``, ``i2c``
     - configuration store, monitor, register file, I2C target
     - range refusals, link settings and their upsets, counters, sticky bits (a write with bit 5
       set to another register than ``STATUS_CLR`` keeps ``STATUS`` bit 5), reads through the
       registered read ports one clock edge after the address (voted values under a copy upset
       included), register access over I2C with variant and self-test models that answer only
       in the cycle after ``o_reg_rd``, atomic counter reads
       across a carry, gain and golden table read-back with done within four cycles of the
       command on the register bus, the 20 staging bytes kept by a write command (one loaded
       word written to three words by changing ``MEM_ADDR`` and ``MEM_TARGET``), by commands
       refused by the tile or at decode, by a read that times out at a silent tile and by
       gain and golden table writes, compared with a model in every cycle and read back over
       I2C, with tile read data that carries noise in every cycle but the done cycle of a
       read, upsets of one copy of the I2C state
       in mid-transfer, pulses of up to 50 ns on SCL and SDA in every phase of fast-mode
       transfers (see `Pulses on the I2C lines`_), the SDA hold and data valid time of every
       change of ``o_sda_oe`` in fast-mode and standard-mode transfers (see `SDA timing`_)
   * - ``uplink``
     - egress and uplink formatter
     - packet format, empty and invalid slots, packets cut by soft resets, frames dropped by a
       soft reset in their read cycle or in the cycle they leave the egress, an upset of one
       copy of the packet control or of the egress frame valid every 13 cycles with no change
       to any packet
   * - ``selftest``
     - golden table and self-test
     - accepted in ``RUN`` only, refused while busy (the refusal one cycle after the command),
       registered reads of the status and signature, displaced count, missing strobe, tag
       gap, signature pass and fail, single and double errors, scrub write-back, soft reset
       in mid-test, a golden slot with one error in every golden and gain word (both
       correctors at work in the same cycles, edge words against the model), a host write
       racing a scrub write-back to the same word and to another word, a one-cycle reset
       during a host write that clears both tables, and a write in the first cycle after it
   * - ``cfg_table``
     - configuration table at the gain and golden widths
     - scrub period and word order (0, 1, 2, 3, 0) from reset, seen at the ports as the cycle
       of each correction and the word written back; a scrub held off by frame and host
       reads (for one cycle and for 36) reads its word in the first free cycle, and the next
       one still comes 256 cycles after the due cycle; reads between scrubs leave the
       order alone; a host write taking a scrub's write-back, a double error found by
       scrub; 16 periods of random reads, writes and errors; every cycle against a model
       of the table. The specification gives the scrub phase from the block's first running
       edge, so the unit model starts the first period in the first cycle out of the
       module's reset, and the top-level golden-slot tests check the phase exactly
   * - ``scorer``
     - anomaly scorer
     - random scores signed and unsigned, threshold, prescale sequence with a failing frame
       in the middle, self-test and invalid frames, register read-back, resets in traffic
   * - ``raw_pipe``
     - raw-frame store, records, derandomizer, readout
     - random frames and decisions with readout backpressure, derandomizer full at II 16,
       frames without a slot, single and double errors in the store and header bits, soft
       resets in mid-packet, reset in traffic, atomic counter reads, address decode
   * - ``mapper``
     - mapper and array simulator
     - booking checker refuses double bookings, long lifetimes, captures cleared before
       their read, a partner add meeting a group accumulate and conflicting buffer selects;
       the sixteen input links and their pair lines, and a refusal of any nonzero word delay;
       one-layer mappings reproduce the network on the simulator, the held II 16 case at the
       largest egress offset among them; the committed
       reference-network images (II 48 and II 64) reproduce it on overlapping frames;
       for the hitless reload, a network change both ways between two pairs of one-layer
       kernels and into the held II 16 case, run across the boundary on the simulator
       with every frame bit-exact against its own network, changes refused on a crossbar
       output, an output buffer word and reordered frames, a prologue one period short
       shown wrong, and a bank that does not fit
   * - ``mapper_sched``
     - scheduler
     - the model's tap lists, register writers, rings and reserved-step pauses, the ring
       template's tail offsets, the II 32 template refused with every link at its reset pair,
       a fresh template solve equal to the committed II 32 image,
       and the committed reference-network images through the checker and the simulator
   * - ``float_check``
     - reference model
     - requantization error at most half an LSB per layer before saturation, against a
       NumPy float evaluation
   * - ``top_*``
     - ``rp_encoder_top``
     - bit-exact latents by tag on random frames, constant latency, ECC alarm on double
       errors and none on single errors, missing strobes and tag gaps, off-phase relock,
       reconfiguration, reset in traffic and a strobe in the first cycle after reset; the
       ``top_late_*`` tests repeat several of these at II 20 with the egress one period
       after the frame's own period
   * - ``top_refnet_*``
     - ``rp_encoder_top``, reference network
     - latency on every frame (``top_refnet_ii48``, ``top_refnet_ii64``), latency and
       utilization against the targets (``top_refnet_ii32``), missing strobes and tag gaps,
       an off-phase strobe in mid-frame and relock, a strobe one cycle early,
       reconfiguration with frames in flight, double errors in a weight word during compute
       and in the weight word of a step without a MAC, upsets of every bit of the
       sequencer's counter, all-maximum inputs and weights, reset in traffic; the
       ``top_refnet_*`` tests run these on the II 48 image and the ``top_refnet32_*`` tests on
       the II 32 image, and both keep two frames in flight
   * - ``top_soft_reset``, ``top_reset_cut``, ``top_selftest``, ``top_i2c_config``
     - ``rp_encoder_top``
     - soft reset alone, in traffic and with a strobe in its first cycle; a hard reset that
       cuts an uplink packet; self-test at full rate with signature pass and fail and a
       refused command; configuration over I2C (registers, gain table, golden frame, one
       tile's memories; the other tiles by backdoor) with read-back and atomic counters. After
       the tile writes, all 20 staging bytes are read back against the bench's model of them.
       The last loaded word is then written a second time, to bank 1 with only ``MEM_ADDR``
       changed, and checked by backdoor against its codeword, and the staging bytes are read
       back once more
   * - ``top_selftest_golden_ecc``, ``trig_selftest_golden_ecc``
     - ``rp_encoder_top``, ``rp_trigger_top``
     - golden slots with a single error in golden word 0 and in gain word 0, then in one later
       word of both tables, each followed by a clean self-test, and then a single error in
       golden word 0 and one in the later golden word, each planted three cycles after ``S``.
       Every packet or decision and ``SIGNATURE_SEEN`` are checked against the model and the
       self-test passes. Each golden word seen by its frame is written back in the cycle of
       its read, the word 0 error planted after ``S`` is written back by the next scrub of
       word 0 in the cycle it is due, the ECC and self-test counters follow the table
       bookkeeping of the model, and host reads in ``CONFIG`` find no error left
   * - ``top_selftest_golden_double``, ``trig_selftest_golden_double``
     - ``rp_encoder_top``, ``rp_trigger_top``
     - with ``SIGNATURE`` at the clean signature, a double error in the check bits of golden word
       0 planted before or during the command transfer, after the last scrub of word 0 that
       the transfer meets, and one in a masked cell of a later word planted before ``S``: the self-test fails, ``ECC_UNCORRECTED`` counts the golden read, the word keeps its
       contents, the golden frame carries the self-test flag alone, every other frame is
       bit-exact and ``o_alarm`` stays low; the later word is counted again by each scrub of it
       and by a host read in ``CONFIG``, and reads back clean once written again
   * - ``top_soft_reset_slot``
     - ``rp_encoder_top``
     - a soft reset two cycles after, one cycle after, in the cycle of and one cycle before an
       expected strobe at the pins, with the strobe there and missing: ``ARMED`` after ``S``,
       ``MISSING``, ``DROPPED`` and ``TAG_ERRORS`` zero after ``S`` and after the restart, no
       lockstep error counted, frames accepted before ``S`` lost and the first strobe at the
       pins in ``S`` or later starting period 0 with every later frame bit-exact
   * - ``top_reset_cut_words``
     - ``rp_encoder_top``
     - a hard reset asserted on each of the words 1 to 4 of an uplink packet: the words before the
       cut as the model gives them and no word after it, reset values in ``INIT``, and a whole
       first packet after reset without the tag-gap flag although the tag jumped
   * - ``top_drain_stop``, ``top_refnet_drain_stop``
     - ``rp_encoder_top``
     - ``CTRL.RUN`` cleared over I2C in ``DRAIN`` after an off-phase strobe, on the dense case and
       on the reference network at II 48: every frame in flight leaves once with the invalid flag
       and the others bit-exact, a strobe in ``STOPPING`` is dropped, the sequencer passes
       through ``DRAIN``, ``STOPPING`` and ``CONFIG`` only, and ``STATUS``, the datapath
       registers and the counters read over I2C in ``CONFIG`` are as expected. The two short
       states are seen by backdoor, because one I2C read outlasts either of them
   * - ``top_reset_sync_upset``, ``trig_reset_sync_upset``
     - ``rp_encoder_top``, ``rp_trigger_top``
     - one upset of every bit of every reset synchronizer flop of the flop list, each in its own
       frame period while frames run: no frame lost or changed, every copy of the configuration
       registers as loaded and the registers read back over I2C (the scorer registers too in
       the trigger variant), and then a hard reset that still resets the block at the second
       edge after ``i_rst_n`` falls
   * - ``top_mem_response_upset``
     - ``rp_encoder_top``
     - every bit of the done and refused response flops of two tiles and of the array, upset in
       each cycle from one before to seven after the cycle in which a ``MEM_CMD`` write acts,
       with schedule reads and weight writes to one of the tiles, and once with no command in
       flight: ``MEM_STATUS`` reads done only, the read data and the written word are exact, and
       the last answer stands after the idle upset. The upsets are placed by cycle, and which
       of them met the response itself is not observed
   * - ``top_bank_select``, ``trig_bank_select``
     - ``rp_encoder_top``, ``rp_trigger_top``
     - the dense case in bank 0 and ``local64_late`` in bank 1, one schedule and one weight word
       of bank 1 written and read back over I2C with ``MEM_ADDR`` bit 7 and bank 0 unchanged by
       them; A, B and A again, each started and stopped over I2C, with ``II``, the gain table
       and ``BANK``, and through ``HOST_BANK`` the selected bank's ``EGRESS_*``, ``LINK_CFG``
       and ``CTRL`` bit 1 (and the scorer registers in the trigger variant) written over I2C
       and read back at each change, and the memories not loaded again: every packet, or every
       score and decision, as the model of the network of the active bank gives it, the header
       bank bit of every packet, and both banks unchanged by the runs
   * - ``top_bank_refused``
     - ``rp_encoder_top``
     - ``BANK`` written in ``RUN`` (1 and 0) and with 2, ``0x81``, ``0xFF`` and 3 in ``CONFIG``:
       each write refused with ``STATUS`` bit 5 and the value kept, 1 and 0 accepted in
       ``CONFIG`` without it, and every frame around the refused writes bit-exact
   * - ``top_config_start``
     - ``rp_encoder_top``
     - ``CTRL.RUN`` set in ``CONFIG`` while the active bank's ``EGRESS_STEP`` is above II-3,
       then one write that makes the step legal and leaves a bank that does not fit (``II``
       from 16 to 32 with ``PROLOGUE`` 4, and ``BANK`` 1 at II 20 with its ``PROLOGUE`` 7).
       Every write is its own I2C transfer, at least 100 cycles from the next, and is followed
       by a ``STATUS`` read that must give ``CONFIG`` with no change of state in between. From
       the same settings, with ``CTRL.RUN`` cleared and set again, a write that makes the bank
       exactly 128 words long (``PROLOGUE`` 3 at II 32, or II 16) must give ``ARMED``
   * - ``top_bank_scrub``
     - ``rp_encoder_top``
     - a single error in a schedule word of bank 1 and a double error in the last weight word
       of the memory, planted by backdoor while bank 0 runs: both counted by scrub within the
       pass bound of 1,024 periods, the single error rewritten and read back clean over I2C,
       the double error kept and reported uncorrectable by a host read, and no frame flagged
   * - ``top_swap_refnet``
     - ``rp_encoder_top``
     - the reference network at II 32 with weight set W1 in bank 0 and W2 loaded into bank 1
       while frames flow (six words of tile 0 and every banked register over I2C through
       ``HOST_BANK``, the rest by backdoor), the clean state awaited (at least 496 and at most
       1,040 periods after the last host write), then the swap: every packet bit-exact
       against the model by the bank of its frame, the header bank bit, none invalid or
       missing, in order, each bank's latency constant and equal to its egress time + 11, the
       figures of both kernels (at most 80 cycles, at least 75% of the slots), ``SWAP_STATUS``,
       ``SWAP_COUNT`` and ``BANK``. A rollback without a new prologue is refused with bits 2
       and 3, and the rollback with the W2-to-W1 prologue written into bank 0 is bit-exact
   * - ``top_swap_signed``, ``top_swap_held_ii16``, ``top_swap_ii64_limit``
     - ``rp_encoder_top``
     - one swap each, bit-exact by bank for 200 frames after it: between two networks that
       differ in link pairs, egress time and sign mode; at II 16 from an active
       ``EGRESS_PERIODS`` of 6 with a prologue of 6 periods; at II 64 with a bank of
       exactly 128 words
   * - ``top_swap_refused``
     - ``rp_encoder_top``
     - a request in ``CONFIG`` (bits 0 and 6), right after a host write (bit 6), with a wrong
       ``SOURCE_ID`` (2), a ``PROLOGUE`` one period short (3), a bank that does not fit (4) and
       an egress too early (5), each first with bit 6 and again after a pass alone; the
       expected bits come from the refusal table applied to the values written, and every
       frame stays bit-exact with the running bank. Then the settings are restored, a request
       is refused until the pass ends and taken after it
   * - ``top_swap_fault``
     - ``rp_encoder_top``
     - a double error planted in the last weight word of tile 6 of the clean shadow bank:
       fault recorded with ``FAULT_ADDR`` and ``FAULT_WHERE``, bank not clean, counted in
       ``ECC_UNCORRECTED``, a request refused with bit 6; the word rewritten over I2C, the
       record kept until ``SWAP`` bit 1, and after a pass the swap taken with 100 frames
       bit-exact and no flag
   * - ``top_swap_cancel_config``, ``top_swap_cancel_offphase``
     - ``rp_encoder_top``
     - a pending swap met by a configure request (``CTRL.RUN`` cleared by backdoor, because no
       I2C write can follow the request within its period) and by an off-phase strobe:
       ``SWAP_STATUS`` bit 4, bank 0 still active, ``SWAP_COUNT`` 0, the frames in flight
       invalid or valid through the drain as the state gives, and a restart bit-exact on bank 0
   * - ``top_swap_shadow_access``
     - ``rp_encoder_top``
     - in ``RUN``, a write to the active bank and a gain-table read refused; a write to a
       shadow word landing within ``II + 12`` cycles of ``MEM_CMD`` in the reserved step that a
       planted single error's rewrite was due in, the rewrite done later and counted, the word
       read back as written, and every other word of both banks unchanged
   * - ``top_mem_slot_phase``, ``top_mem_slot_phase_ii16``
     - ``rp_encoder_top``
     - shadow-bank commands in ``RUN`` on the dense case at II 32 and on ``local64`` at II 16,
       with random codewords in bank 1. A write and a read have their ``MEM_CMD`` byte act in
       every cycle of the period, and the two phases where the command stops catching the
       first slot after ``S`` are run again with shadow-bank addresses in the slots. Every
       command is done within ``II + 12`` cycles, counted to the cycle after the array's
       answer, when ``MEM_STATUS`` can hold it. A write is in the word by its answer, and the
       staging bytes of a read equal the word, which on odd phases is the one written just
       before. An error planted after each command in the word that its slot was to scrub, in
       the command's tile, must be rewritten within the three slots that follow and counted
       once. The slots are seen at the tile inputs, one a period. The scrub address never
       skips, holds after a slot that a command took or in which a tile rewrote, and moves on
       after any other slot, except that a command may hold one more slot while it waits.
       Eight more shadow-bank errors, two in written words, are rewritten within the pass
       bound. After a last write with no command behind it, the bank is not clean 510 periods
       later and is clean within 1,025, and every frame is bit-exact with no flag and no alarm
   * - ``top_swap_meet_reset_pending``, ``top_swap_meet_reset_prologue``,
       ``top_swap_meet_config_prologue``, ``top_swap_meet_ecc_prologue``,
       ``top_swap_meet_selftest``
     - ``rp_encoder_top``
     - the reference network swap at II 32 met by a soft reset while pending (cancelled, bank
       0 kept, the restart bit-exact on bank 0) and in the prologue (frames in flight lost,
       bank 1 kept, the restart runs its kernel bit-exact), by a configure request in the
       prologue (both frames in flight invalid), by a double error planted in a prologue
       word (the frames of both banks in flight flagged, no other), and by self-tests whose
       golden frame takes the boundary slot or the first kernel period (compared with the new
       bank's ``SIGNATURE``, which differs from the old one). The soft reset and self-test
       commands are raised in the register file's strobe register, because no I2C write can
       follow the request within the window
   * - ``top_swap_upset_full``, ``trig_swap_upset_full``
     - ``rp_encoder_top``, ``rp_trigger_top``
     - the full campaign of each variant (200,000 cycles, one upset every 500 by class, the
       same attribution) on a run that requests a swap every 64 frames between two networks
       whose banks hold prologues built from each other, every frame checked by the bank of
       its frame. A shadow bank with a double error is written again, as a host would, and
       most requests are refused as not clean (see the README's known issues)
   * - ``trig_swap_scorer``
     - ``rp_trigger_top``
     - ``local64_late`` in bank 0 and the dense case in bank 1, each with its own means,
       weights, shift, threshold, prescale (3 and 2) and sign view; a swap to bank 1 and back:
       every score and trigger bit against the model by the bank of its frame with one
       prescale count across both swaps, the readout header bank bit, ``SWAP_STATUS`` and
       ``SWAP_COUNT``, and the shadow bank not clean right after its scorer writes
   * - ``swap``
     - ``rp_swap_ctrl`` with ``rp_sequencer``
     - against a period model of its own: the base of every sync through a three-period
       prologue, token banks and tags, captures and reads of both banks in one period, each
       refusal reason alone, cancels by a double error, a soft reset, an off-phase strobe and a
       configure request, the length of the swap in progress, the clean state, the fault
       record and its clear, ``BANK`` writes and refusals, and a request in the last cycle
       before a boundary
   * - ``fe_port``
     - ``rp_fe_port``, ``rp_edge_reg``, ``rp_selftest``
     - the bank of the link pairs switched in cycle 2 of a period at II 16, 23 and 40, golden
       frames in the periods of a switch, and the self-test signature of each bank
   * - ``banked_list``
     - ``doc/interface.rst``, ``dv/mapper``
     - every setting that the mapper writes for a bank is banked in the specification's table,
       and every banked register of the table is written by the mapper for a bank, all 16
       ``LINK_CFG`` included (the design review's H2)
   * - ``top_upset_campaign``, ``top_upset_full``, ``top_refnet32_upset_full``,
       ``top_upset_pending``
     - ``rp_encoder_top``
     - 200,000 cycles with one upset every 500 cycles: the first in single copies of
       triplicated registers, tile sync copies and SRAM bits, the other two in any flop of
       the elaborated design by class (the list in ``dv/tb/rp_flop_list.svh`` is generated by
       ``scripts/flop_list.py``) and any SRAM bit, double errors included, on the dense
       one-layer case and on the reference network at II 32, every corrupted frame tied to
       an upset of a unit that held its data (`Upset attribution`_). SRAM upsets land in any
       of the 256 words of both banks; a double error in a word that is not executed must be
       counted by scrub within 1,024 periods, and one planted less than a pass before the end
       of the traffic is still waited for in ``RUN`` (a bound past the watchdog fails); an upset of the
       pending-correction address at the moment of its rewrite
   * - ``trig_*``
     - ``rp_trigger_top``
     - scores, decisions, flags and readout packets by tag against the model with random
       readout backpressure, the derandomizer full, a prescale sequence, reconfiguration
       with the derandomizer full, single and double errors in the raw store, resets and
       soft resets in traffic, and the trigger latency on every frame; the derandomizer full
       at II 16 and then drained at random under back-to-back frames
       (``trig_ii16_derand_full``), and the same at the largest egress offset, ``EGRESS_PERIODS``
       6 and ``EGRESS_STEP`` 13, where nine frames await their decision
       (``trig_ii16_late_derand_full``); a self-test slot at full rate with signature pass and
       fail (``trig_selftest``). Every overflow flag is predicted exactly by the model from
       the trigger outputs and the first cycle in which each header and trailer is presented
       at the readout port; the trigger latency on the reference network at II 32
       (``trig_refnet_ii32``); the full upset campaign on the II 32 image with the variant's
       own flop list (``dv/tb/rp_flop_list_trigger.svh``) and every SRAM bit of the tiles and
       the raw store, with the same attribution (``trig_upset_full``)

The II 16 case at the largest egress offset (``held_ii16.cfg``, written by
``dv/mapper/gen_cases.py``) cannot come from the structured mapper, because every register
is rewritten by the next frame one period later and a word held for six periods needs six
registers. The network is chosen to fit:

* row ``r`` uses one activation pair of input word 3, brought in by the E link of tile
  ``(r, 3)``;
* latents ``4r`` and ``4r+1`` are that pair (weight 1, no scaling). The word moves one
  register along the row at step 13 of every period, through the E registers of columns 2,
  1 and 0 and the W registers of columns 1, 2 and 3, and leaves at the first capture;
* latents ``4r+2`` and ``4r+3`` are weighted sums of the pair. Tile ``(r, 3)`` computes
  them from the held word in the period of the egress, because the chain takes all the row
  registers.

The case therefore checks the derandomizer, the overflow flags, the raw store and the
timing at the largest offset, with a datapath far smaller than a real network. Its trigger
latency is 137 cycles by the specification, above the 96-cycle limit, so the limit is not
checked in this test. Every decision is checked against the specification's latency.

Golden slots with table errors
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The specification gives the cycle of every golden read and of every scrub, and a corrected
word is written back in the cycle of its read. The tests plant errors by backdoor and watch
the table words, which show a write of cycle ``t`` at the falling edge of cycle ``t+2``. A
golden word seen by its frame and a word 0 error left to the next scrub must each change
back in exactly that cycle. The cycles of the gain reads are not given, so the tests take
them from the cycle in which a gain word changes back.

Golden word ``k`` and gain word ``k`` are read in different cycles, so at the top level the
two corrections of a golden slot always count as two. The rule that two corrections in one
cycle count once is checked by the ``selftest`` unit test only.

Golden word 0 is read in the cycle after ``S``. An error planted in it three cycles after
``S`` is not seen by that golden frame and must be corrected and counted by the next scrub
of word 0. An error planted in a later word at the same time is seen by the frame.

The latents of a golden frame with an uncorrectable word are not given. The encoder test
checks ``SIGNATURE_SEEN`` against the signature of the packet's latents, and the trigger
test checks the trigger bit only and says so in its log.

Scrub ``n`` is due in the cycle after running edge ``256(n+1)``, as the specification
gives. Every plant, and every read that matters up to the end of the golden frame's output,
is kept 24 cycles away from a scrub of its word. The model counts the scrubs that find a
kept double error. No test drops a self-test after golden word 0 was read with an error.

Upset attribution
^^^^^^^^^^^^^^^^^

In the full campaigns every corrupted decision, packet or missing output must be tied to
one datapath upset, and one upset explains at most one frame. The upset counts only when its
flop belongs to a unit that feeds the corrupted output and holds the frame's data in the
cycle of the upset. The unit is taken from the flop's name in the flop list. An uplink packet
is fed by the front end, the array, the egress and the uplink formatter, a decision by the
front end, the array, the egress, the scorer, the decision registers and the raw pipe, and a
readout packet by the front end, the scorer, the decision registers, the raw pipe and the
readout. The cycles are counted from the frame's strobe,
with ``C`` the cycle of the second egress capture (``START_LAT + II * EGRESS_PERIODS +
EGRESS_STEP + 1``) and ``L = C + ALARM_LAT + 1`` the cycle in which the frame leaves the core.

.. list-table::
   :header-rows: 1

   * - Unit
     - Flops
     - Cycles
   * - front end
     - ``u_core.u_fe_port``, ``u_core.u_selftest`` except the check registers
     - -2 to 9 (last input word in the edge registers)
   * - array
     - ``u_core.u_array``
     - 2 (memory read of step 0) to ``L - 1``
   * - egress
     - ``u_core.u_egress``, ``u_core.u_selftest.check_*``
     - ``C - 2`` to ``L + 1``
   * - uplink
     - ``u_uplink_fmt``
     - ``L - 1`` to ``L + 5``
   * - scorer
     - ``u_scorer``
     - ``L - 1`` to ``L + 22``
   * - decision
     - ``u_raw_pipe.o_trig_*``
     - ``L + 21`` to ``L + 23``
   * - readout
     - ``u_raw_pipe.u_readout``, ``u_raw_pipe.u_store``
     - the frame's packet, up to the transfer of its trailer (below)
   * - raw pipe
     - the rest of ``u_raw_pipe``
     - 0 to 9, and ``L + 21`` to the transfer of the trailer
   * - none
     - any other flop
     - never

The array window covers every frame in flight, because which register holds which frame
depends on the schedule. The readout holds a frame's rows from 8 cycles before its header is
first presented, or, for a header within 8 cycles of the previous trailer, from the
transfer of the last word of the previous packet's third row, when the store read of the
next row can begin. A trigger output that belongs to no frame is accepted only in the
cycle of an upset of the decision registers or the one after. Broken uplink framing is
accepted only within ``ALARM_LAT + 7`` cycles after an upset of the egress or the uplink
formatter, and a held readout word may change only in the cycle of an upset of the readout
data register or the one after.

Pulses on the I2C lines
^^^^^^^^^^^^^^^^^^^^^^^

Fast-mode inputs must suppress pulses of up to 50 ns (UM10204, Table 10, tSP). The ``i2c``
test checks that one such pulse leaves a transfer exactly as it would be without it. A
second master in the bench runs every phase at its fast-mode minimum at 96 MHz: SCL low for
125 cycles and high for 58, tHD;STA, tSU;STA and tSU;STO of 58 cycles and tBUF of 125, with
SDA changed in the middle of the low phase. SCL then runs at 525 kHz, faster than a legal bus
would.

Each transfer writes both bytes of ``SIGNATURE``, or reads them back after a repeated START,
and carries one pulse. A pulse pulls a line low, or high by releasing the master's pull-down
for a moment. A high pulse on SDA therefore shows only where the target does not hold the
line low, and we never put an SDA pulse into the target's acknowledge or into a read bit of
0. The unit bench has no timescale, so one clock period of 10 time units stands for 1/96 MHz
and the start of a pulse is drawn in tenths of a period.

.. list-table::
   :header-rows: 1

   * - Width
     - Length
     - Rising edges that sample it
   * - 1 to 5 cycles
     - ``n`` periods less 0.2
     - exactly ``n``
   * - 50 ns
     - 4.8 periods
     - 4 or 5

Pulses keep two cycles away from the ends of their SCL phase, and an SDA pulse in a low phase
comes after the master's change of SDA and after the target's at edge 30. The phases fall into these classes:

* bus free, before the START and after the STOP;
* START, its hold time and the low phase before the first bit;
* device address bits, register address and data bits written by the master;
* the target's acknowledge, and the master's acknowledge and final NACK;
* read bits;
* repeated START, the low phase before it, its setup and hold times and the low phase after;
* STOP, the low phase before it and its setup time.

Each line deals every class at both SCL levels from a shuffled deck, except the bus-free
class, which has no low phase, and SDA in the target's acknowledge. Lines and widths take
turns over 144 drawn cases. Case 0 comes first and pulls SCL high for four cycles, 60 cycles
into the low phase after the START, across the master's first change of SDA.

A case passes when:

* in every SCL high phase ``o_sda_oe`` is high in the target's bits of 0 and low in every other
  bit, START, STOP and bus-free phase;
* a write gives exactly its two register writes on the register bus and ``SIGNATURE`` holds
  the value;
* a read returns the bytes last written. The master samples the line without the pulse, as a
  master with its own spike filter would;
* the next transfer passes as well. The last case is followed by a read without a pulse.

A failed case is listed with the phase and what was seen. The bus is then cleared with up to
nine SCL clocks and a STOP, and ``HOST_BANK`` and ``SIGNATURE`` are written again, so every
case starts from a known state. The run ends with one line giving the cases and failures per
line and width.

SDA timing
^^^^^^^^^^

A device must hold SDA for at least 300 ns after SCL falls (UM10204, Table 10, the note on
tHD;DAT), and it must have SDA valid within tVD;DAT and tVD;ACK (0.9 us in fast mode, 3.45 us
in standard mode). The ``i2c`` test times every change of ``o_sda_oe`` in its standard-mode
case and in twelve transfers of the fast-mode master run after the glitch cases:

* four writes and four reads in fast mode, at the phase minimums above;
* two writes and two reads in standard mode, SCL low for 452 cycles (tLOW, tBUF and
  tSU;STA) and high for 384 (tHIGH, tHD;STA and tSU;STO).

Each write carries both bytes of ``SIGNATURE``, and each read returns them and
``SELFTEST_STATUS`` after a repeated START, so the reads have address acknowledges, read bits
of both levels, master acknowledges and the final NACK. Every phase of these transfers is
lengthened by 1 to 9 of the 10 time units of a clock period, drawn per phase, so SCL falls at
every point of the clock period, and the test checks that each of the ten offsets occurs.

A change in an SCL low phase passes when it comes 300 ns (288 units) to the data valid time
after the last fall of SCL on the pin. A release in a high phase passes only within 11
periods of a START or STOP, which the bench decodes from the masters' lines. Any other
change in a high phase fails. Each transfer must also give exactly the number of changes
that its bytes and acknowledges call for. A failure names the phase, the cycle, the bounds
and the delay seen.

Coverage
--------

Every simulation build of ``make test`` carries Verilator line and user coverage, and every
passing run writes its own database. ``make coverage`` merges them per variant, the unit tests
with the encoder tests for ``rp_encoder_top`` and with the trigger tests for
``rp_trigger_top``, and reports lines and branches over the variant's RTL (the packages, the
common file list and the variant's list). The target is 90% of the lines and 90% of the
branches of each variant. Branches are Verilator's branch points, one per arm of an ``if`` or
``case``. The annotated sources land in ``build/coverage/annotated_<variant>``.

Lines are left out only through ``dv/coverage/exclusions.tsv``, which gives a reason for each
rule. Holes are closed by tests, not by exclusions. ``make coverage`` fails when a passing
test has no database, a report line does not parse, a figure is below its target, or a cover
point below is missed.

Cover points
^^^^^^^^^^^^

The cover points are cover properties in the top-level testbenches, sampled on the rising
clock edge, and are read by name from the coverage database.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Testbench
     - Event
   * - ``cp_uplink_packet``
     - ``tb_encoder``
     - an uplink header
   * - ``cp_alarm_raised``
     - ``tb_encoder``
     - ``o_alarm`` rises
   * - ``cp_state_drain``
     - ``tb_encoder``
     - the sequencer in ``DRAIN``
   * - ``cp_state_stopping``
     - ``tb_encoder``, ``tb_trigger``
     - the sequencer in ``STOPPING``
   * - ``cp_reset_in_run``
     - ``tb_encoder``
     - hard reset asserted while the sequencer is in ``RUN``
   * - ``cp_reset_cuts_packet``
     - ``tb_encoder``
     - hard reset asserted after the header of an uplink packet and before its end
   * - ``cp_strobe_after_reset``
     - ``tb_encoder``, ``tb_trigger``
     - a strobe in one of the first two cycles after the reset is released
   * - ``cp_soft_reset_in_run``
     - ``tb_encoder``, ``tb_trigger``
     - soft reset acting while the sequencer is in ``RUN``
   * - ``cp_i2c_target_drives``
     - ``tb_encoder``
     - the I2C target drives SDA
   * - ``cp_trigger_pass``
     - ``tb_trigger``
     - a trigger output with trigger bit 1
   * - ``cp_trigger_fail``
     - ``tb_trigger``
     - a trigger output with trigger bit 0
   * - ``cp_overflow_flag``
     - ``tb_trigger``
     - a trigger output with the overflow flag
   * - ``cp_overflow_ii16``
     - ``tb_trigger``
     - the overflow flag at II 16
   * - ``cp_selftest_decision``
     - ``tb_trigger``
     - a trigger output with the self-test flag
   * - ``cp_tag_gap_decision``
     - ``tb_trigger``
     - a trigger output with the tag-gap flag
   * - ``cp_invalid_decision``
     - ``tb_trigger``
     - a trigger output with the invalid flag
   * - ``cp_readout_stall``
     - ``tb_trigger``
     - a readout word presented and not taken
   * - ``cp_packet_end``
     - ``tb_trigger``
     - a trailer taken
   * - ``cp_packet_cut``
     - ``tb_trigger``
     - ``o_ro_valid`` falls after a word that is not a trailer
   * - ``cp_reset_in_packet``
     - ``tb_trigger``
     - hard reset asserted in the middle of a readout packet

Formal
------

``make formal`` runs SymbiYosys on six tasks of ``dv/formal/rp_formal.sby`` at a reduced
size: the array at 2x2 tiles, and the path from the front-end port through the sequencer to
the uplink formatter, both at II 8 with ``II_MIN`` set to 8. The target fails unless every
task ends in PASS, so a failed, undecided or timed-out proof fails it.

The tile memories are also reduced. The formal flow defines ``RP_FORMAL_SMALL_MEM``, and
``rp_pkg`` then sets ``MEM_DEPTH`` to 16 and ``MEM_ADDR_W`` to 4 in place of 256 and 8. No
other flow reads the define. We shrink the memories because the zeroing walk after reset
takes one cycle per word, and the covers of ``seq_cover`` lie behind it. At 64 words that
walk already made ``seq_cover`` the longest task, and at 256 words it would be four times as
long. The reduced memory keeps what the proofs depend on:

* two banks of 8 words, with the bank in the top address bit as at full size, so a base of
  0 or 8 reaches both banks
* a bank as deep as one program at II 8, so base plus step never leaves the bank (the step
  is added in 4 bits, which is exact for steps 0 to 7)
* a scrub pointer over both memories and both banks, 32 words in place of 512

Upsets are injected into the elaborated netlist. After flattening, Yosys ``mutate`` places an
inverter on the output of every bit of every copy flop, each selected by its own value of a
free input ``upset_sel``. The copy flops are the three copies of each ``rp_tmr_reg`` and the
sync, maintenance, base and memory command copy registers of the tiles. A copy register
that is an array of copies or a struct is split into one cell per element, and those cell
names end in the element, so the array task selects them with a second pattern. The harness
lets ``upset_sel`` be nonzero in one cycle at most. A copy is rewritten in every cycle, so
inverting its output for one cycle is the same as an upset of the stored bit.

The sync and base copies of the sequencer (``g_sync[k]``) are left open in the ``seq``
harness. The array harness takes their place and flips one bit of the copies that arrive
from the sequencer instead: one of the nine start, stop and period copies, or one of the 12
base copy bits.

.. list-table::
   :header-rows: 1

   * - Task
     - Design
     - Proved
     - Engine
     - Bound
   * - ``tmr``
     - ``rp_tmr_reg``, 4 bits
     - With one upset in any copy bit, at any time and also during reset, ``o_q`` equals a
       plain register loaded with the same inputs in every cycle, exactly one copy bit
       differs from it in the upset cycle and none in the next, and ``o_mismatch`` is high in
       the upset cycle only.
     - ``abc pdr``
     - unbounded
   * - ``tmr_bank``
     - ``rp_tmr_reg``, 1 bit, reset value 0
     - As ``tmr``, for the width and reset value of the active bank register in
       ``rp_swap_ctrl``.
     - ``abc pdr``
     - unbounded
   * - ``seq``
     - ``rp_fe_port``, ``rp_sequencer``, ``rp_egress``, ``rp_uplink_fmt``
     - Every accepted frame leaves ``rp_egress`` exactly once, ``II * EGRESS_PERIODS +
       EGRESS_STEP + 8`` cycles after it is accepted and one cycle after its token read, with
       the tag seen at the pins with its strobe, and its uplink header (``8'hA5`` and the tag)
       follows in the next cycle unless a soft reset meets the frame at the uplink. No other
       frame and no other header leaves, and no frame arrives while a packet is being sent.
       While the tiles run, its latents are captured in the cycles of steps
       ``EGRESS_STEP`` and ``EGRESS_STEP+1`` of its egress period. This holds with one upset
       of any copy in the port, the sequencer, the egress and the uplink formatter, for every
       legal ``EGRESS_PERIODS`` and ``EGRESS_STEP``, for any armed flags and memory request
       copies at the maintenance inputs, and with hard and soft resets at any time.
     - k-induction, ``smtbmc yices``
     - unbounded (induction length 8). The harness drives the swap inputs with bank 0,
       base 0 and the same egress timing for both banks, so the swap is not in this proof
   * - ``seq_cover``
     - as ``seq``
     - A frame in flight during an upset of the sequencer phase counter leaves, and a frame
       in flight when a strobe arrives one cycle early leaves. Both are reached after the
       16-cycle zeroing walk, in 25 and 26 cycles.
     - ``smtbmc yices`` cover
     - depth 60, the first 16 steps unrolled but not checked
   * - ``array``
     - ``rp_array``, 2x2
     - Every tile step counter and run bit equals a reference model driven by the syncs, so
       all tiles stay in lockstep. Every tile reads its memories in exactly the cycles the
       model expects, and every read addresses the base sent with the last start or period
       sync plus the step it issues next. No lockstep error is reported except after a stop
       away from phase 0, which is a soft reset. This holds with one upset in any copy flop
       of the tiles or in any sync or base copy from the sequencer. The sync source starts
       at any time, sends a period sync at every phase 0 and stops at any phase. The bank
       is free, but it is written only while the array is stopped and never in the cycle
       before a start, as ``BANK`` is in ``CONFIG``. Every running period sync may carry any
       new base with it, as the prologue steps of a swap do. The maintenance source
       gives a slot in the last phase of every running period and, while stopped, in any
       cycle without a start, with at least three cycles without a slot after each one and
       a free arm flag and address. All input links are free. Reset may come at any time.
     - ``abc pdr``
     - unbounded
   * - ``array_cover``
     - as ``array``
     - A sync copy upset while running followed by a period sync is reached, in 10 cycles,
       and a read of bank 1 is reached, in 4 cycles.
     - ``smtbmc yices`` cover
     - depth 24

The frame property is checked against shadow tokens in the harness. Each accepted frame gets
an entry with its tag and age, a token read must find its entry at exactly its latency and
clears it, and no entry may grow older than its latency. The egress must present every such
read, and nothing else, in the next cycle with the entry's tag. The front end presents an
accepted frame a cycle after its classification, so an entry starts at age 2. The induction
also asserts that the sequencer phase, period, elapsed count, run flags and token table agree
with the shadow, that ``o_expect`` is high exactly in phase 0 of ``RUN``, and that an accepted
frame is presented in phase 1. These hold at II 8 only, because the phase and period are
compared with slices of the age.

The target runs as many tasks at a time as the machine has cores, longest first. With two
tasks at a time, on a machine also busy with simulation builds and a layout, the tasks took
67 s (``array``), 60 s (``array_cover``), 21 s (``seq_cover``), 19 s (``seq``) and 1 s each
(``tmr`` and ``tmr_bank``). Every task must stay under the 600 s
limit of ``scripts/formal.sh``.

What the proofs leave out:

* The tile SRAMs are replaced by a stand-in whose read data is free in every cycle. The array
  proof therefore holds for any memory content, but it says nothing about the datapath, the
  latents at the egress or SECDED. Double errors in a weight word during compute
  (``top_refnet_ecc_double``) and saturation (``top_refnet_saturation``) are simulated only.
* Reconfiguration with the derandomizer full is simulated only (``trig_derand_full``). The
  derandomizer is in the trigger raw-frame pipeline, outside both harnesses.
* II is fixed at 8. Other periods are simulated only.
* The tile memories have 16 words in place of 256, as described above.
* In ``seq_cover`` no reset, soft reset or upset comes during the zeroing walk
  (``RP_COVER_QUIET_INIT``), because the solver did not get through the walk of 64 cycles
  with them free. This has not been tried again at 16 cycles. The ``seq`` proof has no such
  restriction.
* The array harness holds the ``zero`` flag of the maintenance sync low, so the zeroing walk
  after reset is not in the ``array`` proof. It is simulated in ``maint`` and ``array``.
  The armed flags that the array returns are left open there, and the ``seq`` harness leaves
  the sequencer's maintenance sync open, so the pointer hold is simulated only.
* The configuration and the link settings are assumed constant outside ``INIT`` and
  ``CONFIG``, as the configuration store enforces. The array harness likewise writes the
  bank only while the array is stopped. The store itself is in neither harness, so no formal
  task covers the refusal of a ``BANK`` write outside ``CONFIG`` or above 1. The gain table
  port is idle, and the edge links of the port are left open.
* The tag of a golden frame without a strobe is taken from the port output, not counted
  independently.
* Upsets are injected into triplicated registers and sync copies only. Other flops, such as
  the tag register of the port and the datapath, are not upset. The configuration store,
  the decode register of the tile memories and the compute control registers rely on the
  ``tmr`` and ``tmr_bank`` proofs, because each of them is an ``rp_tmr_reg`` whose voted
  output is all that its neighbours read.

The same properties are written as concurrent assertions, each file bound into its module:

.. list-table::
   :header-rows: 1

   * - File
     - Checks
     - Compiled into
   * - ``dv/formal/rp_tmr_reg_sva.sv``
     - while one copy is off, the vote equals the loaded value, and all copies agree in the
       next cycle
     - ``array``, ``fe_seq``, ``top_*``, ``trig_*``
   * - ``dv/formal/rp_array_sva.sv``
     - all tile steps and run bits equal, a running tile at step 1 two cycles after a start
       or period sync, all tiles reading in the same cycles at the same address, and every
       read at the base of the last start or period sync plus its step
     - ``array``, ``top_*``, ``trig_*``
   * - ``dv/formal/rp_sequencer_sva.sv``
     - shadow tokens as in the ``seq`` task, at any II
     - ``fe_seq``, ``top_*``, ``trig_*``
   * - ``dv/formal/rp_uplink_fmt_sva.sv``
     - an uplink header with the tag one cycle after every frame that does not meet a soft
       reset, and no other header
     - ``top_*``

The sequencer checks take the tag at the sequencer input, so that an upset of the port tag
register in the full upset campaign does not trip them. Testbench backdoor loads write all
three copies of a register at once, so the vote is checked only in cycles with one copy off.
The ``rp_tmr_reg`` checks assume a single upset and are left out of the ``tmr`` unit test,
which outvotes a copy on purpose.

Equivalence to a laid-out unit
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A unit that is rewritten while its layout runs from an earlier revision must stay logically
equivalent to that revision. ``scripts/unit_eqy.sh`` proves this with eqy. It reads the unit's
file at a git revision and in the working tree, both with slang and ``SYNTHESIS`` defined as
the flow reads them, so the assertions are left out. Flops are paired by name, and the script
fails unless every partition is proved. It takes about 20 s and is not part of CI:

.. code-block:: sh

   bash scripts/unit_eqy.sh rp_tile_ctrl rtl/array/rp_tile_ctrl.sv REVISION build/eqy

Single control flops
--------------------

Every flop that ``scripts/flop_list.py`` classes as control is a copy of a triplicated
register, a sync or maintenance copy that the tiles vote (``g_sync[k]`` of the sequencer),
a chain of the reset synchronizer, or one of the flops below. The full campaigns
(``top_upset_full``, ``top_refnet32_upset_full``, ``trig_upset_full``) draw them with the
other control flops, but a campaign runs without host traffic, so for the I2C and memory
access flops it shows only that an upset between transfers is harmless. The effect during a
transfer rests on the reasoning in the table, and no test upsets these flops during one.

.. list-table::
   :header-rows: 1

   * - Flop
     - Why one copy is safe
     - Test
   * - ``u_i2c_target.u_sync.meta_r``, ``u_i2c_target.u_sync.sync_r``
     - An upset gives one wrong sample of SCL or SDA. The filter behind them changes a line
       level only when six samples in a row agree, so the sample alone makes no level. Next
       to an edge it moves the edge as a flipped history bit does.
     - full campaigns, between transfers
   * - ``u_i2c_target.scl_hist_r``, ``u_i2c_target.sda_hist_r``
     - The filter history. One flipped sample alone makes no level. Next to an edge it moves
       the edge one cycle earlier or up to six cycles (63 ns) later. One cycle earlier still
       leaves the target's SDA hold at 302 ns or more. Six cycles later move the target's
       change of SDA to edge 36 (at most 385 ns after SCL fell), inside the data valid time
       of fast mode (0.9 us). The SCL low phase must then last 38 cycles rather than the
       32 of the interface specification, far below the 125 of fast mode.
     - full campaigns, between transfers
   * - ``u_regfile.wdata_r``
     - The codeword of a tile memory write, with its check bits. An upset is a single-bit
       error in the written word, which is corrected on every read and by scrub.
     - full campaigns, between transfers
   * - ``u_regfile.rdata_r``
     - The byte returned to a host read. An upset changes that byte and nothing else.
     - full campaigns, between transfers
   * - ``u_regfile.own_rdata_r``, ``u_regfile.own_hit_r``, ``u_regfile.staging_hit_r``
     - The register file's answer for its own registers, loaded on every read and used only in
       the cycle after it. An upset changes one byte of one read at most.
     - full campaigns, between transfers
   * - ``u_upset_mon.rdata_r``, ``u_upset_mon.rhit_r``
     - The monitor's answer on the register bus, loaded from the address every cycle and taken
       by the register file only in the cycle after a read. An upset changes one byte of one
       read at most; the counters and the snapshot are not touched.
     - full campaigns, between transfers
   * - ``u_upset_mon.self_mismatch_r``
     - The monitor's own copy mismatch, delayed a cycle. An upset adds or drops one
       ``CONTROL_UPSETS`` count.
     - full campaigns

The read registers of the other owners (``u_cfg_store``, ``u_selftest``, ``u_scorer`` and
``u_raw_pipe``, each ``rdata_r`` and ``rhit_r``) are of the same kind. The flop list classes the
configuration store's pair as configuration and the others as datapath, by their instance.

Gate level
----------

We simulate the synthesized netlist of each variant in Icarus Verilog with the SG13G2 cell
models and the functional view of the SRAM models, without timing. No flop, latch or memory
is initialized, so every run starts from X and only the pins are driven. The tile memories
are written through the macro instances of the netlist in the cycle in which the RTL test
writes them by backdoor. ``dv/gate/macro_paths.py`` finds these instances in the netlist
hierarchy and fails unless it places all 32 tile macros. The raw-frame store of the trigger
variant is left at X, because no slot is read before it is written.

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Stimulus and expected values
     - Checked
   * - ``make gate``
     - ``make synth``
     - ``top_gate_vectors`` of ``tb_encoder`` configures the block over I2C and runs four
       frames of ``dense64`` at II 32. The RTL run must pass first, and a second run writes
       the inputs of every cycle and the packets that the C model expects.
     - every uplink word and ``o_up_first`` against the model, the number of words, and
       ``o_up_valid``, ``o_up_first``, ``o_sda_oe`` and ``o_alarm`` known in every cycle
       after reset
   * - ``make gate-trigger``
     - ``make synth-trigger``
     - ``dv/gate/trigger_vectors.c`` draws eight frames of ``dense64`` at II 32 with a tag
       gap at the sixth, sets the scorer so that half of them pass, and takes the decisions
       and the readout packets from the C model. ``dv/gate/tb_gate_trigger.sv`` loads the
       tile memories, writes the datapath registers, the gain table, the scorer registers
       and ``CTRL`` over I2C, waits for ``ARMED`` by reading ``STATUS`` and drives the
       frames. The readout is ready in about three cycles of four. The same bench runs on
       the RTL in Verilator first and must pass there.
     - every trigger output (trigger bit, tag, score, flags) against the model, each in
       cycle ``egress_time + 31`` of its frame, every readout word with its first and last
       markers against the model, the number of decisions and words, ``o_alarm`` low, and
       ``o_trig_valid``, ``o_ro_valid``, ``o_ro_first``, ``o_ro_last``, ``o_sda_oe`` and
       ``o_alarm`` known in every cycle after reset

Both targets fail on a missing netlist, cell or SRAM model, a compile error, an unknown
control output after reset, a mismatch, a missing or extra output word, and a run longer
than ``GATE_TIMEOUT`` (5,400 s by default). The netlist path is the one the flow writes for
the top (``GATE_NETLIST`` overrides it).

What the gate-level runs leave out:

* Timing. The cell models run without their specify blocks, so only the function of the
  netlist is checked. Timing is covered by ``make synth`` before placement and by
  ``make pnr``.
* The trigger run does not use the RTL trigger bench or its monitors. Its vectors come from
  the C model alone, and the RTL run of the same bench only shows that bench and vectors
  agree with the RTL.
* Soft and hard resets in traffic, upsets, memory errors, the self-test, readout overflow and
  prescale are not run at gate level. Every decision in the trigger run is queued or freed
  with no slot or derandomizer limit reached.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults drawn by ``scripts/mutants.sh``, each with
the test that must catch it. ``make mutants`` applies every row to a copy of the tree and
runs its test there. The test column selects how a row is run:

.. list-table::
   :header-rows: 1

   * - Test column
     - Run
     - Closed when
   * - a unit bench
     - Verilator build of the bench, ``-O0``, one core
     - the bench fails (killed)
   * - a unit bench with a ``dut.f``
     - ``scripts/icarus_unit.sh``, four-state in Icarus
     - the bench fails (killed)
   * - ``eqy``
     - ``scripts/mutant_eqy.sh``, registers paired by name, SAT induction to depth 5
     - every partition is proved (equivalent)
   * - ``eqy_reset``
     - ``scripts/mutant_eqy.sh`` with the rules in ``dv/mutants/eqy/ID.eqy``, from the reset
       state, SAT induction and then PDR
     - every partition is proved (equivalent)
   * - ``waived``
     - not run
     - never; at most two rows, each with its reason in the table

A bench or proof that does not build is reported as not built, never as a kill. A failed,
undecided or timed-out proof (600 s) leaves the row survived.

The four-state bench ``tile_compute_fourstate`` exists because Verilator returns a defined
value for an out-of-range read, which a four-state simulator gives as x. Icarus 13 takes
neither the unit's constant arrays nor its assertions, so the bench simulates the netlist
that ``read_slang`` and ``proc`` write with ``SYNTHESIS`` defined, before any optimisation.
Every flop starts at x there, and an out-of-range read stays x. The bench clears the lanes,
captures, partner and buffer after reset, so from then on the word on ``o_cout`` is known and
compared in every cycle.

An ``eqy_reset`` row covers a fault in a reset value, which register pairing cannot prove
because the two reset states differ. One simulated cycle with ``i_rst_n`` low writes every
flop's reset value as its initial value in both designs, and flops without a reset stay
unknown. The row's rules leave the changed register and the state it acts through unpaired,
so the partitions that hold them are proved from reset over every reachable state, which
PDR settles where induction stays open. An unpaired net is followed inside its partition
instead of being cut, and every paired net is still proved, so the rules set the size of the
partitions but do not weaken the proof. M65 is proved this way in 55 CPU seconds
(``MUTANTS=M65 make mutants``). As a control we ran the same proof with the test register
reset to a test in flight, and it fails on ``finish``.

The table has 46 rows and CI runs every one. M03 and M68 left the table because the lines
they were drawn on are gone. M71 was not drawn. It is a fault found outside the table that
passed every test: the staging bytes took the tile read data in every cycle in which a
command was busy. The ``i2c`` bench kills it by comparing the staging bytes with its model
after a write, refused and timed-out commands and table writes. ``top_i2c_config`` reads them
back too. M01, a fault in the scrub pointer that was
waived, left the table when the table logic moved into ``rp_cfg_table``, and it is back as its
own row on the line that now keeps that pointer. It is the same fault as M57, and the
``cfg_table`` bench kills both by checking the scrub order and period. No row is waived.

Continuous integration
----------------------

CI runs ``bash .ci/run`` on a clean clone with an empty home directory. The script installs
what it uses (the apt packages, ccache, and OR-tools from PyPI), fails when a tool is still
missing, and runs the stages below one after another. It prints the wall seconds of every
stage and ends with ``N passed, N failed``. A CI machine can have as few as two cores and
stops a run at 120 minutes, so every stage takes its job count from ``nproc``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Jobs
     - Counts as
   * - ``make lint`` and ``make elab``
     - one core each, side by side
     - one check each
   * - ``make test``
     - ``nproc`` slots, two for a unit build, half of them for a top-level build and one
       for a run
     - one check per test
   * - ``make coverage``
     - one core
     - one check
   * - ``make formal``
     - ``nproc`` tasks, longest first
     - one check
   * - ``make mutants-ci``
     - ``nproc`` rows, one core each
     - one check per row

``make test`` builds every bench once. Unit benches compile their model code at ``-O0``,
because their runs take seconds and ``-Os`` triples the build. The two top-level benches
compile the code that runs every cycle at ``-O1`` and the rest at ``-O0``, because their
upset campaigns run for minutes. Verilator's runtime library comes from ccache after the
first build. Work starts in order of its cost in ``dv/tests/costs.tsv``, a build ranked by
its own cost plus that of its longest run, so the top-level builds and the campaigns start
first. The table holds CPU seconds and is generated by ``scripts/test_costs.py`` from the
``time`` folder of a complete ``make test``. We regenerate it when a bench or a run changes
much:

.. code-block:: sh

   python3 scripts/test_costs.py build/test

A mutant row copies the tree, applies its fault and builds only its test's unit bench, at
``-O0`` and on one core. The first row of each test starts first, and later rows of the same
test take the unchanged part of the bench from ccache, because the generated files name
their sources by relative paths. Each row prints its CPU seconds beside its result.

Several benches are written with their build in mind. Verilator inlines a module task at
every call, and keeps a task out of line only when it touches no module variable. ``tb_i2c``
therefore hands every I2C transfer to one process that calls the master model, runs every
transfer of its fast-mode master from one call in the glitch test, runs the steps of its
staging test in one loop, and compares golden words at full width in a task of their own.
Its generated C++ is 5 MB without coverage, against 49 MB with every call inlined, and its
build with coverage takes under a minute of CPU time.
``tile_mem`` is converted with ``--unroll-count 1`` (in its file list), because unrolling its
loops takes Verilator over two minutes.

The two top-level benches keep their test programs in a class, ``rp_tests``, declared in the
bench module. Class methods are emitted as C++ functions of their own and spread over many
files, where the same tests written as module tasks compiled to one coroutine of about
390,000 lines, which took gcc 49 minutes on one core. A class method can read any signal of
the design by its hierarchical name, but Verilator takes neither a blocking write to a flop of
the design nor a force from it. Every backdoor write, register upset and flop force is
therefore handed to one service process in ``rp_backdoor.svh``, which carries it out in the
same time step while the caller waits. The caller makes the random choices of an upset and
passes them on, so every draw stays in the test's own process and a seed gives the same test
as before. The force and release of the generated flop lists run in a process of their own
without delays, which compiles to a plain function rather than a coroutine. The monitors,
cover points and the watchdog stay in the module.

Not covered
-----------

* Requests that meet a swap with a prologue longer than one period, and refusal bit 1 at the
  top level, which no I2C write can reach (the ``swap`` unit test covers it).
* Upset campaigns on a run that swaps between two networks, cover points for the swap, and
  formal proofs of the base steps and the bank bit (the sequencer harness ties bank 0 and
  base 0).
* A full network at II 16 with the largest egress offset. The held case of
  ``trig_ii16_late_derand_full`` carries eight activations per frame and uses the MACs of
  column 3 only.
* The trigger latency limit at an egress time above 68 cycles, which no schedule can meet.
* I2C pulses in standard mode, two pulses in one transfer, pulses on both lines at once, and
  pulses within two cycles of an SCL edge, where a pulse merges with the edge.
* The SDA timing of the glitch cases and of the transfers of the master model with its
  32-cycle low phase, and a release of SDA at a START or STOP, which needs the target to
  hold SDA low across one and which no legal transfer gives.
