// Array geometry, datapath widths and shared types of Rockpool-AE.
package rp_pkg;

  // ARRAY
  localparam int ROWS = 4;
  localparam int COLS = 4;
  localparam int TILES = ROWS * COLS;
  localparam int LANES = 8;
  localparam int GROUP_LANES = 4;
  localparam int GROUPS = LANES / GROUP_LANES;

  // LINKS
  localparam int LINK_W = 16;
  localparam int DIRS = 4;
  localparam int DIR_N = 0;
  localparam int DIR_E = 1;
  localparam int DIR_S = 2;
  localparam int DIR_W = 3;
  // Input links: W of column 0 (rows), N of row 0 (columns), E of column 3 (rows),
  // S of row 3 (columns)
  localparam int IN_LINKS = 2 * (ROWS + COLS);
  localparam int LINK_W_FIRST = 0;
  localparam int LINK_N_FIRST = ROWS;
  localparam int LINK_E_FIRST = ROWS + COLS;
  localparam int LINK_S_FIRST = 2 * ROWS + COLS;
  localparam int NEAR_LINKS = LINK_E_FIRST;  // W and N, from the front end's link register
  localparam int FAR_LINKS = IN_LINKS - LINK_E_FIRST;  // E and S, registered at the array corners

  // ARITHMETIC
  localparam int ACT_W = 8;
  localparam int WGT_W = 6;
  localparam int PROD_W = ACT_W + WGT_W;
  localparam int ACC_W = 24;
  localparam int RQ_MULT_W = 12;
  localparam int RQ_SHIFT_W = 5;
  localparam int RQ_PROD_W = ACC_W + RQ_MULT_W + 1;
  localparam int OPND_BYTES = 10;  // N, E, S, W and compute input, two bytes each

  // FRONT END
  localparam int CELL_W = 10;
  localparam int CELLS = 64;
  localparam int FE_WORDS = 4;
  localparam int FE_CELLS = CELLS / FE_WORDS;
  localparam int FE_W = FE_CELLS * CELL_W;
  localparam int TAG_W = 8;
  localparam int GAIN_W = 8;
  localparam int GAIN_FRAC = 8;  // activation = round(cell * gain / 2**GAIN_FRAC)
  localparam int GAIN_ENTRY_W = GAIN_W + 1;  // gain and mask bit
  localparam int GAIN_WORD_W = FE_CELLS * GAIN_ENTRY_W;
  localparam int PAIRS = FE_CELLS / 2;  // activation pairs of one input word
  localparam int PAIR_W = 3;

  // UPLINK AND SLOW CONTROL
  localparam int UPLINK_W = 32;
  localparam int I2C_STRAP_W = 3;

  // SCHEDULE
  localparam int STEPS = 64;
  localparam int STEP_W = 6;
  localparam int II_W = 7;
  localparam int II_MAX = 64;
  localparam int II_MIN_DEFAULT = 16;
  localparam int START_LAT = 5;  // strobe at the pins to execution of step 0
  localparam int ALARM_LAT = 2;  // execution of a step to its alarm on the tokens
  localparam int RQ_LAT = 2;  // requant execution to its byte readable in the output buffer
  localparam int LATENTS = 16;
  localparam int EGRESS_PERIODS_MAX = 6;
  localparam int EGRESS_PERIODS_W = 3;
  localparam int PROLOGUE_MAX = 7;
  localparam int PROLOGUE_W = 3;
  localparam int NET_ID_W = 8;
  localparam int EGRESS_SPACING = 16;  // closest egress of two frames of different banks
  localparam int SIGNATURE_W = 16;

  // TOKENS
  localparam int TOKENS = 8;
  localparam int TOKEN_IDX_W = 3;

  // SRAM
`ifdef RP_FORMAL_SMALL_MEM
  // The formal flow shrinks the memories to shorten the zeroing walk after reset. Both banks
  // stay, and each still holds a program at the II of the proofs.
  localparam int MEM_DEPTH = 16;
  localparam int MEM_ADDR_W = 4;
`else
  localparam int MEM_DEPTH = 256;
  localparam int MEM_ADDR_W = 8;
`endif
  localparam int MEM_W = 64;
  localparam int MEM_BANKS = 2;
  localparam int BANK_DEPTH = MEM_DEPTH / MEM_BANKS;  // program of one bank, in steps

  // ECC width for an extended Hamming code over DATA_W bits
  function automatic int ecc_width(input int data_w);
    int r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  // TYPES
  typedef logic [LINK_W-1:0] link_t;
  typedef logic [ACT_W-1:0] act_t;
  typedef logic signed [WGT_W-1:0] wgt_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [II_W-1:0] ii_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [MEM_ADDR_W-1:0] mem_addr_t;

  // Input link setting
  typedef struct packed {logic [PAIR_W-1:0] pair;} link_cfg_t;

  typedef struct packed {
    logic selftest;
    logic tag_gap;
    logic ecc;
    logic invalid;
  } frame_flags_t;

  typedef struct packed {
    logic valid;
    logic bank;  // program bank of the frame's period
    tag_t tag;
    frame_flags_t flags;
  } token_t;

  typedef struct packed {
    logic bank;
    tag_t tag;
    frame_flags_t flags;
    logic [LATENTS-1:0][ACT_W-1:0] latent;
  } latent_frame_t;

  // SEQUENCER STATES
  typedef enum logic [2:0] {
    SEQ_INIT = 3'd0,
    SEQ_CONFIG = 3'd1,
    SEQ_ARMED = 3'd2,
    SEQ_RUN = 3'd3,
    SEQ_DRAIN = 3'd4,
    SEQ_STOPPING = 3'd5
  } seq_state_e;

  // Voted configuration seen by the units, one copy
  typedef struct packed {
    ii_t ii;
    logic run_req;
    logic host_bank;  // bank whose copies the host addresses
  } cfg_t;

  // Voted network settings, one per program bank
  typedef logic [NET_ID_W-1:0] net_id_t;

  typedef struct packed {
    logic [EGRESS_PERIODS_W-1:0] egress_periods;
    step_t egress_step;
    logic latent_signed;
    logic [PROLOGUE_W-1:0] prologue;
    net_id_t kernel_id;
    net_id_t source_id;
  } bank_cfg_t;

  // Three copies of a control signal travelling to the tiles
  typedef logic [2:0] tmr_bit_t;

  // Tile memory command, broadcast to every tile in three copies
  localparam int TILE_ID_W = 4;
  typedef struct packed {
    logic req;
    logic we;
    logic mem;  // 0 schedule, 1 weight
    logic [TILE_ID_W-1:0] tile;  // row * COLS + column
    logic [MEM_ADDR_W-1:0] addr;
  } mem_cmd_t;

  // Maintenance sync, sent to every tile in three copies beside the period syncs
  localparam int MAINT_ADDR_W = MEM_ADDR_W + 1;
  typedef struct packed {
    logic slot;  // the tile memory port is given to maintenance
    logic zero;  // the slot writes the zero codeword into both memories
    logic arm;  // a correction pending now may take the next slot
    logic [MAINT_ADDR_W-1:0] addr;  // word address and memory, memory in the LSB
  } maint_t;

endpackage
