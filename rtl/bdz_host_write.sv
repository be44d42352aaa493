// =============================================================================
// bdz_host_write.sv : write sector assembly and B responses
// =============================================================================

module bdz_host_write
  import bdz_pkg::*;
  import bdz_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,

    // AXI write address
    input  logic              i_awvalid,
    output logic              o_awready,
    input  logic [  ID_W-1:0] i_awid,
    input  logic [ADDR_W-1:0] i_awaddr,
    input  logic [ LEN_W-1:0] i_awlen,
    input  logic [       2:0] i_awsize,
    input  logic [       1:0] i_awburst,
    input  logic              i_awalloc,
    input  logic [PART_W-1:0] i_awuser,

    // AXI write data
    input  logic              i_wvalid,
    output logic              o_wready,
    input  logic [DATA_W-1:0] i_wdata,
    input  logic [STRB_W-1:0] i_wstrb,
    input  logic              i_wlast,

    // AXI write response
    output logic            o_bvalid,
    input  logic            i_bready,
    output logic [ID_W-1:0] o_bid,
    output logic [     1:0] o_bresp,

    // sector requests
    output logic                      o_lane_valid,
    output sreq_t                     o_lane_req,
    output logic  [  SECTOR_BITS-1:0] o_lane_data,
    output logic  [SECTOR_STRB_W-1:0] o_lane_strb,
    output logic                      o_lane_slice,
    input  logic                      i_lane_take,
    output logic                      o_lane_valid_nxt,
    output logic                      o_lane_slice_nxt,
    output sreq_t                     o_lane_req_nxt,

    // sectors past lookup
    input logic   [NUM_SLICES-1:0] i_wdone_valid,
    input wdone_t [NUM_SLICES-1:0] i_wdone
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  localparam int AWQ_DEPTH = 2;
  localparam int HI_W = ADDR_W - PAGE_W;
  localparam int HALF_B = STRB_W;

  typedef struct packed {
    logic [BURST_W-1:0] entry;
    logic [ADDR_W-1:0]  addr;
    logic [LEN_W-1:0]   len;
    beat_mode_t         mode;
    logic               alloc;
    logic [PART_W-1:0]  part;
  } awq_t;

  // acceptance
  logic       [      COUNT_W-1:0]                   count_r;
  logic                                             aw_hs;
  logic                                             alloc_ok;
  logic       [      BURST_W-1:0]                   alloc_idx;
  awq_t                                             awq_in;
  awq_t                                             awq_head;
  logic                                             awq_full;
  logic                                             awq_empty;
  logic                                             awq_pop;

  // burst being assembled
  logic                                             burst_valid_r;
  logic       [       PAGE_W-1:0]                   addr_r;
  logic       [       PAGE_W-1:0]                   addr_next_r;
  logic       [         HI_W-1:0]                   hi_r;
  beat_mode_t                                       mode_r;
  logic       [        LEN_W-1:0]                   beats_r;
  logic                                             closes_r;
  logic       [      BURST_W-1:0]                   entry_r;
  logic                                             alloc_r;
  logic       [       PART_W-1:0]                   part_r;
  logic       [       PAGE_W-1:0]                   addr_after;
  logic       [       PAGE_W-1:0]                   first_next;
  logic                                             w_hs;
  logic                                             beat_last;

  // sector assembly
  logic                                             open_r;
  logic       [  SECTOR_BITS-1:0]                   asm_data_r;
  logic       [SECTOR_STRB_W-1:0]                   asm_strb_r;
  logic       [       STRB_W-1:0]                   lanes;
  logic       [  SECTOR_BITS-1:0]                   merged_data;
  logic       [SECTOR_STRB_W-1:0]                   merged_strb;
  logic                                             sector_empty;
  logic                                             skip_last;

  // sector waiting for the lane
  logic                                             send_valid_r;
  logic                                             send_load;
  logic                                             send_valid_nxt;
  logic                                             send_slice_nxt;
  logic       [      SADDR_W-1:0]                   send_saddr_r;
  logic                                             send_slice_r;
  logic       [      BURST_W-1:0]                   send_entry_r;
  logic                                             send_last_r;
  logic                                             send_alloc_r;
  logic       [       PART_W-1:0]                   send_part_r;
  logic       [  SECTOR_BITS-1:0]                   send_data_r;
  logic       [SECTOR_STRB_W-1:0]                   send_strb_r;

  // burst tracker
  logic       [       BURSTS-1:0]                   valid;
  logic       [       BURSTS-1:0]                   head;
  logic       [       BURSTS-1:0][        ID_W-1:0] id;
  logic       [       BURSTS-1:0][SECT_COUNT_W-1:0] pend_r;
  logic       [       BURSTS-1:0]                   issued_r;
  logic       [       BURSTS-1:0]                   err_r;
  logic       [       BURSTS-1:0]                   b_eligible;
  logic       [       BURSTS-1:0][SECT_COUNT_W-1:0] done_count;
  logic       [       BURSTS-1:0]                   done_err;

  // response
  logic                                             b_load;
  logic       [      BURST_W-1:0]                   b_idx;
  logic                                             b_valid_r;
  logic       [         ID_W-1:0]                   b_id_r;
  logic                                             b_err_r;
  logic                                             b_hs;
  logic       [              1:0]                   unused_awq_count;
  logic       [       BURSTS-1:0]                   b_grant;

  // ===========================================================================
  // Write address acceptance
  // ===========================================================================

  assign o_awready = i_run && (count_r < COUNT_W'(BURSTS)) && !awq_full;
  assign aw_hs     = i_awvalid && o_awready;
  assign b_hs      = o_bvalid && i_bready;

  bdz_host_order #(
      .ENTRIES(BURSTS)
  ) u_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_alloc    (aw_hs),
      .i_alloc_id (i_awid),
      .o_alloc_ok (alloc_ok),
      .o_alloc_idx(alloc_idx),
      .i_retire   (b_load ? b_grant : '0),
      .o_valid    (valid),
      .o_head     (head),
      .o_id       (id)
  );

  always_comb begin
    awq_in.entry = alloc_idx;
    awq_in.addr  = i_awaddr;
    awq_in.len   = i_awlen;
    awq_in.mode  = beat_mode(i_awburst, i_awsize, i_awlen);
    awq_in.alloc = i_awalloc;
    awq_in.part  = i_awuser;
  end

  bdz_fifo #(
      .WIDTH($bits(awq_t)),
      .DEPTH(AWQ_DEPTH)
  ) u_awq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_hs),
      .i_data (awq_in),
      .o_full (awq_full),
      .i_pop  (awq_pop),
      .o_data (awq_head),
      .o_empty(awq_empty),
      .o_count(unused_awq_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(aw_hs) - COUNT_W'(b_hs);
    end
  end

  // ===========================================================================
  // Beat walk
  // ===========================================================================

  // A beat that closes a sector needs the send register, which may be
  // emptying in this same cycle.
  assign o_wready   = i_run && burst_valid_r && (!closes_r || !send_valid_r || i_lane_take);
  assign w_hs       = i_wvalid && o_wready;
  assign beat_last  = (beats_r == '0);
  assign awq_pop    = !awq_empty && (!burst_valid_r || (w_hs && beat_last));

  assign addr_after = beat_next(addr_next_r, mode_r);
  assign first_next = beat_next(awq_head.addr[PAGE_W-1:0], awq_head.mode);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_valid_r <= 1'b0;
    end else if (awq_pop) begin
      burst_valid_r <= 1'b1;
    end else if (w_hs && beat_last) begin
      burst_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (awq_pop) begin
      addr_r      <= awq_head.addr[PAGE_W-1:0];
      addr_next_r <= first_next;
      hi_r        <= awq_head.addr[ADDR_W-1:PAGE_W];
      mode_r      <= awq_head.mode;
      beats_r     <= awq_head.len;
      closes_r    <= (awq_head.len == '0) || (first_next[PAGE_W-1:6] != awq_head.addr[PAGE_W-1:6]);
      entry_r     <= awq_head.entry;
      alloc_r     <= awq_head.alloc;
      part_r      <= awq_head.part;
    end else if (w_hs) begin
      addr_r      <= addr_next_r;
      addr_next_r <= addr_after;
      beats_r     <= beats_r - LEN_W'(1);
      closes_r    <= (beats_r == LEN_W'(1)) || (addr_after[PAGE_W-1:6] != addr_next_r[PAGE_W-1:6]);
    end
  end

  // ===========================================================================
  // Sector assembly
  // ===========================================================================

  // Strobes outside the beat's byte lanes are dropped.
  assign lanes = i_wstrb & lane_mask(addr_r[4:0], mode_r.size);

  always_comb begin
    merged_data = asm_data_r;
    merged_strb = open_r ? asm_strb_r : '0;
    for (int b = 0; b < HALF_B; b++) begin
      if (lanes[b]) begin
        merged_data[(HALF_B*addr_r[5]+b)*8+:8] = i_wdata[b*8+:8];
        merged_strb[HALF_B*addr_r[5]+b]        = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (w_hs) begin
      open_r <= !closes_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_hs && !closes_r) begin
      asm_data_r <= merged_data;
      asm_strb_r <= merged_strb;
    end
  end

  // ===========================================================================
  // Sector send
  // ===========================================================================

  // A sector with no strobe set is done at once and never reaches a slice,
  // because a lookup would allocate or dirty it for nothing.
  assign sector_empty = (merged_strb == '0);
  assign skip_last    = w_hs && closes_r && sector_empty && beat_last;

  assign send_load = w_hs && closes_r && !sector_empty;

  always_comb begin
    send_valid_nxt = send_valid_r;
    send_slice_nxt = send_slice_r;
    if (send_load) begin
      send_valid_nxt = 1'b1;
      send_slice_nxt = slice_of(sb_of({hi_r, addr_r[PAGE_W-1:6]}));
    end else if (i_lane_take) begin
      send_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_valid_r <= 1'b0;
    end else begin
      send_valid_r <= send_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    send_slice_r <= send_slice_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (send_load) begin
      send_saddr_r <= {hi_r, addr_r[PAGE_W-1:6]};
      send_entry_r <= entry_r;
      send_last_r  <= beat_last;
      send_alloc_r <= alloc_r;
      send_part_r  <= part_r;
      send_data_r  <= merged_data;
      send_strb_r  <= merged_strb;
    end
  end

  assign o_lane_valid = send_valid_r;
  assign o_lane_data = send_data_r;
  assign o_lane_strb = send_strb_r;
  assign o_lane_slice = send_slice_r;

  assign o_lane_valid_nxt = send_valid_nxt;
  assign o_lane_slice_nxt = send_slice_nxt;

  always_comb begin
    o_lane_req_nxt       = '0;
    o_lane_req_nxt.write = 1'b1;
    o_lane_req_nxt.saddr = send_saddr_r;
    o_lane_req_nxt.alloc = send_alloc_r;
    o_lane_req_nxt.part  = send_part_r;
    o_lane_req_nxt.wtag  = send_entry_r;
    if (send_load) begin
      o_lane_req_nxt.saddr = {hi_r, addr_r[PAGE_W-1:6]};
      o_lane_req_nxt.alloc = alloc_r;
      o_lane_req_nxt.part  = part_r;
      o_lane_req_nxt.wtag  = entry_r;
    end
  end

  always_comb begin
    o_lane_req       = '0;
    o_lane_req.saddr = send_saddr_r;
    o_lane_req.write = 1'b1;
    o_lane_req.alloc = send_alloc_r;
    o_lane_req.part  = send_part_r;
    o_lane_req.wtag  = send_entry_r;
  end

  // ===========================================================================
  // Burst tracker
  // ===========================================================================

  // completions per burst, both lanes may name the same one
  always_comb begin
    for (int e = 0; e < BURSTS; e++) begin
      done_count[e] = '0;
      done_err[e]   = 1'b0;
      for (int l = 0; l < NUM_SLICES; l++) begin
        if (i_wdone_valid[l] && (i_wdone[l].wtag == BURST_W'(e))) begin
          done_count[e] = done_count[e] + SECT_COUNT_W'(1);
          done_err[e]   = done_err[e] | i_wdone[l].err;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r   <= '0;
      issued_r <= '0;
      err_r    <= '0;
    end else begin
      for (int e = 0; e < BURSTS; e++) begin
        if (aw_hs && (alloc_idx == BURST_W'(e))) begin
          pend_r[e]   <= '0;
          issued_r[e] <= 1'b0;
          err_r[e]    <= 1'b0;
        end else begin
          pend_r[e] <= pend_r[e] - done_count[e] +
                       SECT_COUNT_W'(i_lane_take && (send_entry_r == BURST_W'(e)));
          if (i_lane_take && (send_entry_r == BURST_W'(e)) && send_last_r) begin
            issued_r[e] <= 1'b1;
          end
          if (skip_last && (entry_r == BURST_W'(e))) begin
            issued_r[e] <= 1'b1;
          end
          if (done_err[e]) begin
            err_r[e] <= 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Write response
  // ===========================================================================

  always_comb begin
    for (int e = 0; e < BURSTS; e++) begin
      b_eligible[e] = valid[e] && head[e] && issued_r[e] && (pend_r[e] == '0);
    end
  end

  assign b_load = (|b_eligible) && (!b_valid_r || i_bready);

  bdz_rr_arb #(
      .N(BURSTS)
  ) u_barb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (b_eligible),
      .i_ack      (b_load),
      .o_grant    (b_grant),
      .o_grant_idx(b_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      b_id_r    <= '0;
      b_err_r   <= 1'b0;
    end else if (b_load) begin
      b_valid_r <= 1'b1;
      b_id_r    <= id[b_idx];
      b_err_r   <= err_r[b_idx];
    end else if (i_bready) begin
      b_valid_r <= 1'b0;
    end
  end

  assign o_bvalid = b_valid_r;
  assign o_bid    = b_id_r;
  assign o_bresp  = b_err_r ? RESP_SLVERR : RESP_OKAY;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  int unsigned id_outstanding[1<<ID_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < (1 << ID_W); i++) id_outstanding[i] <= 0;
    end else begin
      for (int i = 0; i < (1 << ID_W); i++) begin
        id_outstanding[i] <= id_outstanding[i] + ((aw_hs && (i_awid == ID_W'(i))) ? 1 : 0) -
                             (((b_hs) && (o_bid == ID_W'(i))) ? 1 : 0);
      end
    end
  end

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_bvalid && !i_bready) |=> (o_bvalid && $stable(
      {o_bid, o_bresp}
  )));

  a_b_id_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bvalid |-> (id_outstanding[o_bid] != 0));

  // WLAST is not used, since the burst ends after AWLEN + 1 beats wherever the
  // manager puts it.
  c_wlast_misplaced :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_hs && (i_wlast != beat_last));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(BURSTS));

  a_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_hs |-> alloc_ok);

  a_lane_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_lane_valid && !i_lane_take) |=>
      (o_lane_valid && $stable(
      {o_lane_req, o_lane_data, o_lane_strb}
  )));

  a_no_empty_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lane_valid |-> (o_lane_strb != '0));

  a_take_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lane_take |-> o_lane_valid);

  for (genvar l = 0; l < NUM_SLICES; l++) begin : g_wdone_check
    a_wdone_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wdone_valid[l] |-> (valid[i_wdone[l].wtag] && (pend_r[i_wdone[l].wtag] != '0)));
  end
`endif

endmodule
