# =============================================================================
# M03.eqy : oversize byte count at the length limit
# =============================================================================
# Run from the top of the tree after the mutant run, which leaves the mutated
# copy under build/mutants:
#   eqy -d build/equiv/M03 -f dv/mutants/equiv/M03.eqy
# When end_pos equals max_len, max_len[2:0] - pos_reg[2:0] and
# end_lane - lane_reg are the same three-bit count, so moving that case to the
# oversize branch leaves pend_bytes_reg unchanged. end_pos stays inside the
# partition to keep its relation to pos_reg and the lanes.

[gold]
read_verilog -I rtl/include rtl/mac/tm_mac_rx.v
prep -top tm_mac_rx

[gate]
read_verilog -I rtl/include build/mutants/M03/rtl/mac/tm_mac_rx.v
prep -top tm_mac_rx

[match *]
gold-nomatch end_pos
gold-match *

[strategy sat]
use sat
depth 5
