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

  typedef logic signed [23:0] value24_t;

  // Quad register pairs, codes of V[] registers (0 N, 1 E, 2 S, 3 W, 4 compute input)
  localparam int QUAD_A[10] = '{0, 0, 0, 0, 1, 1, 1, 2, 2, 3};
  localparam int QUAD_B[10] = '{1, 2, 3, 4, 2, 3, 4, 3, 4, 4};

  function automatic longint round_half_even(longint product, int shift);
    longint q, rem, half;
    if (shift == 0) return product;
    q = product >>> shift;
    rem = product - (q <<< shift);
    half = 64'sd1 <<< (shift - 1);
    if (rem > half || (rem == half && q[0])) q = q + 1;
    return q;
  endfunction

  function automatic logic [7:0] requant(value24_t x, int mult, int shift, bit relu);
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
    // Simulation is two-state, so every value carries its own known flag.
    value24_t lane[LANES];
    value24_t capture[GROUPS];
    logic [15:0] partner;
    logic [15:0] buffer[OB_WORDS];
    bit lane_known[LANES];
    bit capture_known[GROUPS];
    bit partner_known;
    bit [1:0] buffer_known[OB_WORDS];  // per byte

    // WORK OF THE PREVIOUS STEP THAT LANDS IN THIS CYCLE
    bit mac_pending;
    bit mac_pending_group;
    bit mac_pending_clear;
    int mac_pending_prod[LANES];
    bit rq_pending;
    int rq_pending_dst;
    logic [7:0] rq_pending_value;
    bit rq_pending_known;
    int partner_adds_lost;

    function new();
      reset();
      partner_adds_lost = 0;
    endfunction

    // The datapath is unknown after reset
    function void reset();
      foreach (lane_known[l]) lane_known[l] = 0;
      foreach (capture_known[g]) capture_known[g] = 0;
      foreach (buffer_known[w]) buffer_known[w] = '0;
      partner_known = 0;
      mac_pending = 0;
      rq_pending = 0;
    endfunction

    function automatic logic [7:0] operand_byte(compute_step_t s, int index);
      link_t r;
      if (index > 9) return 8'h00;
      r = (index / 2 == 4) ? s.cin : s.in[index/2];
      return (index % 2 != 0) ? r[15:8] : r[7:0];
    endfunction

    function automatic logic [7:0] lane_operand(compute_step_t s, int l);
      int sel;
      sel = int'(s.ctrl.mac_sel);
      case (s.ctrl.mac_mode)
        MODE_BCAST: return operand_byte(s, sel);
        MODE_QUAD: begin
          if (sel > 9) return 8'h00;
          case (l % 4)
            0: return operand_byte(s, 2 * QUAD_A[sel]);
            1: return operand_byte(s, 2 * QUAD_A[sel] + 1);
            2: return operand_byte(s, 2 * QUAD_B[sel]);
            default: return operand_byte(s, 2 * QUAD_B[sel] + 1);
          endcase
        end
        MODE_OCTET: return operand_byte(s, l);
        default: return 8'h00;
      endcase
    endfunction

    function automatic value24_t rq_source(compute_step_t s);
      int src;
      src = int'(s.ctrl.rq_src);
      if (src < LANES) return lane[src];
      if (src == 8) return capture[0];
      if (src == 9) return capture[1];
      return 0;
    endfunction

    function automatic bit rq_source_known(compute_step_t s);
      int src;
      src = int'(s.ctrl.rq_src);
      if (src < LANES) return lane_known[src];
      if (src == 8) return capture_known[0];
      if (src == 9) return capture_known[1];
      return 1;
    endfunction

    function automatic logic [15:0] send_word(compute_step_t s);
      value24_t c;
      c = capture[s.ctrl.cap_group];
      if (s.ctrl.cap_high) return {{8{c[23]}}, c[23:16]};
      return c[15:0];
    endfunction

    // Crossbar source 5 during the step
    function automatic logic [15:0] cout(compute_step_t s);
      return buffer[s.ctrl.ob_sel];
    endfunction

    function automatic logic [15:0] cout_known(compute_step_t s);
      bit [1:0] k;
      k = buffer_known[s.ctrl.ob_sel];
      return {{8{k[1]}}, {8{k[0]}}};
    endfunction

    // Advance over one execution cycle; state afterwards is what the next cycle sees
    function void step(compute_step_t s);
      value24_t next_lane[LANES];
      value24_t next_capture[GROUPS];
      logic [15:0] next_partner;
      logic [15:0] next_buffer[OB_WORDS];
      bit next_lane_known[LANES];
      bit next_capture_known[GROUPS];
      bit next_partner_known;
      bit [1:0] next_buffer_known[OB_WORDS];
      value24_t sum;
      int g;
      int w;
      int b;

      next_lane = lane;
      next_capture = capture;
      next_partner = partner;
      next_buffer = buffer;
      next_lane_known = lane_known;
      next_capture_known = capture_known;
      next_partner_known = partner_known;
      next_buffer_known = buffer_known;

      // accumulate of the previous step
      if (mac_pending && !mac_pending_group)
        foreach (lane[l]) begin
          next_lane[l] = (mac_pending_clear ? value24_t'(0) : lane[l]) +
              value24_t'(mac_pending_prod[l]);
          next_lane_known[l] = mac_pending_clear || lane_known[l];
        end
      if (mac_pending && mac_pending_group)
        foreach (capture[c]) begin
          sum = 0;
          for (int j = 0; j < 4; j++) sum += value24_t'(mac_pending_prod[4*c+j]);
          next_capture[c] = (mac_pending_clear ? value24_t'(0) : capture[c]) + sum;
          next_capture_known[c] = mac_pending_clear || capture_known[c];
        end

      // partner, lost under a group accumulate
      case (s.ctrl.partner_op)
        PARTNER_LOW: begin
          next_partner = s.cin;
          next_partner_known = 1;
        end
        PARTNER_ADD0, PARTNER_ADD1: begin
          g = (s.ctrl.partner_op == PARTNER_ADD1) ? 1 : 0;
          if (mac_pending && mac_pending_group) begin
            partner_adds_lost++;
          end else begin
            next_capture[g] = capture[g] + value24_t'({s.cin[7:0], partner});
            next_capture_known[g] = capture_known[g] && partner_known;
          end
        end
        default: ;
      endcase

      // capture send, then the requant byte of the previous step over it
      if (s.ctrl.cap_send) begin
        next_buffer[s.ctrl.cap_dst] = send_word(s);
        next_buffer_known[s.ctrl.cap_dst] = {2{capture_known[s.ctrl.cap_group]}};
      end
      if (rq_pending) begin
        w = rq_pending_dst / 2;
        b = rq_pending_dst % 2;
        next_buffer[w][8*b+:8] = rq_pending_value;
        next_buffer_known[w][b] = rq_pending_known;
      end

      // requant issue
      rq_pending = s.ctrl.rq_en;
      rq_pending_dst = int'(s.ctrl.rq_dst);
      rq_pending_value = requant(rq_source(s), int'(s.coef.mult), int'(s.coef.shift), s.coef.relu);
      rq_pending_known = rq_source_known(s);

      // multiply
      mac_pending = s.ctrl.mac_en;
      mac_pending_group = s.ctrl.mac_group;
      mac_pending_clear = s.ctrl.mac_clear;
      foreach (mac_pending_prod[l])
      mac_pending_prod[l] = int'(lane_operand(s, l)) * int'(signed'(s.wgt[l]));

      lane = next_lane;
      capture = next_capture;
      partner = next_partner;
      buffer = next_buffer;
      lane_known = next_lane_known;
      capture_known = next_capture_known;
      partner_known = next_partner_known;
      buffer_known = next_buffer_known;
    endfunction

  endclass

endpackage
