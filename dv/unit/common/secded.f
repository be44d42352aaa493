rtl/bdz_pkg.sv
rtl/bdz_secded_enc.sv
rtl/bdz_secded_dec.sv
dv/unit/common/tb_secded.sv
