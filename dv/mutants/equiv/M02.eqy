# =============================================================================
# M02.eqy : end status gate on the receive stream
# =============================================================================
# Run from the top of the tree after the mutant run, which leaves the mutated
# copy under build/mutants:
#   eqy -d build/equiv/M02 -f dv/mutants/equiv/M02.eqy
# emit_last is only set in cycles that also set emit_valid, and status_next is
# zero whenever emit_last is low, so both conditions load the same value. The
# emit and end terms stay inside the m_status_reg partition so that the solver
# sees this relation instead of free cut points.

[gold]
read_verilog -I rtl/include rtl/mac/tm_mac_rx.v
prep -top tm_mac_rx

[gate]
read_verilog -I rtl/include build/mutants/M02/rtl/mac/tm_mac_rx.v
prep -top tm_mac_rx

[match *]
gold-nomatch emitting
gold-nomatch end_now
gold-nomatch oversize_now
gold-nomatch trunc_now
gold-nomatch emit_*
gold-nomatch status_next
gold-match *

[strategy sat]
use sat
depth 5
