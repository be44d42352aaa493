// =============================================================================
// bdz_miss_tracker_bind.sv : miss tracker properties in simulation
// =============================================================================

bind bdz_miss_tracker bdz_miss_tracker_props #(
    .ROLL(1'b1)
) u_props (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .valid_r              (valid_r),
    .sb_r                 (sb_r),
    .set_r                (set_r),
    .way_r                (way_r),
    .has_way_r            (has_way_r),
    .i_alloc_valid        (i_alloc_valid),
    .i_alloc              (i_alloc),
    .i_victim_valid       (i_victim_valid),
    .i_victim             (i_victim),
    .i_merge_valid        (i_merge_valid),
    .i_merge_id           (i_merge_id),
    .i_merge_mask         (i_merge_mask),
    .i_join_valid         (i_join_valid),
    .i_join_id            (i_join_id),
    .i_join_word          (i_join_word),
    .i_pop_valid          (i_pop_valid),
    .i_pop_id             (i_pop_id),
    .i_fix_done_valid     (i_fix_done_valid),
    .i_fix_done_id        (i_fix_done_id),
    .i_mt_done_valid      (i_mt_done_valid),
    .i_mt_done            (i_mt_done),
    .i_pf_drop_valid      (i_pf_drop_valid),
    .i_pf_drop            (i_pf_drop),
    .i_evict_readout_valid(i_evict_readout_valid),
    .i_evict_readout_entry(i_evict_readout_entry),
    .i_evict_wb_valid     (i_evict_wb_valid),
    .i_evict_wb_entry     (i_evict_wb_entry),
    .o_rp_valid           (o_rp_valid),
    .o_rp                 (o_rp),
    .i_rp_take            (i_rp_take),
    .i_mark               (i_join_id < MT_W'(LINE_BASE)),
    .i_pair_a             ('0),
    .i_pair_b             ('0)
);

bind bdz_mt_line bdz_miss_tracker_line_props #(
    .ENTRIES(ENTRIES),
    .LINES  (LINES),
    .LINE_W (LINE_W)
) u_line_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .valid_r     (valid_r),
    .step_r      (step_r),
    .line_r      (line_r),
    .old_valid_r (old_valid_r),
    .old_set_r   (old_set_r),
    .join_vec    (join_vec),
    .pop_vec     (pop_vec),
    .i_tail_all  (i_tail_all),
    .i_data_valid(i_data_valid),
    .i_data_set  (i_data_set),
    .i_inst_valid(i_inst_valid),
    .i_inst_id   (i_inst_id)
);
