// =============================================================================
// tb_fifo.sv : FIFO unit test against a queue model
// =============================================================================

module tb_fifo;

  localparam int NUM_CONFIGS = 4;
  localparam int DEPTHS[NUM_CONFIGS] = '{4, 5, 1, 16};
  localparam int WIDTH = 12;
  localparam int CYCLES = 20000;

  logic clk;
  int   passed = 0;
  int   failed = 0;
  int   done = 0;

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

  // ===========================================================================
  // One FIFO per depth
  // ===========================================================================
  for (genvar k = 0; k < NUM_CONFIGS; k++) begin : g_cfg
    localparam int DEPTH = DEPTHS[k];
    localparam int COUNT_W = $clog2(DEPTH + 1);

    logic               rst_n;
    logic               push;
    logic [  WIDTH-1:0] wdata;
    logic               full;
    logic               pop;
    logic [  WIDTH-1:0] rdata;
    logic               empty;
    logic [COUNT_W-1:0] count;

    bdz_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_push (push),
        .i_data (wdata),
        .o_full (full),
        .i_pop  (pop),
        .o_data (rdata),
        .o_empty(empty),
        .o_count(count)
    );

    initial begin
      logic [WIDTH-1:0] model[$];
      int push_pct;
      int pop_pct;
      int full_pushes;
      string tag;
      tag = $sformatf("depth %0d", DEPTH);
      full_pushes = 0;

      // Reset
      rst_n = 1'b0;
      push = 1'b0;
      pop = 1'b0;
      wdata = '0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        // Traffic phases swing between filling and draining
        if (cycle % 200 == 0) begin
          push_pct = $urandom_range(10, 90);
          pop_pct  = $urandom_range(10, 90);
        end

        // Outputs against model
        report(empty == (model.size() == 0), $sformatf(
               "%s empty %0d size %0d", tag, empty, model.size()));
        report(full == (model.size() == DEPTH), $sformatf(
               "%s full %0d size %0d", tag, full, model.size()));
        report(int'(count) == model.size(), $sformatf(
               "%s count %0d size %0d", tag, count, model.size()));
        if (model.size() != 0) begin
          report(rdata == model[0], $sformatf("%s head %h expected %h", tag, rdata, model[0]));
        end

        // Reset in mid-traffic
        if ($urandom_range(999) == 0) begin
          rst_n = 1'b0;
          push  = 1'b0;
          pop   = 1'b0;
          @(negedge clk);
          rst_n = 1'b1;
          model.delete();
          continue;
        end

        // Next request, legal by the model
        pop   = (model.size() != 0) && ($urandom_range(99) < pop_pct);
        push  = ((model.size() < DEPTH) || pop) && ($urandom_range(99) < push_pct);
        wdata = WIDTH'($urandom);
        if (push && pop && model.size() == DEPTH) begin
          full_pushes++;
        end
        if (pop) begin
          void'(model.pop_front());
        end
        if (push) begin
          model.push_back(wdata);
        end
        @(negedge clk);
      end

      report(full_pushes > 0, $sformatf("%s push with pop when full never seen", tag));
      push = 1'b0;
      pop  = 1'b0;
      done++;
    end
  end

  // ===========================================================================
  // Summary
  // ===========================================================================
  initial begin
    wait (done == NUM_CONFIGS);
    $display("tb_fifo: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_fifo failed");
    end
    $finish;
  end

endmodule
