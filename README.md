# Rockpool-AE

Rockpool-AE is a radiation-tolerant neural encoder and anomaly trigger for detector front
ends. A 4x4 array of 8-lane integer MAC tiles, connected by a Raw-style static network,
compresses each 64-cell frame to 16 latent bytes at a latency fixed by the loaded schedule.
Control state is triplicated with refreshing voters, and every schedule and weight word is
protected by SECDED with correction on read and background scrub. Two variants share one
core: the encoder sends the latents on a 32-bit uplink, and the trigger scores them and
reads accepted raw frames out on a 16-bit port.

```
                 +--------------------------------- rp_core ----------------------------------+
 160b cells ---->| rp_fe_port -16 links (W, N, E, S)-> rp_array 4x4 --4 east links--> rp_egress |--+
 strobe, tag     |  aligner, gain    ^   ^  sync x3, II          tiles: switch, compute,       |  |
                 |  table, raw tap   |   |                       memory, control               |  |
                 |  rp_selftest -----+ rp_sequencer <--- tokens (tag, flags) -----------------+|  |
 I2C pins ------>| rp_i2c_target --> rp_regfile --> rp_cfg_store (TMR), memory commands x3    |  |
                 |                        rp_upset_mon (counters, alarm) ---------------------->|--+--> alarm
                 +----------------------------------------------------------------------------+  |
   encoder: rp_uplink_fmt --> 32b uplink  <------------------------------------------------------+
   trigger: rp_scorer --> trigger bit, tag, score, flags;  rp_raw_pipe --> 16b readout  <---------+
```

## Features

- 16 tiles of 8 MAC lanes (8-bit unsigned activations, 6-bit signed weights, 24-bit lane
  accumulators), a five-port registered crossbar per tile with 16-bit links, and a
  64-step schedule per tile, read two cycles ahead.
- Group accumulation of each four-lane group into a capture register, a partner-partial
  add, a two-stage requantizer (12-bit multiplier, shift 0 to 31, round half to even, ReLU
  or signed saturation), and a four-word output buffer that the crossbar reads.
- Front-end port with strobe and tag checks, drain and relock after an off-phase strobe,
  and a SECDED-protected gain and mask table with background scrub and read-back.
- Frame period II from 16 to 64, one frame token per period in an 8-entry table, and an
  ECC alarm applied to every frame in flight at a fixed latency.
- Triplicated control: tile step counters with lockstep check, decoded control fields in
  every stage that uses them, sequencer state, tokens, configuration registers, pending
  corrections, the memory command path and the I2C state.
- Tile memories zeroed after reset, corrected on every read, with bit-mask write-back in the
  reserved step and a bounded scrub pass. An uncorrectable error in either word of a step
  makes the step idle and raises the alarm.
- Golden-frame self-test with a CRC-16 latent signature, soft reset, and I2C access to every
  register, table and tile memory, with atomic 16-bit counter reads.
- Encoder variant: header and four 32-bit latent words per frame on the uplink.
- Trigger variant: weighted squared-distance scorer with threshold and prescale, a 32-slot
  SECDED raw-frame store, a 16-frame derandomizer and a 16-bit valid/ready readout with
  first and last markers. Overflow is flagged and counted.

The specification is in `doc/interface.rst`, the unit structure in
`doc/microarchitecture.rst`, the test plan in `doc/verification.rst`, and the review
findings with their tests in `doc/design_review.rst`. Software sees the register map through
`sw/rp_regs.h`.

## Build and test

The tools are those of the OpenROAD-flow machine image: Verilator 5, slang, Yosys with
`read_slang`, Python 3 with NumPy, and gcc. The test mapper's scheduler imports OR-tools
(CP-SAT) from PyPI; `.ci/run` installs it.

