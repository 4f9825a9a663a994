tm_sup_bench.v
