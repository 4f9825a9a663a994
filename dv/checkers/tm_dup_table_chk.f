tm_dup_table_chk.sv
tm_dup_once_chk.sv
