# E09 is equivalent: theta_count_q is read only in ST_SLOPE, and the phase tracker leaves reset in ST_IDLE
# and leaves it only on take, which clears theta_count_q at the same edge, so its reset value is never
# read. The counter and the state register are left unmatched, so that every partition that reads the
# counter is proved from a reset by PDR.
[gold]
read_slang -D SYNTHESIS -D DH_N_ANT=4 -D DH_N_TONES=1024 -I reference/rtl --top dh_est_phase \
  --blackboxed-module dh_est_phase_pilots --blackboxed-module dh_est_cordic --empty-blackboxes \
  reference/rtl/dh_pkg.sv reference/rtl/dh_est_pkg.sv reference/rtl/dh_ram_1r1w.sv syn/macro_blackboxes.v \
  reference/rtl/dh_est_cordic.sv reference/rtl/dh_est_phase_pilots.sv reference/rtl/dh_est_phase.sv
prep -flatten -top dh_est_phase

[gate]
read_slang -D SYNTHESIS -D DH_N_ANT=4 -D DH_N_TONES=1024 -I rtl --top dh_est_phase \
  --blackboxed-module dh_est_phase_pilots --blackboxed-module dh_est_cordic --empty-blackboxes \
  rtl/dh_pkg.sv rtl/dh_est_pkg.sv rtl/dh_ram_1r1w.sv syn/macro_blackboxes.v \
  rtl/dh_est_cordic.sv rtl/dh_est_phase_pilots.sv rtl/dh_est_phase.sv
prep -flatten -top dh_est_phase

[match *]
gold-nomatch theta_count_q,state_q
gate-nomatch theta_count_q,state_q

[collect *]
join *

[strategy pdr]
use sby
engine abc scorr; pdr
