rtl/check/mcq_check_arm.sv
rtl/check/mcq_ram_1r1w_check.sv
rtl/check/mcq_async_fifo_check.sv
rtl/check/mcq_ingress_check.sv
rtl/check/mcq_ingress_core_check.sv
rtl/check/mcq_ingress_link_check.sv
rtl/check/mcq_ingress_gang_check.sv
rtl/check/mcq_xpoint_check.sv
rtl/check/mcq_osched_check.sv
rtl/check/mcq_osched_side_check.sv
rtl/check/mcq_osched_cmd_check.sv
rtl/check/mcq_osched_window_check.sv
rtl/check/mcq_colread_check.sv
rtl/check/mcq_credit_check.sv
rtl/check/mcq_top_check.sv
rtl/check/mcq_stats_port_check.sv
rtl/check/mcq_stats_check.sv
rtl/check/mcq_cfg_check.sv
rtl/check/mcq_contain_check.sv
rtl/check/mcq_xpoint_ledger_check.sv
rtl/check/mcq_xpoint_queue_check.sv
rtl/check/mcq_xpoint_progress_check.sv
rtl/check/mcq_xpoint_guard_check.sv
rtl/check/mcq_egress_gap_check.sv
rtl/check/mcq_gang_set_check.sv
rtl/check/mcq_gang_egress_check.sv
rtl/check/mcq_ingress_cover.sv
rtl/check/mcq_ingress_gang_cover.sv
rtl/check/mcq_osched_cover.sv
rtl/check/mcq_osched_window_cover.sv
rtl/check/mcq_osched_class_cover.sv
rtl/check/mcq_xpoint_cover.sv
rtl/check/mcq_stats_cover.sv
rtl/check/mcq_contain_cover.sv
rtl/check/mcq_cfg_cover.sv
rtl/check/mcq_top_cover.sv
