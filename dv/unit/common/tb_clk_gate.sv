// =============================================================================
// tb_clk_gate.sv : clock gate unit test
// =============================================================================

module tb_clk_gate;

  localparam int CYCLES = 5000;

  logic clk;
  logic en;
  logic test_en;
  logic gclk;
  int   passed = 0;
  int   failed = 0;
  int   gated_edges;
  int   expected_edges;
  int   high_glitches;

  function automatic void report(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %0t %s", $time, what);
      end
    end
  endfunction

  bdz_clk_gate u_dut (
      .i_clk    (clk),
      .i_en     (en),
      .i_test_en(test_en),
      .o_gclk   (gclk)
  );

  always @(posedge gclk) gated_edges <= gated_edges + 1;

  // The gated clock may only rise with the clock
  always @(gclk) begin
    if (gclk && !clk) begin
      high_glitches <= high_glitches + 1;
    end
  end

  initial begin
    bit enabled;
    int settle;
    gated_edges    = 0;
    expected_edges = 0;
    high_glitches  = 0;
    clk            = 1'b0;
    en             = 1'b0;
    test_en        = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Low phase, enable settles at a random point
      settle = $urandom_range(1, 4);
      repeat (settle) #1;
      en      = 1'($urandom);
      test_en = ($urandom_range(9) == 0);
      repeat (6 - settle) #1;
      enabled = en || test_en;
      clk = 1'b1;
      #1;
      report(gclk == enabled, $sformatf("gclk %0d enable %0d", gclk, enabled));
      if (enabled) begin
        expected_edges++;
      end

      // High phase, enable changes must not reach the gated clock
      repeat ($urandom_range(1, 3)) #1;
      en      = 1'($urandom);
      test_en = 1'($urandom);
      #1;
      report(gclk == enabled, $sformatf("gclk %0d moved in high phase", gclk));
      #1;
      clk = 1'b0;
      #1;
      report(gclk == 1'b0, "gclk high in low phase");
      repeat ($urandom_range(0, 1)) #1;
    end

    report(gated_edges == expected_edges, $sformatf(
           "%0d gated edges, expected %0d", gated_edges, expected_edges));
    report(high_glitches == 0, $sformatf("%0d glitches", high_glitches));
    $display("tb_clk_gate: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_clk_gate failed");
    end
    $finish;
  end

endmodule
