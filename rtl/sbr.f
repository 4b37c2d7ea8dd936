rtl/sbr_pkg.sv
rtl/sbr_reset_sync.sv
rtl/sbr_ram_1p.sv
rtl/sbr_ram_1r1w.sv
rtl/sbr_fifo.sv
rtl/sbr_fifo_1r1w.sv
rtl/sbr_rr_arbiter.sv
rtl/sbr_fp32_add.sv
rtl/sbr_widen.sv
rtl/sbr_narrow.sv
rtl/sbr_lane.sv
rtl/sbr_secded_enc.sv
rtl/sbr_secded_dec.sv
rtl/sbr_ingress_rows.sv
rtl/sbr_ingress.sv
rtl/sbr_arrival_order.sv
rtl/sbr_op_issue.sv
rtl/sbr_group_table.sv
rtl/sbr_free_list.sv
rtl/sbr_park_dir.sv
rtl/sbr_alloc_lookup.sv
rtl/sbr_alloc_decide.sv
rtl/sbr_alloc_pool.sv
rtl/sbr_slot_alloc.sv
rtl/sbr_replay_pick.sv
rtl/sbr_tracker_output.sv
rtl/sbr_tracker.sv
rtl/sbr_copy_queue.sv
rtl/sbr_notify_queue.sv
rtl/sbr_reliability.sv
rtl/sbr_cmd_park.sv
rtl/sbr_cmd_walker.sv
rtl/sbr_cmd_queue.sv
rtl/sbr_cmd_contexts.sv
rtl/sbr_cmd_compl.sv
rtl/sbr_cmd_engine.sv
rtl/sbr_accum_lanes.sv
rtl/sbr_replay_read.sv
rtl/sbr_accum_dispatch.sv
rtl/sbr_accum_take.sv
rtl/sbr_accum_outcome.sv
rtl/sbr_accum_ctrl.sv
rtl/sbr_accum.sv
rtl/sbr_agg_buffer.sv
rtl/sbr_result_pick.sv
rtl/sbr_packet_buffer.sv
rtl/sbr_result_pool.sv
rtl/sbr_result_errors.sv
rtl/sbr_result_pack.sv
rtl/sbr_result_start.sv
rtl/sbr_result_builder.sv
rtl/sbr_egress_stream.sv
rtl/sbr_egress_sched.sv
rtl/sbr_counters.sv
rtl/sbr_event_queue.sv
rtl/sbr_regs.sv
rtl/sbr_top.sv
