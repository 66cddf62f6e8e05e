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
  64-step schedule per tile, issued two cycles ahead from a registered SRAM codeword.
- Group accumulation of each four-lane group into a capture register, a partner-partial
  add, a two-stage requantizer (12-bit multiplier, shift 0 to 31, round half to even, ReLU
  or signed saturation), and a four-word output buffer that the crossbar reads.
- Front-end port with strobe and tag checks, drain and relock after an off-phase strobe, and
  a gain and mask table. It drives 16 input links into the W, N, E and S edges of the array,
  each carrying a configured activation pair of every input word.
- Frame period II from 16 to 64, one frame token per period in an 8-entry table, and an
  ECC alarm applied to every frame in flight at a fixed latency.
- Triplicated control: the reset synchronizer (three chains and a vote), tile step counters
  with lockstep check, decoded control fields in every stage that uses them, sequencer
  state, tokens and the registered token read and egress captures, configuration
  registers, pending corrections, the memory command path and its responses, the array
  alarm, the uplink packet control and the I2C state.
- Tile memories zeroed after reset, corrected on every read, with bit-mask write-back in the
  reserved step and a bounded scrub pass. The scrub pointer, maintenance slots and zeroing
  walk are kept once in the sequencer and reach every tile with the syncs. An uncorrectable
  error in either word of a step makes the step idle and raises the alarm.
