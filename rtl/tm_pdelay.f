pdelay/tm_pdelay_rx.v
pdelay/tm_pdelay_resp.v
pdelay/tm_pdelay_init.v
pdelay/tm_pdelay_div.v
pdelay/tm_pdelay_mul.v
pdelay/tm_pdelay_math.v
pdelay/tm_pdelay_tx.v
pdelay/tm_pdelay.v
