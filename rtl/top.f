rtl/bdz_pkg.sv
rtl/bdz_host_pkg.sv
rtl/bdz_tag_pkg.sv
rtl/bdz_dp_pkg.sv
rtl/bdz_chan_pkg.sv
rtl/bdz_ram_1p.sv
rtl/bdz_ram_1r1w.sv
rtl/bdz_secded_enc.sv
rtl/bdz_secded_dec.sv
rtl/bdz_fifo.sv
rtl/bdz_skid.sv
rtl/bdz_rr_arb.sv
rtl/bdz_ffs.sv
rtl/bdz_host_order.sv
rtl/bdz_host_read_table.sv
rtl/bdz_host_read.sv
rtl/bdz_host_write.sv
rtl/bdz_host_port.sv
rtl/bdz_router_hazard.sv
rtl/bdz_router_rsp.sv
rtl/bdz_router.sv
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
rtl/bdz_chan_queue.sv
rtl/bdz_chan_timing.sv
rtl/bdz_chan_refresh.sv
rtl/bdz_chan_wdata.sv
rtl/bdz_chan_rdata.sv
rtl/bdz_chan_choice.sv
rtl/bdz_chan_sched.sv
rtl/bdz_regs_counter.sv
rtl/bdz_regs_errlog.sv
rtl/bdz_regs_counter_bank.sv
rtl/bdz_regs_inject.sv
rtl/bdz_regs.sv
rtl/bdz_maint_pwr.sv
rtl/bdz_top.sv
