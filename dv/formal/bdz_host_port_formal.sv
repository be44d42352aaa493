// =============================================================================
// bdz_host_port_formal.sv : host port order, limit and return buffer harness
// =============================================================================

module bdz_host_port_formal
  import bdz_pkg::*;
#(
    parameter int RD_LIMIT = HOST_RD_OUT,
    parameter int WR_LIMIT = HOST_WR_OUT,

    // directions driven, the other one stays idle
    parameter bit READS  = 1'b1,
    parameter bit WRITES = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI manager, two IDs, full-width INCR bursts of up to four beats
    input logic       i_arvalid,
    input logic       i_arid,
    input logic [2:0] i_araddr,
    input logic       i_armark,
    input logic [1:0] i_arlen,
    input logic       i_rready,
    input logic       i_awvalid,
    input logic       i_awid,
    input logic [2:0] i_awaddr,
    input logic       i_awmark,
    input logic [1:0] i_awlen,
    input logic       i_wvalid,
    input logic       i_bready,

    // router side
    input logic [NUM_SLICES-1:0]               i_credit,
    input logic [           1:0]               i_rbeat_valid,
    input logic [           1:0][RSLOT_W-1:0]  i_rbeat_slot,
    input logic [           1:0]               i_rbeat_beat,
    input logic [NUM_SLICES-1:0]               i_wdone_valid,
    input logic [NUM_SLICES-1:0][ WTAG_W-1:0]  i_wdone_tag
);

  // The watched burst of each direction is the one with the mark address bit.
  localparam int MARK_BIT = 12;
  localparam int MARK_SBIT = MARK_BIT - 6;
  localparam int RSLOTS = 1 << RSLOT_W;
  localparam int WTAGS = 1 << WTAG_W;
  localparam int CNT_W = 7;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                      past_valid = 1'b0;
  logic [    ADDR_W-1:0]     araddr;
  logic [    ADDR_W-1:0]     awaddr;
  logic                      arready;
  logic                      awready;
  logic                      wready;
  logic                      rvalid;
  logic [      ID_W-1:0]     rid;
  logic [    DATA_W-1:0]     rdata;
  logic [           1:0]     rresp;
  logic                      rlast;
  logic                      bvalid;
  logic [      ID_W-1:0]     bid;
  logic [           1:0]     bresp;
  logic                      req_valid;
  logic                      req_slice;
  sreq_t                     req;
  logic [SECTOR_BITS-1:0]    req_data;
  logic [SECTOR_STRB_W-1:0]  req_strb;
  logic                      hint_valid;
  logic [   SADDR_W-1:0]     hint_saddr;
  rbeat_t [1:0]              rbeat;
  wdone_t [NUM_SLICES-1:0]   wdone;
  logic   [RSLOTS-1:0]       slot_mark_r;
  logic                      arvalid;
  logic                      awvalid;
  logic                      wvalid;

  assign arvalid = READS && i_arvalid;
  assign awvalid = WRITES && i_awvalid;
  assign wvalid  = WRITES && i_wvalid;

  assign araddr = ADDR_W'({i_armark, 4'b0, i_araddr, 5'b0});
  assign awaddr = ADDR_W'({i_awmark, 4'b0, i_awaddr, 5'b0});

  // Beats carry the mark of their slot's sector in the error bit, which the
  // port returns with the beat as SLVERR
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      rbeat[l]         = '0;
      rbeat[l].rslot   = i_rbeat_slot[l];
      rbeat[l].beat    = i_rbeat_beat[l];
      rbeat[l].err     = slot_mark_r[i_rbeat_slot[l]];
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      wdone[s]      = '0;
      wdone[s].wtag = i_wdone_tag[s];
    end
  end

  bdz_host_port u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_done  (1'b1),
      .i_awvalid    (awvalid),
      .o_awready    (awready),
      .i_awid       (ID_W'(i_awid)),
      .i_awaddr     (awaddr),
      .i_awlen      (LEN_W'(i_awlen)),
      .i_awsize     (3'd5),
      .i_awburst    (BURST_INCR),
      .i_awlock     (1'b0),
      .i_awcache    ('0),
      .i_awuser     ('0),
      .i_wvalid     (wvalid),
      .o_wready     (wready),
      .i_wdata      ('0),
      .i_wstrb      ('1),
      .i_wlast      (1'b0),
      .o_bvalid     (bvalid),
      .i_bready     (i_bready),
      .o_bid        (bid),
      .o_bresp      (bresp),
      .i_arvalid    (arvalid),
      .o_arready    (arready),
      .i_arid       (ID_W'(i_arid)),
      .i_araddr     (araddr),
      .i_arlen      (LEN_W'(i_arlen)),
      .i_arsize     (3'd5),
      .i_arburst    (BURST_INCR),
      .i_arlock     (1'b0),
      .i_arcache    ('0),
      .i_aruser     ('0),
      .o_rvalid     (rvalid),
      .i_rready     (i_rready),
      .o_rid        (rid),
      .o_rdata      (rdata),
      .o_rresp      (rresp),
      .o_rlast      (rlast),
      .o_req_valid  (req_valid),
      .i_req_credit (i_credit),
      .o_req_slice  (req_slice),
      .o_req        (req),
      .o_req_data   (req_data),
      .o_req_strb   (req_strb),
      .o_hint_valid (hint_valid),
      .o_hint_saddr (hint_saddr),
      .i_rbeat_valid(i_rbeat_valid),
      .i_rbeat      (rbeat),
      .i_wdone_valid(i_wdone_valid),
      .i_wdone      (wdone)
  );

  // ===========================================================================
  // Router model
  // ===========================================================================

  // Every request is taken, and the router returns one credit per request,
  // two beats per read sector and one completion per write sector, in any
  // order and at any time after the request.
  logic [NUM_SLICES-1:0][1:0]        credit_owed_r;
  logic [RSLOTS-1:0][1:0]            beat_owed_r;
  logic [WTAGS-1:0][2:0]             done_owed_r;
  logic                              rd_req;
  logic                              wr_req;

  assign rd_req = req_valid && !req.write;
  assign wr_req = req_valid && req.write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_owed_r <= '0;
      beat_owed_r   <= '0;
      done_owed_r   <= '0;
      slot_mark_r   <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        credit_owed_r[s] <= credit_owed_r[s] + 2'(req_valid && (req_slice == 1'(s))) -
                            2'(i_credit[s]);
      end
      for (int r = 0; r < RSLOTS; r++) begin
        logic [1:0] owed;
        owed = beat_owed_r[r];
        for (int l = 0; l < 2; l++) begin
          if (i_rbeat_valid[l] && (i_rbeat_slot[l] == RSLOT_W'(r))) begin
            owed[i_rbeat_beat[l]] = 1'b0;
          end
        end
        if (rd_req && (req.rslot == RSLOT_W'(r))) begin
          owed = 2'b11;
          slot_mark_r[r] <= req.saddr[MARK_SBIT];
        end
        beat_owed_r[r] <= owed;
      end
      for (int t = 0; t < WTAGS; t++) begin
        done_owed_r[t] <= done_owed_r[t] + 3'(wr_req && (req.wtag == WTAG_W'(t))) -
                          3'(i_wdone_valid[0] && (i_wdone_tag[0] == WTAG_W'(t))) -
                          3'(i_wdone_valid[1] && (i_wdone_tag[1] == WTAG_W'(t)));
      end
    end
  end

  // ===========================================================================
  // Manager rules and router rules
  // ===========================================================================

  logic       ar_hold_r;
  logic       aw_hold_r;
  logic       w_hold_r;
  logic [6:0] ar_last_r;
  logic [6:0] aw_last_r;
  logic       ar_marked_r;
  logic       aw_marked_r;

  always_ff @(posedge i_clk) begin
    past_valid  <= 1'b1;
    ar_hold_r   <= i_rst_n && arvalid && !arready;
    aw_hold_r   <= i_rst_n && awvalid && !awready;
    w_hold_r    <= i_rst_n && wvalid && !wready;
    ar_last_r   <= {i_arid, i_araddr, i_armark, i_arlen};
    aw_last_r   <= {i_awid, i_awaddr, i_awmark, i_awlen};
    if (!i_rst_n) begin
      ar_marked_r <= 1'b0;
      aw_marked_r <= 1'b0;
    end else begin
      ar_marked_r <= ar_marked_r || (arvalid && arready && i_armark);
      aw_marked_r <= aw_marked_r || (awvalid && awready && i_awmark);
    end
  end

  always_comb begin
    if (!past_valid) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end

    // valid held and payload stable until ready
    if (ar_hold_r) begin
      assume (arvalid && ({i_arid, i_araddr, i_armark, i_arlen} == ar_last_r));
    end
    if (aw_hold_r) begin
      assume (awvalid && ({i_awid, i_awaddr, i_awmark, i_awlen} == aw_last_r));
    end
    if (w_hold_r) begin
      assume (wvalid);
    end

    // one marked burst each way
    assume (!(i_armark && ar_marked_r));
    assume (!(i_awmark && aw_marked_r));

    for (int s = 0; s < NUM_SLICES; s++) begin
      assume (!i_credit[s] || (credit_owed_r[s] != '0));
    end
    for (int l = 0; l < 2; l++) begin
      assume (!i_rbeat_valid[l] || beat_owed_r[i_rbeat_slot[l]][i_rbeat_beat[l]]);
    end
    assume (!(i_rbeat_valid == 2'b11 && (i_rbeat_slot[0] == i_rbeat_slot[1]) &&
              (i_rbeat_beat[0] == i_rbeat_beat[1])));
    for (int s = 0; s < NUM_SLICES; s++) begin
      assume (!i_wdone_valid[s] || (done_owed_r[i_wdone_tag[s]] != '0));
    end
    assume (!((i_wdone_valid == 2'b11) && (i_wdone_tag[0] == i_wdone_tag[1]) &&
              (done_owed_r[i_wdone_tag[0]] < 3'd2)));
  end

  // ===========================================================================
  // Reference of open bursts
  // ===========================================================================

  logic             ar_take;
  logic             aw_take;
  logic             r_take;
  logic             b_take;
  logic [CNT_W-1:0] rd_open_r;
  logic [CNT_W-1:0] wr_open_r;
  logic [1:0][CNT_W-1:0] rd_id_open_r;
  logic [1:0][CNT_W-1:0] wr_id_open_r;

  assign ar_take = arvalid && arready;
  assign aw_take = awvalid && awready;
  assign r_take  = rvalid && i_rready;
  assign b_take  = bvalid && i_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_open_r    <= '0;
      wr_open_r    <= '0;
      rd_id_open_r <= '0;
      wr_id_open_r <= '0;
    end else begin
      rd_open_r <= rd_open_r + CNT_W'(ar_take) - CNT_W'(r_take && rlast);
      wr_open_r <= wr_open_r + CNT_W'(aw_take) - CNT_W'(b_take);
      for (int i = 0; i < 2; i++) begin
        rd_id_open_r[i] <= rd_id_open_r[i] + CNT_W'(ar_take && (i_arid == 1'(i))) -
                           CNT_W'(r_take && rlast && (rid == ID_W'(i)));
        wr_id_open_r[i] <= wr_id_open_r[i] + CNT_W'(aw_take && (i_awid == 1'(i))) -
                           CNT_W'(b_take && (bid == ID_W'(i)));
      end
    end
  end

  // ===========================================================================
  // Watched read burst
  // ===========================================================================

  // Bursts of the watched ID that were open at its AR go first, then its own
  // beats with the mark, each with rlast only on the last one.
  logic             rw_open_r;
  logic             rw_id_r;
  logic [CNT_W-1:0] rw_ahead_r;
  logic [      2:0] rw_beats_r;
  logic             r_same_id;
  logic             r_watched;

  assign r_same_id = rw_open_r && (rid == ID_W'(rw_id_r));
  assign r_watched = r_same_id && (rw_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rw_open_r  <= 1'b0;
      rw_id_r    <= 1'b0;
      rw_ahead_r <= '0;
      rw_beats_r <= '0;
    end else if (ar_take && i_armark) begin
      rw_open_r  <= 1'b1;
      rw_id_r    <= i_arid;
      rw_ahead_r <= rd_id_open_r[i_arid] - CNT_W'(r_take && rlast && (rid == ID_W'(i_arid)));
      rw_beats_r <= 3'(i_arlen);
    end else if (r_take && r_same_id) begin
      if (rw_ahead_r != '0) begin
        rw_ahead_r <= rw_ahead_r - CNT_W'(rlast);
      end else begin
        rw_beats_r <= rw_beats_r - 3'd1;
        rw_open_r  <= !rlast;
      end
    end
  end

  // ===========================================================================
  // Watched write burst
  // ===========================================================================

  // Its B may go only once every sector was sent and completed. A burst of
  // L + 1 beats from beat offset a covers (a + L + 2) / 2 sectors.
  logic             ww_open_r;
  logic             ww_id_r;
  logic [CNT_W-1:0] ww_ahead_r;
  logic [      2:0] ww_sectors_r;
  logic [      2:0] ww_sent_r;
  logic [      2:0] ww_done_r;
  logic             ww_tag_known_r;
  logic [ WTAG_W-1:0] ww_tag_r;
  logic             b_same_id;
  logic             b_watched;
  logic [      1:0] ww_done_now;
  logic             ww_sent_now;

  assign b_same_id   = ww_open_r && (bid == ID_W'(ww_id_r));
  assign b_watched   = b_same_id && (ww_ahead_r == '0);
  assign ww_sent_now = wr_req && req.saddr[MARK_SBIT];
  always_comb begin
    ww_done_now = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_wdone_valid[s] && ww_tag_known_r && (i_wdone_tag[s] == ww_tag_r)) begin
        ww_done_now = ww_done_now + 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ww_open_r      <= 1'b0;
      ww_id_r        <= 1'b0;
      ww_ahead_r     <= '0;
      ww_sectors_r   <= '0;
      ww_sent_r      <= '0;
      ww_done_r      <= '0;
      ww_tag_known_r <= 1'b0;
      ww_tag_r       <= '0;
    end else begin
      if (aw_take && i_awmark) begin
        ww_open_r    <= 1'b1;
        ww_id_r      <= i_awid;
        ww_ahead_r   <= wr_id_open_r[i_awid] - CNT_W'(b_take && (bid == ID_W'(i_awid)));
        ww_sectors_r <= (3'(i_awaddr[0]) + 3'(i_awlen) + 3'd2) >> 1;
      end else if (b_take && b_same_id) begin
        if (ww_ahead_r != '0) begin
          ww_ahead_r <= ww_ahead_r - CNT_W'(1);
        end else begin
          ww_open_r <= 1'b0;
        end
      end
      if (ww_sent_now) begin
        ww_tag_known_r <= 1'b1;
        ww_tag_r       <= req.wtag;
      end
      ww_sent_r <= ww_sent_r + 3'(ww_sent_now);
      ww_done_r <= ww_done_r + 3'(ww_done_now);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (past_valid && i_rst_n) begin
      // open bursts within the limits
      assert (rd_open_r <= CNT_W'(RD_LIMIT));
      assert (wr_open_r <= CNT_W'(WR_LIMIT));

      // no response without an open burst of its ID
      if (rvalid) begin
        assert ((rid[ID_W-1:1] == '0) && (rd_id_open_r[rid[0]] != '0));
      end
      if (bvalid) begin
        assert ((bid[ID_W-1:1] == '0) && (wr_id_open_r[bid[0]] != '0));
      end

      // read data in same-ID order, from its own slots
      if (rvalid) begin
        assert ((rresp == RESP_SLVERR) == r_watched);
        if (r_watched) begin
          assert (rlast == (rw_beats_r == '0));
        end
      end

      // write response in same-ID order, after every sector completed
      if (bvalid && b_watched) begin
        assert (ww_sent_r == ww_sectors_r);
        assert (ww_done_r == ww_sent_r);
      end
      if (ww_sent_now) begin
        assert (!ww_tag_known_r || (req.wtag == ww_tag_r));
      end
    end
  end

  // ===========================================================================
  // Corners
  // ===========================================================================

  always_comb begin
    if (past_valid && i_rst_n) begin
      cover (r_take && r_watched && rlast && (rw_ahead_r == '0) && (rd_id_open_r[rw_id_r] > 1));
      cover (b_take && b_watched && (wr_id_open_r[ww_id_r] > 1));
      cover (rvalid && r_same_id && (rw_ahead_r != '0));
      cover (bvalid && b_same_id && (ww_ahead_r != '0));
    end
  end

endmodule
