common/tm_ram_sp.v
sup/tm_sup_pulse.v
sup/tm_sup_regs.v
sup/tm_sup_rx.v
sup/tm_sup_table.v
sup/tm_sup_tx.v
sup/tm_supervision.v
sup/tm_host_mux.v
