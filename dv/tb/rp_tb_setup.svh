  localparam int GAIN_CODE_W = 153;
  localparam int SAFE_DISTANCE = 3;  // cycles kept between a backdoor write and the event it must not race
  // A variable bound keeps the tile loops rolled, because each unrolled pass would copy the
  // backdoor's case over every tile memory into the calling method.
  int tile_count = TILES;
  // INIT zeroes all MEM_DEPTH words, one a cycle, after the release of reset
  localparam int INIT_LIMIT = MEM_DEPTH + 136;
  // A full scrub pass over both memories of both banks, in maintenance slots (one a period while running)
  localparam int SCRUB_PASS = 4 * MEM_DEPTH;

  // CLOCK AND RESET
  logic clk = 0;
  logic rst_n = 0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  `include "rp_backdoor.svh"

  // CONFIGURATION IMAGE
  logic [MEM_W-1:0] sched_image[TILES][STEPS];
  logic [MEM_W-1:0] wgt_image[TILES][STEPS];
  logic [GAIN_CODE_W-1:0] gain_image[FE_WORDS];
  int cfg_ii;
  int cfg_egress_periods;
  int cfg_egress_step;
  link_cfg_t [IN_LINKS-1:0] cfg_link;
  logic [7:0] ctrl_signed;

  longint armed_strobe;  // cycle 0 of the frame accepted in ARMED
  int active_bank;  // BANK as the bench last set it

  // END OF INIT
  // INIT now lasts 256 cycles, so it ends next to the first scrub of the gain and golden tables
  // (due after running edge 256), and the zero write of the last tile word lands at the first
  // CONFIG edge. A backdoor write in those cycles races the design's own writes, so backdoor
  // loads wait INIT_SETTLE cycles after the end of INIT.
  localparam int INIT_SETTLE = 8;
  longint init_end = -1;  // negedge at which CONFIG was first seen after INIT
  bit in_init;

  always @(negedge clk)
    if (bd_state() == SEQ_INIT) in_init = 1;
    else if (in_init) begin
      in_init = 0;
      init_end = cycle;
    end
