common/tm_ram_1r1w.v
host/tm_host_counters.v
host/tm_host_ts_fifo.v
host/tm_host_cfg_regs.v
host/tm_host_ptp_regs.v
host/tm_host_regs.v
