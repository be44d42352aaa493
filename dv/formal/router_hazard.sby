[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --unroll-limit=20000 bdz_pkg.sv bdz_ffs.sv bdz_router_hazard.sv bdz_router_hazard_formal.sv --top bdz_router_hazard_formal
prep -top bdz_router_hazard_formal

[files]
../../rtl/bdz_pkg.sv
../../rtl/bdz_ffs.sv
../../rtl/bdz_router_hazard.sv
bdz_router_hazard_formal.sv
