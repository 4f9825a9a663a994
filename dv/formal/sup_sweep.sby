[options]
mode bmc
depth 150

[engines]
abc bmc3

[script]
read_slang --single-unit -I. tm_ram_sp.v tm_sup_table.v sup_sweep_prop.sv --top sup_sweep_prop
prep -top sup_sweep_prop
flatten
cutpoint dut.u_rows
memory_map
opt -fast

[files]
rtl/include/tm_defs.vh
rtl/common/tm_ram_sp.v
rtl/sup/tm_sup_table.v
dv/formal/sup_sweep_prop.sv
