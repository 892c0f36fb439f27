[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -USYNTHESIS -DFORMAL -DYTD_FORMAL_SIZES --top ytd_pool_formal ytd_pkg.sv ytd_ram_1r1w.sv ytd_tile_tracker_pool.sv ytd_tile_tracker_pool_proof_checker.sv ytd_tile_tracker_pool_proof_bind.sv ytd_pool_formal.sv
prep -top ytd_pool_formal

[files]
../../rtl/pkg/ytd_pkg.sv
../../rtl/ram/ytd_ram_1r1w.sv
../../rtl/unit/ytd_tile_tracker_pool.sv
../../rtl/assert/ytd_tile_tracker_pool_proof_checker.sv
../../rtl/assert/ytd_tile_tracker_pool_proof_bind.sv
ytd_pool_formal.sv