```
make lint        # Verilator -Wall and slang on the array and both tops
make test        # unit tests, mapper tests, model check, encoder and trigger top-level tests
make coverage    # line, branch and cover-point figures per variant, merged from the last make test
make elab        # Yosys elaboration: no latch, loop, undriven or multiply driven net
make formal      # SymbiYosys proofs and covers of dv/formal
make mutants     # every deliberate one-line fault in dv/mutants/mutants.tsv
make ci          # lint, test, coverage, elab, formal and the mutants marked for CI
make schedules   # solve the reference-network cases again (outside CI, minutes per case)
make synth       # the encoder in SG13G2 standard cells with the flow's synthesis script
make synth-trigger  # the trigger variant, the same way
make synth-tile  # one tile, the same way
make pnr-tile ORFS_TARGET=grt   # one tile through the OpenROAD flow (outside CI)
```

CI runs `bash .ci/run`, which installs and checks the tools, runs `make lint`, `make elab`,
`make test`, `make coverage`, `make formal` and `make mutants-ci`, and ends with a line
`N passed, N failed`. The simulation builds of `make test` carry coverage, so `make coverage`
only merges and reports their databases. Each mutant builds only the unit testbench named in
its row, and Verilator's runtime objects are kept by ccache under `build/ccache`.

Test schedules come from the mapper in `dv/mapper/` (test scaffolding). One-layer networks
(`local64`, `dense64`) are mapped by structured patterns. The reference network is mapped
at II 48 and 64 by an exact modulo scheduler written with CP-SAT (`rp_sched.py`), which
models the tile resources modulo II and bounds the egress time. At II 32 a ring template
(`rp_template.py`) fixes the rings, the partner exchange and the egress, and CP-SAT places
only the input words, the word delay of each link and the taps. Every mapping passes the
booking checker and runs bit-exact on a cycle-level array simulator written from the specification before
it is committed. `dv/mapper/gen_cases.py` writes the committed cases in
`dv/tests/cases/`. Expected latents, scores, decisions and readout contents come from the C
reference model in `dv/model/`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, reference network at II 32 | at most 80 cycles, constant | 55 cycles on every one of 300 random frames, bit-exact against the model (egress at time 45) | `make test` (`top_refnet_ii32`; `mapper_refnet_ii32` gives the same 55 cycles) |
| MAC-slot utilization, reference network at II 32 | at least 75% | 78.1% (3,200 network MACs, padding taps included, in 4,096 slots). The loaded schedule enables 3,016 MAC lanes (73.6%), which hold all 2,959 non-zero products of the network | `make test` (`top_refnet_ii32`, `mapper_refnet_ii32`) |
| Reference network at II 48 | | 60 cycles on every frame, 52.1% of the slots (3,200 network MACs; 49.1% by executed products) | `make test` (`top_refnet_ii48` for the latency, `mapper` for the utilization) |
| Reference network at II 64 | | 59 cycles on every frame, 39.1% | `make test` (`top_refnet_ii64`) |
| Scheduler solve time | | II 48: 264 s, II 64: about 420 s, both optimal for the model (3 workers); II 32 ring template: 1.7 s to build, 3.3 s for CP-SAT (1 worker) | `make schedules`; II 32 also `make test` (`mapper_sched`) |
| Latency, dense 64 -> 16 at II 32 | | 33 cycles on every frame | `make test` (`top_dense_random`) |
| Trigger latency, last input word to trigger output | at most 96 cycles | 50 cycles on every frame (dense 64 -> 16 at II 32); in general the egress time plus 27 | `make test` (`trig_random`) |
| Encoder standard-cell area, SRAM macros apart | under 2.0 mm2 | 3.44 mm2 after two measured attempts (first attempt 3.78 mm2 in the same flow); 32 SRAM macros, 1.62 mm2 | `make synth` |
| Trigger variant standard-cell area, SRAM macros apart | | 3.73 mm2 (scorer 0.118, raw-frame pipeline 0.178); 35 SRAM macros, 1.87 mm2; worst path +0.350 ns before placement; 316 TMR registers with three copies | `make synth-trigger` |
| One tile, standard cells | about 0.105 mm2 (share of the target) | 0.178 mm2: compute 0.103, memory 0.062, switch 0.010, control 0.003 | `make synth-tile` |
| Worst register-to-register path, slow corner, before placement | 10.4 ns | +0.547 ns (sequencer phase register to the golden table) | `make synth` |
| TMR copies kept through synthesis | three per register | 238 registers, 2,607 flops in each copy | `make synth` |
| Upset campaign, one upset every 500 cycles in any flop or SRAM bit (dense 64 -> 16 at II 32) | control, configuration and single SRAM upsets corrupt no frame; datapath upsets at most the frame in flight; every double SRAM error flagged | 396 upsets (79 control, 82 configuration, 88 datapath, 66 single and 81 double SRAM) in 200,000 cycles; 6,250 frames, 9 corrupted by datapath upsets, at most one per upset; every double error flagged | `make test` (`top_upset_full`) |
| Upset campaign, reference network at II 32 | as above | 396 upsets (81 control, 88 configuration, 67 datapath, 81 single and 79 double SRAM) in 200,000 cycles; 6,250 frames, 21 corrupted by datapath upsets, at most one per upset; 48 double errors in executed words flagged 83 frames, 31 found by scrub, none missed | `make test` (`top_refnet32_upset_full`) |
| Upset campaign, trigger variant, every flop and SRAM bit (reference network at II 32) | as above | 397 upsets (71 control, 76 configuration, 75 datapath, 86 single SRAM with 19 in the raw store, 89 double SRAM with 26 in the raw store) in 200,000 cycles; 6,250 decisions and 2,880 packets, 13 frames corrupted by datapath upsets, at most one per upset; 34 double errors in executed tile words flagged 57 decisions, 29 found by scrub, none missed; all 8 packets read from a row with a double error flagged | `make test` (`trig_upset_full`) |
| Trigger latency, reference network at II 32 | at most 96 cycles | 72 cycles on every frame | `make test` (`trig_refnet_ii32`) |
| Upset campaign, trigger variant, TMR copies and tile SRAM bits (reference network at II 48) | as above | 399 upsets (72 in the scorer and raw pipe, 74 in the sequencer, front end and configuration, 72 in tile control, 84 in tile sync copies, 97 single SRAM bits) in 200,000 cycles; 4,166 decisions and 2,046 packets exact | `make test` (`trig_upsets`) |
| Trigger latency, reference network at II 48 | at most 96 cycles | 77 cycles on every frame | `make test` (`trig_refnet_ii48`) |
| Line and branch coverage, per variant | 90% of lines and 90% of branches, every cover point hit | not measured yet | `make coverage` |
| Mutants (deliberate one-line faults) | 30, at most two waived | 46 rows: 42 killed, 2 proved equivalent by eqy (M27, M55), 2 waived (M01, M25) | `make mutants` |

