[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --single-unit -I. tm_servo_add.v tm_servo_state.v servo_miss_prop.sv --top servo_miss_prop
prep -top servo_miss_prop
opt -fast

[files]
rtl/include/tm_defs.vh
rtl/servo/tm_servo_add.v
rtl/servo/tm_servo_state.v
dv/formal/servo_miss_prop.sv
