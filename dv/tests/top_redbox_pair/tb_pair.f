tb_pair.v
