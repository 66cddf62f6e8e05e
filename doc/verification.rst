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
     - SECDED cells, data widths 57, 48, 144, 160
     - every single-bit error corrected and named, every double-bit error detected,
       encoder equal to an encoder written from the check-bit rule
   * - ``tmr``
     - ``rp_tmr_reg``
     - any single-copy upset is voted out and repaired the next cycle
   * - ``tile_switch``
     - crossbar
     - every source to every output, multicast, hold, compute input register
   * - ``tile_compute``
     - lanes, reducer, requantizer, forward
     - every operand mode, both banks, clear-on-first, reductions and partner adds,
       rounding ties both ways, saturation both ways with and without ReLU, signed results,
       all-maximum inputs and weights, bank wrap; against an independent model
   * - ``tile_mem``
     - tile control and memory controller
     - zeroing, read-ahead timing, wrap at II 16, 32, 64, reserved step, correction on
       read, uncorrectable words, lockstep reload, write-back, scrub bound, stuck bit,
       write during an in-flight scrub read, start against a due maintenance slot
   * - ``array``
     - 4x4 array
     - one hop per step, lane reads, egress timing, lockstep assertion, memory commands
       refused while running, alarm latency
   * - ``fe_seq``
     - front-end port and sequencer
     - strobe classification, tokens, drain and relock, stopping, alarm at the read
       boundary, gain arithmetic, gain table correction and write-back
   * - ``cfg``, ``i2c``
     - configuration store, monitor, register file, I2C target
     - range refusals, counters, sticky bits, register access over I2C
   * - ``uplink``
     - egress and uplink formatter
     - packet format, empty and invalid slots
   * - ``mapper``
     - mapper and array simulator
     - booking checker refuses double bookings and long lifetimes; mappings reproduce the
       network on the simulator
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
       after the frame's own period, and ``top_upset_campaign`` runs 200,000 cycles with
       one upset every 500 cycles in one copy of a random triplicated register, one tile
       sync copy or one SRAM bit, and requires every frame to stay exact

Planned cases
-------------

These cases belong to units that are not built yet. Each becomes a test when its unit lands.

* Prescale phase: with prescale 2 and every frame passing, an upset that drops one frame
  below the threshold changes that frame's decision only; later decisions match the model.
* Self-test slot in the trigger variant: the golden frame's decision has trigger bit 0, and
  the raw readout of the frames before and after it is unchanged.
* Upset in the I2C staging registers during a slow load leaves the written codeword correct.
* Derandomizer full at II 16 with the largest egress offset and readout held off: every
  frame's overflow flag matches the model.
* Upsets of datapath flops in the campaign, each allowed to corrupt only the frame in
  flight, and double SRAM errors drawn by the campaign.
