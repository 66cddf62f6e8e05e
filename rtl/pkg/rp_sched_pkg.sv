// Field layout of the tile schedule and weight words.
package rp_sched_pkg;

  import rp_pkg::*;

  localparam int SCHED_DATA_W = 57;
  localparam int WGT_DATA_W = LANES * WGT_W;
  localparam int SCHED_ECC_W = ecc_width(SCHED_DATA_W);
  localparam int WGT_ECC_W = ecc_width(WGT_DATA_W);
  localparam int ROUTE_W = 3;
  localparam int MAC_SEL_W = 4;
  localparam int RQ_SRC_W = 4;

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

  typedef enum logic [2:0] {
    RED_NONE  = 3'd0,
    RED_LOAD  = 3'd1,
    RED_ADD   = 3'd2,
    RED_PLO   = 3'd3,
    RED_PADD0 = 3'd4,
    RED_PADD1 = 3'd5
  } red_op_e;

  typedef enum logic [2:0] {
    FWD_NONE = 3'd0,
    FWD_RQ_LO = 3'd1,
    FWD_RQ_HI = 3'd2,
    FWD_CAP0_LO = 3'd4,
    FWD_CAP0_HI = 3'd5,
    FWD_CAP1_LO = 3'd6,
    FWD_CAP1_HI = 3'd7
  } fwd_op_e;

  localparam logic [RQ_SRC_W-1:0] RQ_SRC_CAP0 = 4'd8;
  localparam logic [RQ_SRC_W-1:0] RQ_SRC_CAP1 = 4'd9;

  typedef struct packed {
    logic [ROUTE_W-1:0] route_n;  // [56:54]
    logic [ROUTE_W-1:0] route_e;  // [53:51]
    logic [ROUTE_W-1:0] route_s;  // [50:48]
    logic [ROUTE_W-1:0] route_w;  // [47:45]
    logic [ROUTE_W-1:0] route_c;  // [44:42]
    logic mac_en;  // [41]
    logic mac_bank;  // [40]
    logic mac_clear;  // [39]
    logic [1:0] mac_mode;  // [38:37]
    logic [MAC_SEL_W-1:0] mac_sel;  // [36:33]
    logic [2:0] red_op;  // [32:30]
    logic red_bank;  // [29]
    logic [1:0] red_lane;  // [28:27]
    logic rq_en;  // [26]
    logic rq_bank;  // [25]
    logic [RQ_SRC_W-1:0] rq_src;  // [24:21]
    logic [RQ_MULT_W-1:0] rq_mult;  // [20:9]
    logic [RQ_SHIFT_W-1:0] rq_shift;  // [8:4]
    logic rq_relu;  // [3]
    logic [2:0] fwd_op;  // [2:0]
  } sched_word_t;

  // Control part of a decoded schedule word, triplicated in the tile
  typedef struct packed {
    logic [ROUTE_W-1:0] route_n;
    logic [ROUTE_W-1:0] route_e;
    logic [ROUTE_W-1:0] route_s;
    logic [ROUTE_W-1:0] route_w;
    logic [ROUTE_W-1:0] route_c;
    logic mac_en;
    logic mac_bank;
    logic mac_clear;
    logic [1:0] mac_mode;
    logic [MAC_SEL_W-1:0] mac_sel;
    logic [2:0] red_op;
    logic red_bank;
    logic [1:0] red_lane;
    logic rq_en;
    logic rq_bank;
    logic [RQ_SRC_W-1:0] rq_src;
    logic [2:0] fwd_op;
  } sched_ctrl_t;

  // Requant coefficients of a decoded schedule word (datapath)
  typedef struct packed {
    logic [RQ_MULT_W-1:0] mult;
    logic [RQ_SHIFT_W-1:0] shift;
    logic relu;
  } rq_coef_t;

  typedef logic [LANES-1:0][WGT_W-1:0] wgt_word_t;

  function automatic sched_ctrl_t sched_ctrl(input sched_word_t w);
    sched_ctrl_t c;
    c.route_n = w.route_n;
    c.route_e = w.route_e;
    c.route_s = w.route_s;
    c.route_w = w.route_w;
    c.route_c = w.route_c;
    c.mac_en = w.mac_en;
    c.mac_bank = w.mac_bank;
    c.mac_clear = w.mac_clear;
    c.mac_mode = w.mac_mode;
    c.mac_sel = w.mac_sel;
    c.red_op = w.red_op;
    c.red_bank = w.red_bank;
    c.red_lane = w.red_lane;
    c.rq_en = w.rq_en;
    c.rq_bank = w.rq_bank;
    c.rq_src = w.rq_src;
    c.fwd_op = w.fwd_op;
    return c;
  endfunction

  function automatic rq_coef_t sched_coef(input sched_word_t w);
    rq_coef_t c;
    c.mult  = w.rq_mult;
    c.shift = w.rq_shift;
    c.relu  = w.rq_relu;
    return c;
  endfunction

endpackage
