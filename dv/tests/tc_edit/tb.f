tb_tc_edit.v
