# =============================================================================
# M11.eqy : reset value of the parser beat index
# =============================================================================
# Run from the top of the tree after the mutant run, which leaves the mutated
# copy under build/mutants:
#   eqy -d build/equiv/M11 -f dv/mutants/equiv/M11.eqy
# The first beat taken after reset carries s_sof, which forces beat index 0.
# Only head_cont reads beat_index_reg directly, and on that beat the value
# can only change bytes 0 to 3, which the header of a first beat takes from
# the beat itself. The control state is left unmatched so that PDR proves the
# outputs equal from the reset state of both designs.
# The CRC register of the source port identity is matched, so that PDR does
# not have to search its state within the partitions of ptp_src_crc.

[gold]
read_verilog -I rtl/include rtl/decide/tm_parser.v
prep -top tm_parser
sim -clock clk -reset rst -rstlen 1 -n 1 -w

[gate]
read_verilog -I rtl/include build/mutants/M11/rtl/decide/tm_parser.v
prep -top tm_parser
sim -clock clk -reset rst -rstlen 1 -n 1 -w

[match *]
gold-nomatch /(?!(clk|rst|s_.*|hdr|hdr_valid|ptp_valid|ptp_seq_id|end_valid|end_status|end_len|head_reg.*|length_reg|src_crc_reg)$).*/
gold-match *

[strategy pdr]
use sby
engine abc pdr
