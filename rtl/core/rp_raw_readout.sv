// Readout of queued raw frames as 42-word packets on a valid/ready port, with row prefetch.
module rp_raw_readout
  import rp_pkg::*;
#(
    parameter int SLOTS = 32,
    parameter int SLOT_W = $clog2(SLOTS),
    parameter int ROW_ADDR_W = SLOT_W + 2,
    parameter int RO_W = 16
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_soft_reset,
    input  logic                  i_head_valid,
    input  logic [    SLOT_W-1:0] i_head_slot,
    input  logic [      RO_W-1:0] i_head_word,
    input  logic                  i_head_single,
    input  logic                  i_head_double,
    output logic                  o_pop,
    input  logic                  i_port_busy,
    output logic                  o_rd_en,
    output logic [ROW_ADDR_W-1:0] o_rd_addr,
    input  logic [      FE_W-1:0] i_rd_data,
    input  logic                  i_rd_single,
    input  logic                  i_rd_double,
    output logic                  o_done,
    output logic [    SLOT_W-1:0] o_done_slot,
    output logic                  o_done_single,
    output logic                  o_done_double,
    output logic [      RO_W-1:0] o_ro_data,
    output logic                  o_ro_valid,
    input  logic                  i_ro_ready,
    output logic                  o_ro_first,
    output logic                  o_ro_last,
    output logic                  o_busy,
    output logic                  o_tmr_mismatch
);

  localparam int ROWS_PER_SLOT = FE_WORDS;
  localparam int ROW_IDX_W = $clog2(ROWS_PER_SLOT);
  localparam int WORDS_PER_ROW = FE_W / RO_W;
  localparam int POS_W = $clog2(WORDS_PER_ROW);
  localparam int SHIFT_W = FE_W - RO_W;
  localparam int TRAILER_PAD = RO_W - 2;

  typedef enum logic [1:0] {
    RO_IDLE    = 2'd0,
    RO_DATA    = 2'd1,
    RO_TRAILER = 2'd2
  } ro_state_e;

  // CONTROL STATE
  typedef struct packed {
    ro_state_e            state;
    logic [SLOT_W-1:0]    slot;
    logic [ROW_IDX_W-1:0] row;           // row being sent
    logic [POS_W-1:0]     pos;           // word of that row
    logic [ROW_IDX_W:0]   fetch_row;     // next row to read for this packet
    logic                 held_pending;  // row read last cycle, syndrome in this one
    logic                 held_ready;    // row in the macro output with its syndrome
    logic                 held_next;     // that row is row 0 of the derandomizer head
    logic                 single_seen;
    logic                 double_seen;
    logic                 out_valid;
    logic                 out_first;
    logic                 out_last;
  } ctrl_t;

  ctrl_t ctrl;
  ctrl_t ctrl_nxt;
  logic  ctrl_mismatch;

  // verilator lint_off PINCONNECTEMPTY
  // Only the voted value is used.
  rp_tmr_reg #(
      .WIDTH($bits(ctrl_t))
  ) u_ctrl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (ctrl_nxt),
      .o_q       (ctrl),
      .o_copy    (),
      .o_mismatch(ctrl_mismatch)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_tmr_mismatch = ctrl_mismatch;

  // NEXT WORD
  logic [SHIFT_W-1:0] shift_r;
  logic [SHIFT_W-1:0] shift_nxt;
  logic [   RO_W-1:0] data_r;
  logic [   RO_W-1:0] data_nxt;
  logic               can_load;
  logic               start;
  logic               consume;
  logic               load;
  logic               row_end;
  logic               last_row;

  assign can_load = ~ctrl.out_valid | i_ro_ready;
  assign row_end = (ctrl.pos == POS_W'(WORDS_PER_ROW - 1));
  assign last_row = (ctrl.row == ROW_IDX_W'(ROWS_PER_SLOT - 1));
  assign start    = can_load & (ctrl.state == RO_IDLE) & i_head_valid & ctrl.held_ready &
      ctrl.held_next;
  assign consume  = can_load & (ctrl.state == RO_DATA) & (ctrl.pos == '0) & ctrl.held_ready &
      ~ctrl.held_next;

  always_comb begin
    load = 1'b0;
    case (ctrl.state)
      RO_IDLE:    load = start;
      RO_DATA:    load = can_load & ((ctrl.pos != '0) | consume);
      RO_TRAILER: load = can_load;
      default:    load = 1'b0;
    endcase
  end

  always_comb begin
    data_nxt  = data_r;
    shift_nxt = shift_r;
    if (start) begin
      data_nxt = i_head_word;
    end else if (consume) begin
      data_nxt  = i_rd_data[RO_W-1:0];
      shift_nxt = i_rd_data[FE_W-1:RO_W];
    end else if (load && ctrl.state == RO_DATA) begin
      data_nxt  = shift_r[RO_W-1:0];
      shift_nxt = {RO_W'(0), shift_r[SHIFT_W-1:RO_W]};
    end else if (load) begin
      data_nxt = {TRAILER_PAD'(0), ctrl.double_seen, ctrl.single_seen};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_r  <= '0;
      shift_r <= '0;
    end else begin
      data_r  <= data_nxt;
      shift_r <= shift_nxt;
    end
  end

  // ROW FETCH
  // Reads take the port only in cycles without a raw write. The held row is either the next
  // row of the packet being sent or row 0 of the next packet, read ahead so that a packet
  // never waits for the store once its header has left. A read waits until the held row has
  // been taken, and it is not gated by the soft reset, so that no input of the pipe reaches
  // the macro pins. A read in a soft reset cycle is dropped with the held row.
  logic held_free;
  logic want_current;
  logic want_head;

  assign held_free = ~ctrl.held_pending & ~ctrl.held_ready;
  assign want_current = (ctrl.state != RO_IDLE) & ~ctrl.fetch_row[ROW_IDX_W];
  assign want_head    = i_head_valid & ~ctrl.held_next &
      ((ctrl.state == RO_IDLE) | ctrl.fetch_row[ROW_IDX_W]);
  assign o_rd_en = held_free & ~i_port_busy & (want_current | want_head);
  assign o_rd_addr    = want_current ? {ctrl.slot, ctrl.fetch_row[ROW_IDX_W-1:0]} :
      {i_head_slot, ROW_IDX_W'(0)};

  // CONTROL UPDATE
  always_comb begin
    ctrl_nxt = ctrl;

    // held row
    ctrl_nxt.held_pending = o_rd_en;
    ctrl_nxt.held_ready = ctrl.held_pending | (ctrl.held_ready & ~consume);
    if (o_rd_en) begin
      if (want_current) ctrl_nxt.fetch_row = ctrl.fetch_row + 1'b1;
      else ctrl_nxt.held_next = 1'b1;
    end

    // output register
    if (load) begin
      ctrl_nxt.out_valid = 1'b1;
      ctrl_nxt.out_first = start;
      ctrl_nxt.out_last  = (ctrl.state == RO_TRAILER);
    end else if (i_ro_ready) begin
      ctrl_nxt.out_valid = 1'b0;
      ctrl_nxt.out_first = 1'b0;
      ctrl_nxt.out_last  = 1'b0;
    end

    // packet position
    if (start) begin
      ctrl_nxt.state       = RO_DATA;
      ctrl_nxt.slot        = i_head_slot;
      ctrl_nxt.row         = '0;
      ctrl_nxt.pos         = '0;
      ctrl_nxt.fetch_row   = (ROW_IDX_W + 1)'(1);
      ctrl_nxt.held_next   = 1'b0;
      ctrl_nxt.single_seen = i_head_single;
      ctrl_nxt.double_seen = i_head_double;
    end else if (load && ctrl.state == RO_DATA) begin
      ctrl_nxt.pos = row_end ? '0 : ctrl.pos + 1'b1;
      if (row_end) begin
        ctrl_nxt.row = ctrl.row + 1'b1;
        if (last_row) ctrl_nxt.state = RO_TRAILER;
      end
      if (consume) begin
        ctrl_nxt.single_seen = ctrl.single_seen | i_rd_single;
        ctrl_nxt.double_seen = ctrl.double_seen | i_rd_double;
      end
    end else if (load) begin
      ctrl_nxt.state = RO_IDLE;
    end

    // A soft reset cuts the packet at once, with no further word.
    if (i_soft_reset) begin
      ctrl_nxt = '0;
    end
  end

  // OUTPUTS
  assign o_pop         = start & ~i_soft_reset;
  assign o_done        = load & (ctrl.state == RO_TRAILER) & ~i_soft_reset;
  assign o_done_slot   = ctrl.slot;
  assign o_done_single = ctrl.single_seen;
  assign o_done_double = ctrl.double_seen;
  assign o_ro_data     = data_r;
  assign o_ro_valid    = ctrl.out_valid;
  assign o_ro_first    = ctrl.out_first;
  assign o_ro_last     = ctrl.out_last;
  assign o_busy        = (ctrl.state != RO_IDLE) | ctrl.out_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset || o_tmr_mismatch)
      o_ro_valid && !i_ro_ready |=> o_ro_valid && $stable(
      {o_ro_data, o_ro_first, o_ro_last}
  ));

  a_first_and_last_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ro_first && o_ro_last));

  a_row_read_before_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      ctrl.state == RO_DATA && ctrl.pos == '0 && ctrl.held_ready |-> !ctrl.held_next);

  a_no_read_over_held_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      o_rd_en |-> !ctrl.held_pending && !ctrl.held_ready);

  a_no_read_beside_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rd_en && i_port_busy));

  a_rows_read_before_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      o_done |-> ctrl.fetch_row[ROW_IDX_W]);

  a_rows_fetched_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      consume |-> ctrl.fetch_row > {1'b0, ctrl.row});

  a_packet_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset || o_tmr_mismatch)
      start |=> (ctrl.state != RO_IDLE) [* (ROWS_PER_SLOT * WORDS_PER_ROW + 1)]);
`endif

endmodule
