// Syndrome decoder and single-bit corrector of the extended Hamming code.
module rp_secded_dec #(
    parameter int DATA_W = 57,
    parameter int ECC_W  = rp_pkg::ecc_width(DATA_W),
    parameter int CODE_W = DATA_W + ECC_W
) (
    input  logic [DATA_W-1:0] i_data,
    input  logic [ ECC_W-1:0] i_check,
    output logic [DATA_W-1:0] o_data,
    output logic              o_single,   // one bit was wrong and is corrected
    output logic              o_double,   // uncorrectable
    output logic [CODE_W-1:0] o_fix_mask  // codeword bit that was wrong, layout {check, data}
);

  localparam int HAM_W = ECC_W - 1;

  function automatic int data_pos(input int data_idx);
    int pos;
    pos = 1;
    for (int i = 0; i <= data_idx; i++) begin
      while ((pos & (pos - 1)) == 0) pos++;
      if (i != data_idx) pos++;
    end
    return pos;
  endfunction

  function automatic logic [DATA_W-1:0] check_mask(input int bit_idx);
    logic [DATA_W-1:0] mask;
    for (int i = 0; i < DATA_W; i++) mask[i] = 1'((data_pos(i) >> bit_idx) & 1);
    return mask;
  endfunction

  // SYNDROME
  logic [HAM_W-1:0] syndrome;
  logic             parity_err;

  for (genvar j = 0; j < HAM_W; j++) begin : g_syn
    localparam logic [DATA_W-1:0] MASK = check_mask(j);
    assign syndrome[j] = i_check[j] ^ (^(i_data & MASK));
  end

  assign parity_err = (^i_data) ^ (^i_check);

  // CORRECTION
  logic [DATA_W-1:0] data_hit;
  logic [ HAM_W-1:0] check_hit;

  for (genvar i = 0; i < DATA_W; i++) begin : g_fix
    localparam int POS = data_pos(i);
    assign data_hit[i] = (syndrome == HAM_W'(POS));
  end

  for (genvar j = 0; j < HAM_W; j++) begin : g_chk
    assign check_hit[j] = (syndrome == HAM_W'(1 << j));
  end

  logic syndrome_zero;
  logic known_pos;

  assign syndrome_zero = (syndrome == '0);
  assign known_pos     = syndrome_zero | (|data_hit) | (|check_hit);

  // A parity error whose syndrome names no bit of this shortened code is a multiple error.
  assign o_single      = parity_err & known_pos;
  assign o_double      = (~parity_err & ~syndrome_zero) | (parity_err & ~known_pos);
  assign o_data        = i_data ^ (data_hit & {DATA_W{parity_err}});
  assign o_fix_mask    = {syndrome_zero, check_hit, data_hit} & {CODE_W{o_single}};

endmodule
