module tb_tile_switch;

  import rp_pkg::*;

  localparam int RANDOM_CYCLES = 4000;
  localparam int OUTPUTS = DIRS + 1;  // N, E, S, W and compute
  localparam int SOURCES = 5;  // N, E, S, W input registers and compute output

  logic                     clk;
  logic                     rst_n;
  logic  [OUTPUTS-1:0][2:0] route;
  logic  [   DIRS-1:0]      link_valid;
  link_t [   DIRS-1:0]      link_data;
  link_t                    cout;
  link_t [   DIRS-1:0]      in_reg;
  link_t                    cin;
  logic  [   DIRS-1:0]      out_valid;
  link_t [   DIRS-1:0]      out_data;

  rp_tile_switch u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_route_n   (route[DIR_N]),
      .i_route_e   (route[DIR_E]),
      .i_route_s   (route[DIR_S]),
      .i_route_w   (route[DIR_W]),
      .i_route_c   (route[DIRS]),
      .i_link_valid(link_valid),
      .i_link_data (link_data),
      .i_cout      (cout),
      .o_in        (in_reg),
      .o_cin       (cin),
      .o_link_valid(out_valid),
      .o_link_data (out_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE MODEL
  // Route codes 1 to 4 name the N, E, S, W input registers, 5 the compute output register,
  // and 0, 6, 7 drive nothing.
  link_t [DIRS-1:0] model_in;
  link_t            model_cin;
  int               errors;
  int               pair_hits      [OUTPUTS] [SOURCES];
  int               code_hits      [      8];
  int               multicast_hits;
  int               hold_hits;
  int               cin_loads;

  function automatic logic model_driven(input logic [2:0] code);
    return code >= 3'd1 && code <= 3'd5;
  endfunction

  function automatic link_t model_source(input logic [2:0] code);
    if (code >= 3'd1 && code <= 3'd4) return model_in[code-1];
    if (code == 3'd5) return cout;
    return '0;
  endfunction

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      errors++;
      if (errors <= 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // One cycle: drive after the falling edge, check the crossbar, then the registers.
  task automatic step(input logic [OUTPUTS-1:0][2:0] route_in, input logic [DIRS-1:0] valid_in,
                      input link_t [DIRS-1:0] data_in, input link_t cout_in);
    int sources_used[SOURCES];
    route      = route_in;
    link_valid = valid_in;
    link_data  = data_in;
    cout       = cout_in;
    #1;

    foreach (sources_used[s]) sources_used[s] = 0;
    for (int o = 0; o < OUTPUTS; o++) begin
      code_hits[route_in[o]]++;
      if (model_driven(route_in[o])) begin
        pair_hits[o][route_in[o]-1]++;
        sources_used[route_in[o]-1]++;
      end
    end
    foreach (sources_used[s]) if (sources_used[s] > 1) multicast_hits++;

    for (int d = 0; d < DIRS; d++) begin
      check(out_valid[d] == model_driven(route_in[d]), $sformatf(
            "output %0d valid %0b, expected %0b (route %0d)",
            d,
            out_valid[d],
            model_driven(
                route_in[d]
            ),
            route_in[d]
            ));
      if (model_driven(route_in[d])) begin
        check(out_data[d] == model_source(route_in[d]), $sformatf(
              "output %0d data %h, expected %h (route %0d)",
              d,
              out_data[d],
              model_source(
                  route_in[d]
              ),
              route_in[d]
              ));
      end
    end

    @(posedge clk);
    if (model_driven(route_in[DIRS])) begin
      model_cin = model_source(route_in[DIRS]);
      cin_loads++;
    end
    for (int d = 0; d < DIRS; d++) begin
      if (valid_in[d]) model_in[d] = data_in[d];
      else if (data_in[d] != model_in[d]) hold_hits++;
    end
    #1;

    for (int d = 0; d < DIRS; d++) begin
      check(in_reg[d] == model_in[d], $sformatf(
            "input register %0d is %h, expected %h", d, in_reg[d], model_in[d]));
    end
    check(cin == model_cin, $sformatf("compute input register is %h, expected %h", cin, model_cin));
    @(negedge clk);
  endtask

  function automatic link_t [DIRS-1:0] random_links();
    link_t [DIRS-1:0] data;
    for (int d = 0; d < DIRS; d++) data[d] = link_t'($urandom());
    return data;
  endfunction

  // STIMULUS
  initial begin
    logic [OUTPUTS-1:0][2:0] route_in;

    errors         = 0;
    multicast_hits = 0;
    hold_hits      = 0;
    cin_loads      = 0;
    foreach (pair_hits[o, s]) pair_hits[o][s] = 0;
    foreach (code_hits[c]) code_hits[c] = 0;
    void'($urandom(32'd20240));

    rst_n      = 1'b0;
    route      = '0;
    link_valid = '0;
    link_data  = '0;
    cout       = '0;
    repeat (3) @(negedge clk);
    rst_n     = 1'b1;
    model_in  = '0;
    model_cin = '0;
    check(in_reg == '0 && cin == '0, "registers not cleared by reset");

    // Load distinct words, then route every source to every output in turn
    step('0, 4'hf, {16'h4444, 16'h3333, 16'h2222, 16'h1111}, 16'h5555);
    for (int src = 1; src <= SOURCES; src++) begin
      for (int o = 0; o < OUTPUTS; o++) begin
        route_in    = '0;
        route_in[o] = 3'(src);
        step(route_in, '0, random_links(), link_t'($urandom()));
      end
    end

    // One source to all five outputs
    for (int src = 1; src <= SOURCES; src++) begin
      step({OUTPUTS{3'(src)}}, '0, random_links(), link_t'($urandom()));
    end

    // Reserved codes drive nothing and the compute input register holds
    for (int code = 6; code <= 7; code++) begin
      step({OUTPUTS{3'(code)}}, '0, random_links(), link_t'($urandom()));
    end

    // Random traffic
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      for (int o = 0; o < OUTPUTS; o++) route_in[o] = 3'($urandom_range(7));
      step(route_in, 4'($urandom()), random_links(), link_t'($urandom()));
    end

    // Reset in the middle of traffic clears every register
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    check(in_reg == '0 && cin == '0, "registers not cleared by a second reset");
    @(negedge clk);
    rst_n     = 1'b1;
    model_in  = '0;
    model_cin = '0;
    step('0, '0, random_links(), '0);

    // COVERAGE
    foreach (pair_hits[o, s]) begin
      check(pair_hits[o][s] > 0, $sformatf("source %0d never reached output %0d", s + 1, o));
    end
    foreach (code_hits[c]) check(code_hits[c] > 0, $sformatf("route code %0d never used", c));
    check(multicast_hits > 100, "too few multicast cycles");
    check(hold_hits > 100, "too few hold cycles");
    check(cin_loads > 100, "too few compute input loads");

    if (errors == 0) begin
      $display("PASS tb_tile_switch: %0d cycles, %0d multicast, %0d holds, %0d compute loads",
               RANDOM_CYCLES, multicast_hits, hold_hits, cin_loads);
      $finish;
    end else begin
      $display("FAIL tb_tile_switch: %0d errors", errors);
      $fatal(1, "tb_tile_switch failed");
    end
  end

  initial begin
    #1ms;
    $display("FAIL tb_tile_switch: timeout");
    $fatal(1, "timeout");
  end

endmodule
