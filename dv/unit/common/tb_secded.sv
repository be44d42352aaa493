// =============================================================================
// tb_secded.sv : SECDED encoder and decoder unit test
// =============================================================================

module tb_secded;

  localparam int NUM_WIDTHS = 6;
  localparam int WIDTHS[NUM_WIDTHS] = '{8, 64, 83, 91, 92, 120};
  localparam int EXPECTED_CHECK_W[NUM_WIDTHS] = '{5, 8, 8, 8, 8, 8};
  localparam int RANDOM_WORDS = 200;
  localparam int SINGLE_WORDS = 24;
  localparam int PAIR_WORDS = 2;
  localparam int RANDOM_PAIRS = 3000;
  localparam int POISON_WORDS = 2000;
  localparam logic [7:0] POISON = 8'b0000_0011;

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

  // ===========================================================================
  // One encoder and decoder per width
  // ===========================================================================
  for (genvar w = 0; w < NUM_WIDTHS; w++) begin : g_width
    localparam int DW = WIDTHS[w];
    localparam int CW = EXPECTED_CHECK_W[w];
    localparam int CODE_W = DW + CW;

    logic [DW-1:0] data;
    logic [CW-1:0] check;
    logic [DW-1:0] rx_data;
    logic [CW-1:0] rx_check;
    logic [DW-1:0] fixed;
    logic          single;
    logic          double;

    bdz_secded_enc #(
        .DATA_W(DW)
    ) u_enc (
        .i_data (data),
        .o_check(check)
    );

    bdz_secded_dec #(
        .DATA_W(DW)
    ) u_dec (
        .i_data            (rx_data),
        .i_check           (rx_check),
        .o_data            (fixed),
        .o_check_err_single(single),
        .o_check_err_double(double)
    );

    function automatic logic [DW-1:0] random_word();
      logic [DW-1:0] value;
      for (int i = 0; i < DW; i++) begin
        value[i] = 1'($urandom);
      end
      return value;
    endfunction

    // Flip code bit position, data first then check
    function automatic logic [CODE_W-1:0] code_bit(int position);
      return CODE_W'(1) << position;
    endfunction

    task automatic encode(input logic [DW-1:0] value);
      data = value;
      #1;
    endtask

    task automatic receive(input logic [CODE_W-1:0] flips);
      {rx_check, rx_data} = {check, data} ^ flips;
      #1;
    endtask

    initial begin
      logic [DW-1:0] value;
      string tag;
      tag = $sformatf("width %0d", DW);

      report($bits(u_enc.o_check) == CW && $bits(u_dec.i_check) == CW, $sformatf(
             "%s check width %0d", tag, $bits(u_enc.o_check)));

      // Clean words
      for (int n = 0; n < RANDOM_WORDS + 2; n++) begin
        value = (n == 0) ? '0 : (n == 1) ? '1 : random_word();
        encode(value);
        receive('0);
        report(fixed == value && !single && !double, $sformatf("%s clean %h", tag, value));
      end

      // Every single flip
      for (int n = 0; n < SINGLE_WORDS; n++) begin
        value = (n == 0) ? '0 : (n == 1) ? '1 : random_word();
        encode(value);
        for (int p = 0; p < CODE_W; p++) begin
          receive(code_bit(p));
          report(fixed == value && single && !double, $sformatf(
                 "%s single bit %0d of %h", tag, p, value));
        end
      end

      // Every double flip on a few words
      for (int n = 0; n < PAIR_WORDS; n++) begin
        value = (n == 0) ? '0 : random_word();
        encode(value);
        for (int p = 0; p < CODE_W; p++) begin
          for (int q = p + 1; q < CODE_W; q++) begin
            receive(code_bit(p) | code_bit(q));
            report(double && !single, $sformatf("%s bits %0d,%0d of %h", tag, p, q, value));
          end
        end
      end

      // Random double flips
      for (int n = 0; n < RANDOM_PAIRS; n++) begin
        int p;
        int q;
        value = random_word();
        p = $urandom_range(CODE_W - 1);
        do begin
          q = $urandom_range(CODE_W - 1);
        end while (q == p);
        encode(value);
        receive(code_bit(p) | code_bit(q));
        report(double && !single, $sformatf("%s random bits %0d,%0d of %h", tag, p, q, value));
      end

      // Poison pattern
      for (int n = 0; n < POISON_WORDS; n++) begin
        value = (n == 0) ? '0 : (n == 1) ? '1 : random_word();
        encode(value);
        receive({CW'(POISON), DW'(0)});
        report(double && !single, $sformatf("%s poison of %h", tag, value));
      end

      done++;
    end
  end

  // ===========================================================================
  // Summary
  // ===========================================================================
  initial begin
    wait (done == NUM_WIDTHS);
    $display("tb_secded: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_secded failed");
    end
    $finish;
  end

endmodule
