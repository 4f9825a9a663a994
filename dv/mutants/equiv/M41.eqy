# =============================================================================
# M41.eqy : loop bound of the capture FIFOs
# =============================================================================
# Run from the top of the tree after the mutant run, which leaves the mutated
# copy under build/mutants:
#   eqy -d build/equiv/M41 -f dv/mutants/equiv/M41.eqy
# The extra pass of the generate loop builds a fourth FIFO whose pop and edge
# bits lie above the three inputs and whose count, head and overflow land
# above the three outputs. The out-of-range selects read undefined bits and
# drop the writes, so the fourth FIFO drives no port. The memories are mapped
# to flops so that the partitions compare them like any other register.

[gold]
read_verilog -I rtl/include rtl/common/tm_sync_2ff.v rtl/phc/tm_phc_capture.v
prep -top tm_phc_capture
memory_map
opt_clean

[gate]
read_verilog -I rtl/include rtl/common/tm_sync_2ff.v build/mutants/M41/rtl/phc/tm_phc_capture.v
prep -top tm_phc_capture
memory_map
opt_clean

[match *]
gold-match *

[strategy sat]
use sat
depth 3
