// Check-bit generator of the extended Hamming code used on every protected word.
module rp_secded_enc #(
    parameter int DATA_W = 57,
    parameter int ECC_W  = rp_pkg::ecc_width(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [ ECC_W-1:0] o_check
);

  localparam int HAM_W = ECC_W - 1;

  // DATA BIT COVERAGE
  // Data bit i sits at the i-th position of 1, 2, 3, ... that is not a power of two.
  function automatic logic [DATA_W-1:0] check_mask(input int bit_idx);
    int pos;
    logic [DATA_W-1:0] mask;
    mask = '0;
    pos  = 1;
    for (int i = 0; i < DATA_W; i++) begin
      while ((pos & (pos - 1)) == 0) pos++;
      mask[i] = 1'((pos >> bit_idx) & 1);
      pos++;
    end
    return mask;
  endfunction

  logic [HAM_W-1:0] ham;

  for (genvar j = 0; j < HAM_W; j++) begin : g_ham
    localparam logic [DATA_W-1:0] MASK = check_mask(j);
    assign ham[j] = ^(i_data & MASK);
  end

  // OVERALL PARITY
  assign o_check = {(^i_data) ^ (^ham), ham};

endmodule
