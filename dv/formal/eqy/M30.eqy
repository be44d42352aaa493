# =============================================================================
# M30.eqy : bdz_router_rsp against its M30 mutant
# =============================================================================

[options]
splitnets on

[gold]
read_slang -D SYNTHESIS rtl/bdz_pkg.sv rtl/bdz_host_pkg.sv rtl/bdz_tag_pkg.sv rtl/bdz_dp_pkg.sv rtl/bdz_chan_pkg.sv rtl/bdz_ffs.sv rtl/bdz_rr_arb.sv rtl/bdz_router_rsp.sv --top bdz_router_rsp
prep -top bdz_router_rsp
memory_map

[gate]
read_slang -D SYNTHESIS rtl/bdz_pkg.sv rtl/bdz_host_pkg.sv rtl/bdz_tag_pkg.sv rtl/bdz_dp_pkg.sv rtl/bdz_chan_pkg.sv rtl/bdz_ffs.sv rtl/bdz_rr_arb.sv build/eqy/M30/bdz_router_rsp.sv --top bdz_router_rsp
prep -top bdz_router_rsp
memory_map

[strategy sat]
use sat
depth 5
