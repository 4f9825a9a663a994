tm_cover_host_regs.sv
