# =============================================================================
# M20.eqy : reset value of the ring verdict flag
# =============================================================================
# Run from the top of the tree after the mutant run, which leaves the mutated
# copy under build/mutants:
#   eqy -d build/equiv/M20 -f dv/mutants/equiv/M20.eqy
# act_verdict_reg is only read together with act_busy_reg, in verdict_ready and
# hold_settle, and reset clears act_busy_reg. The lookup issue that sets
# act_busy_reg also reloads act_verdict_reg, so its reset value never reaches
# a port. Both flags stay unmatched so that PDR proves the outputs equal from
# the reset state of both designs.

[gold]
read_verilog -I rtl/include rtl/decide/tm_fwd_ring.v
prep -top tm_fwd_ring
sim -clock clk -reset rst -rstlen 1 -n 1 -w

[gate]
read_verilog -I rtl/include build/mutants/M20/rtl/decide/tm_fwd_ring.v
prep -top tm_fwd_ring
sim -clock clk -reset rst -rstlen 1 -n 1 -w

[match *]
gold-nomatch act_verdict_reg
gold-nomatch act_busy_reg
gold-match *

[strategy pdr]
use sby
engine abc pdr
