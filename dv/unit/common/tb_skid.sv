// =============================================================================
// tb_skid.sv : register slice unit test against a queue model
// =============================================================================

module tb_skid;

  localparam int WIDTH = 16;
  localparam int CYCLES = 40000;

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  int               passed = 0;
  int               failed = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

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

  bdz_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  initial begin
    logic [WIDTH-1:0] model[$];
    int valid_pct;
    int ready_pct;
    int streak;
    int best_streak;

    rst_n       = 1'b0;
    in_valid    = 1'b0;
    in_data     = '0;
    out_ready   = 1'b0;
    streak      = 0;
    best_streak = 0;
    valid_pct   = 50;
    ready_pct   = 50;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 300 == 0) begin
        valid_pct = $urandom_range(20, 100);
        ready_pct = $urandom_range(20, 100);
      end

      // Sender holds a word until it is taken
      if (!in_valid || in_ready) begin
        in_valid = ($urandom_range(99) < valid_pct);
        in_data  = WIDTH'($urandom);
      end
      out_ready = ($urandom_range(99) < ready_pct);
      #1;

      // Output against model, at most two words inside
      report(model.size() <= 2, $sformatf("%0d words held", model.size()));
      report(out_valid == (model.size() != 0), $sformatf(
             "valid %0d with %0d held", out_valid, model.size()));
      if (out_valid && model.size() != 0) begin
        report(out_data == model[0], $sformatf("data %h expected %h", out_data, model[0]));
      end

      // Transfers at the edge
      if (out_valid && out_ready) begin
        void'(model.pop_front());
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
      if (in_valid && in_ready && out_valid && out_ready) begin
        streak++;
        best_streak = (streak > best_streak) ? streak : best_streak;
      end else begin
        streak = 0;
      end
      @(negedge clk);

      // Reset in mid-traffic
      if ($urandom_range(2999) == 0) begin
        rst_n    = 1'b0;
        in_valid = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        model.delete();
      end
    end

    // Full rate means a long run of one transfer per cycle at each side
    report(best_streak >= 20, $sformatf("longest full-rate run %0d", best_streak));
    $display("tb_skid: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_skid failed");
    end
    $finish;
  end

endmodule
