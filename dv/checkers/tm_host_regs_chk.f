tm_host_regs_chk.sv
tm_host_counters_chk.sv
