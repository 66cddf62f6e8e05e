module tb_rst_sync (
    input  logic i_clk,
    output logic o_done,
    output int   o_checks,
    output int   o_failures
);

  localparam int CHAINS = 3;
  localparam int FLOPS = 2 * CHAINS;  // flop 2k is meta_r and 2k+1 sync_r of chain k
  localparam int RUN_CYCLES = 4;  // cycles checked after each upset

  logic rst_n_pin = 1'b0;
  logic rst_n;
  int   checks = 0;
  int   failures = 0;
  logic done = 1'b0;

  assign o_done = done;
  assign o_checks = checks;
  assign o_failures = failures;

  rp_rst_sync u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n_pin),
      .o_rst_n(rst_n)
  );

  function automatic void check(bit ok, string label);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 20) $display("MISMATCH rst_sync %s: o_rst_n %b", label, rst_n);
    end
  endfunction

  // A force expression may not name an automatic variable, so the value is staged here
  logic forced_value;

  task automatic force_flop(int flop, logic value);
    forced_value = value;
    case (flop)
      0: force u_dut.g_chain[0].meta_r = forced_value;
      1: force u_dut.g_chain[0].sync_r = forced_value;
      2: force u_dut.g_chain[1].meta_r = forced_value;
      3: force u_dut.g_chain[1].sync_r = forced_value;
      4: force u_dut.g_chain[2].meta_r = forced_value;
      default: force u_dut.g_chain[2].sync_r = forced_value;
    endcase
  endtask

  task automatic release_flop(int flop);
    case (flop)
      0: release u_dut.g_chain[0].meta_r;
      1: release u_dut.g_chain[0].sync_r;
      2: release u_dut.g_chain[1].meta_r;
      3: release u_dut.g_chain[1].sync_r;
      4: release u_dut.g_chain[2].meta_r;
      default: release u_dut.g_chain[2].sync_r;
    endcase
  endtask

  function automatic logic [FLOPS-1:0] flops();
    return {
      u_dut.g_chain[2].sync_r,
      u_dut.g_chain[2].meta_r,
      u_dut.g_chain[1].sync_r,
      u_dut.g_chain[1].meta_r,
      u_dut.g_chain[0].sync_r,
      u_dut.g_chain[0].meta_r
    };
  endfunction

  // Inverted in the middle of a cycle, held until the next edge as a campaign upset is
  task automatic upset(int flop);
    logic [FLOPS-1:0] value;
    @(negedge i_clk);
    value = flops();
    force_flop(flop, ~value[flop]);
    #1;
    release_flop(flop);
  endtask

  // Releases the pin before edge 1 and expects the block out of reset after edge 2. An
  // upset flop, if any, is hit in cycle UPSET_CYCLE of the release.
  task automatic release_reset(int flop, int upset_cycle, string label);
    logic [FLOPS-1:0] value;
    @(negedge i_clk);
    rst_n_pin = 1'b1;
    for (int edge_count = 1; edge_count <= 2 + RUN_CYCLES; edge_count++) begin
      if (flop >= 0 && edge_count == upset_cycle + 1) begin
        value = flops();
        force_flop(flop, ~value[flop]);
        #1;
        release_flop(flop);
      end
      @(negedge i_clk);
      check(rst_n === (edge_count >= 2), $sformatf(
            "%s, after edge %0d of the release", label, edge_count));
    end
    check(flops() === '1, {label, ", every chain released"});
  endtask

  task automatic assert_reset(string label);
    @(negedge i_clk);
    rst_n_pin = 1'b0;
    @(negedge i_clk);
    check(rst_n === 1'b0, {label, ", one edge after the pin"});
    check(flops() === '0, {label, ", every chain cleared"});
  endtask

  initial begin
    // RESET AND RELEASE
    repeat (3) @(negedge i_clk);
    check(rst_n === 1'b0, "held in reset");
    check(flops() === '0, "every chain cleared in reset");
    release_reset(-1, 0, "clean release");
    assert_reset("clean assertion");
    repeat (2) @(negedge i_clk);
    release_reset(-1, 0, "second release");

    // SINGLE UPSETS WHILE RUNNING
    for (int flop = 0; flop < FLOPS; flop++) begin
      upset(flop);
      for (int c = 0; c < RUN_CYCLES; c++) begin
        @(negedge i_clk);
        check(rst_n === 1'b1, $sformatf("running, flop %0d upset, cycle %0d", flop, c));
      end
      check(flops() === '1, $sformatf("running, flop %0d back two cycles after its upset", flop));
    end

    // SINGLE UPSETS IN RESET AND DURING THE RELEASE
    for (int flop = 0; flop < FLOPS; flop++) begin
      assert_reset($sformatf("assertion before flop %0d", flop));
      upset(flop);
      @(negedge i_clk);
      check(rst_n === 1'b0, $sformatf("in reset, flop %0d upset", flop));
      for (int c = 0; c < 2; c++) begin
        assert_reset($sformatf("assertion before flop %0d in release cycle %0d", flop, c));
        release_reset(flop, c, $sformatf("flop %0d upset in release cycle %0d", flop, c));
      end
    end

    // TWO CHAINS
    // Two low chains outvote the third. The copies are set back before the edge, because
    // the assertions of the synchronizer do not hold under a double upset.
    for (int k = 0; k < CHAINS; k++) begin
      int first = 2 * k + 1;
      int second = 2 * ((k + 1) % CHAINS) + 1;
      @(negedge i_clk);
      force_flop(first, 1'b0);
      #1;
      check(rst_n === 1'b1, $sformatf("chain %0d low alone", k));
      force_flop(second, 1'b0);
      #1;
      check(rst_n === 1'b0, $sformatf("chains %0d and %0d low", k, (k + 1) % CHAINS));
      force_flop(first, 1'b1);
      force_flop(second, 1'b1);
      #1;
      release_flop(first);
      release_flop(second);
    end

    assert_reset("final assertion");
    done = 1'b1;
  end

endmodule
