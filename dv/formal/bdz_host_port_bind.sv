// =============================================================================
// bdz_host_port_bind.sv : host port properties in simulation
// =============================================================================

bind bdz_host_port bdz_host_port_props u_props_id0 (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arvalid (i_arvalid),
    .o_arready (o_arready),
    .i_arid    (i_arid),
    .i_arlen   (i_arlen),
    .o_rvalid  (o_rvalid),
    .i_rready  (i_rready),
    .o_rid     (o_rid),
    .o_rlast   (o_rlast),
    .i_awvalid (i_awvalid),
    .o_awready (o_awready),
    .i_awid    (i_awid),
    .o_bvalid  (o_bvalid),
    .i_bready  (i_bready),
    .o_bid     (o_bid),
    .i_watch_id(8'd0)
);

bind bdz_host_port bdz_host_port_props u_props_id3 (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arvalid (i_arvalid),
    .o_arready (o_arready),
    .i_arid    (i_arid),
    .i_arlen   (i_arlen),
    .o_rvalid  (o_rvalid),
    .i_rready  (i_rready),
    .o_rid     (o_rid),
    .o_rlast   (o_rlast),
    .i_awvalid (i_awvalid),
    .o_awready (o_awready),
    .i_awid    (i_awid),
    .o_bvalid  (o_bvalid),
    .i_bready  (i_bready),
    .o_bid     (o_bid),
    .i_watch_id(8'd3)
);

bind bdz_host_order bdz_host_order_props #(
    .ENTRIES(ENTRIES)
) u_props (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_alloc    (i_alloc),
    .i_alloc_id (i_alloc_id),
    .o_alloc_ok (o_alloc_ok),
    .o_alloc_idx(o_alloc_idx),
    .i_retire   (i_retire),
    .o_valid    (o_valid),
    .o_head     (o_head),
    .o_id       (o_id)
);
