[options]
mode bmc
depth 24

[engines]
smtbmc yices

[script]
read_slang --single-unit -I. tm_sync_2ff.v tm_phc_capture.v tm_phc.v phc_pps_prop.sv --top phc_pps_prop
prep -top phc_pps_prop
memory_map
opt -fast

[files]
rtl/include/tm_defs.vh
rtl/common/tm_sync_2ff.v
rtl/phc/tm_phc_capture.v
rtl/phc/tm_phc.v
dv/formal/phc_pps_prop.sv
