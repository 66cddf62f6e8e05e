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
  schedule of up to 64 steps a period, issued two cycles ahead from a registered SRAM
  codeword.
- Hitless reload through a shadow bank. The schedule and weight memories of every tile hold
  256 words, 128 for each of two banks, and every network setting (`EGRESS_*`, `LINK_CFG`,
  the sign mode, `SIGNATURE`, `PROLOGUE`, `KERNEL_ID`, `SOURCE_ID` and the scorer registers)
  has a copy per bank, addressed through `HOST_BANK`. While the array runs one bank, the host
  loads the other over I2C (memory commands take the reserved step) and writes `SWAP`. The
  swap is taken at a period boundary, the base steps through the new bank's prologue to its
  kernel, and every frame is timed, flagged, scored and sent by its own bank, with the bank
  in the uplink and readout headers. A swap is refused, with a bit for each reason, when the
  prologue was built from another kernel or is too short, the bank does not fit, the frames
  would come closer than 16 cycles, or the shadow bank has not had a clean scrub pass since
  its last write. `BANK` still selects the bank directly in `CONFIG`.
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
  state, tokens and the registered token read and egress captures, the valid bit of the
  egress frame register, configuration registers, pending corrections, the memory command
  path and its responses, the array alarm, the uplink packet control and the I2C state.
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

The documents are in `doc/`: the interface specification (ports, registers and timing, written
to verify from), the microarchitecture notes, the verification plan and the design review
table. Software sees the register map through `sw/rp_regs.h`.

## Release state

Release 1.0 is commit 5bd4e56. This tree adds the hitless reload through a shadow bank, the
first item of the requirements' later work, with its top-level tests on both variants, an
I2C spike filter that loses every pulse of up to 50 ns, and a hold of SDA for at least 300 ns
after SCL falls. The layout faults that the reload left in the tile, the front end, the
sequencer and the raw-frame pipeline are fixed in the RTL, and the sequencer and the swap
control are laid out together as `rp_seq_swap`. The block leaves `CONFIG` only on start
checks that all describe the settings it keeps (`top_config_start`). On this tree
`make synth` and `make synth-trigger` pass, and four units (`rp_tile`, `rp_seq_swap`,
`rp_raw_pipe`, `rp_scorer`) pass `make pnr-unit`. The front
end was not laid out to the end on the final RTL and constraints, the other nine units not
again, the gate-level runs not again, and the swap has no cover points or mutant rows yet
(known issues), so this tree is not a release.

Rows marked *this tree* were measured on the RTL of this tree by `make test`, `make formal`,
the synthesis and layout targets. Rows marked with a commit were measured on that commit,
whose RTL differs from this tree's in the sequencer and the swap control. The other figures
are those of release 1.0, from commit 3cabe64.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| Encoder latency, reference network at II 32 | at most 80 cycles after the last input word, the same on every frame | *this tree*: 56 cycles on every one of 300 random frames, bit-exact against the C model | `make test` (`top_refnet_ii32`) |
| MAC-slot utilization, reference network at II 32 | at least 75% | *this tree*: 78.1% (3,200 network MACs in 4,096 slots); the loaded schedule enables 73.6% (known issues) | `make test` (`top_refnet_ii32`) |
| Trigger latency | at most 96 cycles after the last input word | 73 cycles on the reference network at II 32, 51 cycles on dense 64 -> 16 | `make test` (`trig_refnet_ii32`, `trig_random`) |
| Upset campaign, 200,000 cycles, one upset every 500 cycles | control, configuration and single SRAM upsets corrupt no frame; datapath upsets at most the frame in flight; every double SRAM error flagged | *this tree*, with SRAM upsets over all 256 words of both banks and the new flops drawn by class, no swap running: encoder, dense 64 -> 16: 395 upsets (88 control, 85 configuration, 74 datapath, 70 single and 78 double SRAM), 6,250 frames, 2 corrupted, each by a datapath upset, 59 double errors in executed words flagged, 19 found by scrub, none missed; reference network at II 32: 394 upsets, 9 frames corrupted, each by a datapath upset, 66 double errors flagged, 19 found by scrub, none missed; trigger variant, reference network at II 32: 396 upsets, 10 frames corrupted, each by a datapath upset, 50 double errors in executed tile words flagged, 14 found by scrub, none missed, and 1 packet read with a planted double store error, flagged | `make test` (`top_upset_full`, `top_refnet32_upset_full`, `trig_upset_full`) |
| Encoder standard-cell area, SRAM macros apart | under 2.0 mm2 | missed: *this tree* 3.88 mm2, with 32 SRAM macros of 2.98 mm2 (known issues) | `make synth` |
| Requantization against a NumPy float evaluation | within half an LSB per layer before saturation | holds on every case (worst rounding error 0.5 LSB) | `make test` (`float_check`) |
| Formal, 2x2 array at II 8 | lockstep; one output per accepted frame at its latency with its tag; no single upset changes schedule or configuration for more than a cycle | *this tree*: all three proved unbounded (the array and TMR tasks by PDR, the sequencer task by k-induction), and both cover tasks pass; the array task lets every running period sync carry a new base, as the prologue of a swap does, and the sequencer task does not swap (known issues) | `make formal` |
| Coverage, per variant | 90% of lines and branches, every cover point | 63522d1: encoder 97.9% of lines (1,163 of 1,188), 94.4% of branches, 9 of 9 cover points; trigger 98.0% of lines (1,389 of 1,417), 93.6% of branches, 14 of 14 cover points; no cover point for the swap yet | `make coverage` |
| Mutants | 30 one-line faults, half in control logic, at most two waived | 63522d1: 46 rows (26 in control logic), all run in CI: 45 killed, 1 proved equivalent by eqy, none waived; M71, a fault in the staging-byte load found outside the table rather than drawn, is killed by `i2c`; two rows left the table because their drawn lines are gone (known issues), and no rows were drawn over the swap yet | `make mutants-ci` |
| Layout, both variants unit by unit | every net routed, no DRC, no negative setup or hold slack at the slow and fast corners at 10.4 ns | *this tree*: `rp_tile`, `rp_seq_swap`, `rp_raw_pipe` and `rp_scorer` pass; the front end's run did not finish (layout table below, known issues); nine units unchanged since their last passing layouts were not laid out again | `make pnr-unit`, `syn/pnr_report.py` |
| Full-size synthesis, slow corner before placement | positive slack at 10.4 ns | *this tree*: encoder +3.329 ns and trigger variant +2.701 ns on the worst register-to-register path | `make synth`, `make synth-trigger` |
| Gate level from X in Icarus | one top-level test passes; every control output known after reset | an earlier tree, not run again on this one (known issues): encoder: 4 frames of dense 64 -> 16 at II 32, 20 of 20 uplink words as the model expects (54,167 cycles, 1,797 s); trigger: 8 frames configured over I2C, 8 of 8 decisions and 168 of 168 readout words (72,714 cycles, 3,041 s); every control output known in every cycle after reset on both; both run beside layouts and other simulations on a loaded machine | `make gate`, `make gate-trigger` |
| Lint and elaboration | clean on both tops and the array | clean | `make lint`, `make elab` |
| CI | `.ci/run` within 120 minutes on 2 cores; half an hour aimed at | d4b7b42, this tree's sources: 169 passed, 0 failed from a clean clone with an empty HOME, held to 4 cores with `taskset` beside two layouts, in 42 min (2,546 s: lint 41 s, elab 35 s, test 1,940 s, coverage 10 s, formal 40 s, mutants 513 s), not run on 2 cores; 63522d1: 168 passed, 0 failed from a clean clone with an empty HOME, held to 2 cores with `taskset`, in 134 min (8,053 s: lint 93 s, elab 86 s, test 6,806 s, coverage 10 s, formal 77 s, mutants 1,046 s) while layouts and other runs shared those cores; the last run on an idle pair of cores, before this tree, took 62.9 min (known issues) | `bash .ci/run` |

