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
     rp_sync (reset)
     rp_core
       rp_i2c_target
       rp_regfile
       rp_fe_port
       rp_selftest       (golden table, signature)
       rp_sequencer
       rp_cfg_store      (rp_tmr_reg per register)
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
     - input register; strobe classified (accept, missing, off-phase, in-frame)
     - phase 0 of the period; token written
   * - 2
     - gain word decoded (SECDED)
     - start and period sync copies leave the sequencer
   * - 3
     - gain multiply, round, saturate
     - sync copies in the tile input registers; read of step 0 issued
   * - 4
     - edge link register, drives the tile inputs
     - SRAM data out, SECDED decode
   * - 5
     - word 0 in the edge input registers
     - step 0 executes (``START_LAT`` = 5)

Step ``s`` executes at phase ``s + 4`` of the sequencer (modulo II, in the next sequencer
period once ``s + 4`` reaches II).

Tile pipeline
-------------

A step's read is issued two cycles before it executes. In the issue cycle the SRAM takes the
address, in the next cycle the SRAM data is decoded and the corrected word is registered
(decode stage), and in the execution cycle ``E`` the registered control fields drive the
crossbar and the lanes. The control fields of the decode register and the
uncorrectable-error flag are triplicated, and the weights and requant coefficients are
single. The multiply stage registers the products at the end of ``E``, the accumulate stage
updates the lane accumulators or the captures at the end of ``E+1``, and the requantizer
registers its product at the end of ``E`` and writes its result into the output buffer at
the end of ``E+1``. The control that travels with the accumulate and requant stages is
triplicated.

The read address of step ``s`` wraps at II by compare. In the slot of step II-1 the SRAMs
are free for maintenance and the decode register loads an idle word.

The maintenance logic does not act on the decoder outputs directly. A check stage registers,
one cycle after the decode, the location of a single error, its correct value and whether the
word was read at all. The pending correction, rewrite watch and stuck-bit block are updated
from it. This keeps the SRAM access and the SECDED decode alone in their cycle, which the
slow corner needs because the macro's clock-to-output is about half the period there.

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
     -
   * - ``X+2``
     -
     - slot: rewrite if armed, else scrub read; a pending correction is armed if ``arm``
   * - ``X+4``
     - armed report in the sequencer
     - check stage of the scrub read

A running slot is formed at phase II-1, so it reaches the tile at phase 1 of the next
period, which is the issue cycle of step II-1. The armed report is back four cycles after
the slot is formed, well before the next slot, because the address travels with the slot
and not with the period sync, which leaves before the reserved step it follows. A correction recorded after a slot waits for the next slot to be armed, and a
slot that forms while a tile is armed arms nothing, so every rewrite slot is followed by a
slot in which every tile scrubs. A memory command that reaches a tile in a slot takes the
port, and the sequencer sees it at the array input in the cycle the slot leaves, so that
slot is repeated too.

The stopped counter is cleared while the tiles run and during zeroing, so the first stopped
slot comes 32 cycles after the stop. A slot due in a start cycle is dropped, so no
maintenance access follows the start sync into the tiles, and a scrub read issued in the
cycle before step 0 is read is finished by the pipeline like any other read.

Three flops that a single upset could turn into a lost or false alarm are triplicated: the
uncorrectable-error flag of the decode register (``u_exec_ue``), the array alarm register
(``u_alarm``) and the rewrite value, which travels in the check stage.

Compute block
^^^^^^^^^^^^^

``rp_tile_compute`` works on the step in execution with two registered stages behind the
decode register. In ``E`` the lanes pick their operands and multiply, the requantizer picks its
source and multiplies it by ``rq_mult``, and the partner and capture-send operations act. In
``E+1`` the products are accumulated and the requant product is shifted, rounded and saturated.
A capture send lands in the output buffer at the end of ``E`` and a requant byte at the end of
``E+1``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Logic
     - Written at the end of the stage
   * - ``E``
     - operand select and eight 9x6 multiplies, requant source select (8 lanes, 2 captures)
       and a 24x13 multiply, partner load or partner add, capture send
     - lane products (14 bits each), requant product (37 bits) with ``rq_shift`` and
       ``rq_relu``, partner register, capture on a partner add, buffer word on a send
   * - ``E+1``
     - lane accumulate or the 16-bit group sums added into the captures, guard and sticky
       shift, clamp, round half to even, ReLU or signed saturation
     - lane accumulators or captures, one output buffer byte

The control that acts after ``E`` travels in two ``rp_tmr_reg`` instances: ``u_acc_ctrl``
holds the accumulate enable, group and clear, and ``u_rq_ctrl`` holds the requant valid bit and
``rq_dst``. Their mismatch flags are OR-ed into ``o_tmr_mismatch``. Fields that act in ``E`` are
used straight from the decode register of the tile memory, which is triplicated already. The
datapath is single: products, lane accumulators, captures, partner, requant product and
coefficients, and the output buffer.

