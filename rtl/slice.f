rtl/bdz_pkg.sv
rtl/bdz_tag_pkg.sv
rtl/bdz_dp_pkg.sv
rtl/bdz_ram_1p.sv
rtl/bdz_ram_1r1w.sv
rtl/bdz_secded_enc.sv
rtl/bdz_secded_dec.sv
rtl/bdz_fifo.sv
rtl/bdz_skid.sv
rtl/bdz_rr_arb.sv
rtl/bdz_ffs.sv
rtl/bdz_tag_ubuf.sv
rtl/bdz_tag_retry.sv
rtl/bdz_tag_compare.sv
rtl/bdz_tag_command.sv
rtl/bdz_tag_action.sv
rtl/bdz_tag_effect.sv
rtl/bdz_tag_arb.sv
rtl/bdz_tag_stage.sv
rtl/bdz_tag_line.sv
rtl/bdz_tag_outcome.sv
rtl/bdz_tag_cache.sv
rtl/bdz_tag_pipe.sv
rtl/bdz_onehot_mux.sv
rtl/bdz_mt_pick.sv
rtl/bdz_mt_free.sv
rtl/bdz_mt_replay.sv
rtl/bdz_mt_wait.sv
rtl/bdz_mt_sel.sv
rtl/bdz_mt_line.sv
rtl/bdz_miss_tracker.sv
rtl/bdz_alloc_filter.sv
rtl/bdz_prefetcher.sv
rtl/bdz_line_next.sv
rtl/bdz_slice_ctrl.sv
rtl/bdz_dp_chan.sv
rtl/bdz_dp_block.sv
rtl/bdz_home_init.sv
rtl/bdz_datapath.sv
rtl/bdz_evict_engine.sv
rtl/bdz_far_wr.sv
rtl/bdz_far_rd.sv
rtl/bdz_far_mgr.sv
rtl/bdz_slice_data.sv
rtl/bdz_slice.sv
