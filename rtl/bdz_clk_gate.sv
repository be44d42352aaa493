// =============================================================================
// bdz_clk_gate.sv : integrated clock gate wrapper
// =============================================================================

module bdz_clk_gate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

`ifdef BDZ_ASAP7_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_en),
      .SE  (i_test_en),
      .GCLK(o_gclk)
  );
`else
  logic en_latch;

  // Transparent while the clock is low
  always_latch begin
    if (!i_clk) begin
      en_latch = i_en || i_test_en;
    end
  end

  assign o_gclk = i_clk && en_latch;
`endif

endmodule