`make synth` and `make synth-tile` run the OpenROAD flow's own synthesis script
(`syn/orfs/synth.mk`: slang front end, area-oriented ABC with its buffering and sizing
steps, radix-4 Booth multipliers), so their timing report is a figure before placement only.

## Known issues

- The 75% utilization target is met only by the requirement's count of network MACs, which
  includes the padding taps of the convolutions. The II 32 schedule does not execute those
  taps, and its MAC-enabled lanes fill 73.6% of the slots (`top_refnet_ii32` prints both).
- The scheduler was not run on the first tile as built. The output buffer and group
  accumulation were built first, from the first build's analysis that frames cannot
  overlap in that tile, and the scheduler models only the new datapath.
- Area: 3.44 mm2 of standard cells for the encoder against 2.0 mm2 (`make synth`), after
  two measured attempts. One tile is 0.178 mm2 against a share of about 0.105 mm2, and the
  periphery about 0.60 mm2 against 0.30 mm2. Latch storage for the gain and golden tables
  took the front end from 0.223 to 0.216 mm2 and the self-test from 0.125 to 0.119 mm2,
  and the triplicated uplink control added 0.001 mm2. The tile memory controller was
  0.059 mm2 against 0.035 mm2 (`make synth-tile`) once the scrub pointer, maintenance
  timing and zeroing moved to the sequencer, measured without the compute cuts. Next
  candidates: the command copies registered once in the array, the corrected bit index from
  the syndrome, a half-rate requantizer, and a shorter front-end delay line.
