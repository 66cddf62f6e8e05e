Verification plan
=================

Rockpool-AE is verified against one transaction-level reference model, written from the
interface specification. The C model in ``dv/model`` computes, per frame tag, the
activations, every layer and the latents of a network description, and never reads
schedules. The schedules come from the mapper in ``dv/mapper``, which also carries a
cycle-level simulator of the array written from the same specification. A mapping is only
committed when its booking check passes and the simulator reproduces the network's integer
evaluation on overlapping frames.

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
     - ``rp_tmr_reg``
     - any single-copy upset is voted out and repaired the next cycle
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
   * - ``tile_mem``
     - tile control and memory controller
     - zeroing, read-ahead timing, wrap at II 16, 32, 64, reserved step, correction on
       read, an uncorrectable error in either word idles the whole step (MAC, route-only and
       send-only steps), lockstep reload, write-back one slot after arming, scrub bound,
       stuck bit, a write to a word whose rewrite is armed, a start while a scrub read is in
       flight; the testbench gives the maintenance syncs in place of the sequencer
   * - ``array``
     - 4x4 array
     - one hop per step, lane and group accumulation through the output buffer, egress
       timing, lockstep assertion, memory commands refused while running, alarm latency, a
       read-back sweep of every tile and both memories with clean, single-error and
       double-error words
   * - ``maint``
     - sequencer and 4x4 array
     - zeroing, rewrites in four tiles found in one period fall in the reserved step of the
       next period and repeat that slot's address once, every tile scrubs all 128 words
       within 256 periods while errors keep arriving in several tiles and one tile has a
       stuck bit, a configuration write that takes the slot of an armed rewrite while the
       other tiles scrub, a start one cycle after a stopped slot and one in the cycle of a
       slot
   * - ``fe_seq``
     - front-end port and sequencer
     - strobe classification, tokens, drain and relock, stopping, alarm at the read
       boundary, gain arithmetic, gain table correction and write-back, soft reset alone, in
       mid-traffic, in ``DRAIN`` and ``STOPPING``, and a strobe in its first cycle, timing
       and addresses of the maintenance syncs
   * - ``cfg``, ``i2c``
     - configuration store, monitor, register file, I2C target
     - range refusals, counters, sticky bits, register access over I2C, atomic counter reads
       across a carry, gain and golden table read-back, upsets of one copy of the I2C state
       in mid-transfer
   * - ``uplink``
     - egress and uplink formatter
     - packet format, empty and invalid slots, packets cut by soft resets
   * - ``selftest``
     - golden table and self-test
     - accepted in ``RUN`` only, refused while busy, displaced count, missing strobe, tag
       gap, signature pass and fail, single and double errors, scrub write-back, soft reset
       in mid-test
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
       one-layer mappings reproduce the network on the simulator; the committed
       reference-network images (II 48 and II 64) reproduce it on overlapping frames
   * - ``mapper_sched``
     - scheduler
     - the model's tap lists, register writers, rings and reserved-step pauses, and the
       committed reference-network images through the checker and the simulator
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
       utilization against the targets (``top_refnet_ii32``, once an II 32 image exists), missing strobes and tag gaps,
       an off-phase strobe in mid-frame and relock, a strobe one cycle early,
       reconfiguration with frames in flight, double errors in a weight word during compute
       and in the weight word of a step without a MAC, upsets of every bit of the
       sequencer's counter, all-maximum inputs and weights, reset in traffic; these run on
       the II 48 image, which keeps two frames in flight
   * - ``top_soft_reset``, ``top_reset_cut``, ``top_selftest``, ``top_i2c_config``
     - ``rp_encoder_top``
     - soft reset alone, in traffic and with a strobe in its first cycle; a hard reset that
       cuts an uplink packet; self-test at full rate with signature pass and fail and a
       refused command; configuration over I2C (registers, gain table, golden frame, one
       tile's memories; the other tiles by backdoor) with read-back and atomic counters
   * - ``top_upset_campaign``, ``top_upset_full``, ``top_upset_pending``
     - ``rp_encoder_top``
     - 200,000 cycles with one upset every 500 cycles: the first in single copies of
       triplicated registers, tile sync copies and SRAM bits, the second in any flop of the
       elaborated design by class (the list in ``dv/tb/rp_flop_list.svh`` is generated by
       ``scripts/flop_list.py``) and any SRAM bit, double errors included; an upset of the
       pending-correction address at the moment of its rewrite
   * - ``trig_*``
     - ``rp_trigger_top``
     - scores, decisions, flags and readout packets by tag against the model with random
       readout backpressure, the derandomizer full, a prescale sequence, reconfiguration
       with the derandomizer full, single and double errors in the raw store, resets and
       soft resets in traffic, and the trigger latency on every frame

Not covered
-----------

* The reference network at II 32, because no II 32 image exists.
* A self-test slot at the top level of the trigger variant.
* An II 16 case with the largest egress offset at the top level; the derandomizer-full and
  overflow rules are checked at II 16 in ``raw_pipe`` and at II 32 in ``trig_derand_full``.
* The ``coverage`` and ``formal`` targets are not built.
