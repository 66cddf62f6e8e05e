# Rockpool-AE

Rockpool-AE is a radiation-tolerant neural encoder for detector front ends. A 4x4 array of
8-lane integer MAC tiles, connected by a Raw-style static network, compresses each 64-cell
frame to 16 latent bytes at a latency fixed by the loaded schedule. Control state is
triplicated with refreshing voters, and every schedule and weight word is protected by
SECDED with correction on read and background scrub.

```
                 +--------------------------------- rp_core ----------------------------------+
 160b cells ---->| rp_fe_port --8 edge links (W, N)--> rp_array 4x4 --4 east links--> rp_egress |--> rp_uplink_fmt --> 32b uplink
 strobe, tag     |  aligner,         ^   ^  sync x3, II          tiles: switch, compute,       |
                 |  gain table       |   |                       memory, control               |
                 |      |            | rp_sequencer <--- tokens (tag, flags) -----------------+|
 I2C pins ------>| rp_i2c_target --> rp_regfile --> rp_cfg_store (TMR), memory commands x3    |
                 |                        rp_upset_mon (counters, alarm) ---------------------->|--> alarm
                 +----------------------------------------------------------------------------+
```

## Features

- 16 tiles of 8 MAC lanes (8-bit unsigned activations, 6-bit signed weights, 24-bit
  accumulators in two banks), a five-port registered crossbar per tile with 16-bit links,
  and a 64-step schedule per tile, read two cycles ahead.
- Per-tile group reducer with partner-partial add, and a two-stage requantizer (12-bit
  multiplier, shift 0 to 31, round half to even, ReLU or signed saturation).
- Front-end port with strobe and tag checks, drain and relock after an off-phase strobe,
  and a SECDED-protected gain and mask table with background scrub.
- Frame period II from 16 to 64, one frame token per period in an 8-entry table, and an
  ECC alarm applied to every frame in flight at a fixed latency.
- Triplicated control: tile step counters with lockstep check, decoded control fields in
  every stage that uses them, sequencer state, tokens, configuration registers, pending
  corrections and the memory command path.
- Tile memories zeroed after reset, corrected on every read, with bit-mask write-back in the
  reserved step and a bounded scrub pass.
- I2C target with register file, indirect memory access and triplicated staging registers.
- Encoder variant: header and four 32-bit latent words per frame on the uplink.

The specification is in `doc/interface.rst`, the unit structure in
`doc/microarchitecture.rst`, and the review findings with their tests in
`doc/design_review.rst`. Software sees the register map through `sw/rp_regs.h`.

## Build and test

The tools are those of the OpenROAD-flow machine image: Verilator 5.052, slang, Yosys with
`read_slang`, Python 3 with NumPy, and gcc.

```
make lint    # Verilator -Wall and slang on the array and the encoder top
make test    # unit tests, mapper tests, model check and top-level tests
make elab    # Yosys elaboration: no latch, loop, undriven or multiply driven net
make ci      # all of the above plus the unit mutants, as CI runs it
make synth-tile   # one tile in SG13G2 standard cells (outside CI)
make synth        # the whole encoder (outside CI)
make pnr-tile ORFS_TARGET=grt   # one tile through the OpenROAD flow (outside CI)
```

CI runs `bash .ci/run`, which checks the tools, runs `make lint`, `make elab`, `make test`
and `make mutants-ci`, and ends with a line `N passed, N failed`.

