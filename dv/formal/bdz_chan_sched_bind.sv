// =============================================================================
// bdz_chan_sched_bind.sv : channel completion bound checker in simulation
// =============================================================================

bind bdz_chan_sched bdz_chan_sched_props #(
    .QUEUE_SLOTS(QUEUE_SLOTS)
) u_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .cfg_r       (cfg_r),
    .init_done_r (init_done_r),
    .valid_r     (u_queue.valid_r),
    .o_rsp_valid (o_rsp_valid),
    .i_rsp_ready (i_rsp_ready),
    .refresh_grow(u_refresh.grow),
    .owed_r      (u_refresh.owed_r)
);
