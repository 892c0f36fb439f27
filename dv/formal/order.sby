[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -USYNTHESIS -DFORMAL -DYTD_FORMAL_SIZES --top ytd_records_formal -f files.f
prep -top ytd_records_formal
chformal -remove */*after_outcomes*

[files]
../../rtl/pkg/ytd_pkg.sv
../../rtl/if/ytd_cfg_if.sv
../../rtl/if/ytd_window_if.sv
../../rtl/if/ytd_frame_if.sv
../../rtl/if/ytd_status_if.sv
../../rtl/ram/ytd_ram_1r1w.sv
../../rtl/unit/ytd_frame_sequencer_window.sv
../../rtl/unit/ytd_frame_sequencer_outcome.sv
../../rtl/unit/ytd_frame_sequencer_sweep.sv
../../rtl/unit/ytd_frame_sequencer_records.sv
../../rtl/unit/ytd_frame_sequencer.sv
../../rtl/assert/ytd_frame_sequencer_order_proof_checker.sv
../../rtl/assert/ytd_frame_sequencer_order_proof_bind.sv
ytd_records_formal.sv

[file files.f]
ytd_pkg.sv
ytd_cfg_if.sv
ytd_window_if.sv
ytd_frame_if.sv
ytd_status_if.sv
ytd_ram_1r1w.sv
ytd_frame_sequencer_window.sv
ytd_frame_sequencer_outcome.sv
ytd_frame_sequencer_sweep.sv
ytd_frame_sequencer_records.sv
ytd_frame_sequencer.sv
ytd_frame_sequencer_order_proof_checker.sv
ytd_frame_sequencer_order_proof_bind.sv
ytd_records_formal.sv
