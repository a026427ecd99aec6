dv/probes/arn_probe_pkg.sv
dv/probes/arn_mm_latency_probe.sv
dv/probes/arn_sch_latency_probe.sv
dv/probes/arn_sch_start_probe.sv
dv/probes/arn_bm_start_probe.sv
dv/probes/arn_mm_start_probe.sv
dv/probes/arn_bm_line_probe.sv
dv/probes/arn_mm_line_probe.sv
dv/tb/arn_tb_probe_bind.sv
dv/tb/arn_tb_if.sv
dv/model/arn_ref_frame_pkg.sv
dv/model/arn_ref_model_pkg.sv
dv/model/arn_ref_stream_pkg.sv
dv/model/arn_ref_latency_pkg.sv
dv/model/arn_ref_meter_window_pkg.sv
dv/model/arn_ref_gate_pkg.sv
dv/model/arn_ref_gate_shaper_pkg.sv
dv/model/arn_ref_preempt_pkg.sv
dv/model/arn_ref_buffer_pkg.sv
dv/tb/arn_tb_bfm_pkg.sv
dv/tb/arn_tb_env_pkg.sv
dv/tb/arn_tb_tests_pkg.sv
dv/tb/arn_tb_stream_tests_pkg.sv
dv/tb/arn_tb_gate_tests_pkg.sv
dv/tb/arn_tb_preempt_tests_pkg.sv
dv/tb/arn_tb_isolation_pkg.sv
dv/tb/arn_tb_limits_tests_pkg.sv
dv/tb/arn_tb_cover_tests_pkg.sv
dv/tb/arn_tb_table_tests_pkg.sv
dv/tb/arn_tb_reset_tests_pkg.sv
dv/tb/arn_tb_overload_tests_pkg.sv
dv/tb/arn_tb_read_tests_pkg.sv
dv/tb/arn_tb_fifo_tests_pkg.sv
dv/tb/arn_tb_residence_tests_pkg.sv
dv/tb/arn_tb_start_tests_pkg.sv
dv/tb/arn_tb_start_limit_tests_pkg.sv
dv/tb/arn_tb_request_tap.sv
dv/tb/arn_tb_order_tests_pkg.sv
dv/tb/arn_tb_cover.sv
dv/tb/arn_tb_cover_dpi.cpp
dv/tb/arn_tb_top.sv
