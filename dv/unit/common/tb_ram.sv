// =============================================================================
// tb_ram.sv : RAM wrapper unit test against an array model
// =============================================================================

module tb_ram;

  localparam int NUM_1P = 4;
  localparam int DEPTHS_1P[NUM_1P] = '{16, 24, 4096, 6144};
  localparam int WIDTHS_1P[NUM_1P] = '{8, 12, 91, 20};
  localparam int NUM_1R1W = 4;
  localparam int DEPTHS_1R1W[NUM_1R1W] = '{32, 20, 256, 384};
  localparam int WIDTHS_1R1W[NUM_1R1W] = '{16, 7, 100, 70};
  localparam int CYCLES = 8000;
  localparam int HOT_ADDRS = 8;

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

  // Mostly a small hot set, so reads find written words and collide with writes
  function automatic int pick_addr(int depth, int hot_base);
    if ($urandom_range(99) < 70) begin
      return (hot_base + $urandom_range(HOT_ADDRS - 1) * 3) % depth;
    end
    return $urandom_range(depth - 1);
  endfunction

  // ===========================================================================
  // One-port RAMs
  // ===========================================================================
  for (genvar k = 0; k < NUM_1P; k++) begin : g_1p
    localparam int DEPTH = DEPTHS_1P[k];
    localparam int WIDTH = WIDTHS_1P[k];
    localparam int ADDR_W = $clog2(DEPTH);

    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] rdata;

    bdz_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (clk),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    initial begin
      logic [WIDTH-1:0] model[int];
      logic [WIDTH-1:0] expected;
      bit expected_known;
      int hot_base;
      int holds;
      string tag;
      tag = $sformatf("1p %0dx%0d", DEPTH, WIDTH);
      expected_known = 1'b0;
      expected = '0;
      holds = 0;
      hot_base = $urandom_range(DEPTH - 1);
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      @(negedge clk);

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        int a;

        // Last read word, held until the next read
        if (expected_known) begin
          report(rdata == expected, $sformatf("%s read %h expected %h", tag, rdata, expected));
          if (!(en && !we)) begin
            holds++;
          end
        end

        // Next access
        a = pick_addr(DEPTH, hot_base);
        en = ($urandom_range(99) < 75);
        we = ($urandom_range(99) < 45);
        addr = ADDR_W'(a);
        for (int i = 0; i < WIDTH; i++) begin
          wdata[i] = 1'($urandom);
        end
        if (en && we) begin
          model[a] = wdata;
        end else if (en) begin
          expected_known = model.exists(a);
          if (expected_known) begin
            expected = model[a];
          end
        end
        @(negedge clk);
      end

      report(holds > 100, $sformatf("%s only %0d held cycles checked", tag, holds));
      en = 1'b0;
      done++;
    end
  end

  // ===========================================================================
  // One-read one-write RAMs
  // ===========================================================================
  for (genvar k = 0; k < NUM_1R1W; k++) begin : g_1r1w
    localparam int DEPTH = DEPTHS_1R1W[k];
    localparam int WIDTH = WIDTHS_1R1W[k];
    localparam int ADDR_W = $clog2(DEPTH);

    logic              re;
    logic [ADDR_W-1:0] raddr;
    logic [ WIDTH-1:0] rdata;
    logic              we;
    logic [ADDR_W-1:0] waddr;
    logic [ WIDTH-1:0] wdata;

    bdz_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (clk),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata)
    );

    initial begin
      logic [WIDTH-1:0] model[int];
      logic [WIDTH-1:0] expected;
      bit expected_known;
      int hot_base;
      int holds;
      int collisions;
      string tag;
      tag = $sformatf("1r1w %0dx%0d", DEPTH, WIDTH);
      expected_known = 1'b0;
      expected = '0;
      holds = 0;
      collisions = 0;
      hot_base = $urandom_range(DEPTH - 1);
      re = 1'b0;
      we = 1'b0;
      raddr = '0;
      waddr = '0;
      wdata = '0;
      @(negedge clk);

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        int ra;
        int wa;

        // Last read word, held until the next read
        if (expected_known) begin
          report(rdata == expected, $sformatf("%s read %h expected %h", tag, rdata, expected));
          if (!re) begin
            holds++;
          end
        end

        // Next access pair, sometimes to one address
        ra = pick_addr(DEPTH, hot_base);
        wa = ($urandom_range(99) < 20) ? ra : pick_addr(DEPTH, hot_base);
        re = ($urandom_range(99) < 60);
        we = ($urandom_range(99) < 50);
        raddr = ADDR_W'(ra);
        waddr = ADDR_W'(wa);
        for (int i = 0; i < WIDTH; i++) begin
          wdata[i] = 1'($urandom);
        end

        // A read meeting a write returns the old word
        if (re) begin
          expected_known = model.exists(ra);
          if (expected_known) begin
            expected = model[ra];
          end
          if (we && wa == ra && expected_known) begin
            collisions++;
          end
        end
        if (we) begin
          model[wa] = wdata;
        end
        @(negedge clk);
      end

      report(holds > 100, $sformatf("%s only %0d held cycles checked", tag, holds));
      report(collisions > 50, $sformatf("%s only %0d same-address pairs", tag, collisions));
      re = 1'b0;
      we = 1'b0;
      done++;
    end
  end

  // ===========================================================================
  // Summary
  // ===========================================================================
  initial begin
    wait (done == NUM_1P + NUM_1R1W);
    $display("tb_ram: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_ram failed");
    end
    $finish;
  end

endmodule
