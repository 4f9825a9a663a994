# =============================================================================
# M46.eqy : default of the free entry index
# =============================================================================
# Run from the top of the tree after the mutant run, which leaves the mutated
# copy under build/mutants:
#   eqy -d build/equiv/M46 -f dv/mutants/equiv/M46.eqy
# free_idx keeps its default only while no entry is free, and alloc_idx takes
# free_idx only while some entry is free, so the default never reaches a port.
# free_idx stays unmatched so that it is compared inside alloc_idx.

[gold]
read_verilog -I rtl/include rtl/switch/tm_tc_table.v
prep -top tm_tc_table

[gate]
read_verilog -I rtl/include build/mutants/M46/rtl/switch/tm_tc_table.v
prep -top tm_tc_table

[match *]
gold-nomatch free_idx
gold-match *

[strategy pdr]
use sby
engine abc pdr
