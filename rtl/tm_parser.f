decide/tm_parser.v