Test schedules come from the mapper in `dv/mapper/` (test scaffolding). It maps a
one-layer network (`local64`, `dense64`) at II 32, `local64` also at II 20 with its egress
one period later, and the reference network at II 64, checks
every booking, and checks its output on a cycle-level simulator of the array written from
the specification. `dv/mapper/gen_cases.py` writes the committed cases in
`dv/tests/cases/`. Expected latents come from the C reference model in `dv/model/`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, dense 64 -> 16 at II 32, last input word to last latent word | | 39 cycles, equal on every frame | `make test` (`top_dense_random`) |
| Latency, reference network | at most 80 cycles at II 32 | no mapping at II 32; 69 cycles at II 64 | `make test` (`top_refnet_ii64`, `mapper_refnet_ii32`) |
| MAC-slot utilization, reference network | at least 75% at II 32 | no mapping at II 32; 36.8% of the II 64 slots | `make test` (`mapper`) |
| Encoder standard-cell area, SRAM macros apart | under 2.0 mm2 | 3.13 mm2 (32 macros: 1.62 mm2) | `make synth` |
| One tile, standard cells | about 0.105 mm2 (share of the target) | 0.175 mm2: compute 0.101, memory controller 0.062, switch 0.008, control 0.003 | `make synth-tile` |
| One tile, worst setup slack at 10.4 ns after global route | 0 or more | +0.001 ns slow corner, +4.29 ns fast; hold +0.34 and +0.19 ns | `make pnr-tile ORFS_TARGET=grt` |
| TMR copies kept through synthesis | three per register | 239 registers, three copies each | `make synth` |
| Upset campaign, one upset every 500 cycles in control, configuration or SRAM bits | no frame corrupted | 399 upsets in 200,000 cycles, 6,250 frames bit-exact, none flagged | `make test` (`top_upset_campaign`) |
| Mutants (deliberate one-line faults) | 30, at most two waived | 27 killed, 1 proved equivalent by eqy, 2 waived | `make mutants` |

`make synth` and `make synth-tile` use Yosys and ABC without buffering or sizing, so their
timing report is not a timing figure; the tile timing comes from the OpenROAD flow, which was
taken to global route for one tile only.

## Known issues

- The reference network does not map at II 32 (the mapper needs more than 32 steps per
  tile for 9 convolution taps, 18 dense steps and the hand-over between them). The encoder
  latency and utilization targets are therefore unmet, and the test `mapper_refnet_ii32`
  fails and is kept. Best figures: 69 cycles and 36.8% at II 64.
- Area: 3.13 mm2 of standard cells against 2.0 mm2, measured once and not yet cut. The
  compute block alone is about 0.1 mm2 per tile, of which the eight lane multipliers and the
  24x12 requant multiplier are about half; the memory controller adds 0.062 mm2 per tile.
- Timing: one tile meets 96 MHz after global route with no margin left on the requant
  path (+0.001 ns from the decode register into the requant multiplier). Detailed routing
  and the whole encoder have not been through the OpenROAD flow.
- Not built: the trigger variant (scorer, raw-frame pipeline and derandomizer), the
  golden-frame self-test and soft reset. The rules the trigger variant must follow are
  already in the specification.
- The upset campaign covers single upsets of triplicated registers (one copy), of tile sync
  copies and of SRAM bits. Upsets of datapath flops and double SRAM errors are not yet part
  of it; double errors are covered by `top_ecc_double`.
- Not yet in place: the `coverage`, `formal` and full `pnr` targets. There is no SymbiYosys
  proof yet; the invariants are checked by concurrent assertions in simulation only.
- The top-level tests load configuration registers and memories by backdoor; register
  access over I2C is tested at unit level only.
- The top-level cases use `EGRESS_PERIODS` 0 and 1 (II 20, 32 and 64), so at most two
  frames are in flight; the sequencer test covers offsets up to 6 at unit level.
- A reset that cuts an uplink packet in the middle is not tested.
- The I2C bit-level state machine, its transmit shift register and `MEM_STATUS` are single
  flops, and the two bytes of a 16-bit counter are not read atomically.
- The gain table cannot be read back through the register file.
- Mutants M01 and M25 are waived, with their reasons in `dv/mutants/mutants.tsv`: M01 only
  reverses the gain-table scrub order, which is left free, and M25 reads a constant table one
  entry past its end, which a two-state simulator cannot see.