We made these choices for area:

* One bank of eight 24-bit lane accumulators behind one clock gate. The second bank, the serial
  reducer and its bank read mux are gone.
* The group sum is 16 bits wide, which is exact for four 14-bit products. It is sign-extended
  into the 24-bit capture adder, which the partner add shares through a mux. The group
  accumulate has priority, so a partner add in the same cycle is lost.
* The requant product register keeps the full 37 bits of ``RQ_PROD_W``. We do not clamp it
  before the register, because an exact clamp depends on ``rq_shift`` and would lengthen the
  multiply stage, which has no margin left.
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
This path has one 4:1 mux more than the old path from the compute output register, and it has
not been timed yet.

Lockstep
^^^^^^^^

The sequencer sends three copies each of the start, stop and period syncs. Every tile
registers the copies once (equal depth for all tiles) and votes them. A period sync marks
the cycle in which the tile must issue the read of step 0. A running tile whose counter
would issue another step reloads to 0 and reports a lockstep error; a counter that wraps
without a sync is reported too. A start sync sets the tile running and issues the read of
step 0; a stop sync clears it at the same boundary, so the last period completes.

Reference-network scheduler
---------------------------

The reference network is mapped by an exact modulo scheduler written with CP-SAT
(``dv/mapper/rp_sched.py``). The spatial shape is fixed and the solver decides the timing
and every routing choice that the shape leaves open.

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
* The egress time is at most 70 and its step at most II - 3.

Objective
^^^^^^^^^

The egress time is minimised under a deterministic time limit and a fixed seed. A run with
several workers still does not repeat bit for bit, so the committed images record the worker
count and ``make schedules`` compares the egress time and the simulated latents of a fresh
solve, not the file.

Results
^^^^^^^

.. list-table::
   :header-rows: 1

   * - II
     - Egress time
     - Latency
     - Utilization (network MACs)
     - Solve, 3 workers
   * - 64
     - 49
     - 59 cycles
     - 39.1%
     - optimal for the model, about 420 s
   * - 48
     - 50
     - 60 cycles
     - 52.1%
     - optimal for the model, 264 s
   * - 32
     - none found
     -
     - 78.1% if it mapped
     - UNKNOWN

At II 32 every full solve stopped with status UNKNOWN after 600 to 1,200 s, with best bounds
of 49 to 68 against the egress bound of 70. This proves neither a mapping nor its absence.
A relaxation that leaves out the partner exchange and the egress, with the ring ends bounded
by what an egress at 70 allows, was feasible only with the first ring ending on its bound, so
the tail has no room left. With per-link input delays of up to 16 steps the same relaxation
was feasible, but the full model with those delays was again UNKNOWN. A second attempt fixed
the rings and delays of relaxation solutions and solved the partner exchange and egress
alone. Every such tail was infeasible within seconds, and rings chosen to suit the tail made
the convolution and ring part infeasible. A split relaxation without link delays stopped
UNKNOWN with a lower bound of 68 on the egress time, two steps under the bound. The binding resources are the ring registers of the corner tiles (0,3) and
(3,0), which must pass the next frame's input words on in the step they arrive, and tile
(3,3), whose N, W and compute input registers the ring takes whole while it also needs nine
taps and the requant wait in the same period.

The output buffer and group accumulation were built before the scheduler existed, from the
first build's analysis that frames cannot overlap in the first tile, so the scheduler has no
result for that tile. Neither the per-link input delay nor the row 0 egress is built,
because no run shows that either closes the gap.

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
   * - ``o_rd_en``, ``o_rd_step``
     - out
     - ``logic``, ``step_t``
     - execution read issued this cycle and its step (never II-1)
   * - ``o_maint``
     - out
     - ``maint_t``
     - voted maintenance sync, acting in this cycle
   * - ``o_running``
     - out
     - ``logic``
     - the tile runs or a start is pending; memory commands are refused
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
   * - ``i_rd_en``, ``i_rd_step``, ``i_maint``, ``i_running``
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
       two-cycle path in the constraints, because the array is stopped while it is used)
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
     - response to a command addressed to this tile, a fixed number of cycles after it;
       ``o_mem_code`` is the raw codeword of a command read in its one response cycle and
       zero otherwise, so ``rp_array`` can OR the tiles onto one register and correct it
       there
   * - ``o_maint_armed``
     - out
     - ``tmr_bit_t``
     - the three copies of the armed flag of the pending correction
   * - ``o_scrub_ce``, ``o_scrub_ue``, ``o_tmr_mismatch``
     - out
     - ``logic``
     - event pulses