A release needs every feature, no known data corruption or hang, and `make pnr` clean.

| Release condition | State |
|---|---|
| Every feature of both variants | release 1.0: built and tested at the top level; this tree: the hitless reload is built and tested at the top level on both variants, with the tests listed in the known issues not built |
| No known data corruption or hang | none is known; no item of the known-issues list is one, and the frames that the campaigns find corrupted are each tied to a datapath upset, as the requirement allows |
| `make pnr` clean | release 1.0: every one of the 13 units; this tree: not shown, because `make pnr` was not run in full on it (four of 14 units pass, the rest not laid out to the end on this tree) |

## Build and test

The tools are those of the OpenROAD-flow machine image: Verilator 5, slang, Yosys with
`read_slang`, SymbiYosys and eqy with Yices, Icarus Verilog, Python 3 with NumPy, and gcc.
The test mapper's scheduler imports OR-tools (CP-SAT) from PyPI. `.ci/run` installs it and
any of make, gcc, g++, git, ccache, NumPy, Verilator, Yosys and Icarus that is missing, and
fails when slang, SymbiYosys, eqy, `yosys-abc`, `verilator_coverage` or `vvp` is not there.

```
make lint        # Verilator -Wall and slang on the array and both tops
make test        # unit tests, mapper tests, model check, encoder and trigger top-level tests
make coverage    # line, branch and cover-point figures per variant, merged from the last make test
make elab        # Yosys elaboration: no loop, undriven or multiply driven net, no latch but the table cells
make formal      # SymbiYosys proofs and covers of dv/formal
make mutants     # every deliberate one-line fault in dv/mutants/mutants.tsv
make ci          # lint, test, coverage, elab, formal and the mutants marked for CI
make schedules   # solve the reference-network cases again (outside CI, minutes per case)
make synth       # the encoder in SG13G2 standard cells with the flow's synthesis script
make synth-trigger  # the trigger variant, the same way
make synth-tile  # one tile, the same way
make ports       # every layout unit through synthesis, failing on a port-to-port path (outside CI)
make pnr         # every layout unit through the OpenROAD flow, then the report (outside CI, hours)
make pnr-unit UNIT=rp_tile  # one layout unit
make pnr-flops UNIT=rp_fe_port  # after pnr-unit: worst setup slack to a flip-flop of the unit
make gate        # after make synth: a top-level test replayed on the netlist in Icarus
make gate-trigger  # after make synth-trigger: the trigger netlist from X against the C model
```

CI runs `bash .ci/run`, which installs and checks the tools, runs `make lint` and
`make elab` side by side, then `make test`, `make coverage`, `make formal` and
`make mutants-ci`, prints each stage's wall seconds and ends with a line
`N passed, N failed`. Lint and elaboration take one core each, and every later stage takes
its job count from `nproc`. The simulation builds of
`make test` carry coverage, so `make coverage` only merges and reports their databases.

Test schedules come from the mapper in `dv/mapper/` (test scaffolding). One-layer networks
(`local64`, `dense64`) are mapped by structured patterns. The reference network is mapped
at II 48 and 64 by an exact modulo scheduler written with CP-SAT (`rp_sched.py`), and at
II 32 by a ring template (`rp_template.py`) in which CP-SAT places only the input words and
the taps. Every mapping passes the booking checker and runs bit-exact on a cycle-level array
simulator written from the specification before it is committed. Expected latents, scores,
decisions and readout contents come from the C reference model in `dv/model/`. For the
hitless reload, the mapper also builds the prologue of a network change and the image of a
bank with every banked setting and both IDs (the kernel ID is a CRC-8 of the kernel's
codewords), the simulator runs frames across the change, and the C model holds a network,
scorer settings and egress timing per bank and gives every frame by its bank.
`dv/mapper/gen_swap_cases.py` writes the swap cases of the top-level tests.

### Layout

