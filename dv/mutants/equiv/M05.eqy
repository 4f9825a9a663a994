# =============================================================================
# M05.eqy : reset value of the transmit first-beat flag
# =============================================================================
# Run from the top of the tree after the mutant run, which leaves the mutated
# copy under build/mutants:
#   eqy -d build/equiv/M05 -f dv/mutants/equiv/M05.eqy
# beat_first_reg is only read through the CRC and FCS while beat_valid_reg is
# high, and reset clears beat_valid_reg. Every cycle that sets beat_valid_reg
# also reloads beat_first_reg, so its reset value never reaches a port. Both
# designs start from their reset state, and PDR finds the invariant that ties
# the two flags together.

[gold]
read_verilog -I rtl/include rtl/mac/tm_mac_tx.v
prep -top tm_mac_tx
sim -clock clk -reset rst -rstlen 1 -n 1 -w

[gate]
read_verilog -I rtl/include build/mutants/M05/rtl/mac/tm_mac_tx.v
prep -top tm_mac_tx
sim -clock clk -reset rst -rstlen 1 -n 1 -w

[match *]
gold-nomatch beat_first_reg
gold-nomatch beat_valid_reg
gold-nomatch crc_in
gold-nomatch crc_?
gold-nomatch crc_end
gold-nomatch fcs
gold-nomatch last_data
gold-match *

[strategy pdr]
use sby
engine abc pdr
