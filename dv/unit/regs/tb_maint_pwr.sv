// =============================================================================
// tb_maint_pwr.sv : clean walks and way power against slice stubs
// =============================================================================

module tb_maint_pwr;
  import bdz_pkg::*;

  localparam int NUM_SETS = 32;
  localparam int TIMEOUT = 20000;

  logic clk;
  logic rst_n;
  int   passed = 0;
  int   failed = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL %0t %s", $time, what);
    end
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic       [NUM_SLICES-1:0]             init_done;
  logic                                    cmd_valid;
  logic                                    cmd_invalidate;
  logic                                    cmd_range;
  logic       [      SB_W-1:0]             range_start;
  logic       [      SB_W-1:0]             range_end;
  logic                                    busy;
  logic                                    done;
  logic                                    way_cmd_valid;
  logic       [  NUM_WAYS-1:0]             way_target;
  logic       [  NUM_WAYS-1:0]             ways_enabled;
  logic                                    way_busy;
  logic                                    way_done;
  logic       [NUM_SLICES-1:0]             maint_valid;
  logic       [NUM_SLICES-1:0]             maint_ready;
  maint_req_t [NUM_SLICES-1:0]             maint;
  logic       [NUM_SLICES-1:0]             maint_pending;
  logic       [  NUM_WAYS-1:0]             way_lookup_en;
  logic       [  NUM_WAYS-1:0]             way_alloc_en;
  logic       [  NUM_WAYS-1:0]             way_inst_en;
  logic       [NUM_SLICES-1:0][WSLOTS-1:0] haz_busy;

  bdz_maint_pwr #(
      .NUM_SETS(NUM_SETS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_init_done     (init_done),
      .i_cmd_valid     (cmd_valid),
      .i_cmd_invalidate(cmd_invalidate),
      .i_cmd_range     (cmd_range),
      .i_range_start   (range_start),
      .i_range_end     (range_end),
      .o_busy          (busy),
      .o_done          (done),
      .i_way_cmd_valid (way_cmd_valid),
      .i_way_target    (way_target),
      .o_ways_enabled  (ways_enabled),
      .o_way_busy      (way_busy),
      .o_way_done      (way_done),
      .o_maint_valid   (maint_valid),
      .i_maint_ready   (maint_ready),
      .o_maint         (maint),
      .i_maint_pending (maint_pending),
      .o_way_lookup_en (way_lookup_en),
      .o_way_alloc_en  (way_alloc_en),
      .o_way_inst_en   (way_inst_en),
      .i_haz_busy      (haz_busy)
  );

  // ===========================================================================
  // Slice stubs
  // ===========================================================================

  // Each taken lookup keeps pending high for a random time, as a write-back
  // would. Pending comes from flops, as in the slices.
  int         ready_pct;
  int         work_left [NUM_SLICES][$];
  maint_req_t taken     [NUM_SLICES][$];

  always @(negedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      maint_ready[s] = ($urandom_range(99) < ready_pct);
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = work_left[s].size() - 1; i >= 0; i--) begin
        if (work_left[s][i] == 0) work_left[s].delete(i);
        else work_left[s][i]--;
      end
      if (rst_n && maint_valid[s] && maint_ready[s]) begin
        taken[s].push_back(maint[s]);
        work_left[s].push_back($urandom_range(1, 40));
      end
      maint_pending[s] <= (work_left[s].size() != 0);
    end
  end

  // ===========================================================================
  // Hazard table stub
  // ===========================================================================

  logic [NUM_SLICES-1:0][WSLOTS-1:0] haz_snap;
  bit                                haz_active;
  bit                                walk_seen;

  // busy bits come and go; a bit of the snapshot that went low once is done
  always @(negedge clk) begin
    if (haz_active) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int e = 0; e < WSLOTS; e++) begin
          if ($urandom_range(99) < 3) haz_busy[s][e] = !haz_busy[s][e];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (cmd_valid) haz_snap <= haz_busy;
      else haz_snap <= haz_snap & haz_busy;
      if (maint_valid != '0) begin
        check(haz_snap == '0, "lookup issued before the hazard snapshot was released");
        walk_seen <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Commands
  // ===========================================================================

  task automatic wait_finish(input bit way_job, output int cycles);
    cycles = 0;
    while (!(way_job ? way_done : done) && cycles < TIMEOUT) begin
      @(negedge clk);
      cycles++;
      if (way_job) check(!busy, "maintenance busy during a way job");
      else check(!way_busy, "way busy during a maintenance job");
    end
    check(cycles < TIMEOUT, "command did not complete");
    check(maint_pending == '0 && work_left[0].size() == 0 && work_left[1].size() == 0,
          "completion with lookups still pending");
  endtask

  task automatic clean(input bit invalidate, input bit range, input logic [SB_W-1:0] first,
                       input logic [SB_W-1:0] last);
    int cycles;
    foreach (taken[s]) taken[s].delete();
    cmd_valid      = 1'b1;
    cmd_invalidate = invalidate;
    cmd_range      = range;
    range_start    = first;
    range_end      = last;
    @(negedge clk);
    cmd_valid   = 1'b0;
    range_start = '0;
    range_end   = '0;
    check(busy && !way_busy, "busy after the maintenance command");
    wait_finish(1'b0, cycles);
    @(negedge clk);
    check(!busy && !done, "busy or done after completion");
  endtask

  task automatic power(input logic [NUM_WAYS-1:0] target, output int cycles);
    logic [NUM_WAYS-1:0] previous;
    previous = way_lookup_en;
    foreach (taken[s]) taken[s].delete();
    way_cmd_valid = 1'b1;
    way_target    = target;
    @(negedge clk);
    way_cmd_valid = 1'b0;
    check(way_busy && !busy, "way busy after the way command");
    if ((target & ~previous) == '0) begin
      check(way_alloc_en == target, "allocation not removed at once on a shrink");
    end else begin
      check(way_alloc_en == previous, "allocation changed early on a grow");
    end
    cycles = 0;
    while (!way_done && cycles < TIMEOUT) begin
      check(way_lookup_en == previous, "lookup ways changed before completion");
      // installs write the ways that a grow adds (specification 8.5)
      check(way_inst_en == (previous | target), $sformatf(
            "installs write ways %b during the command from %b to %b", way_inst_en, previous, target
            ));
      @(negedge clk);
      cycles++;
    end
    check(cycles < TIMEOUT, "way command did not complete");
    @(negedge clk);
    check(
        way_lookup_en == target && way_alloc_en == target && ways_enabled == target &&
            way_inst_en == target,
        $sformatf(
        "ways %b/%b/%b/%b after command to %b",
        way_lookup_en,
        way_alloc_en,
        ways_enabled,
        way_inst_en,
        target
        ));
    check(!way_busy, "way busy after completion");
  endtask

  // ===========================================================================
  // Expected lookups
  // ===========================================================================

  function automatic logic model_slice(logic [SB_W-1:0] sb);
    return ^sb;
  endfunction

  task automatic expect_set_walk(input maint_op_e op, input logic [NUM_WAYS-1:0] ways,
                                 input string what);
    int seen[NUM_SLICES][NUM_SETS][NUM_WAYS];
    int errors;
    errors = 0;
    foreach (seen[s, i, w]) seen[s][i][w] = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int i = 0; i < taken[s].size(); i++) begin
        if (taken[s][i].by_sb || taken[s][i].op != op || taken[s][i].set >= NUM_SETS
            || !ways[taken[s][i].way]) begin
          errors++;
        end else begin
          seen[s][taken[s][i].set][taken[s][i].way]++;
        end
      end
      for (int i = 0; i < NUM_SETS; i++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          if (seen[s][i][w] != (ways[w] ? 1 : 0)) errors++;
        end
      end
    end
    check(errors == 0, $sformatf("%s: %0d lookups wrong or missing", what, errors));
  endtask

  task automatic expect_range_walk(input maint_op_e op, input logic [SB_W-1:0] first,
                                   input logic [SB_W-1:0] last, input string what);
    longint            count;
    int                errors;
    logic   [SB_W-1:0] expected[NUM_SLICES][$];
    errors = 0;
    if (first <= last) begin
      for (logic [SB_W:0] sb = {1'b0, first}; sb <= {1'b0, last}; sb++) begin
        expected[model_slice(sb[SB_W-1:0])].push_back(sb[SB_W-1:0]);
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      count = taken[s].size();
      if (count != expected[s].size()) errors++;
      for (int i = 0; i < taken[s].size(); i++) begin
        if (!taken[s][i].by_sb || taken[s][i].op != op) errors++;
        else if (i < expected[s].size() && taken[s][i].sb != expected[s][i]) errors++;
      end
    end
    check(errors == 0, $sformatf("%s: %0d errors in the range walk", what, errors));
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int cycles;
    rst_n          = 1'b0;
    init_done      = '0;
    cmd_valid      = 1'b0;
    cmd_invalidate = 1'b0;
    cmd_range      = 1'b0;
    range_start    = '0;
    range_end      = '0;
    way_cmd_valid  = 1'b0;
    way_target     = 4'hF;
    haz_busy       = '0;
    haz_snap       = '0;
    haz_active     = 1'b0;
    walk_seen      = 1'b0;
    ready_pct      = 60;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // both busy outputs show initialization until both slices are done
    repeat (5) @(negedge clk);
    check(busy && way_busy && !done && !way_done, "busy during initialization");
    check(way_lookup_en == 4'hF && way_alloc_en == 4'hF && way_inst_en == 4'hF, "ways after reset");
    init_done[0] = 1'b1;
    repeat (3) @(negedge clk);
    check(busy && way_busy, "busy with one slice initialized");
    init_done[1] = 1'b1;
    repeat (2) @(negedge clk);
    check(!busy && !way_busy, "idle after initialization");
    check(maint_valid == '0, "lookups during initialization");

    // whole-cache clean-invalidate behind busy hazard entries
    haz_active = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) haz_busy[s] = {$urandom, $urandom};
    clean(1'b1, 1'b0, '0, '0);
    expect_set_walk(MOP_CLEAN_INV, 4'hF, "whole-cache clean-invalidate");

    // range clean across a 32-bit boundary, slow slices
    ready_pct = 20;
    clean(1'b0, 1'b1, 33'h0_FFFF_FFC0, 33'h1_0000_0031);
    expect_range_walk(MOP_CLEAN, 33'h0_FFFF_FFC0, 33'h1_0000_0031, "range clean");

    // single superblock, top of the space, and an empty range
    ready_pct = 90;
    clean(1'b1, 1'b1, 33'h1_FFFF_FFFF, 33'h1_FFFF_FFFF);
    expect_range_walk(MOP_CLEAN_INV, 33'h1_FFFF_FFFF, 33'h1_FFFF_FFFF, "one superblock");
    clean(1'b0, 1'b1, 33'h10, 33'h0F);
    expect_range_walk(MOP_CLEAN, 33'h10, 33'h0F, "empty range");

    // way power: shrink, same target, grow, then one and back
    power(4'b0011, cycles);
    expect_set_walk(MOP_CLEAN_INV, 4'b1100, "shrink to two ways");
    clean(1'b0, 1'b0, '0, '0);
    expect_set_walk(MOP_CLEAN, 4'b0011, "whole-cache clean on two ways");
    power(4'b0011, cycles);
    check(cycles < 8 && taken[0].size() == 0 && taken[1].size() == 0, $sformatf(
          "same target took %0d cycles", cycles));
    power(4'b1111, cycles);
    expect_set_walk(MOP_INIT, 4'b1100, "grow to four ways");
    power(4'b0001, cycles);
    expect_set_walk(MOP_CLEAN_INV, 4'b1110, "shrink to one way");
    clean(1'b1, 1'b0, '0, '0);
    expect_set_walk(MOP_CLEAN_INV, 4'b0001, "whole-cache clean on one way");
    power(4'b0011, cycles);
    expect_set_walk(MOP_INIT, 4'b0010, "grow to two ways");
    power(4'b1111, cycles);
    expect_set_walk(MOP_INIT, 4'b1100, "grow back to four ways");
    check(walk_seen, "no lookup seen");

    // reset in the middle of a walk, then a command right after initialization
    ready_pct = 30;
    cmd_valid = 1'b1;
    cmd_range = 1'b0;
    @(negedge clk);
    cmd_valid = 1'b0;
    repeat (20) @(negedge clk);
    rst_n     = 1'b0;
    init_done = '0;
    @(negedge clk);
    rst_n = 1'b1;
    foreach (work_left[s]) work_left[s].delete();
    @(negedge clk);
    check(busy && way_busy && maint_valid == '0, "initialization after a reset in a walk");
    init_done = '1;
    @(negedge clk);
    @(negedge clk);
    clean(1'b0, 1'b0, '0, '0);
    expect_set_walk(MOP_CLEAN, 4'hF, "whole-cache clean after reset");

    $display("tb_maint_pwr: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_maint_pwr failed");
    $finish;
  end

endmodule