- Gain and golden-frame tables in latch storage behind one SECDED table module per table,
  with background scrub, write-back and read-back.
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
`read_slang`, SymbiYosys with Yices, Icarus Verilog, Python 3 with NumPy, and gcc. The test
mapper's scheduler imports OR-tools (CP-SAT) from PyPI; `.ci/run` installs it and ccache.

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
make pnr         # every layout unit through the OpenROAD flow, then the report (outside CI, hours)
make pnr-unit UNIT=rp_tile  # one layout unit
make gate        # after make synth: a top-level test replayed on the netlist in Icarus
make gate-trigger  # after make synth-trigger: the trigger netlist from X against the C model
```

CI runs `bash .ci/run`, which installs and checks the tools, runs `make lint` and
`make elab` side by side, then `make test`, `make coverage`, `make formal` and
`make mutants-ci`, prints each stage's wall seconds and ends with a line
`N passed, N failed`. Every stage takes its job count from `nproc`, so the same script runs
on a two-core machine. The simulation builds of `make test` carry coverage, so
`make coverage` only merges and reports their databases. Each mutant builds only the unit
testbench named in its row, at -O0 on one core, and later rows of the same test take the
unchanged part of the bench from ccache under `build/ccache`.

Test schedules come from the mapper in `dv/mapper/` (test scaffolding). One-layer networks
(`local64`, `dense64`) are mapped by structured patterns. The reference network is mapped
at II 48 and 64 by an exact modulo scheduler written with CP-SAT (`rp_sched.py`), which
models the tile resources modulo II and bounds the egress time. At II 32 a ring template
(`rp_template.py`) fixes the rings, the partner exchange and the egress, and CP-SAT places
only the input words and the taps. The II 32 image reads the N links with their pairs set
to the even image rows and the S links at their reset pairs. Every mapping passes the
booking checker and runs bit-exact on a cycle-level array simulator written from the
specification before it is committed. `dv/mapper/gen_cases.py` writes the committed cases in
`dv/tests/cases/`. Expected latents, scores, decisions and readout contents come from the C
reference model in `dv/model/`.

### Layout

The encoder is too large for one flow run, so `make pnr` lays it out unit by unit from one
config (`syn/orfs/unit.mk`, module given as `UNIT`) and one SDC (`syn/orfs/unit.sdc`), two
units at a time, and `syn/pnr_report.py` prints the table and fails on a missed figure or a
missing report. The units are the tile (`rp_tile`, with its two 64x64 SRAMs) and
`rp_fe_port`, `rp_selftest`, `rp_sequencer`, `rp_upset_mon`, `rp_regfile`,
`rp_i2c_target`, `rp_cfg_store`, `rp_egress` and `rp_uplink_fmt`. The trigger variant adds
`rp_scorer` and `rp_raw_pipe` with its three SRAMs. Together they hold every cell of both
variants except the glue in `rp_array` (read-back register and its decoders), `rp_core` and
the tops (reset synchronizer), which `make synth` times at full size and which is not laid
out. Units are timed at 10.4 ns with propagated clocks at the slow and fast corners. Every
port has a maximum delay of 30% of the period and a minimum of a tenth of the period for
the neighbouring register's clock insertion. The memory write data and the LINK_CFG
settings, which change only while the array is stopped, have two cycles (reasons in the
SDC).

`make gate` replays the top-level test `top_gate_vectors` on the synthesized encoder netlist
in Icarus, from X, with the tile memories loaded as in the RTL test, and compares every
uplink word with the words the C model expects. It runs four frames of dense64 at II 32,
because a full test is too slow at gate level. `make gate-trigger` runs the trigger
netlist the same way from X, configured over I2C, and checks every trigger output and every
readout word against the C model (eight frames of dense64 at II 32, four packets read out
with backpressure). Its bench runs on the RTL in Verilator first.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, reference network at II 32 | at most 80 cycles, constant | 55 cycles on every one of 300 random frames, bit-exact against the model (egress at time 45) | `make test` (`top_refnet_ii32`; `mapper_refnet_ii32` gives the same 55 cycles) |
| MAC-slot utilization, reference network at II 32 | at least 75% | 78.1% (3,200 network MACs, padding taps included, in 4,096 slots). The loaded schedule enables 3,016 MAC lanes (73.6%), which hold all 2,959 non-zero products of the network | `make test` (`top_refnet_ii32`, `mapper_refnet_ii32`) |
| Reference network at II 48 | | 60 cycles on every frame, 52.1% of the slots | `make test` (`top_refnet_ii48`, `mapper`) |
| Reference network at II 64 | | 59 cycles on every frame, 39.1% | `make test` (`top_refnet_ii64`) |
| Scheduler solve time | | II 32 ring template: 1.7 s to build, 3.3 s for CP-SAT (1 worker, optimal); II 48: 264 s, II 64: about 420 s (3 workers, optimal for the model) | `make schedules`; II 32 also `make test` (`mapper_sched`) |
| Latency, dense 64 -> 16 at II 32 | | 33 cycles on every frame | `make test` (`top_dense_random`) |
| Trigger latency, reference network at II 32 | at most 96 cycles | 72 cycles on every frame | `make test` (`trig_refnet_ii32`) |
| Trigger latency, dense 64 -> 16 at II 32 | at most 96 cycles | 50 cycles on every frame | `make test` (`trig_random`) |
| Encoder standard-cell area, SRAM macros apart | under 2.0 mm2 | 3.30 mm2 with the registered table reads, before the tile response register was added (3.29 mm2 before them, 3.44 mm2 at the start of this round); 32 SRAM macros, 1.62 mm2 | `make synth` |
| Encoder area by unit | | tiles 16 x 0.166 = 2.66 mm2 (compute 0.093, memory 0.058, switch 0.010, control 0.006), front end 0.243, self-test 0.119, register file and I2C 0.087, upset monitor 0.055, sequencer 0.044, egress and uplink 0.030, configuration store 0.023, other 0.029 | `make synth` |
| One tile, standard cells | about 0.105 mm2 (share of the target) | 0.166 mm2: compute 0.092, memory 0.059, switch 0.010, control 0.006; worst path +1.158 ns before placement | `make synth-tile` |
| Worst register-to-register path, slow corner, before placement | 10.4 ns | +0.723 ns (self-test latent register to an upset counter) | `make synth` |
| TMR copies kept through synthesis | three per register | 227 registers, 2,561 flops in each copy | `make synth` |
| Layout, second attempt, after global route (detailed route not finished in any unit) | every net routed, no DRC, no negative slack at either corner | tile: setup -0.21 ns slow (TNS -2.94 ns), hold +0.20 ns fast, 0.290 mm2 placed; front end: setup +0.25 ns slow and +2.52 ns fast, hold +0.26 ns slow and +0.20 ns fast, 0.252 mm2; sequencer: setup -0.01 ns slow, hold -0.30 ns fast, 0.047 mm2; raw-frame pipe: setup +0.06 ns slow, hold +0.20 ns fast, 0.454 mm2 with its SRAMs; the other eight units not run | `make pnr-unit` |
| Gate level, synthesized encoder from X in Icarus | one top-level test passes, control outputs known after reset | 4 frames of dense 64 -> 16 at II 32: 20 of 20 uplink words as the model expects (20,800 cycles, 606 s); `o_up_valid`, `o_up_first`, `o_sda_oe` and `o_alarm` known after reset | `make gate` |
| Upset campaign, one upset every 500 cycles in any flop or SRAM bit (dense 64 -> 16 at II 32) | control, configuration and single SRAM upsets corrupt no frame; datapath upsets at most the frame in flight; every double SRAM error flagged | 396 upsets (81 control, 74 configuration, 79 datapath, 85 single and 77 double SRAM) in 200,000 cycles; 6,250 frames, 4 corrupted by datapath upsets, at most one per upset; 48 double errors in executed words flagged 48 frames, 29 found by scrub, none missed | `make test` (`top_upset_full`) |
| Upset campaign, reference network at II 32 | as above | 396 upsets (94 control, 77 configuration, 86 datapath, 67 single and 72 double SRAM) in 200,000 cycles; 6,250 frames, 20 corrupted by datapath upsets, at most one per upset; 46 double errors in executed words flagged 79 frames, 26 found by scrub, none missed | `make test` (`top_refnet32_upset_full`) |
| Upset campaign, trigger variant, every flop and SRAM bit (reference network at II 32) | as above | 397 upsets (71 control, 81 configuration, 73 datapath, 86 single SRAM with 17 in the raw store, 86 double SRAM with 28 in the raw store) in 200,000 cycles; 6,250 decisions and 2,880 packets, 13 frames corrupted by datapath upsets, at most one per upset; 34 double errors in executed tile words flagged 55 decisions, 24 found by scrub, none missed; 7 packets read from a row with a planted double error, 8 packets flagged uncorrectable | `make test` (`trig_upset_full`) |
| Upset campaign, trigger variant, TMR copies and tile SRAM bits (reference network at II 48) | as above | 399 upsets in 200,000 cycles; 4,166 decisions and 2,046 packets exact | `make test` (`trig_upsets`) |
| Line and branch coverage, per variant | 90% of lines and 90% of branches, every cover point hit | encoder: 97.1% of lines (908 of 935), 94.0% of branches, 8 of 9 cover points (`cp_reset_cuts_packet` missed); trigger: 99.2% of lines, 93.9% of branches, 14 of 14 cover points, measured before the registered table reads and the tile's response register | `make coverage` |
| Formal, 2x2 array and sequencer path at II 8 | three invariants proved | lockstep, one output per accepted frame at its latency with its tag, and TMR voting under any single upset: all unbounded (abc pdr, or k-induction of length 8); two covers reached at depths 130 and 24 | `make formal` |
| Mutants (deliberate one-line faults) | 30, at most two waived | 44 rows, 22 in control logic, all run in CI. 42 killed and M25 and M57 waived on the RTL before the registered table reads and the tile's response register; on the RTL with them the mutants have not completed a run | `make mutants` |

`make synth` and `make synth-tile` run the OpenROAD flow's own synthesis script
(`syn/orfs/synth.mk`: slang front end, area-oriented ABC with its buffering and sizing
steps, radix-4 Booth multipliers), so their timing report is a figure before placement only.

## Known issues

- Area: 3.29 mm2 of standard cells for the encoder against 2.0 mm2 (`make synth`), after
  two measured attempts in this round (3.28 mm2 before the maintenance state moved to the
  sequencer, 3.29 mm2 after). One tile is 0.166 mm2 against a share of about 0.105 mm2 and
  the periphery 0.63 mm2 against 0.30 mm2. A floor from the library's cells puts a lean tile
  near 0.12 mm2, so 16 tiles and the control periphery alone come to about 2.18 mm2; the
  target cannot be met with this architecture (`doc/microarchitecture.rst`, area section).
- The tile memory controller is 0.059 mm2 against the 0.035 mm2 of the plan. Moving the scrub
  pointer, slot timing and zeroing walk into the sequencer saved 0.003 mm2 of memory and cost
  0.003 mm2 of tile control for the maintenance syncs, so the tile did not shrink. What the
  controller must keep (two SECDED decoders, the triplicated decode register, the pending,
  stuck-bit and check records) is already about 0.040 mm2.
- Layout, after two attempts: no unit has finished detailed route, so no DRC or unrouted
  count exists. The first attempt's misses were fixed in the RTL: the tile registers its
  read-back codeword (a command read now answers four cycles after it reaches the array),
  and the gain and golden tables register the host read request and write every read word
  back through the corrector, so their clock-gate enables no longer wait for the syndrome.
  In the second attempt, after global route, the tile still misses setup by 0.21 ns at the
  slow corner on the path from the weight SRAM through the SECDED decoder into the
  maintenance check register, with paths into the decode register near -0.24 ns during
  repair. The SRAM's clock-to-output is about 5.2 ns there. The check-stage select was
  then moved after the index and value are formed (proved equivalent by Yosys), which has not
  been laid out. The sequencer misses setup by 0.01 ns on the combinational path from
  `i_cfg` to `o_token`, which the SDC gives only the 40% of the period left by the two port
  budgets, and hold by 0.30 ns at `o_token` against the minimum output delay. The front end
  and the raw-frame pipe meet timing after global route. The front end's detailed route had
  3,975 open violations at 40% of its first iteration and the sequencer's 1,280 at 80% when
  the runs were stopped for machine time. `rp_selftest`, `rp_upset_mon`, `rp_regfile`,
  `rp_i2c_target`, `rp_cfg_store`, `rp_egress`, `rp_uplink_fmt` and `rp_scorer` were not
  laid out, so `make pnr` has not run end to end.
- `make synth` gave 3.30 mm2 with the registered table reads, before the tile's response
  register was added (64 codeword flops and three response flops per tile), which has not
  been synthesized. The per-unit table in `doc/microarchitecture.rst` predates both.
- The tile's new done and refused response flops are single copies, like the array's
  response flops. An upset gives a false done, which is ignored with no command in flight,
  or a lost one, which the register file reports as refused after its timeout. No directed
  test covers this.
- The input links into column 3 and row 3 cross the array from the front end without a
  register; their slow-corner timing is covered only by `make synth` before placement.
- The 75% utilization target is met by the requirement's count of network MACs, which
  includes the padding taps of the convolution. The II 32 schedule does not execute those
  taps, and its MAC-enabled lanes fill 73.6% of the slots (`top_refnet_ii32` prints both).
- A multi-worker CP-SAT run does not repeat bit for bit, so `make schedules` checks that a
  fresh II 48 or II 64 solve reaches the committed egress time and reproduces the reference,
  not that it equals the committed image. The II 32 template solve repeats exactly.
- The upset campaigns with every flop (`top_upset_full`, `top_refnet32_upset_full`,
  `trig_upset_full`) switch assertions off for a short window after each datapath upset,
  because a link-register upset trips the switch's hold assertion.
- In `trig_upset_full` a raw store upset is tied to a frame by matching the row's data
  against the input words of the frames still waiting for a decision or a readout. A double
  error in a row of no such frame is not checked, because the specification never reads
  such a row before it is written again. A corrupted decision or packet is accepted when a
  datapath upset fell between the frame's strobe and that output, which for a packet read
  out late is a long window.
- The reset synchronizer is a single flop chain, as the specification states (an upset
  resets the block). It was not hit by a directed test.
- Maintenance: a tile arms a correction one cycle before the period's sync, so a correction
  found in the last cycles before a reserved step waits one more period. The sequencer
  repeats a slot for any command at the array input, even one a tile would refuse. A tile
  that loses a slot to an execution read, which happens only when its step counter is out
  of lockstep, does not report it and can miss one address for that pass.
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
  II 16 because it keeps no value longer than II, so DR4 is not tested at the largest
  egress offset at the top level (it is in `raw_pipe`). The scorer relies on frames at
  least 16 cycles apart, checked by an assertion only. The core and the trigger variant
  snapshot the high byte of a 16-bit counter by slightly different rules, both specified.
- The gain and golden table words are latches. Their simulation model takes the word when
  the gate closes, so the transparent phase is not simulated, and latch hold is not part of
  `make synth`. The golden slot with an error in both tables is tested at unit level
  (`selftest`), not at the top level.
- Formal: the proofs run at II 8 only, with the tile SRAMs free, the zeroing walk held off
  in the array harness, and upsets in triplicated registers and sync copies only
  (`doc/verification.rst` lists what is left out).
- CI time: the half-hour aim is not shown. On this 8-core machine, with a second full run
  beside it, `.ci/run` of the tree before the layout fixes spent 36 minutes up to the end of
  `make test`, and its mutants ran for more than 16 minutes after that. The longest single
  item is the `i2c` unit testbench, whose build takes about 26 minutes at -Os since it
  compares the golden words at full width, and each of its six mutants builds it again.
  The cost table `dv/tests/costs.tsv`, which orders the builds and runs, was drawn from
  partial runs and has not been regenerated from a complete one.
- On the RTL with the registered table reads and the tile's response register, lint, elab,
  every test and `make formal` have run (`trig_upset_full` first failed on the readout
  monitor's hold check after a campaign upset of the readout data register, which the
  monitor now accepts in that cycle, and was run again alone), but the mutants have not
  completed a run.
- Coverage holes without a test: the encoder's cover point `cp_reset_cuts_packet` is
  missed, because `top_reset_cut` asserts reset while the cover still samples the header
  word, and no test asserts reset on a later word of a packet. The sequencer's path from
  DRAIN to STOPPING (run cleared after an off-phase strobe, before relock) is not reached
  by any test. `coverage_encoder` is listed in `dv/tests/known_failures.list` for the
  missed cover point.
- The array model in the `i2c` unit testbench answers a table read one cycle after the
  command, where the RTL now takes three, so that unit test does not check the latency.
- Mutants M25 and M57 are waived, with their reasons in `dv/mutants/mutants.tsv`.
