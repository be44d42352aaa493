[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS bdz_pkg.sv bdz_ffs.sv bdz_router_hazard.sv bdz_router_hazard_formal.sv --top bdz_router_hazard_formal
prep -top bdz_router_hazard_formal

[files]
../../rtl/bdz_pkg.sv
../../rtl/bdz_ffs.sv
../../rtl/bdz_router_hazard.sv
bdz_router_hazard_formal.sv
