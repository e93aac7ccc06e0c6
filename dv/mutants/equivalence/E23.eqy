# E23 is equivalent: offered_q leaves reset as 1, but it only widens m_chan_tvalid_o, which the empty
# output buffer holds low in that first cycle, and from the next edge on offered_q follows the handshake
# alone. The register, the buffer's count and the valid derived from it are left unmatched, so that the
# partitions of m_chan_tvalid_o and of every reader of the count are proved from a reset by PDR.
[gold]
read_slang -D SYNTHESIS -D DH_N_ANT=4 -D DH_N_TONES=1024 -I reference/rtl --top dh_est_channel \
  --blackboxed-module dh_est_channel_scan --blackboxed-module dh_est_channel_noise \
  --blackboxed-module dh_est_channel_smooth --blackboxed-module dh_est_channel_scale \
  --blackboxed-module dh_est_channel_pilots \
  reference/rtl/dh_pkg.sv reference/rtl/dh_divider.sv reference/rtl/dh_est_pkg.sv reference/rtl/dh_est_reg_pkg.sv \
  reference/rtl/dh_est_channel_pkg.sv reference/rtl/dh_est_channel_tmap.sv reference/rtl/dh_est_channel_scan.sv \
  reference/rtl/dh_est_channel_fifo.sv reference/rtl/dh_est_channel_noise.sv reference/rtl/dh_est_channel_digit.sv \
  reference/rtl/dh_est_channel_recip.sv reference/rtl/dh_est_channel_smooth.sv reference/rtl/dh_est_channel_scale.sv \
  reference/rtl/dh_est_channel_pilots.sv reference/rtl/dh_est_channel.sv
prep -flatten -top dh_est_channel

[gate]
read_slang -D SYNTHESIS -D DH_N_ANT=4 -D DH_N_TONES=1024 -I rtl --top dh_est_channel \
  --blackboxed-module dh_est_channel_scan --blackboxed-module dh_est_channel_noise \
  --blackboxed-module dh_est_channel_smooth --blackboxed-module dh_est_channel_scale \
  --blackboxed-module dh_est_channel_pilots \
  rtl/dh_pkg.sv rtl/dh_divider.sv rtl/dh_est_pkg.sv rtl/dh_est_reg_pkg.sv \
  rtl/dh_est_channel_pkg.sv rtl/dh_est_channel_tmap.sv rtl/dh_est_channel_scan.sv \
  rtl/dh_est_channel_fifo.sv rtl/dh_est_channel_noise.sv rtl/dh_est_channel_digit.sv \
  rtl/dh_est_channel_recip.sv rtl/dh_est_channel_smooth.sv rtl/dh_est_channel_scale.sv \
  rtl/dh_est_channel_pilots.sv rtl/dh_est_channel.sv
prep -flatten -top dh_est_channel

[match *]
gold-nomatch offered_q,out_valid,out_count,u_out.valid_o,u_out.count_q,u_out.count_o
gate-nomatch offered_q,out_valid,out_count,u_out.valid_o,u_out.count_q,u_out.count_o

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
