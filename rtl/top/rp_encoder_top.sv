// Encoder variant: shared core with the latent uplink formatter.
module rp_encoder_top
  import rp_pkg::*;
#(
    parameter int II_MIN = II_MIN_DEFAULT
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [       FE_W-1:0] i_fe_cells,
    input  logic                   i_fe_strobe,
    input  logic [      TAG_W-1:0] i_fe_tag,
    output logic [   UPLINK_W-1:0] o_up_data,
    output logic                   o_up_valid,
    output logic                   o_up_first,
    input  logic                   i_scl,
    input  logic                   i_sda,
    output logic                   o_sda_oe,
    input  logic [I2C_STRAP_W-1:0] i_i2c_addr,
    output logic                   o_alarm
);

  // RESET SYNCHRONIZER
  logic rst_n;

  rp_rst_sync u_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  // CORE
  // The raw-word tap and the variant register bus serve the trigger variant only. Reads of
  // the variant addresses return 0 here.
  /* verilator lint_off PINCONNECTEMPTY */
  logic          frame_valid;
  latent_frame_t frame;
  logic          soft_reset;
  logic          uplink_tmr_mismatch;

  rp_core #(
      .II_MIN (II_MIN),
      .VARIANT(1'b0)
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
      .o_raw_valid       (),
      .o_raw_word        (),
      .o_raw_idx         (),
      .o_soft_reset      (soft_reset),
      .o_latent_signed   (),
      .o_host_bank       (),
      .o_active_bank     (),
      .o_swap_busy       (),
      .o_var_wr          (),
      .o_var_rd          (),
      .o_var_addr        (),
      .o_var_wdata       (),
      .i_var_rdata       ('0),
      .i_var_rhit        (1'b0),
      .i_var_tmr_mismatch(uplink_tmr_mismatch),
      .i_var_refused     (1'b0),
      .i_var_bank_wr     ('0),
      .o_alarm           (o_alarm)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // UPLINK
  rp_uplink_fmt u_uplink_fmt (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_soft_reset  (soft_reset),
      .i_frame_valid (frame_valid),
      .i_frame       (frame),
      .o_up_data     (o_up_data),
      .o_up_valid    (o_up_valid),
      .o_up_first    (o_up_first),
      .o_tmr_mismatch(uplink_tmr_mismatch)
  );

endmodule
