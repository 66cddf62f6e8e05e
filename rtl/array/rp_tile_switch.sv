// Static-network crossbar of a tile with its link and compute input registers.
module rp_tile_switch
  import rp_pkg::*;
  import rp_sched_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic  [ROUTE_W-1:0] i_route_n,
    input  logic  [ROUTE_W-1:0] i_route_e,
    input  logic  [ROUTE_W-1:0] i_route_s,
    input  logic  [ROUTE_W-1:0] i_route_w,
    input  logic  [ROUTE_W-1:0] i_route_c,
    input  logic  [   DIRS-1:0] i_link_valid,
    input  link_t [   DIRS-1:0] i_link_data,
    input  link_t               i_cout,
    output link_t [   DIRS-1:0] o_in,
    output link_t               o_cin,
    output logic  [   DIRS-1:0] o_link_valid,
    output link_t [   DIRS-1:0] o_link_data
);

  // CROSSBAR
  function automatic logic route_driven(input logic [ROUTE_W-1:0] route);
    return (route >= ROUTE_W'(SRC_N)) && (route <= ROUTE_W'(SRC_C));
  endfunction

  function automatic link_t route_pick(input logic [ROUTE_W-1:0] route, input link_t [DIRS-1:0] in,
                                       input link_t cout);
    link_t data;
    unique case (route)
      ROUTE_W'(SRC_N): data = in[DIR_N];
      ROUTE_W'(SRC_E): data = in[DIR_E];
      ROUTE_W'(SRC_S): data = in[DIR_S];
      ROUTE_W'(SRC_W): data = in[DIR_W];
      ROUTE_W'(SRC_C): data = cout;
      default: data = '0;
    endcase
    return data;
  endfunction

  logic  [DIRS-1:0][ROUTE_W-1:0] route_out;
  logic                          cin_valid;
  link_t                         cin_data;

  assign route_out[DIR_N] = i_route_n;
  assign route_out[DIR_E] = i_route_e;
  assign route_out[DIR_S] = i_route_s;
  assign route_out[DIR_W] = i_route_w;

  for (genvar d = 0; d < DIRS; d++) begin : g_out
    assign o_link_valid[d] = route_driven(route_out[d]);
    assign o_link_data[d]  = route_pick(route_out[d], o_in, i_cout);
  end

  assign cin_valid = route_driven(i_route_c);
  assign cin_data  = route_pick(i_route_c, o_in, i_cout);

  // INPUT REGISTERS
  // The gates are also opened in reset to let the synchronous clear reach the flops.
  for (genvar d = 0; d < DIRS; d++) begin : g_in
    logic  in_gclk;
    link_t in_r;

    rp_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (i_link_valid[d] | ~i_rst_n),
        .i_test_en(1'b0),
        .o_gclk   (in_gclk)
    );

    always_ff @(posedge in_gclk) begin
      if (!i_rst_n) begin
        in_r <= '0;
      end else begin
        in_r <= i_link_data[d];
      end
    end

    assign o_in[d] = in_r;
  end

  // COMPUTE INPUT REGISTER
  logic  cin_gclk;
  link_t cin_r;

  rp_clk_gate u_cin_gate (
      .i_clk    (i_clk),
      .i_en     (cin_valid | ~i_rst_n),
      .i_test_en(1'b0),
      .o_gclk   (cin_gclk)
  );

  always_ff @(posedge cin_gclk) begin
    if (!i_rst_n) begin
      cin_r <= '0;
    end else begin
      cin_r <= cin_data;
    end
  end

  assign o_cin = cin_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar d = 0; d < DIRS; d++) begin : g_sva
    a_in_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_valid[d] |=> o_in[d] == $past(
        i_link_data[d]
    ));

    a_in_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_valid[d] |=> $stable(o_in[d]));

    a_out_idle_zero :
    assert property (@(posedge i_clk) !o_link_valid[d] |-> o_link_data[d] == '0);
  end

  a_cin_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cin_valid |=> o_cin == $past(cin_data));

  a_cin_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cin_valid |=> $stable(o_cin));

  a_route_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_route_n, i_route_e, i_route_s, i_route_w, i_route_c}
  ));
`endif

endmodule
