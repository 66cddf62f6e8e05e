// Field layout of the tile schedule and weight words.
package rp_sched_pkg;

  import rp_pkg::*;

  localparam int SCHED_DATA_W = 57;
  localparam int WGT_VALUES_W = LANES * WGT_W;
  localparam int WGT_CTRL_W = 5;
  localparam int WGT_DATA_W = WGT_VALUES_W + WGT_CTRL_W;
  localparam int SCHED_ECC_W = ecc_width(SCHED_DATA_W);
  localparam int WGT_ECC_W = ecc_width(WGT_DATA_W);
  localparam int ROUTE_W = 3;
  localparam int MAC_SEL_W = 4;
  localparam int RQ_SRC_W = 4;
  localparam int OB_WORDS = 4;
  localparam int OB_SEL_W = $clog2(OB_WORDS);
  localparam int OB_BYTE_SEL_W = OB_SEL_W + 1;

  // Crossbar sources; reserved codes drive nothing
  typedef enum logic [ROUTE_W-1:0] {
    SRC_NONE = 3'd0,
    SRC_N = 3'd1,
    SRC_E = 3'd2,
    SRC_S = 3'd3,
    SRC_W = 3'd4,
    SRC_C = 3'd5
  } route_src_e;

  typedef enum logic [1:0] {
    MODE_BCAST = 2'd0,
    MODE_QUAD  = 2'd1,
    MODE_OCTET = 2'd2,
    MODE_ZERO  = 2'd3
  } mac_mode_e;

  typedef enum logic [1:0] {
    PARTNER_NONE = 2'd0,
    PARTNER_LOW  = 2'd1,
    PARTNER_ADD0 = 2'd2,
    PARTNER_ADD1 = 2'd3
  } partner_op_e;

  localparam logic [RQ_SRC_W-1:0] RQ_SRC_CAP0 = 4'd8;
  localparam logic [RQ_SRC_W-1:0] RQ_SRC_CAP1 = 4'd9;

  // Schedule word, 57 data bits
  typedef struct packed {
    logic [ROUTE_W-1:0] route_n;  // [56:54]
    logic [ROUTE_W-1:0] route_e;  // [53:51]
    logic [ROUTE_W-1:0] route_s;  // [50:48]
    logic [ROUTE_W-1:0] route_w;  // [47:45]
    logic [ROUTE_W-1:0] route_c;  // [44:42]
    logic [OB_SEL_W-1:0] ob_sel;  // [41:40]
    logic mac_en;  // [39]
    logic mac_group;  // [38]
    logic mac_clear;  // [37]
    logic [1:0] mac_mode;  // [36:35]
    logic [MAC_SEL_W-1:0] mac_sel;  // [34:31]
    logic [1:0] partner_op;  // [30:29]
    logic rq_en;  // [28]
    logic [RQ_SRC_W-1:0] rq_src;  // [27:24]
    logic [OB_BYTE_SEL_W-1:0] rq_dst;  // [23:21]
    logic [RQ_MULT_W-1:0] rq_mult;  // [20:9]
    logic [RQ_SHIFT_W-1:0] rq_shift;  // [8:4]
    logic rq_relu;  // [3]
    logic [2:0] spare;  // [2:0], written 0 and ignored
  } sched_word_t;

  // Control bits carried in the weight word
  typedef struct packed {
    logic [OB_SEL_W-1:0] cap_dst;  // [52:51]
    logic cap_high;  // [50]
    logic cap_group;  // [49]
    logic cap_send;  // [48]
  } wgt_ctrl_t;

  typedef logic [LANES-1:0][WGT_W-1:0] wgt_word_t;

  // Weight word, 53 data bits
  typedef struct packed {
    wgt_ctrl_t ctrl;  // [52:48]
    wgt_word_t weight;  // [47:0], lane i in [6i+5:6i]
  } wgt_data_t;

  // Control part of a step, from both words, triplicated in the tile
  typedef struct packed {
    logic [ROUTE_W-1:0] route_n;
    logic [ROUTE_W-1:0] route_e;
    logic [ROUTE_W-1:0] route_s;
    logic [ROUTE_W-1:0] route_w;
    logic [ROUTE_W-1:0] route_c;
    logic [OB_SEL_W-1:0] ob_sel;
    logic mac_en;
    logic mac_group;
    logic mac_clear;
    logic [1:0] mac_mode;
    logic [MAC_SEL_W-1:0] mac_sel;
    logic [1:0] partner_op;
    logic rq_en;
    logic [RQ_SRC_W-1:0] rq_src;
    logic [OB_BYTE_SEL_W-1:0] rq_dst;
    logic cap_send;
    logic cap_group;
    logic cap_high;
    logic [OB_SEL_W-1:0] cap_dst;
  } sched_ctrl_t;

  // Requant coefficients of a step (datapath)
  typedef struct packed {
    logic [RQ_MULT_W-1:0] mult;
    logic [RQ_SHIFT_W-1:0] shift;
    logic relu;
  } rq_coef_t;

  function automatic sched_ctrl_t sched_ctrl(input sched_word_t s, input wgt_ctrl_t w);
    sched_ctrl_t c;
    c.route_n = s.route_n;
    c.route_e = s.route_e;
    c.route_s = s.route_s;
    c.route_w = s.route_w;
    c.route_c = s.route_c;
    c.ob_sel = s.ob_sel;
    c.mac_en = s.mac_en;
    c.mac_group = s.mac_group;
    c.mac_clear = s.mac_clear;
    c.mac_mode = s.mac_mode;
    c.mac_sel = s.mac_sel;
    c.partner_op = s.partner_op;
    c.rq_en = s.rq_en;
    c.rq_src = s.rq_src;
    c.rq_dst = s.rq_dst;
    c.cap_send = w.cap_send;
    c.cap_group = w.cap_group;
    c.cap_high = w.cap_high;
    c.cap_dst = w.cap_dst;
    return c;
  endfunction

  function automatic rq_coef_t sched_coef(input sched_word_t s);
    rq_coef_t c;
    c.mult  = s.rq_mult;
    c.shift = s.rq_shift;
    c.relu  = s.rq_relu;
    return c;
  endfunction

endpackage
