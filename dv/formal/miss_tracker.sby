[tasks]
bmc9 released
cover released
lines_bmc lines
lines_cover lines
lines_order order
lines_sets sets

[options]
bmc9: mode bmc
bmc9: depth 9
cover: mode cover
cover: depth 16
lines_bmc: mode bmc
lines_bmc: depth 22
lines_cover: mode cover
lines_cover: depth 24
lines_order: mode bmc
lines_order: depth 20
lines_sets: mode bmc
lines_sets: depth 18

[engines]
bmc9: smtbmc yices
cover: smtbmc yices
lines_bmc: smtbmc yices
lines_cover: smtbmc yices
lines_order: smtbmc yices
lines_sets: smtbmc yices

[script]
released: read_slang -D SYNTHESIS -D FORMAL bdz_pkg.sv bdz_tag_pkg.sv bdz_ram_1p.sv bdz_ram_1r1w.sv bdz_fifo.sv bdz_rr_arb.sv bdz_ffs.sv bdz_mt_pick.sv bdz_onehot_mux.sv bdz_mt_free.sv bdz_mt_replay.sv bdz_mt_wait.sv bdz_mt_sel.sv bdz_mt_line.sv bdz_miss_tracker.sv bdz_miss_tracker_props.sv bdz_miss_tracker_formal.sv --top bdz_miss_tracker_formal
released: prep -top bdz_miss_tracker_formal
lines: read_slang -D SYNTHESIS -D FORMAL bdz_pkg.sv bdz_tag_pkg.sv bdz_ram_1p.sv bdz_ram_1r1w.sv bdz_fifo.sv bdz_mt_pick.sv bdz_onehot_mux.sv bdz_mt_free.sv bdz_mt_replay.sv bdz_mt_wait.sv bdz_mt_sel.sv bdz_mt_line.sv bdz_miss_tracker.sv bdz_miss_tracker_line_props.sv bdz_miss_tracker_line_formal.sv --top bdz_miss_tracker_line_formal
lines: prep -top bdz_miss_tracker_line_formal
order: read_slang -D SYNTHESIS -D FORMAL -D LINE_ORDER bdz_pkg.sv bdz_tag_pkg.sv bdz_ram_1p.sv bdz_ram_1r1w.sv bdz_fifo.sv bdz_mt_pick.sv bdz_onehot_mux.sv bdz_mt_free.sv bdz_mt_replay.sv bdz_mt_wait.sv bdz_mt_sel.sv bdz_mt_line.sv bdz_miss_tracker.sv bdz_miss_tracker_line_props.sv bdz_miss_tracker_line_formal.sv --top bdz_miss_tracker_line_formal
order: prep -top bdz_miss_tracker_line_formal
sets: read_slang -D SYNTHESIS -D FORMAL -D LINE_SET_ORDER bdz_pkg.sv bdz_tag_pkg.sv bdz_ram_1p.sv bdz_ram_1r1w.sv bdz_fifo.sv bdz_mt_pick.sv bdz_onehot_mux.sv bdz_mt_free.sv bdz_mt_replay.sv bdz_mt_wait.sv bdz_mt_sel.sv bdz_mt_line.sv bdz_miss_tracker.sv bdz_miss_tracker_line_props.sv bdz_miss_tracker_line_formal.sv --top bdz_miss_tracker_line_formal
sets: prep -top bdz_miss_tracker_line_formal

[files]
../../rtl/bdz_pkg.sv
../../rtl/bdz_tag_pkg.sv
../../rtl/bdz_ram_1p.sv
../../rtl/bdz_ram_1r1w.sv
../../rtl/bdz_fifo.sv
../../rtl/bdz_rr_arb.sv
../../rtl/bdz_ffs.sv
../../rtl/bdz_mt_pick.sv
../../rtl/bdz_onehot_mux.sv
../../rtl/bdz_mt_free.sv
../../rtl/bdz_mt_replay.sv
../../rtl/bdz_mt_wait.sv
../../rtl/bdz_mt_sel.sv
../../rtl/bdz_mt_line.sv
../../rtl/bdz_miss_tracker.sv
bdz_miss_tracker_props.sv
bdz_miss_tracker_formal.sv
bdz_miss_tracker_line_props.sv
bdz_miss_tracker_line_formal.sv
