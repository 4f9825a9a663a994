tm_parser_chk.sv
