// Golden-frame store and the self-test that checks the latent signature of the golden frame.
module rp_selftest
  import rp_pkg::*;
  import rp_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_reset,
    input logic i_start,
    input seq_state_e i_state,
    input logic i_expect,
    input logic [1:0][SIGNATURE_W-1:0] i_signature,
    output logic o_take,  // the next frame slot goes to the golden frame
    output logic [FE_W-1:0] o_word,  // word k in the cycle after the golden slot or word k-1
    input logic i_frame_valid,
    input logic i_frame_selftest,
    input logic i_frame_bank,
    input logic [LATENTS-1:0][ACT_W-1:0] i_frame_latent,
    input logic i_host_we,
    input logic i_host_rd,
    input logic [1:0] i_host_idx,
    input logic [FE_W-1:0] i_host_wdata,
    output logic o_host_rdone,
    output logic [FE_W-1:0] o_host_rdata,
    output logic o_ce,
    output logic o_ue,
    output logic o_refused,  // cycle after a refused i_start
    output logic o_pass,  // cycle after the result
    output logic o_fail,  // cycle after the result
    input reg_addr_t i_addr,
    output reg_data_t o_rdata,  // cycle after i_addr
    output logic o_rhit,  // cycle after i_addr
    output logic o_tmr_mismatch
);

  localparam int WORD_IDX_W = 2;
  localparam int SIGNATURE_BYTES = LATENTS;
  localparam int SIGNATURE_IDX_W = $clog2(SIGNATURE_W);

  typedef logic [SIGNATURE_W-1:0] signature_t;
  typedef logic [LATENTS-1:0][ACT_W-1:0] latent_t;

  // CRC TABLES
  function automatic signature_t crc_of(input latent_t data, input signature_t init);
    signature_t value = init;
    for (int b = 0; b < SIGNATURE_BYTES; b++) begin
      for (int i = ACT_W - 1; i >= 0; i--) begin
        if (value[SIGNATURE_W-1] ^ data[b][i]) begin
          value = {value[SIGNATURE_W-2:0], 1'b0} ^ SIGNATURE_CRC_POLY;
        end else begin
          value = {value[SIGNATURE_W-2:0], 1'b0};
        end
      end
    end
    return value;
  endfunction

  function automatic latent_t crc_mask(input logic [SIGNATURE_IDX_W-1:0] k);
    latent_t mask = '0;
    for (int b = 0; b < SIGNATURE_BYTES; b++) begin
      for (int i = 0; i < ACT_W; i++) begin
        latent_t unit = '0;
        signature_t value;
        unit[b][i] = 1'b1;
        value = crc_of(unit, '0);
        mask[b][i] = value[k];
      end
    end
    return mask;
  endfunction

  localparam signature_t CRC_OF_ZERO = crc_of('0, SIGNATURE_CRC_INIT);

  typedef struct packed {
    logic pending;
    logic in_flight;
    logic done;
    logic pass;
    logic fail;
    logic golden_ue;
  } test_state_t;

  // GOLDEN TABLE
  // o_word leaves a register. Words 1 to 3 are read a cycle ahead, from the slot on. The slot
  // is found only in its own cycle, so word 0 is read in the first cycle of a pending test and
  // held until the slot. The host cannot write the table in RUN, so the held word stays current.
  logic            slot;
  logic            accept_start;
  logic            word_next;
  logic            word_rd_r;
  logic [     1:0] word_idx_r;
  logic [FE_W-1:0] word_r;
  logic [FE_W-1:0] golden_word;
  logic            golden_ue;
  logic            golden_host_rvalid;

  assign word_next = word_rd_r & (word_idx_r != '0) & (word_idx_r != 2'(FE_WORDS - 1)) &
                     ~i_soft_reset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_rd_r  <= 1'b0;
      word_idx_r <= '0;
    end else begin
      word_rd_r <= accept_start | slot | word_next;
      if (slot) begin
        word_idx_r <= 2'd1;
      end else if (word_next) begin
        word_idx_r <= word_idx_r + 1'b1;
      end else begin
        word_idx_r <= '0;
      end
    end
  end

  rp_cfg_table #(
      .DATA_W(FE_W),
      .WORDS (FE_WORDS),
      .IDX_W (WORD_IDX_W)
  ) u_golden_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_frame_rd   (word_rd_r),
      .i_frame_idx  (word_idx_r),
      .i_host_we    (i_host_we),
      .i_host_rd    (i_host_rd),
      .i_host_idx   (i_host_idx),
      .i_host_wdata (i_host_wdata),
      .o_host_rvalid(golden_host_rvalid),
      .o_data       (golden_word),
      .o_frame_ue   (golden_ue),
      .o_ce         (o_ce),
      .o_ue         (o_ue)
  );

  // Only frame reads load the word, so a scrub or host read leaves it alone.
  always_ff @(posedge i_clk) begin
    if (word_rd_r) word_r <= golden_word;
  end

  assign o_word = word_r;

  // HOST READ AND EVENTS
  logic            host_rdone_r;
  logic [FE_W-1:0] host_rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_rdone_r <= 1'b0;
    end else begin
      host_rdone_r <= golden_host_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (golden_host_rvalid) host_rdata_r <= golden_word;
  end

  assign o_host_rdone = host_rdone_r;
  assign o_host_rdata = host_rdata_r;

  // SIGNATURE STAGE
  // The latents are registered first and the CRC of all 16 bytes is taken in the next cycle.
  // The frame's bank is held with them and picks the signature it is compared with.
  logic        check_valid_r;
  latent_t     check_latent_r;
  logic        check_bank_r;
  signature_t  crc;
  logic        check_frame;

  // verilator lint_off PINCONNECTEMPTY
  // Only the voted value of the triplicated registers is used.
  test_state_t test;
  test_state_t test_nxt;
  logic        test_mismatch;

  assign check_frame = i_frame_valid & i_frame_selftest & test.in_flight & ~i_soft_reset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
    end else begin
      check_valid_r <= check_frame;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_frame) begin
      check_latent_r <= i_frame_latent;
      check_bank_r   <= i_frame_bank;
    end
  end

  // CRC
  // The bit-serial form synthesizes to a chain of 128 steps. The CRC is linear in the latent
  // bits, so each signature bit is taken instead as the XOR of a constant set of them, on top
  // of the CRC of an all-zero frame.
  for (genvar k = 0; k < SIGNATURE_W; k++) begin : g_crc
    localparam latent_t MASK = crc_mask(SIGNATURE_IDX_W'(k));

    assign crc[k] = CRC_OF_ZERO[k] ^ (^(check_latent_r & MASK));
  end

  // TEST STATE
  logic       busy;
  logic       finish;
  logic       match;
  signature_t seen;
  logic       seen_mismatch;

  assign slot         = test.pending & (i_state == SEQ_RUN) & i_expect & ~i_soft_reset;
  assign busy         = test.pending | test.in_flight;
  assign accept_start = i_start & (i_state == SEQ_RUN) & ~busy & ~i_soft_reset;
  assign finish       = check_valid_r & test.in_flight & ~i_soft_reset;
  assign match        = (crc == i_signature[check_bank_r]) & ~test.golden_ue;

  // An uncorrectable word 0 is flagged in the first cycle of pending, after the accept has
  // cleared the flag, and is kept until the result.
  always_comb begin
    test_nxt = test;
    if (golden_ue) test_nxt.golden_ue = 1'b1;
    if (slot) begin
      test_nxt.pending   = 1'b0;
      test_nxt.in_flight = 1'b1;
    end else if (test.pending && (i_state != SEQ_RUN)) begin
      test_nxt.pending = 1'b0;
    end
    if (finish) begin
      test_nxt.in_flight = 1'b0;
      test_nxt.done      = 1'b1;
      test_nxt.pass      = match;
      test_nxt.fail      = ~match;
    end
    if (accept_start) begin
      test_nxt = '0;
      test_nxt.pending = 1'b1;
    end
    if (i_soft_reset) test_nxt = '0;
  end

  rp_tmr_reg #(
      .WIDTH      ($bits(test_state_t)),
      .RESET_VALUE('0)
  ) u_test (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (test_nxt),
      .o_q       (test),
      .o_copy    (),
      .o_mismatch(test_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH      (SIGNATURE_W),
      .RESET_VALUE('0)
  ) u_seen (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (finish),
      .i_d       (crc),
      .o_q       (seen),
      .o_copy    (),
      .o_mismatch(seen_mismatch)
  );

  // EVENT PULSES
  // The refusal and the result leave from a register, so no input reaches them through
  // logic. They are counted one cycle after the command and after SELFTEST_STATUS shows the
  // result.
  typedef struct packed {
    logic refused;
    logic pass;
    logic fail;
  } pulse_t;

  pulse_t pulse;
  pulse_t pulse_nxt;
  logic   pulse_mismatch;

  assign pulse_nxt = '{
          refused: i_start & ~accept_start & ~i_soft_reset,
          pass: finish & match,
          fail: finish & ~match
      };

  rp_tmr_reg #(
      .WIDTH      ($bits(pulse_t)),
      .RESET_VALUE('0)
  ) u_pulse (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (pulse_nxt),
      .o_q       (pulse),
      .o_copy    (),
      .o_mismatch(pulse_mismatch)
  );

  // verilator lint_on PINCONNECTEMPTY

  assign o_take         = test.pending;
  assign o_refused      = pulse.refused;
  assign o_pass         = pulse.pass;
  assign o_fail         = pulse.fail;
  assign o_tmr_mismatch = test_mismatch | seen_mismatch | pulse_mismatch;

  // READ MUX
  // The answer for i_addr is registered, so the register file takes it one cycle later. Read
  // data and hit are single flops, loaded every cycle, so an upset changes at most one answer.
  reg_data_t status;
  reg_data_t rdata;
  logic      rhit;
  reg_data_t rdata_r;
  logic      rhit_r;

  always_comb begin
    status                       = '0;
    status[SELFTEST_STATUS_BUSY] = busy;
    status[SELFTEST_STATUS_DONE] = test.done;
    status[SELFTEST_STATUS_PASS] = test.pass;
    status[SELFTEST_STATUS_FAIL] = test.fail;
  end

  always_comb begin
    rhit  = 1'b1;
    rdata = '0;
    unique case (i_addr)
      ADDR_SELFTEST_STATUS: rdata = status;
      ADDR_SIGNATURE_SEEN_LO: rdata = seen[REG_DATA_W-1:0];
      ADDR_SIGNATURE_SEEN_HI: rdata = seen[SIGNATURE_W-1:REG_DATA_W];
      default: rhit = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
      rhit_r  <= 1'b0;
    end else begin
      rdata_r <= rdata;
      rhit_r  <= rhit;
    end
  end

  assign o_rdata = rdata_r;
  assign o_rhit  = rhit_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slot_outside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot |-> !word_next);

  a_word0_on_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept_start |=> word_rd_r && word_idx_r == '0);

  a_word1_after_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot |=> word_rd_r && word_idx_r == 2'd1);

  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(test.pending && test.in_flight));

  a_compared_bank_of_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_valid_r |-> check_bank_r == $past(
      i_frame_bank
  ));

  a_result_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(test.pass && test.fail));
`endif

endmodule
