// I2C target with a 16-bit auto-incrementing register pointer and a byte host bus.
module rp_i2c_target
  import rp_reg_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_scl,
    input  logic            i_sda,
    input  logic      [2:0] i_addr_strap,
    input  logic            i_ready,        // register access allowed, otherwise own address NACKed
    output logic            o_sda_oe,
    output logic            o_bus_wr,
    output logic            o_bus_rd,
    output reg_addr_t       o_bus_addr,
    output reg_data_t       o_bus_wdata,
    input  reg_data_t       i_bus_rdata,    // valid BUS_RD_LAT cycles after o_bus_rd
    output logic            o_tmr_mismatch
);

  localparam int FILTER_LEN = 6;
  localparam int BIT_CNT_W = 4;
  localparam int SDA_HOLD = 30;  // 300 ns at 96 MHz and one edge for a filter upset
  localparam int HOLD_LOAD = SDA_HOLD - 2 - FILTER_LEN;  // after the synchronizer and the filter
  localparam int HOLD_CNT_W = $clog2(HOLD_LOAD + 1);

  typedef enum logic [2:0] {
    ST_IDLE = 3'd0,
    ST_ADDR = 3'd1,
    ST_ADDR_ACK = 3'd2,
    ST_RX = 3'd3,
    ST_RX_ACK = 3'd4,
    ST_TX = 3'd5,
    ST_TX_ACK = 3'd6
  } i2c_state_e;

  // SYNCHRONIZERS
  logic [1:0] pins_sync;

  rp_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b11)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({i_scl, i_sda}),
      .o_q    (pins_sync)
  );

  // CONTROL STATE
  typedef struct packed {
    logic [HOLD_CNT_W-1:0] hold;     // cycles until sda_out takes sda_oe
    logic                  sda_out;  // SDA drive on the pin
    logic                  scl;
    logic                  sda;
    i2c_state_e            state;
    logic [BIT_CNT_W-1:0]  bit_cnt;
    logic [1:0]            byte_idx;  // saturates at 2, the first data byte
    logic                  read_dir;
    logic                  sda_oe;    // drive that sda_out takes after the hold
    reg_data_t             tx_shift;
    logic [BUS_RD_LAT-1:0] load_tx;   // o_bus_rd on its way to the cycle of its answer
    logic                  bus_rd;
    logic                  bus_wr;
  } ctl_t;

  localparam ctl_t CTL_RESET = '{scl: 1'b1, sda: 1'b1, state: ST_IDLE, default: '0};

  ctl_t                  ctl;
  ctl_t                  ctl_nxt;

  // SPIKE FILTER
  // A level is taken only after FILTER_LEN equal samples. A pulse of up to 50 ns meets at most
  // five clock edges at 96 MHz and is lost.
  logic [FILTER_LEN-1:0] scl_hist_r;
  logic [FILTER_LEN-1:0] sda_hist_r;
  logic                  scl_r;
  logic                  sda_r;
  logic                  scl_nxt;
  logic                  sda_nxt;

  assign scl_r = ctl.scl;
  assign sda_r = ctl.sda;

  always_comb begin
    scl_nxt = scl_r;
    sda_nxt = sda_r;
    if (&scl_hist_r) scl_nxt = 1'b1;
    if (~|scl_hist_r) scl_nxt = 1'b0;
    if (&sda_hist_r) sda_nxt = 1'b1;
    if (~|sda_hist_r) sda_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scl_hist_r <= '1;
      sda_hist_r <= '1;
    end else begin
      scl_hist_r <= {scl_hist_r[FILTER_LEN-2:0], pins_sync[1]};
      sda_hist_r <= {sda_hist_r[FILTER_LEN-2:0], pins_sync[0]};
    end
  end

  // BUS CONDITIONS
  logic scl_rise;
  logic scl_fall;
  logic start_cond;
  logic stop_cond;

  assign scl_rise   = ~scl_r & scl_nxt;
  assign scl_fall   = scl_r & ~scl_nxt;
  assign start_cond = scl_r & scl_nxt & sda_r & ~sda_nxt;
  assign stop_cond  = scl_r & scl_nxt & ~sda_r & sda_nxt;

  // verilator lint_off PINCONNECTEMPTY
  // Only the voted values of the triplicated registers are used.

  // RECEIVE SHIFT REGISTER
  reg_data_t rx_shift;
  logic      rx_mismatch;

  rp_tmr_reg #(
      .WIDTH      (REG_DATA_W),
      .RESET_VALUE('0)
  ) u_rx_shift (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (scl_rise),
      .i_d       ({rx_shift[REG_DATA_W-2:0], sda_nxt}),
      .o_q       (rx_shift),
      .o_copy    (),
      .o_mismatch(rx_mismatch)
  );

  // CONTROL
  i2c_state_e state_r;
  i2c_state_e state_nxt;
  logic [BIT_CNT_W-1:0] bit_cnt_r;
  logic [BIT_CNT_W-1:0] bit_cnt_nxt;
  logic [1:0] byte_idx_r;
  logic [1:0] byte_idx_nxt;
  logic read_dir_r;
  logic read_dir_nxt;
  logic sda_oe_r;
  logic sda_oe_nxt;
  reg_data_t tx_shift_r;
  reg_data_t tx_shift_nxt;
  logic [BUS_RD_LAT-1:0] load_tx_r;
  logic bus_rd_r;
  logic bus_wr_r;
  logic bus_rd_nxt;
  logic bus_wr_nxt;
  logic ptr_en;
  reg_addr_t ptr;
  reg_addr_t ptr_nxt;
  logic ptr_mismatch;
  logic ctl_mismatch;
  logic addr_match;
  logic byte_done;

  assign addr_match = (rx_shift[REG_DATA_W-1:1] == {I2C_ADDR_HIGH, i_addr_strap});
  assign byte_done  = (bit_cnt_r == BIT_CNT_W'(REG_DATA_W));

  always_comb begin
    state_nxt    = state_r;
    bit_cnt_nxt  = bit_cnt_r;
    byte_idx_nxt = byte_idx_r;
    read_dir_nxt = read_dir_r;
    sda_oe_nxt   = sda_oe_r;
    tx_shift_nxt = tx_shift_r;
    bus_rd_nxt   = 1'b0;
    bus_wr_nxt   = 1'b0;
    ptr_en       = 1'b0;
    ptr_nxt      = ptr + 1'b1;

    // The answer to a read comes BUS_RD_LAT cycles after the strobe, well inside the SCL phase
    // that precedes its first bit.
    if (load_tx_r[BUS_RD_LAT-1]) tx_shift_nxt = i_bus_rdata;

    if (scl_rise && state_r != ST_IDLE) bit_cnt_nxt = bit_cnt_r + 1'b1;

    if (start_cond) begin
      state_nxt    = ST_ADDR;
      bit_cnt_nxt  = '0;
      byte_idx_nxt = '0;
      sda_oe_nxt   = 1'b0;
    end else if (stop_cond) begin
      state_nxt  = ST_IDLE;
      sda_oe_nxt = 1'b0;
    end else if (scl_fall) begin
      unique case (state_r)
        ST_ADDR: begin
          if (byte_done) begin
            if (addr_match && i_ready) begin
              state_nxt    = ST_ADDR_ACK;
              sda_oe_nxt   = 1'b1;
              read_dir_nxt = rx_shift[0];
              bus_rd_nxt   = rx_shift[0];
            end else begin
              state_nxt = ST_IDLE;
            end
          end
        end
        ST_ADDR_ACK, ST_RX_ACK: begin
          bit_cnt_nxt = '0;
          if (read_dir_r) begin
            state_nxt  = ST_TX;
            sda_oe_nxt = ~tx_shift_r[REG_DATA_W-1];
          end else begin
            state_nxt  = ST_RX;
            sda_oe_nxt = 1'b0;
          end
        end
        ST_RX: begin
          if (byte_done) begin
            state_nxt  = ST_RX_ACK;
            sda_oe_nxt = 1'b1;
            if (byte_idx_r != 2'd2) byte_idx_nxt = byte_idx_r + 1'b1;
            unique case (byte_idx_r)
              2'd0: begin
                ptr_en  = 1'b1;
                ptr_nxt = {rx_shift, ptr[REG_DATA_W-1:0]};
              end
              2'd1: begin
                ptr_en  = 1'b1;
                ptr_nxt = {ptr[REG_ADDR_W-1:REG_DATA_W], rx_shift};
              end
              default: bus_wr_nxt = 1'b1;
            endcase
          end
        end
        ST_TX: begin
          if (byte_done) begin
            state_nxt  = ST_TX_ACK;
            sda_oe_nxt = 1'b0;
            ptr_en     = 1'b1;
          end else begin
            sda_oe_nxt   = ~tx_shift_r[REG_DATA_W-2];
            tx_shift_nxt = {tx_shift_r[REG_DATA_W-2:0], 1'b0};
          end
        end
        ST_TX_ACK: begin
          bit_cnt_nxt = '0;
          if (rx_shift[0]) begin
            state_nxt = ST_IDLE;
          end else begin
            state_nxt  = ST_TX;
            sda_oe_nxt = ~tx_shift_r[REG_DATA_W-1];
          end
        end
        default: ;
      endcase
    end

    // Prefetch the byte at the stepped pointer as soon as the previous one has left.
    if (ptr_en && state_r == ST_TX) bus_rd_nxt = 1'b1;
  end

  // SDA HOLD
  logic [HOLD_CNT_W-1:0] hold_r;
  logic [HOLD_CNT_W-1:0] hold_nxt;
  logic sda_out_r;
  logic sda_out_nxt;
  logic hold_end;

  assign hold_r    = ctl.hold;
  assign sda_out_r = ctl.sda_out;
  assign hold_end  = (hold_r == HOLD_CNT_W'(1));

  always_comb begin
    hold_nxt    = hold_r;
    sda_out_nxt = sda_out_r;
    if (start_cond || stop_cond) begin
      hold_nxt    = '0;
      sda_out_nxt = 1'b0;
    end else if (scl_fall) begin
      hold_nxt = HOLD_CNT_W'(HOLD_LOAD);
    end else if (scl_rise) begin
      // An SCL rise before the hold has ended drops the pending change, because SDA must not
      // move while SCL is high. The bit is then wrong instead of a false START or STOP.
      hold_nxt = '0;
    end else if (hold_r != '0) begin
      hold_nxt = hold_r - 1'b1;
      if (hold_end) sda_out_nxt = sda_oe_r;
    end
  end

  assign state_r    = ctl.state;
  assign bit_cnt_r  = ctl.bit_cnt;
  assign byte_idx_r = ctl.byte_idx;
  assign read_dir_r = ctl.read_dir;
  assign sda_oe_r   = ctl.sda_oe;
  assign tx_shift_r = ctl.tx_shift;
  assign load_tx_r  = ctl.load_tx;
  assign bus_rd_r   = ctl.bus_rd;
  assign bus_wr_r   = ctl.bus_wr;

  always_comb begin
    ctl_nxt          = ctl;
    ctl_nxt.hold     = hold_nxt;
    ctl_nxt.sda_out  = sda_out_nxt;
    ctl_nxt.scl      = scl_nxt;
    ctl_nxt.sda      = sda_nxt;
    ctl_nxt.state    = state_nxt;
    ctl_nxt.bit_cnt  = bit_cnt_nxt;
    ctl_nxt.byte_idx = byte_idx_nxt;
    ctl_nxt.read_dir = read_dir_nxt;
    ctl_nxt.sda_oe   = sda_oe_nxt;
    ctl_nxt.tx_shift = tx_shift_nxt;
    ctl_nxt.load_tx  = BUS_RD_LAT'({load_tx_r, bus_rd_r});
    ctl_nxt.bus_rd   = bus_rd_nxt;
    ctl_nxt.bus_wr   = bus_wr_nxt;
  end

  rp_tmr_reg #(
      .WIDTH      ($bits(ctl_t)),
      .RESET_VALUE(CTL_RESET)
  ) u_ctl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (ctl_nxt),
      .o_q       (ctl),
      .o_copy    (),
      .o_mismatch(ctl_mismatch)
  );

  assign o_bus_rd = bus_rd_r;
  assign o_bus_wr = bus_wr_r;

  // REGISTER POINTER
  // A data byte is written at the voted pointer and the pointer steps in the strobe cycle.
  logic ptr_step;

  assign ptr_step = ptr_en | bus_wr_r;

  rp_tmr_reg #(
      .WIDTH      (REG_ADDR_W),
      .RESET_VALUE('0)
  ) u_ptr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (ptr_step),
      .i_d       (ptr_nxt),
      .o_q       (ptr),
      .o_copy    (),
      .o_mismatch(ptr_mismatch)
  );

  // verilator lint_on PINCONNECTEMPTY

  assign o_bus_addr     = ptr;
  assign o_bus_wdata    = rx_shift;
  assign o_sda_oe       = sda_out_r;
  assign o_tmr_mismatch = rx_mismatch | ptr_mismatch | ctl_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_wr_and_rd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_bus_wr && o_bus_rd));

  a_release_in_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_IDLE |-> !o_sda_oe);

  // A byte is loaded before the SCL fall that shifts out its first bit
  a_answer_before_first_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|load_tx_r) |-> !(scl_fall && (state_r == ST_ADDR_ACK || state_r == ST_RX_ACK ||
      state_r == ST_TX_ACK)));

  a_sda_changes_with_scl_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(o_sda_oe) |-> !scl_r);

  // SDA moves at the end of the hold after an SCL fall, or at once on START and STOP
  // verilator lint_off TICKCOUNT
  // The $past below costs a delay line of HOLD_LOAD + 1 flops in simulation only.
  a_sda_after_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $changed(o_sda_oe) |-> $past(start_cond || stop_cond) ||
      $past(hold_end) && $past(scl_fall, HOLD_LOAD + 1));
  // verilator lint_on TICKCOUNT
`endif

endmodule
