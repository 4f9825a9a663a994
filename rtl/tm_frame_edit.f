edit/tm_frame_edit_cut.v
edit/tm_frame_edit_tag.v
edit/tm_frame_edit_rct.v
edit/tm_frame_edit.v