The memory controller measures 0.0586 mm2 in ``make synth-tile`` against a target of
0.035 mm2, and the maintenance sync copies take 0.0026 mm2 of ``rp_tile_ctrl``. What the
controller must hold already exceeds the target:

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
     - ``[ROWS+COLS-1:0]``
     - W inputs of column 0 (index = row), then N inputs of row 0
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
     - OR of the tile responses
   * - ``o_alarm``
     - out
     - ``logic``
     - registered OR of ``o_exec_ue`` (triplicated): high in ``E+1`` for a step executed in
       ``E``
   * - ``o_exec_ce``, ``o_scrub_ce``, ``o_scrub_ue``, ``o_lockstep_err``,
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
   * - ``i_state``
     - in
     - ``seq_state_e``
     - voted sequencer state
   * - ``i_expect``
     - in
     - ``logic``
     - cycle 1 of an expected frame in ``RUN`` (phase 0)
   * - ``o_accept``, ``o_tag``, ``o_tag_gap``
     - out
     -
     - cycle 1: the strobe is accepted (``ARMED``, or expected in ``RUN``)
   * - ``o_missing``, ``o_offphase``, ``o_inframe``, ``o_dropped``
     - out
     - ``logic``
     - cycle 1 events; ``o_inframe`` and ``o_offphase`` also raise ``o_dropped``
   * - ``o_edge_valid``, ``o_edge_data``
     - out
     - ``logic [7:0]``, ``link_t [7:0]``
     - edge links, word ``k`` in cycle ``4+k``
   * - ``o_raw_valid``, ``o_raw_word``, ``o_raw_idx``
     - out
     -
     - input register of accepted frames, word ``k`` in cycle ``1+k``
   * - ``i_gain_we``, ``i_gain_idx``, ``i_gain_wdata``
     - in
     -
     - write of one 144-bit table word (encoded inside)
   * - ``o_gain_ce``, ``o_gain_ue``, ``o_tmr_mismatch``
     - out
     - ``logic``
     - event pulses

The table is ``gain_code_r[0:3]``, 153-bit codewords ``{check, data}``.

``rp_sequencer``
^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - voted configuration
   * - ``i_accept``, ``i_tag``, ``i_tag_gap``, ``i_missing``, ``i_offphase``,
       ``i_inframe``
     - in
     -
     - from the front end, cycle 1
   * - ``i_alarm``
     - in
     - ``logic``
     - array alarm; sets the ECC flag of every valid token at the end of the cycle
   * - ``i_mem_req``
     - in
     - ``tmr_bit_t``
     - request bits of the memory command copies at the array input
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
     - phase 0 in ``RUN``
   * - ``o_sync_start``, ``o_sync_stop``, ``o_sync_period``
     - out
     - ``tmr_bit_t``
     - registered copies, high in cycle 2 of the period
   * - ``o_sync_maint``
     - out
     - ``maint_t [2:0]``
     - registered copies of the maintenance sync; ``INIT`` ends with the last zeroing slot
   * - ``o_eg_cap``
     - out
     - ``logic [1:0]``
     - execution cycle of egress step ``EGRESS_STEP`` (bit 0) and ``EGRESS_STEP+1``
       (bit 1), every period while the tiles run
   * - ``o_tok_rd``, ``o_token``
     - out
     - ``logic``, ``token_t``
     - ``ALARM_LAT`` cycles after ``o_eg_cap[1]``: the token of the frame just captured,
       read and freed
   * - ``o_mem_allow``
     - out
     - ``logic``
     - state is ``CONFIG``
   * - ``o_tmr_mismatch``
     - out
     - ``logic``
     - event pulse

``rp_egress``
^^^^^^^^^^^^^

Registers the four egress links on ``o_eg_cap[0]`` and ``o_eg_cap[1]`` and, on
``o_tok_rd`` with a valid token, presents one ``latent_frame_t`` for one cycle
(``o_frame_valid``, ``o_frame``). Latents of an invalid frame are zero.

``rp_uplink_fmt``
^^^^^^^^^^^^^^^^^

Takes ``latent_frame_t`` and sends the header in the next cycle and the four latent words
in the four cycles after it.

``rp_cfg_store`` and ``rp_upset_mon``
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``rp_cfg_store`` holds ``CTRL``, ``II``, ``EGRESS_PERIODS`` and ``EGRESS_STEP`` in
``rp_tmr_reg`` instances ``u_ctrl``, ``u_ii``, ``u_egress_periods`` and
``u_egress_step``, with a byte write port (``i_wr``, ``i_addr``, ``i_wdata``, ``i_state``)
that refuses datapath writes outside ``CONFIG`` and out-of-range values
(``o_refused``), a read port (``i_addr``, ``o_rdata``), the voted ``o_cfg`` and
``o_tmr_mismatch``.

``rp_upset_mon`` keeps the eight 16-bit saturating counters of the register map in
triplicated registers, from event pulses, and the sticky alarm.
