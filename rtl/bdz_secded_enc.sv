// =============================================================================
// bdz_secded_enc.sv : Hsiao SECDED check-bit generator
// =============================================================================

module bdz_secded_enc #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  // ===========================================================================
  // Code
  // ===========================================================================
  // Column i of the parity-check matrix is the i-th vector of odd weight three
  // or more, in order of weight and then value. The same functions sit in
  // bdz_secded_dec and must stay identical.
  function automatic int secded_check_w(int data_w);
    int width;
    width = 4;
    while (((1 << (width - 1)) - width) < data_w) begin
      width++;
    end
    return width;
  endfunction

  function automatic logic [CHECK_W-1:0] secded_column(int index);
    int column;
    column = 0;
    for (int weight = 3; weight <= CHECK_W; weight += 2) begin
      for (int value = 0; value < (1 << CHECK_W); value++) begin
        if ($countones(value) == weight) begin
          if (column == index) begin
            return CHECK_W'(value);
          end
          column++;
        end
      end
    end
    return '0;
  endfunction

  function automatic logic [DATA_W-1:0] secded_row(int row);
    logic [ DATA_W-1:0] mask;
    logic [CHECK_W-1:0] column;
    mask = '0;
    for (int i = 0; i < DATA_W; i++) begin
      column  = secded_column(i);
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