- Timing: the Booth mapping of this round lowered the compute slack before placement (the
  requant product path from 4.95 to 4.49 ns). `make pnr-tile` was not run again, so the
  earlier +0.001 ns after global route no longer describes the tile. The whole encoder has
  not been through the OpenROAD flow, and the `pnr` and `formal` targets are not built;
  there is no SymbiYosys proof.
- A multi-worker CP-SAT run does not repeat bit for bit, so `make schedules` checks that a
  fresh solve reaches the committed II and egress time and reproduces the reference, not
  that it equals the committed image.
- The `+seed` argument does not change the upset draws of the encoder's full campaign (seeds
  45 and 59 drew the same sequence), so `top_refnet32_upset_full` also sets
  `+verilator+seed` to draw a sequence of its own. Other `$urandom` draws of `tb_encoder`
  have not been checked for the same effect.
- The upset campaigns with every flop (`top_upset_full`, `top_refnet32_upset_full`,
  `trig_upset_full`) switch assertions off for a short window after each datapath upset,
  because a link-register upset trips the switch's hold assertion.
- In `trig_upset_full` a raw store upset is tied to a frame by matching the row's data
  against the input words of the frames still waiting for a decision or a readout. A double
  error in a row of no such frame is not checked, because the specification never reads
  such a row before it is written again. A corrupted decision or packet is accepted when a
  datapath upset fell between the frame's strobe and that output, which for a packet read
  out late is a long window. The overflow flag is taken as given in the 598 decisions
  that fall near a readout event (1,068 decisions carry it).
- Flops that the flop list shows as single and not triplicated: the reset synchronizer (an
  upset resets the block), the array alarm register and each tile's `exec_ue_r` (an upset
  can flag a frame or set the sticky alarm), and the maintenance check value. None was hit
  by a directed test.
- An uncorrectable error in the step right after a frame's last egress step may set that
  frame's ECC flag; the specification allows either value for that one step.
- Tile memory: while a stuck bit is blocked, a rewrite of a second stuck bit is not
  watched, so the second one is rewritten each time it is found until the pass ends. When
  both words of a step have a single error, only the schedule error is recorded from that
  read; the weight error is found by a later read.
- Soft reset stops the tiles in mid-period and masks the one lockstep report this causes;
  a real lockstep error in that same cycle is not counted.
- Trigger variant: the II 16 top-level case (`trig_ii16_derand_full`) egresses at 25
  cycles (`EGRESS_PERIODS` 1, `EGRESS_STEP` 9), the latest the structured mapper reaches at
  II 16 because it keeps no value longer than II; no mapping with `EGRESS_PERIODS` 6 at
  II 16 exists. The scorer relies on frames at least 16 cycles apart, checked by an
  assertion only. The core and the trigger variant snapshot the high byte of a 16-bit
  counter by slightly different rules, both specified.
- `make coverage` has not yet completed a full run on this branch, so the figures per
  variant are not known. No trigger test applies a soft reset while the sequencer is in
  `RUN`, so the cover point `cp_soft_reset_in_run` of `tb_trigger` will be missed and
  `make coverage` will fail until such a test exists.
- Mutants M01 and M25 are waived, with their reasons in `dv/mutants/mutants.tsv`.
- The two top-level testbenches repeat their setup code.
- The gain and golden table words are latches. Their simulation model takes the word when
  the gate closes, so the transparent phase is not simulated. `make synth` checks the setup
  of their gate enables and data before placement. The hold at the falling edge is not part
  of `make synth`. The golden slot with an error in both tables is tested at unit level
  (`selftest`), not at the top level.
