// Register stage of a group of input links at an array corner.
module rp_edge_reg
  import rp_pkg::link_t;
#(
    parameter int LINKS = 4
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_soft_reset,
    input  logic  [LINKS-1:0] i_link_valid,
    input  link_t [LINKS-1:0] i_link_data,
    output logic  [LINKS-1:0] o_link_valid,
    output link_t [LINKS-1:0] o_link_data
);

  // LINK REGISTERS
  // The data is loaded in every cycle and not reset, as the front end's link register, because
  // the tile input register takes it only with valid. The soft reset gates the valid here, as
  // the front end gates its link register, so that the front end's far valid leaves its gain
  // stage register with no path from its own soft-reset input.
  logic  [LINKS-1:0] valid_r;
  link_t [LINKS-1:0] data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= i_link_valid & ~{LINKS{i_soft_reset}};
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= i_link_data;
  end

  assign o_link_valid = valid_r;
  assign o_link_data  = data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar l = 0; l < LINKS; l++) begin : g_sva
    a_valid_one_cycle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> o_link_valid[l] == $past(
        i_link_valid[l] & ~i_soft_reset
    ));

    a_data_with_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_valid[l] |=> o_link_data[l] == $past(
        i_link_data[l]
    ));
  end
`endif

endmodule
