[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -USYNTHESIS -DFORMAL -DYTD_FORMAL_SIZES --top ytd_credit_formal -f files.f
prep -top ytd_credit_formal

[files]
../../rtl/pkg/ytd_pkg.sv
../../rtl/if/ytd_cfg_if.sv
../../rtl/if/ytd_grant_if.sv
../../rtl/if/ytd_commit_if.sv
../../rtl/if/ytd_cell_rd_if.sv
../../rtl/if/ytd_acc_status_if.sv
../../rtl/if/ytd_sent_if.sv
../../rtl/ram/ytd_ram_1r1w.sv
../../rtl/unit/ytd_egress_engine.sv
../../rtl/unit/ytd_dispatcher.sv
../../rtl/assert/ytd_dispatcher_credit_proof_checker.sv
../../rtl/assert/ytd_dispatcher_credit_proof_bind.sv
ytd_credit_formal.sv

[file files.f]
ytd_pkg.sv
ytd_cfg_if.sv
ytd_grant_if.sv
ytd_commit_if.sv
ytd_cell_rd_if.sv
ytd_acc_status_if.sv
ytd_sent_if.sv
ytd_ram_1r1w.sv
ytd_egress_engine.sv
ytd_dispatcher.sv
ytd_dispatcher_credit_proof_checker.sv
ytd_dispatcher_credit_proof_bind.sv
ytd_credit_formal.sv
