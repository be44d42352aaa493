# =============================================================================
# M02.eqy : bdz_far_wr against its M02 mutant
# =============================================================================

[options]
splitnets on

[gold]
read_slang -D SYNTHESIS rtl/bdz_pkg.sv rtl/bdz_host_pkg.sv rtl/bdz_tag_pkg.sv rtl/bdz_dp_pkg.sv rtl/bdz_chan_pkg.sv rtl/bdz_ffs.sv rtl/bdz_fifo.sv rtl/bdz_far_wr.sv --top bdz_far_wr
prep -top bdz_far_wr
flatten
memory_map

[gate]
read_slang -D SYNTHESIS rtl/bdz_pkg.sv rtl/bdz_host_pkg.sv rtl/bdz_tag_pkg.sv rtl/bdz_dp_pkg.sv rtl/bdz_chan_pkg.sv rtl/bdz_ffs.sv rtl/bdz_fifo.sv build/eqy/M02/bdz_far_wr.sv --top bdz_far_wr
prep -top bdz_far_wr
flatten
memory_map

# The mutant loads the second-beat holding register in extra cycles. The
# register, its valid flag and the output queue's write data are left
# unmatched, so they are compared only where the queue stores them.
[match *]
gold-nomatch hold_r*
gate-nomatch hold_r*
gold-nomatch hold_valid_r
gate-nomatch hold_valid_r
gold-nomatch wout_push_data*
gate-nomatch wout_push_data*
gold-nomatch u_wout.i_data*
gate-nomatch u_wout.i_data*

[strategy sat]
use sat
depth 5

# The queue storage needs an invariant that links the two holding registers,
# which induction of bounded depth does not find, so those partitions fall
# back to property-directed reachability.
[strategy pdr]
use sby
engine abc pdr
