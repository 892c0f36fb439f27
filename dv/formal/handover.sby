[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_slang -USYNTHESIS -DFORMAL -DYTD_FORMAL_SIZES --top ytd_handover_formal -f files.f
prep -top ytd_handover_formal

[files]
../../rtl/pkg/ytd_pkg.sv
../../rtl/if/ytd_cfg_if.sv
../../rtl/if/ytd_enq_if.sv
../../rtl/if/ytd_reserve_if.sv
../../rtl/if/ytd_grant_if.sv
../../rtl/if/ytd_head_if.sv
../../rtl/if/ytd_commit_if.sv
../../rtl/if/ytd_buffer_queue_if.sv
../../rtl/ram/ytd_ram_1r1w.sv
../../rtl/unit/ytd_queue_manager_ready_lists.sv
../../rtl/unit/ytd_queue_manager_accounting.sv
../../rtl/unit/ytd_queue_manager.sv
../../rtl/assert/ytd_queue_manager_handover_proof_checker.sv
../../rtl/assert/ytd_queue_manager_handover_proof_bind.sv
ytd_handover_formal.sv

[file files.f]
ytd_pkg.sv
ytd_cfg_if.sv
ytd_enq_if.sv
ytd_reserve_if.sv
ytd_grant_if.sv
ytd_head_if.sv
ytd_commit_if.sv
ytd_buffer_queue_if.sv
ytd_ram_1r1w.sv
ytd_queue_manager_ready_lists.sv
ytd_queue_manager_accounting.sv
ytd_queue_manager.sv
ytd_queue_manager_handover_proof_checker.sv
ytd_queue_manager_handover_proof_bind.sv
ytd_handover_formal.sv
