tm_tc_edit_chk.sv
