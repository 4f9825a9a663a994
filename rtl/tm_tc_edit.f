edit/tm_tc_edit.v
