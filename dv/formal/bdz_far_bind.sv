// =============================================================================
// bdz_far_bind.sv : far manager properties in simulation
// =============================================================================

bind bdz_far_mgr bdz_far_mgr_props #(
    .ROLL_WATCH(1'b1)
) u_props (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_farq_valid      (i_farq_valid),
    .i_farq            (i_farq),
    .i_evb_valid       (i_evb_valid),
    .i_evb             (i_evb),
    .o_evb_take        (o_evb_take),
    .o_far_arvalid     (o_far_arvalid),
    .i_far_arready     (i_far_arready),
    .o_far_arid        (o_far_arid),
    .o_far_araddr      (o_far_araddr),
    .i_far_rvalid      (i_far_rvalid),
    .o_far_rready      (o_far_rready),
    .i_far_rid         (i_far_rid),
    .o_far_awvalid     (o_far_awvalid),
    .i_far_awready     (i_far_awready),
    .o_far_awid        (o_far_awid),
    .o_far_awaddr      (o_far_awaddr),
    .o_far_awlen       (o_far_awlen),
    .o_far_wvalid      (o_far_wvalid),
    .i_far_wready      (i_far_wready),
    .o_far_wlast       (o_far_wlast),
    .i_far_bvalid      (i_far_bvalid),
    .o_far_bready      (o_far_bready),
    .i_far_bid         (i_far_bid),
    .i_watch           ('0),
    .o_rd_open         (),
    .o_rd_second       (),
    .o_aw_open         (),
    .o_w_done          (),
    .o_watch_read_push (),
    .o_watch_write_busy(),
    .o_watch           ()
);

bind bdz_far_wr bdz_far_wr_props #(
    .RD_N(RD_N)
) u_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_rd_valid   (i_rd_valid),
    .i_rd_saddr   (i_rd_saddr),
    .o_far_awvalid(o_far_awvalid),
    .i_far_awready(i_far_awready),
    .o_far_awid   (o_far_awid),
    .o_far_awaddr (o_far_awaddr),
    .o_far_awlen  (o_far_awlen),
    .i_far_bvalid (i_far_bvalid),
    .o_far_bready (o_far_bready),
    .i_far_bid    (i_far_bid),
    .i_watch      ('0)
);
