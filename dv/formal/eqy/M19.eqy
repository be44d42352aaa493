# =============================================================================
# M19.eqy : bdz_router against its M19 mutant
# =============================================================================

[options]
splitnets on

[gold]
read_slang -D SYNTHESIS rtl/bdz_pkg.sv rtl/bdz_host_pkg.sv rtl/bdz_tag_pkg.sv rtl/bdz_dp_pkg.sv rtl/bdz_chan_pkg.sv rtl/bdz_ffs.sv rtl/bdz_rr_arb.sv rtl/bdz_router_hazard.sv rtl/bdz_router_rsp.sv rtl/bdz_router.sv --top bdz_router
prep -top bdz_router
memory_map

[gate]
read_slang -D SYNTHESIS rtl/bdz_pkg.sv rtl/bdz_host_pkg.sv rtl/bdz_tag_pkg.sv rtl/bdz_dp_pkg.sv rtl/bdz_chan_pkg.sv rtl/bdz_ffs.sv rtl/bdz_rr_arb.sv rtl/bdz_router_hazard.sv rtl/bdz_router_rsp.sv build/eqy/M19/bdz_router.sv --top bdz_router
prep -top bdz_router
memory_map

[strategy sat]
use sat
depth 5
