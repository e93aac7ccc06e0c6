# M03 is equivalent: a column step's T bank is written to the next step only with a write enable, and
# t_bank_d keeps b_done.odd whenever the enable is set, so the default changes only a bank that no
# step reads. The bank and enable registers and the links that carry them to the next step are left
# unmatched, so that the next step's T storage is proved by PDR with both of them in its partitions.
# Buffers on the aliased nets made each T storage partition tens of thousands of cells, so none are put in.
[options]
insbuf off

[gold]
read_slang -D SYNTHESIS -D DH_N_ANT=4 -D DH_K_MAX=12 -D DH_N_CAND=16 -D DH_N_TONES=1024 -I reference/rtl \
  --top dh_chan_preproc --blackboxed-module dh_chan_gram --blackboxed-module dh_isqrt \
  --blackboxed-module dh_divider --blackboxed-module dh_chan_scale --blackboxed-module dh_chan_update \
  reference/rtl/dh_pkg.sv reference/rtl/dh_isqrt.sv reference/rtl/dh_divider.sv reference/rtl/dh_chan_scale.sv \
  reference/rtl/dh_chan_update.sv reference/rtl/dh_chan_gram.sv reference/rtl/dh_chan_column_step.sv reference/rtl/dh_chan_preproc.sv
prep -flatten -top dh_chan_preproc

[gate]
read_slang -D SYNTHESIS -D DH_N_ANT=4 -D DH_K_MAX=12 -D DH_N_CAND=16 -D DH_N_TONES=1024 -I rtl \
  --top dh_chan_preproc --blackboxed-module dh_chan_gram --blackboxed-module dh_isqrt \
  --blackboxed-module dh_divider --blackboxed-module dh_chan_scale --blackboxed-module dh_chan_update \
  rtl/dh_pkg.sv rtl/dh_isqrt.sv rtl/dh_divider.sv rtl/dh_chan_scale.sv \
  rtl/dh_chan_update.sv rtl/dh_chan_gram.sv rtl/dh_chan_column_step.sv rtl/dh_chan_preproc.sv
prep -flatten -top dh_chan_preproc

[match *]
gold-nomatch *t_bank_d,*t_bank_q,*t_en_d,*t_en_q,*next_t_bank_o,*next_t_en_o,*t_link_bank_i,*t_link_en_i
gate-nomatch *t_bank_d,*t_bank_q,*t_en_d,*t_en_q,*next_t_bank_o,*next_t_en_o,*t_link_bank_i,*t_link_en_i
gold-nomatch link_t_bank,link_t_en
gate-nomatch link_t_bank,link_t_en

[collect *]
join *

[strategy pdr]
use sby
engine abc scorr; pdr
