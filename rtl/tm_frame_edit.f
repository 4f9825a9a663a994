edit/tm_frame_edit.v
