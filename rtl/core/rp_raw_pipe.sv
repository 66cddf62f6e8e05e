// Raw-frame pipeline: slot store, decision records, derandomizer, trigger output and readout.
module rp_raw_pipe
  import rp_pkg::*;
  import rp_reg_pkg::*;
#(
    parameter int SLOTS = 32,
    parameter int RECORDS = 16,
    parameter int DERAND_DEPTH = 16,
    parameter int RO_W = 16
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_soft_reset,
    input  logic                                  i_raw_valid,
    input  logic         [              FE_W-1:0] i_raw_word,
    input  logic         [                   1:0] i_raw_idx,
    input  logic                                  i_dec_valid,
    input  logic                                  i_dec_trigger,
    input  logic                                  i_dec_pass,
    input  logic         [             ACT_W-1:0] i_dec_score,
    input  tag_t                                  i_dec_tag,
    input  frame_flags_t                          i_dec_flags,
    input  logic                                  i_dec_bank,
    output logic                                  o_trig_valid,
    output logic                                  o_trig_bit,
    output tag_t                                  o_trig_tag,
    output logic         [             ACT_W-1:0] o_trig_score,
    output logic         [$bits(frame_flags_t):0] o_trig_flags,   // overflow above the frame flags
    output logic         [              RO_W-1:0] o_ro_data,
    output logic                                  o_ro_valid,
    input  logic                                  i_ro_ready,
    output logic                                  o_ro_first,
    output logic                                  o_ro_last,
    input  logic                                  i_reg_rd,
    input  reg_addr_t                             i_reg_addr,
    output reg_data_t                             o_reg_rdata,   // cycle after i_reg_addr
    output logic                                  o_reg_rhit,    // cycle after i_reg_addr
    output logic                                  o_tmr_mismatch
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int ROW_IDX_W = 2;
  localparam int ROW_ADDR_W = SLOT_W + ROW_IDX_W;
  localparam int RECORD_W = SLOT_W + 1;
  localparam int DERAND_PTR_W = $clog2(DERAND_DEPTH);
  localparam int DERAND_COUNT_W = $clog2(DERAND_DEPTH + 1);
  localparam int HDR_DATA_W = TAG_W + 3;  // bank, tag, tag gap, ECC alarm
  localparam int HDR_ECC_W = ecc_width(HDR_DATA_W);
  localparam int HDR_CODE_W = HDR_DATA_W + HDR_ECC_W;
  localparam int RAW_ECC_W = ecc_width(FE_W);
  localparam int VAR_COUNTERS = 5;
  localparam int CNT_TRIGGERS = 0;
  localparam int CNT_PASSED = 1;
  localparam int CNT_OVERFLOW = 2;
  localparam int CNT_RAW_CORRECTED = 3;
  localparam int CNT_RAW_UNCORRECTED = 4;
  localparam int STATUS_BUSY = 5;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNTER_W-1:0] count_t;

  typedef struct packed {
    logic  stored;
    slot_t slot;
  } record_t;

  typedef struct packed {
    logic  open;    // words 1 to 3 of this frame are still to come
    logic  stored;
    slot_t slot;
  } wr_state_t;

  // verilator lint_off PINCONNECTEMPTY
  // Only the voted value of the triplicated registers is used.

  // FREE SLOTS
  logic  [SLOTS-1:0] free;
  logic  [SLOTS-1:0] free_nxt;
  logic              free_mismatch;
  logic              free_any;
  slot_t             alloc_slot;

  always_comb begin
    alloc_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (free[s]) alloc_slot = slot_t'(s);
    end
  end

  assign free_any = |free;

  rp_tmr_reg #(
      .WIDTH      (SLOTS),
      .RESET_VALUE('1)
  ) u_free (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (free_nxt),
      .o_q       (free),
      .o_copy    (),
      .o_mismatch(free_mismatch)
  );

  // WRITE SIDE
  // Word 0 of a frame takes the lowest free slot and leaves a record. Words 1 to 3 follow it.
  wr_state_t wr;
  wr_state_t wr_nxt;
  logic      wr_mismatch;
  logic      raw_live;
  logic      word0;
  logic      wr_en;
  slot_t     wr_slot;

  assign raw_live = i_raw_valid & ~i_soft_reset;
  assign word0    = raw_live & (i_raw_idx == '0);
  assign wr_slot  = word0 ? alloc_slot : wr.slot;
  assign wr_en    = word0 ? free_any : (raw_live & wr.open & wr.stored);

  always_comb begin
    wr_nxt = wr;
    if (word0) begin
      wr_nxt.open   = 1'b1;
      wr_nxt.stored = free_any;
      wr_nxt.slot   = alloc_slot;
    end else if (raw_live && i_raw_idx == 2'd3) begin
      wr_nxt.open = 1'b0;
    end
    if (i_soft_reset) wr_nxt = '0;
  end

  rp_tmr_reg #(
      .WIDTH($bits(wr_state_t))
  ) u_wr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (wr_nxt),
      .o_q       (wr),
      .o_copy    (),
      .o_mismatch(wr_mismatch)
  );

  // WRITE STAGE
  // A raw word is encoded on arrival and written into the store in the next cycle, from the
  // registers below, because an input that reached the macro pins directly would need hold
  // delay that its setup budget cannot carry. The check bits are registered with the word,
  // so an upset of the data register is corrected on read.
  typedef struct packed {
    logic                  en;
    logic [ROW_ADDR_W-1:0] addr;
  } store_wr_t;

  store_wr_t                  store_wr;
  logic                       store_wr_mismatch;
  logic      [ RAW_ECC_W-1:0] raw_check;
  logic      [      FE_W-1:0] store_data_r;
  logic      [ RAW_ECC_W-1:0] store_check_r;

  rp_secded_enc #(
      .DATA_W(FE_W)
  ) u_raw_enc (
      .i_data (i_raw_word),
      .o_check(raw_check)
  );

  rp_tmr_reg #(
      .WIDTH($bits(store_wr_t))
  ) u_store_wr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       ({wr_en, wr_slot, i_raw_idx}),
      .o_q       (store_wr),
      .o_copy    (),
      .o_mismatch(store_wr_mismatch)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_data_r  <= '0;
      store_check_r <= '0;
    end else begin
      store_data_r  <= i_raw_word;
      store_check_r <= raw_check;
    end
  end

  // RECORDS
  record_t record_head;
  logic    record_empty;
  logic    record_mismatch;
  logic    front_end;

  assign front_end = i_dec_valid & ~i_dec_flags.selftest & ~i_soft_reset;

  rp_raw_queue #(
      .DEPTH(RECORDS),
      .WIDTH(RECORD_W)
  ) u_records (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_soft_reset),
      .i_push        (word0),
      .i_push_data   ({free_any, alloc_slot}),
      .i_pop         (front_end),
      .o_head        (record_head),
      .o_empty       (record_empty),
      .o_full        (),
      .o_count       (),
      .o_wr_idx      (),
      .o_rd_idx      (),
      .o_tmr_mismatch(record_mismatch)
  );

  // DECISION
  // A decision with no record left can only follow an upset. It is shown as an overflow, so
  // it is never lost silently.
  logic stored;
  logic derand_full;
  logic queue;
  logic overflow;
  logic dec_free;

  assign stored   = front_end & ~record_empty & record_head.stored;
  assign queue    = stored & i_dec_trigger & ~derand_full;
  assign overflow = front_end & ~queue & (~stored | i_dec_trigger);
  assign dec_free = stored & ~queue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_trig_valid <= 1'b0;
      o_trig_bit   <= 1'b0;
      o_trig_tag   <= '0;
      o_trig_score <= '0;
      o_trig_flags <= '0;
    end else begin
      o_trig_valid <= i_dec_valid & ~i_soft_reset;
      o_trig_bit   <= i_dec_trigger;
      o_trig_tag   <= i_dec_tag;
      o_trig_score <= i_dec_score;
      o_trig_flags <= {overflow, i_dec_flags};
    end
  end

  // DERANDOMIZER
  // Slots are triplicated. The header bits of a queued frame are data and carry check bits.
  slot_t                                      head_slot;
  logic                                       derand_empty;
  logic  [DERAND_COUNT_W-1:0]                 derand_count;
  logic  [  DERAND_PTR_W-1:0]                 derand_wr_idx;
  logic  [  DERAND_PTR_W-1:0]                 derand_rd_idx;
  logic                                       derand_mismatch;
  logic                                       pop;
  logic  [    HDR_DATA_W-1:0]                 hdr_data;
  logic  [     HDR_ECC_W-1:0]                 hdr_check;
  logic  [  DERAND_DEPTH-1:0][HDR_CODE_W-1:0] hdr_r;

  rp_raw_queue #(
      .DEPTH(DERAND_DEPTH),
      .WIDTH(SLOT_W)
  ) u_derand (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_soft_reset),
      .i_push        (queue),
      .i_push_data   (record_head.slot),
      .i_pop         (pop),
      .o_head        (head_slot),
      .o_empty       (derand_empty),
      .o_full        (derand_full),
      .o_count       (derand_count),
      .o_wr_idx      (derand_wr_idx),
      .o_rd_idx      (derand_rd_idx),
      .o_tmr_mismatch(derand_mismatch)
  );

  assign hdr_data = {i_dec_bank, i_dec_tag, i_dec_flags.tag_gap, i_dec_flags.ecc};

  rp_secded_enc #(
      .DATA_W(HDR_DATA_W)
  ) u_hdr_enc (
      .i_data (hdr_data),
      .o_check(hdr_check)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_r <= '0;
    end else if (queue) begin
      hdr_r[derand_wr_idx] <= {hdr_check, hdr_data};
    end
  end

  // HEADER WORD
  logic [HDR_CODE_W-1:0] head_code;
  logic [HDR_DATA_W-1:0] head_data;
  logic                  head_single;
  logic                  head_double;
  logic [      RO_W-1:0] head_word;
  logic                  head_bank;
  tag_t                  head_tag;
  logic                  head_gap;
  logic                  head_ecc;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HDR_CODE_W-1:0] head_fix;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_code = hdr_r[derand_rd_idx];

  rp_secded_dec #(
      .DATA_W(HDR_DATA_W)
  ) u_hdr_dec (
      .i_data    (head_code[HDR_DATA_W-1:0]),
      .i_check   (head_code[HDR_CODE_W-1:HDR_DATA_W]),
      .o_data    (head_data),
      .o_single  (head_single),
      .o_double  (head_double),
      .o_fix_mask(head_fix)
  );

  // A queued frame is front-end, valid and stored, so only the tag gap and ECC flags can be set.
  always_comb begin
    {head_bank, head_tag, head_gap, head_ecc} = head_data;
    head_word = '0;
    head_word[RO_W-1:RO_W-TAG_W] = head_tag;
    head_word[READOUT_HEADER_BANK] = head_bank;
    head_word[2] = head_gap;
    head_word[1] = head_ecc;
  end

  // STORE
  logic                  rd_en;
  logic [ROW_ADDR_W-1:0] rd_addr;
  logic [      FE_W-1:0] rd_data;
  logic                  rd_single;
  logic                  rd_double;

  rp_raw_store #(
      .SLOTS(SLOTS)
  ) u_store (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_en    (store_wr.en),
      .i_wr_addr  (store_wr.addr),
      .i_wr_data  (store_data_r),
      .i_wr_check (store_check_r),
      .i_rd_en    (rd_en),
      .i_rd_addr  (rd_addr),
      .o_rd_data  (rd_data),
      .o_rd_single(rd_single),
      .o_rd_double(rd_double)
  );

  // READOUT
  logic  done;
  slot_t done_slot;
  logic  done_single;
  logic  done_double;
  logic  ro_busy;
  logic  ro_mismatch;

  rp_raw_readout #(
      .SLOTS(SLOTS),
      .RO_W (RO_W)
  ) u_readout (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_soft_reset  (i_soft_reset),
      .i_head_valid  (~derand_empty),
      .i_head_slot   (head_slot),
      .i_head_word   (head_word),
      .i_head_single (head_single),
      .i_head_double (head_double),
      .o_pop         (pop),
      .i_port_busy   (store_wr.en),
      .o_rd_en       (rd_en),
      .o_rd_addr     (rd_addr),
      .i_rd_data     (rd_data),
      .i_rd_single   (rd_single),
      .i_rd_double   (rd_double),
      .o_done        (done),
      .o_done_slot   (done_slot),
      .o_done_single (done_single),
      .o_done_double (done_double),
      .o_ro_data     (o_ro_data),
      .o_ro_valid    (o_ro_valid),
      .i_ro_ready    (i_ro_ready),
      .o_ro_first    (o_ro_first),
      .o_ro_last     (o_ro_last),
      .o_busy        (ro_busy),
      .o_tmr_mismatch(ro_mismatch)
  );

  // FREE SLOT UPDATE
  always_comb begin
    free_nxt = free;
    if (word0 && free_any) free_nxt[alloc_slot] = 1'b0;
    if (dec_free) free_nxt[record_head.slot] = 1'b1;
    if (done) free_nxt[done_slot] = 1'b1;
    if (i_soft_reset) free_nxt = '1;
  end

  // COUNTERS
  logic   [VAR_COUNTERS-1:0]                 event_in;
  count_t [VAR_COUNTERS-1:0]                 count;
  logic   [VAR_COUNTERS-1:0]                 count_mismatch;
  logic   [VAR_COUNTERS-1:0][REG_DATA_W-1:0] high_r;

  always_comb begin
    event_in                      = '0;
    event_in[CNT_TRIGGERS]        = i_dec_valid & i_dec_trigger & ~i_soft_reset;
    event_in[CNT_PASSED]          = i_dec_valid & i_dec_pass & ~i_soft_reset;
    event_in[CNT_OVERFLOW]        = overflow;
    event_in[CNT_RAW_CORRECTED]   = done & done_single;
    event_in[CNT_RAW_UNCORRECTED] = done & done_double;
  end

  for (genvar k = 0; k < VAR_COUNTERS; k++) begin : g_cnt
    logic count_en;

    assign count_en = event_in[k] & (count[k] != '1);

    rp_tmr_reg #(
        .WIDTH(COUNTER_W)
    ) u_count (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (count_en),
        .i_d       (count[k] + 1'b1),
        .o_q       (count[k]),
        .o_copy    (),
        .o_mismatch(count_mismatch[k])
    );
  end

  // verilator lint_on PINCONNECTEMPTY

  assign o_tmr_mismatch = free_mismatch | wr_mismatch | store_wr_mismatch | record_mismatch |
      derand_mismatch | ro_mismatch | (|count_mismatch);

  // REGISTER READ
  // A read of a counter's low byte keeps its high byte, which the read of the high byte returns.
  // The answer for i_reg_addr is registered in the edge that keeps the high byte, so the
  // register file takes it one cycle later. Read data and hit are single flops, loaded every
  // cycle, so an upset changes at most one answer.
  localparam int CNT_IDX_W = $clog2(VAR_COUNTERS);
  localparam reg_addr_t CNT_END = ADDR_CNT_TRIGGERS + REG_ADDR_W'(2 * VAR_COUNTERS);

  logic                 in_counters;
  logic [CNT_IDX_W-1:0] read_cnt;
  logic [  CNT_IDX_W:0] cnt_offset;
  reg_data_t            rdata;
  logic                 rhit;
  reg_data_t            rdata_r;
  logic                 rhit_r;

  assign in_counters = (i_reg_addr >= ADDR_CNT_TRIGGERS) && (i_reg_addr < CNT_END);
  assign cnt_offset  = (CNT_IDX_W + 1)'(i_reg_addr - ADDR_CNT_TRIGGERS);
  assign read_cnt    = cnt_offset[CNT_IDX_W:1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_r <= '0;
    end else if (i_reg_rd && in_counters && !cnt_offset[0]) begin
      high_r[read_cnt] <= count[read_cnt][COUNTER_W-1:REG_DATA_W];
    end
  end

  always_comb begin
    rhit  = 1'b1;
    rdata = '0;
    if (i_reg_addr == ADDR_RAW_STATUS) begin
      rdata              = REG_DATA_W'(derand_count);
      rdata[STATUS_BUSY] = ro_busy;
    end else if (in_counters) begin
      rdata = cnt_offset[0] ? high_r[read_cnt] : count[read_cnt][REG_DATA_W-1:0];
    end else begin
      rhit = 1'b0;
    end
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

  assign o_reg_rdata = rdata_r;
  assign o_reg_rhit  = rhit_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_record_for_every_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      front_end |-> !record_empty);

  a_word0_opens_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset || o_tmr_mismatch)
      raw_live && i_raw_idx != '0 |-> wr.open);

  a_alloc_is_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      word0 && free_any |-> free[alloc_slot]);

  a_decision_frees_used_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset || o_tmr_mismatch)
      dec_free |-> !free[record_head.slot]);

  a_readout_frees_used_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset || o_tmr_mismatch)
      done |-> !free[done_slot]);

  a_freed_slots_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
      dec_free && done |-> record_head.slot != done_slot);

  a_store_write_follows_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      wr_en |=> store_wr.en && store_wr.addr == $past({wr_slot, i_raw_idx}) &&
          store_data_r == $past(i_raw_word));

  a_store_write_has_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      store_wr.en |-> $past(wr_en));

  a_store_write_to_taken_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      store_wr.en |-> !free[store_wr.addr[ROW_ADDR_W-1:ROW_IDX_W]]);

  a_store_read_of_taken_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      rd_en |-> !free[rd_addr[ROW_ADDR_W-1:ROW_IDX_W]]);

  a_store_write_and_read_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(store_wr.en && rd_en));

  a_trigger_bit_front_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_trig_valid && o_trig_bit |-> !o_trig_flags[0] && !o_trig_flags[3]);
`endif

endmodule
