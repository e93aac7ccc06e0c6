# M31 against the unchanged design: dh_soft_out of the default build with its check block, whose
# expected sign bits and sign checks are compared as outputs beside the ports
#
# read_slang defines SYNTHESIS unless told not to, which would drop the check block from both designs.
# The assertion statements themselves are left out, as read_slang takes no implication or $isunknown.
# best_sym_q is unmatched, so its four stages are proved through their only reader, expect_bit_d.
[gold]
read_slang --no-synthesis-define --ignore-assertions --unroll-limit 100000 -DDH_N_ANT=4 -DDH_K_MAX=12 -DDH_N_CAND=16 -DDH_N_TONES=1024 -Ireference/rtl --top dh_soft_out reference/rtl/dh_pkg.sv reference/rtl/dh_ram_1r1w.sv reference/rtl/dh_soft_out.sv
expose w:expect_bit_q w:sign_ok
prep -flatten -top dh_soft_out
memory_map
opt -keepdc -fast

[gate]
read_slang --no-synthesis-define --ignore-assertions --unroll-limit 100000 -DDH_N_ANT=4 -DDH_K_MAX=12 -DDH_N_CAND=16 -DDH_N_TONES=1024 -Irtl --top dh_soft_out rtl/dh_pkg.sv rtl/dh_ram_1r1w.sv rtl/dh_soft_out.sv
expose w:expect_bit_q w:sign_ok
prep -flatten -top dh_soft_out
memory_map
opt -keepdc -fast

[match *]
gold-nomatch *best_sym_q*
gate-nomatch *best_sym_q*

# Whole vectors, and the elements of each array of this module indexed from 0 together. The words of
# the parameter store stay apart, because PDR takes minutes over all sixteen at once.
[collect *]
join *

[partition *]
merge /^([a-z0-9_]+)\[0\]$/ /^\1\[[0-9]+\]$/

# PDR proves each partition from every reachable state, with the gold design's registers unknown at
# the start and the gate design's at any value
[strategy pdr]
use sby
engine abc pdr
