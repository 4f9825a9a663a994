[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --single-unit -I. tm_servo_add.v tm_servo_state.v tm_sync_2ff.v tm_phc_capture.v tm_phc.v pps_gate_prop.sv --top pps_gate_prop
prep -top pps_gate_prop
memory_map
opt -fast

[files]
rtl/include/tm_defs.vh
rtl/servo/tm_servo_add.v
rtl/servo/tm_servo_state.v
rtl/common/tm_sync_2ff.v
rtl/phc/tm_phc_capture.v
rtl/phc/tm_phc.v
dv/formal/pps_gate_prop.sv
