// =============================================================================
// bdz_host_port_props.sv : host port limit and response properties
// =============================================================================

module bdz_host_port_props
  import bdz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI read
    input logic            i_arvalid,
    input logic            o_arready,
    input logic [ID_W-1:0] i_arid,
    input logic [LEN_W-1:0] i_arlen,
    input logic            o_rvalid,
    input logic            i_rready,
    input logic [ID_W-1:0] o_rid,
    input logic            o_rlast,

    // AXI write
    input logic            i_awvalid,
    input logic            o_awready,
    input logic [ID_W-1:0] i_awid,
    input logic            o_bvalid,
    input logic            i_bready,
    input logic [ID_W-1:0] o_bid,

    // watched ID
    input logic [ID_W-1:0] i_watch_id
);

  localparam int CNT_W = 7;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  logic ar_take;
  logic r_take;
  logic aw_take;
  logic b_take;
  logic r_watch;
  logic b_watch;

  assign ar_take = i_arvalid && o_arready;
  assign r_take  = o_rvalid && i_rready;
  assign aw_take = i_awvalid && o_awready;
  assign b_take  = o_bvalid && i_bready;
  assign r_watch = r_take && o_rlast && (o_rid == i_watch_id);
  assign b_watch = b_take && (o_bid == i_watch_id);

  // ===========================================================================
  // Open bursts, in total and of the watched ID
  // ===========================================================================

  logic [CNT_W-1:0] rd_out_r;
  logic [CNT_W-1:0] wr_out_r;
  logic [CNT_W-1:0] rd_watch_r;
  logic [CNT_W-1:0] wr_watch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_r   <= '0;
      wr_out_r   <= '0;
      rd_watch_r <= '0;
      wr_watch_r <= '0;
    end else begin
      rd_out_r   <= rd_out_r + CNT_W'(ar_take) - CNT_W'(r_take && o_rlast);
      wr_out_r   <= wr_out_r + CNT_W'(aw_take) - CNT_W'(b_take);
      rd_watch_r <= rd_watch_r + CNT_W'(ar_take && (i_arid == i_watch_id)) - CNT_W'(r_watch);
      wr_watch_r <= wr_watch_r + CNT_W'(aw_take && (i_awid == i_watch_id)) - CNT_W'(b_watch);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_host_rd_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_out_r <= CNT_W'(HOST_RD_OUT)) && !(ar_take && (rd_out_r == CNT_W'(HOST_RD_OUT))));

  a_host_wr_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_out_r <= CNT_W'(HOST_WR_OUT)) && !(aw_take && (wr_out_r == CNT_W'(HOST_WR_OUT))));

  a_host_rd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_watch |-> (rd_watch_r != '0));

  a_host_wr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_watch |-> (wr_watch_r != '0));

  // ===========================================================================
  // Beats of the watched ID in AR order
  // ===========================================================================

  // The R bursts of the watched ID end on the beat count of its ARs taken in
  // order, which catches a reorder of two bursts of different lengths and a
  // lost or repeated beat.
  localparam int LEN_SLOTS = HOST_RD_OUT + 1;

  logic [LEN_W-1:0] len_q      [LEN_SLOTS];
  int               len_head_r;
  int               len_tail_r;
  logic [LEN_W-1:0] beat_r;
  logic [LEN_W-1:0] head_len;

  assign head_len = len_q[len_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      len_head_r <= 0;
      len_tail_r <= 0;
      beat_r     <= '0;
    end else begin
      if (ar_take && (i_arid == i_watch_id)) begin
        len_q[len_tail_r] <= i_arlen;
        len_tail_r <= (len_tail_r == LEN_SLOTS - 1) ? 0 : len_tail_r + 1;
      end
      if (r_take && (o_rid == i_watch_id)) begin
        beat_r <= o_rlast ? '0 : beat_r + LEN_W'(1);
        if (o_rlast) len_head_r <= (len_head_r == LEN_SLOTS - 1) ? 0 : len_head_r + 1;
      end
    end
  end

  a_host_r_same_id_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rvalid && (o_rid == i_watch_id)) |-> (o_rlast == (beat_r == head_len)));

  // activity counts, printed so that a run that checked nothing is seen
  int unsigned rd_peak = 0;
  int unsigned wr_peak = 0;
  int unsigned rd_bursts = 0;
  int unsigned wr_bursts = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (32'(rd_out_r) > rd_peak) rd_peak <= 32'(rd_out_r);
      if (32'(wr_out_r) > wr_peak) wr_peak <= 32'(wr_out_r);
      if (r_watch) rd_bursts <= rd_bursts + 1;
      if (b_watch) wr_bursts <= wr_bursts + 1;
    end
  end

  final $display("%m: peak %0d reads and %0d writes open, %0d R and %0d B bursts of ID %0d",
                 rd_peak, wr_peak, rd_bursts, wr_bursts, i_watch_id);

endmodule
