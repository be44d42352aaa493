// =============================================================================
// bdz_host_order_formal.sv : same-ID burst order proof harness
// =============================================================================

module bdz_host_order_formal
  import bdz_pkg::*;
#(
    parameter  int ENTRIES = 4,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_alloc,
    input logic [   ID_W-1:0] i_alloc_id,
    input logic [ENTRIES-1:0] i_retire,

    // watched ID and the burst of it that is followed, held constant
    input logic [ID_W-1:0] i_watch_id,
    input logic            i_mark
);

  logic                          alloc_ok;
  logic [  IDX_W-1:0]            alloc_idx;
  logic [ENTRIES-1:0]            valid;
  logic [ENTRIES-1:0]            head;
  logic [ENTRIES-1:0][ID_W-1:0]  id;

  bdz_host_order #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_alloc    (i_alloc),
      .i_alloc_id (i_alloc_id),
      .o_alloc_ok (alloc_ok),
      .o_alloc_idx(alloc_idx),
      .i_retire   (i_retire),
      .o_valid    (valid),
      .o_head     (head),
      .o_id       (id)
  );

  // ===========================================================================
  // Reference order of the watched ID
  // ===========================================================================

  // Entries holding bursts of the watched ID, and those of them older than
  // the marked burst
  logic               past_valid = 1'b0;
  logic [   ID_W-1:0] watch_r;
  logic [ENTRIES-1:0] busy_r;
  logic [ENTRIES-1:0] watched_r;
  logic [ENTRIES-1:0] older_r;
  logic               marked_r;
  logic               live_r;
  logic [  IDX_W-1:0] mark_idx_r;
  logic [ENTRIES-1:0] fresh_r;

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
    watch_r    <= i_watch_id;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= '0;
      watched_r <= '0;
      older_r   <= '0;
      marked_r  <= 1'b0;
      live_r    <= 1'b0;
      fresh_r   <= '0;
    end else begin
      busy_r    <= busy_r & ~i_retire;
      watched_r <= watched_r & ~i_retire;
      older_r   <= older_r & ~i_retire;
      fresh_r   <= '0;
      if (live_r && i_retire[mark_idx_r]) live_r <= 1'b0;
      if (i_alloc) begin
        busy_r[alloc_idx]  <= 1'b1;
        fresh_r[alloc_idx] <= 1'b1;
        if (i_alloc_id == i_watch_id) begin
          watched_r[alloc_idx] <= 1'b1;
          if (i_mark && !marked_r) begin
            marked_r   <= 1'b1;
            live_r     <= 1'b1;
            mark_idx_r <= alloc_idx;
            older_r    <= watched_r & ~i_retire;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Port behaviour
  // ===========================================================================

  always_comb begin
    if (!past_valid) begin
      assume (!i_rst_n);
    end else begin
      assume (i_watch_id == watch_r);
    end
    assume (!i_alloc || alloc_ok);

    // two IDs, the watched one and one other
    assume (i_alloc_id[ID_W-1:1] == i_watch_id[ID_W-1:1]);

    // only a burst at the head of its ID finishes, and not in its first cycle
    assume ((i_retire & ~(head & busy_r & ~fresh_r)) == '0);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [2:0] watched_heads;

  always_comb begin
    watched_heads = '0;
    for (int e = 0; e < ENTRIES; e++) watched_heads += 3'(head[e] && watched_r[e]);
  end

  always_comb begin
    if (past_valid && i_rst_n) begin
      assert (valid == busy_r);
      assert (!alloc_ok || !busy_r[alloc_idx]);
      assert (alloc_ok == (busy_r != '1));
      assert (watched_heads <= 3'd1);
      assert ((watched_r & ~busy_r) == '0);
      assert ((older_r & ~watched_r) == '0);
      assert (!live_r || (watched_r[mark_idx_r] && !older_r[mark_idx_r]));
      for (int e = 0; e < ENTRIES; e++) assert (!watched_r[e] || (id[e] == watch_r));
      assert (!live_r || (id[mark_idx_r] == watch_r));
      assert (!(live_r && head[mark_idx_r]) || (older_r == '0));
      cover (live_r && head[mark_idx_r] && marked_r && (i_retire != '0));
      cover (busy_r == '1);
    end
  end

endmodule
