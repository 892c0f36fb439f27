[options]
mode bmc
depth 15

[engines]
abc bmc3

[script]
read_slang -USYNTHESIS -DFORMAL -DYTD_FORMAL_SIZES --top ytd_ready_list_formal ytd_pkg.sv ytd_ram_1r1w.sv ytd_queue_manager_ready_lists.sv ytd_queue_manager_ready_list_proof_checker.sv ytd_queue_manager_ready_list_proof_bind.sv ytd_ready_list_formal.sv
prep -top ytd_ready_list_formal

[files]
../../rtl/pkg/ytd_pkg.sv
../../rtl/ram/ytd_ram_1r1w.sv
../../rtl/unit/ytd_queue_manager_ready_lists.sv
../../rtl/assert/ytd_queue_manager_ready_list_proof_checker.sv
../../rtl/assert/ytd_queue_manager_ready_list_proof_bind.sv
ytd_ready_list_formal.sv
