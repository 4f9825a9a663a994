# =============================================================================
# M50.eqy : width of the integral's sign extension
# =============================================================================
# Run from the top of the tree after the mutant run, which leaves the mutated
# copy under build/mutants:
#   eqy -d build/equiv/M50 -f dv/mutants/equiv/M50.eqy
# The adder port is SUM_W bits wide and keeps the low bits of a wider
# concatenation, so 85 copies of the sign bit reach the port as the same five
# copies that the unmutated line gives.

[gold]
read_verilog -I rtl/include rtl/servo/tm_servo_add.v rtl/servo/tm_servo_mul.v rtl/servo/tm_servo_pi.v
prep -top tm_servo_pi

[gate]
read_verilog -I rtl/include build/mutants/M50/rtl/servo/tm_servo_add.v
read_verilog -I rtl/include build/mutants/M50/rtl/servo/tm_servo_mul.v
read_verilog -I rtl/include build/mutants/M50/rtl/servo/tm_servo_pi.v
prep -top tm_servo_pi

[match *]
gold-match *

[strategy sat]
use sat
depth 2
