common/tm_common.v
common/tm_sync_2ff.v
common/tm_ram_sp.v
common/tm_ram_1r1w.v
common/asap7/fakeram7_256x256.v
common/asap7/fakeram7_2048x39.v
common/asap7/fakeram7_128x64.v
common/asap7/fakeram7_64x256.v
common/asap7/fakeregfile_128x64.v
common/asap7/fakeregfile_64x64.v
common/asap7/fakeregfile_32x46.v
