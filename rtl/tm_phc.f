phc/tm_phc.v
