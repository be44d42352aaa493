// =============================================================================
// tb_ffs.sv : find-first-set unit test
// =============================================================================

module tb_ffs;

  localparam int NUM_CONFIGS = 5;
  localparam int SIZES[NUM_CONFIGS] = '{1, 5, 8, 11, 64};
  localparam int RANDOM_VECTORS = 20000;

  int passed = 0;
  int failed = 0;
  int done = 0;

  function automatic void report(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %s", what);
      end
    end
  endfunction

  for (genvar k = 0; k < NUM_CONFIGS; k++) begin : g_cfg
    localparam int N = SIZES[k];
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1;

    logic [    N-1:0] vec;
    logic             valid;
    logic [IDX_W-1:0] idx;
    logic [    N-1:0] onehot;

    bdz_ffs #(
        .N(N)
    ) u_dut (
        .i_vec   (vec),
        .o_valid (valid),
        .o_idx   (idx),
        .o_onehot(onehot)
    );

    task automatic check(input logic [N-1:0] value);
      int lowest;
      vec = value;
      #1;
      lowest = -1;
      for (int i = N - 1; i >= 0; i--) begin
        if (value[i]) begin
          lowest = i;
        end
      end
      if (lowest < 0) begin
        report(!valid && onehot == '0, $sformatf("N=%0d vec %h valid %0d", N, value, valid));
      end else begin
        report(valid && int'(idx) == lowest && onehot == (N'(1) << lowest), $sformatf(
               "N=%0d vec %h idx %0d onehot %h", N, value, idx, onehot));
      end
    endtask

    initial begin
      logic [N-1:0] value;
      if (N <= 12) begin
        for (int v = 0; v < (1 << N); v++) begin
          check(N'(v));
        end
      end else begin
        for (int n = 0; n < RANDOM_VECTORS; n++) begin
          // Sparse vectors reach the upper bits
          for (int i = 0; i < N; i++) begin
            value[i] = ($urandom_range(N - 1) < 2);
          end
          check(value);
        end
        check('0);
        check('1);
        for (int i = 0; i < N; i++) begin
          check(N'(1) << i);
        end
      end
      done++;
    end
  end

  initial begin
    wait (done == NUM_CONFIGS);
    $display("tb_ffs: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_ffs failed");
    end
    $finish;
  end

endmodule
