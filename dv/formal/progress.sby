[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_slang -USYNTHESIS -DFORMAL -DYTD_FORMAL_SIZES --top ytd_progress_formal -f files.f
prep -top ytd_progress_formal

[files]
../../rtl/pkg/ytd_pkg.sv
../../rtl/if/ytd_cfg_if.sv
../../rtl/if/ytd_head_if.sv
../../rtl/if/ytd_acc_status_if.sv
../../rtl/if/ytd_status_if.sv
../../rtl/if/ytd_commit_if.sv
../../rtl/unit/ytd_scheduler_min_tree.sv
../../rtl/unit/ytd_scheduler_slack.sv
../../rtl/unit/ytd_scheduler_class_pick.sv
../../rtl/unit/ytd_scheduler_commit.sv
../../rtl/unit/ytd_scheduler.sv
../../rtl/assert/ytd_scheduler_progress_proof_checker.sv
../../rtl/assert/ytd_scheduler_progress_proof_bind.sv
ytd_progress_formal.sv

[file files.f]
ytd_pkg.sv
ytd_cfg_if.sv
ytd_head_if.sv
ytd_acc_status_if.sv
ytd_status_if.sv
ytd_commit_if.sv
ytd_scheduler_min_tree.sv
ytd_scheduler_slack.sv
ytd_scheduler_class_pick.sv
ytd_scheduler_commit.sv
ytd_scheduler.sv
ytd_scheduler_progress_proof_checker.sv
ytd_scheduler_progress_proof_bind.sv
ytd_progress_formal.sv
