tm_cover_tc_edit.sv
