rtl/assert/ytd_cell_buffer_bind.sv
rtl/assert/ytd_cell_buffer_checker.sv
rtl/assert/ytd_dispatcher_bind.sv
rtl/assert/ytd_dispatcher_checker.sv
rtl/assert/ytd_egress_engine_bind.sv
rtl/assert/ytd_egress_engine_checker.sv
rtl/assert/ytd_frame_sequencer_bind.sv
rtl/assert/ytd_frame_sequencer_checker.sv
rtl/assert/ytd_frame_sequencer_records_bind.sv
rtl/assert/ytd_frame_sequencer_records_checker.sv
rtl/assert/ytd_ingress_port_bind.sv
rtl/assert/ytd_ingress_port_checker.sv
rtl/assert/ytd_queue_manager_bind.sv
rtl/assert/ytd_queue_manager_checker.sv
rtl/assert/ytd_regs_bind.sv
rtl/assert/ytd_regs_checker.sv
rtl/assert/ytd_result_writer_bind.sv
rtl/assert/ytd_result_writer_checker.sv
rtl/assert/ytd_result_writer_port_queue_bind.sv
rtl/assert/ytd_result_writer_port_queue_checker.sv
rtl/assert/ytd_scheduler_bind.sv
rtl/assert/ytd_scheduler_checker.sv
rtl/assert/ytd_tile_tracker_bind.sv
rtl/assert/ytd_tile_tracker_checker.sv
rtl/assert/ytd_top_bind.sv
rtl/assert/ytd_top_checker.sv
rtl/assert/ytd_cell_buffer_free_list_proof_checker.sv
rtl/assert/ytd_cell_buffer_free_list_proof_bind.sv
rtl/assert/ytd_cell_buffer_cells_proof_checker.sv
rtl/assert/ytd_cell_buffer_cells_proof_bind.sv
rtl/assert/ytd_tile_tracker_pool_proof_checker.sv
rtl/assert/ytd_tile_tracker_pool_proof_bind.sv
rtl/assert/ytd_queue_manager_ready_list_proof_checker.sv
rtl/assert/ytd_queue_manager_ready_list_proof_bind.sv
rtl/assert/ytd_dispatcher_credit_proof_checker.sv
rtl/assert/ytd_dispatcher_credit_proof_bind.sv
rtl/assert/ytd_tile_tracker_state_proof_checker.sv
rtl/assert/ytd_tile_tracker_state_proof_bind.sv
rtl/assert/ytd_result_writer_outstanding_proof_checker.sv
rtl/assert/ytd_result_writer_outstanding_proof_bind.sv
rtl/assert/ytd_scheduler_progress_proof_checker.sv
rtl/assert/ytd_scheduler_progress_proof_bind.sv
rtl/assert/ytd_frame_sequencer_order_proof_checker.sv
rtl/assert/ytd_frame_sequencer_order_proof_bind.sv
rtl/assert/ytd_queue_manager_handover_proof_checker.sv
rtl/assert/ytd_queue_manager_handover_proof_bind.sv