The encoder is too large for one flow run, so `make pnr` lays it out unit by unit from one
config (`syn/orfs/unit.mk`, module given as `UNIT`) and one SDC (`syn/orfs/unit.sdc`), two
cores a unit and as many units at a time as the machine has pairs of cores, the largest
first (`PNR_JOBS` and `PNR_CORES` override this). The units are the tile (`rp_tile`, with its
two 256x64 SRAMs), `rp_fe_port`, `rp_edge_reg`, `rp_selftest`, `rp_seq_swap` (the sequencer
and the swap control, laid out together because the base of each period answers the
sequencer's period start in the same cycle), `rp_upset_mon`, `rp_regfile`, `rp_i2c_target`,
`rp_cfg_store`, `rp_egress`, `rp_uplink_fmt` and the reset synchronizer `rp_rst_sync`, and
for the trigger variant `rp_scorer` and `rp_raw_pipe` with its three SRAMs. Together they
hold every cell of both variants except the glue in `rp_array`, `rp_core` and the tops (the
array's response, fault and request registers and the OR trees into them, about 0.03 mm2),
which `make synth` times at full size. Units
are timed at 10.4 ns with propagated clocks at the slow and fast corners, with minimum and
maximum delays on every port relative to a reference register of the unit. The port budgets
of connected units add up to the period under a stated bound of 0.1 ns on the clock skew
between any two units, and every output drives a stated load. The top level must meet the
requirements that the microarchitecture notes list with the budgets. The memory write data
has two cycles, and the synchronizer's asynchronous reset pin is a false path; these are the
only timing exceptions.
`syn/pnr_report.py` prints a row per unit and fails on a missed figure, a late output, a
port-to-port path in one cycle, a missing report or an unparsed line. The Layout section of
the microarchitecture notes gives the budgets and the lengths of the links that cross the
array.

`make gate` replays the top-level test `top_gate_vectors` on the synthesized encoder netlist
in Icarus, from X, and compares every uplink word with the words the C model expects (four
frames of dense64 at II 32, because a full test is too slow at gate level). `make
gate-trigger` runs the trigger netlist the same way, configured over I2C, and checks every
trigger output and readout word against the C model. Its bench runs on the RTL in Verilator
first.

## Measured results

| Figure | Measured | Make target |
|---|---|---|
| Hitless reload, reference network at II 32 (*this tree*) | W1 running, W2 loaded into bank 1 while frames flow, swap and rollback: 14,216 frames, every packet bit-exact by the bank of its frame, none invalid or missing, 56 cycles on every frame of both kernels, 78.1% of the slots for both; the rollback without a new prologue refused with `SWAP_REFUSED` bits 2 and 3 | `make test` (`top_swap_refnet`) |
| Hitless reload, other swaps (*this tree*) | between networks that differ in link pairs, egress time and sign mode; at II 16 from `EGRESS_PERIODS` 6 with a six-period prologue; at II 64 with a bank of 128 words; trigger variant with a scorer per bank and one prescale count: every packet, or score, decision and readout header, bit-exact by bank | `make test` (`top_swap_signed`, `top_swap_held_ii16`, `top_swap_ii64_limit`, `trig_swap_scorer`) |
| Upset campaigns on a swapping run (*this tree*) | encoder, reference network W1 and W2 at II 32: 235 upsets (55 control, 36 configuration, 51 datapath, 50 single and 43 double SRAM), 6,250 frames, 8 corrupted, each tied to a datapath upset, 30 double errors in executed words flagged, 13 found by scrub, none missed, 6 of 22 swap requests taken; trigger variant: 247 upsets, 6,250 decisions, none corrupted, 20 double errors flagged, 16 found by scrub, 5 of 17 swaps taken (known issues) | `make test` (`top_swap_upset_full`, `trig_swap_upset_full`) |
| Swap refusals and the shadow bank (*this tree*) | refusal bits 0 and 2 to 6 each shown with no frame changed; the clean state reached between 496 and 1,040 periods after a host write; a planted double error recorded with its tile, memory and word and the swap taken after the rewrite and a pass; shadow writes in `RUN` landing within `II + 12` cycles; cancels by a configure request and an off-phase strobe | `make test` (`top_swap_refused`, `top_swap_fault`, `top_swap_shadow_access`, `top_swap_cancel_config`, `top_swap_cancel_offphase`) |
| Program banks selected in `CONFIG` (*this tree*) | dense 64 -> 16 in bank 0 and local64_late in bank 1, run A, B and A again with `BANK` and each bank's settings written through `HOST_BANK`: 3 x 40 frames bit-exact on the encoder, and the same on the trigger variant with its scorer settings; `BANK` refused outside `CONFIG` and above 1 with the frames unchanged; planted single and double errors in bank 1 found by scrub within the 1,024-period pass bound, no frame flagged | `make test` (`top_bank_select`, `trig_bank_select`, `top_bank_refused`, `top_bank_scrub`) |
| Top-level testbench build (*this tree*), with coverage | in the two-core CI run, encoder 353 s of CPU time (221 s wall) and trigger 422 s (288 s), each with two build jobs; the benches of c5a23e4, whose test programs were module tasks, took 4,204 s (4,251 s wall) and 1,336 s (1,238 s) with the same two build jobs on an eight-core machine | `make test` (`build/test/time/build_top_*`) |
| `make test` on two cores (63522d1) | 118 passed, 0 failed in 6,806 s wall, `.ci/run` held to two cores shared with layout runs | `bash .ci/run` |
| Reference network at II 48 | 61 cycles on every frame, 52.1% of the slots | `make test` (`top_refnet_ii48`, `mapper`) |
| Reference network at II 64 | 60 cycles on every frame, 39.1% | `make test` (`top_refnet_ii64`) |
| Latency, dense 64 -> 16 at II 32 | 34 cycles on every frame | `make test` (`top_dense_random`) |
| Scheduler solve time | II 32 ring template: 0.5 s to build the stages, 1.6 s for CP-SAT to place the inputs (1 worker, optimal); II 48: 264 s, II 64: about 420 s (3 workers) | `make schedules`; II 32 also `make test` (`mapper_sched`) |
| Derandomizer full at II 16, largest egress offset (held case) | 248 decisions, 192 overflows and 56 packets as the model; trigger latency 137 cycles, as the specification gives for that offset | `make test` (`trig_ii16_late_derand_full`) |
| Encoder area by unit (typical library, *this tree*) | tiles 16 x 0.192 = 3.07 mm2 (compute 0.092, memory 0.078, switch 0.010, control 0.012), front end 0.269, self-test 0.136, register file and I2C 0.100, sequencer 0.077, configuration store 0.056, upset monitor 0.056, swap control 0.032, egress and uplink 0.029, corner registers 0.007, reset synchronizer 0.0004, other 0.032 | `make synth` |
| TMR registers kept through synthesis, encoder (*this tree*) | 326 registers, 3,525 flops in each copy, none left without a flop | `make synth` |
| Trigger variant (*this tree*) | 4.24 mm2 of standard cells, 35 SRAM macros of 3.24 mm2; scorer 0.200, raw-frame pipeline 0.192; 440 TMR registers, 4,457 flops in each copy | `make synth-trigger` |
| One tile (*this tree*) | 0.192 mm2 of standard cells, 2 SRAM macros of 0.186 mm2; worst register-to-register path +3.308 ns before placement | `make synth-tile` |
| I2C spikes (*this tree*) | 145 fast-mode transfers with one pulse each, 1 to 5 cycles or 50 ns, on SCL or SDA, in every phase class of a write and of a read with a repeated START: every transfer completes unchanged (47 of them failed with the former three-sample filter) | `make test` (`i2c`) |
| I2C SDA hold (*this tree*) | 208 changes of `o_sda_oe` in fast-mode and standard-mode writes and reads, SCL falling at every tenth of the clock period: every one 312.5 to 322.9 ns after SCL fell, against at least 300 ns and at most the data valid time | `make test` (`i2c`) |
| Reset synchronizer upsets in traffic | each of the six chain flops upset once in traffic on either variant: 28 of 28 frames exact, configuration unchanged, and `i_rst_n` still resets the block | `make test` (`top_reset_sync_upset`, `trig_reset_sync_upset`, `tmr`) |
| Memory-command response upsets | every copy bit of the response registers of two tiles and the array upset around a `MEM_CMD` write and with no command in flight (180 commands): `MEM_STATUS` reads done only, data exact | `make test` (`top_mem_response_upset`) |
| Upset campaign, trigger variant, TMR copies and tile SRAM bits (reference network at II 48) | 399 upsets in 200,000 cycles; 4,166 decisions and 2,046 packets exact | `make test` (`trig_upsets`) |
| Upset campaign, reference network at II 32, by class | *this tree*: 394 upsets (78 control, 78 configuration, 80 datapath, 73 single and 85 double SRAM, the SRAM upsets over all 256 words of both banks); 6,250 frames, 9 corrupted, each tied to a datapath upset; 66 double errors in executed words flagged, 19 found by scrub, none missed | `make test` (`top_refnet32_upset_full`) |
| Upset campaign, trigger variant, by class (reference network at II 32) | *this tree*: 396 upsets (70 control, 92 configuration, 75 datapath, 91 single SRAM with 11 in the raw store, 68 double SRAM with 4 in the raw store); 6,250 decisions and 2,881 packets, 10 frames corrupted, each tied to a datapath upset; 50 double errors in executed tile words flagged, 14 found by scrub, none missed; 1 packet read with a planted double store error | `make test` (`trig_upset_full`) |

### Layout by unit

| Unit | Run on | Area um2 | Utilization | Setup slow / fast (ns) | Hold slow / fast (ns) | DRC | Unrouted | Latest output / limit (ns) |
|---|---|---|---|---|---|---|---|---|
| `rp_tile` | 2485948 | 447,564 | 72% | 0.067 / 1.574 | 0.309 / 0.136 | 0 | 0 | 2.240 / 2.480 (`o_lockstep_err`) |
| `rp_fe_port` | no result on this tree |  |  |  |  |  |  |  |
| `rp_seq_swap` | d4b7b42 | 129,601 | 54% | 0.254 / 1.172 | 0.672 / 0.169 | 0 | 0 | 1.179 / 1.680 (`o_sync_maint`) |
| `rp_raw_pipe` | 38d032f | 509,514 | 59% | 0.251 / 2.697 | 0.105 / 0.071 | 0 | 0 | 3.507 / 4.100 (`o_tmr_mismatch`) |
| `rp_scorer` | 2485948 | 262,420 | 60% | 0.458 / 2.665 | 0.773 / 0.254 | 0 | 0 | 3.608 / 4.100 (`o_tmr_mismatch`) |
| `rp_edge_reg` | 83e2fca | 7,604 | 54% | 0.031 / 0.694 | 0.347 / 0.124 | 0 | 0 | 1.146 / 3.800 (`o_link_data`) |
| `rp_selftest` | 83e2fca | 180,760 | 61% | 0.000 / 0.000 (latch) | 0.745 / 0.238 | 0 | 0 | 2.136 / 4.100 (`o_tmr_mismatch`) |
| `rp_upset_mon` | 83e2fca | 72,064 | 60% | 0.338 / 2.784 | 0.766 / 0.292 | 0 | 0 | 3.280 / 4.100 (`o_tmr_mismatch`) |
| `rp_regfile` | 83e2fca | 115,746 | 64% | 0.366 / 1.156 | 0.722 / 0.266 | 0 | 0 | 1.232 / 1.680 (`o_mem_cmd`) |
| `rp_i2c_target` | d7686e1 | 22,433 | 60% | 1.903 / 3.190 | 0.755 / 0.264 | 0 | 0 | 2.197 / 4.100 (`o_tmr_mismatch`) |
| `rp_cfg_store` | 83e2fca | 73,930 | 61% | 0.303 / 1.570 | 0.685 / 0.288 | 0 | 0 | 2.177 / 2.480 (`o_cfg`) |
| `rp_egress` | 83e2fca | 24,249 | 90% | 0.306 / 3.161 | 0.841 / 0.408 | 0 | 0 | 1.430 / 4.100 (`o_frame`) |
| `rp_uplink_fmt` | 83e2fca | 31,064 | 88% | 0.075 / 3.039 | 0.847 / 0.388 | 0 | 0 | 1.176 / 4.100 (`o_up_data`) |
| `rp_rst_sync` | 83e2fca | 515 | 4% | 1.678 / 2.156 | 0.765 / 0.375 | 0 | 0 | 0.802 / 2.480 (`o_rst_n`) |

Every row comes from `make pnr-unit` on the commit given, with two or three cores per unit and
several units at a time. `syn/pnr_report.py` finds the sources of the `rp_tile`,
`rp_seq_swap`, `rp_raw_pipe` and `rp_scorer` runs equal to this tree's. The tile's run with
the former hold margin of 0.4 ns, on 79f0e63, met setup (+0.527 ns) but missed hold by
0.022 ns at the fast corner on its maintenance sync to the weight SRAM address. The rows on 83e2fca and d7686e1 are of units whose RTL has not changed
since, but the shared constraints have (the sequencer's port class moved to `rp_seq_swap`,
the `LINK_CFG` exception went and the tile's hold margin rose), so the report finds their
sources different and a plain `make pnr` lays them out again. None of these changes reaches a
port or an endpoint of those units. The tile, with its two 256x64
macros, is laid out on a die of 900 x 770 um. Setup and hold are the worst slack at each
corner after detailed route, and the latest output is the worst arrival of any output at the
slow corner against its limit. The front end and the self-test hold their gain and golden tables in latches, and
their worst setup path ends at a latch that borrows time, which OpenSTA reports as a slack of
0.000 ns. Their worst path to a flip-flop has +0.244 ns (front end) and +0.253 ns
(self-test) at the slow corner and +3.126 ns and +3.127 ns at the fast corner
(`make pnr-flops` on 83e2fca, the front end before its pair register).

The synthesis targets run the OpenROAD flow's own synthesis script (`syn/orfs/synth.mk`), so
their timing is a figure before placement only.

## Known issues

- Hitless reload, test limits: a pending swap lasts less than a period and a swap in progress
  at most nine periods, both far shorter than one I2C access, so the top-level tests meet
  them with testbench shortcuts (`CTRL.RUN` cleared by backdoor, and a soft reset or
  self-test command raised in the register file's strobe register). Refusal bit 1 and the
  pending and in-progress bits are checked in the `swap` unit test only. The half of refusal
  bit 4 for an `EGRESS_STEP` above II-3 cannot be reached, because the write range check
  refuses such a value first. The tests of requests that meet a swap (`top_swap_meet_*`) run
  one case, the reference network at II 32 with a one-period prologue, and place each event
  once per seed; the ECC one hits a schedule word of the boundary period only.
- Upset campaigns on a swapping run (`top_swap_upset_full`, `trig_swap_upset_full`): a swap is
  requested every 64 frames, but most requests are refused, rightly, because the shadow bank
  is not clean. The campaign plants a double error about every 2,500 cycles, scrub finds
  those in words no step executes, and a bank with such a finding stays not clean until the
  host writes it and a pass of 512 periods (about 16,400 cycles at II 32) ends without a new
  one. The bench rewrites the shadow's `KERNEL_ID` and clears the fault record as a host would,
  and only 6 of 22 requests (encoder) and 5 of 17 (trigger) were taken. Swapping every 64
  frames under this upset rate is therefore not shown. A double error waits while the bench
  reads the swap state, rewrites the shadow or writes `SWAP` over I2C, so with the bus's
  32-cycle low phase these campaigns placed 235 (encoder) and 247 (trigger) upsets in 200,000
  cycles rather than 400. The requirement's campaigns (`top_upset_full`,
  `top_refnet32_upset_full`, `trig_upset_full`) keep one upset every 500 cycles. In the
  encoder campaign's log no upset lands on a new flop between the S of a taken request and
  four periods after its boundary. The trigger campaign does not print the cycles of its
  swaps, so this was not checked there. The scorer's banked copies are drawn in the control
  class, because `scripts/flop_list.py` classes a flop by its unit.
- Hitless reload, not built: the formal proof of the swap in the sequencer harness (it ties
  bank 0 and base 0; the array task covers a base carried by any period sync), cover points
  for the swap, and upsets of the new banked registers (bank 1, `PROLOGUE`, the IDs,
  `HOST_BANK`) in the targeted TMR upset list of the benches, which the `cfg` unit test
  upsets instead.
- The mutant rows M03 (`rp_cfg_store`) and M68 (`rp_raw_pipe`) left the table because the
  lines they were drawn on are gone, and three rows of `rp_cfg_store` (M20, M50, M66) take the
  same lines in their new alignment.
- Hitless reload, limits: the gain and mask table has one copy, so two networks that need
  different gains cannot be swapped without a glitch, as the architecture intends. The
  mapper's check of frame order (old egress + 1 < II + new egress) is looser than the block's
  refusal of an egress more than II-16 cycles earlier, so the mapper can write a change that
  the block refuses. The mapper's array simulator takes the gain table of each
  configuration at a change, which the one-copy table does not. The swap checks are
  registered a cycle after the settings they read, which relies on two register writes never
  landing in consecutive cycles, as over I2C they cannot. An assertion in `rp_seq_swap`
  checks this in every simulation. The start checks are registered too, but the move to
  `ARMED` waits for two cycles without a register write, so it does not rely on this.
- Hitless reload, weaknesses found by reading: a host command that waits in a tile for a
  slot that never comes (a sequencer failure) times out in the register file after 127
  cycles, and could still run later. The frame's bank in the egress frame register, the
  self-test's compared bank and the array's fault address, memory and tile outputs are
  single flops, treated as data like the tag. The tile's read of step 0 now takes its base
  from the input copies of the sync through a vote, the wait flags of the tiles are ORed into
  the sequencer's slot request in the array's glue, which `make synth` times before
  placement only, and the sequencer selects a capture and a read through an 8-to-1
  multiplexer of token bank bits, which the layout of `rp_seq_swap` times. A backdoor write of a setting switches the design's assertions off for two edges,
  because the store's assertions cannot tell it from an upset.
- The first scrub of the gain and golden tables comes 256 cycles after reset, which is now
  where `INIT` ends. A backdoor write of a table word in the cycle of a scrub write-back is
  overwritten by it, because the table writes every word it reads back through its write
  register. The benches therefore load by backdoor eight cycles after `INIT` at the
  earliest. Host writes over I2C take the table's write port and do not meet this. The zero
  write of the last tile word reaches the tiles in the first cycle of `CONFIG`, one cycle
  after the sequencer leaves `INIT`. No host command can arrive that early over I2C, but a
  backdoor write of that word in that cycle is lost, which the same wait avoids.
- CI time: the `.ci/run` of 63522d1 took 134 minutes, over the 120-minute limit, because
  layout runs and other simulations shared its two cores for most of it. The run before it
  took 62.9 minutes on an idle pair of cores. This tree adds `top_config_start` (about 42 s of
  CPU). Its own `.ci/run` passed in 42 minutes on four cores beside two layouts, and was not
  run on two cores. Either way it is over the half hour aimed at.
  The benches run the I2C bus with 32-cycle low phases, the shortest that the target takes,
  so the tests that work over I2C are long. The test costs in `dv/tests/costs.tsv`, which only
  order the work, are those of the faster bus and lack the two new tests.
- I2C target: SDA changes 30 cycles after the edge that samples SCL low, 312.5 to 323 ns
  after SCL falls (`make test`, `i2c`). When receiving, the target has no hold of its own and
  relies on the host holding SDA for more than one clock cycle after SCL falls. The SCL low
  phase must last at least 32 clock cycles and the high phase nine. An upset of the SCL
  synchronizer or filter next to a fall moves the change of SDA up to six cycles later, past
  the rise of a 32-cycle low phase (38 cycles cover it), and a low phase shorter than the
  interface specification allows gives wrong bits or a false START or STOP. Both were seen
  on a scratch bench only. At fast-mode timing (125 cycles low) neither can occur. The
  top-level benches and the gate-level trigger bench drive the bus with 32-cycle low and
  10-cycle high phases (`fast_bus` of the master model) to keep tests short, far faster than
  fast mode. The SDA timing is checked in `i2c` only, not on its glitch cases or its transfers
  of the master model. The spike cases of `i2c` place one pulse per transfer, at least two
  cycles from an SCL edge, in fast mode only; two pulses in one transfer, pulses on both lines
  at once and standard mode are not run.
- Testbench write service: a backdoor write, register upset or flop force from the test
  program is carried out by one process in the same time step, after the caller has yielded,
  and a flop flip holds that process for 1 ns, so a write queued behind it lands 1 ns later.
  No test writes at a rising edge, so none depends on this, and every test gives the same
  log as with the test program in module tasks, apart from the next item. Nothing reads a
  flip back, so a flip that did not take effect would go unnoticed in a test that expects no
  effect (`top_reset_sync_upset`, `trig_reset_sync_upset`); the campaigns show that datapath
  flips take effect through the frames they corrupt.
- `command` and `timed_write` fork the one-byte write and check its acknowledge in the forked
  process. With the test program in module tasks, that check could run after the next
  transfer had started, and the last one could be lost when the test ended. It now runs at the
  end of its own transfer, so `top_mem_response_upset`, `top_selftest_golden_ecc`,
  `top_selftest_golden_double`, `trig_selftest_golden_ecc` and `trig_selftest_golden_double`
  each count one check more than before. The check still depends on the order of processes
  within one time step.
- The scrub pass bound is now 1,024 periods. In the full campaigns a double error that only
  scrub can find is waited for up to that bound after the traffic, and the campaign
  reports it.
- Area: 3.88 mm2 of standard cells for the encoder against 2.0 mm2 (`make synth`), missed
  after three attempts and not worked on since. One tile is 0.192 mm2 (`make synth-tile`)
  against a share of about 0.105 mm2. A floor from the library's cells
  puts a lean tile near 0.12 mm2, so 16 tiles and the control periphery alone come to about
  2.18 mm2, and the target cannot be met with this architecture (microarchitecture notes,
  Area).
- `make pnr` was not run in full on this tree, so it is not shown to pass. Each unit was laid
  out with `make pnr-unit`, several at a time on a machine shared with the tests, and the
  session ended before all of them were done:
  - The front end with its pair register was not laid out to the end. Before placement its
    `o_edge_data` arrives at 1.83 ns against 2.48 ns, and `make ports-unit` finds no
    port-to-port path.
  - The nine units whose RTL has not changed (`rp_edge_reg`, `rp_selftest`, `rp_upset_mon`,
    `rp_regfile`, `rp_i2c_target`, `rp_cfg_store`, `rp_egress`, `rp_uplink_fmt`,
    `rp_rst_sync`) keep their passing layouts from 83e2fca and d7686e1, under constraints
    that differ from this tree's only in lines that none of their ports or endpoints meets.
- The gate-level runs (`make gate`, `make gate-trigger`) were not run on this tree, whose RTL
  changed in the tile, the array, the front end, the sequencer and the raw-frame pipeline
  since their figures. A `make gate` run was started on the netlist of 6e6ed86 and stopped
  when the sequencer changed again.
- `syn/pnr_report.py` reads the source hash that `make pnr-unit`
  writes when it starts, so while a run is in progress it reports the figures of the run
  before under the new hash. It must be read only after the run has ended.
- The glue in `rp_array`, `rp_core` and the tops is not a layout unit: the array's response,
  fault, armed, wait and request registers with the OR trees over the sixteen tiles that feed
  them, the decoder of the command read-back and the variant strobe decode, about 0.03 mm2
  (`make synth`). `make synth` times it at full size before placement only. Its paths from a
  tile run in the array class to the array's registers, and the request that the array passes
  on to the sequencer leaves the register file's command register or the array's own
  registers through one OR gate, but no layout checks these wires.
- The array covers the first cycle of a command waiting in a running tile with the command
  request of the cycle before, qualified by the tiles' running state of that cycle. A command
  that reaches the tiles in the last running cycle before a stop, with a maintenance slot at
  that boundary, would hold the scrub pointer once more than before, so that slot's word is
  scrubbed twice. This is reasoned, not tested, and costs at most one slot of the pass.
- The sequencer takes the capture and read phases of both banks from a register, a cycle
  after the settings that they come from. The active bank's settings change only in
  `CONFIG`, long before a start can follow over I2C, and the shadow bank's only before the
  clean pass that a swap needs, so no frame sees the old value. A backdoor write of a setting
  in the cycle before a start or a swap would.
- Found by reading, not simulated: the sequencer's capture and read of a frame fire on the
  bank recorded in its token and on that bank's current `EGRESS_PERIODS` and `EGRESS_STEP`.
  The token table keeps entries of the old bank for up to eight periods after a swap, and
  about `EGRESS_PERIODS` + 2 periods after a configure request that ends a swap in progress,
  while the old bank is already the writable shadow. A write of the shadow's egress settings
  in that window could move a capture or a read of an old-bank entry onto a live frame. The
  window ends at most 512 cycles after the boundary, well before a second I2C write can
  follow, and the interface specification does not say that a bank's egress settings stay
  fixed while frames of that bank remain.
- The raw-frame store writes a word in the cycle after it arrives. A word that arrives in the
  cycle before a soft reset is therefore written in the soft-reset cycle, into a slot that the
  soft reset frees and that is not read before it is written again.
- The tile repairs hold to 0.6 ns on the global-route estimate and every other unit to
  0.4 ns, because the tile's broadcast inputs to its SRAM address pins lost more than 0.4 ns
  between that estimate and the routed extraction. The margin costs the tile area (447,564 um2
  routed against 426,709 um2 with 0.4 ns) and setup slack (+0.067 ns at the slow corner
  against +0.527 ns).
- The unit budgets hold on the chip only if the top level meets the requirements listed in
  the microarchitecture notes (Layout, Top-level requirements): clock skew of at most 0.1 ns
  between the registers of any two units, far legs of at least 0.15 ns at the fast corner,
  the first repeater within 0.1 mm of every unit output, input slews of at most 0.35 ns, the
  reset tree from the synchronizer's vote to every unit within 2.62 ns, and both corner
  registers at their corners. The top level is not laid out, so these are requirements on it,
  not results. The wire delays per millimetre, the input slew and the far-leg minimum are hand
  estimates with OpenSTA and the Elmore delay, and no make target gives them. The far-leg
  minimum was timed on an unrepeated Metal5 wire of 2.64 mm; a far leg is at least 3.08 mm,
  but a repeated Metal5 route could be faster, which the top level must not build. The leg to
  the north-east corner takes 1.70 ns of its 1.8 ns allowance and the south-west corner's
  link to column 3 leaves 0.07 ns.
- Hold is repaired to 0.4 ns on the global-route estimate (0.6 ns in the tile), and most
  units end below that at the fast corner. The least margins of passing layouts are in the
  raw-frame pipeline (+0.071 ns) and the corner register (+0.124 ns). In the corner register
  one delay cell fills the setup room behind the 9.2 ns arrival of the far legs, which leaves
  its setup at +0.031 ns.
- The 75% utilization target is met by the requirement's count of network MACs, which
  includes the padding taps of the convolution. The II 32 schedule does not execute those
  taps, and its MAC-enabled lanes fill 73.6% of the slots (`top_refnet_ii32` prints both).
- A multi-worker CP-SAT run does not repeat bit for bit, so `make schedules` checks that a
  fresh II 48 or II 64 solve reaches the committed egress time and reproduces the reference,
  not that it equals the committed image. The II 32 template solve repeats exactly.
- The full upset campaigns switch assertions off for a short window after each datapath
  upset, because a link-register upset trips the switch's hold assertion, and
  `top_reset_sync_upset` does so for two cycles after each chain upset.
- In the full campaigns a corrupted frame is accepted only for a datapath upset of a unit
  that feeds that output and holds the frame's data in that cycle, but the array's window
  spans every frame in flight, because which register holds which frame depends on the
  schedule. A single upset of the raw store's read register or the readout data register
  can change one packet word with an ECC trailer of 00 (a datapath upset of the frame being
  read, which the requirement allows). In `trig_upset_full` a double error in a raw-store
  row of no live frame is not checked, because no such row is read before it is written
  again.
- `scripts/flop_list.py` classes a flop by its unit, so a few control flops inside
  datapath units are drawn as datapath and a corrupted frame after their upset is accepted
  (for example the front end's `word_valid_r` and `word_idx_r`, the table modules' scrub
  and host-read control, the self-test's `check_valid_r` and the corner registers' valid
  bits).
- Single flops that stay single are listed with their reasons in the verification plan
  (I2C input synchronizer and filter history, the register file's write codeword and read
  byte, the upset monitor's delayed mismatch). The campaigns upset them only between host
  transfers, and no test upsets them during one. The read-back memory select of a command
  read (`resp_wgt_r` in the tile, `wgt_r` in the array) is a single datapath flop, so an
  upset there decodes one read-back with the wrong decoder.
- Tile codeword register: it is a single copy ahead of the decoders. An upset there is
  counted as a corrected error and can arm a rewrite of the value the SRAM already holds.
  One during the first read after a rewrite can declare a stuck bit, and one that meets a
  latent single error in the same word makes that step uncorrectable, so the frames in
  flight are flagged.
- Maintenance: a tile arms a correction one cycle before the period's sync, so a correction
  found in the last cycles before a reserved step waits one more period. The sequencer
  repeats a slot for any command at the array input, even one a tile would refuse. A tile
  gives up a slot when a command reaches its input in the slot's SRAM cycle, and a command
  already on the port defers the slot by one cycle, which is then not repeated. A tile that
  loses a slot to an execution read (only when its step counter is out of lockstep, or when
  a start reaches it in the cycle of a deferred slot) does not report it and can miss one
  address for that pass.
- Tile memory: while a stuck bit is blocked, a rewrite of a second stuck bit is not
  watched, so the second one is rewritten each time it is found until the pass ends. When
  both words of a step have a single error, only the schedule error is recorded from that
  read; the weight error is found by a later read.
- The gain and golden tables keep one pending scrub. A scrub that is still waiting when the
  next one comes due would be merged with it, and one word would miss that pass. Frame reads
  take at most four cycles of every II and host reads are single, so a table cannot stay busy
  for 256 cycles; this is reasoned, not tested.
- Soft reset stops the tiles in mid-period and masks the one lockstep report this causes;
  a real lockstep error in that same cycle is not counted.
- Trigger variant: the largest egress offset at II 16 runs on a held case of eight
  activations per frame (`trig_ii16_late_derand_full`), because no full network is mapped
  at that offset; its trigger latency of 137 cycles is what the specification gives for that
  offset and is above the 96 cycles of the requirement, which the reference network meets.
  The scorer relies on frames at least 16 cycles apart, checked by an assertion only. The
  core and the trigger variant snapshot the high byte of a 16-bit counter by slightly
  different rules, both specified.
- No top-level test fills all 32 raw-store slots, so the model's timing of a frame that finds
  no free slot is checked by the model's own self-check and the raw-pipe unit test only.
- The gain and golden table words are latches. Their simulation model takes the word when
  the gate closes, so the transparent phase is not simulated, and latch hold is not part of
  `make synth`.
- Formal: the proofs run at II 8 only, with the tile SRAMs free, the zeroing walk held off
  in the array harness, and upsets in triplicated registers and sync copies only (the
  verification plan lists what is left out). The formal builds define `RP_FORMAL_SMALL_MEM`,
  which gives 16-word tile memories (two banks of 8 steps) to keep the zeroing walk short. No
  formal task checks the refusal of a `BANK` write outside `CONFIG`; the `cfg` unit test
  does.
- `top_drain_stop` reads the DRAIN and STOPPING states by backdoor, because one I2C read
  lasts longer than either state. `top_mem_response_upset` does not observe which of its
  upset cycles hit a response in flight.
- Gate level covers one clean traffic test per variant. Resets, upsets, store errors,
  overflow and self-test are simulated on the RTL only, and there is no timing simulation.
  Icarus 13 writes an output argument of a task to the wrong element of an array indexed by
  an automatic variable after a delay, so the gate benches do not use the I2C master's
  `read_regs`.
- The self-test's golden word counter (`word_rd_r`, `word_idx_r`) is a pair of single flops,
  so an upset there can spoil the rest of that golden frame, which the self-test then
  reports as a signature mismatch. Golden word 0 is read in the cycle after the command is
  accepted and waits in the word register (`word_r`), a datapath register without ECC, for
  up to II cycles until the golden slot. An upset there gives a false fail, never a false
  pass of a corrupted frame. No upset campaign runs a self-test, so neither upset is
  simulated. An error that reaches the table's word 0 after that read is left to the next
  scrub (`top_selftest_golden_ecc`, `trig_selftest_golden_ecc`).
- Golden word k and gain word k are read in different cycles, so no top-level test has two
  table corrections in one cycle. The rule that they count once in `ECC_CORRECTED` is
  tested in the `selftest` unit test only. No test drops a self-test after golden word 0
  was read with an error, whose correction the specification still counts.
- The C model's table bookkeeping (`rp_model_table_plant`, `_read` and `_errors`) takes an
  out-of-range table or word as a clean word without an error, so a bench slip there would
  not fail a test. The benches only pass words 0 to 3.
- The top-level tests read `SELFTEST_STATUS` and `SIGNATURE_SEEN` over I2C at least II
  cycles after the golden frame, so the cycle in which the result appears there is not
  checked at the top level.
- The egress keeps the tag and flags of the leaving frame in single flops, treated as data
  like the uplink header, so an upset there changes only the frame being sent.
- `a_read_ahead` and `a_no_read_ahead` in the tile control compare one step function
  applied a cycle apart, so they cannot catch a fault in the rules themselves; the rules are
  checked against the independent model of the `tile_mem` testbench.
- The raw-frame pipe asserts that the front end never sends a raw word without a word 0
  before it; its unit test sends such stray words with assertions off, to check that they
  are not written.
- The flags that cancel a read held in the tile's codeword register are set only when two
  commands reach a tile two cycles apart. The register file keeps commands at least six
  cycles apart, so only the `tile_mem` testbench sets them.
- `tile_compute_fourstate` simulates the netlist that yosys elaborates from the unit, not the
  source, because Icarus 13 does not take the unit's constant arrays. Where that netlist
  handles x differently from the source (a case statement becomes a mux tree), the bench
  sees the netlist's behaviour.
- Ten testbenches have more than 600 lines that are neither blank nor comments
  (`tb_tile_compute`, `tb_tile_mem`, `tb_fe_seq`, `tb_encoder`, `tb_selftest`, `tb_i2c`,
  `tb_cfg`, `tb_trigger`, `tb_raw_pipe`, `tb_array`), and the registered read
  answer of the register owners repeats the same few lines in six units. The four table
  accessors of the testbench backdoor repeat one case over the generated words. None of
  these was refactored, because the units were laid out on this RTL and the benches pass as
  they are.
