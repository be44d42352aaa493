# =============================================================================
# M21.eqy : bdz_far_mgr against its M21 mutant
# =============================================================================

[options]
splitnets on

[gold]
read_slang -D SYNTHESIS rtl/bdz_pkg.sv rtl/bdz_host_pkg.sv rtl/bdz_tag_pkg.sv rtl/bdz_dp_pkg.sv rtl/bdz_chan_pkg.sv rtl/bdz_ffs.sv rtl/bdz_fifo.sv rtl/bdz_rr_arb.sv rtl/bdz_far_wr.sv rtl/bdz_far_mgr.sv --top bdz_far_mgr
prep -top bdz_far_mgr
memory_map

[gate]
read_slang -D SYNTHESIS rtl/bdz_pkg.sv rtl/bdz_host_pkg.sv rtl/bdz_tag_pkg.sv rtl/bdz_dp_pkg.sv rtl/bdz_chan_pkg.sv rtl/bdz_ffs.sv rtl/bdz_fifo.sv rtl/bdz_rr_arb.sv rtl/bdz_far_wr.sv build/eqy/M21/bdz_far_mgr.sv --top bdz_far_mgr
prep -top bdz_far_mgr
memory_map

[strategy sat]
use sat
depth 5
