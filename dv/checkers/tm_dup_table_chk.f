tm_dup_table_chk.sv
