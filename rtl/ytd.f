rtl/pkg/ytd_pkg.sv
rtl/unit/ytd_result_writer_pkg.sv
rtl/unit/ytd_regs_pkg.sv
rtl/if/ytd_cfg_if.sv
rtl/if/ytd_status_if.sv
rtl/if/ytd_acc_status_if.sv
rtl/if/ytd_admit_if.sv
rtl/if/ytd_cell_wr_if.sv
rtl/if/ytd_enq_if.sv
rtl/if/ytd_grant_if.sv
rtl/if/ytd_reserve_if.sv
rtl/if/ytd_window_if.sv
rtl/if/ytd_buffer_queue_if.sv
rtl/if/ytd_head_if.sv
rtl/if/ytd_commit_if.sv
rtl/if/ytd_cell_rd_if.sv
rtl/if/ytd_sent_if.sv
rtl/if/ytd_result_if.sv
rtl/if/ytd_frame_if.sv
rtl/ram/ytd_ram_1rw.sv
rtl/ram/ytd_ram_1r1w.sv
rtl/unit/ytd_regs_counters.sv
rtl/unit/ytd_regs_access.sv
rtl/unit/ytd_regs_config.sv
rtl/unit/ytd_regs_tables.sv
rtl/unit/ytd_regs.sv
rtl/unit/ytd_ingress_port.sv
rtl/unit/ytd_cell_buffer_free_list.sv
rtl/unit/ytd_cell_buffer_reader.sv
rtl/unit/ytd_cell_buffer.sv
rtl/unit/ytd_queue_manager_accounting.sv
rtl/unit/ytd_queue_manager_ready_lists.sv
rtl/unit/ytd_queue_manager.sv
rtl/unit/ytd_tile_tracker_pool.sv
rtl/unit/ytd_tile_tracker_admit.sv
rtl/unit/ytd_tile_tracker_state_pkg.sv
rtl/unit/ytd_tile_tracker_state_requests.sv
rtl/unit/ytd_tile_tracker_state.sv
rtl/unit/ytd_tile_tracker_slots.sv
rtl/unit/ytd_tile_tracker_timer.sv
rtl/unit/ytd_tile_tracker.sv
rtl/unit/ytd_scheduler_min_tree.sv
rtl/unit/ytd_scheduler_slack.sv
rtl/unit/ytd_scheduler_class_pick.sv
rtl/unit/ytd_scheduler_commit.sv
rtl/unit/ytd_scheduler.sv
rtl/unit/ytd_egress_engine.sv
rtl/unit/ytd_dispatcher.sv
rtl/unit/ytd_result_writer_fifo.sv
rtl/unit/ytd_result_writer_admission.sv
rtl/unit/ytd_result_writer_data_stage.sv
rtl/unit/ytd_result_writer_row_position.sv
rtl/unit/ytd_result_writer_port_control.sv
rtl/unit/ytd_result_writer_port_queue.sv
rtl/unit/ytd_result_writer_row_engine.sv
rtl/unit/ytd_result_writer_burst_buffer.sv
rtl/unit/ytd_result_writer_issue.sv
rtl/unit/ytd_result_writer_outstanding.sv
rtl/unit/ytd_result_writer.sv
rtl/unit/ytd_frame_sequencer_window.sv
rtl/unit/ytd_frame_sequencer_outcome.sv
rtl/unit/ytd_frame_sequencer_sweep.sv
rtl/unit/ytd_frame_sequencer_records.sv
rtl/unit/ytd_frame_sequencer.sv
rtl/top/ytd_top.sv
