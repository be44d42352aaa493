[tasks]
bmc11
cover

[options]
bmc11: mode bmc
bmc11: depth 11
cover: mode cover
cover: depth 16

[engines]
bmc11: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -G ENTRIES=4 bdz_pkg.sv bdz_ffs.sv bdz_host_order.sv bdz_host_order_formal.sv --top bdz_host_order_formal
prep -top bdz_host_order_formal

[files]
../../rtl/bdz_pkg.sv
../../rtl/bdz_ffs.sv
../../rtl/bdz_host_order.sv
bdz_host_order_formal.sv
