// =============================================================================
// bdz_secded_enc.sv : Hsiao SECDED check-bit generator
// =============================================================================

module bdz_secded_enc
  import bdz_pkg::secded_check_w;
  import bdz_pkg::secded_column;
#(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  // ===========================================================================
  // Code
  // ===========================================================================
  // row j of the parity-check matrix
  function automatic logic [DATA_W-1:0] secded_row(int row);
    logic [ DATA_W-1:0] mask;
    logic [CHECK_W-1:0] column;
    mask = '0;
    for (int i = 0; i < DATA_W; i++) begin
      column  = CHECK_W'(secded_column(i, CHECK_W));
      mask[i] = |(column & (CHECK_W'(1) << row));
    end
    return mask;
  endfunction

  // Parity trees
  for (genvar j = 0; j < CHECK_W; j++) begin : g_check
    localparam logic [DATA_W-1:0] ROW_MASK = secded_row(j);
    assign o_check[j] = ^(i_data & ROW_MASK);
  end

endmodule
