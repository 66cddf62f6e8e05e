// Trigger variant: shared core with the scorer and the raw-frame pipeline.
module rp_trigger_top
  import rp_pkg::*;
  import rp_reg_pkg::*;
#(
    parameter int II_MIN = II_MIN_DEFAULT,
    parameter int RO_W   = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [              FE_W-1:0] i_fe_cells,
    input  logic                          i_fe_strobe,
    input  logic [             TAG_W-1:0] i_fe_tag,
    output logic                          o_trig_valid,
    output logic                          o_trig_bit,
    output logic [             TAG_W-1:0] o_trig_tag,
    output logic [             ACT_W-1:0] o_trig_score,
    output logic [$bits(frame_flags_t):0] o_trig_flags,
    output logic [              RO_W-1:0] o_ro_data,
    output logic                          o_ro_valid,
    input  logic                          i_ro_ready,
    output logic                          o_ro_first,
    output logic                          o_ro_last,
    input  logic                          i_scl,
    input  logic                          i_sda,
    output logic                          o_sda_oe,
    input  logic [       I2C_STRAP_W-1:0] i_i2c_addr,
    output logic                          o_alarm
);

  // RESET SYNCHRONIZER
  logic rst_n;

  rp_rst_sync u_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  // CORE
  logic                     frame_valid;
  latent_frame_t            frame;
  logic                     raw_valid;
  logic          [FE_W-1:0] raw_word;
  logic          [     1:0] raw_idx;
  logic                     soft_reset;
  logic          [     1:0] latent_signed;
  logic                     host_bank;
  logic                     active_bank;
  logic                     swap_busy;
  logic                     scorer_refused;
  logic          [     1:0] scorer_bank_wr;
  logic                     var_wr;
  logic                     var_rd;
  reg_addr_t                var_addr;
  reg_data_t                var_wdata;
  reg_data_t                var_rdata;
  logic                     var_rhit;
  logic                     var_tmr_mismatch;

  rp_core #(
      .II_MIN (II_MIN),
      .VARIANT(1'b1)
  ) u_core (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_fe_cells        (i_fe_cells),
      .i_fe_strobe       (i_fe_strobe),
      .i_fe_tag          (i_fe_tag),
      .i_scl             (i_scl),
      .i_sda             (i_sda),
      .o_sda_oe          (o_sda_oe),
      .i_i2c_addr        (i_i2c_addr),
      .o_frame_valid     (frame_valid),
      .o_frame           (frame),
      .o_raw_valid       (raw_valid),
      .o_raw_word        (raw_word),
      .o_raw_idx         (raw_idx),
      .o_soft_reset      (soft_reset),
      .o_latent_signed   (latent_signed),
      .o_host_bank       (host_bank),
      .o_active_bank     (active_bank),
      .o_swap_busy       (swap_busy),
      .o_var_wr          (var_wr),
      .o_var_rd          (var_rd),
      .o_var_addr        (var_addr),
      .o_var_wdata       (var_wdata),
      .i_var_rdata       (var_rdata),
      .i_var_rhit        (var_rhit),
      .i_var_tmr_mismatch(var_tmr_mismatch),
      .i_var_refused     (scorer_refused),
      .i_var_bank_wr     (scorer_bank_wr),
      .o_alarm           (o_alarm)
  );

  // SCORER
  logic                     dec_valid;
  logic                     dec_trigger;
  logic                     dec_pass;
  logic         [ACT_W-1:0] dec_score;
  tag_t                     dec_tag;
  logic                     dec_bank;
  frame_flags_t             dec_flags;
  reg_data_t                scorer_rdata;
  logic                     scorer_rhit;

  logic                     scorer_tmr_mismatch;
  logic                     raw_tmr_mismatch;

  rp_scorer u_scorer (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_soft_reset   (soft_reset),
      .i_frame_valid  (frame_valid),
      .i_frame        (frame),
      .i_latent_signed(latent_signed),
      .i_host_bank    (host_bank),
      .i_active_bank  (active_bank),
      .i_swap_busy    (swap_busy),
      .o_refused      (scorer_refused),
      .o_bank_wr      (scorer_bank_wr),
      .i_reg_wr       (var_wr),
      .i_reg_addr     (var_addr),
      .i_reg_wdata    (var_wdata),
      .o_reg_rdata    (scorer_rdata),
      .o_reg_rhit     (scorer_rhit),
      .o_dec_valid    (dec_valid),
      .o_dec_trigger  (dec_trigger),
      .o_dec_pass     (dec_pass),
      .o_dec_score    (dec_score),
      .o_dec_tag      (dec_tag),
      .o_dec_bank     (dec_bank),
      .o_dec_flags    (dec_flags),
      .o_tmr_mismatch (scorer_tmr_mismatch)
  );

  // RAW-FRAME PIPELINE
  reg_data_t raw_rdata;
  logic      raw_rhit;

  rp_raw_pipe #(
      .RO_W(RO_W)
  ) u_raw_pipe (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_soft_reset  (soft_reset),
      .i_raw_valid   (raw_valid),
      .i_raw_word    (raw_word),
      .i_raw_idx     (raw_idx),
      .i_dec_valid   (dec_valid),
      .i_dec_trigger (dec_trigger),
      .i_dec_pass    (dec_pass),
      .i_dec_score   (dec_score),
      .i_dec_tag     (dec_tag),
      .i_dec_bank    (dec_bank),
      .i_dec_flags   (dec_flags),
      .o_trig_valid  (o_trig_valid),
      .o_trig_bit    (o_trig_bit),
      .o_trig_tag    (o_trig_tag),
      .o_trig_score  (o_trig_score),
      .o_trig_flags  (o_trig_flags),
      .o_ro_data     (o_ro_data),
      .o_ro_valid    (o_ro_valid),
      .i_ro_ready    (i_ro_ready),
      .o_ro_first    (o_ro_first),
      .o_ro_last     (o_ro_last),
      .i_reg_rd      (var_rd),
      .i_reg_addr    (var_addr),
      .o_reg_rdata   (raw_rdata),
      .o_reg_rhit    (raw_rhit),
      .o_tmr_mismatch(raw_tmr_mismatch)
  );

  // Copy disagreements of the variant count as control upsets in the core
  assign var_tmr_mismatch = scorer_tmr_mismatch | raw_tmr_mismatch;

  // REGISTER READ
  assign var_rhit = scorer_rhit | raw_rhit;
  assign var_rdata = scorer_rhit ? scorer_rdata : raw_rdata;

endmodule
