TESTS += ram_sp ram_1r1w reset_sync

ram_sp_F := dv/ram/sp.f
ram_sp_TOP := ugr_ram_sp_tb
ram_sp_SEEDS := 1 2 3

ram_1r1w_F := dv/ram/1r1w.f
ram_1r1w_TOP := ugr_ram_1r1w_tb
ram_1r1w_SEEDS := 1 2 3

reset_sync_F := dv/ram/reset_sync.f
reset_sync_TOP := ugr_reset_sync_tb
reset_sync_SEEDS := 1 2 3
