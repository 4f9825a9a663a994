tm_frame_edit_chk.sv
