// =============================================================================
// tb_rr_arb.sv : round-robin arbiter unit test
// =============================================================================

module tb_rr_arb;

  localparam int NUM_CONFIGS = 5;
  localparam int SIZES[NUM_CONFIGS] = '{1, 3, 4, 8, 13};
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
  // One arbiter per size
  // ===========================================================================
  for (genvar k = 0; k < NUM_CONFIGS; k++) begin : g_cfg
    localparam int N = SIZES[k];
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1;

    logic             rst_n;
    logic [    N-1:0] req;
    logic             ack;
    logic [    N-1:0] grant;
    logic [IDX_W-1:0] grant_idx;

    bdz_rr_arb #(
        .N(N)
    ) u_dut (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_req      (req),
        .i_ack      (ack),
        .o_grant    (grant),
        .o_grant_idx(grant_idx)
    );

    initial begin
      int pointer;
      int winner;
      int waited[N];
      int worst;
      int load_pct;
      string tag;
      tag = $sformatf("N=%0d", N);
      pointer = 0;
      worst = 0;
      load_pct = 50;
      for (int i = 0; i < N; i++) begin
        waited[i] = 0;
      end

      // Reset
      rst_n = 1'b0;
      req   = '0;
      ack   = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        if (cycle % 500 == 0) begin
          load_pct = $urandom_range(5, 100);
        end

        // Requests stay up until granted, new ones arrive at random
        for (int i = 0; i < N; i++) begin
          if (!req[i] && $urandom_range(99) < load_pct) begin
            req[i] = 1'b1;
          end
        end
        ack = (req != '0) && ($urandom_range(99) < 70);
        #1;

        // Reference winner, first requester from the pointer on
        winner = -1;
        for (int step = 0; step < N; step++) begin
          int i;
          i = (pointer + step) % N;
          if (winner < 0 && req[i]) begin
            winner = i;
          end
        end

        if (winner < 0) begin
          report(grant == '0, $sformatf("%s grant %b with no request", tag, grant));
        end else begin
          report(grant == (N'(1) << winner) && int'(grant_idx) == winner, $sformatf(
                 "%s req %b pointer %0d grant %b idx %0d expected %0d",
                 tag,
                 req,
                 pointer,
                 grant,
                 grant_idx,
                 winner
                 ));
        end

        // Fairness bound, counted in taken grants
        if (ack && winner >= 0) begin
          for (int i = 0; i < N; i++) begin
            if (req[i] && i != winner) begin
              waited[i]++;
              if (waited[i] > worst) begin
                worst = waited[i];
              end
            end
          end
          waited[winner] = 0;
          pointer = (winner + 1) % N;
        end

        @(negedge clk);
        if (ack && winner >= 0) begin
          req[winner] = 1'b0;
        end

        // Reset in mid-traffic
        if ($urandom_range(1999) == 0) begin
          rst_n = 1'b0;
          req   = '0;
          ack   = 1'b0;
          @(negedge clk);
          rst_n   = 1'b1;
          pointer = 0;
          for (int i = 0; i < N; i++) begin
            waited[i] = 0;
          end
        end
      end

      report(worst < N, $sformatf("%s a requester waited %0d grants", tag, worst));
      report(N == 1 || worst == N - 1, $sformatf(
             "%s full contention never reached (%0d)", tag, worst));
      req = '0;
      ack = 1'b0;
      done++;
    end
  end

  // ===========================================================================
  // Summary
  // ===========================================================================
  initial begin
    wait (done == NUM_CONFIGS);
    $display("tb_rr_arb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_rr_arb failed");
    end
    $finish;
  end

endmodule
