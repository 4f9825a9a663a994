tb_frame_edit.v
