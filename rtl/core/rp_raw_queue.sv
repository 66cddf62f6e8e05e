// Triplicated FIFO of raw-store slot entries, with a clear that empties it in one cycle.
module rp_raw_queue #(
    parameter int DEPTH   = 16,
    parameter int WIDTH   = 6,
    parameter int PTR_W   = $clog2(DEPTH),
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_push_data,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_head,
    output logic               o_empty,
    output logic               o_full,
    output logic [COUNT_W-1:0] o_count,
    output logic [  PTR_W-1:0] o_wr_idx,
    output logic [  PTR_W-1:0] o_rd_idx,
    output logic               o_tmr_mismatch
);

  typedef struct packed {
    logic [PTR_W-1:0]   wr;
    logic [PTR_W-1:0]   rd;
    logic [COUNT_W-1:0] count;
  } ptr_t;

  // verilator lint_off PINCONNECTEMPTY
  // Only the voted value of the triplicated registers is used.

  if ((1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("rp_raw_queue: DEPTH must be a power of two");
  end

  // POINTERS
  ptr_t ptr;
  ptr_t ptr_nxt;
  logic ptr_mismatch;
  logic push;
  logic pop;

  // A pop of an empty queue or a push into a full one is ignored, even with a pop beside it.
  assign pop  = i_pop & ~o_empty;
  assign push = i_push & ~o_full;

  always_comb begin
    ptr_nxt = ptr;
    if (push) ptr_nxt.wr = ptr.wr + 1'b1;
    if (pop) ptr_nxt.rd = ptr.rd + 1'b1;
    ptr_nxt.count = ptr.count + COUNT_W'(push) - COUNT_W'(pop);
    if (i_clear) ptr_nxt = '0;
  end

  rp_tmr_reg #(
      .WIDTH($bits(ptr_t))
  ) u_ptr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (ptr_nxt),
      .o_q       (ptr),
      .o_copy    (),
      .o_mismatch(ptr_mismatch)
  );

  // ENTRIES
  logic [DEPTH-1:0][WIDTH-1:0] entry;
  logic [DEPTH-1:0]            entry_mismatch;

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    rp_tmr_reg #(
        .WIDTH(WIDTH)
    ) u_entry (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (push && (ptr.wr == PTR_W'(e))),
        .i_d       (i_push_data),
        .o_q       (entry[e]),
        .o_copy    (),
        .o_mismatch(entry_mismatch[e])
    );
  end

  // verilator lint_on PINCONNECTEMPTY

  assign o_head         = entry[ptr.rd];
  assign o_empty        = (ptr.count == '0);
  assign o_full         = (ptr.count == COUNT_W'(DEPTH));
  assign o_count        = ptr.count;
  assign o_wr_idx       = ptr.wr;
  assign o_rd_idx       = ptr.rd;
  assign o_tmr_mismatch = ptr_mismatch | (|entry_mismatch);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_push |-> !o_full);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_pop |-> !o_empty);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      ptr.count <= COUNT_W'(DEPTH));

  a_count_matches_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      PTR_W'(ptr.wr - ptr.rd) == PTR_W'(ptr.count));
`endif

endmodule
