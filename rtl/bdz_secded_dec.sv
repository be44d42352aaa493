// =============================================================================
// bdz_secded_dec.sv : Hsiao SECDED checker and corrector
// =============================================================================

module bdz_secded_dec
  import bdz_pkg::secded_check_w;
  import bdz_pkg::secded_column;
#(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [ DATA_W-1:0] o_data,
    output logic               o_check_err_single,
    output logic               o_check_err_double
);

  // ===========================================================================
  // Syndrome
  // ===========================================================================
  logic [CHECK_W-1:0] expected_check;
  logic [CHECK_W-1:0] syndrome;

  bdz_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (i_data),
      .o_check(expected_check)
  );

  assign syndrome = expected_check ^ i_check;

  // ===========================================================================
  // Decode and correct
  // ===========================================================================
  logic [ DATA_W-1:0] flip;
  logic [CHECK_W-1:0] check_hit;

  for (genvar i = 0; i < DATA_W; i++) begin : g_data_bit
    localparam logic [CHECK_W-1:0] COLUMN = CHECK_W'(secded_column(i, CHECK_W));
    assign flip[i] = (syndrome == COLUMN);
  end

  for (genvar j = 0; j < CHECK_W; j++) begin : g_check_bit
    assign check_hit[j] = (syndrome == (CHECK_W'(1) << j));
  end

  // An odd syndrome that matches no column is three or more flips, so it is
  // reported as uncorrectable along with every even nonzero syndrome.
  assign o_data             = i_data ^ flip;
  assign o_check_err_single = (|flip) || (|check_hit);
  assign o_check_err_double = (|syndrome) && !o_check_err_single;

endmodule
