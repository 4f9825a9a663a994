[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -I. tm_sync_2ff.v tm_phc_capture.v phc_capture_prop.sv --top phc_capture_prop
prep -top phc_capture_prop
memory_map
opt -fast

[files]
rtl/include/tm_defs.vh
rtl/common/tm_sync_2ff.v
rtl/phc/tm_phc_capture.v
dv/formal/phc_capture_prop.sv
