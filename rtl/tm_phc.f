common/tm_sync_2ff.v
phc/tm_phc_capture.v
phc/tm_phc.v
