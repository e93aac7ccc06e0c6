# M03 against the unchanged design: the channel preprocessor of the default build, flattened, with the
# bank link between column steps left unmatched so that it is compared through its only reader
[gold]
read_slang -DSYNTHESIS -Ireference/rtl --top dh_chan_preproc reference/rtl/dh_pkg.sv reference/rtl/dh_isqrt.sv reference/rtl/dh_divider.sv reference/rtl/dh_chan_scale.sv reference/rtl/dh_chan_update.sv reference/rtl/dh_chan_gram.sv reference/rtl/dh_chan_column_step.sv reference/rtl/dh_chan_preproc.sv
prep -flatten -top dh_chan_preproc
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS -Irtl --top dh_chan_preproc rtl/dh_pkg.sv rtl/dh_isqrt.sv rtl/dh_divider.sv rtl/dh_chan_scale.sv rtl/dh_chan_update.sv rtl/dh_chan_gram.sv rtl/dh_chan_column_step.sv rtl/dh_chan_preproc.sv
prep -flatten -top dh_chan_preproc
memory_map
opt_clean

[match *]
gold-nomatch *next_t_bank*,*link_t_bank*
gate-nomatch *next_t_bank*,*link_t_bank*

[strategy sat]
use sat
depth 5
