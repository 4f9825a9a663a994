[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --single-unit -I. tm_ram_1r1w.v tm_host_counters.v tm_host_ts_fifo.v tm_host_cfg_regs.v tm_host_ptp_regs.v tm_host_regs.v host_regs_prop.sv --top host_regs_prop
prep -top host_regs_prop

[files]
rtl/include/tm_defs.vh
rtl/include/tm_reg_write.vh
rtl/common/tm_ram_1r1w.v
rtl/host/tm_host_counters.v
rtl/host/tm_host_ts_fifo.v
rtl/host/tm_host_cfg_regs.v
rtl/host/tm_host_ptp_regs.v
rtl/host/tm_host_regs.v
dv/formal/host_regs_prop.sv
