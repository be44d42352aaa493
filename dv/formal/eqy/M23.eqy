# =============================================================================
# M23.eqy : bdz_dp_chan against its M23 mutant
# =============================================================================

[options]
splitnets on

[gold]
read_slang -D SYNTHESIS rtl/bdz_pkg.sv rtl/bdz_host_pkg.sv rtl/bdz_tag_pkg.sv rtl/bdz_dp_pkg.sv rtl/bdz_chan_pkg.sv rtl/bdz_ffs.sv rtl/bdz_fifo.sv rtl/bdz_rr_arb.sv rtl/bdz_secded_enc.sv rtl/bdz_secded_dec.sv rtl/bdz_dp_chan.sv --top bdz_dp_chan
prep -top bdz_dp_chan
memory_map

[gate]
read_slang -D SYNTHESIS rtl/bdz_pkg.sv rtl/bdz_host_pkg.sv rtl/bdz_tag_pkg.sv rtl/bdz_dp_pkg.sv rtl/bdz_chan_pkg.sv rtl/bdz_ffs.sv rtl/bdz_fifo.sv rtl/bdz_rr_arb.sv rtl/bdz_secded_enc.sv rtl/bdz_secded_dec.sv build/eqy/M23/bdz_dp_chan.sv --top bdz_dp_chan
prep -top bdz_dp_chan
memory_map

[strategy sat]
use sat
depth 5
