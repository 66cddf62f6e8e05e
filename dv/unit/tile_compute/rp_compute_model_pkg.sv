package rp_compute_model_pkg;

  import rp_pkg::*;
  import rp_sched_pkg::*;

  // One step in execution, as seen at the ports
  typedef struct packed {
    sched_ctrl_t ctrl;
    rq_coef_t coef;
    wgt_word_t wgt;
    link_t [DIRS-1:0] in;
    link_t cin;
  } compute_step_t;

  // Quad register pairs, codes of V[] registers (0 N, 1 E, 2 S, 3 W, 4 compute input)
  localparam int QUAD_A[10] = '{0, 0, 0, 0, 1, 1, 1, 2, 2, 3};
  localparam int QUAD_B[10] = '{1, 2, 3, 4, 2, 3, 4, 3, 4, 4};

  function automatic int wrap24(longint value);
    longint v;
    v = value & 64'hFF_FFFF;
    if (v[23]) v = v - 64'sh100_0000;
    return int'(v);
  endfunction

  function automatic longint round_half_even(longint product, int shift);
    longint q, rem, half;
    if (shift == 0) return product;
    q = product >>> shift;
    rem = product - (q <<< shift);
    half = 64'sd1 <<< (shift - 1);
    if (rem > half || (rem == half && q[0])) q = q + 1;
    return q;
  endfunction

  function automatic logic [7:0] requant(int x, int mult, int shift, bit relu);
    longint y;
    y = round_half_even(longint'(x) * longint'(mult), shift);
    if (relu) begin
      if (y < 0) y = 0;
      if (y > 255) y = 255;
    end else begin
      if (y < -128) y = -128;
      if (y > 127) y = 127;
    end
    return y[7:0];
  endfunction

  class compute_model;

    // ARCHITECTURAL STATE
    int bank[2][LANES];
    int capture[GROUPS];
    logic [15:0] partner;
    logic [7:0] rq_result;
    logic [15:0] cout;

    // PIPELINE
    bit mac_pending;
    bit mac_pending_bank;
    bit mac_pending_clear;
    int mac_pending_prod[LANES];
    bit rq_pending;
    logic [7:0] rq_pending_value;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (bank[b, l]) bank[b][l] = 0;
      foreach (capture[g]) capture[g] = 0;
      partner = '0;
      rq_result = '0;
      cout = '0;
      mac_pending = 0;
      rq_pending = 0;
    endfunction

    function automatic logic [7:0] operand_byte(compute_step_t s, int index);
      link_t r;
      if (index > 9) return 8'h00;
      r = (index / 2 == 4) ? s.cin : s.in[index/2];
      return (index % 2 != 0) ? r[15:8] : r[7:0];
    endfunction

    function automatic logic [7:0] lane_operand(compute_step_t s, int lane);
      int sel;
      sel = int'(s.ctrl.mac_sel);
      case (s.ctrl.mac_mode)
        MODE_BCAST: return operand_byte(s, sel);
        MODE_QUAD: begin
          if (sel > 9) return 8'h00;
          case (lane % 4)
            0: return operand_byte(s, 2 * QUAD_A[sel]);
            1: return operand_byte(s, 2 * QUAD_A[sel] + 1);
            2: return operand_byte(s, 2 * QUAD_B[sel]);
            default: return operand_byte(s, 2 * QUAD_B[sel] + 1);
          endcase
        end
        MODE_OCTET: return operand_byte(s, lane);
        default: return 8'h00;
      endcase
    endfunction

    function automatic int rq_source(compute_step_t s);
      int src;
      src = int'(s.ctrl.rq_src);
      if (src < LANES) return bank[s.ctrl.rq_bank][src];
      if (src == 8) return capture[0];
      if (src == 9) return capture[1];
      return 0;
    endfunction

    // Advance over one execution cycle; state afterwards is what the next cycle sees
    function void step(compute_step_t s);
      int next_bank[2][LANES];
      int next_capture[GROUPS];
      logic [15:0] next_partner;
      logic [7:0] next_rq_result;
      logic [15:0] next_cout;
      int partial;

      next_bank = bank;
      next_capture = capture;
      next_partner = partner;
      next_rq_result = rq_result;
      next_cout = cout;

      // accumulate of the previous step
      if (mac_pending)
        for (int l = 0; l < LANES; l++)
        next_bank[mac_pending_bank][l] = mac_pending_clear ? mac_pending_prod[l] :
            wrap24(longint'(bank[mac_pending_bank][l]) + longint'(mac_pending_prod[l]));

      // requant result of the previous step
      if (rq_pending) next_rq_result = rq_pending_value;

      // reducer
      partial = wrap24(longint'({s.cin[7:0], partner}));
      case (s.ctrl.red_op)
        RED_LOAD:
        for (int g = 0; g < GROUPS; g++)
        next_capture[g] = bank[s.ctrl.red_bank][4*g+int'(s.ctrl.red_lane)];
        RED_ADD:
        for (int g = 0; g < GROUPS; g++)
        next_capture[g] = wrap24(
            longint'(capture[g]) + longint'(bank[s.ctrl.red_bank][4*g+int'(s.ctrl.red_lane)]));
        RED_PLO: next_partner = s.cin;
        RED_PADD0: next_capture[0] = wrap24(longint'(capture[0]) + longint'(partial));
        RED_PADD1: next_capture[1] = wrap24(longint'(capture[1]) + longint'(partial));
        default: ;
      endcase

      // forward
      case (s.ctrl.fwd_op)
        FWD_RQ_LO: next_cout[7:0] = rq_result;
        FWD_RQ_HI: next_cout[15:8] = rq_result;
        FWD_CAP0_LO: next_cout = capture[0][15:0];
        FWD_CAP0_HI: next_cout = {{8{capture[0][23]}}, capture[0][23:16]};
        FWD_CAP1_LO: next_cout = capture[1][15:0];
        FWD_CAP1_HI: next_cout = {{8{capture[1][23]}}, capture[1][23:16]};
        default: ;
      endcase

      // requant issue
      rq_pending = s.ctrl.rq_en;
      if (s.ctrl.rq_en)
        rq_pending_value = requant(
            rq_source(s), int'(s.coef.mult), int'(s.coef.shift), s.coef.relu
        );

      // multiply
      mac_pending = s.ctrl.mac_en;
      mac_pending_bank = s.ctrl.mac_bank;
      mac_pending_clear = s.ctrl.mac_clear;
      for (int l = 0; l < LANES; l++)
      mac_pending_prod[l] = int'(lane_operand(s, l)) * int'(signed'(s.wgt[l]));

      bank = next_bank;
      capture = next_capture;
      partner = next_partner;
      rq_result = next_rq_result;
      cout = next_cout;
    endfunction

  endclass

endpackage
