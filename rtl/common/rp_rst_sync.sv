// Reset synchronizer of three two-flop chains, released by their majority.
module rp_rst_sync (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  localparam int CHAINS = 3;

  logic [CHAINS-1:0] chain_q;

  // CHAINS
  // One process per chain, each kept, because synthesis merges identical flops. A chain hit
  // by an upset refills from the constant within two cycles, so the chains are not refreshed
  // from the vote.
  for (genvar k = 0; k < CHAINS; k++) begin : g_chain
    (* keep, async_reg *)logic meta_r;
    (* keep, async_reg *)logic sync_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        meta_r <= 1'b0;
        sync_r <= 1'b0;
      end else begin
        meta_r <= 1'b1;
        sync_r <= meta_r;
      end
    end

    assign chain_q[k] = sync_r;
  end

  // VOTE
  // No copy mismatch is reported, because a chain whose first flop resolves one edge later
  // than the others would be counted as an upset after every reset.
  assign o_rst_n = (chain_q[0] & chain_q[1]) | (chain_q[1] & chain_q[2]) |
      (chain_q[0] & chain_q[2]);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_reset_at_next_edge :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rst_n);

  a_release_after_two_edges :
  assert property (@(posedge i_clk) i_rst_n ##1 i_rst_n |=> o_rst_n);

  a_release_only_from_input :
  assert property (@(posedge i_clk) !i_rst_n ##1 1'b1 |=> !o_rst_n);
`endif

endmodule
