// =============================================================================
// bdz_alloc_filter.sv : second-touch table for allocation decisions
// =============================================================================

module bdz_alloc_filter
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int NUM_SETS = 16384
) (
    input logic i_clk,
    input logic i_rst_n,

    // read in the RAM stage, answer in the action stage
    input  logic            i_rd_valid,
    input  logic [SB_W-1:0] i_rd_sb,
    output logic            o_touched,

    // record a touch from the action stage
    input logic            i_upd_valid,
    input logic [SB_W-1:0] i_upd_sb,

    output logic o_stall,
    output logic o_stall_nxt
);

  localparam int ENTRIES = (NUM_SETS < TOUCH_ENTRIES) ? NUM_SETS : TOUCH_ENTRIES;
  localparam int IDX_W = $clog2(ENTRIES);
  localparam int KEY_W = SB_W - 1 - IDX_W;
  localparam int QUEUE_DEPTH = 4;
  localparam int Q_IDX_W = $clog2(QUEUE_DEPTH);
  localparam int Q_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Entry SB[IDX_W:1] holds SB[32:IDX_W+1]. Each function reads only its
  // own field of the superblock number.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IDX_W-1:0] index_of(input logic [SB_W-1:0] sb);
    return sb[IDX_W:1];
  endfunction

  function automatic logic [KEY_W-1:0] key_of(input logic [SB_W-1:0] sb);
    return sb[SB_W-1:IDX_W+1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Clear after reset
  // ===========================================================================

  // The table is no larger than the tag array, so the clear ends before tag
  // init does.
  logic             clear_r;
  logic [IDX_W-1:0] clear_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r     <= 1'b1;
      clear_idx_r <= '0;
    end else if (clear_r) begin
      clear_idx_r <= clear_idx_r + IDX_W'(1);
      if (clear_idx_r == IDX_W'(ENTRIES - 1)) clear_r <= 1'b0;
    end
  end


  // ===========================================================================
  // Write queue
  // ===========================================================================

  // The table has one port and the RAM stage reads it in most cycles, so
  // touches wait here for a free cycle and the arbitration stage stalls
  // before the queue can overflow.
  logic [QUEUE_DEPTH-1:0][IDX_W-1:0] q_idx_r;
  logic [QUEUE_DEPTH-1:0][KEY_W-1:0] q_key_r;
  logic [    Q_IDX_W-1:0]            q_head_r;
  logic [    Q_IDX_W-1:0]            q_tail_r;
  logic [  Q_COUNT_W-1:0]            q_count_r;
  logic [  Q_COUNT_W-1:0]            q_count_nxt;
  logic                              write_now;

  assign write_now   = (q_count_r != '0) && !i_rd_valid && !clear_r;
  assign q_count_nxt = q_count_r + Q_COUNT_W'(i_upd_valid) - Q_COUNT_W'(write_now);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_head_r  <= '0;
      q_tail_r  <= '0;
      q_count_r <= '0;
    end else begin
      q_count_r <= q_count_nxt;
      if (i_upd_valid) q_tail_r <= q_tail_r + Q_IDX_W'(1);
      if (write_now) q_head_r <= q_head_r + Q_IDX_W'(1);
    end
  end

  // The entry at the tail is free unless the queue is full and keeps its
  // head, so it is written every cycle and only the tail waits for the late
  // valid of the action stage.
  always_ff @(posedge i_clk) begin
    if ((q_count_r != Q_COUNT_W'(QUEUE_DEPTH)) || write_now) begin
      q_idx_r[q_tail_r] <= index_of(i_upd_sb);
      q_key_r[q_tail_r] <= key_of(i_upd_sb);
    end
  end

  assign o_stall_nxt = int'(q_count_nxt) >= QUEUE_DEPTH - 2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_stall <= 1'b0;
    else o_stall <= o_stall_nxt;
  end

  // ===========================================================================
  // Touch table
  // ===========================================================================

  logic [  KEY_W:0] rdata;
  logic             ram_en;
  logic             ram_we;
  logic [IDX_W-1:0] ram_addr;
  logic [  KEY_W:0] ram_wdata;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = index_of(i_rd_sb);
    ram_wdata = {1'b1, q_key_r[q_head_r]};
    if (clear_r) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = clear_idx_r;
      ram_wdata = '0;
    end else if (i_rd_valid) begin
      ram_en = 1'b1;
    end else if (write_now) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = q_idx_r[q_head_r];
    end
  end

  bdz_ram_1p #(
      .DEPTH(ENTRIES),
      .WIDTH(KEY_W + 1)
  ) u_table (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(rdata)
  );

  // ===========================================================================
  // Answer with younger touches forwarded
  // ===========================================================================

  logic               q_fwd;
  logic               q_fwd_hit;
  logic [Q_IDX_W-1:0] q_slot;
  logic               s2_fwd_r;
  logic               s2_fwd_hit_r;
  logic               s2_valid_r;
  logic [  IDX_W-1:0] s2_idx_r;
  logic [  KEY_W-1:0] s2_key_r;
  logic               s2_touched;
  logic               s3_touched_r;
  logic [  IDX_W-1:0] s3_idx_r;
  logic [  KEY_W-1:0] s3_key_r;
  logic               last_valid_r;
  logic [  IDX_W-1:0] last_idx_r;
  logic [  KEY_W-1:0] last_key_r;

  // queued touches, oldest first so the newest wins
  always_comb begin
    q_fwd     = 1'b0;
    q_fwd_hit = 1'b0;
    for (int age = 0; age < QUEUE_DEPTH; age++) begin
      q_slot = q_head_r + Q_IDX_W'(age);
      if ((Q_COUNT_W'(age) < q_count_r) && (q_idx_r[q_slot] == index_of(i_rd_sb))) begin
        q_fwd     = 1'b1;
        q_fwd_hit = q_key_r[q_slot] == key_of(i_rd_sb);
      end
    end
  end

  // the touch recorded by the action stage last cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_valid_r <= 1'b0;
    else last_valid_r <= i_upd_valid;
  end

  always_ff @(posedge i_clk) begin
    last_idx_r <= index_of(i_upd_sb);
    last_key_r <= key_of(i_upd_sb);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= i_rd_valid && !clear_r;
  end

  always_ff @(posedge i_clk) begin
    s2_fwd_r     <= q_fwd;
    s2_fwd_hit_r <= q_fwd_hit;
    s2_idx_r     <= index_of(i_rd_sb);
    s2_key_r     <= key_of(i_rd_sb);
  end

  always_comb begin
    s2_touched = s2_valid_r && rdata[KEY_W] && (rdata[KEY_W-1:0] == s2_key_r);
    if (s2_fwd_r) s2_touched = s2_fwd_hit_r;
    if (last_valid_r && (last_idx_r == s2_idx_r)) s2_touched = last_key_r == s2_key_r;
  end

  always_ff @(posedge i_clk) begin
    s3_touched_r <= s2_touched;
    s3_idx_r     <= s2_idx_r;
    s3_key_r     <= s2_key_r;
  end

  always_comb begin
    o_touched = s3_touched_r;
    if (last_valid_r && (last_idx_r == s3_idx_r)) o_touched = last_key_r == s3_key_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> (int'(q_count_r) < QUEUE_DEPTH) || write_now);

  a_no_touch_while_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_r |-> !i_upd_valid);
`endif

endmodule
