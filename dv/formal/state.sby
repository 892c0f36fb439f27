[options]
mode prove

[engines]
abc pdr

[script]
read_slang -USYNTHESIS -DFORMAL -DYTD_FORMAL_SIZES --top ytd_state_formal ytd_pkg.sv ytd_ram_1r1w.sv ytd_tile_tracker_state_pkg.sv ytd_tile_tracker_state_requests.sv ytd_tile_tracker_state.sv ytd_tile_tracker_state_proof_checker.sv ytd_tile_tracker_state_proof_bind.sv ytd_state_formal.sv
prep -top ytd_state_formal

[files]
../../rtl/pkg/ytd_pkg.sv
../../rtl/ram/ytd_ram_1r1w.sv
../../rtl/unit/ytd_tile_tracker_state_pkg.sv
../../rtl/unit/ytd_tile_tracker_state_requests.sv
../../rtl/unit/ytd_tile_tracker_state.sv
../../rtl/assert/ytd_tile_tracker_state_proof_checker.sv
../../rtl/assert/ytd_tile_tracker_state_proof_bind.sv
ytd_state_formal.sv
